// Assertions of the whole bridge that need both ends of a credit loop
// verilator lint_off UNUSEDSIGNAL
module edy_ntb_chk
  import edy_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [9:0] open_a,
    input logic [9:0] open_b
);

  // Checks are armed by the first reset. Flops start from random values and
  // rst_n may start high, so this checker-only flop relies on its initial
  // value, which is never taped out.
  logic reset_seen_q = 1'b0;
  logic armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  assign armed = rst_n && reset_seen_q;

  // The held non-posted header credits keep each side's open crossing requests in bounds
  a_open_max_a :
  assert property (@(posedge clk) disable iff (!armed) open_a <= 10'(NP_OPEN_MAX));
  a_open_max_b :
  assert property (@(posedge clk) disable iff (!armed) open_b <= 10'(NP_OPEN_MAX));

endmodule

bind edy_ntb edy_ntb_chk u_edy_ntb_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .open_a(g_side[0].u_np_path.u_trk.u_inflight.open_q),
    .open_b(g_side[1].u_np_path.u_trk.u_inflight.open_q)
);
// verilator lint_on UNUSEDSIGNAL
