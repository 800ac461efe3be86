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

  logic [127:0] size_mask;
  logic [ 32:0] sum_low;
  logic [ 31:0] sum_high;
  logic [ 31:0] sum_high_carry;
  logic [ 63:0] sum_wide;
  logic [ 31:0] sum_narrow;
  logic [127:0] sum;
  logic         compare_equal;

  always_comb begin
    case (alu_size)
      ATOMIC_32: size_mask = {96'd0, {32{1'b1}}};
      ATOMIC_64: size_mask = {64'd0, {64{1'b1}}};
      default:   size_mask = {128{1'b1}};
    endcase
  end

  // FetchAdd wraps at the operand size. The upper half of the 64-bit sum is
  // added both ways and picked by the carry of the lower half, because one
  // 64-bit carry chain does not fit the cycle with the selects behind it.
  assign sum_low = {1'b0, alu_old[31:0]} + {1'b0, alu_operand[31:0]};
  assign sum_high = alu_old[63:32] + alu_operand[63:32];
  assign sum_high_carry = alu_old[63:32] + alu_operand[63:32] + 32'd1;
  assign sum_wide = {sum_low[32] ? sum_high_carry : sum_high, sum_low[31:0]};
  assign sum_narrow = sum_low[31:0];

  assign sum = (alu_size == ATOMIC_32) ? {alu_old[127:32], sum_narrow} : {alu_old[127:64], sum_wide};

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
