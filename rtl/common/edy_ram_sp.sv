// One-port RAM wrapper. Arrays over FLOP_MAX_BITS are tiled from the PDK's
// one-port macros in width and depth, smaller ones are kept in flops. Read
// data is valid the cycle after a read access only; with
// EDY_RAM_BEHAVIOURAL defined every size uses the plain array instead.
module edy_ram_sp
  import edy_ram_pkg::*;
#(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ram_en,
    input  logic              ram_we,
    input  logic [ADDR_W-1:0] ram_addr,
    input  logic [ WIDTH-1:0] ram_wdata,
    output logic [ WIDTH-1:0] ram_rdata
);

`ifdef EDY_RAM_BEHAVIOURAL
  localparam bit BEHAVIOURAL = 1'b1;
`else
  localparam bit BEHAVIOURAL = 1'b0;
`endif
  localparam bit USE_MACRO = !BEHAVIOURAL && (WIDTH * DEPTH > FLOP_MAX_BITS);

  if (DEPTH < 2) begin : g_depth_check
    $error("edy_ram_sp needs DEPTH of at least 2");
  end

  if (!USE_MACRO) begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (ram_en && ram_we) begin
        mem[ram_addr] <= ram_wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (ram_en && !ram_we) begin
        ram_rdata <= mem[ram_addr];
      end
    end

  end else begin : g_macro
    localparam macro_e KIND = macro_pick(WIDTH, DEPTH);
    localparam int unsigned MACRO_WIDTH = macro_width(KIND);
    localparam int unsigned MACRO_DEPTH = macro_depth(KIND);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [    PADDED_W-1:0]               wdata_padded;
    logic [MACRO_ADDR_W-1:0]               macro_addr;
    logic [   ROW_SEL_W-1:0]               row_sel;
    logic [   ROW_SEL_W-1:0]               row_sel_q;
    logic [        ROWS-1:0][PADDED_W-1:0] row_rdata;

    assign wdata_padded = PADDED_W'(ram_wdata);

    // Split address into macro row and word
    if (ROWS > 1) begin : g_rows
      assign row_sel = ROW_SEL_W'(ram_addr >> MACRO_ADDR_W);
      assign macro_addr = MACRO_ADDR_W'(ram_addr);
    end else begin : g_one_row
      assign row_sel = '0;
      assign macro_addr = MACRO_ADDR_W'(ram_addr);
    end

    // Read row select follows the macro output register
    always_ff @(posedge clk) begin
      if (ram_en && !ram_we) begin
        row_sel_q <= row_sel;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        edy_ram_macro #(
            .KIND(KIND)
        ) u_macro (
            .clk(clk),
            .macro_en(ram_en && (row_sel == ROW_SEL_W'(r))),
            .macro_we(ram_we),
            .macro_addr(macro_addr),
            .macro_wdata(wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .macro_rdata(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    always_comb begin
      ram_rdata = '0;
      for (int r = 0; r < ROWS; r++) begin
        ram_rdata |= row_rdata[r][WIDTH-1:0] & {WIDTH{row_sel_q == ROW_SEL_W'(r)}};
      end
    end
  end

endmodule
