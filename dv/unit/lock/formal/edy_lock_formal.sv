// Lock stage at 8 entries on three lines, with a release environment
module edy_lock_formal
  import edy_pkg::*;
#(
    parameter int unsigned ARRIVALS = 15
) (
    input logic clk,

    input logic             in_valid,
    input logic [      1:0] in_line_pick,
    input logic [      1:0] in_kind_pick,
    input logic [AGE_W-1:0] in_age,

    input logic                       trk_ready,
    input logic [1:0]                 rel_valid,
    input logic [1:0][LOCK_IDX_W-1:0] rel_idx,
    input logic                       age_tick,
    input logic                       far_down,
    input logic [1:0]                 in_enq,
    input logic                       req_down
);

  localparam int unsigned N_LOCK = N_LOCK_MIN;
  localparam int unsigned N_ARRIVAL = 16;
  localparam int unsigned ENTRY_W = $clog2(N_LOCK);

  // Reset in the first cycle only
  logic [1:0] cycle = '0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (cycle != 2'd3) cycle <= cycle + 2'd1;
  end

  assign rst_n = (cycle != 2'd0);

  // Requests: tag is the arrival number, so arrival order is tag order
  logic           in_ready;
  logic           in_take;
  logic    [ 3:0] arrivals;
  np_req_t        in_req;
  logic    [57:0] in_line;

  always_comb begin
    // Lines 0, 1 and 2^57, so the compare is tried at both ends of the line number
    in_line = {in_line_pick[1], 56'd0, in_line_pick[0]};
    in_req = '0;
    in_req.hdr.addr = {in_line, 6'd0};
    in_req.hdr.tag = TAG_W'(arrivals);
    in_req.dest = DEST_CROSS;
    in_req.age = in_age;
    case (in_kind_pick)
      2'd0:    in_req.kind = KIND_MRD;
      2'd1:    in_req.kind = KIND_FETCHADD;
      2'd2:    in_req.kind = KIND_SWAP;
      default: in_req.kind = KIND_CAS;
    endcase
  end

  assign in_take = in_valid && in_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) arrivals <= '0;
    else if (in_take) arrivals <= arrivals + 4'd1;
  end

  // Requests enter the crossing queue, two a cycle at most, and are offered
  // from the cycle after
  logic [4:0] entered;

  always_ff @(posedge clk) begin
    if (!rst_n) entered <= '0;
    else entered <= entered + 5'(in_enq[0]) + 5'(in_enq[1]);
  end

  always_comb begin
    assume (in_age <= AGE_EXPIRED);
    if (arrivals == 4'(N_ARRIVAL - 1)) assume (!in_valid);
    assume (in_line_pick != 2'd3);
    assume (in_enq != 2'b10);
    assume (entered + 5'(in_enq[0]) + 5'(in_enq[1]) <= 5'(ARRIVALS));
    if (in_valid) assume (5'(arrivals) < entered);
  end

  // Entries held by atomics that have left the stage, or leave in this cycle.
  // Only those are released, as the tracker and the atomic engine do when an
  // atomic is finished.
  logic                  out_valid;
  lck_req_t              out_req;
  logic                  out_take;
  logic     [N_LOCK-1:0] held_q;

  assign out_take = out_valid && trk_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int e = 0; e < N_LOCK; e++) begin
        if ((rel_valid[0] && rel_idx[0] == LOCK_IDX_W'(e)) ||
            (rel_valid[1] && rel_idx[1] == LOCK_IDX_W'(e)))
          held_q[e] <= 1'b0;
        else if (out_take && out_req.locked && out_req.lock_idx == LOCK_IDX_W'(e))
          held_q[e] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      if (rel_valid[k]) begin
        assume ((32'(rel_idx[k]) < N_LOCK) &&
                (held_q[rel_idx[k][ENTRY_W-1:0]] || (out_take && out_req.locked && out_req.lock_idx == rel_idx[k])));
      end
    end
    if (rel_valid == 2'b11) assume (rel_idx[0] != rel_idx[1]);
  end

  logic flush_done;

  edy_lock #(
      .N_LOCK(N_LOCK)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .oq_lck_np_valid (in_valid),
      .oq_lck_np       (in_req),
      .lck_oq_np_ready (in_ready),
      .lck_trk_np_valid(out_valid),
      .lck_trk_np      (out_req),
      .trk_lck_np_ready(trk_ready),
      .rel_lck_valid   (rel_valid),
      .rel_lck_idx     (rel_idx),
      .trk_lck_age_tick(age_tick),
      .err_lck_far_down(far_down),
      .oq_lck_np_enq   (in_enq),
      .err_lck_req_down(req_down),
      .lck_flush_done  (flush_done)
  );

endmodule
