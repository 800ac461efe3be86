// Assertions of the one-port RAM wrapper
module edy_ram_sp_chk #(
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              ram_en,
    input logic              ram_we,
    input logic [ADDR_W-1:0] ram_addr
);

  a_access_known :
  assert property (@(posedge clk) ram_en |-> !$isunknown({ram_we, ram_addr}));
  a_addr_bound :
  assert property (@(posedge clk) ram_en |-> 32'(ram_addr) < DEPTH);

endmodule

bind edy_ram_sp edy_ram_sp_chk #(
    .DEPTH(DEPTH)
) u_edy_ram_sp_chk (
    .clk(clk),
    .ram_en(ram_en),
    .ram_we(ram_we),
    .ram_addr(ram_addr)
);
