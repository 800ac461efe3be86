// Assertions of the synchronization memory ports
// verilator lint_off SYNCASYNCNET
module edy_sync_mem_chk
  import edy_pkg::*;
  import edy_sync_pkg::*;
#(
    localparam int unsigned N_SIDE = 2
) (
    input logic clk,
    input logic rst_n,
    input logic split_sync_valid [N_SIDE],
    input logic split_sync_last  [N_SIDE],
    input logic sync_split_pop   [N_SIDE],
    input logic sync_split_done  [N_SIDE],
    input logic lcq_sync_valid   [N_SIDE],
    input logic sync_lcq_ready   [N_SIDE],
    input logic sync_lcq_rd_valid[N_SIDE]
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

  localparam int unsigned COUNT_W = 4;

  for (genvar s = 0; s < N_SIDE; s++) begin : g_side
    logic [COUNT_W-1:0] writes_open;
    logic [COUNT_W-1:0] reads_open;
    logic               np_take;

    assign np_take = lcq_sync_valid[s] && sync_lcq_ready[s];

    // Writes taken and not yet reported, accesses taken and not yet returned
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        writes_open <= '0;
        reads_open  <= '0;
      end else begin
        writes_open <= writes_open + COUNT_W'(sync_split_pop[s] && split_sync_last[s]) -
            COUNT_W'(sync_split_done[s]);
        reads_open <= reads_open + COUNT_W'(np_take) - COUNT_W'(sync_lcq_rd_valid[s]);
      end
    end

    // Posted port
    a_pop_needs_row :
    assert property (@(posedge clk) disable iff (!armed) sync_split_pop[s] |-> split_sync_valid[s]);
    a_done_owed :
    assert property (@(posedge clk) disable iff (!armed) sync_split_done[s] |-> writes_open != '0);

    // Non-posted port
    a_return_owed :
    assert property (@(posedge clk) disable iff (!armed) sync_lcq_rd_valid[s] |-> reads_open != '0);
    a_return_bound :
    assert property (@(posedge clk) disable iff (!armed) reads_open <= COUNT_W'(4));

    c_write_done :
    cover property (@(posedge clk) disable iff (!armed) sync_split_done[s]);
    c_port_full :
    cover property (@(posedge clk) disable iff (!armed) lcq_sync_valid[s] && !sync_lcq_ready[s]);
  end

endmodule

bind edy_sync_mem edy_sync_mem_chk u_edy_sync_mem_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .split_sync_valid (split_sync_valid),
    .split_sync_last  (split_sync_last),
    .sync_split_pop   (sync_split_pop),
    .sync_split_done  (sync_split_done),
    .lcq_sync_valid   (lcq_sync_valid),
    .sync_lcq_ready   (sync_lcq_ready),
    .sync_lcq_rd_valid(sync_lcq_rd_valid)
);
// verilator lint_on SYNCASYNCNET
