// Ordering queues of one ingress side. The steering stage sorts each
// translated slot into the crossing or local posted FIFO, the crossing or local
// non-posted queue, or drops it; crossing writes cut through, while local
// writes and every request are queued whole at their end. Queue entries record
// the count of local writes enqueued before them and leave only once that many
// were performed, apart from crossing requests while the far side is down, and
// credits return when an entry leaves or is dropped.
// Crossing writes take their posted sequence numbers as they are queued, from
// the counter that the atomic engine of the same path also takes from.
module edy_ord_queue
  import edy_pkg::*;
  import edy_oq_pkg::*;
  import edy_xlate_pkg::xl_steer_t;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  xl_slot_t    [    N_SLOT-1:0]      xl_oq_slot,
    input  xl_steer_t   [    N_SLOT-1:0]      xl_oq_steer,
    input  logic                              tx_oq_post_ready,
    input  logic        [           1:0]      tx_oq_row_pop,
    input  logic                              regs_oq_post_ready,
    input  logic        [           1:0]      regs_oq_row_pop,
    input  logic                              regs_oq_post_done,
    input  logic                              trk_oq_np_ready,
    input  logic                              lcq_oq_np_ready,
    input  logic                              trk_oq_age_tick,
    input  logic                              trk_oq_np_hold,
    input  logic                              err_oq_far_down,
    input  logic                              atm_oq_seq_take,
    output logic                              oq_tx_post_valid,
    output post_hdr_t                         oq_tx_post_hdr,
    output logic        [           1:0]      oq_tx_row_valid,
    output row_t        [           1:0]      oq_tx_row,
    output logic        [           1:0]      oq_tx_row_last,
    output logic                              oq_tx_row_tlp_done,
    output logic                              oq_tx_row_tlp_bad,
    output logic                              oq_tx_row_next_bad,
    output logic                              oq_regs_post_valid,
    output local_post_t                       oq_regs_post,
    output logic        [           1:0]      oq_regs_row_valid,
    output row_t        [           1:0]      oq_regs_row,
    output logic        [           1:0]      oq_regs_row_last,
    output logic                              oq_trk_np_valid,
    output np_req_t                           oq_trk_np,
    output logic        [           1:0]      oq_trk_np_enq,
    output logic                              oq_lcq_np_valid,
    output logic        [           1:0]      oq_lcq_np_enq,
    output np_req_t                           oq_lcq_np,
    output logic        [           1:0]      oq_trk_inflight_inc,
    output logic        [           1:0][2:0] oq_trk_inflight_win,
    output seq_t                              oq_seq_count,
    output seq_t                              oq_atm_seq,
    output seq_t                              oq_tx_seq_next,
    output seq_t                              oq_tx_seq_after,
    output logic                              oq_ctl_init_done,
    output logic        [ HDR_RET_W-1:0]      oq_ctl_ph_return,
    output logic        [DATA_RET_W-1:0]      oq_ctl_pd_return,
    output logic        [ HDR_RET_W-1:0]      oq_ctl_nph_return,
    output logic        [DATA_RET_W-1:0]      oq_ctl_npd_return,
    output logic                              oq_err_flush_done
);

  slot_step_t  [     N_SLOT-1:0]                              slot_step;
  lane_push_t                                                 lane_push;
  logic                                                       local_discard;
  logic                                                       local_discard_next;
  logic        [            1:0]                              cross_starts;
  logic        [            1:0]                              local_hdrs;
  logic                                                       cross_open;
  logic                                                       cross_np_open;
  logic        [            1:0]                              cross_end_copy;
  logic        [     N_SLOT-1:0]                              drop_posted_hdr;
  logic        [     N_SLOT-1:0][                        9:0] drop_posted_data;
  logic        [     N_SLOT-1:0]                              drop_np_hdr;
  logic        [     N_SLOT-1:0][                        9:0] drop_np_data;

  // Queue write ports
  logic        [            1:0]                              cross_hdr_lane;
  logic        [            1:0][SEQ_W+$bits(post_hdr_t)-1:0] cross_hdr_word;
  logic        [            1:0]                              local_hdr_lane;
  local_post_t [            1:0]                              local_hdr_data;
  logic        [            3:0]                              cross_row_lane;
  row_t        [            3:0]                              cross_row_data;
  logic        [            3:0]                              cross_row_last;
  logic        [            3:0]                              local_row_lane;
  row_t        [            3:0]                              local_row_data;
  logic        [            3:0]                              local_row_last;
  logic        [ROW_COUNT_W-1:0]                              cross_row_publish;
  logic        [ROW_COUNT_W-1:0]                              local_row_publish;
  logic        [            1:0]                              cross_end_lane;
  logic        [            1:0]                              cross_end_bad;
  logic        [            1:0][                        8:0] cross_end_credits;
  logic        [            1:0]                              local_end_lane;
  logic        [            1:0][                        8:0] local_end_credits;
  logic        [            1:0]                              cross_np_lane;
  np_req_t     [            1:0]                              cross_np_data;
  seq_t        [            1:0]                              cross_np_stamp;
  logic        [            1:0]                              local_np_lane;
  np_req_t     [            1:0]                              local_np_data;
  seq_t        [            1:0]                              local_np_stamp;

  // Queue outputs
  logic                                                       cross_hdr_valid;
  logic                                                       cross_hdr_flushed;
  logic                                                       cross_empty;
  logic        [            1:0]                              cross_ret_hdr;
  logic        [            1:0][                        9:0] cross_ret_data;
  logic        [            1:0]                              local_ret_hdr;
  logic        [            1:0][                        9:0] local_ret_data;
  logic                                                       cross_np_ret_hdr;
  logic        [            8:0]                              cross_np_ret_data;
  logic                                                       local_np_ret_hdr;
  logic        [            8:0]                              local_np_ret_data;
  logic                                                       cross_np_empty;

  // Counters
  seq_t                                                       local_enq;
  seq_t                                                       local_enq_one;
  seq_t        [     N_SLOT-1:0]                              slot_stamp;
  logic        [     N_SLOT-1:0]                              slot_met;
  logic                                                       cross_hdr_met;
  logic                                                       cross_np_met;
  logic                                                       local_np_met;
  seq_t                                                       local_done;
  logic        [            1:0]                              start_count;
  logic        [            1:0]                              start_count_q;
  logic                                                       flushed_q;
  logic                                                       atm_take_q;
  seq_t                                                       seq_count;
  seq_t                                                       seq_count_one;
  seq_t                                                       seq_count_two;
  seq_t                                                       seq_count_three;
  seq_t                                                       seq_count_four;
  seq_t                                                       seq_count_five;
  seq_t                                                       seq_count_six;
  seq_t                                                       seq_count_seven;
  seq_t                                                       seq_count_eight;
  seq_t                                                       seq_count_less;
  seq_t                                                       seq_count_less_two;
  seq_t        [            1:0]                              cross_seq;
  logic                                                       local_done_step_q;
  logic                                                       init_done_q;
  logic                                                       flush_done_q;

  function automatic np_req_t np_request(input tlp_info_t tlp, input logic [255:0] payload);
    np_req_t req;
    req.hdr = tlp.info.hdr;
    req.kind = tlp.info.kind;
    req.dest = tlp.dest;
    req.rej_status = tlp.rej_status;
    req.win = tlp.win;
    req.lut_hit = tlp.lut_hit;
    req.lut_idx = tlp.lut_idx;
    req.fabric_only = tlp.fabric_only;
    req.age = '0;
    req.operand = payload;
    return req;
  endfunction

  // Steering, one cycle ahead of the queues
  edy_oq_steer u_steer (
      .clk(clk),
      .rst_n(rst_n),
      .xl_oq_slot(xl_oq_slot),
      .xl_oq_steer(xl_oq_steer),
      .steer_step(slot_step),
      .steer_lane_push(lane_push),
      .steer_cross_end(cross_end_copy),
      .steer_local_discard(local_discard),
      .steer_local_discard_next(local_discard_next),
      .steer_cross_starts(cross_starts),
      .steer_local_hdrs(local_hdrs),
      .steer_cross_open(cross_open),
      .steer_cross_np_open(cross_np_open),
      .steer_drop_posted_hdr(drop_posted_hdr),
      .steer_drop_posted_data(drop_posted_data),
      .steer_drop_np_hdr(drop_np_hdr),
      .steer_drop_np_data(drop_np_data),
      .steer_inflight_inc(oq_trk_inflight_inc),
      .steer_inflight_win(oq_trk_inflight_win)
  );

  // Local writes enqueued; a request in slot 1 counts a local write that
  // slot 0 ends
  // verilator lint_off PINCONNECTEMPTY
  edy_oq_counter u_local_enq (
      .clk(clk),
      .rst_n(rst_n),
      .count_up(2'(slot_step[0].local_hdr) + 2'(slot_step[1].local_hdr)),
      .count_down(1'b0),
      .count_up_next(2'(local_hdrs[0]) + 2'(local_hdrs[1])),
      .count_down_next(1'b0),
      .count_value(local_enq),
      .count_plus_one(local_enq_one),
      .count_plus_two(),
      .count_plus_three(),
      .count_plus_four(),
      .count_plus_five(),
      .count_plus_six(),
      .count_plus_seven(),
      .count_plus_eight(),
      .count_minus_one(),
      .count_minus_two()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign slot_stamp[0] = local_enq;
  assign slot_stamp[1] = slot_step[0].local_hdr ? local_enq_one : local_enq;

  // Whether each slot's stamp is met already, from the counters alone, for a
  // header or request that goes straight to a head register. The lane selects
  // come late and fan out, so they only steer this bit.
  assign slot_met[0] = stamp_met(local_done, local_enq);
  assign slot_met[1] = slot_step[0].local_hdr ? stamp_met(
      local_done, local_enq_one
  ) : stamp_met(
      local_done, local_enq
  );

  // Header, end and request lanes, slot 0 first. The lane pushes and the end
  // entries come from registers of their own, and the slot steps only select
  // the wide data.
  assign cross_hdr_lane = lane_push.cross_hdr;
  assign local_hdr_lane = lane_push.local_hdr;
  assign cross_end_lane = lane_push.cross_end;
  assign local_end_lane = lane_push.local_end;
  assign cross_np_lane = lane_push.cross_np;
  assign local_np_lane = lane_push.local_np;
  assign cross_end_bad = lane_push.cross_end_bad;
  assign cross_end_credits = lane_push.cross_end_credits;
  assign local_end_credits = lane_push.local_end_credits;

  always_comb begin
    cross_hdr_word = '0;
    cross_hdr_met  = '0;
    cross_np_met   = '0;
    local_np_met   = '0;
    local_hdr_data = '0;
    cross_np_data  = '0;
    cross_np_stamp = '0;
    local_np_data  = '0;
    local_np_stamp = '0;
    for (int s = 0; s < N_SLOT; s++) begin
      int unsigned lane;
      post_hdr_t   cross_post;
      cross_post = '0;
      lane = (s == 1) ? int'(slot_step[0].cross_hdr) : 0;
      if (slot_step[s].cross_hdr) begin
        cross_post.hdr = slot_step[s].info.info.hdr;
        cross_post.seq = cross_seq[lane];
        cross_post.win = slot_step[s].info.win;
        cross_hdr_word[lane] = {slot_stamp[s], cross_post};
        if (lane == 0) cross_hdr_met = slot_met[s];
      end
      lane = (s == 1) ? int'(slot_step[0].local_hdr) : 0;
      if (slot_step[s].local_hdr) begin
        local_hdr_data[lane] = '{hdr: slot_step[s].info.info.hdr, dest: slot_step[s].info.dest};
      end
      lane = (s == 1) ? int'(slot_step[0].cross_np) : 0;
      if (slot_step[s].cross_np) begin
        cross_np_data[lane]  = np_request(slot_step[s].info, slot_step[s].operand);
        cross_np_stamp[lane] = slot_stamp[s];
        if (lane == 0) cross_np_met = slot_met[s];
      end
      lane = (s == 1) ? int'(slot_step[0].local_np) : 0;
      if (slot_step[s].local_np) begin
        local_np_data[lane]  = np_request(slot_step[s].info, slot_step[s].operand);
        local_np_stamp[lane] = slot_stamp[s];
        if (lane == 0) local_np_met = slot_met[s];
      end
    end
  end

  // Row lanes of each posted FIFO
  assign cross_row_lane = lane_push.cross_row;
  assign local_row_lane = lane_push.local_row;
  assign cross_row_publish = ROW_COUNT_W'($countones(lane_push.cross_row));

  always_comb begin
    cross_row_data = '0;
    cross_row_last = '0;
    local_row_data = '0;
    local_row_last = '0;
    local_row_publish = '0;
    for (int s = 0; s < N_SLOT; s++) begin
      int unsigned base;
      base = 0;
      if (slot_step[s].cross_rows) begin
        if (s == 1 && slot_step[0].cross_rows) begin
          base = $countones(slot_step[0].row_push);
        end
        for (int i = 0; i < ROWS_PER_SLOT; i++) begin
          if (slot_step[s].row_push[i]) begin
            cross_row_data[base+i] = slot_step[s].row[i];
            cross_row_last[base+i] = slot_step[s].row_last[i];
          end
        end
      end
      if (slot_step[s].local_rows) begin
        if (s == 1 && slot_step[0].local_rows) begin
          base = $countones(slot_step[0].row_push);
        end
        for (int i = 0; i < ROWS_PER_SLOT; i++) begin
          if (slot_step[s].row_push[i]) begin
            local_row_data[base+i] = slot_step[s].row[i];
            local_row_last[base+i] = slot_step[s].row_last[i];
          end
        end
        local_row_publish += ROW_COUNT_W'(slot_step[s].local_publish);
      end
    end
  end

  // Crossing posted FIFO
  edy_oq_post_fifo #(
      .HDR_W(SEQ_W + $bits(post_hdr_t)),
      .CHECK_STAMP(1'b1)
  ) u_cross_post (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_hdr_push(cross_hdr_lane),
      .fifo_hdr_wdata(cross_hdr_word),
      .fifo_hdr_met(cross_hdr_met),
      .fifo_row_discard(1'b0),
      .fifo_row_discard_next(1'b0),
      .fifo_row_push(cross_row_lane),
      .fifo_row_wdata(cross_row_data),
      .fifo_row_wlast(cross_row_last),
      .fifo_row_publish(cross_row_publish),
      .fifo_end_push(cross_end_lane),
      .fifo_end_push_copy(cross_end_copy),
      .fifo_end_bad(cross_end_bad),
      .fifo_end_credits(cross_end_credits),
      .fifo_local_done(local_done),
      .fifo_flush(err_oq_far_down),
      .fifo_hdr_valid(cross_hdr_valid),
      .fifo_hdr_rdata(oq_tx_post_hdr),
      .fifo_hdr_pop(tx_oq_post_ready),
      .fifo_row_valid(oq_tx_row_valid),
      .fifo_row_rdata(oq_tx_row),
      .fifo_row_last(oq_tx_row_last),
      .fifo_row_pop(tx_oq_row_pop),
      .fifo_tlp_done(oq_tx_row_tlp_done),
      .fifo_tlp_bad(oq_tx_row_tlp_bad),
      .fifo_tlp_bad_next(oq_tx_row_next_bad),
      .fifo_ret_hdr(cross_ret_hdr),
      .fifo_ret_data(cross_ret_data),
      .fifo_hdr_flushed(cross_hdr_flushed),
      .fifo_empty(cross_empty)
  );

  assign oq_tx_post_valid = cross_hdr_valid;

  // Local posted FIFO, whole TLPs only, so its end state is never needed
  // verilator lint_off PINCONNECTEMPTY
  edy_oq_post_fifo #(
      .HDR_W($bits(local_post_t)),
      .CHECK_STAMP(1'b0)
  ) u_local_post (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_hdr_push(local_hdr_lane),
      .fifo_hdr_wdata(local_hdr_data),
      .fifo_hdr_met(1'b0),
      .fifo_row_discard(local_discard),
      .fifo_row_discard_next(local_discard_next),
      .fifo_row_push(local_row_lane),
      .fifo_row_wdata(local_row_data),
      .fifo_row_wlast(local_row_last),
      .fifo_row_publish(local_row_publish),
      .fifo_end_push(local_end_lane),
      .fifo_end_push_copy(local_end_lane),
      .fifo_end_bad(2'b00),
      .fifo_end_credits(local_end_credits),
      .fifo_local_done(local_done),
      .fifo_flush(1'b0),
      .fifo_hdr_valid(oq_regs_post_valid),
      .fifo_hdr_rdata(oq_regs_post),
      .fifo_hdr_pop(regs_oq_post_ready),
      .fifo_row_valid(oq_regs_row_valid),
      .fifo_row_rdata(oq_regs_row),
      .fifo_row_last(oq_regs_row_last),
      .fifo_row_pop(regs_oq_row_pop),
      .fifo_tlp_done(),
      .fifo_tlp_bad(),
      .fifo_tlp_bad_next(),
      .fifo_ret_hdr(local_ret_hdr),
      .fifo_ret_data(local_ret_data),
      .fifo_hdr_flushed(),
      .fifo_empty()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Non-posted queues
  edy_oq_np_queue u_cross_np (
      .clk(clk),
      .rst_n(rst_n),
      .np_push(cross_np_lane),
      .np_wdata(cross_np_data),
      .np_wstamp(cross_np_stamp),
      .np_met(cross_np_met),
      .np_local_done(local_done),
      .np_far_down(err_oq_far_down),
      .np_age_tick(trk_oq_age_tick),
      .np_valid(oq_trk_np_valid),
      .np_rdata(oq_trk_np),
      .np_ready(trk_oq_np_ready),
      .np_ret_hdr(cross_np_ret_hdr),
      .np_ret_data(cross_np_ret_data),
      .np_empty(cross_np_empty)
  );

  // verilator lint_off PINCONNECTEMPTY
  edy_oq_np_queue u_local_np (
      .clk(clk),
      .rst_n(rst_n),
      .np_push(local_np_lane),
      .np_wdata(local_np_data),
      .np_wstamp(local_np_stamp),
      .np_met(local_np_met),
      .np_local_done(local_done),
      .np_far_down(1'b0),
      .np_age_tick(1'b0),
      .np_valid(oq_lcq_np_valid),
      .np_rdata(oq_lcq_np),
      .np_ready(lcq_oq_np_ready),
      .np_ret_hdr(local_np_ret_hdr),
      .np_ret_data(local_np_ret_data),
      .np_empty()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign oq_trk_np_enq = cross_np_lane;
  assign oq_lcq_np_enq = local_np_lane;

  // Credit returns, dropped TLPs included
  // Returns and drops enter per lane, so their sum is taken after the first
  // register
  edy_oq_credit #(
      .N_SOURCE(6)
  ) u_posted_credit (
      .clk(clk),
      .rst_n(rst_n),
      .credit_hdr_free({
        2'(cross_ret_hdr[1]),
        2'(cross_ret_hdr[0]),
        2'(local_ret_hdr[1]),
        2'(local_ret_hdr[0]),
        2'(drop_posted_hdr[1]),
        2'(drop_posted_hdr[0])
      }),
      .credit_data_free({cross_ret_data, local_ret_data, drop_posted_data}),
      .credit_hdr_hold(1'b0),
      .credit_hdr_return(oq_ctl_ph_return),
      .credit_data_return(oq_ctl_pd_return)
  );

  // Non-posted header credits wait while the request path has too many requests open
  edy_oq_credit #(
      .N_SOURCE(4)
  ) u_np_credit (
      .clk(clk),
      .rst_n(rst_n),
      .credit_hdr_free({
        2'(cross_np_ret_hdr), 2'(local_np_ret_hdr), 2'(drop_np_hdr[1]), 2'(drop_np_hdr[0])
      }),
      .credit_data_free({10'(cross_np_ret_data), 10'(local_np_ret_data), drop_np_data}),
      .credit_hdr_hold(trk_oq_np_hold),
      .credit_hdr_return(oq_ctl_nph_return),
      .credit_data_return(oq_ctl_npd_return)
  );

  // Counters
  assign start_count = 2'(cross_starts[0]) + 2'(cross_starts[1]);

  // The crossing starts, atomic takes and flushes of a cycle are registered
  // before they are counted, and the outputs add them back by picking a
  // look-ahead value of the counter. The count thus includes a write one cycle
  // after it arrives, from flops alone. Every consumer stamps at least a cycle
  // after the item that must follow the write arrived here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_count_q <= '0;
      flushed_q <= 1'b0;
      atm_take_q <= 1'b0;
    end else begin
      start_count_q <= start_count;
      flushed_q <= cross_hdr_flushed;
      atm_take_q <= atm_oq_seq_take;
    end
  end

  edy_oq_counter u_seq_count (
      .clk(clk),
      .rst_n(rst_n),
      .count_up(start_count_q + 2'(atm_take_q)),
      .count_down(flushed_q),
      .count_up_next(start_count + 2'(atm_oq_seq_take)),
      .count_down_next(cross_hdr_flushed),
      .count_value(seq_count),
      .count_plus_one(seq_count_one),
      .count_plus_two(seq_count_two),
      .count_plus_three(seq_count_three),
      .count_plus_four(seq_count_four),
      .count_plus_five(seq_count_five),
      .count_plus_six(seq_count_six),
      .count_plus_seven(seq_count_seven),
      .count_plus_eight(seq_count_eight),
      .count_minus_one(seq_count_less),
      .count_minus_two(seq_count_less_two)
  );

  // Numbers of this cycle, in order: the crossing headers being queued, then
  // the atomic write. An atomic taken last cycle comes before both. A flushed
  // header gives its number back, which only matters while the far side is
  // down, because then every queued write is flushed.
  seq_t [7:0] seq_look;
  logic [2:0] base_pick_next;
  logic [2:0] count_pick_next;

  assign seq_look = {
    seq_count_six,
    seq_count_five,
    seq_count_four,
    seq_count_three,
    seq_count_two,
    seq_count_one,
    seq_count,
    seq_count_less
  };

  // The index of this cycle's count among them, from the steps registered
  // in the cycle before, is decoded a cycle ahead from those steps. Every
  // pick below reads its own copy of the one-hot index, marked keep so that
  // synthesis does not join the copies, because each drives 32 selects.
  always_comb begin
    case ({
      atm_oq_seq_take, cross_hdr_flushed
    })
      2'b01:   base_pick_next = 3'd0;
      2'b10:   base_pick_next = 3'd2;
      default: base_pick_next = 3'd1;
    endcase
    count_pick_next = base_pick_next + 3'(start_count);
  end

  (* keep *)
  logic [6:0][4:0] pick_hot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_hot_q <= {7{5'b00010}};
    end else begin
      pick_hot_q <= {7{5'(5'b00001 << count_pick_next)}};
    end
  end

  // Numbers of the next cycle, picked one cycle ahead and registered, so the
  // picks do not drive the header queue writes or the outputs. seq_next_q[k]
  // is the count of the next cycle before the crossing headers queued in it,
  // plus k: this cycle's count plus the atomic take and minus the flush of
  // this cycle. The crossing headers queued next take k = 1 and 2.
  // seq_ahead spans the count minus two to plus eight.
  seq_t [10:0] seq_ahead;
  seq_t [ 6:0] seq_from_pick;
  seq_t [ 2:1] seq_next_q;

  assign seq_ahead = {seq_count_eight, seq_count_seven, seq_look, seq_count_less_two};

  // The late take and flush only pick among values selected from registers
  always_comb begin
    seq_from_pick = '0;
    for (int j = 0; j < 7; j++) begin
      for (int c = 0; c < 5; c++) begin
        seq_from_pick[j] |= seq_ahead[c+j] & {SEQ_W{pick_hot_q[j][c]}};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 1; k < 3; k++) begin
        seq_next_q[k] <= seq_t'(k);
      end
    end else begin
      for (int k = 1; k < 3; k++) begin
        case ({
          atm_oq_seq_take, cross_hdr_flushed
        })
          2'b01:   seq_next_q[k] <= seq_from_pick[k];
          2'b10:   seq_next_q[k] <= seq_from_pick[k+2];
          default: seq_next_q[k] <= seq_from_pick[k+1];
        endcase
      end
    end
  end

  assign cross_seq = seq_next_q[2:1];

  // Numbers at the outputs, registered so that every port leaves a flop. In
  // the next cycle they are the count before the crossing headers queued in
  // that cycle plus c, c + 1 and c + 2, where c is the number of those
  // headers, start_count now.
  // The candidates for every c are picked first, and the late start count
  // only picks one of three.
  seq_t [2:0][2:0] seq_out_next;
  seq_t            seq_count_q;
  seq_t            atm_seq_q;
  seq_t            seq_after_q;

  always_comb begin
    for (int c = 0; c < 3; c++) begin
      for (int k = 0; k < 3; k++) begin
        case ({
          atm_oq_seq_take, cross_hdr_flushed
        })
          2'b01:   seq_out_next[c][k] = seq_from_pick[c+k];
          2'b10:   seq_out_next[c][k] = seq_from_pick[c+k+2];
          default: seq_out_next[c][k] = seq_from_pick[c+k+1];
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_count_q <= seq_t'(0);
      atm_seq_q   <= seq_t'(1);
      seq_after_q <= seq_t'(2);
    end else begin
      case (start_count)
        2'd1: {seq_after_q, atm_seq_q, seq_count_q} <= seq_out_next[1];
        2'd2: {seq_after_q, atm_seq_q, seq_count_q} <= seq_out_next[2];
        default: {seq_after_q, atm_seq_q, seq_count_q} <= seq_out_next[0];
      endcase
    end
  end

  assign oq_seq_count = seq_count_q;
  assign oq_atm_seq = atm_seq_q;
  assign oq_tx_seq_after = seq_after_q;
  assign oq_tx_seq_next = atm_seq_q;

  // Local writes performed are counted a cycle late, so that no carry chain
  // hangs off the register file's handshake. The late count only delays a
  // waiting entry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_done_step_q <= 1'b0;
    end else begin
      local_done_step_q <= regs_oq_post_done;
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  edy_oq_counter u_local_done (
      .clk(clk),
      .rst_n(rst_n),
      .count_up({1'b0, local_done_step_q}),
      .count_down(1'b0),
      .count_up_next({1'b0, regs_oq_post_done}),
      .count_down_next(1'b0),
      .count_value(local_done),
      .count_plus_one(),
      .count_plus_two(),
      .count_plus_three(),
      .count_plus_four(),
      .count_plus_five(),
      .count_plus_six(),
      .count_plus_seven(),
      .count_plus_eight(),
      .count_minus_one(),
      .count_minus_two()
  );
  // verilator lint_on PINCONNECTEMPTY

  // The far side's flush covers the crossing requests too. The lock stage and
  // the tracker abort what they take while the far side is down, and their
  // flush flags, like this one, come from the cycle before, so the request
  // queue must be empty and take no push in that cycle. A request still
  // arriving was translated before the drop, so it holds the flush as well.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q  <= 1'b0;
      flush_done_q <= 1'b0;
    end else begin
      init_done_q <= 1'b1;
      flush_done_q <= err_oq_far_down && cross_empty && !cross_open && (cross_starts == '0) &&
          !slot_step[0].cross_rows && !slot_step[1].cross_rows && cross_np_empty &&
          (cross_np_lane == '0) && !cross_np_open;
    end
  end

  assign oq_ctl_init_done  = init_done_q;
  assign oq_err_flush_done = flush_done_q;

endmodule
