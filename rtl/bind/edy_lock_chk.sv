// Assertions of the lock stage, bound to edy_lock
// verilator lint_off UNUSEDSIGNAL
module edy_lock_chk
  import edy_pkg::*;
#(
    parameter  int unsigned N_LOCK = N_LOCK_DEF,
    localparam int unsigned LINE_W = 64 - LINE_LSB
) (
    input logic clk,
    input logic rst_n,

    input logic          oq_lck_np_valid,
    input np_req_t       oq_lck_np,
    input logic          lck_oq_np_ready,
    input logic    [1:0] oq_lck_np_enq,

    input logic     lck_trk_np_valid,
    input lck_req_t lck_trk_np,
    input logic     trk_lck_np_ready,

    input logic [1:0]                 rel_lck_valid,
    input logic [1:0][LOCK_IDX_W-1:0] rel_lck_idx,
    input logic                       err_lck_req_down,
    input logic                       lck_flush_done,

    // Internals
    input logic                                        far_down_q,
    input logic                                        in_room,
    input logic    [           N_LOCK-1:0]             lock_valid_q,
    input logic    [           N_LOCK-1:0][LINE_W-1:0] lock_line_q,
    input logic    [           N_LOCK-1:0]             lock_pick_q,
    input logic                                        lock_pick_valid_q,
    input logic    [           N_LOCK-1:0]             lock_spare_q,
    input logic                                        lock_spare_any,
    input logic                                        grant,
    input logic                                        park_push,
    input np_req_t                                     park_push_req,
    input logic    [           N_PARK-1:0]             slot_valid_q,
    input logic    [           N_PARK-1:0]             park_free_slot,
    input logic                                        park_beside_pick,
    input logic    [           N_PARK-1:0][N_PARK-1:0] slot_wait_q,
    input logic    [           N_PARK-1:0]             slot_blocked_q,
    input logic    [           N_PARK-1:0]             slot_atomic_q,
    input logic    [           N_PARK-1:0]             slot_free_exit,
    input logic    [           N_PARK-1:0]             leave_read_q,
    input logic    [           N_PARK-1:0]             leave_all_q,
    input logic    [ $clog2(N_PARK+1)-1:0]             park_count_q,
    input logic                                        exit_leave,
    input logic                                        exit_valid,
    input logic                                        exit_ready,
    input np_req_t                                     exit_req,
    input logic    [           N_PARK-1:0]             exit_slot,
    input logic                                        exit_grant,
    input logic                                        head_copy_ok,
    input logic                                        exit_orphan,
    input logic    [$clog2(NPH_ADV+1)-1:0]             queue_count_q,
    input logic    [$clog2(NPH_ADV+1)-1:0]             queue_orphans_q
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

  // First cycle out of reset
  logic running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  // Requests inside, found by requester ID, tag and line. A requester keeps
  // its tags unique among its outstanding requests, but after its link drops
  // and returns it may reuse the tag of an orphaned request that is still
  // parked, so the line is matched too and the oldest match is taken.
  localparam int unsigned N_SHADOW = 64;

  logic                  shadow_valid       [N_SHADOW];
  logic     [      25:0] shadow_key         [N_SHADOW];
  logic     [LINE_W-1:0] shadow_line        [N_SHADOW];
  longint                shadow_order       [N_SHADOW];
  logic                  shadow_parked      [N_SHADOW];
  logic                  shadow_doomed      [N_SHADOW];
  logic                  shadow_orphan      [N_SHADOW];
  longint                arrivals;

  // The crossing queue keeps its order, so the n-th request taken is the n-th
  // that entered it. Those that entered up to the last cycle with the
  // requester down are orphans, and so is every request inside the stage in
  // such a cycle.
  longint                enq_total;
  longint                enq_now;
  longint                take_total;
  longint                orphan_bound;
  logic                  in_orphan_expected;
  logic                  orphan_inside;

  logic                  in_take;
  logic                  out_take;
  logic     [      25:0] in_key;
  logic     [      25:0] out_key;
  logic     [      25:0] park_key;
  logic     [LINE_W-1:0] out_line;
  logic     [LINE_W-1:0] park_line;
  int                    in_slot;
  int                    out_slot;
  int                    park_slot;
  logic                  out_known;
  logic                  out_passed;
  logic                  park_twice;
  logic                  shadow_full;
  logic                  dup_line;
  int                    lock_used;
  int                    park_used;
  lck_req_t              out_fixed;

  assign in_take = oq_lck_np_valid && lck_oq_np_ready;
  assign enq_now = enq_total + longint'(oq_lck_np_enq[0]) + longint'(oq_lck_np_enq[1]);
  assign in_orphan_expected = err_lck_req_down || take_total < orphan_bound;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_total    <= 0;
      take_total   <= 0;
      orphan_bound <= 0;
    end else begin
      enq_total  <= enq_now;
      take_total <= take_total + longint'(in_take);
      if (err_lck_req_down) begin
        orphan_bound <= enq_now;
      end
    end
  end
  assign out_take = lck_trk_np_valid && trk_lck_np_ready;
  assign in_key = {oq_lck_np.hdr.req_id, oq_lck_np.hdr.tag};
  assign out_key = {lck_trk_np.req.hdr.req_id, lck_trk_np.req.hdr.tag};
  assign park_key = {park_push_req.hdr.req_id, park_push_req.hdr.tag};
  assign out_line = lck_trk_np.req.hdr.addr[63:LINE_LSB];
  assign park_line = park_push_req.hdr.addr[63:LINE_LSB];

  always_comb begin
    in_slot   = -1;
    out_slot  = -1;
    park_slot = -1;
    for (int s = N_SHADOW - 1; s >= 0; s--) begin
      if (!shadow_valid[s]) begin
        in_slot = s;
      end
    end
    for (int s = 0; s < N_SHADOW; s++) begin
      if (shadow_valid[s] && shadow_key[s] == out_key && shadow_line[s] == out_line &&
          (out_slot < 0 || shadow_order[s] < shadow_order[out_slot])) begin
        out_slot = s;
      end
      if (shadow_valid[s] && shadow_key[s] == park_key && shadow_line[s] == park_line &&
          (park_slot < 0 || shadow_order[s] < shadow_order[park_slot])) begin
        park_slot = s;
      end
    end
    shadow_full   = (in_slot < 0);
    orphan_inside = 1'b0;
    for (int s = 0; s < N_SHADOW; s++) begin
      if (shadow_valid[s] && shadow_orphan[s]) begin
        orphan_inside = 1'b1;
      end
    end
    out_known  = (out_slot >= 0);
    park_twice = park_push && park_slot >= 0 && shadow_parked[park_slot];

    // A request that leaves live must be the oldest of its line inside
    out_passed = 1'b0;
    if (out_known && lck_trk_np.req.age != AGE_EXPIRED && !shadow_doomed[out_slot]) begin
      for (int s = 0; s < N_SHADOW; s++) begin
        if (shadow_valid[s] && s != out_slot && shadow_line[s] == out_line &&
            shadow_order[s] < shadow_order[out_slot]) begin
          out_passed = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrivals <= 0;
      for (int s = 0; s < N_SHADOW; s++) begin
        shadow_valid[s]  <= 1'b0;
        shadow_key[s]    <= '0;
        shadow_line[s]   <= '0;
        shadow_order[s]  <= 0;
        shadow_parked[s] <= 1'b0;
        shadow_doomed[s] <= 1'b0;
        shadow_orphan[s] <= 1'b0;
      end
    end else begin
      for (int s = 0; s < N_SHADOW; s++) begin
        if (far_down_q) begin
          shadow_doomed[s] <= 1'b1;
        end
        if (err_lck_req_down) begin
          shadow_orphan[s] <= 1'b1;
        end
      end
      if (park_push && park_slot >= 0) begin
        shadow_parked[park_slot] <= 1'b1;
      end
      if (out_take && out_known) begin
        shadow_valid[out_slot] <= 1'b0;
      end
      if (in_take && !shadow_full) begin
        arrivals <= arrivals + 1;
        shadow_valid[in_slot]  <= 1'b1;
        shadow_key[in_slot]    <= in_key;
        shadow_line[in_slot]   <= oq_lck_np.hdr.addr[63:LINE_LSB];
        shadow_order[in_slot]  <= arrivals;
        shadow_parked[in_slot] <= 1'b0;
        shadow_doomed[in_slot] <= far_down_q;
        shadow_orphan[in_slot] <= in_orphan_expected;
      end
    end
  end

  // Table contents
  always_comb begin
    dup_line  = 1'b0;
    lock_used = 0;
    park_used = 0;
    for (int e = 0; e < N_LOCK; e++) begin
      lock_used += int'(lock_valid_q[e]);
      for (int f = e + 1; f < N_LOCK; f++) begin
        if (lock_valid_q[e] && lock_valid_q[f] && lock_line_q[e] == lock_line_q[f]) begin
          dup_line = 1'b1;
        end
      end
    end
    for (int s = 0; s < N_PARK; s++) begin
      park_used += int'(slot_valid_q[s]);
    end
  end

  always_comb begin
    out_fixed = lck_trk_np;
    out_fixed.req.age = '0;
    out_fixed.orphan = 1'b0;
  end

  // One lock per line, and releases of held entries only
  a_line_locked_once :
  assert property (@(posedge clk) disable iff (!armed) !dup_line);
  for (genvar k = 0; k < 2; k++) begin : g_release
    a_release_held :
    assert property (@(posedge clk) disable iff (!armed)
        rel_lck_valid[k] |-> 32'(rel_lck_idx[k]) < N_LOCK &&
                             ((lock_valid_q >> rel_lck_idx[k]) & N_LOCK'(1)) != '0);
  end
  a_release_once :
  assert property (@(posedge clk) disable iff (!armed)
      rel_lck_valid == 2'b11 |-> rel_lck_idx[0] != rel_lck_idx[1]);

  // Order, loss and parking
  a_out_known :
  assert property (@(posedge clk) disable iff (!armed) out_take |-> out_known);
  a_same_line_order :
  assert property (@(posedge clk) disable iff (!armed) out_take |-> !out_passed);
  a_park_once :
  assert property (@(posedge clk) disable iff (!armed) !park_twice);
  a_shadow_room :
  assert property (@(posedge clk) disable iff (!armed) in_take |-> !shadow_full);

  // Orphans, whatever order they leave in
  a_orphan_exact :
  assert property (@(posedge clk) disable iff (!armed)
      out_take && out_known |-> lck_trk_np.orphan == shadow_orphan[out_slot]);
  a_orphan_after_down :
  assert property (@(posedge clk) disable iff (!armed) $past(
      err_lck_req_down
  ) && lck_trk_np_valid |-> lck_trk_np.orphan);
  a_queue_entered :
  assert property (@(posedge clk) disable iff (!armed) in_take |-> take_total < enq_now);
  a_queue_count :
  assert property (@(posedge clk) disable iff (!armed)
      queue_orphans_q <= queue_count_q && 32'(queue_count_q) <= NPH_ADV &&
      longint'(queue_count_q) == enq_total - take_total);

  // Handshakes
  a_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {lck_oq_np_ready, lck_trk_np_valid, lck_flush_done}
  ));
  a_out_hold :
  assert property (@(posedge clk) disable iff (!armed)
      lck_trk_np_valid && !trk_lck_np_ready |=>
      lck_trk_np_valid && out_fixed == $past(
      out_fixed
  ) && lck_trk_np.req.age >= $past(
      lck_trk_np.req.age
  ) && lck_trk_np.orphan >= $past(
      lck_trk_np.orphan
  ));
  a_ready_after_reset :
  assert property (@(posedge clk) disable iff (!armed) !running_q |-> !lck_oq_np_ready);
  a_ready_full :
  assert property (@(posedge clk) disable iff (!armed) !in_room |-> !lck_oq_np_ready);
  // The registered ready equals the ring's room in the same cycle
  a_ready_registered :
  assert property (@(posedge clk) disable iff (!armed)
      lck_oq_np_ready == (running_q && in_room));
  a_locked_atomic :
  assert property (@(posedge clk) disable iff (!armed)
      lck_trk_np_valid && lck_trk_np.locked |->
      lck_trk_np.req.kind inside {KIND_FETCHADD, KIND_SWAP, KIND_CAS} &&
      32'(lck_trk_np.lock_idx) < N_LOCK);
  a_age_bound :
  assert property (@(posedge clk) disable iff (!armed)
      lck_trk_np_valid |-> lck_trk_np.req.age <= AGE_EXPIRED);

  // Counts
  a_lock_spare :
  assert property (@(posedge clk) disable iff (!armed)
      lock_spare_q == (~lock_valid_q & ~lock_pick_q) && lock_spare_any == (lock_spare_q != '0));
  a_lock_pick_free :
  assert property (@(posedge clk) disable iff (!armed) $onehot0(
      lock_pick_q
  ) && (lock_pick_q & lock_valid_q) == '0 && lock_pick_valid_q == (lock_pick_q != '0));
  a_park_count :
  assert property (@(posedge clk) disable iff (!armed)
      32'(park_count_q) == park_used && park_used <= N_PARK);
  a_park_room :
  assert property (@(posedge clk) disable iff (!armed) park_push |-> park_used < N_PARK);
  a_grant_entry :
  assert property (@(posedge clk) disable iff (!armed) grant |-> lock_pick_valid_q);
  // A parked atomic never leaves without an entry, so the exit stage never waits for one
  a_exit_entry :
  assert property (@(posedge clk) disable iff (!armed)
      exit_leave && exit_grant |-> lock_pick_valid_q);

  // The head of the input ring is compared from its own copy of line and kind,
  // and knows from a flag whether it follows the decision stage on its line
  a_head_copy :
  assert property (@(posedge clk) disable iff (!armed) head_copy_ok);

  // The output data is steered by the exit slot in place of exit_valid
  a_exit_slot :
  assert property (@(posedge clk) disable iff (!armed) $onehot0(
      exit_slot
  ) && exit_valid == (exit_slot != '0));

  // Flush
  a_flush_empty :
  assert property (@(posedge clk) disable iff (!armed)
      lck_flush_done |-> !lck_trk_np_valid && park_used == 0);

  c_park_full :
  cover property (@(posedge clk) disable iff (!armed) park_used == N_PARK);
  c_lock_full :
  cover property (@(posedge clk) disable iff (!armed) lock_used == N_LOCK);
  c_exit_grant :
  cover property (@(posedge clk) disable iff (!armed) exit_leave && exit_grant);
  c_expired_exit :
  cover property (@(posedge clk) disable iff (!armed) exit_leave && !exit_grant && !far_down_q);
  c_orphan_exit :
  cover property (@(posedge clk) disable iff (!armed)
      exit_leave && exit_orphan && !err_lck_req_down);
  c_live_passes_orphan :
  cover property (@(posedge clk) disable iff (!armed)
      out_take && !lck_trk_np.orphan && orphan_inside);

  // No grant on a locked line. The picked entry takes the granted line in
  // the grant cycle, so we compare it with the table as it was then.
  logic [N_LOCK-1:0]             valid_before;
  logic [N_LOCK-1:0][LINE_W-1:0] line_before;
  logic [N_LOCK-1:0]             pick_before;
  logic                          grant_before;
  logic [LINE_W-1:0]             granted_line;
  logic                          granted_on_locked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_before <= 1'b0;
      valid_before <= '0;
      pick_before  <= '0;
    end else begin
      grant_before <= grant;
      valid_before <= lock_valid_q;
      pick_before  <= lock_pick_q;
    end
  end

  always_ff @(posedge clk) begin
    line_before <= lock_line_q;
  end

  always_comb begin
    granted_line = '0;
    for (int e = 0; e < N_LOCK; e++) begin
      if (pick_before[e]) granted_line = lock_line_q[e];
    end
    granted_on_locked = 1'b0;
    for (int e = 0; e < N_LOCK; e++) begin
      if (valid_before[e] && line_before[e] == granted_line) granted_on_locked = 1'b1;
    end
  end

  a_grant_line_free :
  assert property (@(posedge clk) disable iff (!armed) grant_before |-> !granted_on_locked);

  // Atomics that left with an entry, until it is released. The release may
  // come in the cycle the atomic leaves.
  logic [N_LOCK-1:0]             flight_q;
  logic [N_LOCK-1:0][LINE_W-1:0] flight_line_q;
  logic                          out_second_atomic;
  logic                          out_entry_wrong;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      for (int e = 0; e < N_LOCK; e++) begin
        if ((rel_lck_valid[0] && 32'(rel_lck_idx[0]) == e) ||
            (rel_lck_valid[1] && 32'(rel_lck_idx[1]) == e)) begin
          flight_q[e] <= 1'b0;
        end else if (out_take && lck_trk_np.locked && 32'(lck_trk_np.lock_idx) == e) begin
          flight_q[e] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < N_LOCK; e++) begin
      if (out_take && lck_trk_np.locked && 32'(lck_trk_np.lock_idx) == e) begin
        flight_line_q[e] <= out_line;
      end
    end
  end

  always_comb begin
    out_second_atomic = 1'b0;
    out_entry_wrong   = (32'(lck_trk_np.lock_idx) >= N_LOCK);
    for (int e = 0; e < N_LOCK; e++) begin
      if (flight_q[e] && flight_line_q[e] == out_line) out_second_atomic = 1'b1;
      if (32'(lck_trk_np.lock_idx) == e &&
          (!lock_valid_q[e] || lock_line_q[e] != out_line || flight_q[e])) begin
        out_entry_wrong = 1'b1;
      end
    end
  end

  // One atomic in flight per line, on the entry that holds its line
  a_one_atomic_per_line :
  assert property (@(posedge clk) disable iff (!armed)
      out_take && lck_trk_np.locked |-> !out_second_atomic);
  a_locked_entry_line :
  assert property (@(posedge clk) disable iff (!armed)
      out_take && lck_trk_np.locked |-> !out_entry_wrong);

  // Nothing lost: an empty stage holds no request
  logic shadow_empty;

  always_comb begin
    shadow_empty = 1'b1;
    for (int s = 0; s < N_SHADOW; s++) begin
      if (shadow_valid[s]) shadow_empty = 1'b0;
    end
  end

  a_flush_nothing_inside :
  assert property (@(posedge clk) disable iff (!armed) lck_flush_done |-> shadow_empty);

  // A parked request leaves the side queue's RAM as it parked. The age is
  // counted in flops and checked above.
  np_req_t slot_copy[N_PARK];
  np_req_t exit_expected;
  np_req_t exit_seen;

  always_ff @(posedge clk) begin
    for (int s = 0; s < N_PARK; s++) begin
      if (park_push && park_free_slot[s]) slot_copy[s] <= park_push_req;
    end
  end

  always_comb begin
    exit_expected = '0;
    for (int s = 0; s < N_PARK; s++) begin
      if (exit_slot[s]) exit_expected = slot_copy[s];
    end
    exit_expected.age = '0;
    exit_seen = exit_req;
    exit_seen.age = '0;
  end

  // The registered answers of which slots may leave are those of the slots
  logic [N_PARK-1:0] leave_read;
  logic [N_PARK-1:0] leave_all;

  always_comb begin
    for (int s = 0; s < N_PARK; s++) begin
      leave_all[s] = slot_valid_q[s] &&
                     (slot_free_exit[s] || (slot_wait_q[s] == '0 && !slot_blocked_q[s]));
      leave_read[s] = slot_valid_q[s] &&
                      (slot_free_exit[s] || (slot_wait_q[s] == '0 && !slot_blocked_q[s] &&
                                             !slot_atomic_q[s]));
    end
  end

  a_leave_exact :
  assert property (@(posedge clk) disable iff (!armed)
      leave_read_q == leave_read && leave_all_q == leave_all);
  a_exit_request :
  assert property (@(posedge clk) disable iff (!armed) exit_leave |-> exit_seen == exit_expected);
  a_exit_read :
  assert property (@(posedge clk) disable iff (!armed) exit_leave |-> exit_ready && exit_valid);
  c_park_beside_pick :
  cover property (@(posedge clk) disable iff (!armed) park_beside_pick);
  c_exit_late :
  cover property (@(posedge clk) disable iff (!armed) exit_valid && !exit_ready);

endmodule

bind edy_lock edy_lock_chk #(
    .N_LOCK(N_LOCK)
) u_edy_lock_chk (
    .clk(clk),
    .rst_n(rst_n),
    .oq_lck_np_valid(oq_lck_np_valid),
    .oq_lck_np(oq_lck_np),
    .lck_oq_np_ready(lck_oq_np_ready),
    .oq_lck_np_enq(oq_lck_np_enq),
    .lck_trk_np_valid(lck_trk_np_valid),
    .lck_trk_np(lck_trk_np),
    .trk_lck_np_ready(trk_lck_np_ready),
    .rel_lck_valid(rel_lck_valid),
    .rel_lck_idx(rel_lck_idx),
    .err_lck_req_down(err_lck_req_down),
    .lck_flush_done(lck_flush_done),
    .far_down_q(far_down_q),
    .in_room(u_in.used < 3'd3),
    .lock_valid_q(lock_valid_q),
    .lock_line_q(lock_line_q),
    .lock_pick_q(lock_pick_q),
    .lock_pick_valid_q(lock_pick_valid_q),
    .lock_spare_q(lock_spare_q),
    .lock_spare_any(lock_spare_any_q),
    .grant(grant),
    .park_push(park_push),
    .park_push_req(dec_req),
    .slot_valid_q(u_park.slot_valid_q),
    .park_free_slot(u_park.park_free_slot),
    .park_beside_pick(park_push && u_park.pick && u_park.pick_allowed),
    .slot_wait_q(u_park.slot_wait_q),
    .slot_blocked_q(u_park.slot_blocked_q),
    .slot_atomic_q(u_park.slot_atomic_q),
    .slot_free_exit(u_park.slot_free_exit),
    .leave_read_q(u_park.leave_read_q),
    .leave_all_q(u_park.leave_all_q),
    .park_count_q(park_count_q),
    .exit_leave(exit_leave),
    .exit_valid(exit_valid),
    .exit_ready(exit_ready),
    .exit_req(exit_req),
    .exit_slot(exit_slot),
    .exit_grant(exit_grant),
    .head_copy_ok(!u_in.in_head_valid ||
                  (u_in.head_line_q == u_in.data_q[u_in.head_ptr_q].hdr.addr[63:LINE_LSB] &&
                   u_in.head_kind_q == u_in.data_q[u_in.head_ptr_q].kind &&
                   (!u_in.dec_valid_q || u_in.in_head_same_line ==
                    (u_in.head_line_q == u_in.data_q[u_in.dec_ptr_q].hdr.addr[63:LINE_LSB])))),
    .exit_orphan(exit_orphan),
    .queue_count_q(queue_count_q),
    .queue_orphans_q(queue_orphans_q)
);
// verilator lint_on UNUSEDSIGNAL
