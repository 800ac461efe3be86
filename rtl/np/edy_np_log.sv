// Error events of the tracker: the lanes' events and the timeout logs held for a free slot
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
    output logic     held_valid_q,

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

  // A timeout log is held for one free event slot, and the next timeout from the same
  // source waits for it. Taking the slot from a register keeps the lane checks out of the
  // service path. The service, the splitter's expired requests and the engine's atomics
  // each have a slot, so each waits on its own flop only.
  err_evt_t held_evt_q;
  err_evt_t split_held_evt_q;
  logic     split_held_q;
  err_evt_t atm_held_evt_q;
  logic     atm_held_q;
  logic     split_log_fire;
  err_evt_t split_evt;
  err_evt_t atm_evt;

  assign split_log_ok   = !split_held_q;
  assign split_log_fire = split_log && split_finished;
  assign trk_atm_log_ok = !atm_held_q;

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
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_err_evt      <= '0;
      held_evt_q       <= '0;
      held_valid_q     <= 1'b0;
      split_held_evt_q <= '0;
      split_held_q     <= 1'b0;
      atm_held_evt_q   <= '0;
      atm_held_q       <= 1'b0;
    end else begin
      logic     [2:0] pending;
      err_evt_t [2:0] held;
      logic     [1:0] free;
      pending = {atm_held_q, split_held_q, held_valid_q};
      held    = {atm_held_evt_q, split_held_evt_q, held_evt_q};
      free    = {!lane_evt[1].valid, !lane_evt[0].valid};
      trk_err_evt <= lane_evt;

      // Held logs fill the free lanes, lane 1 first
      for (int k = 0; k < 3; k++) begin
        if (pending[k] && free[1]) begin
          trk_err_evt[1] <= held[k];
          free[1] = 1'b0;
          pending[k] = 1'b0;
        end else if (pending[k] && free[0]) begin
          trk_err_evt[0] <= held[k];
          free[0] = 1'b0;
          pending[k] = 1'b0;
        end
      end
      held_valid_q <= pending[0];
      split_held_q <= pending[1];
      atm_held_q   <= pending[2];

      if (svc_fire && svc_log) begin
        held_evt_q   <= svc_evt;
        held_valid_q <= 1'b1;
      end
      if (split_log_fire) begin
        split_held_evt_q <= split_evt;
        split_held_q     <= 1'b1;
      end
      if (atm_trk_log) begin
        atm_held_evt_q <= atm_evt;
        atm_held_q     <= 1'b1;
      end
    end
  end

endmodule
