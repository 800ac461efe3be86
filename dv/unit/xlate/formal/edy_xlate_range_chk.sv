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
  localparam int unsigned PAGE_W = BAR2_LOG2 - WIN_ADDR_LSB;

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

  // A window that the lanes may hit keeps its size mask equal to its size, in every copy
  // that a lane compares with. Induction needs this, because the mask decides the hit and
  // the size decides the translation.
  for (genvar lane = 0; lane < N_SLOT; lane++) begin : g_size
    for (genvar w = 0; w < N_WIN; w++) begin : g_win
      win_state_t state;
      logic       mask_match;

      assign state = state_lane_win_s1[lane][w];

      always_comb begin
        mask_match = 1'b1;
        for (int unsigned i = 0; i < PAGE_W; i++) begin
          if (state.size_mask[i] != ((i + WIN_ADDR_LSB) >= 32'(state.size_log2))) mask_match = 1'b0;
        end
      end

      always_comb begin
        if (rst_n) begin
          assert (!state.size_ok || (mask_match && 32'(state.size_log2) >= WIN_SIZE_LOG2_MIN &&
                                     32'(state.size_log2) < BAR2_LOG2));
        end
      end
    end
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

    // Crossing TLPs through a window and through a segment, the longest ending at the top
    always_ff @(posedge clk) begin
      if (rst_n && settled >= 3'd3) begin
        cover (out.hdr_valid && out.dest == DEST_CROSS && !out.lut_hit);
        cover (out.hdr_valid && out.dest == DEST_CROSS && out.lut_hit);
        cover (out.hdr_valid && out.dest == DEST_CROSS && !out.lut_hit && 32'(win.size_log2) > WIN_SIZE_LOG2_MIN &&
               last == range_high - 65'd4 && out.info.extent_dw > 11'd1);
        cover (out.hdr_valid && out.dest == DEST_CROSS && out.lut_hit &&
               last == range_high - 65'd4 && out.info.extent_dw > 11'd1);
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
