// Assertions of the register file
// verilator lint_off UNUSEDSIGNAL
module edy_regfile_chk
  import edy_pkg::*;
  import edy_regs_pkg::*;
#(
    localparam int unsigned N_SIDE = 2
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         oq_regs_post_valid [N_SIDE],
    input logic     [ROWS_PER_SLOT-1:0] oq_regs_row_valid  [N_SIDE],
    input logic     [ROWS_PER_SLOT-1:0] oq_regs_row_last   [N_SIDE],
    input logic                         regs_oq_post_ready [N_SIDE],
    input logic     [ROWS_PER_SLOT-1:0] regs_oq_row_pop    [N_SIDE],
    input logic                         regs_oq_post_done  [N_SIDE],
    input logic                         lcq_regs_rd_valid  [N_SIDE],
    input logic                         regs_lcq_rd_valid  [N_SIDE],
    input reg_req_t                     regs_xl_req        [N_SIDE],
    input reg_req_t                     regs_err_req       [N_SIDE],
    input reg_req_t                     regs_db_req        [N_SIDE],
    input reg_req_t                     regs_trk_req       [N_SIDE],
    input logic     [   REG_DATA_W-1:0] xl_regs_rdata      [N_SIDE],
    input logic     [   REG_DATA_W-1:0] err_regs_rdata     [N_SIDE],
    input logic     [   REG_DATA_W-1:0] db_regs_rdata      [N_SIDE],
    input logic     [   REG_DATA_W-1:0] trk_regs_rdata     [N_SIDE],
    input logic     [CPL_TIMEOUT_W-1:0] regs_trk_timeout_us[N_SIDE]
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

  // Reads return in order after this many cycles
  localparam int unsigned READ_LATENCY = 3;

  for (genvar side = 0; side < N_SIDE; side++) begin : g_side
    // Local posted FIFO handshake
    a_ready_with_valid :
    assert property (@(posedge clk) disable iff (!armed)
        regs_oq_post_ready[side] |-> oq_regs_post_valid[side]);
    a_pop_with_row :
    assert property (@(posedge clk) disable iff (!armed)
        (regs_oq_row_pop[side] & ~oq_regs_row_valid[side]) == '0);
    a_pop_in_order :
    assert property (@(posedge clk) disable iff (!armed)
        regs_oq_row_pop[side][1] |-> regs_oq_row_pop[side][0] && !oq_regs_row_last[side][0]);
    a_header_with_last_row :
    assert property (@(posedge clk) disable iff (!armed)
        regs_oq_post_ready[side] |->
        (regs_oq_row_pop[side] & oq_regs_row_last[side]) != '0);
    logic [READ_LATENCY-1:0] read_history;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_history <= '0;
      end else begin
        read_history <= {read_history[READ_LATENCY-2:0], lcq_regs_rd_valid[side]};
      end
    end

    a_done_with_pop :
    assert property (@(posedge clk) disable iff (!armed)
        regs_oq_post_done[side] == regs_oq_post_ready[side]);
    a_pop_spaced :
    assert property (@(posedge clk) disable iff (!armed)
        regs_oq_row_pop[side] != '0 |=> regs_oq_row_pop[side] == '0);

    // Register bus
    a_read_latency :
    assert property (@(posedge clk) disable iff (!armed)
        regs_lcq_rd_valid[side] == read_history[READ_LATENCY-1]);
    a_bus_read_only :
    assert property (@(posedge clk) disable iff (!armed)
        !regs_xl_req[side].write && !regs_trk_req[side].write);
    a_err_write_alone :
    assert property (@(posedge clk) disable iff (!armed)
        regs_err_req[side].valid && regs_err_req[side].write |-> !regs_xl_req[side].valid);
    a_db_write_alone :
    assert property (@(posedge clk) disable iff (!armed)
        regs_db_req[side].valid && regs_db_req[side].write |-> !regs_xl_req[side].valid &&
        !(regs_err_req[side].valid && regs_err_req[side].write));

    for (genvar half = 0; half < 2; half++) begin : g_half
      a_one_owner :
      assert property (@(posedge clk) disable iff (!armed) $countones(
          {xl_regs_rdata[side][32*half+:32] != '0,
                      err_regs_rdata[side][32*half+:32] != '0,
                      db_regs_rdata[side][32*half+:32] != '0,
                      trk_regs_rdata[side][32*half+:32] != '0}
      ) <= 1);
    end

    a_timeout_not_zero :
    assert property (@(posedge clk) disable iff (!armed) regs_trk_timeout_us[side] != '0);
  end

endmodule

bind edy_regfile edy_regfile_chk u_edy_regfile_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .oq_regs_post_valid (oq_regs_post_valid),
    .oq_regs_row_valid  (oq_regs_row_valid),
    .oq_regs_row_last   (oq_regs_row_last),
    .regs_oq_post_ready (regs_oq_post_ready),
    .regs_oq_row_pop    (regs_oq_row_pop),
    .regs_oq_post_done  (regs_oq_post_done),
    .lcq_regs_rd_valid  (lcq_regs_rd_valid),
    .regs_lcq_rd_valid  (regs_lcq_rd_valid),
    .regs_xl_req        (regs_xl_req),
    .regs_err_req       (regs_err_req),
    .regs_db_req        (regs_db_req),
    .regs_trk_req       (regs_trk_req),
    .xl_regs_rdata      (xl_regs_rdata),
    .err_regs_rdata     (err_regs_rdata),
    .db_regs_rdata      (db_regs_rdata),
    .trk_regs_rdata     (trk_regs_rdata),
    .regs_trk_timeout_us(regs_trk_timeout_us)
);
// verilator lint_on UNUSEDSIGNAL
