// Assertions of the ordering queues of one ingress side
// verilator lint_off SYNCASYNCNET
// verilator lint_off UNUSEDSIGNAL
module edy_ord_queue_chk
  import edy_pkg::*;
  import edy_xlate_pkg::xl_steer_t;
(
    input logic                       clk,
    input logic                       rst_n,
    input xl_slot_t  [    N_SLOT-1:0] xl_oq_slot,
    input xl_steer_t [    N_SLOT-1:0] xl_oq_steer,
    input logic                       tx_oq_post_ready,
    input logic      [           1:0] tx_oq_row_pop,
    input logic      [           1:0] regs_oq_row_pop,
    input logic                       trk_oq_np_ready,
    input logic                       lcq_oq_np_ready,
    input logic                       err_oq_far_down,
    input logic                       trk_oq_np_hold,
    input logic                       oq_tx_post_valid,
    input post_hdr_t                  oq_tx_post_hdr,
    input logic      [           1:0] oq_tx_row_valid,
    input logic      [           1:0] oq_regs_row_valid,
    input logic                       oq_trk_np_valid,
    input np_req_t                    oq_trk_np,
    input logic                       oq_lcq_np_valid,
    input np_req_t                    oq_lcq_np,
    input seq_t                       oq_seq_count,
    input logic                       oq_ctl_init_done,
    input logic      [ HDR_RET_W-1:0] oq_ctl_ph_return,
    input logic      [DATA_RET_W-1:0] oq_ctl_pd_return,
    input logic      [ HDR_RET_W-1:0] oq_ctl_nph_return,
    input logic      [DATA_RET_W-1:0] oq_ctl_npd_return,
    input logic                       oq_err_flush_done,
    input logic                       cross_head_valid,
    input logic                       cross_head_ok,
    input logic                       cross_empty,
    input logic      [    PH_ADV-1:0] cross_end_write_hot,
    input logic      [    PH_ADV-1:0] local_end_write_hot,
    input logic      [   NPH_ADV-1:0] cross_np_head_hot,
    input logic      [   NPH_ADV-1:0] local_np_head_hot,
    input logic      [           5:0] cross_np_head_ptr,
    input logic      [           5:0] local_np_head_ptr,
    input logic                       local_row_discard,
    input logic                       local_row_discard_next,
    input logic      [           1:0] cross_end_push,
    input logic      [           1:0] local_end_push,
    input logic      [   NPH_ADV-1:0] cross_np_write_hot,
    input logic      [           5:0] cross_np_write_ptr,
    input logic      [           1:0] slot0_row_hold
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

  logic     [31:0] ph_received_q;
  logic     [31:0] pd_received_q;
  logic     [31:0] nph_received_q;
  logic     [31:0] npd_received_q;
  logic     [31:0] ph_returned_q;
  logic     [31:0] pd_returned_q;
  logic     [31:0] nph_returned_q;
  logic     [31:0] npd_returned_q;
  logic     [31:0] ph_received;
  logic     [31:0] pd_received;
  logic     [31:0] nph_received;
  logic     [31:0] npd_received;
  seq_t            last_seq_q;
  logic            post_wait_q;
  tlp_hdr_t        post_hdr_q;
  logic            trk_wait_q;
  tlp_hdr_t        trk_hdr_q;
  logic            lcq_wait_q;
  tlp_hdr_t        lcq_hdr_q;
  seq_t            seq_count_q;
  logic            discard_next_q;
  logic            init_done_seen_q;

  // Credits the controller consumed, by header class
  always_comb begin
    ph_received  = ph_received_q;
    pd_received  = pd_received_q;
    nph_received = nph_received_q;
    npd_received = npd_received_q;
    for (int s = 0; s < N_SLOT; s++) begin
      tlp_hdr_t hdr;
      logic     data;
      logic     posted;
      logic     cpl;
      hdr = xl_oq_slot[s].info.hdr;
      data = hdr.fmt[1] && !hdr.fmt[2];
      posted = (hdr.typ == TYPE_MEM && data) || (hdr.typ[4:3] == 2'b10);
      cpl = (hdr.typ == TYPE_CPL) || (hdr.typ == TYPE_CPL_LOCK);
      if (xl_oq_slot[s].hdr_valid && posted) begin
        ph_received += 32'd1;
        pd_received += data ? 32'(data_credits(length_dw(hdr.length))) : 32'd0;
      end else if (xl_oq_slot[s].hdr_valid && !cpl) begin
        nph_received += 32'd1;
        npd_received += data ? 32'(data_credits(length_dw(hdr.length))) : 32'd0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ph_received_q  <= '0;
      pd_received_q  <= '0;
      nph_received_q <= '0;
      npd_received_q <= '0;
      ph_returned_q  <= '0;
      pd_returned_q  <= '0;
      nph_returned_q <= '0;
      npd_returned_q <= '0;
    end else begin
      ph_received_q  <= ph_received;
      pd_received_q  <= pd_received;
      nph_received_q <= nph_received;
      npd_received_q <= npd_received;
      ph_returned_q  <= ph_returned_q + 32'(oq_ctl_ph_return);
      pd_returned_q  <= pd_returned_q + 32'(oq_ctl_pd_return);
      nph_returned_q <= nph_returned_q + 32'(oq_ctl_nph_return);
      npd_returned_q <= npd_returned_q + 32'(oq_ctl_npd_return);
    end
  end

  // Credits never return before they were used
  a_ph_not_over :
  assert property (@(posedge clk) disable iff (!armed) ph_returned_q <= ph_received_q);
  a_pd_not_over :
  assert property (@(posedge clk) disable iff (!armed) pd_returned_q <= pd_received_q);
  a_nph_not_over :
  assert property (@(posedge clk) disable iff (!armed) nph_returned_q <= nph_received_q);
  a_npd_not_over :
  assert property (@(posedge clk) disable iff (!armed) npd_returned_q <= npd_received_q);

  // The controller stays within the advertised credits
  a_ph_in_credit :
  assert property (@(posedge clk) disable iff (!armed) ph_received - ph_returned_q <= 32'(PH_ADV));
  a_pd_in_credit :
  assert property (@(posedge clk) disable iff (!armed) pd_received - pd_returned_q <= 32'(PD_ADV));
  a_nph_in_credit :
  assert property (@(posedge clk) disable iff (!armed)
    nph_received - nph_returned_q <= 32'(NPH_ADV));
  a_npd_in_credit :
  assert property (@(posedge clk) disable iff (!armed)
    npd_received - npd_returned_q <= 32'(NPD_ADV));

  // No non-posted header credit leaves in the cycle after a hold. Held credits stay pending,
  // and a_nph_in_credit catches any that are lost once traffic resumes.
  a_nph_held :
  assert property (@(posedge clk) disable iff (!armed) trk_oq_np_hold |=> oq_ctl_nph_return == '0);

  // Slot protocol of the translation stage
  for (genvar s = 0; s < N_SLOT; s++) begin : g_slot
    a_rows_packed :
    assert property (@(posedge clk) disable iff (!armed)
      xl_oq_slot[s].row_valid[1] |-> xl_oq_slot[s].row_valid[0]);
  end
  a_slot1_starts :
  assert property (@(posedge clk) disable iff (!armed)
    (xl_oq_slot[1].row_valid != '0 || xl_oq_slot[1].eop) |-> xl_oq_slot[1].hdr_valid);

  // Translation sends a header toward the far side only if it saw the far
  // side up three cycles before, so every crossing TLP queued while the far
  // side is down was translated before its drop, and none of a returned link
  // skips its stamp or is flushed
  logic [2:0] far_down_past_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_down_past_q <= '0;
    end else begin
      far_down_past_q <= {far_down_past_q[1:0], err_oq_far_down};
    end
  end

  for (genvar s = 0; s < N_SLOT; s++) begin : g_cross
    a_cross_translated_up :
    assert property (@(posedge clk) disable iff (!armed)
      xl_oq_slot[s].hdr_valid && (xl_oq_steer[s].cross_np || xl_oq_steer[s].cross_post) |->
          !far_down_past_q[2]);
  end

  // Row streams
  a_tx_rows_packed :
  assert property (@(posedge clk) disable iff (!armed) oq_tx_row_valid[1] |-> oq_tx_row_valid[0]);
  a_tx_pop_packed :
  assert property (@(posedge clk) disable iff (!armed) tx_oq_row_pop[1] |-> tx_oq_row_pop[0]);
  a_regs_rows_packed :
  assert property (@(posedge clk) disable iff (!armed)
    oq_regs_row_valid[1] |-> oq_regs_row_valid[0]);
  a_regs_pop_valid :
  assert property (@(posedge clk) disable iff (!armed)
    (regs_oq_row_pop & ~oq_regs_row_valid) == '0);
  a_rows_stop_in_flush :
  assert property (@(posedge clk) disable iff (!armed) err_oq_far_down |-> oq_tx_row_valid == '0);

  // Sequence numbers rise with every crossing write taken, by more than one
  // where the atomic engine took numbers in between
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_seq_q <= '0;
    end else if (oq_tx_post_valid && tx_oq_post_ready) begin
      last_seq_q <= oq_tx_post_hdr.seq;
    end
  end

  a_seq_next :
  assert property (@(posedge clk) disable iff (!armed)
    oq_tx_post_valid && tx_oq_post_ready |-> $signed(
      oq_tx_post_hdr.seq - last_seq_q
  ) > 0);

  // Posted traffic never waits on non-posted state
  a_posted_free :
  assert property (@(posedge clk) disable iff (!armed)
    cross_head_valid && cross_head_ok && !err_oq_far_down |-> oq_tx_post_valid);

  // Offers hold until taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_wait_q <= 1'b0;
      trk_wait_q  <= 1'b0;
      lcq_wait_q  <= 1'b0;
    end else begin
      post_wait_q <= oq_tx_post_valid && !tx_oq_post_ready && !err_oq_far_down;
      trk_wait_q  <= oq_trk_np_valid && !trk_oq_np_ready;
      lcq_wait_q  <= oq_lcq_np_valid && !lcq_oq_np_ready;
    end
  end

  always_ff @(posedge clk) begin
    post_hdr_q <= oq_tx_post_hdr.hdr;
    trk_hdr_q  <= oq_trk_np.hdr;
    lcq_hdr_q  <= oq_lcq_np.hdr;
  end

  a_post_hold :
  assert property (@(posedge clk) disable iff (!armed)
    post_wait_q && !err_oq_far_down |-> oq_tx_post_valid && oq_tx_post_hdr.hdr == post_hdr_q);
  a_trk_hold :
  assert property (@(posedge clk) disable iff (!armed)
    trk_wait_q |-> oq_trk_np_valid && oq_trk_np.hdr == trk_hdr_q);
  a_lcq_hold :
  assert property (@(posedge clk) disable iff (!armed)
    lcq_wait_q |-> oq_lcq_np_valid && oq_lcq_np.hdr == lcq_hdr_q);
  a_age_bound :
  assert property (@(posedge clk) disable iff (!armed) oq_trk_np.age <= AGE_EXPIRED);

  // Counts and status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_count_q <= '0;
      init_done_seen_q <= 1'b0;
    end else begin
      seq_count_q <= oq_seq_count;
      init_done_seen_q <= init_done_seen_q || oq_ctl_init_done;
    end
  end

  a_seq_count_rises :
  assert property (@(posedge clk) disable iff (!armed)
    !err_oq_far_down |-> oq_seq_count - seq_count_q <= seq_t'(N_SLOT + 1));
  a_init_stays :
  assert property (@(posedge clk) disable iff (!armed) init_done_seen_q |-> oq_ctl_init_done);
  a_flush_done_empty :
  assert property (@(posedge clk) disable iff (!armed)
    oq_err_flush_done |-> err_oq_far_down || cross_empty);
  a_flush_done_no_request :
  assert property (@(posedge clk) disable iff (!armed) oq_err_flush_done |-> !oq_trk_np_valid);


  // One-hot pointers
  a_cross_end_write_hot :
  assert property (@(posedge clk) disable iff (!armed) $onehot(cross_end_write_hot));
  a_local_end_write_hot :
  assert property (@(posedge clk) disable iff (!armed) $onehot(local_end_write_hot));
  a_cross_np_head_hot :
  assert property (@(posedge clk) disable iff (!armed)
    cross_np_head_hot == NPH_ADV'(1) << cross_np_head_ptr);
  a_local_np_head_hot :
  assert property (@(posedge clk) disable iff (!armed)
    local_np_head_hot == NPH_ADV'(1) << local_np_head_ptr);
  a_cross_np_write_hot :
  assert property (@(posedge clk) disable iff (!armed)
    cross_np_write_hot == NPH_ADV'(1) << cross_np_write_ptr);

  // The staged held row assumes slot 0 never holds beside a slot 1 header
  a_hold_one_slot :
  assert property (@(posedge clk) disable iff (!armed)
    !(slot0_row_hold != '0 && xl_oq_slot[1].hdr_valid));

  // End lanes fill from lane 0
  a_cross_end_packed :
  assert property (@(posedge clk) disable iff (!armed) $onehot0(cross_end_push + 1'b1));
  a_local_end_packed :
  assert property (@(posedge clk) disable iff (!armed) $onehot0(local_end_push + 1'b1));

  // The row queue takes its rewound write base from the announced discard
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_next_q <= 1'b0;
    end else begin
      discard_next_q <= local_row_discard_next;
    end
  end

  a_discard_announced :
  assert property (@(posedge clk) disable iff (!armed) local_row_discard == discard_next_q);

endmodule

bind edy_ord_queue edy_ord_queue_chk u_edy_ord_queue_chk (
    .clk(clk),
    .rst_n(rst_n),
    .xl_oq_slot(xl_oq_slot),
    .xl_oq_steer(xl_oq_steer),
    .tx_oq_post_ready(tx_oq_post_ready),
    .tx_oq_row_pop(tx_oq_row_pop),
    .regs_oq_row_pop(regs_oq_row_pop),
    .trk_oq_np_ready(trk_oq_np_ready),
    .lcq_oq_np_ready(lcq_oq_np_ready),
    .err_oq_far_down(err_oq_far_down),
    .trk_oq_np_hold(trk_oq_np_hold),
    .oq_tx_post_valid(oq_tx_post_valid),
    .oq_tx_post_hdr(oq_tx_post_hdr),
    .oq_tx_row_valid(oq_tx_row_valid),
    .oq_regs_row_valid(oq_regs_row_valid),
    .oq_trk_np_valid(oq_trk_np_valid),
    .oq_trk_np(oq_trk_np),
    .oq_lcq_np_valid(oq_lcq_np_valid),
    .oq_lcq_np(oq_lcq_np),
    .oq_seq_count(oq_seq_count),
    .oq_ctl_init_done(oq_ctl_init_done),
    .oq_ctl_ph_return(oq_ctl_ph_return),
    .oq_ctl_pd_return(oq_ctl_pd_return),
    .oq_ctl_nph_return(oq_ctl_nph_return),
    .oq_ctl_npd_return(oq_ctl_npd_return),
    .oq_err_flush_done(oq_err_flush_done),
    .cross_head_valid(u_cross_post.head_valid_q),
    .cross_head_ok(u_cross_post.head_ok_q),
    .cross_empty(u_cross_post.fifo_empty),
    .cross_end_write_hot(u_cross_post.end_write_hot_q),
    .local_end_write_hot(u_local_post.end_write_hot_q),
    .cross_np_head_hot(u_cross_np.head_hot_q),
    .local_np_head_hot(u_local_np.head_hot_q),
    .cross_np_head_ptr(u_cross_np.u_queue.head_ptr_q),
    .local_np_head_ptr(u_local_np.u_queue.head_ptr_q),
    .local_row_discard(u_local_post.fifo_row_discard),
    .local_row_discard_next(u_local_post.fifo_row_discard_next),
    .cross_end_push(u_cross_post.fifo_end_push),
    .local_end_push(u_local_post.fifo_end_push),
    .cross_np_write_hot(u_cross_np.write_hot_q),
    .cross_np_write_ptr(u_cross_np.u_queue.write_ptr_q),
    .slot0_row_hold(u_steer.row_hold[0])
);
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on SYNCASYNCNET
