// Lock stage invariants in the form the prover reads, bound to edy_lock
module edy_lock_order_chk
  import edy_pkg::*;
#(
    parameter  int unsigned N_LOCK    = N_LOCK_DEF,
    localparam int unsigned LINE_W    = 64 - LINE_LSB,
    localparam int unsigned N_ARRIVAL = 16
) (
    input logic clk,
    input logic rst_n,

    input logic    oq_lck_np_valid,
    input np_req_t oq_lck_np,
    input logic    lck_oq_np_ready,
    input logic [1:0] oq_lck_np_enq,

    input logic     lck_trk_np_valid,
    input lck_req_t lck_trk_np,
    input logic     trk_lck_np_ready,

    input logic [1:0]                 rel_lck_valid,
    input logic [1:0][LOCK_IDX_W-1:0] rel_lck_idx,
    input logic                       lck_flush_done,
    input logic                       err_lck_req_down,

    input logic                          far_down_q,
    input logic [N_LOCK-1:0]             lock_valid_q,
    input logic [N_LOCK-1:0][LINE_W-1:0] lock_line_q,
    input logic                          grant,
    input logic [LINE_W-1:0]             grant_line,
    input logic                          exit_leave,
    input logic                          exit_grant
);

  localparam int unsigned ID_W = $clog2(N_ARRIVAL);

  logic              in_take;
  logic              out_take;
  logic [  ID_W-1:0] in_id;
  logic [  ID_W-1:0] out_id;
  logic [LINE_W-1:0] out_line;

  assign in_take  = oq_lck_np_valid && lck_oq_np_ready;
  assign out_take = lck_trk_np_valid && trk_lck_np_ready;
  assign in_id    = oq_lck_np.hdr.tag[ID_W-1:0];
  assign out_id   = lck_trk_np.req.hdr.tag[ID_W-1:0];
  assign out_line = lck_trk_np.req.hdr.addr[63:LINE_LSB];

  // Requests inside, by the arrival number that the wrapper puts in the tag
  logic [N_ARRIVAL-1:0]             inside_q;
  logic [N_ARRIVAL-1:0]             doomed_q;
  logic [N_ARRIVAL-1:0][LINE_W-1:0] line_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inside_q <= '0;
      doomed_q <= '0;
    end else begin
      if (far_down_q) doomed_q <= '1;
      if (out_take) inside_q[out_id] <= 1'b0;
      if (in_take) begin
        inside_q[in_id] <= 1'b1;
        doomed_q[in_id] <= far_down_q;
        line_q[in_id]   <= oq_lck_np.hdr.addr[63:LINE_LSB];
      end
    end
  end

  // Orphans. The crossing queue keeps its order, so arrival n is the n-th
  // request that entered it. Those that entered up to the last cycle with the
  // requester down are orphans, and so is every request inside in such a cycle.
  logic [       ID_W:0] entered_q;
  logic [       ID_W:0] entered_now;
  logic [       ID_W:0] orphan_bound_q;
  logic [N_ARRIVAL-1:0] orphan_q;
  logic                 in_orphan;

  assign entered_now = entered_q + (ID_W + 1)'(oq_lck_np_enq[0]) + (ID_W + 1)'(oq_lck_np_enq[1]);
  assign in_orphan   = err_lck_req_down || ({1'b0, in_id} < orphan_bound_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entered_q      <= '0;
      orphan_bound_q <= '0;
      orphan_q       <= '0;
    end else begin
      entered_q <= entered_now;
      if (err_lck_req_down) begin
        orphan_bound_q <= entered_now;
        orphan_q       <= '1;
      end
      if (in_take) orphan_q[in_id] <= in_orphan;
    end
  end

  // Atomics that left with an entry, until the entry is released, which may
  // be in the cycle it leaves
  logic [N_LOCK-1:0]             flight_q;
  logic [N_LOCK-1:0][LINE_W-1:0] flight_line_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      for (int e = 0; e < N_LOCK; e++) begin
        if ((rel_lck_valid[0] && rel_lck_idx[0] == LOCK_IDX_W'(e)) ||
            (rel_lck_valid[1] && rel_lck_idx[1] == LOCK_IDX_W'(e))) begin
          flight_q[e] <= 1'b0;
        end else if (out_take && lck_trk_np.locked && lck_trk_np.lock_idx == LOCK_IDX_W'(e)) begin
          flight_q[e]      <= 1'b1;
          flight_line_q[e] <= out_line;
        end
      end
    end
  end

  // Facts of this cycle
  logic dup_line;
  logic grant_on_locked;
  logic out_passed;
  logic out_second_atomic;
  logic out_entry_wrong;

  always_comb begin
    dup_line = 1'b0;
    grant_on_locked = 1'b0;
    for (int e = 0; e < N_LOCK; e++) begin
      for (int f = e + 1; f < N_LOCK; f++) begin
        if (lock_valid_q[e] && lock_valid_q[f] && lock_line_q[e] == lock_line_q[f]) dup_line = 1'b1;
      end
      if (grant && lock_valid_q[e] && lock_line_q[e] == grant_line) grant_on_locked = 1'b1;
    end

    out_passed = 1'b0;
    for (int a = 0; a < N_ARRIVAL; a++) begin
      if (inside_q[a] && ID_W'(a) < out_id && line_q[a] == out_line) out_passed = 1'b1;
    end

    out_second_atomic = 1'b0;
    for (int e = 0; e < N_LOCK; e++) begin
      if (flight_q[e] && flight_line_q[e] == out_line) out_second_atomic = 1'b1;
    end

    out_entry_wrong = (32'(lck_trk_np.lock_idx) >= N_LOCK);
    for (int e = 0; e < N_LOCK; e++) begin
      if (lck_trk_np.lock_idx == LOCK_IDX_W'(e) &&
          (!lock_valid_q[e] || lock_line_q[e] != out_line || flight_q[e])) begin
        out_entry_wrong = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // One entry per line, and no grant on a locked line
      assert (!dup_line);
      assert (!grant_on_locked);

      // One atomic in flight per line, on the entry that holds its line
      if (out_take && lck_trk_np.locked) begin
        assert (!out_second_atomic);
        assert (!out_entry_wrong);
      end

      // Nothing invented or duplicated, and same-line order for live requests
      if (out_take) begin
        assert (inside_q[out_id]);
        if (lck_trk_np.req.age != AGE_EXPIRED && !doomed_q[out_id]) assert (!out_passed);
        assert (lck_trk_np.orphan == orphan_q[out_id]);
      end

      // Nothing lost: an empty stage holds no request
      if (lck_flush_done) assert (inside_q == '0);
    end
  end

  // Reached within the depth: a parked atomic leaves with a new lock, a
  // parked read leaves, and the stage drains after both
  logic exit_grant_seen_q;
  logic exit_read_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exit_grant_seen_q <= 1'b0;
      exit_read_seen_q  <= 1'b0;
    end else begin
      if (exit_leave && exit_grant) exit_grant_seen_q <= 1'b1;
      if (exit_leave && !exit_grant && !far_down_q) exit_read_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (exit_leave && exit_grant);
      cover (exit_leave && !exit_grant && !far_down_q);
      cover (out_take && !lck_trk_np.orphan && (inside_q & orphan_q) != '0);
      cover (lck_flush_done && exit_grant_seen_q && exit_read_seen_q);
    end
  end

endmodule

bind edy_lock edy_lock_order_chk #(
    .N_LOCK(N_LOCK)
) u_order_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .oq_lck_np_valid (oq_lck_np_valid),
    .oq_lck_np       (oq_lck_np),
    .lck_oq_np_ready (lck_oq_np_ready),
    .oq_lck_np_enq   (oq_lck_np_enq),
    .lck_trk_np_valid(lck_trk_np_valid),
    .lck_trk_np      (lck_trk_np),
    .trk_lck_np_ready(trk_lck_np_ready),
    .rel_lck_valid   (rel_lck_valid),
    .rel_lck_idx     (rel_lck_idx),
    .lck_flush_done  (lck_flush_done),
    .err_lck_req_down(err_lck_req_down),
    .far_down_q      (far_down_q),
    .lock_valid_q    (lock_valid_q),
    .lock_line_q     (lock_line_q),
    .grant           (grant),
    .grant_line      (grant_line),
    .exit_leave      (exit_leave),
    .exit_grant      (exit_grant)
);
