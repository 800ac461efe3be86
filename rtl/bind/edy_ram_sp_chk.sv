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

  // The RAM has no reset, so its checks skip the first two rising edges: a
  // simulator may see an edge at time zero on random start values, and the
  // first edge of reset still samples them. The counter is a checker-only
  // flop that relies on its initial value.
  logic [1:0] edges_q = 2'd0;
  logic       armed;

  always_ff @(posedge clk) begin
    if (!edges_q[1]) edges_q <= edges_q + 2'd1;
  end

  assign armed = edges_q[1];

  a_access_known :
  assert property (@(posedge clk) disable iff (!armed) ram_en |-> !$isunknown({ram_we, ram_addr}));
  a_addr_bound :
  assert property (@(posedge clk) disable iff (!armed) ram_en |-> 32'(ram_addr) < DEPTH);

endmodule

bind edy_ram_sp edy_ram_sp_chk #(
    .DEPTH(DEPTH)
) u_edy_ram_sp_chk (
    .clk(clk),
    .ram_en(ram_en),
    .ram_we(ram_we),
    .ram_addr(ram_addr)
);
