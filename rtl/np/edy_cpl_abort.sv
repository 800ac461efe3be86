// Header-only path of the rewriter for aborts of reads that sent nothing yet
module edy_cpl_abort
  import edy_pkg::*;
  import edy_np_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only the requester fields of the record are used
    input  logic      [1:0] trk_rw_abort_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rw_abort_t [1:0] trk_rw_abort,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            rw_trk_abort_ready,

    input logic [15:0] cfg_rw_bdf,
    input seq_t        oqy_rw_seq_count,

    output logic     [1:0] rw_tx_abort_valid,
    output cpl_out_t [1:0] rw_tx_abort,
    input  logic           tx_rw_abort_ready
);

  // The pair moves on together, and a lone odd abort moves to entry 0
  cpl_out_t [1:0] abort_hdr;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      abort_hdr[k]                = '0;
      abort_hdr[k].hdr.fmt        = FMT_3DW_NODATA;
      abort_hdr[k].hdr.typ        = TYPE_CPL;
      abort_hdr[k].hdr.tc         = trk_rw_abort[k].rec.tc;
      abort_hdr[k].hdr.attr       = trk_rw_abort[k].rec.attr;
      abort_hdr[k].hdr.req_id     = trk_rw_abort[k].rec.req_id;
      abort_hdr[k].hdr.tag        = trk_rw_abort[k].rec.tag;
      abort_hdr[k].hdr.cpl_id     = cfg_rw_bdf;
      abort_hdr[k].hdr.cpl_status = trk_rw_abort[k].status;
      if (trk_rw_abort[k].rec.atomic) begin
        abort_hdr[k].hdr.byte_count = 12'd4;
      end else begin
        abort_hdr[k].hdr.byte_count = trk_rw_abort[k].rec.orig_remaining[11:0];
        abort_hdr[k].hdr.addr[6:0]  = trk_rw_abort[k].rec.start_addr;
      end
      abort_hdr[k].stamp    = oqy_rw_seq_count;
      abort_hdr[k].no_stamp = 1'b1;
    end
  end

  assign rw_trk_abort_ready = (rw_tx_abort_valid == '0) || tx_rw_abort_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rw_tx_abort_valid <= '0;
    end else if (rw_trk_abort_ready) begin
      rw_tx_abort_valid <= {&trk_rw_abort_valid, |trk_rw_abort_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (rw_trk_abort_ready && trk_rw_abort_valid != '0) begin
      rw_tx_abort[0] <= trk_rw_abort_valid[0] ? abort_hdr[0] : abort_hdr[1];
      rw_tx_abort[1] <= abort_hdr[1];
    end
  end

endmodule
