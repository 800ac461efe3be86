// The window-range property of the bound checker, in the form the prover reads
module edy_xlate_range_chk
  import edy_pkg::*;
  import edy_xlate_pkg::*;
#(
    parameter int unsigned N_WIN     = N_WIN_DEF,
    parameter int unsigned N_LUT     = N_LUT_DEF,
    parameter int unsigned BAR2_LOG2 = BAR2_LOG2_DEF
) (
    input logic                               clk,
    input logic                               rst_n,
    input xl_slot_t   [N_SLOT-1:0]            xl_oq_slot,
    input win_state_t [N_SLOT-1:0][N_WIN-1:0] state_lane_win_s1,
    input lut_entry_t [N_SLOT-1:0]            state_lane_lut_s1
);

  localparam int unsigned SEG_LOG2 = BAR2_LOG2 - 1 - $clog2(N_LUT);

  // State as each lane compared with it, two cycles before the output
  win_state_t [N_SLOT-1:0][N_WIN-1:0] win_prev;
  win_state_t [N_SLOT-1:0][N_WIN-1:0] win_compared;
  lut_entry_t [N_SLOT-1:0]            lut_prev;
  lut_entry_t [N_SLOT-1:0]            lut_compared;

  always_ff @(posedge clk) begin
    win_prev     <= state_lane_win_s1;
    win_compared <= win_prev;
    lut_prev     <= state_lane_lut_s1;
    lut_compared <= lut_prev;
  end

  logic [2:0] settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= '0;
    else if (settled != 3'd7) settled <= settled + 3'd1;
  end

  for (genvar lane = 0; lane < N_SLOT; lane++) begin : g_lane
    xl_slot_t          out;
    win_state_t        win;
    logic       [64:0] first;
    logic       [64:0] last;
    logic       [64:0] range_low;
    logic       [64:0] range_high;

    assign out   = xl_oq_slot[lane];
    assign win   = win_compared[lane][out.win];
    assign first = {1'b0, out.info.hdr.addr};
    assign last  = first + 65'({out.info.extent_dw, 2'b00}) - 65'd4;

    always_comb begin
      if (out.lut_hit) begin
        range_low = {1'b0, lut_compared[lane].base, {WIN_ADDR_LSB{1'b0}}} &
            ~((65'd1 << SEG_LOG2) - 65'd1);
        range_high = range_low + (65'd1 << SEG_LOG2);
      end else begin
        range_low  = {1'b0, win.xlat, {WIN_ADDR_LSB{1'b0}}} & ~((65'd1 << win.size_log2) - 65'd1);
        range_high = range_low + (65'd1 << win.size_log2);
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n && settled >= 3'd3) begin
        assert (!(out.hdr_valid && out.dest == DEST_CROSS) ||
                ((first >= range_low) && (last < range_high)));
      end
    end
  end

endmodule

bind edy_xlate edy_xlate_range_chk #(
    .N_WIN    (N_WIN),
    .N_LUT    (N_LUT),
    .BAR2_LOG2(BAR2_LOG2)
) u_range_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .xl_oq_slot       (xl_oq_slot),
    .state_lane_win_s1(state_lane_win_s1),
    .state_lane_lut_s1(state_lane_lut_s1)
);
