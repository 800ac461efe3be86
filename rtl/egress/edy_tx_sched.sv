// Beat scheduler of the egress. Each cycle it decides what the next beat
// carries: the rest of the TLP already open, or up to two new TLPs, the
// second starting in segment 1 when the first ends in segment 0. Posted
// writes go in sequence order, the other classes once their stamp has been
// sent, and the classes take turns. Aborts of the rewriter skip the turns
// and go two per beat. The rows a beat needs are popped and registered
// here, and the packer rotates them in the next cycle.
module edy_tx_sched
  import edy_pkg::*;
  import edy_tx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic err_sched_down,
    input seq_t oq_sched_seq_next,
    input seq_t oq_sched_seq_after,
    input logic pack_sched_room,

    // Heads of the sources
    input logic     [N_SRC-1:0] head_sched_valid,
    input tx_cand_t [N_SRC-1:0] head_sched_cand,
    input logic     [N_SRC-1:0] head_sched_stamp_ok,
    input row_t     [N_SRC-1:0] head_sched_row,
    input logic                 split_sched_final,
    input logic                 split_sched_need_whole,

    // Row fronts
    input logic [ROWS_PER_SLOT-1:0] oq_sched_row_valid,
    input row_t [ROWS_PER_SLOT-1:0] oq_sched_row,
    input logic [ROWS_PER_SLOT-1:0] oq_sched_row_last,
    input logic                     oq_sched_tlp_done,
    input logic                     oq_sched_tlp_bad,
    input logic                     oq_sched_tlp_bad_next,
    input logic [ROWS_PER_SLOT-1:0] rw_sched_row_valid,
    input row_t [ROWS_PER_SLOT-1:0] rw_sched_row,
    input logic [ROWS_PER_SLOT-1:0] lcq_sched_row_valid,
    input row_t [ROWS_PER_SLOT-1:0] lcq_sched_row,

    // Aborts, as encoded headers
    input logic [1:0]                abt_sched_valid,
    input logic [1:0][ABT_HDR_W-1:0] abt_sched_hdr,

    // Credits
    input  logic [N_CLASS-1:0][ HDR_CRED_W-1:0] credit_sched_hdr_room,
    input  logic [N_CLASS-1:0][DATA_CRED_W-1:0] credit_sched_data_room,
    input  logic [N_CLASS-1:0][DATA_CRED_W-1:0] credit_sched_data_room_less,
    input  logic [N_CLASS-1:0]                  credit_sched_hdr_inf,
    input  logic [N_CLASS-1:0]                  credit_sched_data_inf,
    input  logic [N_CLASS-1:0]                  credit_sched_hold,
    output logic [N_CLASS-1:0][            1:0] sched_credit_take_hdr,
    output logic [N_CLASS-1:0][     CRED_W-1:0] sched_credit_take_data,

    // Pops
    output logic [        N_SRC-1:0] sched_head_pop,
    output logic                     sched_split_start,
    output logic                     sched_split_clear,
    output logic [ROWS_PER_SLOT-1:0] sched_oq_row_pop,
    output logic [ROWS_PER_SLOT-1:0] sched_rw_row_pop,
    output logic [ROWS_PER_SLOT-1:0] sched_lcq_row_pop,
    output logic [              1:0] sched_abt_pop,

    // Beat toward the packer
    output logic                            sched_pack_valid_s2,
    output tx_beat_ctl_t                    sched_pack_ctl_s2,
    output row_t                            sched_pack_carry0_s2,
    output row_t                            sched_pack_new0_s2,
    output row_t                            sched_pack_carry1_s2,
    output row_t                            sched_pack_new1_s2,
    output logic         [N_HDR-1:0][127:0] sched_pack_hdr_s2,
    output logic                            sched_idle
);

  localparam logic [LEN_W-1:0] SEG_DW = LEN_W'(DW_PER_SEG);
  localparam logic [LEN_W-1:0] BEAT_DW = LEN_W'(DW_PER_BEAT);

  // Class of each source, a constant so that it can index the class arrays
  localparam tx_class_e [N_SRC-1:0] SRC_CLASS = {CLASS_CPL, CLASS_CPL, CLASS_NP, CLASS_P, CLASS_P};

  // Open TLP
  logic                               open_valid;
  tx_src_e                            open_src;
  logic      [        LEN_W-1:0]      open_rem_dw;
  logic      [       ROWS_W-1:0]      open_rows_left;
  logic      [        OFF_W-1:0]      open_off;
  logic                               open_final;
  logic                               open_posted_end;
  logic                               open_bad;
  logic                               open_abort;
  logic                               open_clean;

  // Source state
  seq_t                               issue_next;
  seq_t                               issue_next_one;
  seq_t                               issue_next_two;
  logic                               oq_drain;
  logic      [       ROWS_W-1:0]      rw_drain;
  logic      [       ROWS_W-1:0]      lcq_drain;
  tx_class_e                          rr_class;
  logic                               rr_cpl_lcq;

  // Candidate facts
  tx_place_t [        N_SRC-1:0]      place0;
  tx_place_t [        N_SRC-1:0]      place1;
  logic      [        N_SRC-1:0]      order_ok;
  logic      [        N_SRC-1:0]      order_ok_next;
  logic      [        N_SRC-1:0]      credit_ok;
  logic      [        N_SRC-1:0]      credit_ok_two;
  logic      [        N_SRC-1:0]      base_ok;
  logic      [        N_SRC-1:0]      elig0;
  logic      [        N_SRC-1:0]      elig1;
  logic      [        N_SRC-1:0][1:0] rows_avail;
  logic      [        N_SRC-1:0][1:0] rows_offset;
  logic                               whole_ok;

  // Open lane this beat
  logic                               cont_need;
  logic                               cont_row_ok;
  logic                               abort_go;
  logic                               cont_go_raw;
  logic                               cont_go;
  logic                               cont_ends;
  logic                               cont_ends_seg0;
  logic                               cont_pop_last;
  logic                               cont_trunc;
  logic                               cont_over;
  logic                               cont_bad;
  logic                               cont_hand_over;

  // New lanes this beat
  logic                               drop_go_raw;
  logic                               drop_go;
  logic                               first_go_raw;
  logic                               first_go;
  tx_src_e                            first_src;
  logic                               second_go_raw;
  logic                               second_go;
  tx_src_e                            second_src;
  logic                               seg1_free;

  // Facts of the chosen sources
  tx_cand_t                           first_cand;
  tx_place_t                          first_place;
  tx_class_e                          first_class;
  tx_cand_t                           second_cand;
  tx_place_t                          second_place;
  tx_class_e                          second_class;
  row_t      [ROWS_PER_SLOT-1:0]      first_row_pair;
  row_t      [ROWS_PER_SLOT-1:0]      second_row_pair;
  row_t                               open_row;

  // First-beat row checks of a new crossing posted write
  logic      [              1:0]      first_pop;
  logic                               first_bad;
  logic                               first_trunc;
  logic                               first_over;
  logic      [              1:0]      second_pop;
  logic                               second_bad;
  logic                               second_trunc;
  logic                               second_over;

  logic      [              1:0]      oq_pop_count;
  logic      [              1:0]      rw_pop_count;
  logic      [              1:0]      lcq_pop_count;

  // Abort lanes: segment 0 and segment 1
  logic      [              1:0]      abt_lane_raw;
  logic      [              1:0]      abt_lane;
  logic                               abt_credit_one;
  logic                               abt_credit_two;

  // First-beat placement of each head in either segment
  for (genvar s = 0; s < N_SRC; s++) begin : g_src
    assign place0[s] = place(
        head_sched_cand[s].hdr.fmt[0],
        head_sched_cand[s].pay_dw,
        head_sched_cand[s].start_dw,
        head_sched_cand[s].rows,
        1'b0
    );
    assign place1[s] = place(
        head_sched_cand[s].hdr.fmt[0],
        head_sched_cand[s].pay_dw,
        head_sched_cand[s].start_dw,
        head_sched_cand[s].rows,
        1'b1
    );
  end

  // Rows present at each source
  always_comb begin
    for (int s = 0; s < N_SRC; s++) rows_avail[s] = 2'd1;
    rows_avail[SRC_OQ]  = 2'(oq_sched_row_valid[0]) + 2'(oq_sched_row_valid[1]);
    rows_avail[SRC_RW]  = 2'(rw_sched_row_valid[0]) + 2'(rw_sched_row_valid[1]);
    rows_avail[SRC_LCQ] = 2'(lcq_sched_row_valid[0]) + 2'(lcq_sched_row_valid[1]);
  end

  // Rows each source offers, in order
  row_t [N_SRC-1:0][ROWS_PER_SLOT-1:0] src_rows;

  always_comb begin
    for (int s = 0; s < N_SRC; s++) src_rows[s] = {head_sched_row[s], head_sched_row[s]};
    src_rows[SRC_OQ]  = oq_sched_row;
    src_rows[SRC_RW]  = rw_sched_row;
    src_rows[SRC_LCQ] = lcq_sched_row;
  end

  // Open TLP this beat
  assign cont_need = open_valid && (open_rows_left != '0);
  always_comb begin
    case (open_src)
      SRC_OQ:  cont_row_ok = !cont_need || oq_sched_row_valid[0];
      SRC_RW:  cont_row_ok = !cont_need || rw_sched_row_valid[0];
      SRC_LCQ: cont_row_ok = !cont_need || lcq_sched_row_valid[0];
      default: cont_row_ok = 1'b1;
    endcase
  end
  assign abort_go = open_valid && (open_abort || err_sched_down) && pack_sched_room;
  assign cont_go_raw = open_valid && !open_abort && cont_row_ok && pack_sched_room;
  assign cont_ends = (open_rem_dw <= BEAT_DW);
  assign cont_ends_seg0 = (open_rem_dw <= SEG_DW);

  assign cont_pop_last = cont_need && (open_src == SRC_OQ) && oq_sched_row_last[0];
  assign cont_trunc = cont_pop_last && (open_rows_left > ROWS_W'(1));
  assign cont_over = cont_need && (open_src == SRC_OQ) && open_final && !oq_sched_row_last[0]
                && (open_rows_left == ROWS_W'(1));
  assign cont_bad = open_bad || (cont_pop_last && oq_sched_tlp_bad) || cont_trunc || cont_over;

  // A TLP from the same source may follow in segment 1 once this one has
  // handed over its last row cleanly
  always_comb begin
    cont_hand_over = 1'b1;
    if (open_src == SRC_OQ) begin
      if (cont_need) cont_hand_over = open_final ? oq_sched_row_last[0] : 1'b1;
      else cont_hand_over = open_clean;
    end
    cont_hand_over = cont_hand_over && !cont_bad;
  end

  // Whole-write check for a write that must be split
  assign whole_ok = oq_sched_row_valid[0] && oq_sched_tlp_done && !oq_sched_tlp_bad;

  // Order, stamps and credits. The room already shows the take of the cycle
  // before. A second TLP of the class that starts in segment 0 checks a room
  // that leaves out what the first can take, because that one ends in segment 0.
  always_comb begin
    for (int s = 0; s < N_SRC; s++) begin
      tx_class_e c;
      logic      hdr_ok;
      logic      hdr_ok_two;
      logic      data_ok;
      logic      data_ok_two;
      c = SRC_CLASS[s];
      if (c == CLASS_P) begin
        order_ok[s] = (head_sched_cand[s].seq == issue_next);
        order_ok_next[s] = (head_sched_cand[s].seq == issue_next_one);
      end else begin
        order_ok[s] = head_sched_cand[s].no_stamp || head_sched_stamp_ok[s];
        order_ok_next[s] = order_ok[s];
      end
      hdr_ok = credit_sched_hdr_inf[c] ||
          (!credit_sched_hold[c] && hdr_fits(credit_sched_hdr_room[c]));
      hdr_ok_two = credit_sched_hdr_inf[c] ||
          (!credit_sched_hold[c] && hdr_fits_two(credit_sched_hdr_room[c]));
      data_ok = credit_sched_data_inf[c] || (head_sched_cand[s].data_cred == '0) ||
          (!credit_sched_hold[c] &&
           data_fits(credit_sched_data_room[c], head_sched_cand[s].data_cred));
      data_ok_two = credit_sched_data_inf[c] || (head_sched_cand[s].data_cred == '0) ||
          (!credit_sched_hold[c] &&
           data_fits(credit_sched_data_room_less[c], head_sched_cand[s].data_cred));
      credit_ok[s] = hdr_ok && data_ok;
      credit_ok_two[s] = hdr_ok_two && data_ok_two;
      base_ok[s] = head_sched_valid[s];
    end
    base_ok[SRC_OQ]  = base_ok[SRC_OQ] && !oq_drain;
    base_ok[SRC_RW]  = base_ok[SRC_RW] && (rw_drain == '0);
    base_ok[SRC_LCQ] = base_ok[SRC_LCQ] && (lcq_drain == '0);
  end

  // A bad write that needed splitting leaves without a trace
  assign drop_go_raw = !open_valid && pack_sched_room && base_ok[SRC_OQ]
                 && order_ok[SRC_OQ] && split_sched_need_whole
                 && oq_sched_row_valid[0] && oq_sched_tlp_done && oq_sched_tlp_bad;

  // Aborts need one completion header each and no data
  assign abt_credit_one = credit_sched_hdr_inf[CLASS_CPL] ||
      (!credit_sched_hold[CLASS_CPL] && hdr_fits(
      credit_sched_hdr_room[CLASS_CPL]
  ));
  assign abt_credit_two = credit_sched_hdr_inf[CLASS_CPL] ||
      (!credit_sched_hold[CLASS_CPL] && hdr_fits_two(
      credit_sched_hdr_room[CLASS_CPL]
  ));
  assign abt_lane_raw[0] = !open_valid && pack_sched_room && !drop_go_raw &&
                       abt_sched_valid[0] && abt_credit_one;

  // A crossing write cut short after its first row has no second row to
  // wait for, so it starts with one and the row checks end it nullified
  logic oq_ends_front;

  assign oq_ends_front = oq_sched_row_valid[0] && oq_sched_row_last[0];

  // Segment 0
  always_comb begin
    for (int s = 0; s < N_SRC; s++) begin
      elig0[s] = base_ok[s] && order_ok[s] && credit_ok[s] && !open_valid &&
          ((rows_avail[s] >= place0[s].first_rows) || (s == int'(SRC_OQ) && oq_ends_front));
    end
    elig0[SRC_OQ] = elig0[SRC_OQ] && (!split_sched_need_whole || whole_ok);
  end

  logic [N_CLASS-1:0] class_elig0;
  logic [        2:0] first_pick;

  always_comb begin
    class_elig0 = '0;
    for (int s = 0; s < N_SRC; s++) class_elig0[SRC_CLASS[s]] |= elig0[s];
    first_pick = pick_class(class_elig0, rr_class);
    first_go_raw = first_pick[2] && pack_sched_room && !drop_go_raw && !abt_lane_raw[0];
    first_src = pick_src(elig0, tx_class_e'(first_pick[1:0]), rr_cpl_lcq);
    // Aborts made by the bridge skip the turn
    if (elig0[SRC_RW] && head_sched_cand[SRC_RW].no_stamp) first_src = SRC_RW;
  end

  always_comb begin
    first_cand = head_sched_cand[SRC_OQ];
    first_place = place0[SRC_OQ];
    first_class = CLASS_P;
    first_row_pair = src_rows[SRC_OQ];
    open_row = src_rows[SRC_OQ][0];
    for (int s = 0; s < N_SRC; s++) begin
      if (open_src == tx_src_e'(s)) open_row = src_rows[s][0];
    end
    for (int s = 0; s < N_SRC; s++) begin
      if (first_src == tx_src_e'(s)) begin
        first_cand = head_sched_cand[s];
        first_place = place0[s];
        first_class = SRC_CLASS[s];
        first_row_pair = src_rows[s];
      end
    end
  end

  // Segment 1
  assign seg1_free = (cont_go_raw && cont_ends_seg0) || (first_go_raw && first_place.ends_seg0) ||
      abt_lane_raw[0];

  // A second abort only beside the first, to keep the abort lanes off the turns
  assign abt_lane_raw[1] = abt_lane_raw[0] && abt_sched_valid[1] && abt_credit_two;

  // A posted write beside a posted first one takes the number after it, so
  // the first must be the last piece of its write
  logic first_posted_pops;

  assign first_posted_pops = (first_src == SRC_ATM) || split_sched_final;

  always_comb begin
    for (int s = 0; s < N_SRC; s++) begin
      logic same_class;
      same_class = first_go_raw && (SRC_CLASS[s] == first_class);
      rows_offset[s] = 2'd0;
      if (cont_go_raw && (open_src == tx_src_e'(s)) && cont_need) rows_offset[s] = 2'd1;
      elig1[s] = base_ok[s] && (((rows_offset[s] + 2'(place1[s].first_rows)) <= rows_avail[s]) ||
          (s == int'(SRC_OQ) && rows_offset[s] == 2'd0 && oq_ends_front));
      if (same_class) begin
        elig1[s] = elig1[s] && order_ok_next[s] && credit_ok_two[s];
        if (first_class == CLASS_P && !first_posted_pops) elig1[s] = 1'b0;
      end else begin
        elig1[s] = elig1[s] && order_ok[s] && credit_ok[s];
      end
      if (first_go_raw && (first_src == tx_src_e'(s))) elig1[s] = 1'b0;
      // Beside a lone abort only a TLP that ends in segment 1, so the next abort is not held
      // behind a long write
      if (abt_lane_raw[0] && ((SRC_CLASS[s] == CLASS_CPL) || !place1[s].ends)) elig1[s] = 1'b0;
      if (open_valid && (open_src == tx_src_e'(s)) && !cont_hand_over) elig1[s] = 1'b0;
    end
    if (split_sched_need_whole && (!whole_ok || (open_valid && open_src == SRC_OQ))) begin
      elig1[SRC_OQ] = 1'b0;
    end
  end

  logic      [N_CLASS-1:0] class_elig1;
  logic      [        2:0] second_pick;
  tx_class_e               second_start;

  always_comb begin
    class_elig1 = '0;
    for (int s = 0; s < N_SRC; s++) class_elig1[SRC_CLASS[s]] |= elig1[s];
    if (first_go_raw) second_start = tx_class_e'((32'(first_class) + 1) % N_CLASS);
    else if (abt_lane_raw[0]) second_start = CLASS_P;
    else second_start = rr_class;
    second_pick = pick_class(class_elig1, second_start);
    second_go_raw = seg1_free && second_pick[2] && !abt_lane_raw[1];
    second_src = pick_src(elig1, tx_class_e'(second_pick[1:0]), rr_cpl_lcq);
  end

  always_comb begin
    second_cand = head_sched_cand[SRC_OQ];
    second_place = place1[SRC_OQ];
    second_class = CLASS_P;
    second_row_pair = src_rows[SRC_OQ];
    for (int s = 0; s < N_SRC; s++) begin
      if (second_src == tx_src_e'(s)) begin
        second_cand = head_sched_cand[s];
        second_place = place1[s];
        second_class = SRC_CLASS[s];
        second_row_pair = rows_offset[s][0] ? {src_rows[s][0], src_rows[s][1]} : src_rows[s];
      end
    end
  end

  // A down side starts nothing. The decision above leaves the down flag out
  // and it gates the result here, because it arrives late.
  assign cont_go   = cont_go_raw && !err_sched_down;
  assign drop_go   = drop_go_raw && !err_sched_down;
  assign first_go  = first_go_raw && !err_sched_down;
  assign second_go = second_go_raw && !err_sched_down;
  assign abt_lane  = abt_lane_raw & {2{!err_sched_down}};

  // First-beat rows of new crossing posted writes
  always_comb begin
    oq_first_t first_check;
    oq_first_t second_check;
    first_check = oq_first(
      place0[SRC_OQ].first_rows,
      1'b0,
      head_sched_cand[SRC_OQ].rows,
      split_sched_final,
      oq_sched_row_last,
      oq_sched_tlp_bad
    );
    // Beside the last row of an open write, the second TLP's end is the next one queued
    second_check = oq_first(
      place1[SRC_OQ].first_rows,
      rows_offset[SRC_OQ][0],
      head_sched_cand[SRC_OQ].rows,
      split_sched_final,
      oq_sched_row_last,
      rows_offset[SRC_OQ][0] ? oq_sched_tlp_bad_next : oq_sched_tlp_bad
    );
    first_pop = first_check.pop;
    first_bad = first_check.bad;
    first_trunc = first_check.trunc;
    first_over = first_check.over;
    second_pop = second_check.pop;
    second_bad = second_check.bad;
    second_trunc = second_check.trunc;
    second_over = second_check.over;
  end

  // Rows each new TLP takes in its first beat, and the rows it leaves. The
  // differences are worked out for each count ahead of the late row checks.
  logic [       1:0] first_taken;
  logic [       1:0] second_taken;
  logic [ROWS_W-1:0] first_rows_left;
  logic [ROWS_W-1:0] second_rows_left;

  assign first_taken  = (first_src == SRC_OQ) ? first_pop : 2'(first_place.first_rows);
  assign second_taken = (second_src == SRC_OQ) ? second_pop : 2'(second_place.first_rows);

  always_comb begin
    logic [3:0][ROWS_W-1:0] first_after;
    logic [3:0][ROWS_W-1:0] second_after;
    for (int k = 0; k < 4; k++) begin
      first_after[k]  = first_cand.rows - ROWS_W'(k);
      second_after[k] = second_cand.rows - ROWS_W'(k);
    end
    first_rows_left  = first_after[first_taken];
    second_rows_left = second_after[second_taken];
  end

  // Row pops
  always_comb begin
    oq_pop_count = '0;
    if (cont_go && cont_need && (open_src == SRC_OQ)) oq_pop_count = 2'd1;
    if (first_go && (first_src == SRC_OQ)) oq_pop_count = first_taken;
    if (second_go && (second_src == SRC_OQ)) oq_pop_count = oq_pop_count + second_taken;
    sched_oq_row_pop = {oq_pop_count == 2'd2, oq_pop_count != 2'd0};
    if (oq_drain && !err_sched_down) begin
      sched_oq_row_pop = {oq_sched_row_valid[1] && !oq_sched_row_last[0], oq_sched_row_valid[0]};
    end

    rw_pop_count = '0;
    if (cont_go && cont_need && (open_src == SRC_RW)) rw_pop_count = 2'd1;
    if (first_go && (first_src == SRC_RW)) rw_pop_count = first_taken;
    if (second_go && (second_src == SRC_RW)) rw_pop_count = rw_pop_count + second_taken;
    sched_rw_row_pop = {rw_pop_count == 2'd2, rw_pop_count != 2'd0};
    if (rw_drain != '0) begin
      sched_rw_row_pop[0] = rw_sched_row_valid[0];
      sched_rw_row_pop[1] = rw_sched_row_valid[1] && (rw_drain > ROWS_W'(1));
    end

    lcq_pop_count = '0;
    if (cont_go && cont_need && (open_src == SRC_LCQ)) lcq_pop_count = 2'd1;
    if (first_go && (first_src == SRC_LCQ)) lcq_pop_count = first_taken;
    if (second_go && (second_src == SRC_LCQ)) lcq_pop_count = lcq_pop_count + second_taken;
    sched_lcq_row_pop = {lcq_pop_count == 2'd2, lcq_pop_count != 2'd0};
    if (lcq_drain != '0) begin
      sched_lcq_row_pop[0] = lcq_sched_row_valid[0];
      sched_lcq_row_pop[1] = lcq_sched_row_valid[1] && (lcq_drain > ROWS_W'(1));
    end
  end

  // Aborts toward a down side are dropped
  always_comb begin
    if (err_sched_down) sched_abt_pop = abt_sched_valid;
    else sched_abt_pop = {abt_lane[0] && abt_lane[1], abt_lane[0] || abt_lane[1]};
  end

  // Head pops, including what a down side discards
  logic rw_discard;
  logic lcq_discard;

  assign rw_discard = err_sched_down && head_sched_valid[SRC_RW] && (rw_drain == '0)
                    && !(open_valid && open_src == SRC_RW);
  assign lcq_discard = err_sched_down && head_sched_valid[SRC_LCQ] && (lcq_drain == '0)
                     && !(open_valid && open_src == SRC_LCQ);

  always_comb begin
    sched_head_pop = '0;
    for (int s = 0; s < N_SRC; s++) begin
      if ((first_go && first_src == tx_src_e'(s))
          || (second_go && second_src == tx_src_e'(s))) begin
        sched_head_pop[s] = 1'b1;
      end
    end
    if ((first_go && first_src == SRC_OQ) || (second_go && second_src == SRC_OQ)) begin
      sched_head_pop[SRC_OQ] = split_sched_final;
    end
    if (drop_go) sched_head_pop[SRC_OQ] = 1'b1;
    if (err_sched_down) begin
      sched_head_pop[SRC_OQ]  = head_sched_valid[SRC_OQ];
      sched_head_pop[SRC_ATM] = head_sched_valid[SRC_ATM];
      sched_head_pop[SRC_TRK] = head_sched_valid[SRC_TRK];
      sched_head_pop[SRC_LCQ] = lcq_discard;
      sched_head_pop[SRC_RW]  = rw_discard;
    end
  end

  assign sched_split_start = (first_go && first_src == SRC_OQ)
                           || (second_go && second_src == SRC_OQ);
  assign sched_split_clear = err_sched_down || drop_go;

  // New TLPs that are already known bad in their only beat
  logic first_null;
  logic second_null;

  assign first_null  = first_go && (first_src == SRC_OQ) && place0[SRC_OQ].ends && first_bad;
  assign second_null = second_go && (second_src == SRC_OQ) && place1[SRC_OQ].ends && second_bad;

  // Credits are taken when a TLP starts. A nullified TLP keeps them, and the
  // controller returns them.
  // Two TLPs of one class take the sum of their data credits. The first ends
  // in segment 0 and takes at most two, so every head's credits plus zero to
  // three are worked out ahead of the decision, which only picks one. The
  // table has eight rows so that every source code is defined.
  logic [7:0][3:0][CRED_W-1:0] cred_plus;

  always_comb begin
    cred_plus = '0;
    for (int s = 0; s < N_SRC; s++) begin
      for (int k = 0; k < 4; k++) begin
        cred_plus[s][k] = head_sched_cand[s].data_cred + CRED_W'(k);
      end
    end
  end

  always_comb begin
    for (int c = 0; c < N_CLASS; c++) begin
      logic first_here;
      logic second_here;
      first_here = first_go && (first_class == tx_class_e'(c));
      second_here = second_go && (second_class == tx_class_e'(c));
      sched_credit_take_hdr[c] = 2'(first_here) + 2'(second_here);
      if (first_here && second_here) begin
        sched_credit_take_data[c] = cred_plus[second_src][first_cand.data_cred[1:0]];
      end else if (second_here) begin
        sched_credit_take_data[c] = second_cand.data_cred;
      end else if (first_here) begin
        sched_credit_take_data[c] = first_cand.data_cred;
      end else begin
        sched_credit_take_data[c] = '0;
      end
    end
    if (abt_lane != '0) begin
      sched_credit_take_hdr[CLASS_CPL] = 2'(abt_lane[0]) + 2'(abt_lane[1]);
    end
  end

  // Beat control
  tx_beat_ctl_t ctl;
  logic         posted_cont_end;
  logic         posted_first_end;
  logic         posted_second_end;

  assign posted_cont_end = open_posted_end && (abort_go || (cont_go && cont_ends));
  assign posted_first_end = first_go && (first_class == CLASS_P) && first_place.ends
                       && ((first_src == SRC_ATM) || split_sched_final);
  assign posted_second_end = second_go && (second_class == CLASS_P) && second_place.ends
                      && ((second_src == SRC_ATM) || split_sched_final);

  always_comb begin
    ctl = '0;
    ctl.has_data = abort_go || cont_go || first_go || abt_lane[0];
    ctl.posted_ends = 2'(posted_cont_end) + 2'(posted_first_end) + 2'(posted_second_end)
                    + 2'(drop_go);

    if (abort_go) begin
      ctl.eop[0] = 1'b1;
      ctl.nullify[0] = 1'b1;
    end

    if (cont_go) begin
      ctl.lane0.used = 1'b1;
      ctl.lane0.off = open_off;
      ctl.lane0.use_carry = 1'b1;
      if (cont_ends_seg0) begin
        ctl.eop[0] = 1'b1;
        ctl.eop_dw[0] = 3'(open_rem_dw - LEN_W'(1));
        ctl.nullify[0] = cont_bad;
      end else if (cont_ends) begin
        ctl.eop[1] = 1'b1;
        ctl.eop_dw[1] = 3'(open_rem_dw - LEN_W'(1));
        ctl.nullify[1] = cont_bad;
      end
      ctl.carry_load = !cont_ends;
    end

    if (first_go) begin
      ctl.sop[0] = 1'b1;
      ctl.lane0.used = 1'b1;
      ctl.lane0.sop = 1'b1;
      ctl.lane0.hdr_4dw = first_cand.hdr.fmt[0];
      ctl.lane0.hdr_src = HDR_SRC_W'(first_src);
      ctl.lane0.off = first_place.off;
      if (first_place.ends_seg0) begin
        ctl.eop[0] = 1'b1;
        ctl.eop_dw[0] = first_place.eop_dw;
        ctl.nullify[0] = first_null;
      end else if (first_place.ends) begin
        ctl.eop[1] = 1'b1;
        ctl.eop_dw[1] = first_place.eop_dw;
        ctl.nullify[1] = first_null;
      end
      ctl.carry_load = !first_place.ends;
    end

    if (abt_lane[0]) begin
      ctl.sop[0] = 1'b1;
      ctl.lane0.used = 1'b1;
      ctl.lane0.sop = 1'b1;
      ctl.lane0.hdr_src = HDR_ABT0;
      ctl.eop[0] = 1'b1;
      ctl.eop_dw[0] = 3'd2;
    end

    if (abt_lane[1]) begin
      ctl.sop[1] = 1'b1;
      ctl.seg1_lane1 = 1'b1;
      ctl.lane1.used = 1'b1;
      ctl.lane1.sop = 1'b1;
      ctl.lane1.hdr_src = HDR_ABT1;
      ctl.eop[1] = 1'b1;
      ctl.eop_dw[1] = 3'd2;
    end

    if (second_go) begin
      ctl.sop[1] = 1'b1;
      ctl.seg1_lane1 = 1'b1;
      ctl.lane1.used = 1'b1;
      ctl.lane1.sop = 1'b1;
      ctl.lane1.hdr_4dw = second_cand.hdr.fmt[0];
      ctl.lane1.hdr_src = HDR_SRC_W'(second_src);
      ctl.lane1.off = second_place.off;
      if (second_place.ends) begin
        ctl.eop[1] = 1'b1;
        ctl.eop_dw[1] = second_place.eop_dw;
        ctl.nullify[1] = second_null;
      end else begin
        ctl.carry_load  = 1'b1;
        ctl.carry_lane1 = 1'b1;
      end
    end
  end

  // Beat register
  logic beat_go;

  assign beat_go = abort_go || cont_go || first_go || drop_go || abt_lane[0];

  // Every head's header is encoded and registered with the beat, and the
  // packer picks the lane's own. That keeps the wide header select off the
  // decision. The packer reads the stage only with a beat, so the header and
  // control flops load in every cycle and the decision enables none of them.
  always_ff @(posedge clk) begin
    for (int s = 0; s < N_SRC; s++) begin
      sched_pack_hdr_s2[s] <= hdr_encode(head_sched_cand[s].hdr);
    end
    sched_pack_hdr_s2[HDR_ABT0] <= {32'd0, abt_sched_hdr[0]};
    sched_pack_hdr_s2[HDR_ABT1] <= {32'd0, abt_sched_hdr[1]};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_pack_valid_s2 <= 1'b0;
    end else begin
      sched_pack_valid_s2 <= beat_go;
    end
  end

  always_ff @(posedge clk) begin
    sched_pack_ctl_s2 <= ctl;
  end

  // Rows of lane 0: the open TLP's next row, or a new TLP's first one or two
  always_ff @(posedge clk) begin
    if (cont_go && cont_need) begin
      sched_pack_new0_s2 <= open_row;
    end else if (first_go) begin
      if (first_place.two_rows) begin
        sched_pack_carry0_s2 <= first_row_pair[0];
        sched_pack_new0_s2   <= first_row_pair[1];
      end else begin
        sched_pack_new0_s2 <= first_row_pair[0];
      end
    end
  end

  // Rows of lane 1, after any row that lane 0 took from the same source
  always_ff @(posedge clk) begin
    if (second_go) begin
      if (second_place.two_rows) begin
        sched_pack_carry1_s2 <= second_row_pair[0];
        sched_pack_new1_s2   <= second_row_pair[1];
      end else begin
        sched_pack_new1_s2 <= second_row_pair[0];
      end
    end
  end

  // Open TLP state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid <= 1'b0;
      open_src <= SRC_OQ;
      open_rem_dw <= '0;
      open_rows_left <= '0;
      open_off <= '0;
      open_final <= 1'b0;
      open_posted_end <= 1'b0;
      open_bad <= 1'b0;
      open_abort <= 1'b0;
      open_clean <= 1'b0;
    end else if (abort_go) begin
      open_valid <= 1'b0;
    end else if (cont_go && !cont_ends) begin
      open_rem_dw <= open_rem_dw - BEAT_DW;
      open_rows_left <= open_rows_left - ROWS_W'(cont_need);
      open_bad <= cont_bad;
      open_abort <= cont_trunc;
      if (cont_need) open_clean <= (open_src != SRC_OQ) || !open_final || oq_sched_row_last[0];
    end else if (second_go && !second_place.ends) begin
      open_valid <= 1'b1;
      open_src <= second_src;
      open_rem_dw <= second_place.rem_dw;
      open_rows_left <= second_rows_left;
      open_off <= second_place.off;
      open_final <= (second_src != SRC_OQ) || split_sched_final;
      open_posted_end <= (second_src == SRC_ATM) || ((second_src == SRC_OQ) && split_sched_final);
      open_bad <= (second_src == SRC_OQ) && second_bad;
      open_abort <= (second_src == SRC_OQ) && second_trunc;
      open_clean <= (second_src != SRC_OQ) || !second_over;
    end else if (first_go && !first_place.ends) begin
      open_valid <= 1'b1;
      open_src <= first_src;
      open_rem_dw <= first_place.rem_dw;
      open_rows_left <= first_rows_left;
      open_off <= first_place.off;
      open_final <= (first_src != SRC_OQ) || split_sched_final;
      open_posted_end <= (first_src == SRC_ATM) || ((first_src == SRC_OQ) && split_sched_final);
      open_bad <= (first_src == SRC_OQ) && first_bad;
      open_abort <= (first_src == SRC_OQ) && first_trunc;
      open_clean <= (first_src != SRC_OQ) || !first_over;
    end else if (cont_go) begin
      open_valid <= 1'b0;
    end
  end

  // Posted order. While down, the far queue flushes, so we follow its count.
  logic [1:0] posted_pops;

  assign posted_pops = 2'(drop_go || ((first_go || second_go) && sched_head_pop[SRC_OQ]))
                     + 2'(sched_head_pop[SRC_ATM]);

  // The number after the next one is kept in a register of its own, so the
  // order check of a second posted write in the beat has no adder. While down
  // both follow the far queue's look-ahead values. Every step below is one
  // increment of a register.
  seq_t issue_high;

  assign issue_next_two = seq_inc(issue_next_one);
  assign issue_high = seq_inc({1'b0, issue_next_one[SEQ_W-1:1]});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_next <= seq_t'(1);
      issue_next_one <= seq_t'(2);
    end else if (err_sched_down) begin
      issue_next <= oq_sched_seq_next;
      issue_next_one <= oq_sched_seq_after;
    end else if (posted_pops == 2'd2) begin
      issue_next <= issue_next_two;
      issue_next_one <= {issue_high[SEQ_W-2:0], issue_next_one[0]};
    end else if (posted_pops == 2'd1) begin
      issue_next <= issue_next_one;
      issue_next_one <= issue_next_two;
    end
  end

  // Extra rows of a write longer than its header are drained
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oq_drain <= 1'b0;
    end else if (err_sched_down) begin
      oq_drain <= 1'b0;
    end else if (oq_drain) begin
      oq_drain <= !((sched_oq_row_pop[0] && oq_sched_row_last[0])
                    || (sched_oq_row_pop[1] && oq_sched_row_last[1]));
    end else begin
      oq_drain <= drop_go || (cont_go && cont_over)
                || (first_go && first_src == SRC_OQ && first_over)
                || (second_go && second_src == SRC_OQ && second_over);
    end
  end

  // Rows of a completion cut short or discarded while down
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rw_drain <= '0;
    end else if (abort_go && open_src == SRC_RW) begin
      rw_drain <= open_rows_left;
    end else if (rw_discard) begin
      rw_drain <= head_sched_cand[SRC_RW].rows;
    end else if (rw_drain != '0) begin
      rw_drain <= rw_drain - ROWS_W'(sched_rw_row_pop[0]) - ROWS_W'(sched_rw_row_pop[1]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lcq_drain <= '0;
    end else if (abort_go && open_src == SRC_LCQ) begin
      lcq_drain <= open_rows_left;
    end else if (lcq_discard) begin
      lcq_drain <= head_sched_cand[SRC_LCQ].rows;
    end else if (lcq_drain != '0) begin
      lcq_drain <= lcq_drain - ROWS_W'(sched_lcq_row_pop[0]) - ROWS_W'(sched_lcq_row_pop[1]);
    end
  end

  // Turns. A TLP that starts in segment 1 beside an abort leaves the class
  // turn alone. Otherwise a request there would pass the turn to the
  // completions while a posted write too long for segment 1 waits for it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_class   <= CLASS_P;
      rr_cpl_lcq <= 1'b0;
    end else begin
      if (second_go && !abt_lane[0]) begin
        rr_class <= tx_class_e'((32'(second_class) + 1) % N_CLASS);
      end else if (first_go) begin
        rr_class <= tx_class_e'((32'(first_class) + 1) % N_CLASS);
      end
      if ((second_go && second_src == SRC_RW) || (first_go && first_src == SRC_RW)) begin
        rr_cpl_lcq <= 1'b1;
      end else if ((second_go && second_src == SRC_LCQ) || (first_go && first_src == SRC_LCQ)) begin
        rr_cpl_lcq <= 1'b0;
      end
    end
  end

  assign sched_idle = !open_valid;

  // Sequence and placement fields of the chosen heads are used per source
  logic unused_facts;
  assign unused_facts = ^{first_cand, first_place, second_cand, second_place, issue_high[SEQ_W-1]};

endmodule
