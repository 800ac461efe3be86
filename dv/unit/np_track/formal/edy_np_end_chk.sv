// One end per accepted request at the tracker's outputs, in the form the prover reads
module edy_np_end_chk
  import edy_pkg::*;
  import edy_np_pkg::*;
#(
    parameter  int unsigned STALL_MAX = 3,
    parameter  int unsigned DRAIN_MAX = 8,
    parameter  int unsigned N_ARRIVAL = 32,
    localparam int unsigned ID_W      = $clog2(N_ARRIVAL)
) (
    input logic clk,
    input logic rst_n,

    input logic      lck_trk_np_valid,
    input lck_req_t  lck_trk_np,
    input logic      trk_lck_np_ready,
    input logic      atm_trk_rd_valid,
    input split_in_t atm_trk_rd,
    input logic      trk_atm_rd_ready,

    input logic    trk_rw_cmd_valid,
    input rw_cmd_t trk_rw_cmd,
    input logic    rw_trk_cmd_ready,

    input logic      [1:0] trk_rw_abort_valid,
    input rw_abort_t [1:0] trk_rw_abort,
    input logic            rw_trk_abort_ready,

    input logic                  trk_tx_np_valid,
    input logic                  tx_trk_np_ready,
    input err_evt_t [N_SLOT-1:0] trk_err_evt,
    input logic                  age_tick_q,
    input logic                  err_trk_req_down,
    input logic                  err_trk_cpl_down,
    input slot_event_t [N_SLOT-1:0] slot_event
);

  logic            lck_take;
  logic            atm_take;
  logic [ID_W-1:0] lck_id;
  logic [ID_W-1:0] atm_id;

  assign lck_take = lck_trk_np_valid && trk_lck_np_ready;
  assign atm_take = atm_trk_rd_valid && trk_atm_rd_ready;
  assign lck_id   = lck_trk_np.req.hdr.tag[ID_W-1:0];
  assign atm_id   = atm_trk_rd.lck.req.hdr.tag[ID_W-1:0];

  // What the rewriter makes of a command: data, the end of the request, or nothing. The data
  // of an engine read goes to the engine, everything else toward the requester.
  logic            cmd_take;
  logic [ID_W-1:0] cmd_id;
  logic            cmd_data;
  logic            cmd_end;
  logic            cmd_drop;
  logic            cmd_engine;
  logic            cmd_full;

  assign cmd_take = trk_rw_cmd_valid && rw_trk_cmd_ready;
  assign cmd_id = trk_rw_cmd.rec.tag[ID_W-1:0];
  assign cmd_data = cmd_take && trk_rw_cmd.action == ACT_FORWARD;
  assign cmd_drop = cmd_take && trk_rw_cmd.action == ACT_DROP;
  assign cmd_engine = cmd_data && trk_rw_cmd.rec.engine;
  assign cmd_full = cmd_data && !trk_rw_cmd.rec.engine && !trk_rw_cmd.abort_tail;
  assign cmd_end = cmd_take && (trk_rw_cmd.action == ACT_END ||
                   (trk_rw_cmd.action == ACT_FORWARD &&
                    (trk_rw_cmd.rec.engine || trk_rw_cmd.abort_tail ||
                     trk_rw_cmd.rec.orig_remaining <= 13'(trk_rw_cmd.rec.piece_bytes))));

  logic [          1:0]           abort_take;
  logic [          1:0][ID_W-1:0] abort_id;
  logic [N_ARRIVAL-1:0]           end_now;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      abort_take[k] = trk_rw_abort_valid[k] && rw_trk_abort_ready;
      abort_id[k]   = trk_rw_abort[k].rec.tag[ID_W-1:0];
    end
    end_now = '0;
    if (cmd_end) end_now[cmd_id] = 1'b1;
    for (int k = 0; k < 2; k++) begin
      if (abort_take[k]) end_now[abort_id[k]] = 1'b1;
    end
  end

  // A stall is a cycle in which the rewriter could take a command and an abort and gets
  // neither, and neither a piece toward the far side nor a timeout log leaves. Stalls are
  // counted in runs, which anything handed on ends.
  logic stall;
  logic timeout_log;
  logic handed;

  assign timeout_log = (trk_err_evt[0].valid && trk_err_evt[0].typ == ERR_CPL_TIMEOUT) ||
                       (trk_err_evt[1].valid && trk_err_evt[1].typ == ERR_CPL_TIMEOUT);
  assign handed = cmd_take || (trk_rw_abort_valid != '0 && rw_trk_abort_ready) ||
                  (trk_tx_np_valid && tx_trk_np_ready) || timeout_log;
  assign stall = rw_trk_cmd_ready && rw_trk_abort_ready && !handed;

  // Per request: accepted, ended, orphaned, its age in ticks and the run of stalls since it
  // expired. A request is an orphan when it comes flagged as one, or when the requester side
  // is down while it is accepted or open. An orphan owes its requester nothing, and only the
  // data of an engine read may still leave for it.
  logic [N_ARRIVAL-1:0]            open_q;
  logic [N_ARRIVAL-1:0]            ended_q;
  logic [N_ARRIVAL-1:0]            orphan_q;
  logic [N_ARRIVAL-1:0]            cut_off_q;
  logic [N_ARRIVAL-1:0][AGE_W-1:0] age_q;
  logic [N_ARRIVAL-1:0][      3:0] run_q;

  function automatic logic [AGE_W-1:0] aged(input logic [AGE_W-1:0] age, input logic tick);
    return (tick && age < AGE_EXPIRED) ? age + 1'b1 : age;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q    <= '0;
      ended_q   <= '0;
      orphan_q  <= '0;
      cut_off_q <= '0;
      age_q     <= '0;
      run_q     <= '0;
    end else begin
      for (int r = 0; r < N_ARRIVAL; r++) begin
        age_q[r] <= aged(age_q[r], age_tick_q);
        if (open_q[r] && !orphan_q[r] && age_q[r] == AGE_EXPIRED && stall && run_q[r] != '1) begin
          run_q[r] <= run_q[r] + 1'b1;
        end else if (handed) begin
          run_q[r] <= '0;
        end
        if (end_now[r]) begin
          open_q[r]  <= 1'b0;
          ended_q[r] <= 1'b1;
        end
        if (err_trk_req_down && open_q[r] && !end_now[r]) begin
          orphan_q[r] <= 1'b1;
          if (!orphan_q[r]) cut_off_q[r] <= 1'b1;
        end
      end
      if (lck_take) begin
        open_q[lck_id]   <= 1'b1;
        orphan_q[lck_id] <= lck_trk_np.orphan || err_trk_req_down;
        age_q[lck_id]    <= aged(lck_trk_np.req.age, age_tick_q);
      end
      if (atm_take) begin
        open_q[atm_id]   <= 1'b1;
        orphan_q[atm_id] <= atm_trk_rd.orphan || err_trk_req_down;
        age_q[atm_id]    <= aged(atm_trk_rd.lck.req.age, age_tick_q);
      end
    end
  end

  // Cycles open since expiry, and whether each request came in young
  logic [N_ARRIVAL-1:0][5:0] drain_q;
  logic [N_ARRIVAL-1:0]      young_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_q <= '0;
      young_q <= '0;
    end else begin
      for (int r = 0; r < N_ARRIVAL; r++) begin
        if (open_q[r] && age_q[r] == AGE_EXPIRED && drain_q[r] != '1) begin
          drain_q[r] <= drain_q[r] + 1'b1;
        end
      end
      if (lck_take) begin
        drain_q[lck_id] <= '0;
        young_q[lck_id] <= (lck_trk_np.req.age < AGE_EXPIRED);
      end
      if (atm_take) begin
        drain_q[atm_id] <= '0;
        young_q[atm_id] <= (atm_trk_rd.lck.req.age < AGE_EXPIRED);
      end
    end
  end

  // Checks
  logic                 bad_data;
  logic                 bad_end;
  logic                 bad_abort;
  logic                 bad_drop;
  logic                 two_ends;
  logic                 overdue;
  logic                 late;

  logic [N_ARRIVAL-1:0] owed;
  logic                 bad_orphan;

  always_comb begin
    owed       = open_q & ~orphan_q & {N_ARRIVAL{!err_trk_req_down}};
    bad_data   = cmd_data && !open_q[cmd_id];
    bad_end    = cmd_end && !open_q[cmd_id];
    bad_drop   = cmd_drop && !ended_q[cmd_id] && !orphan_q[cmd_id] && !err_trk_req_down;
    bad_orphan = cmd_take && !cmd_drop && !cmd_engine && !owed[cmd_id];
    bad_abort  = 1'b0;
    for (int k = 0; k < 2; k++) begin
      if (abort_take[k] && !owed[abort_id[k]]) bad_abort = 1'b1;
    end
    two_ends = (cmd_end && abort_take[0] && abort_id[0] == cmd_id) ||
               (cmd_end && abort_take[1] && abort_id[1] == cmd_id) ||
               (abort_take == 2'b11 && abort_id[0] == abort_id[1]);
    overdue = 1'b0;
    late    = 1'b0;
    for (int r = 0; r < N_ARRIVAL; r++) begin
      if (owed[r] && run_q[r] > 4'(STALL_MAX)) overdue = 1'b1;
      if (owed[r] && drain_q[r] > 6'(DRAIN_MAX)) late = 1'b1;
    end
  end

  // Covers: a request that has had data before its end, a read whose pieces all came back
  // whole, an end after stalls, and the pieces of a request cut off by the requester going down
  logic [N_ARRIVAL-1:0] sent_q;
  logic [N_ARRIVAL-1:0] full_q;
  logic                 stalled_end;
  logic                 split_end;
  logic                 split_full_end;
  logic                 cut_off_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_q <= '0;
      full_q <= '0;
    end else if (cmd_data) begin
      sent_q[cmd_id] <= 1'b1;
      if (cmd_full) full_q[cmd_id] <= 1'b1;
    end
  end

  always_comb begin
    stalled_end    = 1'b0;
    split_end      = cmd_end && sent_q[cmd_id];
    split_full_end = cmd_end && cmd_full && full_q[cmd_id];
    cut_off_drop   = cmd_drop && cut_off_q[cmd_id] && !ended_q[cmd_id];
    for (int r = 0; r < N_ARRIVAL; r++) begin
      if (end_now[r] && run_q[r] != '0) stalled_end = 1'b1;
    end
  end

  // An end by timeout: a request that came in young, expired inside and got a Completer
  // Abort with the far side up all along
  logic                 far_down_seen_q;
  logic [N_ARRIVAL-1:0] timeout_end;

  always_ff @(posedge clk) begin
    if (!rst_n) far_down_seen_q <= 1'b0;
    else if (err_trk_cpl_down) far_down_seen_q <= 1'b1;
  end

  always_comb begin
    for (int r = 0; r < N_ARRIVAL; r++) begin
      timeout_end[r] = end_now[r] && young_q[r] && age_q[r] == AGE_EXPIRED && owed[r] &&
                       !far_down_seen_q && !err_trk_cpl_down;
    end
  end

  // Pieces whose data came in more than one completion, by the tracker's tag
  logic [N_ARRIVAL-1:0] part_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_q <= '0;
    end else begin
      if (cmd_take) part_q[trk_rw_cmd.slot[ID_W-1:0]] <= 1'b0;
      for (int s = 0; s < N_SLOT; s++) begin
        if (slot_event[s].valid && slot_event[s].hdr_update && slot_event[s].result.write &&
            !slot_event[s].result.final_cpl)
          part_q[slot_event[s].tag[ID_W-1:0]] <= 1'b1;
      end
    end
  end

  // The time bound's covers: a read answered in two completions and ends by timeout, and with
  // reads of two pieces, a read whose first piece was forwarded and whose rest ends by timeout
`ifdef NP_END_BOUND
  always_comb begin
    if (rst_n) begin
      cover (cmd_end && cmd_full && part_q[trk_rw_cmd.slot[ID_W-1:0]]);
      cover (timeout_end != '0);
      cover (cmd_end && timeout_end[cmd_id] && trk_rw_cmd.action == ACT_END);
`ifdef NP_END_PIECES
      cover (cmd_end && timeout_end[cmd_id] && trk_rw_cmd.action == ACT_END && sent_q[cmd_id]);
`endif
    end
  end
`else
  // The reach run has no engine reads and goes deep enough for the end of a read in pieces
  always_comb begin
    if (rst_n) begin
      cover (cmd_end && trk_rw_cmd.action == ACT_FORWARD && !trk_rw_cmd.rec.engine);
      cover (cmd_end && trk_rw_cmd.action == ACT_END);
      cover (abort_take != '0);
      cover (cmd_drop);
      cover (stalled_end);
      cover (cut_off_drop);
`ifdef NP_END_REACH
      cover (split_end);
      cover (split_full_end);
      cover (cut_off_drop && full_q[cmd_id]);
`else
      cover (cmd_end && trk_rw_cmd.action == ACT_FORWARD && trk_rw_cmd.rec.engine);
      cover (abort_take == 2'b11);
      cover (cmd_engine && orphan_q[cmd_id]);
`endif
    end
  end
`endif

  // The safety, stall and time-bound proofs read the same checker
  always_comb begin
    if (rst_n) begin
`ifdef NP_END_BOUND
      assert (!late);
`elsif NP_END_TIME
      assert (!overdue);
`else
      assert (!bad_data);
      assert (!bad_end);
      assert (!bad_abort);
      assert (!bad_drop);
      assert (!bad_orphan);
      assert (!two_ends);
`endif
    end
  end

endmodule

`ifndef NP_END_DRAIN
`define NP_END_DRAIN 8
`endif

// Runs with a few requests of the lock stage and no engine reads follow only the arrivals and
// tracker tags they can use, which keeps the checker's state small
`ifndef NP_END_ARRIVALS
`define NP_END_ARRIVALS 32
`endif

bind edy_np_track edy_np_end_chk #(
    .DRAIN_MAX(`NP_END_DRAIN),
    .N_ARRIVAL(`NP_END_ARRIVALS)
) u_end_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .lck_trk_np_valid  (lck_trk_np_valid),
    .lck_trk_np        (lck_trk_np),
    .trk_lck_np_ready  (trk_lck_np_ready),
    .atm_trk_rd_valid  (atm_trk_rd_valid),
    .atm_trk_rd        (atm_trk_rd),
    .trk_atm_rd_ready  (trk_atm_rd_ready),
    .trk_rw_cmd_valid  (trk_rw_cmd_valid),
    .trk_rw_cmd        (trk_rw_cmd),
    .rw_trk_cmd_ready  (rw_trk_cmd_ready),
    .trk_rw_abort_valid(trk_rw_abort_valid),
    .trk_rw_abort      (trk_rw_abort),
    .rw_trk_abort_ready(rw_trk_abort_ready),
    .trk_tx_np_valid   (trk_tx_np_valid),
    .tx_trk_np_ready   (tx_trk_np_ready),
    .trk_err_evt       (trk_err_evt),
    .age_tick_q        (trk_oq_age_tick),
    .err_trk_req_down  (err_trk_req_down),
    .err_trk_cpl_down  (err_trk_cpl_down),
    .slot_event        (slot_event)
);
