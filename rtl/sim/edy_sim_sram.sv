// Behavioural one-port SRAM shared by the macro simulation models
module edy_sim_sram #(
    parameter  int unsigned BITS   = 64,
    parameter  int unsigned WORDS  = 64,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [  BITS-1:0] wd_in,
    output logic [  BITS-1:0] rd_out
);

  logic [BITS-1:0] mem[WORDS];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  // The macro output is undefined after a write or an idle cycle, so we
  // drive X there to catch a reader that expects the last word to hold.
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
