// Assertions of the two-entry queue with a registered front
// verilator lint_off SYNCASYNCNET
module edy_sync_queue2_chk #(
    parameter int unsigned WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             queue_push,
    input logic             queue_pop,
    input logic             queue_full,
    input logic             queue_empty,
    input logic [WIDTH-1:0] queue_head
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

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!armed) queue_push |-> !queue_full);
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!armed) queue_pop |-> !queue_empty);
  a_front_held :
  assert property (@(posedge clk) disable iff (!armed)
    !queue_empty && !queue_pop |=> !queue_empty && $stable(
      queue_head
  ));

  c_full :
  cover property (@(posedge clk) disable iff (!armed) queue_full && queue_pop);

endmodule

bind edy_sync_queue2 edy_sync_queue2_chk #(
    .WIDTH(WIDTH)
) u_edy_sync_queue2_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .queue_push (queue_push),
    .queue_pop  (queue_pop),
    .queue_full (queue_full),
    .queue_empty(queue_empty),
    .queue_head (queue_head)
);
// verilator lint_on SYNCASYNCNET
