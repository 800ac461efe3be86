// Assertions of the local completion queue
// verilator lint_off SYNCASYNCNET
module edy_lcq_chk
  import edy_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic     clk,
    input logic     rst_n,
    input logic     oq_lcq_np_valid,
    input logic     lcq_oq_np_ready,
    input logic     regs_lcq_rd_valid,
    input logic     lcq_regs_rd_valid,
    input logic     lcq_tx_cpl_valid,
    input cpl_out_t lcq_tx_cpl,
    input row_t     lcq_tx_row,
    input logic     tx_lcq_cpl_ready
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1) + 1;

  logic [COUNT_W-1:0] reads_open;
  logic [COUNT_W-1:0] held;
  logic               take;
  logic               give;

  assign take = oq_lcq_np_valid && lcq_oq_np_ready;
  assign give = lcq_tx_cpl_valid && tx_lcq_cpl_ready;

  // Reads in flight and completions owed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open <= '0;
      held <= '0;
    end else begin
      reads_open <= reads_open + COUNT_W'(lcq_regs_rd_valid) - COUNT_W'(regs_lcq_rd_valid);
      held <= held + COUNT_W'(take) - COUNT_W'(give);
    end
  end

  a_read_taken :
  assert property (@(posedge clk) disable iff (!rst_n) lcq_regs_rd_valid |-> take);
  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_lcq_rd_valid |-> (reads_open != '0) || lcq_regs_rd_valid);
  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held <= COUNT_W'(DEPTH));
  a_full_refuses :
  assert property (@(posedge clk) disable iff (!rst_n)
    held == COUNT_W'(DEPTH) |-> !lcq_oq_np_ready);

  // Completion handshake
  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    lcq_tx_cpl_valid && !tx_lcq_cpl_ready |=> lcq_tx_cpl_valid && $stable(
      lcq_tx_cpl
  ) && $stable(
      lcq_tx_row
  ));
  a_cpl_owed :
  assert property (@(posedge clk) disable iff (!rst_n) lcq_tx_cpl_valid |-> held != '0);

  // Only successful completions carry data and a stamp
  a_cpl_stamp :
  assert property (@(posedge clk) disable iff (!rst_n)
    lcq_tx_cpl_valid |-> lcq_tx_cpl.no_stamp == (lcq_tx_cpl.hdr.cpl_status != CPL_SC));
  a_cpl_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    lcq_tx_cpl_valid |-> lcq_tx_cpl.hdr.fmt[1] == (lcq_tx_cpl.hdr.cpl_status == CPL_SC));

  c_read :
  cover property (@(posedge clk) disable iff (!rst_n) give && !lcq_tx_cpl.no_stamp);
  c_reject :
  cover property (@(posedge clk) disable iff (!rst_n) give && lcq_tx_cpl.no_stamp);

endmodule

bind edy_lcq edy_lcq_chk u_edy_lcq_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .oq_lcq_np_valid  (oq_lcq_np_valid),
    .lcq_oq_np_ready  (lcq_oq_np_ready),
    .regs_lcq_rd_valid(regs_lcq_rd_valid),
    .lcq_regs_rd_valid(lcq_regs_rd_valid),
    .lcq_tx_cpl_valid (lcq_tx_cpl_valid),
    .lcq_tx_cpl       (lcq_tx_cpl),
    .lcq_tx_row       (lcq_tx_row),
    .tx_lcq_cpl_ready (tx_lcq_cpl_ready)
);
// verilator lint_on SYNCASYNCNET
