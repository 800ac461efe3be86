// Assertions of the banked RAM queue
// verilator lint_off SYNCASYNCNET
module edy_bank_queue_chk #(
    parameter  int unsigned DEPTH   = 64,
    parameter  int unsigned N_WRITE = 2,
    parameter  int unsigned N_READ  = 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               queue_discard,
    input logic [N_WRITE-1:0] queue_push,
    input logic [COUNT_W-1:0] queue_publish,
    input logic [ N_READ-1:0] queue_pop,
    input logic [ N_READ-1:0] queue_valid,
    input logic [COUNT_W-1:0] count_q,
    input logic [COUNT_W-1:0] unpublished_q,
    input logic [COUNT_W-1:0] unread_q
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

  logic [COUNT_W:0] push_total;
  logic [COUNT_W:0] publish_limit;

  assign push_total = (COUNT_W + 1)'($countones(queue_push));
  assign publish_limit = (queue_discard ? '0 : {1'b0, unpublished_q}) + push_total;

  // Lanes fill from lane 0
  a_push_packed :
  assert property (@(posedge clk) disable iff (!armed) $onehot0(queue_push + 1'b1));
  a_pop_packed :
  assert property (@(posedge clk) disable iff (!armed) $onehot0(queue_pop + 1'b1));
  a_valid_packed :
  assert property (@(posedge clk) disable iff (!armed) $onehot0(queue_valid + 1'b1));

  // Handshake
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!armed) (queue_pop & ~queue_valid) == '0);
  a_publish_bound :
  assert property (@(posedge clk) disable iff (!armed) {1'b0, queue_publish} <= publish_limit);

  // Occupancy
  a_count_bound :
  assert property (@(posedge clk) disable iff (!armed) count_q <= COUNT_W'(DEPTH));
  a_push_room :
  assert property (@(posedge clk) disable iff (!armed)
    {1'b0, count_q} + push_total <= (COUNT_W + 1)'(DEPTH) + (COUNT_W + 1)'($countones(
      queue_pop
  )) + (queue_discard ? {1'b0, unpublished_q} : '0));
  a_unread_bound :
  assert property (@(posedge clk) disable iff (!armed) unread_q + unpublished_q <= count_q);

endmodule

bind edy_bank_queue edy_bank_queue_chk #(
    .DEPTH  (DEPTH),
    .N_WRITE(N_WRITE),
    .N_READ (N_READ)
) u_edy_bank_queue_chk (
    .clk(clk),
    .rst_n(rst_n),
    .queue_discard(queue_discard),
    .queue_push(queue_push),
    .queue_publish(queue_publish),
    .queue_pop(queue_pop),
    .queue_valid(queue_valid),
    .count_q(count_q),
    .unpublished_q(unpublished_q),
    .unread_q(unread_q)
);
// verilator lint_on SYNCASYNCNET
