// Assertions of the flop FIFO
// verilator lint_off SYNCASYNCNET
module edy_fifo_chk #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               fifo_push,
    input logic [  WIDTH-1:0] fifo_wdata,
    input logic               fifo_pop,
    input logic               fifo_full,
    input logic               fifo_empty,
    input logic [  WIDTH-1:0] fifo_rdata,
    input logic [COUNT_W-1:0] fifo_count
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

  logic [COUNT_W-1:0] count_expected;
  logic               head_hold;
  logic [  WIDTH-1:0] head_prev;
  logic               fill_prev;
  logic [  WIDTH-1:0] wdata_prev;

  // Reference count and head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_expected <= '0;
      fill_prev <= 1'b0;
    end else begin
      count_expected <= count_expected + COUNT_W'(fifo_push) - COUNT_W'(fifo_pop);
      fill_prev <= fifo_push && fifo_empty;
    end
  end

  assign head_hold = !fifo_empty && !fifo_pop;

  always_ff @(posedge clk) begin
    head_prev  <= fifo_rdata;
    wdata_prev <= fifo_wdata;
  end

  // Handshake
  a_push_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown({fifo_push, fifo_pop}));
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!armed) fifo_push |-> !fifo_full);
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!armed) fifo_pop |-> !fifo_empty);

  // Occupancy
  a_count_bound :
  assert property (@(posedge clk) disable iff (!armed) fifo_count <= COUNT_W'(DEPTH));
  a_count_step :
  assert property (@(posedge clk) disable iff (!armed) count_expected == fifo_count);

  // Fall-through and head stability
  a_fall_through :
  assert property (@(posedge clk) disable iff (!armed) fill_prev |-> wdata_prev == fifo_rdata);
  a_head_stable :
  assert property (@(posedge clk) disable iff (!armed) head_hold |=> head_prev == fifo_rdata);

endmodule

bind edy_fifo edy_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_edy_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fifo_push(fifo_push),
    .fifo_wdata(fifo_wdata),
    .fifo_pop(fifo_pop),
    .fifo_full(fifo_full),
    .fifo_empty(fifo_empty),
    .fifo_rdata(fifo_rdata),
    .fifo_count(fifo_count)
);
// verilator lint_on SYNCASYNCNET
