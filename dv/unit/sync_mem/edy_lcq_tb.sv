// Both local completers on the synchronization memory, with flat ports and
// side A's posted port for filling the memory
module edy_lcq_tb
  import edy_pkg::*;
  import edy_sync_pkg::*;
#(
    parameter int unsigned SYNC_KIB = SYNC_KIB_DEF
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic    [1:0]                        np_valid,
    input  np_req_t [1:0]                        np,
    input  logic    [1:0][                  1:0] np_enq,
    input  logic    [1:0]                        down,
    output logic    [1:0]                        np_ready,
    input  logic    [1:0]                        regs_rd_valid,
    input  logic    [1:0][       REG_DATA_W-1:0] regs_rd_data,
    output logic    [1:0]                        regs_valid,
    output logic    [1:0][       REG_ADDR_W-1:0] regs_addr,
    input  logic    [1:0][                 15:0] bdf,
    input  logic    [1:0][                  2:0] max_payload,
    input  logic    [1:0]                        rcb_128,
    input  logic    [1:0]                        cpl_ready,
    input  logic    [1:0][                  1:0] row_pop,
    output logic    [1:0]                        cpl_valid,
    output cpl_out_t [1:0]                       cpl,
    output logic    [1:0][                  1:0] row_valid,
    output row_t    [1:0][                  1:0] row,
    output logic    [1:0]                        flush_done,
    input  logic                                 post_valid,
    input  local_post_t                          post,
    input  row_t                                 post_row,
    output logic                                 post_pop,
    output logic                                 post_done
);

  logic        split_sync_valid [2];
  local_post_t split_sync_post  [2];
  row_t        split_sync_row   [2];
  logic        split_sync_last  [2];
  logic        sync_split_pop   [2];
  logic        sync_split_done  [2];
  logic        lcq_sync_valid   [2];
  sync_np_t    lcq_sync_access  [2];
  logic        sync_lcq_ready   [2];
  logic        sync_lcq_rd_valid[2];
  row_t        sync_lcq_rd_row  [2];

  for (genvar s = 0; s < 2; s++) begin : g_side
    cfg_side_t cfg;
    logic      regs_wide;

    assign split_sync_valid[s] = (s == 0) && post_valid;
    assign split_sync_post[s]  = post;
    assign split_sync_row[s]   = post_row;
    assign split_sync_last[s]  = 1'b1;

    always_comb begin
      cfg = '0;
      cfg.link_up = !down[s];
      cfg.bdf = bdf[s];
      cfg.max_payload = max_payload[s];
      cfg.rcb_128 = rcb_128[s];
    end

    edy_lcq #(
        .SYNC_KIB(SYNC_KIB)
    ) u_lcq (
        .clk               (clk),
        .rst_n             (rst_n),
        .oq_lcq_np_valid   (np_valid[s]),
        .oq_lcq_np         (np[s]),
        .oq_lcq_np_enq     (np_enq[s]),
        .err_lcq_down      (down[s]),
        .regs_lcq_rd_valid (regs_rd_valid[s]),
        .regs_lcq_rd_data  (regs_rd_data[s]),
        .sync_lcq_ready    (sync_lcq_ready[s]),
        .sync_lcq_rd_valid (sync_lcq_rd_valid[s]),
        .sync_lcq_rd_row   (sync_lcq_rd_row[s]),
        .oq_lcq_seq_count  ('0),
        .cfg_lcq           (cfg),
        .tx_lcq_cpl_ready  (cpl_ready[s]),
        .tx_lcq_row_pop    (row_pop[s]),
        .lcq_oq_np_ready   (np_ready[s]),
        .lcq_regs_rd_valid (regs_valid[s]),
        .lcq_regs_rd_addr  (regs_addr[s]),
        .lcq_regs_rd_wide  (regs_wide),
        .lcq_sync_valid    (lcq_sync_valid[s]),
        .lcq_sync_access   (lcq_sync_access[s]),
        .lcq_tx_cpl_valid  (cpl_valid[s]),
        .lcq_tx_cpl        (cpl[s]),
        .lcq_tx_row_valid  (row_valid[s]),
        .lcq_tx_row        (row[s]),
        .lcq_err_flush_done(flush_done[s])
    );
  end

  assign post_pop  = sync_split_pop[0];
  assign post_done = sync_split_done[0];

  edy_sync_mem #(
      .SYNC_KIB(SYNC_KIB)
  ) u_mem (
      .clk              (clk),
      .rst_n            (rst_n),
      .split_sync_valid (split_sync_valid),
      .split_sync_post  (split_sync_post),
      .split_sync_row   (split_sync_row),
      .split_sync_last  (split_sync_last),
      .sync_split_pop   (sync_split_pop),
      .sync_split_done  (sync_split_done),
      .lcq_sync_valid   (lcq_sync_valid),
      .lcq_sync_access  (lcq_sync_access),
      .sync_lcq_ready   (sync_lcq_ready),
      .sync_lcq_rd_valid(sync_lcq_rd_valid),
      .sync_lcq_rd_row  (sync_lcq_rd_row)
  );

endmodule
