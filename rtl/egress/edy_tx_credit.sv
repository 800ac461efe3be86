// Transmit credit accounting of one egress, per class
module edy_tx_credit
  import edy_pkg::*;
  import edy_tx_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  tx_credit_t                                ctl_tx_credit,
    input  logic                                      cfg_tx_link_up,
    input  logic       [N_CLASS-1:0]                  sched_credit_take,
    input  logic       [N_CLASS-1:0]                  sched_credit_take_two,
    input  logic       [N_CLASS-1:0][     CRED_W-1:0] sched_credit_take_data,
    output logic       [N_CLASS-1:0][ HDR_CRED_W-1:0] credit_sched_hdr_avail,
    output logic       [N_CLASS-1:0][DATA_CRED_W-1:0] credit_sched_data_avail,
    output logic       [N_CLASS-1:0]                  credit_sched_hdr_inf,
    output logic       [N_CLASS-1:0]                  credit_sched_data_inf,
    output logic       [N_CLASS-1:0]                  credit_sched_hold
);

  logic [N_CLASS-1:0][ HDR_CRED_W-1:0] hdr_limit;
  logic [N_CLASS-1:0][DATA_CRED_W-1:0] data_limit;
  logic [N_CLASS-1:0][ HDR_CRED_W-1:0] hdr_used;
  logic [N_CLASS-1:0][DATA_CRED_W-1:0] data_used;

  // Limits by class
  assign hdr_limit = {ctl_tx_credit.cplh_limit, ctl_tx_credit.nph_limit, ctl_tx_credit.ph_limit};
  assign data_limit = {ctl_tx_credit.cpld_limit, ctl_tx_credit.npd_limit, ctl_tx_credit.pd_limit};
  assign credit_sched_hdr_inf = {
    ctl_tx_credit.cplh_inf, ctl_tx_credit.nph_inf, ctl_tx_credit.ph_inf
  };
  assign credit_sched_data_inf = {
    ctl_tx_credit.cpld_inf, ctl_tx_credit.npd_inf, ctl_tx_credit.pd_inf
  };

  for (genvar c = 0; c < N_CLASS; c++) begin : g_class
    // Consumed counts restart with flow control after the link comes back
    logic [       1:0] take;
    logic [CRED_W-1:0] take_data;

    // The take is registered before it is added, to keep the adders off the
    // scheduler's decision path
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        take      <= '0;
        take_data <= '0;
      end else begin
        // Two headers when a beat carries two aborts
        take      <= {sched_credit_take_two[c], sched_credit_take[c] && !sched_credit_take_two[c]};
        take_data <= sched_credit_take[c] ? sched_credit_take_data[c] : '0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hdr_used[c]  <= '0;
        data_used[c] <= '0;
      end else if (!cfg_tx_link_up) begin
        hdr_used[c]  <= '0;
        data_used[c] <= '0;
      end else if (take != '0) begin
        hdr_used[c]  <= hdr_used[c] + HDR_CRED_W'(take);
        data_used[c] <= data_used[c] + DATA_CRED_W'(take_data);
      end
    end

    // Room as of last cycle, with the take of the cycle before. A class that
    // took credit last cycle sits out one cycle, because its room does not
    // show that take yet.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_sched_hdr_avail[c]  <= '0;
        credit_sched_data_avail[c] <= '0;
        credit_sched_hold[c]       <= 1'b1;
      end else begin
        credit_sched_hdr_avail[c]  <= hdr_limit[c] - hdr_used[c] - HDR_CRED_W'(take);
        credit_sched_data_avail[c] <= data_limit[c] - data_used[c] - DATA_CRED_W'(take_data);
        credit_sched_hold[c]       <= sched_credit_take[c] || !cfg_tx_link_up;
      end
    end
  end

endmodule
