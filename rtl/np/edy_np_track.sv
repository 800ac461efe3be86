// Non-posted tracker of one request path. We cut each crossing read into pieces of at
// most 512 bytes on 128-byte boundaries, and a piece leaves only with a tag, a record and a
// reassembly slot of its own, so completion space is reserved before the request goes out.
// Far completions are checked on both parser lanes against their tag, and the pieces of a
// read go to the rewriter in address order once whole or ended, with aborts of reads that
// sent nothing on a path of their own. Native atomics travel as one piece with their
// operands and hold their lock entry until the tag is free again. The reads of emulated
// atomics come from the atomic engine, and their data goes back to it.
module edy_np_track
  import edy_pkg::*;
  import edy_np_pkg::*;
#(
    parameter  int unsigned N_WIN     = N_WIN_DEF,
    parameter  int unsigned N_TAG     = N_TAG_DEF,
    parameter  int unsigned N_LOCK    = N_LOCK_DEF,
    parameter  int unsigned QUAR_LOG2 = 27,
    localparam int unsigned TAG_IDX_W = $clog2(N_TAG)
) (
    input logic clk,
    input logic rst_n,

    // Requests from the lock stage
    input  logic     lck_trk_np_valid,
    input  lck_req_t lck_trk_np,
    output logic     trk_lck_np_ready,

    // Atomic engine: its reads and its finished atomics
    input  logic                       atm_trk_rd_valid,
    input  split_in_t                  atm_trk_rd,
    output logic                       trk_atm_rd_ready,
    output logic       [   N_LOCK-1:0] trk_atm_end,
    input  logic                       atm_trk_done,
    input  logic       [WIN_IDX_W-1:0] atm_trk_done_win,
    input  logic                       atm_trk_log,
    // Only the fields of a timeout log are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  np_record_t                 atm_trk_log_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       trk_atm_log_ok,

    // Lock entries of native atomics
    output logic                  trk_lck_rel_valid,
    output logic [LOCK_IDX_W-1:0] trk_lck_rel_idx,

    // Requests toward the far egress
    output logic    trk_tx_np_valid,
    output np_out_t trk_tx_np,
    input  logic    tx_trk_np_ready,

    // Completions from the far translation; the rows go to the rewriter
    /* verilator lint_off UNUSEDSIGNAL */
    input xl_slot_t [N_SLOT-1:0] xl_trk_slot,
    /* verilator lint_on UNUSEDSIGNAL */

    // Only the far side's bdf, read request size, RCB and tag enable are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_t      oqx_trk_seq_count,
    input cfg_side_t cfg_trk_cpl,

    // Registers and timeout; the in-flight counts are read only
    input  reg_req_t                  regs_trk_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     [REG_DATA_W-1:0] trk_regs_rdata,
    input  logic     [          15:0] regs_trk_timeout_us,

    input logic [N_SLOT-1:0]                oq_trk_inflight_inc,
    input logic [N_SLOT-1:0][WIN_IDX_W-1:0] oq_trk_inflight_win,

    input logic err_trk_req_down,
    input logic err_trk_cpl_down,

    output logic                  trk_oq_age_tick,
    output err_evt_t [N_SLOT-1:0] trk_err_evt,
    output logic                  trk_err_flush_done,

    // Toward the rewriter
    output rw_wr_t  trk_rw_wr,
    output logic    trk_rw_cmd_valid,
    output rw_cmd_t trk_rw_cmd,
    input  logic    rw_trk_cmd_ready,
    input  logic    rw_trk_rows_read,

    // Completer aborts of reads that sent nothing yet, two per cycle
    output logic      [1:0] trk_rw_abort_valid,
    output rw_abort_t [1:0] trk_rw_abort,
    input  logic            rw_trk_abort_ready
);

  localparam int unsigned US_CYCLES = 533;
  localparam int unsigned LOCK_SEL_W = $clog2(N_LOCK);
  localparam int unsigned INFLIGHT_W = 16;
  localparam logic [1:0] QUAR_DONE = 2'd2;

  if (N_TAG < N_TAG_MIN || N_TAG > N_TAG_MAX || (N_TAG & (N_TAG - 1)) != 0) begin : g_tag_check
    $error("edy_np_track: N_TAG must be a power of two in range");
  end

  // Timeout and quarantine ticks

  // An eighth of a microsecond is 66.625 cycles. We add 8 per cycle and wrap at 533, so
  // ticks come 66 or 67 cycles apart and exactly eight fall in each microsecond.
  logic [ 9:0] eighth_acc_q;
  logic        eighth_tick;
  logic [15:0] eighth_count_q;
  logic [15:0] timeout_eighths;
  logic        age_tick_q;
  localparam int unsigned QUAR_LOW_W = QUAR_LOG2 / 2;
  localparam int unsigned QUAR_HIGH_W = QUAR_LOG2 - QUAR_LOW_W;

  logic [ QUAR_LOW_W-1:0] quar_low_q;
  logic [QUAR_HIGH_W-1:0] quar_high_q;
  logic                   quar_carry_q;
  logic                   quar_tick;

  assign eighth_tick = (eighth_acc_q >= 10'(US_CYCLES - 8));
  assign timeout_eighths = (regs_trk_timeout_us == '0) ? 16'd1 : regs_trk_timeout_us;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eighth_acc_q <= '0;
    end else if (eighth_tick) begin
      eighth_acc_q <= eighth_acc_q + 10'd8 - 10'(US_CYCLES);
    end else begin
      eighth_acc_q <= eighth_acc_q + 10'd8;
    end
  end

  // One age tick per timeout/8, that is per timeout_us eighths of a microsecond
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eighth_count_q <= '0;
      age_tick_q     <= 1'b0;
    end else begin
      age_tick_q <= 1'b0;
      if (eighth_tick) begin
        if (eighth_count_q + 16'd1 >= timeout_eighths) begin
          eighth_count_q <= '0;
          age_tick_q     <= 1'b1;
        end else begin
          eighth_count_q <= eighth_count_q + 16'd1;
        end
      end
    end
  end

  assign trk_oq_age_tick = age_tick_q;

  // The quarantine period counts in two halves, the upper one a cycle behind, to keep the
  // carry chain short. The tick still comes once every 2^QUAR_LOG2 cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quar_low_q   <= '0;
      quar_high_q  <= '0;
      quar_carry_q <= 1'b0;
      quar_tick    <= 1'b0;
    end else begin
      quar_low_q   <= quar_low_q + 1'b1;
      quar_carry_q <= &quar_low_q;
      if (quar_carry_q) begin
        quar_high_q <= quar_high_q + 1'b1;
      end
      quar_tick <= (&quar_low_q) && (&quar_high_q);
    end
  end

  // Per-tag state

  logic        [     N_TAG-1:0]                tag_alloc_q;
  logic        [     N_TAG-1:0]                tag_lock_q;
  logic        [     N_TAG-1:0]                tag_far_open_q;
  logic        [     N_TAG-1:0]                tag_landed_q;
  logic        [     N_TAG-1:0]                tag_ended_q;
  logic        [     N_TAG-1:0]                tag_bridge_end_q;
  logic        [     N_TAG-1:0]                tag_timed_out_q;
  cpl_status_e [     N_TAG-1:0]                tag_status_q;
  logic        [     N_TAG-1:0]                tag_poison_q;
  logic        [     N_TAG-1:0]                tag_orphan_q;
  logic        [     N_TAG-1:0]                tag_head_q;
  logic        [     N_TAG-1:0]                tag_lead_q;
  logic        [     N_TAG-1:0]                tag_head_discard_q;
  logic        [     N_TAG-1:0]                tag_served_q;
  logic        [     N_TAG-1:0]                tag_token_wait_q;
  logic        [     N_TAG-1:0]                tag_token_discard_q;
  logic        [     N_TAG-1:0]                tag_passed_q;
  logic        [     N_TAG-1:0]                tag_last_q;
  logic        [     N_TAG-1:0]                tag_cut_q;
  logic        [     N_TAG-1:0]                tag_next_valid_q;
  logic        [     N_TAG-1:0][TAG_IDX_W-1:0] tag_next_q;
  logic        [     N_TAG-1:0]                tag_head_frag_q;
  logic        [     N_TAG-1:0]                tag_tail_frag_q;
  logic        [     N_TAG-1:0][          1:0] tag_quar_q;
  logic        [     N_TAG-1:0][    AGE_W-1:0] tag_age_q;
  logic        [     N_TAG-1:0][          9:0] tag_remaining_q;
  logic        [     N_TAG-1:0][          9:0] tag_rel_next_q;
  np_record_t  [     N_TAG-1:0]                tag_record_q;

  // Splitter
  logic                                        split_issue;
  logic        [ TAG_IDX_W-1:0]                split_tag;
  np_record_t                                  split_record;
  logic        [     AGE_W-1:0]                split_age;
  logic                                        split_orphan;
  logic                                        split_head;
  logic                                        split_lead;
  logic                                        split_last;
  logic        [ TAG_IDX_W-1:0]                split_prev;
  logic                                        split_link;
  logic                                        split_cut_done;
  logic                                        split_cut_mark;
  logic                                        split_abort_go;
  logic                                        split_log;
  logic                                        split_log_ok;
  logic                                        abt_lane_free;
  rw_cmd_t                                     split_abort_cmd;
  logic                                        split_finished;
  logic        [ WIN_IDX_W-1:0]                split_win;
  logic                                        split_locked;
  logic                                        split_engine;
  logic        [LOCK_IDX_W-1:0]                split_lock_idx;
  logic                                        split_busy;

  // Service stages, declared early for the splitter stall
  logic                                        look_valid_q;
  logic        [ TAG_IDX_W-1:0]                look_tag_q;
  logic                                        svc_valid_q;
  logic        [ TAG_IDX_W-1:0]                svc_tag_q;
  logic        [           1:0]                abt_valid_q;
  logic        [           1:0][TAG_IDX_W-1:0] abt_tag_q;

  edy_np_split #(
      .N_TAG(N_TAG)
  ) u_split (
      .clk                (clk),
      .rst_n              (rst_n),
      .lck_trk_np_valid   (lck_trk_np_valid),
      .lck_trk_np         (lck_trk_np),
      .trk_lck_np_ready   (trk_lck_np_ready),
      .atm_trk_rd_valid   (atm_trk_rd_valid),
      .atm_trk_rd         (atm_trk_rd),
      .trk_atm_rd_ready   (trk_atm_rd_ready),
      .trk_tx_np_valid    (trk_tx_np_valid),
      .trk_tx_np          (trk_tx_np),
      .tx_trk_np_ready    (tx_trk_np_ready),
      .cfg_trk_cpl        (cfg_trk_cpl),
      .oqx_trk_seq_count  (oqx_trk_seq_count),
      .err_trk_req_down   (err_trk_req_down),
      .err_trk_cpl_down   (err_trk_cpl_down),
      .age_tick_q         (age_tick_q),
      .tag_alloc_q        (tag_alloc_q),
      .tag_token_wait_q   (tag_token_wait_q),
      .tag_token_discard_q(tag_token_discard_q),
      .svc_valid_q        (svc_valid_q),
      .svc_tag_q          (svc_tag_q),
      .stage_valid_q      ({look_valid_q, abt_valid_q}),
      .stage_tag_q        ({look_tag_q, abt_tag_q}),
      .rw_trk_cmd_ready   (rw_trk_cmd_ready),
      .abt_lane_free      (abt_lane_free),
      .split_issue        (split_issue),
      .split_tag          (split_tag),
      .split_record       (split_record),
      .split_age          (split_age),
      .split_orphan       (split_orphan),
      .split_head         (split_head),
      .split_lead         (split_lead),
      .split_last         (split_last),
      .split_prev         (split_prev),
      .split_link         (split_link),
      .split_cut_done     (split_cut_done),
      .split_cut_mark     (split_cut_mark),
      .split_abort_go     (split_abort_go),
      .split_log          (split_log),
      .split_log_ok       (split_log_ok),
      .split_abort_cmd    (split_abort_cmd),
      .split_finished     (split_finished),
      .split_win          (split_win),
      .split_locked       (split_locked),
      .split_engine       (split_engine),
      .split_lock_idx     (split_lock_idx),
      .split_busy         (split_busy)
  );

  // Completion lanes
  slot_event_t [N_SLOT-1:0] slot_event;
  err_evt_t    [N_SLOT-1:0] lane_evt;

  edy_np_match #(
      .N_TAG(N_TAG)
  ) u_match (
      .clk            (clk),
      .rst_n          (rst_n),
      .xl_trk_slot    (xl_trk_slot),
      .cfg_trk_cpl    (cfg_trk_cpl),
      .tag_record_q   (tag_record_q),
      .tag_alloc_q    (tag_alloc_q),
      .tag_far_open_q (tag_far_open_q),
      .tag_ended_q    (tag_ended_q),
      .tag_remaining_q(tag_remaining_q),
      .tag_rel_next_q (tag_rel_next_q),
      .slot_event     (slot_event),
      .lane_evt       (lane_evt),
      .trk_rw_wr      (trk_rw_wr)
  );

  // Service: pieces to the rewriter in chain order

  logic     [    N_TAG-1:0] svc_request;
  logic                     svc_pick_valid;
  logic     [TAG_IDX_W-1:0] svc_pick_tag;
  logic                     svc_take;
  logic                     svc_fire;
  rw_cmd_t                  svc_cmd;
  logic                     svc_discard;
  logic                     svc_log;
  logic                     svc_log_ok;
  logic                     svc_request_done;
  err_evt_t                 svc_evt;

  // A read that ends before any of it was handed on is answered on the abort path. Every
  // other piece keeps the one service path, so its end follows its earlier completions.
  logic     [    N_TAG-1:0] abortable;
  logic     [    N_TAG-1:0] in_service;

  always_comb begin
    in_service = '0;
    if (svc_valid_q) in_service[svc_tag_q] = 1'b1;
    if (look_valid_q) in_service[look_tag_q] = 1'b1;
    for (int h = 0; h < 2; h++) begin
      if (abt_valid_q[h]) in_service[abt_tag_q[h]] = 1'b1;
    end
    for (int t = 0; t < N_TAG; t++) begin
      abortable[t] = tag_alloc_q[t] && tag_lead_q[t] && !tag_served_q[t] && tag_ended_q[t] &&
                     tag_bridge_end_q[t] && !tag_timed_out_q[t] && !tag_orphan_q[t];
      svc_request[t] = tag_alloc_q[t] && tag_head_q[t] && !tag_served_q[t] &&
                       (tag_landed_q[t] || tag_ended_q[t] || tag_head_discard_q[t]) &&
                       !abortable[t] && !in_service[t];
    end
  end

  edy_np_pick #(
      .N(N_TAG)
  ) u_svc_pick (
      .clk         (clk),
      .rst_n       (rst_n),
      .pick_request(svc_request),
      .pick_take   (svc_take),
      .pick_valid  (svc_pick_valid),
      .pick_index  (svc_pick_tag)
  );

  // The service has two stages. The first reads what the second needs from the tag
  // state, so the second fires from flops. A piece's facts stay put while it waits: the
  // splitter does not link to it, and an ended or landed piece changes no more, except
  // that a requester going down turns it into a drop.
  logic                     look_move;
  rw_cmd_t                  look_cmd;
  err_evt_t                 look_evt;
  logic                     look_log;
  rw_cmd_t                  svc_cmd_q;
  err_evt_t                 svc_evt_q;
  logic                     svc_log_q;
  logic                     svc_last_q;
  logic                     svc_next_valid_q;
  logic     [TAG_IDX_W-1:0] svc_next_q;
  logic                     svc_engine_data;

  assign look_move = look_valid_q && (!svc_valid_q || svc_fire);
  assign svc_take  = svc_pick_valid && (!look_valid_q || look_move);

  always_comb begin
    logic [TAG_IDX_W-1:0] t;
    t                  = look_tag_q;
    look_cmd           = '0;
    look_cmd.rec       = tag_record_q[t];
    look_cmd.slot      = TAG_W'(t);
    look_cmd.poisoned  = tag_poison_q[t];
    look_cmd.head_frag = tag_head_frag_q[t];
    look_cmd.tail_frag = tag_tail_frag_q[t];
    look_cmd.status    = CPL_SC;
    // The data of an engine read goes to the engine even for an orphan, because the
    // write of an emulated atomic is sent whatever happens to its requester
    if (tag_record_q[t].engine && !tag_ended_q[t]) begin
      look_cmd.action = ACT_FORWARD;
    end else if (tag_head_discard_q[t] || tag_orphan_q[t] || err_trk_req_down) begin
      look_cmd.action = ACT_DROP;
    end else if (tag_ended_q[t]) begin
      look_cmd.action   = ACT_END;
      look_cmd.status   = tag_status_q[t];
      look_cmd.no_stamp = tag_bridge_end_q[t];
    end else begin
      look_cmd.action     = ACT_FORWARD;
      look_cmd.abort_tail = tag_cut_q[t];
    end

    look_log                = (look_cmd.action == ACT_END) && tag_timed_out_q[t];
    look_evt                = '0;
    look_evt.valid          = 1'b1;
    look_evt.typ            = ERR_CPL_TIMEOUT;
    look_evt.hdr.fmt        = FMT_3DW_NODATA;
    look_evt.hdr.typ        = TYPE_MEM;
    look_evt.hdr.tc         = tag_record_q[t].tc;
    look_evt.hdr.attr       = tag_record_q[t].attr;
    look_evt.hdr.req_id     = cfg_trk_cpl.bdf;
    look_evt.hdr.tag        = TAG_W'(t);
    look_evt.hdr.addr[6:0]  = tag_record_q[t].start_addr;
    look_evt.hdr.byte_count = 12'(tag_record_q[t].piece_bytes);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_valid_q <= 1'b0;
      look_tag_q   <= '0;
    end else if (!look_valid_q || look_move) begin
      look_valid_q <= svc_pick_valid;
      look_tag_q   <= svc_pick_tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      svc_valid_q      <= 1'b0;
      svc_tag_q        <= '0;
      svc_cmd_q        <= '0;
      svc_evt_q        <= '0;
      svc_log_q        <= 1'b0;
      svc_last_q       <= 1'b0;
      svc_next_valid_q <= 1'b0;
      svc_next_q       <= '0;
    end else if (!svc_valid_q || svc_fire) begin
      svc_valid_q      <= look_valid_q;
      svc_tag_q        <= look_tag_q;
      svc_cmd_q        <= look_cmd;
      svc_evt_q        <= look_evt;
      svc_log_q        <= look_log;
      svc_last_q       <= tag_last_q[look_tag_q];
      svc_next_valid_q <= tag_next_valid_q[look_tag_q];
      svc_next_q       <= tag_next_q[look_tag_q];
    end else if (err_trk_req_down && !svc_engine_data) begin
      svc_cmd_q.action <= ACT_DROP;
      svc_log_q        <= 1'b0;
    end
  end

  // Engine data is never dropped, and it finishes nothing toward the requester
  assign svc_engine_data = svc_cmd_q.rec.engine && (svc_cmd_q.action == ACT_FORWARD);

  always_comb begin
    svc_discard = (svc_cmd_q.action == ACT_DROP) || (err_trk_req_down && !svc_engine_data);
    svc_cmd     = svc_cmd_q;
    if (err_trk_req_down && !svc_engine_data) begin
      svc_cmd.action = ACT_DROP;
    end
    svc_log          = svc_valid_q && svc_log_q && !err_trk_req_down;
    svc_evt          = svc_evt_q;
    svc_request_done = svc_last_q && !svc_engine_data;
  end

  // Abort service: even and odd tags each have a picker and a stage, so two aborts leave
  // per cycle and a full table toward a failed side drains in half the time
  localparam int unsigned HALF_TAG = N_TAG / 2;
  localparam int unsigned HALF_IDX_W = TAG_IDX_W - 1;
  localparam int unsigned HALF_GROUP = (HALF_TAG >= 32) ? 16 : 8;

  logic [1:0]                 abt_pick_valid;
  logic [1:0][HALF_IDX_W-1:0] abt_pick_index;
  logic [1:0]                 abt_take;
  logic [1:0]                 abt_fire;
  logic [1:0]                 abt_drop;
  logic [1:0]                 abt_done;
  logic [1:0]                 abt_out_valid;

  for (genvar h = 0; h < 2; h++) begin : g_abt
    logic [HALF_TAG-1:0] request;

    always_comb begin
      for (int i = 0; i < HALF_TAG; i++) begin
        request[i] = abortable[2*i+h] && !in_service[2*i+h];
      end
    end

    edy_np_pick #(
        .N    (HALF_TAG),
        .GROUP(HALF_GROUP)
    ) u_abt_pick (
        .clk         (clk),
        .rst_n       (rst_n),
        .pick_request(request),
        .pick_take   (abt_take[h]),
        .pick_valid  (abt_pick_valid[h]),
        .pick_index  (abt_pick_index[h])
    );

    assign abt_take[h] = abt_pick_valid[h] && (!abt_valid_q[h] || abt_fire[h]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        abt_valid_q[h] <= 1'b0;
        abt_tag_q[h]   <= '0;
      end else if (!abt_valid_q[h] || abt_fire[h]) begin
        abt_valid_q[h] <= abt_pick_valid[h];
        abt_tag_q[h]   <= {abt_pick_index[h], 1'(h)};
      end
    end

    // A requester that went down meanwhile gets nothing
    assign abt_drop[h] = tag_orphan_q[abt_tag_q[h]] || err_trk_req_down;
    assign abt_fire[h] = abt_valid_q[h] && (abt_drop[h] || rw_trk_abort_ready);
    assign abt_done[h] = abt_fire[h] && tag_last_q[abt_tag_q[h]];

    assign abt_out_valid[h] = abt_valid_q[h] && !abt_drop[h];
  end

  // A tagless abort of a request with nothing issued takes a lane that no stage uses
  logic      lead_abort;
  rw_abort_t lead_record;

  assign lead_abort = split_abort_go && split_lead;
  assign abt_lane_free = rw_trk_abort_ready && (abt_out_valid != 2'b11);
  assign lead_record.rec = split_abort_cmd.rec;
  assign lead_record.status = split_abort_cmd.status;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      trk_rw_abort_valid[h]  = abt_out_valid[h];
      trk_rw_abort[h].rec    = tag_record_q[abt_tag_q[h]];
      trk_rw_abort[h].status = tag_status_q[abt_tag_q[h]];
    end
    if (lead_abort && !abt_out_valid[1]) begin
      trk_rw_abort_valid[1] = 1'b1;
      trk_rw_abort[1]       = lead_record;
    end else if (lead_abort && !abt_out_valid[0]) begin
      trk_rw_abort_valid[0] = 1'b1;
      trk_rw_abort[0]       = lead_record;
    end
  end

  // A timeout log is held for one free event slot, and the next timeout from the same
  // source waits for it. Taking the slot from a register keeps the lane checks out of the
  // service path. The service, the splitter's expired requests and the engine's atomics
  // each have a slot, so each waits on its own flop only.
  err_evt_t held_evt_q;
  logic     held_valid_q;
  err_evt_t split_held_evt_q;
  logic     split_held_q;
  err_evt_t atm_held_evt_q;
  logic     atm_held_q;
  logic     split_log_fire;
  err_evt_t split_evt;
  err_evt_t atm_evt;

  assign svc_log_ok = !svc_log || !held_valid_q;
  assign split_log_ok = !split_held_q;
  assign split_log_fire = split_log && split_finished;
  assign trk_atm_log_ok = !atm_held_q;

  always_comb begin
    split_evt                = '0;
    split_evt.valid          = 1'b1;
    split_evt.typ            = ERR_CPL_TIMEOUT;
    split_evt.hdr.fmt        = FMT_3DW_NODATA;
    split_evt.hdr.typ        = TYPE_MEM;
    split_evt.hdr.tc         = split_abort_cmd.rec.tc;
    split_evt.hdr.attr       = split_abort_cmd.rec.attr;
    split_evt.hdr.req_id     = cfg_trk_cpl.bdf;
    split_evt.hdr.addr[6:0]  = split_abort_cmd.rec.start_addr;
    split_evt.hdr.byte_count = split_abort_cmd.rec.orig_remaining[11:0];
    atm_evt                  = split_evt;
    atm_evt.hdr.tc           = atm_trk_log_rec.tc;
    atm_evt.hdr.attr         = atm_trk_log_rec.attr;
    atm_evt.hdr.addr[6:0]    = atm_trk_log_rec.start_addr;
    atm_evt.hdr.byte_count   = 12'(atm_trk_log_rec.piece_bytes);
  end
  assign svc_fire = svc_valid_q && rw_trk_cmd_ready && svc_log_ok;

  // Command port: served pieces first, then the splitter's tagless aborts
  assign trk_rw_cmd_valid = (svc_valid_q && svc_log_ok) ||
                            (split_abort_go && !split_lead && !svc_valid_q);
  assign trk_rw_cmd = svc_valid_q ? svc_cmd : split_abort_cmd;

  // Error events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_err_evt      <= '0;
      held_evt_q       <= '0;
      held_valid_q     <= 1'b0;
      split_held_evt_q <= '0;
      split_held_q     <= 1'b0;
      atm_held_evt_q   <= '0;
      atm_held_q       <= 1'b0;
    end else begin
      logic     [2:0] pending;
      err_evt_t [2:0] held;
      logic     [1:0] free;
      pending = {atm_held_q, split_held_q, held_valid_q};
      held    = {atm_held_evt_q, split_held_evt_q, held_evt_q};
      free    = {!lane_evt[1].valid, !lane_evt[0].valid};
      trk_err_evt <= lane_evt;

      // Held logs fill the free lanes, lane 1 first
      for (int k = 0; k < 3; k++) begin
        if (pending[k] && free[1]) begin
          trk_err_evt[1] <= held[k];
          free[1] = 1'b0;
          pending[k] = 1'b0;
        end else if (pending[k] && free[0]) begin
          trk_err_evt[0] <= held[k];
          free[0] = 1'b0;
          pending[k] = 1'b0;
        end
      end
      held_valid_q <= pending[0];
      split_held_q <= pending[1];
      atm_held_q   <= pending[2];

      if (svc_fire && svc_log) begin
        held_evt_q   <= svc_evt;
        held_valid_q <= 1'b1;
      end
      if (split_log_fire) begin
        split_held_evt_q <= split_evt;
        split_held_q     <= 1'b1;
      end
      if (atm_trk_log) begin
        atm_held_evt_q <= atm_evt;
        atm_held_q     <= 1'b1;
      end
    end
  end

  // The slot of the piece being rewritten stays taken until the rewriter has read its rows,
  // because a reused tag would overwrite them while the egress holds the rewriter back
  logic                 reading_valid_q;
  logic [TAG_IDX_W-1:0] reading_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_valid_q <= 1'b0;
      reading_tag_q   <= '0;
    end else if (svc_fire && svc_cmd.action == ACT_FORWARD) begin
      reading_valid_q <= 1'b1;
      reading_tag_q   <= svc_tag_q;
    end else if (rw_trk_rows_read) begin
      reading_valid_q <= 1'b0;
    end
  end

  // A tag is quiet once served, its token passed, its rows read out, and no late
  // completion can come. A native atomic gives its lock entry back then, one per cycle,
  // so after a timeout the line stays locked until the quarantine ends.
  logic [N_TAG-1:0] tag_quiet;

  always_comb begin
    for (int t = 0; t < N_TAG; t++) begin
      tag_quiet[t] = tag_alloc_q[t] && tag_served_q[t] && tag_passed_q[t] &&
                     !(reading_valid_q && reading_tag_q == TAG_IDX_W'(t)) &&
                     (!tag_far_open_q[t] || tag_quar_q[t] == QUAR_DONE);
    end
  end

  logic                 lock_pick_valid;
  logic [TAG_IDX_W-1:0] lock_pick_tag;
  logic                 lock_take;
  logic                 split_release;

  edy_np_pick #(
      .N(N_TAG)
  ) u_lock_pick (
      .clk         (clk),
      .rst_n       (rst_n),
      .pick_request(tag_quiet & tag_lock_q),
      .pick_take   (lock_take),
      .pick_valid  (lock_pick_valid),
      .pick_index  (lock_pick_tag)
  );

  // A native atomic that ends in the splitter without a tag releases at once
  assign split_release = split_finished && split_locked && !split_engine;
  assign lock_take = lock_pick_valid && !split_release;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_lck_rel_valid <= 1'b0;
      trk_lck_rel_idx   <= '0;
    end else begin
      trk_lck_rel_valid <= split_release || lock_take;
      trk_lck_rel_idx   <= split_release ? split_lock_idx : tag_record_q[lock_pick_tag].lock_idx;
    end
  end

  // The engine hears of every emulated atomic whose read ends without data. The
  // requester's answer has then been sent by us.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_atm_end <= '0;
    end else begin
      trk_atm_end <= '0;
      if (split_finished && split_engine) begin
        trk_atm_end[LOCK_SEL_W'(split_lock_idx)] <= 1'b1;
      end
      if (svc_fire && svc_cmd_q.rec.engine && !svc_engine_data) begin
        trk_atm_end[LOCK_SEL_W'(svc_cmd_q.rec.lock_idx)] <= 1'b1;
      end
      for (int h = 0; h < 2; h++) begin
        if (abt_fire[h] && tag_record_q[abt_tag_q[h]].engine) begin
          trk_atm_end[LOCK_SEL_W'(tag_record_q[abt_tag_q[h]].lock_idx)] <= 1'b1;
        end
      end
    end
  end

  // Tag state updates

  logic svc_token_discard;
  assign svc_token_discard = svc_discard || (svc_cmd.action == ACT_END);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_alloc_q         <= '0;
      tag_lock_q          <= '0;
      tag_far_open_q      <= '0;
      tag_landed_q        <= '0;
      tag_ended_q         <= '0;
      tag_bridge_end_q    <= '0;
      tag_timed_out_q     <= '0;
      tag_status_q        <= '0;
      tag_poison_q        <= '0;
      tag_orphan_q        <= '0;
      tag_head_q          <= '0;
      tag_lead_q          <= '0;
      tag_head_discard_q  <= '0;
      tag_served_q        <= '0;
      tag_token_wait_q    <= '0;
      tag_token_discard_q <= '0;
      tag_passed_q        <= '0;
      tag_last_q          <= '0;
      tag_cut_q           <= '0;
      tag_next_valid_q    <= '0;
      tag_next_q          <= '0;
      tag_head_frag_q     <= '0;
      tag_tail_frag_q     <= '0;
      tag_quar_q          <= '0;
      tag_age_q           <= '0;
      tag_remaining_q     <= '0;
      tag_rel_next_q      <= '0;
      for (int t = 0; t < N_TAG; t++) begin
        tag_record_q[t] <= '0;
      end
    end else begin
      for (int t = 0; t < N_TAG; t++) begin
        logic [TAG_IDX_W-1:0] index;
        index = TAG_IDX_W'(t);

        // Release once served, token passed, rows read out, and no late completion can come
        if (tag_quiet[t] && !tag_lock_q[t]) begin
          tag_alloc_q[t] <= 1'b0;
        end
        if (lock_take && lock_pick_tag == index) begin
          tag_lock_q[t] <= 1'b0;
        end

        // Quarantine of a served tag whose far request may still answer
        if (quar_tick && tag_alloc_q[t] && tag_served_q[t] && tag_passed_q[t] &&
            tag_far_open_q[t] && tag_quar_q[t] != QUAR_DONE) begin
          tag_quar_q[t] <= tag_quar_q[t] + 2'd1;
        end

        // Ageing of waiting pieces
        if (age_tick_q && tag_alloc_q[t] && !tag_served_q[t] && !tag_landed_q[t] &&
            !tag_ended_q[t] && tag_far_open_q[t]) begin
          tag_age_q[t] <= tag_age_q[t] + 1'b1;
          if (tag_age_q[t] + 1'b1 >= AGE_EXPIRED) begin
            tag_ended_q[t]      <= 1'b1;
            tag_timed_out_q[t]  <= 1'b1;
            tag_bridge_end_q[t] <= 1'b1;
            tag_status_q[t]     <= CPL_CA;
          end
        end

        // Requester side down
        if (err_trk_req_down && tag_alloc_q[t]) begin
          tag_orphan_q[t] <= 1'b1;
        end

        // Completion lanes, in stream order
        for (int s = 0; s < N_SLOT; s++) begin
          if (slot_event[s].valid && slot_event[s].tag == TAG_W'(t)) begin
            if (slot_event[s].hdr_update) begin
              if (slot_event[s].result.consume) begin
                tag_remaining_q[t] <= slot_event[s].new_remaining;
                tag_rel_next_q[t]  <= slot_event[s].new_rel_next;
              end
              if (slot_event[s].result.write && slot_event[s].poisoned) begin
                tag_poison_q[t] <= 1'b1;
              end
              if (slot_event[s].result.status_end) begin
                tag_ended_q[t]    <= 1'b1;
                tag_status_q[t]   <= slot_event[s].result.status;
                tag_far_open_q[t] <= 1'b0;
              end
              if (slot_event[s].result.bad_end) begin
                tag_ended_q[t]      <= 1'b1;
                tag_bridge_end_q[t] <= 1'b1;
                tag_status_q[t]     <= CPL_CA;
              end
              if (slot_event[s].frag) begin
                if (slot_event[s].frag_tail) begin
                  tag_tail_frag_q[t] <= 1'b1;
                end else begin
                  tag_head_frag_q[t] <= 1'b1;
                end
              end
            end
            if (slot_event[s].eop) begin
              if (slot_event[s].land) begin
                tag_landed_q[t] <= 1'b1;
              end
              if (slot_event[s].eop_end) begin
                tag_ended_q[t]      <= 1'b1;
                tag_bridge_end_q[t] <= 1'b1;
                tag_status_q[t]     <= CPL_CA;
              end
              if (slot_event[s].far_close) begin
                tag_far_open_q[t] <= 1'b0;
              end
            end
          end
        end

        // Far side down: outstanding pieces end with completer abort
        if (err_trk_cpl_down && tag_alloc_q[t]) begin
          tag_far_open_q[t] <= 1'b0;
          if (!tag_landed_q[t] && !tag_ended_q[t]) begin
            tag_ended_q[t]      <= 1'b1;
            tag_bridge_end_q[t] <= 1'b1;
            tag_status_q[t]     <= CPL_CA;
          end
        end

        // Service
        if (svc_fire && svc_tag_q == index) begin
          tag_served_q[t] <= 1'b1;
          if (tag_last_q[t] || tag_next_valid_q[t]) begin
            tag_passed_q[t] <= 1'b1;
          end else begin
            tag_token_wait_q[t]    <= 1'b1;
            tag_token_discard_q[t] <= svc_token_discard;
          end
        end
        if (svc_fire && !svc_last_q && svc_next_valid_q && svc_next_q == index) begin
          tag_head_q[t]         <= 1'b1;
          tag_head_discard_q[t] <= svc_token_discard;
        end

        // Abort service ends the read, so the rest of its chain is discarded
        for (int h = 0; h < 2; h++) begin
          if (abt_fire[h] && abt_tag_q[h] == index) begin
            tag_served_q[t] <= 1'b1;
            if (tag_last_q[t] || tag_next_valid_q[t]) begin
              tag_passed_q[t] <= 1'b1;
            end else begin
              tag_token_wait_q[t]    <= 1'b1;
              tag_token_discard_q[t] <= 1'b1;
            end
          end
          if (abt_fire[h] && !tag_last_q[abt_tag_q[h]] && tag_next_valid_q[abt_tag_q[h]] &&
              tag_next_q[abt_tag_q[h]] == index) begin
            tag_head_q[t]         <= 1'b1;
            tag_head_discard_q[t] <= 1'b1;
          end
        end

        // Splitter: link to the previous piece, or cut the chain after it
        if (split_prev == index && split_link) begin
          if (tag_token_wait_q[t]) begin
            tag_token_wait_q[t] <= 1'b0;
            tag_passed_q[t]     <= 1'b1;
          end else begin
            tag_next_valid_q[t] <= 1'b1;
            tag_next_q[t]       <= split_tag;
          end
        end
        if (split_prev == index && split_cut_done) begin
          if (tag_token_wait_q[t]) begin
            tag_token_wait_q[t] <= 1'b0;
            tag_passed_q[t]     <= 1'b1;
          end else begin
            tag_last_q[t] <= 1'b1;
            tag_cut_q[t]  <= split_cut_mark;
          end
        end

        // Allocation of a new piece
        if (split_issue && split_tag == index) begin
          tag_alloc_q[t] <= 1'b1;
          tag_lock_q[t] <= split_record.locked && !split_record.engine;
          tag_far_open_q[t] <= 1'b1;
          tag_landed_q[t] <= 1'b0;
          tag_ended_q[t] <= 1'b0;
          tag_bridge_end_q[t] <= 1'b0;
          tag_timed_out_q[t] <= 1'b0;
          tag_status_q[t] <= CPL_SC;
          tag_poison_q[t] <= 1'b0;
          tag_orphan_q[t] <= split_orphan;
          tag_head_q[t] <= split_head;
          tag_lead_q[t] <= split_lead;
          tag_head_discard_q[t] <= 1'b0;
          tag_served_q[t] <= 1'b0;
          tag_token_wait_q[t] <= 1'b0;
          tag_token_discard_q[t] <= 1'b0;
          tag_passed_q[t] <= 1'b0;
          tag_last_q[t] <= split_last;
          tag_cut_q[t] <= 1'b0;
          tag_next_valid_q[t] <= 1'b0;
          tag_head_frag_q[t] <= 1'b0;
          tag_tail_frag_q[t] <= 1'b0;
          tag_quar_q[t] <= '0;
          tag_age_q[t] <= split_age;
          tag_remaining_q[t] <= split_record.piece_bytes;
          tag_rel_next_q[t] <= {4'b0, split_record.start_addr[5:0]};
          tag_record_q[t] <= split_record;
        end
      end
    end
  end

  // In-flight counts per window, register reads, flush state

  logic [    N_WIN-1:0][INFLIGHT_W-1:0] inflight_q;
  logic                                 done_svc;
  logic                                 done_split;
  logic [WIN_IDX_W-1:0]                 done_svc_win;

  assign done_svc     = svc_fire && svc_request_done;
  assign done_svc_win = svc_cmd_q.rec.win;
  assign done_split   = split_finished;

  // Steps are counted per window and added a cycle later, to keep the service handshakes
  // off the adders
  logic [N_WIN-1:0][1:0] inflight_up_q;
  logic [N_WIN-1:0][2:0] inflight_down_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_up_q   <= '0;
      inflight_down_q <= '0;
    end else begin
      for (int w = 0; w < N_WIN; w++) begin
        logic [1:0] up;
        logic [2:0] down;
        up   = '0;
        down = '0;
        for (int s = 0; s < N_SLOT; s++) begin
          if (oq_trk_inflight_inc[s] && oq_trk_inflight_win[s] == WIN_IDX_W'(w)) begin
            up = up + 1'b1;
          end
        end
        if (done_svc && done_svc_win == WIN_IDX_W'(w)) begin
          down = down + 1'b1;
        end
        if (done_split && split_win == WIN_IDX_W'(w)) begin
          down = down + 1'b1;
        end
        if (atm_trk_done && atm_trk_done_win == WIN_IDX_W'(w)) begin
          down = down + 1'b1;
        end
        for (int h = 0; h < 2; h++) begin
          if (abt_done[h] && tag_record_q[abt_tag_q[h]].win == WIN_IDX_W'(w)) begin
            down = down + 1'b1;
          end
        end
        inflight_up_q[w]   <= up;
        inflight_down_q[w] <= down;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else begin
      for (int w = 0; w < N_WIN; w++) begin
        inflight_q[w] <= inflight_q[w] + INFLIGHT_W'(inflight_up_q[w]) -
                         INFLIGHT_W'(inflight_down_q[w]);
      end
    end
  end

  // In-flight count of window w at REG_WIN_BASE + 32w + WIN_OFS_INFLIGHT
  function automatic logic [31:0] inflight_read(input logic [REG_ADDR_W-1:0] addr,
                                                input logic [N_WIN-1:0][INFLIGHT_W-1:0] counts);
    logic [REG_ADDR_W-1:0] offset;
    logic [31:0] value;
    offset = addr - REG_WIN_BASE;
    value  = '0;
    for (int w = 0; w < N_WIN; w++) begin
      if (addr >= REG_WIN_BASE && offset == REG_ADDR_W'(REG_WIN_STRIDE * w) + REG_ADDR_W'(WIN_OFS_INFLIGHT)) begin
        value = 32'(counts[w]);
      end
    end
    return value;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_regs_rdata <= '0;
    end else if (regs_trk_req.valid && !regs_trk_req.write) begin
      trk_regs_rdata[31:0] <= inflight_read(regs_trk_req.addr, inflight_q);
      trk_regs_rdata[63:32] <= regs_trk_req.wide ? inflight_read(
          regs_trk_req.addr + REG_ADDR_W'(4), inflight_q
      ) : '0;
    end else begin
      trk_regs_rdata <= '0;
    end
  end

  // Flush is done when no piece toward the far side is left unserved
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_err_flush_done <= 1'b0;
    end else begin
      trk_err_flush_done <= !split_busy && !svc_valid_q && !look_valid_q && (abt_valid_q == '0) &&
                            ((tag_alloc_q & ~tag_served_q) == '0);
    end
  end

endmodule
