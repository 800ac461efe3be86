// What one beat takes: the rows and heads it uses, the aborts it sends and
// the credits of the TLPs it starts, and what a down side discards
module edy_tx_take
  import edy_pkg::*;
  import edy_tx_pkg::*;
(
    input logic                    err_take_down,
    input tx_open_t                open_q,
    input logic                    oq_drain,
    input logic       [ROWS_W-1:0] rw_drain,
    input logic       [ROWS_W-1:0] lcq_drain,
    input logic                    abort_go,
    input logic                    cont_go,
    input logic                    drop_go,
    input logic       [       1:0] abt_lane,
    input tx_start_t               first,
    input tx_start_t               second,
    input tx_cont_t                cont,

    input logic     [N_SRC-1:0] head_take_valid,
    input tx_cand_t [N_SRC-1:0] head_take_cand,
    input logic                 split_take_final,
    input logic     [      1:0] abt_take_valid,

    input logic [ROWS_PER_SLOT-1:0] oq_take_row_valid,
    input logic [ROWS_PER_SLOT-1:0] oq_take_row_last,
    input logic [ROWS_PER_SLOT-1:0] rw_take_row_valid,
    input logic [ROWS_PER_SLOT-1:0] lcq_take_row_valid,

    output logic [N_CLASS-1:0][            1:0] take_credit_hdr,
    output logic [N_CLASS-1:0][     CRED_W-1:0] take_credit_data,
    output logic [        N_SRC-1:0]            take_head_pop,
    output logic                                take_split_start,
    output logic                                take_split_clear,
    output logic [ROWS_PER_SLOT-1:0]            take_oq_row_pop,
    output logic [ROWS_PER_SLOT-1:0]            take_rw_row_pop,
    output logic [ROWS_PER_SLOT-1:0]            take_lcq_row_pop,
    output logic [              1:0]            take_abt_pop,
    output logic                                rw_discard,
    output logic                                lcq_discard
);

  // Row pops
  logic [1:0] oq_pop_count;
  logic [1:0] rw_pop_count;
  logic [1:0] lcq_pop_count;

  always_comb begin
    oq_pop_count = '0;
    if (cont_go && cont.need && (open_q.src == SRC_OQ)) oq_pop_count = 2'd1;
    if (first.go && (first.src == SRC_OQ)) oq_pop_count = first.taken;
    if (second.go && (second.src == SRC_OQ)) oq_pop_count = oq_pop_count + second.taken;
    take_oq_row_pop = {oq_pop_count == 2'd2, oq_pop_count != 2'd0};
    if (oq_drain && !err_take_down) begin
      take_oq_row_pop = {oq_take_row_valid[1] && !oq_take_row_last[0], oq_take_row_valid[0]};
    end

    rw_pop_count = '0;
    if (cont_go && cont.need && (open_q.src == SRC_RW)) rw_pop_count = 2'd1;
    if (first.go && (first.src == SRC_RW)) rw_pop_count = first.taken;
    if (second.go && (second.src == SRC_RW)) rw_pop_count = rw_pop_count + second.taken;
    take_rw_row_pop = {rw_pop_count == 2'd2, rw_pop_count != 2'd0};
    if (rw_drain != '0) begin
      take_rw_row_pop[0] = rw_take_row_valid[0];
      take_rw_row_pop[1] = rw_take_row_valid[1] && (rw_drain > ROWS_W'(1));
    end

    lcq_pop_count = '0;
    if (cont_go && cont.need && (open_q.src == SRC_LCQ)) lcq_pop_count = 2'd1;
    if (first.go && (first.src == SRC_LCQ)) lcq_pop_count = first.taken;
    if (second.go && (second.src == SRC_LCQ)) lcq_pop_count = lcq_pop_count + second.taken;
    take_lcq_row_pop = {lcq_pop_count == 2'd2, lcq_pop_count != 2'd0};
    if (lcq_drain != '0) begin
      take_lcq_row_pop[0] = lcq_take_row_valid[0];
      take_lcq_row_pop[1] = lcq_take_row_valid[1] && (lcq_drain > ROWS_W'(1));
    end
  end

  // Aborts toward a down side are dropped
  always_comb begin
    if (err_take_down) take_abt_pop = abt_take_valid;
    else take_abt_pop = {abt_lane[0] && abt_lane[1], abt_lane[0] || abt_lane[1]};
  end

  // Head pops, including what a down side discards
  assign rw_discard = err_take_down && head_take_valid[SRC_RW] && (rw_drain == '0)
                    && !(open_q.valid && open_q.src == SRC_RW);
  assign lcq_discard = err_take_down && head_take_valid[SRC_LCQ] && (lcq_drain == '0)
                     && !(open_q.valid && open_q.src == SRC_LCQ);

  always_comb begin
    take_head_pop = '0;
    for (int s = 0; s < N_SRC; s++) begin
      if ((first.go && first.src == tx_src_e'(s)) || (second.go && second.src == tx_src_e'(s))) begin
        take_head_pop[s] = 1'b1;
      end
    end
    if ((first.go && first.src == SRC_OQ) || (second.go && second.src == SRC_OQ)) begin
      take_head_pop[SRC_OQ] = split_take_final;
    end
    if (drop_go) take_head_pop[SRC_OQ] = 1'b1;
    if (err_take_down) begin
      take_head_pop[SRC_OQ]  = head_take_valid[SRC_OQ];
      take_head_pop[SRC_ATM] = head_take_valid[SRC_ATM];
      take_head_pop[SRC_TRK] = head_take_valid[SRC_TRK];
      take_head_pop[SRC_LCQ] = lcq_discard;
      take_head_pop[SRC_RW]  = rw_discard;
    end
  end

  assign take_split_start = (first.go && first.src == SRC_OQ)
                          || (second.go && second.src == SRC_OQ);
  assign take_split_clear = err_take_down || drop_go;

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
        cred_plus[s][k] = head_take_cand[s].data_cred + CRED_W'(k);
      end
    end
  end

  always_comb begin
    for (int c = 0; c < N_CLASS; c++) begin
      logic first_here;
      logic second_here;
      first_here = first.go && (first.cls == tx_class_e'(c));
      second_here = second.go && (second.cls == tx_class_e'(c));
      take_credit_hdr[c] = 2'(first_here) + 2'(second_here);
      if (first_here && second_here) begin
        take_credit_data[c] = cred_plus[second.src][first.data_cred[1:0]];
      end else if (second_here) begin
        take_credit_data[c] = second.data_cred;
      end else if (first_here) begin
        take_credit_data[c] = first.data_cred;
      end else begin
        take_credit_data[c] = '0;
      end
    end
    if (abt_lane != '0) begin
      take_credit_hdr[CLASS_CPL] = 2'(abt_lane[0]) + 2'(abt_lane[1]);
    end
  end

  logic unused_take;
  assign unused_take = ^{abort_go, first, second, cont, head_take_cand, open_q, oq_take_row_last};

endmodule
