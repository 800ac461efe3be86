// Assertions of the non-posted tracker, bound to the request path
// verilator lint_off UNUSEDSIGNAL
module edy_np_track_chk
  import edy_pkg::*;
  import edy_np_pkg::*;
#(
    parameter int unsigned N_TAG     = N_TAG_DEF,
    parameter int unsigned STALL_MAX = 3,
    // The 64 cycles past 9T/8 are counted at the ports. A request enters the crossing queue
    // up to ENTRY_MAX cycles after its last dword, and a completion takes OUT_CYCLES from the
    // rewriter to the port, so the path has what is left from the entry cycle on.
    parameter int unsigned ENTRY_MAX  = 8,
    parameter int unsigned OUT_CYCLES = 5,
    // The tracker gets less again: we count from the cycle after the expiring tick, and in
    // the rewriter an end can wait for the rows of the piece ahead and for ENGINE_END_RUN
    // engine completions.
    parameter int unsigned DRAIN_MAX = 64 - ENTRY_MAX - 1 - SLOT_ROWS - ENGINE_END_RUN - OUT_CYCLES
) (
    input logic clk,
    input logic rst_n,

    input logic          oq_trk_np_valid,
    input np_req_t       oq_trk_np,
    input logic          trk_oq_np_ready,
    input logic    [1:0] oq_trk_np_enq,

    input logic    trk_tx_np_valid,
    input np_out_t trk_tx_np,
    input logic    tx_trk_np_ready,

    input cfg_side_t cfg_trk_cpl,
    input logic [15:0] regs_trk_timeout_us,
    input logic err_trk_req_down,
    input logic err_trk_cpl_down,
    input logic trk_err_flush_done,

    input rw_wr_t  trk_rw_wr,
    input logic    trk_rw_cmd_valid,
    input rw_cmd_t trk_rw_cmd,
    input logic    rw_trk_cmd_ready,

    input logic                   trk_oq_age_tick,
    input err_evt_t  [N_SLOT-1:0] trk_err_evt,
    input logic      [       1:0] trk_rw_abort_valid,
    input rw_abort_t [       1:0] trk_rw_abort,
    input logic                   rw_trk_abort_ready,

    // Tracker inputs
    input logic      lck_trk_np_valid,
    input lck_req_t  lck_trk_np,
    input logic      trk_lck_np_ready,
    input logic      atm_trk_rd_valid,
    input split_in_t atm_trk_rd,
    input logic      trk_atm_rd_ready,

    // Tracker internals
    input logic                     issue,
    input logic [$clog2(N_TAG)-1:0] alloc_tag,
    input logic [        N_TAG-1:0] tag_alloc_q,

    input slot_event_t [N_SLOT-1:0]            slot_event,
    input logic        [N_SLOT-1:0][N_TAG-1:0] slot_hit,

    // Completions as the rewriter creates them
    input logic           hdr_push,
    input cpl_out_t       hdr_wdata,
    input logic     [1:0] abort_push,
    input cpl_out_t [1:0] abort_wdata,

    // Completions of the atomic engine
    input logic     atm_rw_cpl_valid,
    input atm_cpl_t atm_rw_cpl,
    input logic     rw_atm_cpl_ready,

    // Open requests and what holds them
    input logic [9:0]       open_q,
    input logic [1:0]       open_up_q,
    input logic [2:0]       open_down_q,
    input logic             trk_oq_np_hold,
    input logic             lck_flush_done,
    input logic             atm_flush_done,
    input logic             split_busy,
    input logic             look_valid_q,
    input logic             svc_valid_q,
    input logic [1:0]       abt_valid_q,
    input logic [N_TAG-1:0] tag_served_q
);

  // Checks are armed by the first reset. Flops start from random values and
  // rst_n may start high, so this checker-only flop relies on its initial
  // value, which is never taped out.
  logic reset_seen_q = 1'b0;
  logic armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  assign armed = rst_n && reset_seen_q;

  localparam int unsigned US_CYCLES = 533;
  localparam int unsigned SLACK = 64;
  localparam int unsigned N_ORIG = 1 << TAG_W;

  // Requests outstanding per original tag, with the cycle they entered the crossing queue
  logic          open_valid       [N_ORIG];
  logic          open_sent        [N_ORIG];
  logic   [15:0] open_req_id      [N_ORIG];
  longint        open_since       [N_ORIG];
  // Tick at which each request expires, and the requests that expired at that tick or
  // earlier and ended since, one cycle each of which it may wait past the bound
  int unsigned   open_expiry      [N_ORIG];
  int unsigned   open_credit      [N_ORIG];
  // Requests ended in this cycle: the last completion and the two aborts
  logic             end_valid     [3];
  logic [TAG_W-1:0] end_tag       [3];
  longint        now;
  longint        bound;
  longint        path_bound;
  logic          final_push;
  logic          final_matches;
  logic   [ 1:0] abort_matches;
  logic   [ 1:0] abort_after_data;
  logic          overdue;
  logic          tag_reused;

  // The crossing queue keeps its order, so the n-th request taken is the n-th
  // that entered it. Those that entered up to the last cycle with the
  // requester down are orphans.
  longint        enq_total;
  longint        take_total;
  longint        orphan_bound;
  logic          take_orphan;

  // Cycle and tick count at which each request entered the crossing queue, by arrival number
  localparam int unsigned ENQ_LOG_W = 12;
  int unsigned   enq_ticks        [2 ** ENQ_LOG_W];
  longint        enq_cycles       [2 ** ENQ_LOG_W];
  int unsigned   take_enq_ticks;
  longint        take_enq_cycle;
  int unsigned   ticks_now;

  assign take_orphan = err_trk_req_down || take_total < orphan_bound;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_total    <= 0;
      take_total   <= 0;
      orphan_bound <= 0;
    end else begin
      enq_total  <= enq_total + longint'(oq_trk_np_enq[0]) + longint'(oq_trk_np_enq[1]);
      take_total <= take_total + longint'(oq_trk_np_valid && trk_oq_np_ready);
      if (err_trk_req_down) begin
        orphan_bound <= enq_total + longint'(oq_trk_np_enq[0]) + longint'(oq_trk_np_enq[1]);
      end
    end
  end

  // A completion is the last one of its request when it carries all remaining bytes
  always_comb begin
    int remaining;
    int carried;
    remaining = (hdr_wdata.hdr.byte_count == '0) ? 4096 : int'(hdr_wdata.hdr.byte_count);
    carried = 4 * int'(length_dw(hdr_wdata.hdr.length)) - int'(hdr_wdata.hdr.addr[1:0]);
    final_push = hdr_push && (hdr_wdata.hdr.cpl_status != CPL_SC || !hdr_wdata.hdr.fmt[1] ||
                              remaining <= carried);
  end
  assign bound = (regs_trk_timeout_us == '0 ? longint'(1) : longint'(regs_trk_timeout_us)) *
                 longint'(US_CYCLES) * 9 / 8 + longint'(SLACK);
  assign path_bound = bound - longint'(ENTRY_MAX) - longint'(OUT_CYCLES);

  always_comb begin
    final_matches = open_valid[hdr_wdata.hdr.tag] &&
                    open_req_id[hdr_wdata.hdr.tag] == hdr_wdata.hdr.req_id;
    for (int k = 0; k < 2; k++) begin
      abort_matches[k] = open_valid[abort_wdata[k].hdr.tag] &&
                         open_req_id[abort_wdata[k].hdr.tag] == abort_wdata[k].hdr.req_id;
      abort_after_data[k] = abort_matches[k] && open_sent[abort_wdata[k].hdr.tag];
    end
    tag_reused = oq_trk_np_valid && trk_oq_np_ready && !take_orphan &&
                 open_valid[oq_trk_np.hdr.tag] &&
                 open_req_id[oq_trk_np.hdr.tag] == oq_trk_np.hdr.req_id;
    end_valid[0] = final_push && final_matches;
    end_tag[0]   = hdr_wdata.hdr.tag;
    for (int k = 0; k < 2; k++) begin
      end_valid[k+1] = abort_push[k] && abort_matches[k];
      end_tag[k+1]   = abort_wdata[k].hdr.tag;
    end
    overdue = 1'b0;
    for (int t = 0; t < N_ORIG; t++) begin
      if (open_valid[t] && now - open_since[t] > path_bound + longint'(open_credit[t])) begin
        overdue = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= 0;
      for (int t = 0; t < N_ORIG; t++) begin
        open_valid[t]  <= 1'b0;
        open_sent[t]   <= 1'b0;
        open_req_id[t] <= '0;
        open_since[t]  <= 0;
        open_expiry[t] <= 0;
        open_credit[t] <= 0;
      end
    end else begin
      now <= now + 1;
      // Orphaned requests owe their requester nothing
      if (err_trk_req_down) begin
        for (int t = 0; t < N_ORIG; t++) begin
          open_valid[t] <= 1'b0;
        end
      end else begin
        if (hdr_push) begin
          open_sent[hdr_wdata.hdr.tag] <= 1'b1;
        end
        if (final_push) begin
          open_valid[hdr_wdata.hdr.tag] <= 1'b0;
        end
        for (int k = 0; k < 2; k++) begin
          if (abort_push[k]) begin
            open_valid[abort_wdata[k].hdr.tag] <= 1'b0;
          end
        end
        // Requests that expire together end one per cycle, whether the tracker or the engine
        // ends them, so every end since the tick of a request that expired no later gives
        // it a cycle more
        for (int t = 0; t < N_ORIG; t++) begin
          if (open_valid[t] && ticks_now > open_expiry[t]) begin
            int unsigned ended;
            ended = 0;
            for (int e = 0; e < 3; e++) begin
              if (end_valid[e] && int'(end_tag[e]) != t &&
                  open_expiry[end_tag[e]] <= open_expiry[t]) begin
                ended++;
              end
            end
            open_credit[t] <= open_credit[t] + ended;
          end
        end
        // Requests of the live link are owed a completion. The age of a request counts the
        // ticks after the cycle it entered the crossing queue.
        if (oq_trk_np_valid && trk_oq_np_ready && !take_orphan) begin
          open_valid[oq_trk_np.hdr.tag]  <= 1'b1;
          open_sent[oq_trk_np.hdr.tag]   <= 1'b0;
          open_req_id[oq_trk_np.hdr.tag] <= oq_trk_np.hdr.req_id;
          open_since[oq_trk_np.hdr.tag]  <= take_enq_cycle;
          open_expiry[oq_trk_np.hdr.tag] <= take_enq_ticks + int'(AGE_EXPIRED) - 1;
          open_credit[oq_trk_np.hdr.tag] <= 0;
        end
      end
    end
  end

  // Every accepted request gets exactly one final completion, within the timeout bound
  a_final_has_request :
  assert property (@(posedge clk) disable iff (!armed)
      final_push && !err_trk_req_down |-> final_matches);
  for (genvar k = 0; k < 2; k++) begin : g_abort
    a_abort_has_request :
    assert property (@(posedge clk) disable iff (!armed)
        abort_push[k] && !err_trk_req_down |-> abort_matches[k]);
    // The abort path may pass the other path only for a read that has sent nothing
    a_abort_nothing_sent :
    assert property (@(posedge clk) disable iff (!armed) abort_push[k] |-> !abort_after_data[k]);
    a_abort_no_data :
    assert property (@(posedge clk) disable iff (!armed)
        abort_push[k] |-> abort_wdata[k].no_stamp && !abort_wdata[k].hdr.fmt[1] &&
                          abort_wdata[k].hdr.cpl_status != CPL_SC);
  end
  a_abort_tags_differ :
  assert property (@(posedge clk) disable iff (!armed)
      abort_push == 2'b11 |-> abort_wdata[0].hdr.tag != abort_wdata[1].hdr.tag ||
                              abort_wdata[0].hdr.req_id != abort_wdata[1].hdr.req_id);
  a_request_tag_free :
  assert property (@(posedge clk) disable iff (!armed) !tag_reused);
  a_completion_in_time :
  assert property (@(posedge clk) disable iff (!armed) !overdue);

  // Handshakes
  a_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {trk_oq_np_ready, trk_tx_np_valid, trk_rw_cmd_valid, trk_err_flush_done}
  ));
  a_np_hold :
  assert property (@(posedge clk) disable iff (!armed)
      trk_tx_np_valid && !tx_trk_np_ready && !err_trk_cpl_down |=>
      (trk_tx_np_valid && $stable(
      trk_tx_np
  )) || err_trk_cpl_down);
  a_np_not_down :
  assert property (@(posedge clk) disable iff (!armed) err_trk_cpl_down |-> !trk_tx_np_valid);

  // Forwarded requests carry the bridge's ID and a tag the far side accepts
  a_np_req_id :
  assert property (@(posedge clk) disable iff (!armed)
      trk_tx_np_valid |-> trk_tx_np.hdr.req_id == cfg_trk_cpl.bdf);
  a_np_tag_range :
  assert property (@(posedge clk) disable iff (!armed)
      trk_tx_np_valid |-> trk_tx_np.hdr.tag < TAG_W'(N_TAG) &&
      (trk_tx_np.hdr.tag < TAG_W'(256) || cfg_trk_cpl.ext_tag_en));
  a_np_piece_size :
  assert property (@(posedge clk) disable iff (!armed)
      trk_tx_np_valid && trk_tx_np.hdr.fmt[1] == 1'b0 |->
      length_dw(
      trk_tx_np.hdr.length
  ) <= 11'(PIECE_MAX_BYTES / 4));
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!armed) issue |-> !tag_alloc_q[alloc_tag]);

  // Lane writes
  a_frag_fits :
  assert property (@(posedge clk) disable iff (!armed)
      trk_rw_wr.frag_valid |-> trk_rw_wr.frag_count != '0 && trk_rw_wr.frag_count <= 3'(FRAG_DW));
  a_rows_order :
  assert property (@(posedge clk) disable iff (!armed) trk_rw_wr.row_valid != 2'b10);
  a_rows_in_slot :
  assert property (@(posedge clk) disable iff (!armed)
      trk_rw_wr.row_valid[0] |->
      32'(trk_rw_wr.row_first) + 32'(trk_rw_wr.row_valid[1]) < SLOT_ROWS);
  a_rows_in_buffer :
  assert property (@(posedge clk) disable iff (!armed)
      trk_rw_wr.row_valid[0] |-> 32'(trk_rw_wr.row_slot) < N_TAG);

  // Completion events: the one-hot tag flags agree with the event's tag
  logic [N_SLOT-1:0][N_TAG-1:0] slot_decode;

  always_comb begin
    for (int s = 0; s < N_SLOT; s++) begin
      for (int t = 0; t < N_TAG; t++) begin
        slot_decode[s][t] = slot_event[s].valid && slot_event[s].tag == TAG_W'(t);
      end
    end
  end

  a_slot_hit :
  assert property (@(posedge clk) disable iff (!armed) slot_hit == slot_decode);

  // Flush
  a_flush_quiet :
  assert property (@(posedge clk) disable iff (!armed)
      err_trk_cpl_down && trk_err_flush_done |-> !trk_tx_np_valid);

  // One end per request at the tracker's outputs. A request ends when the rewriter takes its
  // status end, its last forwarded piece (or an engine read's data), or its abort. Orphans
  // are owed nothing, so they may only be dropped or pass an engine read's data on.
  logic               trk_open        [N_ORIG];
  logic               trk_ended       [N_ORIG];
  logic               trk_orphan      [N_ORIG];
  logic               trk_shadow      [N_ORIG];
  logic        [15:0] trk_req_id      [N_ORIG];
  logic        [ 3:0] trk_age         [N_ORIG];
  int unsigned        trk_credit      [N_ORIG];
  int unsigned        trk_stall       [N_ORIG];
  int unsigned        trk_drain       [N_ORIG];
  int unsigned        trk_expiry      [N_ORIG];
  int unsigned        trk_enq_ticks   [N_ORIG];
  longint             trk_enq_cycle   [N_ORIG];
  longint             trk_due         [N_ORIG];
  int unsigned        trk_ticks;
  logic        [ 3:0] late_valid;
  int unsigned        late_tick       [4];
  logic               trk_lck_take;
  logic               trk_atm_take;
  logic               trk_cmd_take;
  logic               trk_cmd_end;
  logic               trk_cmd_live;
  logic               trk_cmd_shadow;
  logic        [ 1:0] trk_abort_take;
  logic        [ 1:0] trk_abort_live;
  logic               trk_handed;
  logic               trk_stall_cycle;
  logic               trk_stalled;
  logic               trk_late;
  logic               trk_late_end;

  function automatic logic [3:0] trk_aged(input logic [3:0] age, input logic tick);
    return (tick && age < AGE_EXPIRED) ? age + 1'b1 : age;
  endfunction

  // A request that reaches us already expired expired in the crossing queue, which starts
  // its age at 0 and counts the ticks after the cycle it entered. We give it the tick it
  // expired at there, so that its end counts for the requests that expired with it. The
  // tick of the entry cycle is counted in, which can only make that tick later.
  function automatic int unsigned trk_expired_at(input logic [3:0] age, input logic tick,
                                                 input int unsigned entry_ticks,
                                                 input int unsigned ticks);
    int unsigned queue_tick;
    queue_tick = entry_ticks + int'(AGE_EXPIRED) - 1;
    if (trk_aged(age, tick) == AGE_EXPIRED && queue_tick < ticks) return queue_tick;
    return ticks;
  endfunction

  // The share is counted from the expiring tick, which is at most 9T/8 after the request
  // entered the queue. When the tick came earlier, the specification's window still runs
  // from the entry, so we count from 9T/8 after it. That holds only for a request whose
  // age agrees with the ticks since it entered, as it does for every request of the
  // ordering queue. Any other request is counted from its tick alone.
  function automatic longint trk_due_from(input logic [3:0] age, input logic tick,
                                          input int unsigned entry_ticks, input int unsigned ticks,
                                          input longint entry_cycle, input longint nine_eighths);
    int unsigned queue_age;
    queue_age = ticks + int'(tick) - entry_ticks;
    if (queue_age > int'(AGE_EXPIRED)) queue_age = int'(AGE_EXPIRED);
    if (int'(trk_aged(age, tick)) == queue_age) return entry_cycle + nine_eighths;
    return 0;
  endfunction

  assign trk_lck_take = lck_trk_np_valid && trk_lck_np_ready;
  assign trk_atm_take = atm_trk_rd_valid && trk_atm_rd_ready;
  assign trk_cmd_take = trk_rw_cmd_valid && rw_trk_cmd_ready;
  assign trk_cmd_end = trk_cmd_take && (trk_rw_cmd.action == ACT_END ||
                       (trk_rw_cmd.action == ACT_FORWARD &&
                        (trk_rw_cmd.rec.engine || trk_rw_cmd.abort_tail ||
                         trk_rw_cmd.rec.orig_remaining <= 13'(trk_rw_cmd.rec.piece_bytes))));
  assign trk_handed = trk_cmd_take || ((trk_rw_abort_valid[0] || trk_rw_abort_valid[1]) &&
                                       rw_trk_abort_ready) ||
                      (trk_tx_np_valid && tx_trk_np_ready) ||
                      (trk_err_evt[0].valid && trk_err_evt[0].typ == ERR_CPL_TIMEOUT) ||
                      (trk_err_evt[1].valid && trk_err_evt[1].typ == ERR_CPL_TIMEOUT);
  assign trk_stall_cycle = rw_trk_cmd_ready && rw_trk_abort_ready && !trk_handed;

  always_comb begin
    logic [TAG_W-1:0] c;
    c = trk_rw_cmd.rec.tag;
    trk_cmd_live = trk_open[c] && trk_req_id[c] == trk_rw_cmd.rec.req_id && !trk_orphan[c];
    // The tracker drops a live read's command from the first cycle the requester is down,
    // while our orphan mark follows a cycle later
    trk_cmd_shadow = trk_shadow[c] || (trk_open[c] && (trk_orphan[c] || err_trk_req_down)) ||
                     (trk_ended[c] && trk_req_id[c] == trk_rw_cmd.rec.req_id);
    for (int k = 0; k < 2; k++) begin
      trk_abort_take[k] = trk_rw_abort_valid[k] && rw_trk_abort_ready;
      trk_abort_live[k] = trk_open[trk_rw_abort[k].rec.tag] &&
                          !trk_orphan[trk_rw_abort[k].rec.tag] &&
                          trk_req_id[trk_rw_abort[k].rec.tag] == trk_rw_abort[k].rec.req_id;
    end
    trk_stalled = 1'b0;
    trk_late = 1'b0;
    for (int t = 0; t < N_ORIG; t++) begin
      if (trk_open[t] && !trk_orphan[t] && trk_stall[t] > STALL_MAX) trk_stalled = 1'b1;
      if (trk_open[t] && !trk_orphan[t] && !err_trk_req_down &&
          trk_drain[t] > DRAIN_MAX + trk_credit[t]) begin
        trk_late = 1'b1;
      end
    end
    // Ends of expired requests and the tick each expired at: the tracker's command and two
    // aborts, and the engine's completion, which shares the ticks and the rewriter
    late_valid[0] = trk_cmd_end && trk_cmd_live && trk_age[c] == AGE_EXPIRED;
    late_tick[0]  = trk_expiry[c];
    for (int k = 0; k < 2; k++) begin
      c = trk_rw_abort[k].rec.tag;
      late_valid[k+1] = trk_abort_take[k] && trk_abort_live[k] && trk_age[c] == AGE_EXPIRED;
      late_tick[k+1]  = trk_expiry[c];
    end
    c = atm_rw_cpl.rec.tag;
    late_valid[3] = atm_rw_cpl_valid && rw_atm_cpl_ready && open_valid[c] &&
                    open_req_id[c] == atm_rw_cpl.rec.req_id && ticks_now > open_expiry[c];
    late_tick[3]  = open_expiry[c];
    trk_late_end  = late_valid != '0;
  end

  assign ticks_now = trk_ticks + int'(trk_oq_age_tick);
  assign take_enq_ticks = (take_total < enq_total) ? enq_ticks[ENQ_LOG_W'(take_total)] : ticks_now;
  assign take_enq_cycle = (take_total < enq_total) ? enq_cycles[ENQ_LOG_W'(take_total)] : now;

  always_ff @(posedge clk) begin
    if (oq_trk_np_enq[0]) begin
      enq_ticks[ENQ_LOG_W'(enq_total)]  <= ticks_now;
      enq_cycles[ENQ_LOG_W'(enq_total)] <= now;
    end
    if (oq_trk_np_enq[1]) begin
      enq_ticks[ENQ_LOG_W'(enq_total+longint'(oq_trk_np_enq[0]))]  <= ticks_now;
      enq_cycles[ENQ_LOG_W'(enq_total+longint'(oq_trk_np_enq[0]))] <= now;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < N_ORIG; t++) begin
        trk_open[t]   <= 1'b0;
        trk_ended[t]  <= 1'b0;
        trk_orphan[t] <= 1'b0;
        trk_shadow[t] <= 1'b0;
        trk_req_id[t] <= '0;
        trk_age[t]    <= '0;
        trk_stall[t]  <= 0;
        trk_drain[t]  <= 0;
        trk_credit[t] <= 0;
        trk_expiry[t] <= 0;
        trk_enq_ticks[t] <= 0;
        trk_enq_cycle[t] <= 0;
        trk_due[t] <= 0;
      end
      trk_ticks <= 0;
    end else begin
      if (trk_oq_age_tick) begin
        trk_ticks <= trk_ticks + 1;
      end
      for (int t = 0; t < N_ORIG; t++) begin
        trk_age[t] <= trk_aged(trk_age[t], trk_oq_age_tick);
        if (trk_open[t] && trk_age[t] == AGE_EXPIRED && trk_stall_cycle) begin
          trk_stall[t] <= trk_stall[t] + 1;
        end else if (trk_handed) begin
          trk_stall[t] <= 0;
        end
        if (trk_oq_age_tick && trk_age[t] == AGE_EXPIRED - AGE_W'(1)) begin
          trk_expiry[t] <= trk_ticks;
        end
        // The share runs from the later of the expiring tick and 9T/8 after entry. Requests
        // that expire at one tick end one per cycle, so every end since the tick of one that
        // expired at the same or an earlier tick gives a cycle more.
        if (trk_open[t] && trk_age[t] == AGE_EXPIRED) begin
          int unsigned ended;
          ended = 0;
          for (int e = 0; e < 4; e++) begin
            if (late_valid[e] && late_tick[e] <= trk_expiry[t]) ended++;
          end
          trk_credit[t] <= trk_credit[t] + ended;
          if (now >= trk_due[t]) begin
            trk_drain[t] <= trk_drain[t] + 1;
          end
        end
        if (trk_open[t] && err_trk_req_down) begin
          trk_orphan[t] <= 1'b1;
        end
      end
      if (trk_cmd_end && trk_cmd_live) begin
        trk_open[trk_rw_cmd.rec.tag]  <= 1'b0;
        trk_ended[trk_rw_cmd.rec.tag] <= 1'b1;
      end
      for (int k = 0; k < 2; k++) begin
        if (trk_abort_take[k] && trk_abort_live[k]) begin
          trk_open[trk_rw_abort[k].rec.tag]  <= 1'b0;
          trk_ended[trk_rw_abort[k].rec.tag] <= 1'b1;
        end
      end
      if (oq_trk_np_valid && trk_oq_np_ready) begin
        trk_enq_ticks[oq_trk_np.hdr.tag] <= take_enq_ticks;
        trk_enq_cycle[oq_trk_np.hdr.tag] <= take_enq_cycle;
      end
      // An orphan may still be inside when its tag comes back in a new request
      if (trk_lck_take) begin
        trk_open[lck_trk_np.req.hdr.tag] <= 1'b1;
        trk_ended[lck_trk_np.req.hdr.tag] <= 1'b0;
        trk_orphan[lck_trk_np.req.hdr.tag] <= lck_trk_np.orphan || err_trk_req_down;
        trk_shadow[lck_trk_np.req.hdr.tag] <= trk_shadow[lck_trk_np.req.hdr.tag] ||
                                              trk_orphan[lck_trk_np.req.hdr.tag];
        trk_req_id[lck_trk_np.req.hdr.tag] <= lck_trk_np.req.hdr.req_id;
        trk_age[lck_trk_np.req.hdr.tag] <= trk_aged(lck_trk_np.req.age, trk_oq_age_tick);
        trk_stall[lck_trk_np.req.hdr.tag] <= 0;
        trk_drain[lck_trk_np.req.hdr.tag] <= 0;
        trk_credit[lck_trk_np.req.hdr.tag] <= 0;
        trk_expiry[lck_trk_np.req.hdr.tag] <= trk_expired_at(
            lck_trk_np.req.age, trk_oq_age_tick, trk_enq_ticks[lck_trk_np.req.hdr.tag], trk_ticks);
        trk_due[lck_trk_np.req.hdr.tag] <= trk_due_from(
            lck_trk_np.req.age, trk_oq_age_tick, trk_enq_ticks[lck_trk_np.req.hdr.tag], trk_ticks,
            trk_enq_cycle[lck_trk_np.req.hdr.tag], bound - longint'(SLACK));
      end
      if (trk_atm_take) begin
        trk_open[atm_trk_rd.lck.req.hdr.tag] <= 1'b1;
        trk_ended[atm_trk_rd.lck.req.hdr.tag] <= 1'b0;
        trk_orphan[atm_trk_rd.lck.req.hdr.tag] <= atm_trk_rd.orphan || err_trk_req_down;
        trk_shadow[atm_trk_rd.lck.req.hdr.tag] <= trk_shadow[atm_trk_rd.lck.req.hdr.tag] ||
                                                  trk_orphan[atm_trk_rd.lck.req.hdr.tag];
        trk_req_id[atm_trk_rd.lck.req.hdr.tag] <= atm_trk_rd.lck.req.hdr.req_id;
        trk_age[atm_trk_rd.lck.req.hdr.tag] <= trk_aged(atm_trk_rd.lck.req.age, trk_oq_age_tick);
        trk_stall[atm_trk_rd.lck.req.hdr.tag] <= 0;
        trk_drain[atm_trk_rd.lck.req.hdr.tag] <= 0;
        trk_credit[atm_trk_rd.lck.req.hdr.tag] <= 0;
        trk_expiry[atm_trk_rd.lck.req.hdr.tag] <= trk_expired_at(
            atm_trk_rd.lck.req.age, trk_oq_age_tick, trk_enq_ticks[atm_trk_rd.lck.req.hdr.tag],
            trk_ticks);
        trk_due[atm_trk_rd.lck.req.hdr.tag] <= trk_due_from(
            atm_trk_rd.lck.req.age, trk_oq_age_tick, trk_enq_ticks[atm_trk_rd.lck.req.hdr.tag],
            trk_ticks, trk_enq_cycle[atm_trk_rd.lck.req.hdr.tag], bound - longint'(SLACK));
      end
    end
  end

  a_trk_data_live :
  assert property (@(posedge clk) disable iff (!armed)
      trk_cmd_take && trk_rw_cmd.action == ACT_FORWARD |->
      trk_cmd_live || (trk_rw_cmd.rec.engine && trk_cmd_shadow));
  a_trk_end_once :
  assert property (@(posedge clk) disable iff (!armed)
      trk_cmd_take && trk_rw_cmd.action == ACT_END |-> trk_cmd_live);
  a_trk_drop_after_end :
  assert property (@(posedge clk) disable iff (!armed)
      trk_cmd_take && trk_rw_cmd.action == ACT_DROP |-> trk_cmd_shadow);
  for (genvar k = 0; k < 2; k++) begin : g_trk_abort
    a_trk_abort_once :
    assert property (@(posedge clk) disable iff (!armed) trk_abort_take[k] |-> trk_abort_live[k]);
  end
  a_trk_ends_differ :
  assert property (@(posedge clk) disable iff (!armed)
      (trk_abort_take[0] && trk_abort_take[1] |->
       trk_rw_abort[0].rec.tag != trk_rw_abort[1].rec.tag) and
      (trk_cmd_end && trk_abort_take[0] |-> trk_rw_abort[0].rec.tag != trk_rw_cmd.rec.tag) and
      (trk_cmd_end && trk_abort_take[1] |-> trk_rw_abort[1].rec.tag != trk_rw_cmd.rec.tag));
  // Once the flush is reported toward a down far side, every owed request taken before the
  // last cycle has ended. One taken in the last cycle is seen by the flag a cycle later.
  logic trk_owed_open;
  logic trk_took_q;

  always_comb begin
    trk_owed_open = 1'b0;
    for (int t = 0; t < N_ORIG; t++) begin
      if (trk_open[t] && !trk_orphan[t]) trk_owed_open = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) trk_took_q <= 1'b0;
    else trk_took_q <= trk_lck_take || trk_atm_take;
  end

  a_flush_ended :
  assert property (@(posedge clk) disable iff (!armed)
      err_trk_cpl_down && trk_err_flush_done && !trk_took_q |-> !trk_owed_open);
  a_trk_end_in_time :
  assert property (@(posedge clk) disable iff (!armed) !trk_stalled);
  // Owed requests end within the slack after the tick that expires them
  a_trk_end_by_bound :
  assert property (@(posedge clk) disable iff (!armed) !trk_late);

  // Open requests: never below zero, the hold set from the count, and the count back at zero
  // once the crossing queue, the lock stage, the tracker and the engine have held nothing for
  // OPEN_EMPTY_CYCLES, as every end reaches the count within three cycles
  localparam int unsigned OPEN_EMPTY_CYCLES = 4;

  logic       path_empty;
  logic [2:0] empty_run_q;

  assign path_empty = (enq_total == take_total) && lck_flush_done && atm_flush_done &&
                      !split_busy && !look_valid_q && !svc_valid_q && (abt_valid_q == '0) &&
                      ((tag_alloc_q & ~tag_served_q) == '0) && (oq_trk_np_enq == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) empty_run_q <= '0;
    else if (!path_empty) empty_run_q <= '0;
    else if (empty_run_q != '1) empty_run_q <= empty_run_q + 3'd1;
  end

  a_open_no_underflow :
  assert property (@(posedge clk) disable iff (!armed)
      11'(open_q) + 11'(open_up_q) >= 11'(open_down_q));
  a_open_hold :
  assert property (@(posedge clk) disable iff (!armed)
      trk_oq_np_hold == (open_q >= 10'(NP_OPEN_HOLD)));
  a_open_exact :
  assert property (@(posedge clk) disable iff (!armed)
      32'(empty_run_q) >= OPEN_EMPTY_CYCLES |-> open_q == '0);

  c_open_hold :
  cover property (@(posedge clk) disable iff (!armed) trk_oq_np_hold);
  c_trk_late_end :
  cover property (@(posedge clk) disable iff (!armed) trk_late_end);
  c_abort_pair :
  cover property (@(posedge clk) disable iff (!armed) abort_push == 2'b11);
  c_down_flush :
  cover property (@(posedge clk) disable iff (!armed) err_trk_cpl_down ##1 trk_err_flush_done);
  c_split :
  cover property (@(posedge clk) disable iff (!armed)
      trk_tx_np_valid && tx_trk_np_ready && trk_tx_np.hdr.length != oq_trk_np.hdr.length);

endmodule

bind edy_np_path edy_np_track_chk #(
    .N_TAG(N_TAG)
) u_edy_np_track_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .oq_trk_np_valid    (oq_trk_np_valid),
    .oq_trk_np          (oq_trk_np),
    .trk_oq_np_ready    (trk_oq_np_ready),
    .oq_trk_np_enq      (oq_trk_np_enq),
    .trk_tx_np_valid    (trk_tx_np_valid),
    .trk_tx_np          (trk_tx_np),
    .tx_trk_np_ready    (tx_trk_np_ready),
    .cfg_trk_cpl        (cfg_trk_cpl),
    .regs_trk_timeout_us(regs_trk_timeout_us),
    .err_trk_req_down   (err_trk_req_down),
    .err_trk_cpl_down   (err_trk_cpl_down),
    .trk_err_flush_done (trk_err_flush_done),
    .trk_rw_wr          (trk_rw_wr),
    .trk_rw_cmd_valid   (trk_rw_cmd_valid),
    .trk_rw_cmd         (trk_rw_cmd),
    .rw_trk_cmd_ready   (rw_trk_cmd_ready),
    .trk_oq_age_tick    (trk_oq_age_tick),
    .trk_err_evt        (trk_err_evt),
    .trk_rw_abort_valid (trk_rw_abort_valid),
    .trk_rw_abort       (trk_rw_abort),
    .rw_trk_abort_ready (rw_trk_abort_ready),
    .lck_trk_np_valid   (lck_trk_np_valid),
    .lck_trk_np         (lck_out),
    .trk_lck_np_ready   (trk_lck_np_ready),
    .atm_trk_rd_valid   (atm_trk_rd_valid),
    .atm_trk_rd         (atm_trk_rd),
    .trk_atm_rd_ready   (trk_atm_rd_ready),
    .issue              (u_trk.u_split.issue),
    .alloc_tag          (u_trk.u_split.alloc_tag),
    .tag_alloc_q        (u_trk.tag_alloc_q),
    .slot_event         (u_trk.slot_event),
    .slot_hit           (u_trk.slot_hit),
    .hdr_push           (u_rw.hdr_push),
    .hdr_wdata          (u_rw.hdr_wdata),
    .abort_push         (u_rw.trk_rw_abort_valid & {2{u_rw.rw_trk_abort_ready}}),
    .abort_wdata        (u_rw.u_abort.abort_hdr),
    .atm_rw_cpl_valid   (atm_rw_cpl_valid),
    .atm_rw_cpl         (atm_rw_cpl),
    .rw_atm_cpl_ready   (rw_atm_cpl_ready),
    .open_q             (u_trk.u_inflight.open_q),
    .open_up_q          (u_trk.u_inflight.open_up_q),
    .open_down_q        (u_trk.u_inflight.open_down_q),
    .trk_oq_np_hold     (trk_oq_np_hold),
    .lck_flush_done     (lck_flush_done),
    .atm_flush_done     (atm_flush_done),
    .split_busy         (u_trk.split_busy),
    .look_valid_q       (u_trk.look_valid_q),
    .svc_valid_q        (u_trk.svc_valid_q),
    .abt_valid_q        (u_trk.abt_valid_q),
    .tag_served_q       (u_trk.tag_served_q)
);
// verilator lint_on UNUSEDSIGNAL
