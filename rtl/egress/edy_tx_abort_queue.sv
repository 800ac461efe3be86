// Header queue of the abort path, two in and two out per cycle, with room
// for two more as a register
module edy_tx_abort_queue #(
    parameter int unsigned WIDTH = 96,
    parameter int unsigned DEPTH = 4
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [1:0]            queue_push,
    input  logic [1:0][WIDTH-1:0] queue_wdata,
    input  logic [1:0]            queue_pop,
    output logic [1:0]            queue_head_valid,
    output logic [1:0][WIDTH-1:0] queue_head,
    output logic                  queue_room_two
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [COUNT_W-1:0] count;
  logic [1:0] push_count;
  logic [1:0] pop_count;

  if (DEPTH < 4 || (DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("edy_tx_abort_queue needs a power-of-two DEPTH of at least 4");
  end

  assign push_count = 2'(queue_push[0]) + 2'(queue_push[1]);
  assign pop_count  = 2'(queue_pop[0]) + 2'(queue_pop[1]);

  // Storage, entry 1 after entry 0
  always_ff @(posedge clk) begin
    if (queue_push[0]) begin
      mem[write_ptr] <= queue_wdata[0];
    end
    if (queue_push[1]) begin
      mem[write_ptr+PTR_W'(1)] <= queue_wdata[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
      queue_room_two <= 1'b0;
    end else begin
      write_ptr <= write_ptr + PTR_W'(push_count);
      read_ptr  <= read_ptr + PTR_W'(pop_count);
      count     <= count + COUNT_W'(push_count) - COUNT_W'(pop_count);
      queue_room_two <= (count + COUNT_W'(push_count) - COUNT_W'(pop_count)) <= COUNT_W'(DEPTH - 2);
    end
  end

  assign queue_head[0] = mem[read_ptr];
  assign queue_head[1] = mem[read_ptr+PTR_W'(1)];
  assign queue_head_valid = {count > COUNT_W'(1), count != '0};

endmodule
