// Dword rotator toward higher dword indices
module edy_rx_parse_rotate
  import edy_rx_parse_pkg::*;
(
    input  logic [DW_PER_BEAT-1:0][31:0] beat_rot_data,
    input  logic [   DW_IDX_W-1:0]       beat_rot_amount,
    output logic [DW_PER_BEAT-1:0][31:0] rot_row_data
);

  for (genvar k = 0; k <= DW_IDX_W; k++) begin : g_level
    logic [DW_PER_BEAT-1:0][31:0] data;

    if (k == 0) begin : g_in
      assign data = beat_rot_data;
    end else begin : g_step
      localparam int unsigned STEP = 1 << (k - 1);
      for (genvar d = 0; d < DW_PER_BEAT; d++) begin : g_dw
        assign data[d] = beat_rot_amount[k-1] ? g_level[k-1].data[(d+DW_PER_BEAT-STEP)%DW_PER_BEAT]
                                               : g_level[k-1].data[d];
      end
    end
  end

  assign rot_row_data = g_level[DW_IDX_W].data;

endmodule
