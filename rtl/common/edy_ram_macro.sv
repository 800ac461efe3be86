// One SRAM macro of the kind the RAM wrapper picked
module edy_ram_macro
  import edy_ram_pkg::*;
#(
    parameter macro_e KIND = MACRO_64X256,
    localparam int unsigned MACRO_WIDTH = macro_width(KIND),
    localparam int unsigned MACRO_ADDR_W = $clog2(macro_depth(KIND))
) (
    input  logic                    clk,
    input  logic                    macro_en,
    input  logic                    macro_we,
    input  logic [MACRO_ADDR_W-1:0] macro_addr,
    input  logic [ MACRO_WIDTH-1:0] macro_wdata,
    output logic [ MACRO_WIDTH-1:0] macro_rdata
);

  generate
    case (KIND)
      MACRO_64X21: begin : g_64x21
        fakeram7_64x21 u_macro (
            .clk(clk),
            .ce_in(macro_en),
            .we_in(macro_we),
            .addr_in(macro_addr),
            .wd_in(macro_wdata),
            .rd_out(macro_rdata)
        );
      end
      MACRO_64X25: begin : g_64x25
        fakeram7_64x25 u_macro (
            .clk(clk),
            .ce_in(macro_en),
            .we_in(macro_we),
            .addr_in(macro_addr),
            .wd_in(macro_wdata),
            .rd_out(macro_rdata)
        );
      end
      MACRO_64X28: begin : g_64x28
        fakeram7_64x28 u_macro (
            .clk(clk),
            .ce_in(macro_en),
            .we_in(macro_we),
            .addr_in(macro_addr),
            .wd_in(macro_wdata),
            .rd_out(macro_rdata)
        );
      end
      MACRO_128X64: begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk(clk),
            .ce_in(macro_en),
            .we_in(macro_we),
            .addr_in(macro_addr),
            .wd_in(macro_wdata),
            .rd_out(macro_rdata)
        );
      end
      MACRO_256X32: begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk(clk),
            .ce_in(macro_en),
            .we_in(macro_we),
            .addr_in(macro_addr),
            .wd_in(macro_wdata),
            .rd_out(macro_rdata)
        );
      end
      MACRO_256X34: begin : g_256x34
        fakeram7_256x34 u_macro (
            .clk(clk),
            .ce_in(macro_en),
            .we_in(macro_we),
            .addr_in(macro_addr),
            .wd_in(macro_wdata),
            .rd_out(macro_rdata)
        );
      end
      MACRO_64X256: begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk(clk),
            .ce_in(macro_en),
            .we_in(macro_we),
            .addr_in(macro_addr),
            .wd_in(macro_wdata),
            .rd_out(macro_rdata)
        );
      end
      MACRO_256X256: begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk(clk),
            .ce_in(macro_en),
            .we_in(macro_we),
            .addr_in(macro_addr),
            .wd_in(macro_wdata),
            .rd_out(macro_rdata)
        );
      end
      default:
      begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk(clk),
            .ce_in(macro_en),
            .we_in(macro_we),
            .addr_in(macro_addr),
            .wd_in(macro_wdata),
            .rd_out(macro_rdata)
        );
      end
    endcase
  endgenerate

endmodule
