// Tracker at 32 tags with a free far side, a modelled rewriter and a cut age tick. The
// parameters cut the environment down for the deeper runs.
module edy_np_track_formal
  import edy_pkg::*;
  import edy_np_pkg::*;
#(
    parameter int unsigned       TICK_SPACING = 4,
    parameter int unsigned       TICK_PERIOD  = 5,
    parameter int unsigned       READY_GAP    = 2,
    parameter int unsigned       LCK_MAX      = 15,
    parameter int unsigned       ATM_MAX      = 15,
    parameter bit                ATOMICS      = 1'b1,
    parameter logic        [2:0] READ_REQ_MAX = 3'd5,
    parameter int unsigned       READ_DW_MAX  = 1024,
    parameter int unsigned       READ_SPAN_DW = 2048,
    parameter int unsigned       CPL_TAG_W    = TAG_W,
    parameter bit                CPL_FOREIGN  = 1'b1,
    parameter int unsigned       CPL_LEN_W    = 10,
    parameter int unsigned       CPL_COUNT_W  = 12
) (
    input logic clk,

    // Requests from the lock stage
    input logic             lck_valid,
    input logic [      1:0] lck_kind_pick,
    input logic [      9:0] lck_length,
    input logic [     11:2] lck_addr,
    input logic [      3:0] lck_first_be,
    input logic [      3:0] lck_last_be,
    input logic [AGE_W-1:0] lck_age,
    input logic             lck_locked,
    input logic [      1:0] lck_lock_pick,
    input logic [      2:0] lck_tc,
    input logic             lck_win,
    input logic             lck_orphan,

    // Reads of the atomic engine
    input logic             atm_valid,
    input logic [      1:0] atm_size_pick,
    input logic [     11:4] atm_addr,
    input logic [AGE_W-1:0] atm_age,
    input logic [      1:0] atm_lock_pick,
    input logic             atm_orphan,

    // Requester side
    input logic req_down,

    // Far side
    input logic                  tx_ready,
    input logic                  far_down,
    input logic     [N_SLOT-1:0] cpl_valid,
    input tlp_hdr_t [N_SLOT-1:0] cpl_hdr,
    input logic     [N_SLOT-1:0] cpl_data,
    input logic     [N_SLOT-1:0] cpl_eop,
    input logic     [N_SLOT-1:0] cpl_eop_bad,
    input logic     [N_SLOT-1:0] cpl_row,
    input logic                  rcb_128,
    input logic     [       2:0] max_read_req,

    // Rewriter
    input logic rw_done,
    input logic rw_gate,
    input logic abort_ready
);

  localparam int unsigned N_TAG = N_TAG_MIN;
  localparam int unsigned N_LOCK = N_LOCK_MIN;
  localparam logic [15:0] BRIDGE_BDF = 16'h0100;
  localparam logic [15:0] REQUESTER_ID = 16'h0200;

  // Reset in the first cycle only
  logic [1:0] cycle = '0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (cycle != 2'd3) cycle <= cycle + 2'd1;
  end

  assign rst_n = (cycle != 2'd0);

  // Configuration holds still
  logic       rcb_128_q;
  logic [2:0] max_read_req_q;

  always_ff @(posedge clk) begin
    rcb_128_q      <= rcb_128;
    max_read_req_q <= max_read_req;
  end

  always_comb begin
    if (rst_n) assume (rcb_128 == rcb_128_q && max_read_req == max_read_req_q);
    assume (max_read_req <= READ_REQ_MAX);
  end

  cfg_side_t cfg;

  always_comb begin
    cfg               = '0;
    cfg.link_up       = 1'b1;
    cfg.bus_master_en = 1'b1;
    cfg.bdf           = BRIDGE_BDF;
    cfg.max_payload   = 3'd2;
    cfg.max_read_req  = max_read_req;
    cfg.rcb_128       = rcb_128;
    cfg.atomic_req_en = 1'b1;
  end

  // Each request is named by its arrival number in the tag: lock-stage requests count in
  // 0 to 15 and engine reads in 16 to 31
  logic [3:0] lck_count;
  logic [3:0] atm_count;
  logic       lck_ready;
  logic       atm_ready;
  logic       lck_take;
  logic       atm_take;

  assign lck_take = lck_valid && lck_ready;
  assign atm_take = atm_valid && atm_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lck_count <= '0;
      atm_count <= '0;
    end else begin
      if (lck_take) lck_count <= lck_count + 4'd1;
      if (atm_take) atm_count <= atm_count + 4'd1;
    end
  end

  always_comb begin
    if (lck_count == 4'(LCK_MAX)) assume (!lck_valid);
    if (atm_count == 4'(ATM_MAX)) assume (!atm_valid);
  end

  // Only a request that entered the crossing queue before the requester side went down
  // comes as an orphan
  logic down_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) down_seen_q <= 1'b0;
    else if (req_down) down_seen_q <= 1'b1;
  end

  always_comb begin
    if (!rst_n) assume (!req_down);
    if (!down_seen_q && !req_down) assume (!lck_orphan && !atm_orphan);
  end

  // Lock entries: 0 to 3 for native atomics, 4 to 7 for the engine
  logic      [N_LOCK-1:0] held_q;
  logic                   lck_atomic;
  lck_req_t               lck_req;
  split_in_t              atm_rd;
  logic      [       2:0] atm_dwords;

  assign lck_atomic = (lck_kind_pick != 2'd0);

  // A native atomic is always one piece, so the runs about reads of several pieces may leave
  // them out
  always_comb begin
    if (!ATOMICS) assume (!lck_atomic);
  end

  always_comb begin
    lck_req                  = '0;
    lck_req.req.hdr.tc       = lck_tc;
    lck_req.req.hdr.req_id   = REQUESTER_ID;
    lck_req.req.hdr.tag      = TAG_W'({1'b0, lck_count});
    lck_req.req.hdr.addr     = {52'd0, lck_addr, 2'b00};
    lck_req.req.hdr.length   = lck_length;
    lck_req.req.hdr.first_be = lck_first_be;
    lck_req.req.hdr.last_be  = lck_last_be;
    lck_req.req.dest         = DEST_CROSS;
    lck_req.req.win          = WIN_IDX_W'(lck_win);
    lck_req.req.age          = lck_age;
    lck_req.locked           = lck_atomic && lck_locked;
    lck_req.lock_idx         = LOCK_IDX_W'(lck_lock_pick);
    lck_req.orphan           = lck_orphan;
    case (lck_kind_pick)
      2'd0: begin
        lck_req.req.kind    = KIND_MRD;
        lck_req.req.hdr.fmt = FMT_3DW_NODATA;
        lck_req.req.hdr.typ = TYPE_MEM;
      end
      2'd1: begin
        lck_req.req.kind    = KIND_FETCHADD;
        lck_req.req.hdr.fmt = FMT_3DW_DATA;
        lck_req.req.hdr.typ = TYPE_FETCHADD;
      end
      2'd2: begin
        lck_req.req.kind    = KIND_SWAP;
        lck_req.req.hdr.fmt = FMT_3DW_DATA;
        lck_req.req.hdr.typ = TYPE_SWAP;
      end
      default: begin
        lck_req.req.kind    = KIND_CAS;
        lck_req.req.hdr.fmt = FMT_3DW_DATA;
        lck_req.req.hdr.typ = TYPE_CAS;
      end
    endcase
  end

  // Shapes that the parser and the lock stage let through
  always_comb begin
    logic [10:0] dwords;
    dwords = length_dw(lck_length);
    assume (lck_age <= AGE_EXPIRED);
    if (!lck_atomic) begin
      assume (12'(lck_addr) + 12'(dwords) <= 12'd1024);
      assume (dwords <= 11'(READ_DW_MAX));
      assume (12'(lck_addr[6:2]) + 12'(dwords) <= 12'(READ_SPAN_DW));
      if (dwords == 11'd1) begin
        assume (lck_last_be == 4'h0);
      end else begin
        assume (lck_first_be != 4'h0 && lck_last_be != 4'h0);
      end
`ifdef NP_END_BOUND
      // The parser lets enables with holes through, and the pieces of such a read do not add
      // up to its byte count, so its last piece never ends it. The time bound takes the
      // contiguous enables that the PCIe rules ask for.
      if (dwords > 11'd2 || (dwords == 11'd2 && lck_addr[2])) begin
        assume (lck_first_be inside {4'hF, 4'hE, 4'hC, 4'h8});
        assume (lck_last_be inside {4'h1, 4'h3, 4'h7, 4'hF});
      end
`endif
    end else begin
      assume (lck_first_be == 4'hF && lck_last_be == ((dwords == 11'd1) ? 4'h0 : 4'hF));
      if (lck_kind_pick == 2'd3) begin
        assume (dwords == 11'd2 || dwords == 11'd4 || dwords == 11'd8);
      end else begin
        assume (dwords == 11'd1 || dwords == 11'd2);
      end
      // Natural alignment of the operand
      assume ((12'(lck_addr) & (12'(lck_kind_pick == 2'd3 ? dwords >> 1 : dwords) - 12'd1)) == '0);
      // An atomic leaves the lock stage without its entry only expired or toward a down side
      if (!lck_locked) assume (lck_age == AGE_EXPIRED || far_down);
    end
    if (lck_valid && lck_req.locked) assume (!held_q[lck_lock_pick]);
  end

  always_comb begin
    atm_dwords = (atm_size_pick == 2'd2) ? 3'd4 : (atm_size_pick == 2'd1) ? 3'd2 : 3'd1;
    atm_rd = '0;
    atm_rd.engine = 1'b1;
    atm_rd.orphan = atm_orphan;
    atm_rd.lck.locked = 1'b1;
    atm_rd.lck.lock_idx = LOCK_IDX_W'({1'b1, atm_lock_pick});
    atm_rd.lck.req.kind = KIND_MRD;
    atm_rd.lck.req.dest = DEST_CROSS;
    atm_rd.lck.req.age = atm_age;
    atm_rd.lck.req.hdr.fmt = FMT_3DW_NODATA;
    atm_rd.lck.req.hdr.typ = TYPE_MEM;
    atm_rd.lck.req.hdr.req_id = REQUESTER_ID;
    atm_rd.lck.req.hdr.tag = TAG_W'({1'b1, atm_count});
    atm_rd.lck.req.hdr.length = 10'(atm_dwords);
    atm_rd.lck.req.hdr.first_be = 4'hF;
    atm_rd.lck.req.hdr.last_be = (atm_dwords == 3'd1) ? 4'h0 : 4'hF;
    atm_rd.lck.req.hdr.addr = {52'd0, atm_addr, 4'h0};
    assume (atm_size_pick != 2'd3);
    assume (atm_age <= AGE_EXPIRED);
    if (atm_valid) assume (!held_q[{1'b1, atm_lock_pick}]);
  end

  // Far side down until the tracker has flushed, and silent meanwhile
  logic flush_done;
  logic far_down_q;

  always_ff @(posedge clk) begin
    if (!rst_n) far_down_q <= 1'b0;
    else far_down_q <= far_down;
  end

  always_comb begin
    if (far_down_q && !flush_done) assume (far_down);
  end

  // Completions: lane 0 may run over several beats, lane 1 starts in segment 1 and either
  // ends there with at most 5 dwords or goes on in lane 0
  xl_slot_t [N_SLOT-1:0] slot;
  logic                  open_q;

  always_comb begin
    for (int s = 0; s < N_SLOT; s++) begin
      slot[s]                     = '0;
      slot[s].hdr_valid           = cpl_valid[s];
      slot[s].dest                = DEST_CPL;
      slot[s].info.hdr            = cpl_hdr[s];
      slot[s].info.hdr.tag        = TAG_W'(cpl_hdr[s].tag[CPL_TAG_W-1:0]);
      slot[s].info.hdr.length     = 10'(cpl_hdr[s].length[CPL_LEN_W-1:0]);
      slot[s].info.hdr.byte_count = 12'(cpl_hdr[s].byte_count[CPL_COUNT_W-1:0]);
      slot[s].info.kind           = cpl_data[s] ? KIND_CPLD : KIND_CPL;
      slot[s].info.hdr.fmt        = cpl_data[s] ? FMT_3DW_DATA : FMT_3DW_NODATA;
      slot[s].info.hdr.typ        = TYPE_CPL;
      slot[s].info.extent_dw      = cpl_data[s] ? length_dw(slot[s].info.hdr.length) : 11'd0;
      slot[s].row_valid           = {1'b0, cpl_row[s]};
      slot[s].eop                 = cpl_eop[s];
      slot[s].eop_bad             = cpl_eop_bad[s];
    end
  end

  always_comb begin
    if (far_down) assume (cpl_valid == '0 && cpl_eop == '0 && cpl_row == '0);
    if (!cpl_eop[0]) assume (!cpl_eop_bad[0]);
    if (!cpl_eop[1]) assume (!cpl_eop_bad[1]);
    if (!cpl_valid[1]) assume (!cpl_eop[1] && !cpl_row[1]);
    if (cpl_valid[1]) begin
      if (cpl_valid[0] || open_q) assume (cpl_eop[0]);
      if (cpl_eop[1]) assume (!cpl_data[1] || length_dw(slot[1].info.hdr.length) <= 11'(FRAG_DW));
    end
    if (open_q) begin
      assume (!cpl_valid[0]);
    end else begin
      assume (cpl_valid[0] || (!cpl_eop[0] && !cpl_row[0]));
    end
    for (int s = 0; s < N_SLOT; s++) begin
      if (!cpl_data[s]) assume (!cpl_row[s] && (!cpl_valid[s] || cpl_eop[s]));
      assume (slot[s].info.hdr.tag < TAG_W'(N_TAG + 2));
      assume (cpl_hdr[s].req_id == BRIDGE_BDF ||
              (CPL_FOREIGN && cpl_hdr[s].req_id == REQUESTER_ID));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else if (cpl_valid[1] && !cpl_eop[1]) begin
      open_q <= 1'b1;
    end else if (cpl_valid[0] && !cpl_eop[0] && !cpl_valid[1]) begin
      open_q <= 1'b1;
    end else if (cpl_eop[0] || cpl_valid[0]) begin
      open_q <= 1'b0;
    end
  end

  // Rewriter: one piece at a time, a forwarded piece finishes with its rows read
  logic rw_busy_q;
  logic rw_forward_q;
  logic rw_cmd_ready;
  logic rw_rows_read;
  logic cmd_valid;
  rw_cmd_t cmd;
  logic cmd_take;

  assign rw_cmd_ready = (!rw_busy_q || rw_done) && rw_gate;
  assign rw_rows_read = rw_busy_q && rw_done && rw_forward_q;
  assign cmd_take = cmd_valid && rw_cmd_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rw_busy_q    <= 1'b0;
      rw_forward_q <= 1'b0;
    end else if (cmd_take) begin
      rw_busy_q    <= (cmd.action != ACT_DROP);
      rw_forward_q <= (cmd.action == ACT_FORWARD) && !cmd.rec.engine;
    end else if (rw_done) begin
      rw_busy_q <= 1'b0;
    end
  end

  // The age tick is cut from its counter in the script. Ticks come at least TICK_SPACING + 1
  // cycles apart.
  logic       age_tick;
  logic [3:0] tick_gap_q;

  always_ff @(posedge clk) begin
    if (!rst_n) tick_gap_q <= '0;
    else if (age_tick) tick_gap_q <= 4'd1;
    else if (tick_gap_q != '0 && tick_gap_q < 4'(TICK_SPACING)) tick_gap_q <= tick_gap_q + 4'd1;
    else tick_gap_q <= '0;
  end

  always_comb begin
    if (!rst_n) assume (!age_tick);
    if (tick_gap_q != '0) assume (!age_tick);
  end

`ifdef NP_END_BOUND
  // For the time bound the ticks come every TICK_PERIOD cycles, and the rewriter and the
  // abort path are never held back for more than READY_GAP cycles in a row
  logic [3:0] tick_wait_q;
  logic [3:0] cmd_wait_q;
  logic [3:0] abort_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_wait_q  <= '0;
      cmd_wait_q   <= '0;
      abort_wait_q <= '0;
    end else begin
      tick_wait_q  <= age_tick ? 4'd1 : tick_wait_q + 4'd1;
      cmd_wait_q   <= rw_cmd_ready ? 4'd0 : cmd_wait_q + 4'd1;
      abort_wait_q <= abort_ready ? 4'd0 : abort_wait_q + 4'd1;
    end
  end

  always_comb begin
    if (tick_wait_q >= 4'(TICK_PERIOD)) assume (age_tick);
    if (cmd_wait_q >= 4'(READY_GAP)) assume (rw_cmd_ready);
    if (abort_wait_q >= 4'(READY_GAP)) assume (abort_ready);
  end
`endif

  // Lock entries in use
  logic                       rel_valid;
  logic      [LOCK_IDX_W-1:0] rel_idx;
  logic      [    N_LOCK-1:0] engine_end;
  logic      [           1:0] abort_valid;
  rw_abort_t [           1:0] abort;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int e = 0; e < N_LOCK; e++) begin
        if (lck_take && lck_req.locked && lck_req.lock_idx == LOCK_IDX_W'(e)) held_q[e] <= 1'b1;
        else if (atm_take && atm_rd.lck.lock_idx == LOCK_IDX_W'(e)) held_q[e] <= 1'b1;
        else if (rel_valid && rel_idx == LOCK_IDX_W'(e)) held_q[e] <= 1'b0;
        else if (e >= 4 && (engine_end[e] ||
                 (cmd_take && cmd.rec.engine && cmd.action == ACT_FORWARD &&
                  cmd.rec.lock_idx == LOCK_IDX_W'(e))))
          held_q[e] <= 1'b0;
      end
    end
  end

  logic    np_valid;
  np_out_t np_out;
  logic [REG_DATA_W-1:0] regs_rdata;
  err_evt_t [N_SLOT-1:0] err_evt;
  rw_wr_t rw_wr;
  logic atm_log_ok;

  edy_np_track #(
      .N_WIN    (N_WIN_MIN),
      .N_TAG    (N_TAG),
      .N_LOCK   (N_LOCK),
      .QUAR_LOG2(4)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .lck_trk_np_valid   (lck_valid),
      .lck_trk_np         (lck_req),
      .trk_lck_np_ready   (lck_ready),
      .atm_trk_rd_valid   (atm_valid),
      .atm_trk_rd         (atm_rd),
      .trk_atm_rd_ready   (atm_ready),
      .trk_atm_end        (engine_end),
      .atm_trk_done       (1'b0),
      .atm_trk_done_win   ('0),
      .atm_trk_done_lut   (1'b0),
      .atm_trk_log        (1'b0),
      .trk_atm_log_ok     (atm_log_ok),
      .trk_lck_rel_valid  (rel_valid),
      .trk_lck_rel_idx    (rel_idx),
      .trk_tx_np_valid    (np_valid),
      .trk_tx_np          (np_out),
      .tx_trk_np_ready    (tx_ready),
      .xl_trk_slot        (slot),
      .oqx_trk_seq_count  ('0),
      .cfg_trk_cpl        (cfg),
      .regs_trk_req       ('0),
      .trk_regs_rdata     (regs_rdata),
      .regs_trk_timeout_us(16'd1),
      .oq_trk_inflight_inc('0),
      .oq_trk_inflight_win('0),
      .oq_trk_np_enq      ('0),
      .trk_oq_np_hold     (),
      .err_trk_req_down   (req_down),
      .err_trk_cpl_down   (far_down),
      .trk_oq_age_tick    (age_tick),
      .trk_err_evt        (err_evt),
      .trk_err_flush_done (flush_done),
      .trk_rw_wr          (rw_wr),
      .trk_rw_cmd_valid   (cmd_valid),
      .trk_rw_cmd         (cmd),
      .rw_trk_cmd_ready   (rw_cmd_ready),
      .rw_trk_rows_read   (rw_rows_read),
      .trk_rw_abort_valid (abort_valid),
      .trk_rw_abort       (abort),
      .rw_trk_abort_ready (abort_ready)
  );

endmodule
