// Steering stage of the ordering queues. It follows the TLP that stays open
// across beats, sorts every slot by class and destination, decides which rows
// are written and which row ends the TLP, and picks AtomicOp operands out of the
// rows. Its decisions are registered per slot, so the queues act a cycle later.
module edy_oq_steer
  import edy_pkg::*;
  import edy_oq_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  xl_slot_t   [N_SLOT-1:0] xl_oq_slot,
    output slot_step_t [N_SLOT-1:0] steer_step,
    output logic                    steer_local_discard,
    output logic       [       1:0] steer_cross_starts,
    output logic                    steer_cross_open,
    output logic       [       1:0] steer_drop_posted_hdr,
    output logic       [       9:0] steer_drop_posted_data,
    output logic       [       1:0] steer_drop_np_hdr,
    output logic       [       9:0] steer_drop_np_data
);

  typedef enum logic [2:0] {
    TARGET_NONE,
    TARGET_CROSS_POST,
    TARGET_LOCAL_POST,
    TARGET_CROSS_NP,
    TARGET_LOCAL_NP,
    TARGET_DROP
  } target_e;

  // Progress of the TLP in a slot
  typedef struct packed {
    target_e           target;
    logic              class_posted;
    logic              class_np;
    logic [8:0]        credits;
    logic [ROWS_W-1:0] cap;
    logic [ROWS_W-1:0] rows_seen;
    logic [ROWS_W-1:0] rows_pushed;
    logic              held;
    logic [255:0]      operand;
  } tlp_ctx_t;

  function automatic logic fmt_has_data(input logic [2:1] fmt);
    return fmt[1] && !fmt[2];
  endfunction

  // Memory writes and messages are posted
  function automatic logic type_is_posted(input logic [2:1] fmt, input logic [4:0] typ);
    return (typ == TYPE_MEM && fmt_has_data(fmt)) || (typ[4:3] == 2'b10);
  endfunction

  function automatic logic type_is_cpl(input logic [4:0] typ);
    return (typ == TYPE_CPL) || (typ == TYPE_CPL_LOCK);
  endfunction

  // Rows of an address-aligned payload
  function automatic logic [ROWS_W-1:0] rows_expected(input logic [5:0] start,
                                                      input logic [9:0] length);
    return ROWS_W'((13'(start) + {length_dw(length), 2'b00} + 13'd63) >> 6);
  endfunction

  function automatic tlp_ctx_t ctx_start(input logic [2:1] fmt, input logic [4:0] typ,
                                         input logic [9:0] length, input logic [5:0] start,
                                         input dest_e dest);
    tlp_ctx_t fresh;
    logic     posted;
    logic     cpl;
    logic     data;
    posted = type_is_posted(fmt, typ);
    cpl = type_is_cpl(typ);
    data = fmt_has_data(fmt);
    fresh = '0;
    fresh.class_posted = posted;
    fresh.class_np = !posted && !cpl;
    fresh.credits = data ? data_credits(length_dw(length)) : '0;
    fresh.cap = rows_expected(start, length);
    if (cpl) begin
      fresh.target = TARGET_NONE;
    end else if (posted) begin
      if (!data) begin
        fresh.target = TARGET_DROP;
      end else if (dest == DEST_CROSS) begin
        fresh.target = TARGET_CROSS_POST;
      end else if (dest == DEST_REG || dest == DEST_SYNC) begin
        fresh.target = TARGET_LOCAL_POST;
      end else begin
        fresh.target = TARGET_DROP;
      end
    end else begin
      if (dest == DEST_CROSS) begin
        fresh.target = TARGET_CROSS_NP;
      end else if (dest == DEST_REG || dest == DEST_SYNC || dest == DEST_REJECT) begin
        fresh.target = TARGET_LOCAL_NP;
      end else begin
        fresh.target = TARGET_DROP;
      end
    end
    return fresh;
  endfunction

  // Operand bytes that a row of the payload holds, in TLP byte order
  function automatic logic [255:0] operand_piece(input row_t row, input logic [ROWS_W-1:0] index,
                                                 input logic [3:0] start_dw);
    logic [2*ROW_W-1:0] window;
    if (index == '0) begin
      window = {{ROW_W{1'b0}}, row};
    end else if (index == ROWS_W'(1)) begin
      window = {row, {ROW_W{1'b0}}};
    end else begin
      window = '0;
    end
    return window[32*start_dw+:256];
  endfunction

  // Open TLP, continued by slot 0 of later cycles
  logic                                                   open_valid_q;
  tlp_ctx_t                                               open_ctx_q;
  tlp_info_t                                              open_info_q;
  row_t                                                   held_row_q;

  logic       [N_SLOT-1:0]                                active;
  tlp_ctx_t   [N_SLOT-1:0]                                ctx;
  tlp_info_t  [N_SLOT-1:0]                                info;
  logic       [N_SLOT-1:0]                                slot_eop;
  logic       [N_SLOT-1:0]                                slot_bad;
  logic       [N_SLOT-1:0][ROWS_PER_SLOT-1:0]             row_in;
  logic       [N_SLOT-1:0][ROWS_PER_SLOT-1:0][ROWS_W-1:0] row_index;
  logic       [N_SLOT-1:0][ROWS_PER_SLOT-1:0]             row_keep;
  logic       [N_SLOT-1:0][ROWS_PER_SLOT-1:0]             row_normal;
  logic       [N_SLOT-1:0][ROWS_PER_SLOT-1:0]             row_hold;
  logic       [N_SLOT-1:0]                                row_extra;
  logic       [N_SLOT-1:0]                                local_bad_end;
  logic       [N_SLOT-1:0][            255:0]             operand;
  tlp_ctx_t   [N_SLOT-1:0]                                ctx_next;
  row_t       [N_SLOT-1:0]                                hold_row;
  slot_step_t [N_SLOT-1:0]                                step;
  logic       [N_SLOT-1:0]                                drop_posted;
  logic       [N_SLOT-1:0]                                drop_np;

  // Slot contexts
  always_comb begin
    for (int s = 0; s < N_SLOT; s++) begin
      if (xl_oq_slot[s].hdr_valid) begin
        active[s] = 1'b1;
        ctx[s] = ctx_start(
          xl_oq_slot[s].info.hdr.fmt[2:1],
          xl_oq_slot[s].info.hdr.typ,
          xl_oq_slot[s].info.hdr.length,
          xl_oq_slot[s].info.hdr.addr[5:0],
          xl_oq_slot[s].dest
        );
        info[s] = '{
            info: xl_oq_slot[s].info,
            dest: xl_oq_slot[s].dest,
            rej_status: xl_oq_slot[s].rej_status,
            win: xl_oq_slot[s].win,
            lut_hit: xl_oq_slot[s].lut_hit,
            lut_idx: xl_oq_slot[s].lut_idx,
            fabric_only: xl_oq_slot[s].fabric_only
        };
      end else begin
        active[s] = (s == 0) && open_valid_q &&
            (xl_oq_slot[s].row_valid != '0 || xl_oq_slot[s].eop);
        ctx[s] = (s == 0) ? open_ctx_q : '0;
        info[s] = open_info_q;
      end
      slot_eop[s] = active[s] && xl_oq_slot[s].eop;
      slot_bad[s] = xl_oq_slot[s].eop_bad;
    end
  end

  // Row decisions: a row at the cap waits for the end, rows past it are dropped
  always_comb begin
    for (int s = 0; s < N_SLOT; s++) begin
      logic posted_target;
      posted_target = (ctx[s].target == TARGET_CROSS_POST) || (ctx[s].target == TARGET_LOCAL_POST);
      local_bad_end[s] = (ctx[s].target == TARGET_LOCAL_POST) && slot_eop[s] && slot_bad[s];
      for (int i = 0; i < ROWS_PER_SLOT; i++) begin
        row_in[s][i] = active[s] && xl_oq_slot[s].row_valid[i];
        row_index[s][i] = ctx[s].rows_seen + ROWS_W'(i);
        row_keep[s][i] = posted_target && row_in[s][i] && (row_index[s][i] < ctx[s].cap);
        row_normal[s][i] = row_keep[s][i] && !local_bad_end[s] &&
            ((row_index[s][i] + 1'b1 < ctx[s].cap) || slot_eop[s]);
        row_hold[s][i] = row_keep[s][i] && (row_index[s][i] + 1'b1 == ctx[s].cap) && !slot_eop[s];
      end

      // An end without a written row writes the held row or a filler
      row_extra[s] = posted_target && slot_eop[s] && !local_bad_end[s] && !row_normal[s][0];
      hold_row[s]  = row_hold[s][1] ? xl_oq_slot[s].row[1] : xl_oq_slot[s].row[0];

      operand[s]   = ctx[s].operand;
      for (int i = 0; i < ROWS_PER_SLOT; i++) begin
        if (row_in[s][i]) begin
          operand[s] |=
              operand_piece(xl_oq_slot[s].row[i], row_index[s][i], info[s].info.hdr.addr[5:2]);
        end
      end
    end
  end

  // Queue actions per slot
  always_comb begin
    for (int s = 0; s < N_SLOT; s++) begin
      target_e target;
      logic    good_end;
      target = ctx[s].target;
      good_end = slot_eop[s] && !slot_bad[s];

      step[s] = '0;
      step[s].row_push[0] = row_normal[s][0] || row_extra[s];
      step[s].row_push[1] = row_normal[s][1];
      step[s].row_last[1] = slot_eop[s] && row_normal[s][1];
      step[s].row_last[0] = slot_eop[s] && step[s].row_push[0] && !row_normal[s][1];
      step[s].row[0] = (row_extra[s] && ctx[s].held) ? held_row_q : xl_oq_slot[s].row[0];
      step[s].row[1] = xl_oq_slot[s].row[1];
      step[s].cross_rows = (target == TARGET_CROSS_POST);
      step[s].local_rows = (target == TARGET_LOCAL_POST);
      step[s].cross_hdr = xl_oq_slot[s].hdr_valid && (target == TARGET_CROSS_POST);
      step[s].cross_end = slot_eop[s] && (target == TARGET_CROSS_POST);
      step[s].local_hdr = good_end && (target == TARGET_LOCAL_POST);
      step[s].local_end = step[s].local_hdr;
      step[s].end_bad = slot_bad[s];
      step[s].credits = ctx[s].credits;
      step[s].local_publish = step[s].local_hdr ?
          ctx[s].rows_pushed + ROWS_W'(step[s].row_push[0]) + ROWS_W'(step[s].row_push[1]) : '0;
      step[s].cross_np = good_end && (target == TARGET_CROSS_NP);
      step[s].local_np = good_end && (target == TARGET_LOCAL_NP);
      step[s].info = info[s];
      step[s].operand = operand[s];

      drop_posted[s] = slot_eop[s] && ctx[s].class_posted &&
          ((target == TARGET_DROP) || local_bad_end[s]);
      drop_np[s] = slot_eop[s] && ctx[s].class_np &&
          ((target == TARGET_DROP) || (slot_bad[s] &&
          (target == TARGET_CROSS_NP || target == TARGET_LOCAL_NP)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steer_step <= '0;
      steer_local_discard <= 1'b0;
    end else begin
      steer_step <= step;
      // Only slot 0 can hold earlier unpublished local rows
      steer_local_discard <= local_bad_end[0];
    end
  end

  // Crossing writes counted as they arrive
  assign steer_cross_starts = {step[1].cross_hdr, step[0].cross_hdr};

  // Credits of TLPs dropped at their end
  always_comb begin
    steer_drop_posted_hdr = '0;
    steer_drop_posted_data = '0;
    steer_drop_np_hdr = '0;
    steer_drop_np_data = '0;
    for (int s = 0; s < N_SLOT; s++) begin
      if (drop_posted[s]) begin
        steer_drop_posted_hdr += 2'd1;
        steer_drop_posted_data += 10'(ctx[s].credits);
      end
      if (drop_np[s]) begin
        steer_drop_np_hdr += 2'd1;
        steer_drop_np_data += 10'(ctx[s].credits);
      end
    end
  end

  // Context after this cycle
  always_comb begin
    for (int s = 0; s < N_SLOT; s++) begin
      logic [ROWS_W:0] seen;
      seen = {1'b0, ctx[s].rows_seen} + (ROWS_W + 1)'(row_in[s][0]) + (ROWS_W + 1)'(row_in[s][1]);
      ctx_next[s] = ctx[s];
      ctx_next[s].rows_seen = (seen > {1'b0, ctx[s].cap}) ? ctx[s].cap : ROWS_W'(seen);
      ctx_next[s].rows_pushed = ctx[s].rows_pushed + ROWS_W'(step[s].row_push[0]) +
          ROWS_W'(step[s].row_push[1]);
      ctx_next[s].held = ctx[s].held || (row_hold[s] != '0);
      ctx_next[s].operand = operand[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid_q <= 1'b0;
      open_ctx_q   <= '0;
    end else if (active[1] && !slot_eop[1]) begin
      open_valid_q <= 1'b1;
      open_ctx_q   <= ctx_next[1];
    end else if (active[0] && !slot_eop[0] && !active[1]) begin
      open_valid_q <= 1'b1;
      open_ctx_q   <= ctx_next[0];
    end else if (slot_eop[0] || slot_eop[1]) begin
      open_valid_q <= 1'b0;
      open_ctx_q   <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (xl_oq_slot[1].hdr_valid) begin
      open_info_q <= info[1];
    end else if (xl_oq_slot[0].hdr_valid) begin
      open_info_q <= info[0];
    end
    if (row_hold[1] != '0) begin
      held_row_q <= hold_row[1];
    end else if (row_hold[0] != '0) begin
      held_row_q <= hold_row[0];
    end
  end

  assign steer_cross_open = open_valid_q && (open_ctx_q.target == TARGET_CROSS_POST);

endmodule
