// Flop FIFO with one push and up to two pops per cycle, both heads visible
module edy_np_fifo2 #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          fifo_clear,
    input  logic                          fifo_push,
    input  logic [  WIDTH-1:0]            fifo_wdata,
    input  logic [        1:0]            fifo_pop,
    output logic [        1:0]            fifo_head_valid,
    output logic [        1:0][WIDTH-1:0] fifo_head,
    output logic [COUNT_W-1:0]            fifo_count
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic [WIDTH-1:0] mem           [DEPTH];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] read_ptr_next;
  logic [      1:0] pop_count;

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("edy_np_fifo2 needs a power-of-two DEPTH of at least 2");
  end

  assign pop_count = 2'(fifo_pop[0]) + 2'(fifo_pop[1]);
  assign read_ptr_next = read_ptr + PTR_W'(1);

  // Storage
  always_ff @(posedge clk) begin
    if (fifo_push) begin
      mem[write_ptr] <= fifo_wdata;
    end
  end

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr  <= '0;
      read_ptr   <= '0;
      fifo_count <= '0;
    end else if (fifo_clear) begin
      write_ptr  <= '0;
      read_ptr   <= '0;
      fifo_count <= '0;
    end else begin
      if (fifo_push) begin
        write_ptr <= write_ptr + PTR_W'(1);
      end
      read_ptr   <= read_ptr + PTR_W'(pop_count);
      fifo_count <= fifo_count + COUNT_W'(fifo_push) - COUNT_W'(pop_count);
    end
  end

  // Heads
  assign fifo_head[0] = mem[read_ptr];
  assign fifo_head[1] = mem[read_ptr_next];
  assign fifo_head_valid[0] = (fifo_count != '0);
  assign fifo_head_valid[1] = (fifo_count > COUNT_W'(1));

endmodule
