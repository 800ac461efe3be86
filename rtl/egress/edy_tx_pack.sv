// Beat packer of the egress. Each lane rotates its two-row window into
// place, headers go over the first dwords of a starting TLP, and finished
// beats wait in a short queue for the controller. A beat that finds the
// queue empty goes to the port in the cycle it is packed and is queued only
// if the controller does not take it. The scheduler only issues a beat when
// the queue has room for it and the beat before it. While the side is down
// the queue is emptied unsent, and a TLP open at the port is ended by a
// nullified beat of our own.
module edy_tx_pack
  import edy_pkg::*;
  import edy_tx_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             sched_pack_valid_s2,
    input  tx_beat_ctl_t                     sched_pack_ctl_s2,
    input  row_t                             sched_pack_carry0_s2,
    input  row_t                             sched_pack_new0_s2,
    input  row_t                             sched_pack_carry1_s2,
    input  row_t                             sched_pack_new1_s2,
    input  logic         [ N_HDR-1:0][127:0] sched_pack_hdr_s2,
    input  logic                             ctl_pack_ready,
    input  logic                             cfg_pack_link_up,
    input  logic                             err_pack_down,
    output logic                             pack_ctl_valid,
    output logic         [BEAT_W-1:0]        pack_ctl_data,
    output logic         [ N_SEG-1:0]        pack_ctl_sop,
    output logic         [ N_SEG-1:0]        pack_ctl_eop,
    output logic         [ N_SEG-1:0][  2:0] pack_ctl_eop_dw,
    output logic         [ N_SEG-1:0]        pack_ctl_nullify,
    output logic                             pack_sched_room,
    output logic         [       1:0]        pack_posted_sent,
    output logic                             pack_empty
);

  localparam int unsigned COUNT_W = $clog2(OUT_DEPTH + 1);

  row_t                             carry_row;
  logic     [DW_PER_BEAT-1:0][31:0] rot0;
  logic     [DW_PER_BEAT-1:0][31:0] rot1;
  logic     [DW_PER_BEAT-1:0][31:0] beat_dw;
  tx_beat_t                         beat;
  tx_beat_t                         head;
  logic                             out_pop;
  logic                             out_full;
  logic                             out_empty;
  logic     [    COUNT_W-1:0]       out_count;
  tx_lane_t                         lane0;
  tx_lane_t                         lane1;

  assign lane0 = sched_pack_ctl_s2.lane0;
  assign lane1 = sched_pack_ctl_s2.lane1;

  // Lane rotators
  edy_tx_rotate u_rotate0 (
      .rot_carry_row(lane0.use_carry ? carry_row : sched_pack_carry0_s2),
      .rot_new_row  (sched_pack_new0_s2),
      .rot_off      (lane0.off),
      .rot_beat     (rot0)
  );

  edy_tx_rotate u_rotate1 (
      .rot_carry_row(sched_pack_carry1_s2),
      .rot_new_row  (sched_pack_new1_s2),
      .rot_off      (lane1.off),
      .rot_beat     (rot1)
  );

  // Beat assembly
  always_comb begin
    logic [3:0][31:0] hdr0;
    logic [3:0][31:0] hdr1;
    logic             seg1_empty;
    hdr0 = '0;
    hdr1 = '0;
    for (int h = 0; h < N_HDR; h++) begin
      if (lane0.hdr_src == HDR_SRC_W'(h)) hdr0 = sched_pack_hdr_s2[h];
      if (lane1.hdr_src == HDR_SRC_W'(h)) hdr1 = sched_pack_hdr_s2[h];
    end
    seg1_empty = sched_pack_ctl_s2.eop[0] && !sched_pack_ctl_s2.seg1_lane1;
    for (int k = 0; k < DW_PER_SEG; k++) begin
      if (!lane0.used) beat_dw[k] = '0;
      else if (lane0.sop && (k < 3 || (k == 3 && lane0.hdr_4dw))) beat_dw[k] = hdr0[k];
      else beat_dw[k] = rot0[k];
    end
    for (int k = DW_PER_SEG; k < DW_PER_BEAT; k++) begin
      if (sched_pack_ctl_s2.seg1_lane1) begin
        if (k < DW_PER_SEG + 3 || (k == DW_PER_SEG + 3 && lane1.hdr_4dw)) begin
          beat_dw[k] = hdr1[k-DW_PER_SEG];
        end else begin
          beat_dw[k] = rot1[k];
        end
      end else if (lane0.used && !seg1_empty) begin
        beat_dw[k] = rot0[k];
      end else begin
        beat_dw[k] = '0;
      end
    end
  end

  assign beat.has_data = sched_pack_ctl_s2.has_data;
  assign beat.posted_ends = sched_pack_ctl_s2.posted_ends;
  assign beat.data = beat_dw;
  assign beat.sop = sched_pack_ctl_s2.sop;
  assign beat.eop = sched_pack_ctl_s2.eop;
  assign beat.eop_dw = sched_pack_ctl_s2.eop_dw;
  assign beat.nullify = sched_pack_ctl_s2.nullify;

  // Row carried into the next beat of the open TLP
  always_ff @(posedge clk) begin
    if (sched_pack_valid_s2 && sched_pack_ctl_s2.carry_load) begin
      carry_row <= sched_pack_ctl_s2.carry_lane1 ? sched_pack_new1_s2 : sched_pack_new0_s2;
    end
  end

  // Beats toward the controller. The queue's own head goes first, so a beat
  // passes it only when it is empty. The controller's ready then decides
  // whether the beat is queued, which is a few gates in front of the queue.
  logic pass;
  logic pass_taken;
  logic out_push;
  logic down_q;

  assign pass = out_empty && !down_q && sched_pack_valid_s2;
  assign pass_taken = pass && (!beat.has_data || ctl_pack_ready);
  assign out_push = sched_pack_valid_s2 && !pass_taken;

  edy_fifo #(
      .WIDTH($bits(tx_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (out_push),
      .fifo_wdata(beat),
      .fifo_pop  (out_pop),
      .fifo_full (out_full),
      .fifo_empty(out_empty),
      .fifo_rdata(head),
      .fifo_count(out_count)
  );

  // Down state. The controller keeps ready high only while link_up is low,
  // and the queue may hold four beats, so the queue's beats could still end
  // the open TLP, or start new ones, long after a short drop. We therefore
  // see the fall of link_up ourselves, in the same cycle as the error unit,
  // and from the next cycle on the port only closes. The closing beat is all
  // constants, so it stays stable when the link is back and ready is low.
  logic link_up_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up_q <= 1'b0;
      down_q    <= 1'b0;
    end else begin
      link_up_q <= cfg_pack_link_up;
      down_q    <= err_pack_down || (link_up_q && !cfg_pack_link_up);
    end
  end

  // TLP open at the port
  logic port_open;
  logic port_open_next;

  always_comb begin
    if (pack_ctl_sop[1]) port_open_next = !pack_ctl_eop[1];
    else if (pack_ctl_eop != '0) port_open_next = 1'b0;
    else port_open_next = port_open || pack_ctl_sop[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_open <= 1'b0;
    end else if (pack_ctl_valid && ctl_pack_ready) begin
      port_open <= port_open_next;
    end
  end

  // Entries without data only carry posted progress and leave at once. While
  // down every entry leaves unsent.
  assign out_pop = !out_empty && (down_q || !head.has_data || ctl_pack_ready);

  always_comb begin
    if (down_q) begin
      pack_ctl_valid   = port_open;
      pack_ctl_data    = '0;
      pack_ctl_sop     = '0;
      pack_ctl_eop     = {1'b0, port_open};
      pack_ctl_eop_dw  = '0;
      pack_ctl_nullify = {1'b0, port_open};
    end else if (pass) begin
      pack_ctl_valid   = beat.has_data;
      pack_ctl_data    = beat.data;
      pack_ctl_sop     = beat.sop & {N_SEG{pack_ctl_valid}};
      pack_ctl_eop     = beat.eop & {N_SEG{pack_ctl_valid}};
      pack_ctl_eop_dw  = beat.eop_dw;
      pack_ctl_nullify = beat.nullify & {N_SEG{pack_ctl_valid}};
    end else begin
      pack_ctl_valid   = !out_empty && head.has_data;
      pack_ctl_data    = head.data;
      pack_ctl_sop     = head.sop & {N_SEG{pack_ctl_valid}};
      pack_ctl_eop     = head.eop & {N_SEG{pack_ctl_valid}};
      pack_ctl_eop_dw  = head.eop_dw;
      pack_ctl_nullify = head.nullify & {N_SEG{pack_ctl_valid}};
    end
  end

  always_comb begin
    if (pass_taken) pack_posted_sent = beat.posted_ends;
    else if (out_pop) pack_posted_sent = head.posted_ends;
    else pack_posted_sent = 2'd0;
  end

  assign pack_sched_room = (out_count + COUNT_W'(sched_pack_valid_s2)) < COUNT_W'(OUT_DEPTH);
  assign pack_empty = out_empty && !sched_pack_valid_s2 && !port_open;

  logic unused_lane;
  assign unused_lane = ^{out_full, lane1.used, lane1.sop, lane1.use_carry};

endmodule
