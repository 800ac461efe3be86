// Assertions of the error unit
// verilator lint_off UNUSEDSIGNAL
module edy_err_chk
  import edy_pkg::*;
  import edy_regs_pkg::*;
(
    input logic                                                  clk,
    input logic                                                  rst_n,
    input err_evt_t [               N_SLOT-1:0]                  rxp_err_evt,
    input err_evt_t [               N_SLOT-1:0]                  xl_err_evt,
    input err_evt_t [               N_SLOT-1:0]                  trk_err_evt,
    input reg_req_t                                              regs_err_req,
    input logic                                                  cfg_err_link_up,
    input logic                                                  oq_err_flush_done,
    input logic                                                  trk_err_flush_done,
    input logic                                                  tx_err_idle,
    input logic                                                  rw_err_flush_done,
    input logic                                                  err_down,
    input logic                                                  err_msix_req,
    input logic     [           N_ERR_TYPE-1:0]                  status_q,
    input logic     [           N_ERR_TYPE-1:0]                  status_clear,
    input logic     [           N_ERR_TYPE-1:0]                  mask_q,
    input logic     [           N_ERR_TYPE-1:0]                  count_clear,
    input logic     [           N_ERR_TYPE-1:0][ERR_COUNT_W-1:0] count_q,
    input logic                                                  first_valid_q,
    input logic                                                  first_rearm,
    input logic     [32*ERR_HDR_LOG_DWORDS-1:0]                  first_log_q,
    input logic                                                  link_fall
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

  // Status reaches the register three cycles after its event
  localparam int unsigned EVENT_DELAY = 3;
  localparam int unsigned DOWN_MIN_CYCLES = 16;

  err_evt_t [3*N_SLOT-1:0] source_evt;

  assign source_evt = {trk_err_evt, xl_err_evt, rxp_err_evt};

  for (genvar s = 0; s < 3 * N_SLOT; s++) begin : g_source
    a_event_sets_status :
    assert property (@(posedge clk) disable iff (!armed)
        source_evt[s].valid |-> ##EVENT_DELAY status_q[$past(
        source_evt[s].typ, EVENT_DELAY
    )]);
    a_event_logged :
    assert property (@(posedge clk) disable iff (!armed)
        source_evt[s].valid |-> ##EVENT_DELAY first_valid_q);
  end

  for (genvar t = 0; t < N_ERR_TYPE; t++) begin : g_type
    a_status_sticky :
    assert property (@(posedge clk) disable iff (!armed)
        status_q[t] && !status_clear[t] |=> status_q[t]);
    a_count_monotonic :
    assert property (@(posedge clk) disable iff (!armed) !count_clear[t] |=> count_q[t] >= $past(
        count_q[t]
    ));
    a_status_with_count :
    assert property (@(posedge clk) disable iff (!armed) $rose(status_q[t]) |-> count_q[t] != '0);
  end

  a_msix_request :
  assert property (@(posedge clk) disable iff (!armed) err_msix_req == $past(
      (status_q & ~mask_q) != '0
  ));

  a_first_log_holds :
  assert property (@(posedge clk) disable iff (!armed)
      first_valid_q && !first_rearm |=> first_valid_q && $stable(
      first_log_q
  ));

  // Down state
  a_down_on_link_fall :
  assert property (@(posedge clk) disable iff (!armed) link_fall |=> err_down);
  a_link_down_logged :
  assert property (@(posedge clk) disable iff (!armed)
      link_fall |-> ##EVENT_DELAY status_q[ERR_LINK_DOWN]);
  a_down_lasts :
  assert property (@(posedge clk) disable iff (!armed) $rose(err_down) |=> err_down);
  // Long enough for the ingress pipeline to drain into the queues
  a_down_min :
  assert property (@(posedge clk) disable iff (!armed) $rose(
      err_down
  ) |-> err_down [* DOWN_MIN_CYCLES]);
  a_down_exit :
  assert property (@(posedge clk) disable iff (!armed) $fell(
      err_down
  ) |-> $past(
      cfg_err_link_up && oq_err_flush_done && trk_err_flush_done && tx_err_idle && rw_err_flush_done
  ));
  // The egress drops completions of the old link only while the side is down
  a_down_holds_for_rewriter :
  assert property (@(posedge clk) disable iff (!armed) err_down && !rw_err_flush_done |=> err_down);

  c_down_cycle :
  cover property (@(posedge clk) disable iff (!armed) $fell(err_down));

endmodule

bind edy_err edy_err_chk u_edy_err_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .rxp_err_evt       (rxp_err_evt),
    .xl_err_evt        (xl_err_evt),
    .trk_err_evt       (trk_err_evt),
    .regs_err_req      (regs_err_req),
    .cfg_err_link_up   (cfg_err_link_up),
    .oq_err_flush_done (oq_err_flush_done),
    .trk_err_flush_done(trk_err_flush_done),
    .tx_err_idle       (tx_err_idle),
    .rw_err_flush_done (rw_err_flush_done),
    .err_down          (err_down),
    .err_msix_req      (err_msix_req),
    .status_q          (status_q),
    .status_clear      (status_clear),
    .mask_q            (mask_q),
    .count_clear       (count_clear),
    .count_q           (count_q),
    .first_valid_q     (first_valid_q),
    .first_rearm       (first_rearm),
    .first_log_q       (first_log_q),
    .link_fall         (link_fall)
);
// verilator lint_on UNUSEDSIGNAL
