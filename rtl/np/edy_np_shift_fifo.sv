// FIFO whose entries move toward the head, so both heads and their valids are flops
module edy_np_shift_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          fifo_push,
    input  logic [  WIDTH-1:0]            fifo_wdata,
    input  logic [        1:0]            fifo_pop,
    input  logic [COUNT_W-1:0]            fifo_trim,
    output logic [        1:0]            fifo_head_valid,
    output logic [        1:0]            fifo_head_valid_next,
    output logic [        1:0][WIDTH-1:0] fifo_head,
    output logic [COUNT_W-1:0]            fifo_count,
    output logic [COUNT_W-1:0]            fifo_count_next
);

  logic [DEPTH-1:0][WIDTH-1:0] entry_q;
  logic [        1:0]          valid_q;
  logic [        1:0]          pop_count;
  logic [  COUNT_W-1:0]        kept;

  if (DEPTH < 2) begin : g_depth_check
    $error("edy_np_shift_fifo needs a DEPTH of at least 2");
  end

  // A pop of entry 1 comes only with entry 0, and only valid entries are popped. A trim
  // removes entries from the tail, which must be neither popped nor pushed in its cycle.
  assign pop_count = 2'(fifo_pop[0] && valid_q[0]) + 2'(fifo_pop[1] && fifo_pop[0] && valid_q[1]);
  assign kept            = fifo_count - COUNT_W'(pop_count) - fifo_trim;
  assign fifo_count_next = kept + COUNT_W'(fifo_push);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q    <= '0;
      fifo_count <= '0;
    end else begin
      valid_q    <= fifo_head_valid_next;
      fifo_count <= fifo_count_next;
    end
  end

  // Each entry takes the one behind it by the number popped, or the pushed word
  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (fifo_push && COUNT_W'(i) == kept) begin
        entry_q[i] <= fifo_wdata;
      end else if (pop_count == 2'd1 && i + 1 < DEPTH) begin
        entry_q[i] <= entry_q[(i+1)%DEPTH];
      end else if (pop_count == 2'd2 && i + 2 < DEPTH) begin
        entry_q[i] <= entry_q[(i+2)%DEPTH];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      fifo_head_valid_next[i] = (COUNT_W'(i) < kept) || (fifo_push && COUNT_W'(i) == kept);
    end
  end

  assign fifo_head       = {entry_q[1], entry_q[0]};
  assign fifo_head_valid = valid_q[1:0];

endmodule
