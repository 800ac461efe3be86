// Assertions of the local completion queue
// verilator lint_off SYNCASYNCNET
module edy_lcq_chk
  import edy_pkg::*;
#(
    parameter int unsigned ROW_DEPTH = 8
) (
    input logic           clk,
    input logic           rst_n,
    input logic           oq_lcq_np_valid,
    input logic           lcq_oq_np_ready,
    input logic           regs_lcq_rd_valid,
    input logic           lcq_regs_rd_valid,
    input logic           lcq_sync_valid,
    input logic           sync_lcq_ready,
    input logic           sync_lcq_rd_valid,
    input logic           lcq_tx_cpl_valid,
    input cpl_out_t       lcq_tx_cpl,
    input logic           tx_lcq_cpl_ready,
    input logic     [1:0] lcq_tx_row_valid,
    input logic     [1:0] tx_lcq_row_pop,
    input logic     [3:0] rows_held_q,
    input logic     [3:0] row_count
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

  localparam int unsigned COUNT_W = 5;

  logic [COUNT_W-1:0] regs_open;
  logic [COUNT_W-1:0] sync_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_open <= '0;
      sync_open <= '0;
    end else begin
      regs_open <= regs_open + COUNT_W'(lcq_regs_rd_valid) - COUNT_W'(regs_lcq_rd_valid);
      sync_open <= sync_open + COUNT_W'(lcq_sync_valid && sync_lcq_ready) - COUNT_W'(sync_lcq_rd_valid);
    end
  end

  // Sources answer only what was asked, one at a time
  a_regs_answer_owed :
  assert property (@(posedge clk) disable iff (!armed) regs_lcq_rd_valid |-> regs_open != '0);
  a_sync_answer_owed :
  assert property (@(posedge clk) disable iff (!armed) sync_lcq_rd_valid |-> sync_open != '0);
  a_sync_offer_taken :
  assert property (@(posedge clk) disable iff (!armed) lcq_sync_valid |-> sync_lcq_ready);
  a_one_source :
  assert property (@(posedge clk) disable iff (!armed) !((regs_open != '0) && (sync_open != '0)));

  // Reservation: every row in flight or queued was reserved, and the row
  // queue never holds more than its depth
  a_reservation_bound :
  assert property (@(posedge clk) disable iff (!armed) rows_held_q <= 4'(ROW_DEPTH));
  a_reservation_covers :
  assert property (@(posedge clk) disable iff (!armed)
    32'(row_count) + 32'(regs_open) + 32'(sync_open) <= 32'(rows_held_q));
  a_no_overrun :
  assert property (@(posedge clk) disable iff (!armed)
    (regs_lcq_rd_valid || sync_lcq_rd_valid) |-> row_count < 4'(ROW_DEPTH) || tx_lcq_row_pop != '0);

  // Egress handshakes
  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!armed)
    lcq_tx_cpl_valid && !tx_lcq_cpl_ready |=> lcq_tx_cpl_valid && $stable(
      lcq_tx_cpl
  ));
  a_rows_in_order :
  assert property (@(posedge clk) disable iff (!armed) lcq_tx_row_valid[1] |-> lcq_tx_row_valid[0]);
  a_pop_pairs :
  assert property (@(posedge clk) disable iff (!armed) tx_lcq_row_pop[1] |-> tx_lcq_row_pop[0]);
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!armed) (tx_lcq_row_pop & ~lcq_tx_row_valid) == '0);
  a_input_refused_in_reset_exit :
  assert property (@(posedge clk) $rose(rst_n) |-> !lcq_oq_np_ready);

  // Only successful completions carry data and a stamp
  a_cpl_stamp :
  assert property (@(posedge clk) disable iff (!armed)
    lcq_tx_cpl_valid |-> lcq_tx_cpl.no_stamp == (lcq_tx_cpl.hdr.cpl_status != CPL_SC));
  a_cpl_data :
  assert property (@(posedge clk) disable iff (!armed)
    lcq_tx_cpl_valid |-> lcq_tx_cpl.hdr.fmt[1] == (lcq_tx_cpl.hdr.cpl_status == CPL_SC));

  c_take :
  cover property (@(posedge clk) disable iff (!armed) oq_lcq_np_valid && lcq_oq_np_ready);
  c_rows_full :
  cover property (@(posedge clk) disable iff (!armed) rows_held_q == 4'(ROW_DEPTH));
  c_two_pops :
  cover property (@(posedge clk) disable iff (!armed) tx_lcq_row_pop == 2'b11);

endmodule

bind edy_lcq edy_lcq_chk #(
    .ROW_DEPTH(ROW_DEPTH)
) u_edy_lcq_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .oq_lcq_np_valid  (oq_lcq_np_valid),
    .lcq_oq_np_ready  (lcq_oq_np_ready),
    .regs_lcq_rd_valid(regs_lcq_rd_valid),
    .lcq_regs_rd_valid(lcq_regs_rd_valid),
    .lcq_sync_valid   (lcq_sync_valid),
    .sync_lcq_ready   (sync_lcq_ready),
    .sync_lcq_rd_valid(sync_lcq_rd_valid),
    .lcq_tx_cpl_valid (lcq_tx_cpl_valid),
    .lcq_tx_cpl       (lcq_tx_cpl),
    .tx_lcq_cpl_ready (tx_lcq_cpl_ready),
    .lcq_tx_row_valid (lcq_tx_row_valid),
    .tx_lcq_row_pop   (tx_lcq_row_pop),
    .rows_held_q      (rows_held_q),
    .row_count        (row_count)
);
// verilator lint_on SYNCASYNCNET
