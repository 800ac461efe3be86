// Assertions of the local posted FIFO head split
// verilator lint_off SYNCASYNCNET
module edy_local_post_split_chk
  import edy_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     oq_split_post_valid,
    input logic                     split_regs_post_valid,
    input logic                     split_sync_valid,
    input logic                     regs_split_post_ready,
    input logic [ROWS_PER_SLOT-1:0] regs_split_row_pop,
    input logic                     regs_split_post_done,
    input logic                     sync_take_last,
    input logic                     sync_split_pop,
    input logic                     sync_split_done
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

  // One owner per head, and one report per cycle
  a_one_owner :
  assert property (@(posedge clk) disable iff (!armed) !(split_regs_post_valid && split_sync_valid));
  a_regs_pop_owned :
  assert property (@(posedge clk) disable iff (!armed)
    (regs_split_post_ready || regs_split_row_pop != '0) |-> split_regs_post_valid);
  a_sync_pop_owned :
  assert property (@(posedge clk) disable iff (!armed)
    (sync_take_last || sync_split_pop) |-> split_sync_valid);
  a_reports_apart :
  assert property (@(posedge clk) disable iff (!armed) !(regs_split_post_done && sync_split_done));

  c_held_for_sync :
  cover property (@(posedge clk) disable iff (!armed)
    oq_split_post_valid && !split_regs_post_valid && !split_sync_valid);

endmodule

bind edy_local_post_split edy_local_post_split_chk u_edy_local_post_split_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .oq_split_post_valid  (oq_split_post_valid),
    .split_regs_post_valid(split_regs_post_valid),
    .split_sync_valid     (split_sync_valid),
    .regs_split_post_ready(regs_split_post_ready),
    .regs_split_row_pop   (regs_split_row_pop),
    .regs_split_post_done (regs_split_post_done),
    .sync_take_last       (sync_take_last),
    .sync_split_pop       (sync_split_pop),
    .sync_split_done      (sync_split_done)
);
// verilator lint_on SYNCASYNCNET
