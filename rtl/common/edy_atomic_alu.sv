// AtomicOp arithmetic shared by the synchronization memory and the atomic
// engine. Purely combinational: the caller registers its inputs and its
// result, because the 64-bit add and the 128-bit compare take most of a
// cycle at 533 MHz. Values are little-endian with the operand at bit 0, and
// bits above the operand size pass through from the old value. A CAS gives
// its swapped value whatever the compare, and a failed compare only clears
// alu_write, so the compare drives no select of the result.
module edy_atomic_alu
  import edy_pkg::*;
(
    input  atomic_op_e           alu_op,
    input  atomic_size_e         alu_size,
    input  logic         [127:0] alu_old,
    input  logic         [127:0] alu_operand,
    input  logic         [127:0] alu_compare,
    output logic         [127:0] alu_new,
    output logic                 alu_write
);

  localparam int unsigned BLOCK_W = 16;
  localparam int unsigned N_BLOCK = 64 / BLOCK_W;

  logic [    127:0]              size_mask;
  logic [N_BLOCK-1:0][BLOCK_W:0] block_sum;
  logic [N_BLOCK-1:0][BLOCK_W:0] block_sum_carry;
  logic [  N_BLOCK:0]            carry;
  logic [     63:0]              sum_wide;
  logic [    127:0]              sum;
  logic                          compare_equal;

  always_comb begin
    case (alu_size)
      ATOMIC_32: size_mask = {96'd0, {32{1'b1}}};
      ATOMIC_64: size_mask = {64'd0, {64{1'b1}}};
      default:   size_mask = {128{1'b1}};
    endcase
  end

  // FetchAdd wraps at the operand size. Every 16-bit block above the lowest
  // is added both ways and picked by the carry into it, so the longest path
  // is one 16-bit add and three selects. Synthesis builds an add as a chain
  // of adder cells, and with 32-bit blocks the chain and the selects behind
  // it missed the cycle.
  assign carry[0] = 1'b0;

  for (genvar b = 0; b < N_BLOCK; b++) begin : g_block
    assign block_sum[b] = {1'b0, alu_old[BLOCK_W*b+:BLOCK_W]} + {1'b0, alu_operand[BLOCK_W*b+:BLOCK_W]};
    if (b == 0) begin : g_lowest
      assign block_sum_carry[b] = '0;
    end else begin : g_upper
      assign block_sum_carry[b] = {1'b0, alu_old[BLOCK_W*b+:BLOCK_W]} +
          {1'b0, alu_operand[BLOCK_W*b+:BLOCK_W]} + (BLOCK_W + 1)'(1);
    end
    assign carry[b+1] = carry[b] ? block_sum_carry[b][BLOCK_W] : block_sum[b][BLOCK_W];
    assign sum_wide[BLOCK_W*b+:BLOCK_W] = carry[b] ? block_sum_carry[b][BLOCK_W-1:0] :
        block_sum[b][BLOCK_W-1:0];
  end

  assign sum = (alu_size == ATOMIC_32) ? {alu_old[127:32], sum_wide[31:0]} : {alu_old[127:64], sum_wide};

  logic unused_carry;
  assign unused_carry = carry[N_BLOCK];

  assign compare_equal = ((alu_old ^ alu_compare) & size_mask) == '0;

  always_comb begin
    case (alu_op)
      ATOMIC_FETCHADD: begin
        alu_new   = sum;
        alu_write = 1'b1;
      end
      ATOMIC_SWAP: begin
        alu_new   = (alu_operand & size_mask) | (alu_old & ~size_mask);
        alu_write = 1'b1;
      end
      default: begin
        alu_new   = (alu_operand & size_mask) | (alu_old & ~size_mask);
        alu_write = compare_equal;
      end
    endcase
  end

endmodule
