// Picks 16 consecutive dwords out of a two-row window
module edy_tx_rotate
  import edy_pkg::*;
  import edy_tx_pkg::*;
(
    input  logic [ DW_PER_ROW-1:0][31:0] rot_carry_row,
    input  logic [ DW_PER_ROW-1:0][31:0] rot_new_row,
    input  logic [      OFF_W-1:0]       rot_off,
    output logic [DW_PER_BEAT-1:0][31:0] rot_beat
);

  localparam int unsigned WIN_DW = 2 * DW_PER_ROW;
  localparam int unsigned STEP_W = 4;

  logic [WIN_DW-1:0][      31:0]       window;
  logic [  STEP_W:0][WIN_DW-1:0][31:0] level;
  logic [STEP_W-1:0]                   step;

  assign window = {rot_new_row, rot_carry_row};

  // The offset runs from 1 to 16, so shift by one first and then by off - 1
  assign step   = STEP_W'(rot_off - OFF_W'(1));

  for (genvar d = 0; d < WIN_DW; d++) begin : g_first
    assign level[0][d] = (d + 1 < WIN_DW) ? window[(d+1)%WIN_DW] : 32'd0;
  end

  for (genvar k = 0; k < STEP_W; k++) begin : g_level
    localparam int unsigned STRIDE = 1 << k;
    for (genvar d = 0; d < WIN_DW; d++) begin : g_dw
      if (d + STRIDE < WIN_DW) begin : g_shift
        assign level[k+1][d] = step[k] ? level[k][d+STRIDE] : level[k][d];
      end else begin : g_edge
        assign level[k+1][d] = step[k] ? 32'd0 : level[k][d];
      end
    end
  end

  assign rot_beat = level[STEP_W][DW_PER_BEAT-1:0];

endmodule
