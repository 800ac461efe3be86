// Bounded proof that no crossing TLP leaves translation outside its range
module edy_xlate_formal
  import edy_pkg::*;
(
    input logic                   clk,
    input rx_slot_t  [N_SLOT-1:0] rxp_xl_slot,
    input cfg_side_t              cfg_xl_far,
    input logic                   err_xl_far_down,
    input reg_req_t               regs_xl_req
);

  localparam int unsigned N_WIN = 2;
  localparam int unsigned N_LUT = 16;
  localparam int unsigned BAR2_LOG2 = 20;

  // Reset in the first cycle only
  logic [2:0] age = '0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (age != 3'd7) age <= age + 3'd1;
  end

  assign rst_n = (age != 3'd0);

  // The parser gives every good header an extent of 1 to 1024 dwords
  always_comb begin
    for (int lane = 0; lane < N_SLOT; lane++) begin
      assume (!rxp_xl_slot[lane].hdr_valid || rxp_xl_slot[lane].info.bad ||
              ((rxp_xl_slot[lane].info.extent_dw >= 11'd1) &&
               (rxp_xl_slot[lane].info.extent_dw <= 11'd1024)));
    end
  end

  xl_slot_t [    N_SLOT-1:0] xl_oq_slot;
  // Not checked by the range proof
  // verilator lint_off UNUSEDSIGNAL
  edy_xlate_pkg::xl_steer_t [N_SLOT-1:0] xl_oq_steer;
  // verilator lint_on UNUSEDSIGNAL
  err_evt_t [    N_SLOT-1:0] xl_err_evt;
  logic     [REG_DATA_W-1:0] xl_regs_rdata;

  edy_xlate #(
      .N_WIN    (N_WIN),
      .N_LUT    (N_LUT),
      .BAR2_LOG2(BAR2_LOG2),
      .SYNC_KIB (SYNC_KIB_MIN)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .rxp_xl_slot    (rxp_xl_slot),
      .cfg_xl_far     (cfg_xl_far),
      .err_xl_far_down(err_xl_far_down),
      .regs_xl_req    (regs_xl_req),
      .xl_oq_slot     (xl_oq_slot),
      .xl_oq_steer    (xl_oq_steer),
      .xl_err_evt     (xl_err_evt),
      .xl_regs_rdata  (xl_regs_rdata)
  );

endmodule
