// Local completer of one side. A register read is sent to the register file
// as soon as the request is taken, and its completion waits in order with
// the Unsupported Request and Completer Abort completions until the data
// returns. A request is only taken while its completion has a place in the
// queue, so the egress can never hold up the ordering queue's local head.
module edy_lcq
  import edy_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       oq_lcq_np_valid,
    input  np_req_t                    oq_lcq_np,
    input  logic                       regs_lcq_rd_valid,
    input  logic      [REG_DATA_W-1:0] regs_lcq_rd_data,
    input  seq_t                       oq_lcq_seq_count,
    input  cfg_side_t                  cfg_lcq,
    input  logic                       tx_lcq_cpl_ready,
    output logic                       lcq_oq_np_ready,
    output logic                       lcq_regs_rd_valid,
    output logic      [REG_ADDR_W-1:0] lcq_regs_rd_addr,
    output logic                       lcq_regs_rd_wide,
    output logic                       lcq_tx_cpl_valid,
    output cpl_out_t                   lcq_tx_cpl,
    output row_t                       lcq_tx_row
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    cpl_out_t   cpl;
    logic       needs_data;
    logic [3:0] data_dw;
  } pend_t;

  pend_t                     pend_in;
  pend_t                     pend_head;
  logic                      pend_push;
  logic                      pend_pop;
  logic                      pend_full;
  logic                      pend_empty;
  logic     [   COUNT_W-1:0] pend_count;
  logic     [REG_DATA_W-1:0] data_head;
  logic     [REG_DATA_W-1:0] data_word;
  logic                      data_pop;
  logic                      data_full;
  logic                      data_empty;
  logic     [   COUNT_W-1:0] data_count;
  logic                      reg_read;
  tlp_hdr_t                  req;
  tlp_hdr_t                  cpl;
  logic     [          10:0] req_dw;

  assign req = oq_lcq_np.hdr;
  assign req_dw = length_dw(req.length);
  assign reg_read = (oq_lcq_np.dest == DEST_REG) && (oq_lcq_np.kind == KIND_MRD);

  // Take a request only with its completion's place reserved, and never
  // before the first cycle out of reset
  logic running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  assign lcq_oq_np_ready = running && !pend_full;
  assign pend_push = oq_lcq_np_valid && lcq_oq_np_ready;

  // Register read
  assign lcq_regs_rd_valid = pend_push && reg_read;
  assign lcq_regs_rd_addr = req.addr[REG_ADDR_W-1:0];
  assign lcq_regs_rd_wide = (req_dw == 11'd2);

  // Completion header
  always_comb begin
    cpl = '0;
    cpl.typ = TYPE_CPL;
    cpl.tc = req.tc;
    cpl.attr = req.attr;
    cpl.req_id = req.req_id;
    cpl.tag = req.tag;
    cpl.cpl_id = cfg_lcq.bdf;
    if (reg_read) begin
      cpl.fmt = FMT_3DW_DATA;
      cpl.length = req.length;
      cpl.cpl_status = CPL_SC;
      cpl.byte_count = {req_dw[9:0], 2'b00};
      cpl.addr[6:0] = req.addr[6:0];
    end else begin
      cpl.fmt = FMT_3DW_NODATA;
      cpl.cpl_status = (oq_lcq_np.dest == DEST_REJECT) ? oq_lcq_np.rej_status : CPL_UR;
      if (oq_lcq_np.kind == KIND_MRD) begin
        cpl.byte_count = 12'(read_byte_count(req_dw, req.first_be, req.last_be));
        cpl.addr[6:0]  = {req.addr[6:2], first_byte_offset(req.first_be)};
      end else begin
        cpl.byte_count = 12'd4;
      end
    end
  end

  assign pend_in.cpl.hdr = cpl;
  assign pend_in.cpl.stamp = oq_lcq_seq_count;
  assign pend_in.cpl.no_stamp = !reg_read;
  assign pend_in.needs_data = reg_read;
  assign pend_in.data_dw = req.addr[5:2];

  edy_fifo #(
      .WIDTH($bits(pend_t)),
      .DEPTH(DEPTH)
  ) u_pend (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (pend_push),
      .fifo_wdata(pend_in),
      .fifo_pop  (pend_pop),
      .fifo_full (pend_full),
      .fifo_empty(pend_empty),
      .fifo_rdata(pend_head),
      .fifo_count(pend_count)
  );

  // Read data, in request order
  edy_fifo #(
      .WIDTH(REG_DATA_W),
      .DEPTH(DEPTH)
  ) u_data (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (regs_lcq_rd_valid),
      .fifo_wdata(regs_lcq_rd_data),
      .fifo_pop  (data_pop),
      .fifo_full (data_full),
      .fifo_empty(data_empty),
      .fifo_rdata(data_head),
      .fifo_count(data_count)
  );

  // Completion toward the egress
  assign lcq_tx_cpl_valid = !pend_empty && (!pend_head.needs_data || !data_empty);
  assign lcq_tx_cpl = pend_head.cpl;
  assign data_word = pend_head.needs_data ? data_head : '0;
  assign lcq_tx_row = row_t'(data_word) << (32 * pend_head.data_dw);
  assign pend_pop = lcq_tx_cpl_valid && tx_lcq_cpl_ready;
  assign data_pop = pend_pop && pend_head.needs_data;

  logic unused_inputs;
  assign unused_inputs = ^{
    pend_count,
    data_full,
    data_count,
    req.addr[63:REG_ADDR_W],
    req.fmt,
    req.typ,
    req.th,
    req.td,
    req.ep,
    req.at,
    req.cpl_id,
    req.cpl_status,
    req.bcm,
    req.byte_count,
    oq_lcq_np.win,
    oq_lcq_np.lut_hit,
    oq_lcq_np.lut_idx,
    oq_lcq_np.fabric_only,
    oq_lcq_np.age,
    oq_lcq_np.operand,
    cfg_lcq.link_up,
    cfg_lcq.bus_master_en,
    cfg_lcq.max_payload,
    cfg_lcq.max_read_req,
    cfg_lcq.rcb_128,
    cfg_lcq.ext_tag_en,
    cfg_lcq.atomic_req_en
  };

endmodule
