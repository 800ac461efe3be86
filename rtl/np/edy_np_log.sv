// Error events of the tracker: the lanes' events and the pending timeout logs
module edy_np_log
  import edy_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input err_evt_t [N_SLOT-1:0] lane_evt,

    input  logic svc_fire,
    input  logic svc_log,
    output logic svc_log_full,

    input  logic split_log,
    input  logic split_finished,
    output logic split_log_ok,

    input  logic atm_trk_log,
    output logic trk_atm_log_ok,

    output err_evt_t [N_SLOT-1:0] trk_err_evt
);

  // Timeout logs are counted per source (service, splitter, engine) and leave in event
  // slots that the lanes leave free. A source waits only when its count is full, because
  // a far host that logs a completion on both lanes in every beat would otherwise hold
  // its aborts back for as long as it goes on. A timeout carries no header, so a count is
  // all a source needs.
  localparam int unsigned N_SOURCE = 3;
  localparam int unsigned PENDING_W = 16;
  localparam logic [PENDING_W-1:0] PENDING_MAX = '1;
  // The engine's log leaves a flop a cycle after its timeout, so one more of its logs can be
  // on its way when it reads its flag. Its count is full a step early.
  localparam logic [N_SOURCE-1:0][PENDING_W-1:0] SOURCE_MAX = {
      PENDING_MAX - 1'b1, PENDING_MAX, PENDING_MAX
  };

  logic     [N_SOURCE-1:0][PENDING_W-1:0] pending_q;
  logic     [N_SOURCE-1:0]                log_new;
  err_evt_t                               timeout_evt;

  logic [N_SOURCE-1:0][PENDING_W-1:0] pending_up;
  logic [N_SOURCE-1:0][PENDING_W-1:0] pending_down;
  logic [N_SOURCE-1:0]                full_up;
  logic [N_SOURCE-1:0]                full_down;
  logic [N_SOURCE-1:0]                full_same;
  logic [N_SOURCE-1:0]                full_q;

  always_comb begin
    for (int k = 0; k < N_SOURCE; k++) begin
      pending_up[k]        = pending_q[k] + 1'b1;
      pending_down[k]      = pending_q[k] - 1'b1;
      full_up[k]           = (pending_q[k] >= SOURCE_MAX[k] - 1'b1);
      full_down[k]         = (pending_q[k] > SOURCE_MAX[k]);
      full_same[k]         = (pending_q[k] >= SOURCE_MAX[k]);
    end
  end

  // The full flags are registered with the counts, so the sources read flops
  assign svc_log_full   = full_q[0];
  assign split_log_ok   = !full_q[1];
  assign trk_atm_log_ok = !full_q[2];

  always_comb begin
    timeout_evt       = '0;
    timeout_evt.valid = 1'b1;
    timeout_evt.typ   = ERR_CPL_TIMEOUT;
    log_new           = {atm_trk_log, split_log && split_finished, svc_fire && svc_log};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_err_evt <= '0;
      pending_q   <= '0;
      full_q      <= '0;
    end else begin
      logic [1:0] free;
      free = {!lane_evt[1].valid, !lane_evt[0].valid};
      trk_err_evt <= lane_evt;

      // Pending logs fill the free lanes, lane 1 first, one per source. The count's
      // step up and step down are worked out from the flops beside the lane choice,
      // which then only selects one of them.
      for (int k = 0; k < N_SOURCE; k++) begin
        logic taken;
        taken = 1'b0;
        if (pending_q[k] != '0 && free[1]) begin
          trk_err_evt[1] <= timeout_evt;
          free[1] = 1'b0;
          taken   = 1'b1;
        end else if (pending_q[k] != '0 && free[0]) begin
          trk_err_evt[0] <= timeout_evt;
          free[0] = 1'b0;
          taken   = 1'b1;
        end
        case ({taken, log_new[k]})
          2'b10: begin
            pending_q[k] <= pending_down[k];
            full_q[k]    <= full_down[k];
          end
          2'b01: begin
            pending_q[k] <= pending_up[k];
            full_q[k]    <= full_up[k];
          end
          default: begin
            pending_q[k] <= pending_q[k];
            full_q[k]    <= full_same[k];
          end
        endcase
      end
    end
  end

endmodule
