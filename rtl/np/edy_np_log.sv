// Error events of the tracker: the lanes' events and the pending timeout logs
module edy_np_log
  import edy_pkg::*;
  import edy_np_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [15:0] cfg_trk_bdf,

    input err_evt_t [N_SLOT-1:0] lane_evt,

    input  logic     svc_fire,
    input  logic     svc_log,
    input  err_evt_t svc_evt,
    output logic     svc_log_full,

    input  logic    split_log,
    input  logic    split_finished,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rw_cmd_t split_abort_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    split_log_ok,

    input  logic       atm_trk_log,
    // Only the fields of a timeout log are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  np_record_t atm_trk_log_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       trk_atm_log_ok,

    output err_evt_t [N_SLOT-1:0] trk_err_evt
);

  // Timeout logs are counted per source (service, splitter, engine) and leave in event
  // slots that the lanes leave free. A source waits only when its count is full, because
  // a far host that logs a completion on both lanes in every beat would otherwise hold
  // its aborts back for as long as it goes on. Logs waiting together carry the header of
  // the first of them.
  localparam int unsigned N_SOURCE = 3;
  localparam int unsigned PENDING_W = 16;
  localparam logic [PENDING_W-1:0] PENDING_MAX = '1;

  logic     [N_SOURCE-1:0][PENDING_W-1:0] pending_q;
  err_evt_t [N_SOURCE-1:0]                held_evt_q;
  logic     [N_SOURCE-1:0]                log_new;
  err_evt_t [N_SOURCE-1:0]                new_evt;
  err_evt_t                               split_evt;
  err_evt_t                               atm_evt;

  logic [N_SOURCE-1:0][PENDING_W-1:0] pending_up;
  logic [N_SOURCE-1:0][PENDING_W-1:0] pending_down;
  logic [N_SOURCE-1:0]                pending_one;
  logic [N_SOURCE-1:0]                pending_max;
  logic [N_SOURCE-1:0]                pending_below_max;
  logic [N_SOURCE-1:0]                full_q;

  always_comb begin
    for (int k = 0; k < N_SOURCE; k++) begin
      pending_up[k]        = pending_q[k] + 1'b1;
      pending_down[k]      = pending_q[k] - 1'b1;
      pending_one[k]       = (pending_q[k] == PENDING_W'(1));
      pending_max[k]       = (pending_q[k] == PENDING_MAX);
      pending_below_max[k] = (pending_q[k] == PENDING_MAX - 1'b1);
    end
  end

  // The full flags are registered with the counts, so the sources read flops
  assign svc_log_full   = full_q[0];
  assign split_log_ok   = !full_q[1];
  assign trk_atm_log_ok = !full_q[2];

  always_comb begin
    split_evt                = '0;
    split_evt.valid          = 1'b1;
    split_evt.typ            = ERR_CPL_TIMEOUT;
    split_evt.hdr.fmt        = FMT_3DW_NODATA;
    split_evt.hdr.typ        = TYPE_MEM;
    split_evt.hdr.tc         = split_abort_cmd.rec.tc;
    split_evt.hdr.attr       = split_abort_cmd.rec.attr;
    split_evt.hdr.req_id     = cfg_trk_bdf;
    split_evt.hdr.addr[6:0]  = split_abort_cmd.rec.start_addr;
    split_evt.hdr.byte_count = split_abort_cmd.rec.orig_remaining[11:0];
    atm_evt                  = split_evt;
    atm_evt.hdr.tc           = atm_trk_log_rec.tc;
    atm_evt.hdr.attr         = atm_trk_log_rec.attr;
    atm_evt.hdr.addr[6:0]    = atm_trk_log_rec.start_addr;
    atm_evt.hdr.byte_count   = 12'(atm_trk_log_rec.piece_bytes);

    log_new = {atm_trk_log, split_log && split_finished, svc_fire && svc_log};
    new_evt = {atm_evt, split_evt, svc_evt};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_err_evt <= '0;
      pending_q   <= '0;
      full_q      <= '0;
      held_evt_q  <= '0;
    end else begin
      logic [1:0] free;
      free = {!lane_evt[1].valid, !lane_evt[0].valid};
      trk_err_evt <= lane_evt;

      // Pending logs fill the free lanes, lane 1 first, one per source. The count's
      // step up and step down are worked out from the flops beside the lane choice,
      // which then only selects one of them.
      for (int k = 0; k < N_SOURCE; k++) begin
        logic taken;
        logic empty_after;
        taken = 1'b0;
        if (pending_q[k] != '0 && free[1]) begin
          trk_err_evt[1] <= held_evt_q[k];
          free[1] = 1'b0;
          taken   = 1'b1;
        end else if (pending_q[k] != '0 && free[0]) begin
          trk_err_evt[0] <= held_evt_q[k];
          free[0] = 1'b0;
          taken   = 1'b1;
        end
        case ({taken, log_new[k]})
          2'b10: begin
            pending_q[k] <= pending_down[k];
            full_q[k]    <= 1'b0;
          end
          2'b01: begin
            pending_q[k] <= pending_up[k];
            full_q[k]    <= pending_below_max[k];
          end
          default: begin
            pending_q[k] <= pending_q[k];
            full_q[k]    <= pending_max[k];
          end
        endcase
        empty_after = pending_one[k] ? taken : (pending_q[k] == '0);
        if (log_new[k] && empty_after) begin
          held_evt_q[k] <= new_evt[k];
        end
      end
    end
  end

endmodule
