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
    input  logic                       atm_trk_done_lut,
    input  logic                       atm_trk_log,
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

    // Pushes into the crossing queue, and the hold of its header credits
    input  logic [N_SLOT-1:0] oq_trk_np_enq,
    output logic              trk_oq_np_hold,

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

  localparam int unsigned LOCK_SEL_W = $clog2(N_LOCK);
  localparam logic [1:0] QUAR_DONE = 2'd2;

  if (N_TAG < N_TAG_MIN || N_TAG > N_TAG_MAX || (N_TAG & (N_TAG - 1)) != 0) begin : g_tag_check
    $error("edy_np_track: N_TAG must be a power of two in range");
  end

  // Timeout and quarantine ticks
  logic age_tick_q;
  logic age_tick_port_q;
  logic quar_tick;

  edy_np_timer #(
      .QUAR_LOG2(QUAR_LOG2)
  ) u_timer (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_trk_timeout_us(regs_trk_timeout_us),
      .age_tick_q         (age_tick_q),
      .age_tick_port_q    (age_tick_port_q),
      .quar_tick          (quar_tick)
  );

  assign trk_oq_age_tick = age_tick_port_q;

  // Per-tag state

  logic         [     N_TAG-1:0]                tag_alloc_q;
  logic         [     N_TAG-1:0]                tag_lock_q;
  logic         [     N_TAG-1:0]                tag_far_open_q;
  logic         [     N_TAG-1:0]                tag_far_answered_q;
  logic         [     N_TAG-1:0]                tag_counted_q;
  logic         [     N_TAG-1:0]                tag_landed_q;
  logic         [     N_TAG-1:0]                tag_ended_q;
  logic         [     N_TAG-1:0]                tag_bridge_end_q;
  logic         [     N_TAG-1:0]                tag_timed_out_q;
  cpl_status_e  [     N_TAG-1:0]                tag_status_q;
  logic         [     N_TAG-1:0]                tag_poison_q;
  logic         [     N_TAG-1:0]                tag_orphan_q;
  logic         [     N_TAG-1:0]                tag_head_q;
  logic         [     N_TAG-1:0]                tag_lead_q;
  logic         [     N_TAG-1:0]                tag_head_discard_q;
  logic         [     N_TAG-1:0]                tag_served_q;
  logic         [     N_TAG-1:0]                tag_token_wait_q;
  logic         [     N_TAG-1:0]                tag_token_discard_q;
  logic         [     N_TAG-1:0]                tag_passed_q;
  logic         [     N_TAG-1:0]                tag_last_q;
  logic         [     N_TAG-1:0]                tag_cut_q;
  logic         [     N_TAG-1:0]                tag_next_valid_q;
  logic         [     N_TAG-1:0][TAG_IDX_W-1:0] tag_next_q;
  logic         [     N_TAG-1:0]                tag_head_frag_q;
  logic         [     N_TAG-1:0]                tag_tail_frag_q;
  logic         [     N_TAG-1:0][          1:0] tag_quar_q;
  logic         [     N_TAG-1:0][    AGE_W-1:0] tag_age_q;
  logic         [     N_TAG-1:0][          9:0] tag_remaining_q;
  logic         [     N_TAG-1:0][          9:0] tag_rel_next_q;
  np_tag_info_t [     N_TAG-1:0]                tag_info_q;

  // Splitter
  logic                                         split_issue;
  logic         [ TAG_IDX_W-1:0]                split_tag;
  np_record_t                                   split_record;
  logic         [     AGE_W-1:0]                split_age;
  logic                                         split_orphan;
  logic                                         split_head;
  logic                                         split_lead;
  logic                                         split_last;
  logic         [ TAG_IDX_W-1:0]                split_prev;
  logic                                         split_link;
  logic                                         split_cut_done;
  logic                                         split_cut_mark;
  logic                                         split_abort_go;
  logic                                         split_tail_wait;
  logic                                         split_log;
  logic                                         split_log_ok;
  logic                                         abt_lane_free;
  rw_cmd_t                                      split_abort_cmd;
  logic                                         split_finished;
  logic         [ WIN_IDX_W-1:0]                split_win;
  logic                                         split_counted;
  logic                                         split_locked;
  logic                                         split_engine;
  logic         [LOCK_IDX_W-1:0]                split_lock_idx;
  logic                                         split_busy;

  // Service stages, declared early for the splitter stall
  logic                                         look_valid_q;
  logic         [ TAG_IDX_W-1:0]                look_tag_q;
  logic                                         svc_valid_q;
  logic         [ TAG_IDX_W-1:0]                svc_tag_q;
  logic         [           1:0]                abt_valid_q;
  logic         [           1:0][TAG_IDX_W-1:0] abt_tag_q;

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
      .split_tail_wait    (split_tail_wait),
      .split_log          (split_log),
      .split_log_ok       (split_log_ok),
      .split_abort_cmd    (split_abort_cmd),
      .split_finished     (split_finished),
      .split_win          (split_win),
      .split_counted      (split_counted),
      .split_locked       (split_locked),
      .split_engine       (split_engine),
      .split_lock_idx     (split_lock_idx),
      .split_busy         (split_busy)
  );

  // Completion lanes
  slot_event_t [N_SLOT-1:0]            slot_event;
  logic        [N_SLOT-1:0][N_TAG-1:0] slot_hit;
  err_evt_t    [N_SLOT-1:0]            lane_evt;

  edy_np_match #(
      .N_TAG(N_TAG)
  ) u_match (
      .clk            (clk),
      .rst_n          (rst_n),
      .xl_trk_slot    (xl_trk_slot),
      .cfg_trk_cpl    (cfg_trk_cpl),
      .tag_info_q     (tag_info_q),
      .tag_alloc_q    (tag_alloc_q),
      .tag_far_open_q (tag_far_open_q),
      .tag_ended_q    (tag_ended_q),
      .tag_remaining_q(tag_remaining_q),
      .tag_rel_next_q (tag_rel_next_q),
      .slot_event     (slot_event),
      .slot_hit       (slot_hit),
      .lane_evt       (lane_evt),
      .trk_rw_wr      (trk_rw_wr)
  );

  // Service and abort lanes
  logic                     svc_fire;
  // Of the served command only the action, engine, lock and window are used here
  /* verilator lint_off UNUSEDSIGNAL */
  rw_cmd_t                  svc_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     svc_token_discard;
  logic                     svc_log;
  logic                     svc_request_done;
  logic                     svc_engine_data;
  logic                     svc_last_q;
  logic                     svc_next_valid_q;
  logic     [TAG_IDX_W-1:0] svc_next_q;
  logic     [          1:0] abt_fire;
  logic     [          1:0] abt_done;
  logic                     svc_log_full;

  edy_np_serve #(
      .N_TAG(N_TAG)
  ) u_serve (
      .clk               (clk),
      .rst_n             (rst_n),
      .tag_alloc_q       (tag_alloc_q),
      .tag_landed_q      (tag_landed_q),
      .tag_ended_q       (tag_ended_q),
      .tag_bridge_end_q  (tag_bridge_end_q),
      .tag_timed_out_q   (tag_timed_out_q),
      .tag_status_q      (tag_status_q),
      .tag_poison_q      (tag_poison_q),
      .tag_orphan_q      (tag_orphan_q),
      .tag_head_q        (tag_head_q),
      .tag_lead_q        (tag_lead_q),
      .tag_head_discard_q(tag_head_discard_q),
      .tag_served_q      (tag_served_q),
      .tag_last_q        (tag_last_q),
      .tag_cut_q         (tag_cut_q),
      .tag_next_valid_q  (tag_next_valid_q),
      .tag_next_q        (tag_next_q),
      .tag_head_frag_q   (tag_head_frag_q),
      .tag_tail_frag_q   (tag_tail_frag_q),
      .tag_info_q        (tag_info_q),
      .split_issue       (split_issue),
      .split_tag         (split_tag),
      .split_reply       (record_reply(split_record)),
      .split_abort_go    (split_abort_go),
      .split_lead        (split_lead),
      .split_tail_wait   (split_tail_wait),
      .split_abort_cmd   (split_abort_cmd),
      .err_trk_req_down  (err_trk_req_down),
      .svc_log_full      (svc_log_full),
      .look_valid_q      (look_valid_q),
      .look_tag_q        (look_tag_q),
      .svc_valid_q       (svc_valid_q),
      .svc_tag_q         (svc_tag_q),
      .abt_valid_q       (abt_valid_q),
      .abt_tag_q         (abt_tag_q),
      .svc_fire          (svc_fire),
      .svc_cmd           (svc_cmd),
      .svc_token_discard (svc_token_discard),
      .svc_log           (svc_log),
      .svc_request_done  (svc_request_done),
      .svc_engine_data   (svc_engine_data),
      .svc_last_q        (svc_last_q),
      .svc_next_valid_q  (svc_next_valid_q),
      .svc_next_q        (svc_next_q),
      .abt_fire          (abt_fire),
      .abt_done          (abt_done),
      .abt_lane_free     (abt_lane_free),
      .trk_rw_cmd_valid  (trk_rw_cmd_valid),
      .trk_rw_cmd        (trk_rw_cmd),
      .rw_trk_cmd_ready  (rw_trk_cmd_ready),
      .trk_rw_abort_valid(trk_rw_abort_valid),
      .trk_rw_abort      (trk_rw_abort),
      .rw_trk_abort_ready(rw_trk_abort_ready)
  );

  // Error events and timeout logs
  edy_np_log u_log (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane_evt      (lane_evt),
      .svc_fire      (svc_fire),
      .svc_log       (svc_log),
      .svc_log_full  (svc_log_full),
      .split_log     (split_log),
      .split_finished(split_finished),
      .split_log_ok  (split_log_ok),
      .atm_trk_log   (atm_trk_log),
      .trk_atm_log_ok(trk_atm_log_ok),
      .trk_err_evt   (trk_err_evt)
  );

  // The slot of a forwarded piece stays taken until the rewriter has read its rows, because
  // a reused tag would overwrite them while the egress holds the rewriter back. The
  // rewriter keeps up to three forwarded pieces and reports them in order, a cycle after
  // each is read, so we keep their tags in a short list and a flag per tag. At most four
  // are outstanding, and the list has room for eight, so the entry at the write pointer is
  // always free.
  localparam int unsigned READING_DEPTH = 8;

  logic [        N_TAG-1:0]                reading_q;
  logic [READING_DEPTH-1:0][TAG_IDX_W-1:0] reading_list_q;
  logic [              2:0]                reading_write_q;
  logic [              2:0]                reading_read_q;
  logic                                    reading_push;

  assign reading_push = svc_fire && svc_cmd.action == ACT_FORWARD;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q       <= '0;
      reading_write_q <= '0;
      reading_read_q  <= '0;
    end else begin
      if (rw_trk_rows_read) begin
        reading_q[reading_list_q[reading_read_q]] <= 1'b0;
        reading_read_q <= reading_read_q + 1'b1;
      end
      if (reading_push) begin
        reading_q[svc_tag_q] <= 1'b1;
        reading_write_q      <= reading_write_q + 1'b1;
      end
    end
  end

  // The free entry at the write pointer takes the service stage's tag in every cycle, so
  // the rewriter's ready reaches only the pointer
  always_ff @(posedge clk) begin
    reading_list_q[reading_write_q] <= svc_tag_q;
  end

  // A tag is finished once served, its token passed and its rows read out, and quiet once
  // no late completion can come either. A native atomic gives its lock entry back, one per
  // cycle, when it is finished and the far host has answered it, whatever the answer, so a
  // bad completion frees the line at once while its tag stays out of use. After a timeout
  // with no answer the line stays locked until the quarantine ends.
  logic [N_TAG-1:0] tag_finished;
  logic [N_TAG-1:0] tag_quiet;
  logic [N_TAG-1:0] tag_line_free;

  always_comb begin
    for (int t = 0; t < N_TAG; t++) begin
      tag_finished[t]  = tag_alloc_q[t] && tag_served_q[t] && tag_passed_q[t] && !reading_q[t];
      tag_quiet[t]     = tag_finished[t] &&
                         (!tag_far_open_q[t] || tag_quar_q[t] == QUAR_DONE);
      tag_line_free[t] = tag_quiet[t] || (tag_finished[t] && tag_far_answered_q[t]);
    end
  end

  // Landed reads that the service has not picked yet
  logic [N_TAG-1:0] tag_read_waits;

  always_comb begin
    for (int t = 0; t < N_TAG; t++) begin
      tag_read_waits[t] = !(tag_info_q[t].atomic || tag_info_q[t].engine) &&
                          !(look_valid_q && look_tag_q == TAG_IDX_W'(t)) &&
                          !(svc_valid_q && svc_tag_q == TAG_IDX_W'(t));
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
      .pick_request(tag_line_free & tag_lock_q),
      .pick_take   (lock_take),
      .pick_valid  (lock_pick_valid),
      .pick_index  (lock_pick_tag),
      /* verilator lint_off PINCONNECTEMPTY */
      .pick_any    ()
      /* verilator lint_on PINCONNECTEMPTY */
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
      trk_lck_rel_idx   <= split_release ? split_lock_idx : tag_info_q[lock_pick_tag].lock_idx;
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
      if (svc_fire && svc_cmd.rec.engine && !svc_engine_data) begin
        trk_atm_end[LOCK_SEL_W'(svc_cmd.rec.lock_idx)] <= 1'b1;
      end
      for (int h = 0; h < 2; h++) begin
        if (abt_fire[h] && tag_info_q[abt_tag_q[h]].engine) begin
          trk_atm_end[LOCK_SEL_W'(tag_info_q[abt_tag_q[h]].lock_idx)] <= 1'b1;
        end
      end
    end
  end

  // A piece issued in the cycle of an age tick counts that tick, because the splitter's
  // own copy of the age takes it in the same cycle and no longer holds the piece.
  logic [AGE_W-1:0] issue_age;
  logic             issue_expired;

  assign issue_age = (age_tick_q && split_age < AGE_EXPIRED) ? split_age + 1'b1 : split_age;
  assign issue_expired = (issue_age >= AGE_EXPIRED);

  // The far side's drop ends the outstanding pieces five cycles after it reaches us. A
  // completion received just before the drop is still in the parser and translation then,
  // and it reaches the check up to four cycles after the drop. Its tag must still be
  // outstanding, or a good completion is logged as unexpected. The flag stays high for a
  // cycle after the input falls, which ends no piece, as none issues while the input is high.
  localparam int unsigned DROP_DELAY = 5;

  logic [DROP_DELAY-2:0] drop_seen_q;
  logic                  far_drop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_seen_q <= '0;
      far_drop_q  <= 1'b0;
    end else begin
      drop_seen_q <= {drop_seen_q[DROP_DELAY-3:0], err_trk_cpl_down};
      far_drop_q  <= err_trk_cpl_down && drop_seen_q[DROP_DELAY-2];
    end
  end

  // Tag state updates

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_alloc_q         <= '0;
      tag_lock_q          <= '0;
      tag_far_open_q      <= '0;
      tag_far_answered_q  <= '0;
      tag_counted_q       <= '0;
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
        tag_info_q[t] <= '0;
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

        // Ageing. A landed read ages until the service picks it, so its command always
        // matches its tag state. A landed atomic stops, as the far side has performed it.
        if (age_tick_q && tag_alloc_q[t] && !tag_served_q[t] && !tag_ended_q[t] &&
            (tag_landed_q[t] ? tag_read_waits[t] : tag_far_open_q[t])) begin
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
          if (slot_hit[s][t]) begin
            if (slot_event[s].hdr_update) begin
              if (slot_event[s].result.known) begin
                tag_far_answered_q[t] <= 1'b1;
              end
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
        if (far_drop_q && tag_alloc_q[t]) begin
          tag_far_open_q[t] <= 1'b0;
          if (!tag_landed_q[t] && !tag_ended_q[t]) begin
            tag_ended_q[t]      <= 1'b1;
            tag_bridge_end_q[t] <= 1'b1;
            tag_status_q[t]     <= CPL_CA;
          end
        end

        // A read that the drop cut short ends with one abort for all it has not sent, and its
        // landed pieces are dropped. We do not look along the chain, so any landed piece that
        // the read goes on after counts, and a read answered in full in several pieces can end
        // this way too. A piece that a service stage holds keeps its command and its data.
        if (drop_seen_q[0] && tag_alloc_q[t] && tag_landed_q[t] && !tag_ended_q[t] &&
            !tag_served_q[t] && tag_read_waits[t] && (!tag_last_q[t] || tag_cut_q[t])) begin
          tag_ended_q[t]      <= 1'b1;
          tag_bridge_end_q[t] <= 1'b1;
          tag_status_q[t]     <= CPL_CA;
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
          tag_far_answered_q[t] <= 1'b0;
          tag_counted_q[t] <= split_counted;
          tag_landed_q[t] <= 1'b0;
          tag_ended_q[t] <= issue_expired;
          tag_bridge_end_q[t] <= issue_expired;
          tag_timed_out_q[t] <= issue_expired;
          tag_status_q[t] <= issue_expired ? CPL_CA : CPL_SC;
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
          tag_age_q[t] <= issue_age;
          tag_remaining_q[t] <= split_record.piece_bytes;
          tag_rel_next_q[t] <= {4'b0, split_record.start_addr[5:0]};
          tag_info_q[t] <= record_info(split_record);
        end
      end
    end
  end

  // In-flight counts per window and their register reads. A request through a lookup
  // entry carries window 0 but was not counted, so its end counts nothing there. The
  // count of open requests takes every end.
  logic [1:0]                abt_counted;
  logic [1:0][WIN_IDX_W-1:0] abt_done_win;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      abt_counted[h]  = tag_counted_q[abt_tag_q[h]];
      abt_done_win[h] = tag_info_q[abt_tag_q[h]].win;
    end
  end

  edy_np_inflight #(
      .N_WIN(N_WIN)
  ) u_inflight (
      .clk                (clk),
      .rst_n              (rst_n),
      .oq_trk_inflight_inc(oq_trk_inflight_inc),
      .oq_trk_inflight_win(oq_trk_inflight_win),
      .svc_done           (svc_fire && svc_request_done && tag_counted_q[svc_tag_q]),
      .svc_done_win       (svc_cmd.rec.win),
      .split_done         (split_finished && split_counted),
      .split_done_win     (split_win),
      .atm_trk_done       (atm_trk_done),
      .atm_trk_done_win   (atm_trk_done_win),
      .abt_done           (abt_done & abt_counted),
      .abt_done_win       (abt_done_win),
      .oq_trk_np_enq      (oq_trk_np_enq),
      .svc_end            (svc_fire && svc_request_done),
      .split_end          (split_finished),
      .abt_end            (abt_done),
      .atm_trk_done_lut   (atm_trk_done_lut),
      .trk_oq_np_hold     (trk_oq_np_hold),
      .regs_trk_req       (regs_trk_req),
      .trk_regs_rdata     (trk_regs_rdata)
  );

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
