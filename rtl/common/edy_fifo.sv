// Flop FIFO with first-word fall-through
module edy_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               fifo_push,
    input  logic [  WIDTH-1:0] fifo_wdata,
    input  logic               fifo_pop,
    output logic               fifo_full,
    output logic               fifo_empty,
    output logic [  WIDTH-1:0] fifo_rdata,
    output logic [COUNT_W-1:0] fifo_count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);

  logic [WIDTH-1:0] mem       [DEPTH];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;

  // Storage
  always_ff @(posedge clk) begin
    if (fifo_push) begin
      mem[write_ptr] <= fifo_wdata;
    end
  end

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
    end else if (fifo_push) begin
      write_ptr <= (write_ptr == LAST_PTR) ? '0 : write_ptr + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr <= '0;
    end else if (fifo_pop) begin
      read_ptr <= (read_ptr == LAST_PTR) ? '0 : read_ptr + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count <= '0;
    end else if (fifo_push != fifo_pop) begin
      fifo_count <= fifo_push ? fifo_count + 1'b1 : fifo_count - 1'b1;
    end
  end

  assign fifo_full  = (fifo_count == COUNT_W'(DEPTH));
  assign fifo_empty = (fifo_count == '0);

  // Head word as an AND-OR mux, because DEPTH need not be a power of two
  always_comb begin
    fifo_rdata = '0;
    for (int i = 0; i < DEPTH; i++) begin
      fifo_rdata |= mem[i] & {WIDTH{read_ptr == PTR_W'(i)}};
    end
  end

endmodule
