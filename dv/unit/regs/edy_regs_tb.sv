// Register file with both error units, the doorbell unit and stand-in translation and tracker owners
module edy_regs_tb
  import edy_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic        [1:0]                    post_valid,
    input  local_post_t [1:0]                    post,
    input  logic        [1:0][ROWS_PER_SLOT-1:0] row_valid,
    input  row_t        [1:0][ROWS_PER_SLOT-1:0] row,
    input  logic        [1:0][ROWS_PER_SLOT-1:0] row_last,
    output logic        [1:0]                    post_ready,
    output logic        [1:0][ROWS_PER_SLOT-1:0] row_pop,
    output logic        [1:0]                    post_done,
    input  logic        [1:0]                    rd_valid,
    input  logic        [1:0][   REG_ADDR_W-1:0] rd_addr,
    input  logic        [1:0]                    rd_wide,
    output logic        [1:0]                    rd_valid_out,
    output logic        [1:0][   REG_DATA_W-1:0] rd_data,
    input  err_evt_t    [1:0][       N_SLOT-1:0] rxp_evt,
    input  err_evt_t    [1:0][       N_SLOT-1:0] xl_evt,
    input  err_evt_t    [1:0][       N_SLOT-1:0] trk_evt,
    input  logic        [1:0]                    link_up,
    input  logic        [1:0]                    oq_flush_done,
    input  logic        [1:0]                    trk_flush_done,
    input  logic        [1:0]                    tx_idle,
    input  logic        [1:0]                    lcq_flush_done,
    input  logic        [1:0]                    rw_flush_done,
    output logic        [1:0]                    down,
    output logic        [1:0]                    err_msix,
    input  seq_t        [1:0]                    seq_count,
    input  seq_t        [1:0]                    posted_sent,
    output logic        [1:0]                    msix_valid,
    input  logic        [1:0]                    msix_ready,
    output logic        [1:0][   MSIX_VEC_W-1:0] msix_vector,
    output logic        [1:0][             15:0] timeout_us
);

  reg_req_t                     xl_req           [2];
  reg_req_t                     err_req          [2];
  reg_req_t                     trk_req          [2];
  reg_req_t                     db_req           [2];
  logic        [REG_DATA_W-1:0] db_rdata         [2];
  seq_t                         seq_count_side   [2];
  seq_t                         posted_sent_side [2];
  logic                         err_msix_side    [2];
  logic                         down_side        [2];
  logic                         msix_valid_side  [2];
  logic                         msix_ready_side  [2];
  logic        [MSIX_VEC_W-1:0] msix_vector_side [2];
  logic        [REG_DATA_W-1:0] xl_rdata         [2];
  logic        [REG_DATA_W-1:0] err_rdata        [2];
  logic        [REG_DATA_W-1:0] trk_rdata        [2];
  logic                         post_valid_side  [2];
  local_post_t                  post_side        [2];
  logic        [           1:0] row_valid_side   [2];
  row_t        [           1:0] row_side         [2];
  logic        [           1:0] row_last_side    [2];
  logic                         post_ready_side  [2];
  logic        [           1:0] row_pop_side     [2];
  logic                         post_done_side   [2];
  logic                         rd_valid_side    [2];
  logic        [REG_ADDR_W-1:0] rd_addr_side     [2];
  logic                         rd_wide_side     [2];
  logic                         rd_valid_out_side[2];
  logic        [REG_DATA_W-1:0] rd_data_side     [2];
  logic        [          15:0] timeout_side     [2];

  for (genvar side = 0; side < 2; side++) begin : g_port
    assign post_valid_side[side] = post_valid[side];
    assign post_side[side] = post[side];
    assign row_valid_side[side] = row_valid[side];
    assign row_side[side] = row[side];
    assign row_last_side[side] = row_last[side];
    assign post_ready[side] = post_ready_side[side];
    assign row_pop[side] = row_pop_side[side];
    assign post_done[side] = post_done_side[side];
    assign rd_valid_side[side] = rd_valid[side];
    assign rd_addr_side[side] = rd_addr[side];
    assign rd_wide_side[side] = rd_wide[side];
    assign rd_valid_out[side] = rd_valid_out_side[side];
    assign rd_data[side] = rd_data_side[side];
    assign timeout_us[side] = timeout_side[side];
    assign seq_count_side[side] = seq_count[side];
    assign posted_sent_side[side] = posted_sent[side];
    assign err_msix[side] = err_msix_side[side];
    assign down[side] = down_side[side];
    assign msix_valid[side] = msix_valid_side[side];
    assign msix_ready_side[side] = msix_ready[side];
    assign msix_vector[side] = msix_vector_side[side];
  end

  edy_regfile u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .oq_regs_post_valid (post_valid_side),
      .oq_regs_post       (post_side),
      .oq_regs_row_valid  (row_valid_side),
      .oq_regs_row        (row_side),
      .oq_regs_row_last   (row_last_side),
      .regs_oq_post_ready (post_ready_side),
      .regs_oq_row_pop    (row_pop_side),
      .regs_oq_post_done  (post_done_side),
      .lcq_regs_rd_valid  (rd_valid_side),
      .lcq_regs_rd_addr   (rd_addr_side),
      .lcq_regs_rd_wide   (rd_wide_side),
      .regs_lcq_rd_valid  (rd_valid_out_side),
      .regs_lcq_rd_data   (rd_data_side),
      .regs_xl_req        (xl_req),
      .xl_regs_rdata      (xl_rdata),
      .regs_err_req       (err_req),
      .err_regs_rdata     (err_rdata),
      .regs_db_req        (db_req),
      .db_regs_rdata      (db_rdata),
      .regs_trk_req       (trk_req),
      .trk_regs_rdata     (trk_rdata),
      .regs_trk_timeout_us(timeout_side),
      .cfg_regs_link_up   (link_up),
      .err_regs_down      (down)
  );

  edy_doorbell u_doorbell (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_db_req       (db_req),
      .db_regs_rdata     (db_rdata),
      .oq_db_seq_count   (seq_count_side),
      .tx_db_posted_sent (posted_sent_side),
      .err_db_msix_req   (err_msix_side),
      .err_db_down       (down_side),
      .db_ctl_msix_valid (msix_valid_side),
      .ctl_db_msix_ready (msix_ready_side),
      .db_ctl_msix_vector(msix_vector_side)
  );

  for (genvar side = 0; side < 2; side++) begin : g_side
    edy_err u_err (
        .clk               (clk),
        .rst_n             (rst_n),
        .rxp_err_evt       (rxp_evt[side]),
        .xl_err_evt        (xl_evt[side]),
        .trk_err_evt       (trk_evt[side]),
        .regs_err_req      (err_req[side]),
        .cfg_err_link_up   (link_up[side]),
        .oq_err_flush_done (oq_flush_done[side]),
        .trk_err_flush_done(trk_flush_done[side]),
        .tx_err_idle       (tx_idle[side]),
        .lcq_err_flush_done(lcq_flush_done[side]),
        .rw_err_flush_done (rw_flush_done[side]),
        .err_regs_rdata    (err_rdata[side]),
        .err_down          (down_side[side]),
        .err_msix_req      (err_msix_side[side])
    );

    // Stand-in owners: translation answers CTRL and window dwords 0..4,
    // the tracker answers INFLIGHT, each with a pattern of the address
    function automatic logic [31:0] owner_dword(input logic [15:0] addr, input logic tracker);
      logic window;
      logic inflight;
      window   = addr >= REG_WIN_BASE && addr < REG_WIN_BASE + 16'(8 * REG_WIN_STRIDE);
      inflight = window && (addr[4:0] == WIN_OFS_INFLIGHT);
      if (tracker) return inflight ? {16'h7000, addr} : '0;
      if (addr == REG_CTRL || (window && addr[4:0] <= WIN_OFS_CTRL)) return {16'hA500, addr};
      return '0;
    endfunction

    function automatic logic [63:0] owner_read(input logic valid, input logic write,
                                               input logic wide, input logic [15:0] addr,
                                               input logic tracker);
      if (!valid || write) return '0;
      if (wide) return {owner_dword(addr + 16'd4, tracker), owner_dword(addr, tracker)};
      return {32'd0, owner_dword(addr, tracker)};
    endfunction

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        xl_rdata[side]  <= '0;
        trk_rdata[side] <= '0;
      end else begin
        xl_rdata[side] <= owner_read(
            xl_req[side].valid, xl_req[side].write, xl_req[side].wide, xl_req[side].addr, 1'b0
        );
        trk_rdata[side] <= owner_read(
            trk_req[side].valid, trk_req[side].write, trk_req[side].wide, trk_req[side].addr, 1'b1
        );
      end
    end
  end

endmodule
