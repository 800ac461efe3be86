// Lock stage, tracker, atomic engine and completion rewriter of one request path.
// Requests leave the crossing queue through the lock stage. Reads and native atomics go
// on to the tracker, and atomics that must be emulated go to the atomic engine, which
// reads and writes the far node through the tracker and the far egress.
module edy_np_path
  import edy_pkg::*;
  import edy_np_pkg::*;
#(
    parameter int unsigned N_WIN = N_WIN_DEF,
    parameter int unsigned N_TAG = N_TAG_DEF,
    parameter int unsigned N_LOCK = N_LOCK_DEF,
    parameter int unsigned QUAR_LOG2 = 27
) (
    input logic clk,
    input logic rst_n,

    input  logic          oq_trk_np_valid,
    input  np_req_t       oq_trk_np,
    output logic          trk_oq_np_ready,
    input  logic    [1:0] oq_trk_np_enq,
    output logic          trk_oq_np_hold,

    output logic    trk_tx_np_valid,
    output np_out_t trk_tx_np,
    input  logic    tx_trk_np_ready,

    // Writes of emulated atomics toward the far egress, numbered by the ordering queue
    output logic      atm_tx_post_valid,
    output post_hdr_t atm_tx_post_hdr,
    output row_t      atm_tx_post_row,
    input  logic      tx_atm_post_ready,
    output logic      atm_oq_seq_take,
    input  seq_t      oq_atm_seq,
    input  seq_t      tx_trk_posted_sent,

    input xl_slot_t [N_SLOT-1:0] xl_trk_slot,

    input seq_t      oqx_trk_seq_count,
    input seq_t      oqy_trk_seq_count,
    input cfg_side_t cfg_trk_req,
    input cfg_side_t cfg_trk_cpl,

    input  reg_req_t                  regs_trk_req,
    output logic     [REG_DATA_W-1:0] trk_regs_rdata,
    input  logic     [          15:0] regs_trk_timeout_us,

    input logic [N_SLOT-1:0]                oq_trk_inflight_inc,
    input logic [N_SLOT-1:0][WIN_IDX_W-1:0] oq_trk_inflight_win,

    input logic err_trk_req_down,
    input logic err_trk_cpl_down,

    output logic                  trk_oq_age_tick,
    output err_evt_t [N_SLOT-1:0] trk_err_evt,
    output logic                  trk_err_flush_done,

    output logic                         rw_tx_cpl_valid,
    output cpl_out_t                     rw_tx_cpl,
    input  logic                         tx_rw_cpl_ready,
    output logic     [ROWS_PER_SLOT-1:0] rw_tx_row_valid,
    output row_t     [ROWS_PER_SLOT-1:0] rw_tx_row,
    input  logic     [ROWS_PER_SLOT-1:0] tx_rw_row_pop,

    output logic     [1:0] rw_tx_abort_valid,
    output cpl_out_t [1:0] rw_tx_abort,
    input  logic           tx_rw_abort_ready,

    input  logic tx_rw_idle,
    output logic rw_err_flush_done
);

  // Configuration is registered here, so it reaches the tracker and rewriter from flops
  cfg_side_t cfg_req_q;
  cfg_side_t cfg_cpl_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_req_q <= '0;
      cfg_cpl_q <= '0;
    end else begin
      cfg_req_q <= cfg_trk_req;
      cfg_cpl_q <= cfg_trk_cpl;
    end
  end

  rw_wr_t                          trk_rw_wr;
  logic                            trk_rw_cmd_valid;
  rw_cmd_t                         trk_rw_cmd;
  logic                            rw_trk_cmd_ready;
  logic                            rw_trk_rows_read;

  logic      [1:0]                 trk_rw_abort_valid;
  rw_abort_t [1:0]                 trk_rw_abort;
  logic                            rw_trk_abort_ready;

  // Lock stage
  logic                            lck_out_valid;
  lck_req_t                        lck_out;
  logic                            lck_out_ready;
  logic      [1:0]                 rel_lck_valid;
  logic      [1:0][LOCK_IDX_W-1:0] rel_lck_idx;
  logic                            lck_flush_done;
  logic                            trk_flush_done;
  logic                            atm_flush_done;

  edy_lock #(
      .N_LOCK(N_LOCK)
  ) u_lock (
      .clk             (clk),
      .rst_n           (rst_n),
      .oq_lck_np_valid (oq_trk_np_valid),
      .oq_lck_np       (oq_trk_np),
      .lck_oq_np_ready (trk_oq_np_ready),
      .oq_lck_np_enq   (oq_trk_np_enq),
      .lck_trk_np_valid(lck_out_valid),
      .lck_trk_np      (lck_out),
      .trk_lck_np_ready(lck_out_ready),
      .rel_lck_valid   (rel_lck_valid),
      .rel_lck_idx     (rel_lck_idx),
      .trk_lck_age_tick(trk_oq_age_tick),
      .err_lck_far_down(err_trk_cpl_down),
      .err_lck_req_down(err_trk_req_down),
      .lck_flush_done  (lck_flush_done)
  );

  // Emulated unless the window allows native atomics and the far side takes them now.
  // An atomic that left without its lock is answered by the tracker.
  logic lck_atomic;
  logic to_engine;
  logic lck_trk_np_valid;
  logic trk_lck_np_ready;
  logic lck_atm_valid;
  logic atm_lck_ready;

  assign lck_atomic = (lck_out.req.kind == KIND_FETCHADD) || (lck_out.req.kind == KIND_SWAP) ||
                      (lck_out.req.kind == KIND_CAS);
  assign to_engine = lck_atomic && lck_out.locked &&
                     (lck_out.req.fabric_only || !cfg_cpl_q.atomic_req_en);
  assign lck_trk_np_valid = lck_out_valid && !to_engine;
  assign lck_atm_valid = lck_out_valid && to_engine;
  assign lck_out_ready = to_engine ? atm_lck_ready : trk_lck_np_ready;

  logic       [    N_LOCK-1:0] trk_atm_end;
  logic                        trk_lck_rel_valid;
  logic       [LOCK_IDX_W-1:0] trk_lck_rel_idx;
  logic                        atm_trk_rd_valid;
  split_in_t                   atm_trk_rd;
  logic                        trk_atm_rd_ready;
  logic                        rw_atm_data_valid;
  atm_data_t                   rw_atm_data;
  logic                        atm_rw_cpl_valid;
  atm_cpl_t                    atm_rw_cpl;
  logic                        rw_atm_cpl_ready;
  logic                        atm_trk_done;
  logic       [ WIN_IDX_W-1:0] atm_trk_done_win;
  logic                        atm_trk_done_lut;
  logic                        atm_trk_log;
  logic                        trk_atm_log_ok;
  logic                        atm_lck_rel_valid;
  logic       [LOCK_IDX_W-1:0] atm_lck_rel_idx;

  assign rel_lck_valid = {atm_lck_rel_valid, trk_lck_rel_valid};
  assign rel_lck_idx   = {atm_lck_rel_idx, trk_lck_rel_idx};

  edy_np_track #(
      .N_WIN    (N_WIN),
      .N_TAG    (N_TAG),
      .N_LOCK   (N_LOCK),
      .QUAR_LOG2(QUAR_LOG2)
  ) u_trk (
      .clk                (clk),
      .rst_n              (rst_n),
      .lck_trk_np_valid   (lck_trk_np_valid),
      .lck_trk_np         (lck_out),
      .trk_lck_np_ready   (trk_lck_np_ready),
      .atm_trk_rd_valid   (atm_trk_rd_valid),
      .atm_trk_rd         (atm_trk_rd),
      .trk_atm_rd_ready   (trk_atm_rd_ready),
      .trk_atm_end        (trk_atm_end),
      .atm_trk_done       (atm_trk_done),
      .atm_trk_done_win   (atm_trk_done_win),
      .atm_trk_done_lut   (atm_trk_done_lut),
      .atm_trk_log        (atm_trk_log),
      .trk_atm_log_ok     (trk_atm_log_ok),
      .trk_lck_rel_valid  (trk_lck_rel_valid),
      .trk_lck_rel_idx    (trk_lck_rel_idx),
      .trk_tx_np_valid    (trk_tx_np_valid),
      .trk_tx_np          (trk_tx_np),
      .tx_trk_np_ready    (tx_trk_np_ready),
      .xl_trk_slot        (xl_trk_slot),
      .oqx_trk_seq_count  (oqx_trk_seq_count),
      .cfg_trk_cpl        (cfg_cpl_q),
      .regs_trk_req       (regs_trk_req),
      .trk_regs_rdata     (trk_regs_rdata),
      .regs_trk_timeout_us(regs_trk_timeout_us),
      .oq_trk_inflight_inc(oq_trk_inflight_inc),
      .oq_trk_inflight_win(oq_trk_inflight_win),
      .oq_trk_np_enq      (oq_trk_np_enq),
      .trk_oq_np_hold     (trk_oq_np_hold),
      .err_trk_req_down   (err_trk_req_down),
      .err_trk_cpl_down   (err_trk_cpl_down),
      .trk_oq_age_tick    (trk_oq_age_tick),
      .trk_err_evt        (trk_err_evt),
      .trk_err_flush_done (trk_flush_done),
      .trk_rw_wr          (trk_rw_wr),
      .trk_rw_cmd_valid   (trk_rw_cmd_valid),
      .trk_rw_cmd         (trk_rw_cmd),
      .rw_trk_cmd_ready   (rw_trk_cmd_ready),
      .rw_trk_rows_read   (rw_trk_rows_read),
      .trk_rw_abort_valid (trk_rw_abort_valid),
      .trk_rw_abort       (trk_rw_abort),
      .rw_trk_abort_ready (rw_trk_abort_ready)
  );

  edy_cpl_rewrite #(
      .N_TAG(N_TAG)
  ) u_rw (
      .clk               (clk),
      .rst_n             (rst_n),
      .xl_rw_slot        (xl_trk_slot),
      .trk_rw_wr         (trk_rw_wr),
      .trk_rw_cmd_valid  (trk_rw_cmd_valid),
      .trk_rw_cmd        (trk_rw_cmd),
      .rw_trk_cmd_ready  (rw_trk_cmd_ready),
      .rw_trk_rows_read  (rw_trk_rows_read),
      .trk_rw_abort_valid(trk_rw_abort_valid),
      .trk_rw_abort      (trk_rw_abort),
      .rw_trk_abort_ready(rw_trk_abort_ready),
      .rw_atm_data_valid (rw_atm_data_valid),
      .rw_atm_data       (rw_atm_data),
      .atm_rw_cpl_valid  (atm_rw_cpl_valid),
      .atm_rw_cpl        (atm_rw_cpl),
      .rw_atm_cpl_ready  (rw_atm_cpl_ready),
      .err_rw_req_down   (err_trk_req_down),
      .cfg_rw_req        (cfg_req_q),
      .oqy_rw_seq_count  (oqy_trk_seq_count),
      .rw_tx_cpl_valid   (rw_tx_cpl_valid),
      .rw_tx_cpl         (rw_tx_cpl),
      .tx_rw_cpl_ready   (tx_rw_cpl_ready),
      .rw_tx_row_valid   (rw_tx_row_valid),
      .rw_tx_row         (rw_tx_row),
      .tx_rw_row_pop     (tx_rw_row_pop),
      .rw_tx_abort_valid (rw_tx_abort_valid),
      .rw_tx_abort       (rw_tx_abort),
      .tx_rw_abort_ready (tx_rw_abort_ready),
      .tx_rw_idle        (tx_rw_idle),
      .rw_err_flush_done (rw_err_flush_done)
  );

  edy_atomic #(
      .N_LOCK(N_LOCK)
  ) u_atm (
      .clk               (clk),
      .rst_n             (rst_n),
      .lck_atm_valid     (lck_atm_valid),
      .lck_atm           (lck_out),
      .atm_lck_ready     (atm_lck_ready),
      .atm_trk_rd_valid  (atm_trk_rd_valid),
      .atm_trk_rd        (atm_trk_rd),
      .trk_atm_rd_ready  (trk_atm_rd_ready),
      .rw_atm_data_valid (rw_atm_data_valid),
      .rw_atm_data       (rw_atm_data),
      .trk_atm_end       (trk_atm_end),
      .atm_tx_post_valid (atm_tx_post_valid),
      .atm_tx_post_hdr   (atm_tx_post_hdr),
      .atm_tx_post_row   (atm_tx_post_row),
      .tx_atm_post_ready (tx_atm_post_ready),
      .atm_oq_seq_take   (atm_oq_seq_take),
      .oq_atm_seq        (oq_atm_seq),
      .tx_atm_posted_sent(tx_trk_posted_sent),
      .atm_lck_rel_valid (atm_lck_rel_valid),
      .atm_lck_rel_idx   (atm_lck_rel_idx),
      .atm_rw_cpl_valid  (atm_rw_cpl_valid),
      .atm_rw_cpl        (atm_rw_cpl),
      .rw_atm_cpl_ready  (rw_atm_cpl_ready),
      .atm_trk_done      (atm_trk_done),
      .atm_trk_done_win  (atm_trk_done_win),
      .atm_trk_done_lut  (atm_trk_done_lut),
      .atm_trk_log       (atm_trk_log),
      .trk_atm_log_ok    (trk_atm_log_ok),
      .cfg_atm_bdf       (cfg_cpl_q.bdf),
      .age_tick          (trk_oq_age_tick),
      .err_atm_req_down  (err_trk_req_down),
      .err_atm_cpl_down  (err_trk_cpl_down),
      .atm_flush_done    (atm_flush_done)
  );

  // The far side is flushed once the lock stage, tracker and engine hold nothing for it
  assign trk_err_flush_done = trk_flush_done && lck_flush_done && atm_flush_done;

endmodule
