// Credit return of one class: sums the credits freed in a cycle and hands
// them to the controller at most the port's width per cycle, holding the
// header credits back while credit_hdr_hold is high
module edy_oq_credit
  import edy_pkg::*;
#(
    parameter int unsigned N_SOURCE = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic [  N_SOURCE-1:0][1:0] credit_hdr_free,
    input  logic [  N_SOURCE-1:0][9:0] credit_data_free,
    input  logic                       credit_hdr_hold,
    output logic [ HDR_RET_W-1:0]      credit_hdr_return,
    output logic [DATA_RET_W-1:0]      credit_data_return
);

  // Pending counts cover every advertised credit and one cycle of frees
  localparam int unsigned HDR_PEND_W = HDR_CRED_W + 1;
  localparam int unsigned DATA_PEND_W = DATA_CRED_W + 1;
  localparam logic [HDR_PEND_W-1:0] HDR_RET_MAX = HDR_PEND_W'((1 << HDR_RET_W) - 1);
  localparam logic [DATA_PEND_W-1:0] DATA_RET_MAX = DATA_PEND_W'((1 << DATA_RET_W) - 1);

  logic [HDR_PEND_W-1:0] hdr_free;
  logic [HDR_PEND_W-1:0] hdr_sum_q;
  logic [DATA_PEND_W-1:0] data_sum_q;
  logic [DATA_PEND_W-1:0] data_free;
  logic [N_SOURCE-1:0][1:0] hdr_free_q;
  logic [N_SOURCE-1:0][9:0] data_free_q;
  logic [HDR_PEND_W-1:0] hdr_pend_q;
  logic [DATA_PEND_W-1:0] data_pend_q;
  logic [HDR_PEND_W-1:0] hdr_total;
  logic [DATA_PEND_W-1:0] data_total;
  logic [HDR_RET_W-1:0] hdr_out;
  logic [DATA_RET_W-1:0] data_out;
  logic [HDR_PEND_W-1:0] hdr_rest;
  logic [DATA_PEND_W-1:0] data_rest;
  logic hdr_over;
  logic data_over;

  // Frees of a cycle, registered before and after they are summed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_free_q  <= '0;
      data_free_q <= '0;
    end else begin
      hdr_free_q  <= credit_hdr_free;
      data_free_q <= credit_data_free;
    end
  end

  always_comb begin
    hdr_free  = '0;
    data_free = '0;
    for (int s = 0; s < N_SOURCE; s++) begin
      hdr_free += HDR_PEND_W'(hdr_free_q[s]);
      data_free += DATA_PEND_W'(data_free_q[s]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_sum_q  <= '0;
      data_sum_q <= '0;
    end else begin
      hdr_sum_q  <= hdr_free;
      data_sum_q <= data_free;
    end
  end

  // Pending credits, drained at the port width
  // The remainder is added beside the total rather than subtracted from it,
  // so the drain costs one adder delay.
  assign hdr_total = hdr_pend_q + hdr_sum_q;
  assign data_total = data_pend_q + data_sum_q;
  assign hdr_rest = hdr_pend_q + hdr_sum_q - HDR_RET_MAX;
  assign data_rest = data_pend_q + data_sum_q - DATA_RET_MAX;
  assign hdr_over = (hdr_total > HDR_RET_MAX);
  assign data_over = (data_total > DATA_RET_MAX);
  assign hdr_out = hdr_over ? '1 : HDR_RET_W'(hdr_total);
  assign data_out = data_over ? '1 : DATA_RET_W'(data_total);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_pend_q <= '0;
      data_pend_q <= '0;
      credit_hdr_return <= '0;
      credit_data_return <= '0;
    end else begin
      hdr_pend_q <= credit_hdr_hold ? hdr_total : (hdr_over ? hdr_rest : '0);
      data_pend_q <= data_over ? data_rest : '0;
      credit_hdr_return <= credit_hdr_hold ? '0 : hdr_out;
      credit_data_return <= data_out;
    end
  end

endmodule
