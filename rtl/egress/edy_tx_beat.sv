// Beat stage between the scheduler and the packer: the control of each lane,
// the rows it rotates and the encoded header of every head
module edy_tx_beat
  import edy_pkg::*;
  import edy_tx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input tx_open_t                     open_q,
    input logic                         abort_go,
    input logic                         cont_go,
    input logic                         drop_go,
    input logic      [             1:0] abt_lane,
    input tx_start_t                    first,
    input tx_start_t                    second,
    input tx_cont_t                     cont,
    input logic                         split_beat_final,
    input row_t                         open_row,
    input row_t      [ROWS_PER_SLOT-1:0] first_row_pair,
    input row_t      [ROWS_PER_SLOT-1:0] second_row_pair,

    input tx_cand_t [N_SRC-1:0]                head_beat_cand,
    input logic     [      1:0][ABT_HDR_W-1:0] abt_beat_hdr,

    output logic                            beat_pack_valid_s2,
    output tx_beat_ctl_t                    beat_pack_ctl_s2,
    output row_t                            beat_pack_carry0_s2,
    output row_t                            beat_pack_new0_s2,
    output row_t                            beat_pack_carry1_s2,
    output row_t                            beat_pack_new1_s2,
    output logic         [N_HDR-1:0][127:0] beat_pack_hdr_s2
);

  // New TLPs that are already known bad in their only beat
  logic first_null;
  logic second_null;

  assign first_null  = first.go && (first.src == SRC_OQ) && first.place.ends && first.bad;
  assign second_null = second.go && (second.src == SRC_OQ) && second.place.ends && second.bad;

  // Posted writes that end here
  logic posted_cont_end;
  logic posted_first_end;
  logic posted_second_end;

  assign posted_cont_end = open_q.posted_end && (abort_go || (cont_go && cont.ends));
  assign posted_first_end = first.go && (first.cls == CLASS_P) && first.place.ends
                       && ((first.src == SRC_ATM) || split_beat_final);
  assign posted_second_end = second.go && (second.cls == CLASS_P) && second.place.ends
                      && ((second.src == SRC_ATM) || split_beat_final);

  // Beat control
  tx_beat_ctl_t ctl;

  always_comb begin
    ctl = '0;
    ctl.has_data = abort_go || cont_go || first.go || abt_lane[0];
    ctl.posted_ends = 2'(posted_cont_end) + 2'(posted_first_end) + 2'(posted_second_end)
                    + 2'(drop_go);

    if (abort_go) begin
      ctl.eop[0] = 1'b1;
      ctl.nullify[0] = 1'b1;
    end

    if (cont_go) begin
      ctl.lane0.used = 1'b1;
      ctl.lane0.off = open_q.off;
      ctl.lane0.use_carry = 1'b1;
      if (cont.ends_seg0) begin
        ctl.eop[0] = 1'b1;
        ctl.eop_dw[0] = 3'(open_q.rem_dw - LEN_W'(1));
        ctl.nullify[0] = cont.bad;
      end else if (cont.ends) begin
        ctl.eop[1] = 1'b1;
        ctl.eop_dw[1] = 3'(open_q.rem_dw - LEN_W'(1));
        ctl.nullify[1] = cont.bad;
      end
      ctl.carry_load = !cont.ends;
    end

    if (first.go) begin
      ctl.sop[0] = 1'b1;
      ctl.lane0.used = 1'b1;
      ctl.lane0.sop = 1'b1;
      ctl.lane0.hdr_4dw = first.hdr_4dw;
      ctl.lane0.hdr_src = HDR_SRC_W'(first.src);
      ctl.lane0.off = first.place.off;
      if (first.place.ends_seg0) begin
        ctl.eop[0] = 1'b1;
        ctl.eop_dw[0] = first.place.eop_dw;
        ctl.nullify[0] = first_null;
      end else if (first.place.ends) begin
        ctl.eop[1] = 1'b1;
        ctl.eop_dw[1] = first.place.eop_dw;
        ctl.nullify[1] = first_null;
      end
      ctl.carry_load = !first.place.ends;
    end

    if (abt_lane[0]) begin
      ctl.sop[0] = 1'b1;
      ctl.lane0.used = 1'b1;
      ctl.lane0.sop = 1'b1;
      ctl.lane0.hdr_src = HDR_ABT0;
      ctl.eop[0] = 1'b1;
      ctl.eop_dw[0] = 3'd2;
    end

    if (abt_lane[1]) begin
      ctl.sop[1] = 1'b1;
      ctl.seg1_lane1 = 1'b1;
      ctl.lane1.used = 1'b1;
      ctl.lane1.sop = 1'b1;
      ctl.lane1.hdr_src = HDR_ABT1;
      ctl.eop[1] = 1'b1;
      ctl.eop_dw[1] = 3'd2;
    end

    if (second.go) begin
      ctl.sop[1] = 1'b1;
      ctl.seg1_lane1 = 1'b1;
      ctl.lane1.used = 1'b1;
      ctl.lane1.sop = 1'b1;
      ctl.lane1.hdr_4dw = second.hdr_4dw;
      ctl.lane1.hdr_src = HDR_SRC_W'(second.src);
      ctl.lane1.off = second.place.off;
      if (second.place.ends) begin
        ctl.eop[1] = 1'b1;
        ctl.eop_dw[1] = second.place.eop_dw;
        ctl.nullify[1] = second_null;
      end else begin
        ctl.carry_load  = 1'b1;
        ctl.carry_lane1 = 1'b1;
      end
    end
  end

  // Beat register
  logic beat_go;

  assign beat_go = abort_go || cont_go || first.go || drop_go || abt_lane[0];

  // Every head's header is encoded and registered with the beat, and the
  // packer picks the lane's own. That keeps the wide header select off the
  // decision. The packer reads the stage only with a beat, so the header and
  // control flops load in every cycle and the decision enables none of them.
  always_ff @(posedge clk) begin
    for (int s = 0; s < N_SRC; s++) begin
      beat_pack_hdr_s2[s] <= hdr_encode(head_beat_cand[s].hdr);
    end
    beat_pack_hdr_s2[HDR_ABT0] <= {32'd0, abt_beat_hdr[0]};
    beat_pack_hdr_s2[HDR_ABT1] <= {32'd0, abt_beat_hdr[1]};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_pack_valid_s2 <= 1'b0;
    end else begin
      beat_pack_valid_s2 <= beat_go;
    end
  end

  always_ff @(posedge clk) begin
    beat_pack_ctl_s2 <= ctl;
  end

  // Rows of lane 0: the open TLP's next row, or a new TLP's first one or two
  always_ff @(posedge clk) begin
    if (cont_go && cont.need) begin
      beat_pack_new0_s2 <= open_row;
    end else if (first.go) begin
      if (first.place.two_rows) begin
        beat_pack_carry0_s2 <= first_row_pair[0];
        beat_pack_new0_s2   <= first_row_pair[1];
      end else begin
        beat_pack_new0_s2 <= first_row_pair[0];
      end
    end
  end

  // Rows of lane 1, after any row that lane 0 took from the same source
  always_ff @(posedge clk) begin
    if (second.go) begin
      if (second.place.two_rows) begin
        beat_pack_carry1_s2 <= second_row_pair[0];
        beat_pack_new1_s2   <= second_row_pair[1];
      end else begin
        beat_pack_new1_s2 <= second_row_pair[0];
      end
    end
  end

  logic unused_beat;
  assign unused_beat = ^{open_q, first, second, cont};

endmodule
