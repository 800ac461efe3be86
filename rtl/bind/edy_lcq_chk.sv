// Assertions of the local completion queue
// verilator lint_off SYNCASYNCNET
// verilator lint_off UNUSEDSIGNAL
module edy_lcq_chk
  import edy_pkg::*;
#(
    parameter int unsigned ROW_DEPTH = 8
) (
    input logic           clk,
    input logic           rst_n,
    input logic           oq_lcq_np_valid,
    input np_req_t        oq_lcq_np,
    input logic     [1:0] oq_lcq_np_enq,
    input logic           err_lcq_down,
    input logic           lcq_oq_np_ready,
    input logic           regs_lcq_rd_valid,
    input logic           lcq_regs_rd_valid,
    input logic           lcq_sync_valid,
    input logic           sync_lcq_ready,
    input logic           sync_lcq_rd_valid,
    input logic           lcq_tx_cpl_valid,
    input cpl_out_t       lcq_tx_cpl,
    input logic           tx_lcq_cpl_ready,
    input logic     [1:0] lcq_tx_row_valid,
    input logic     [1:0] tx_lcq_row_pop,
    input logic     [3:0] rows_held_q,
    input logic     [3:0] row_count,
    input logic           np_valid_q,
    input logic           cmd_empty,
    input logic           hdr_empty,
    input cpl_out_t       hdr_head,
    input logic           hdr_drop,
    input logic     [6:0] owed_rows_q,
    input logic     [6:0] drop_rows_q,
    input logic           tx_lcq_idle,
    input logic           lcq_err_flush_done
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

  localparam int unsigned COUNT_W = 5;

  logic [COUNT_W-1:0] regs_open;
  logic [COUNT_W-1:0] sync_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_open <= '0;
      sync_open <= '0;
    end else begin
      regs_open <= regs_open + COUNT_W'(lcq_regs_rd_valid) - COUNT_W'(regs_lcq_rd_valid);
      sync_open <= sync_open + COUNT_W'(lcq_sync_valid && sync_lcq_ready) - COUNT_W'(sync_lcq_rd_valid);
    end
  end

  // Sources answer only what was asked, one at a time
  a_regs_answer_owed :
  assert property (@(posedge clk) disable iff (!armed) regs_lcq_rd_valid |-> regs_open != '0);
  a_sync_answer_owed :
  assert property (@(posedge clk) disable iff (!armed) sync_lcq_rd_valid |-> sync_open != '0);
  a_sync_offer_taken :
  assert property (@(posedge clk) disable iff (!armed) lcq_sync_valid |-> sync_lcq_ready);
  a_one_source :
  assert property (@(posedge clk) disable iff (!armed) !((regs_open != '0) && (sync_open != '0)));

  // Reservation: every row in flight or queued was reserved, and the row
  // queue never holds more than its depth
  a_reservation_bound :
  assert property (@(posedge clk) disable iff (!armed) rows_held_q <= 4'(ROW_DEPTH));
  a_reservation_covers :
  assert property (@(posedge clk) disable iff (!armed)
    32'(row_count) + 32'(regs_open) + 32'(sync_open) <= 32'(rows_held_q));
  a_no_overrun :
  assert property (@(posedge clk) disable iff (!armed)
    (regs_lcq_rd_valid || sync_lcq_rd_valid) |-> row_count < 4'(ROW_DEPTH) ||
      (tx_lcq_row_pop & lcq_tx_row_valid) != '0);

  // Egress handshakes
  // A completion on offer is withdrawn only when its side goes down
  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!armed)
    lcq_tx_cpl_valid && !tx_lcq_cpl_ready |=> err_lcq_down || (lcq_tx_cpl_valid && $stable(
      lcq_tx_cpl
  )));
  a_rows_in_order :
  assert property (@(posedge clk) disable iff (!armed) lcq_tx_row_valid[1] |-> lcq_tx_row_valid[0]);
  // The row pop is a ready, so it may stand over a row that is not shown
  a_pop_pairs :
  assert property (@(posedge clk) disable iff (!armed) tx_lcq_row_pop[1] |-> tx_lcq_row_pop[0]);
  // Only the rise that ends a reset counts, because rst_n may start high from a random state
  a_input_refused_in_reset_exit :
  assert property (@(posedge clk) disable iff (!reset_seen_q) $rose(rst_n) |-> !lcq_oq_np_ready);

  // Only successful completions carry data and a stamp
  a_cpl_stamp :
  assert property (@(posedge clk) disable iff (!armed)
    lcq_tx_cpl_valid |-> lcq_tx_cpl.no_stamp == (lcq_tx_cpl.hdr.cpl_status != CPL_SC));
  a_cpl_data :
  assert property (@(posedge clk) disable iff (!armed)
    lcq_tx_cpl_valid |-> lcq_tx_cpl.hdr.fmt[1] == (lcq_tx_cpl.hdr.cpl_status == CPL_SC));

  // Every accepted request ends exactly once, in order: its last completion
  // is handed to the egress, or dropped as an orphan. We keep our own marks,
  // one flop per open request, set in every down cycle, and the requests
  // still in the ordering queue are counted from its enqueue flags.
  localparam int unsigned SB_DEPTH = 16;
  localparam int unsigned SB_PTR_W = $clog2(SB_DEPTH);
  localparam int unsigned QUEUED_W = 8;

  typedef struct packed {
    logic [15:0]      req_id;
    logic [TAG_W-1:0] tag;
  } sb_id_t;

  sb_id_t                sb_id    [SB_DEPTH];
  logic   [SB_DEPTH-1:0] sb_old_q;
  logic   [SB_PTR_W-1:0] sb_write_q;
  logic   [SB_PTR_W-1:0] sb_read_q;
  logic   [  SB_PTR_W:0] sb_count_q;
  logic   [QUEUED_W-1:0] queued_q;
  logic   [QUEUED_W-1:0] queued_next;
  logic   [QUEUED_W-1:0] queued_old_q;
  logic                  take;
  logic                  take_old;
  logic                  give;
  logic                  ends;
  logic                  head_last;
  logic   [        12:0] head_bytes;

  assign take = oq_lcq_np_valid && lcq_oq_np_ready;
  assign queued_next = queued_q + QUEUED_W'(oq_lcq_np_enq[0]) + QUEUED_W'(oq_lcq_np_enq[1])
      - QUEUED_W'(take);
  assign take_old = err_lcq_down || (queued_old_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q     <= '0;
      queued_old_q <= '0;
    end else begin
      queued_q <= queued_next;
      if (err_lcq_down) queued_old_q <= queued_next;
      else if (take && queued_old_q != '0) queued_old_q <= queued_old_q - 1'b1;
    end
  end

  // The last completion of a request covers the rest of its byte count
  assign head_bytes = (hdr_head.hdr.byte_count == '0) ? 13'd4096 : 13'(hdr_head.hdr.byte_count);
  assign head_last = !hdr_head.hdr.fmt[1] ||
      (head_bytes + 13'(hdr_head.hdr.addr[1:0]) <= {length_dw(hdr_head.hdr.length), 2'b00});
  assign give = lcq_tx_cpl_valid && tx_lcq_cpl_ready;
  assign ends = (give || hdr_drop) && head_last;

  always_ff @(posedge clk) begin
    if (take) sb_id[sb_write_q] <= '{req_id: oq_lcq_np.hdr.req_id, tag: oq_lcq_np.hdr.tag};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_old_q   <= '0;
      sb_write_q <= '0;
      sb_read_q  <= '0;
      sb_count_q <= '0;
    end else begin
      if (take) sb_old_q[sb_write_q] <= take_old;
      if (err_lcq_down) sb_old_q <= '1;
      sb_write_q <= sb_write_q + SB_PTR_W'(take);
      sb_read_q  <= sb_read_q + SB_PTR_W'(ends);
      sb_count_q <= sb_count_q + (SB_PTR_W + 1)'(take) - (SB_PTR_W + 1)'(ends);
    end
  end

  a_take_enqueued :
  assert property (@(posedge clk) disable iff (!armed)
    take |-> (queued_q != '0) || (oq_lcq_np_enq != '0));
  a_open_bound :
  assert property (@(posedge clk) disable iff (!armed) sb_count_q < (SB_PTR_W + 1)'(SB_DEPTH));
  a_end_owned :
  assert property (@(posedge clk) disable iff (!armed) (give || hdr_drop) |-> sb_count_q != '0);
  a_end_oldest :
  assert property (@(posedge clk) disable iff (!armed)
    (give || hdr_drop) |-> sb_id[sb_read_q].req_id == hdr_head.hdr.req_id
        && sb_id[sb_read_q].tag == hdr_head.hdr.tag);
  a_old_never_given :
  assert property (@(posedge clk) disable iff (!armed) give |-> !sb_old_q[sb_read_q] && !err_lcq_down);
  a_new_never_dropped :
  assert property (@(posedge clk) disable iff (!armed)
    hdr_drop |-> sb_old_q[sb_read_q] || err_lcq_down);
  a_idle_all_ended :
  assert property (@(posedge clk) disable iff (!armed)
    (!np_valid_q && cmd_empty && hdr_empty) |-> sb_count_q == '0);

  // Dropped rows leave before the egress sees another row. A header given
  // after a drop has its rows behind the dropped ones, so only the drop waits.
  a_drop_after_owed :
  assert property (@(posedge clk) disable iff (!armed) hdr_drop |-> owed_rows_q == '0);
  a_drop_rows_hidden :
  assert property (@(posedge clk) disable iff (!armed) drop_rows_q != '0 |-> lcq_tx_row_valid == '0);
  a_nothing_given_down :
  assert property (@(posedge clk) disable iff (!armed) err_lcq_down |-> !lcq_tx_cpl_valid);

  // The egress is shown only rows it is owed, and the flush is reported
  // only after the egress said it holds nothing of ours and was given nothing
  a_rows_owed :
  assert property (@(posedge clk) disable iff (!armed)
    lcq_tx_row_valid[0] |-> (owed_rows_q != '0) || (lcq_tx_cpl_valid && tx_lcq_cpl_ready));
  a_flush_after_idle :
  assert property (@(posedge clk) disable iff (!armed)
    lcq_err_flush_done |-> $past(tx_lcq_idle) && ($past(owed_rows_q) == '0) &&
      !$past(lcq_tx_cpl_valid && tx_lcq_cpl_ready));

  c_drop :
  cover property (@(posedge clk) disable iff (!armed) hdr_drop && hdr_head.hdr.fmt[1]);
  c_drop_up :
  cover property (@(posedge clk) disable iff (!armed) hdr_drop && !err_lcq_down);
  c_take_old_up :
  cover property (@(posedge clk) disable iff (!armed) take && take_old && !err_lcq_down);
  c_take :
  cover property (@(posedge clk) disable iff (!armed) oq_lcq_np_valid && lcq_oq_np_ready);
  c_rows_full :
  cover property (@(posedge clk) disable iff (!armed) rows_held_q == 4'(ROW_DEPTH));
  c_two_pops :
  cover property (@(posedge clk) disable iff (!armed) (tx_lcq_row_pop & lcq_tx_row_valid) == 2'b11);

endmodule

bind edy_lcq edy_lcq_chk #(
    .ROW_DEPTH(ROW_DEPTH)
) u_edy_lcq_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .oq_lcq_np_valid  (oq_lcq_np_valid),
    .oq_lcq_np        (oq_lcq_np),
    .oq_lcq_np_enq    (oq_lcq_np_enq),
    .err_lcq_down     (err_lcq_down),
    .lcq_oq_np_ready  (lcq_oq_np_ready),
    .regs_lcq_rd_valid(regs_lcq_rd_valid),
    .lcq_regs_rd_valid(lcq_regs_rd_valid),
    .lcq_sync_valid   (lcq_sync_valid),
    .sync_lcq_ready   (sync_lcq_ready),
    .sync_lcq_rd_valid(sync_lcq_rd_valid),
    .lcq_tx_cpl_valid (lcq_tx_cpl_valid),
    .lcq_tx_cpl       (lcq_tx_cpl),
    .tx_lcq_cpl_ready (tx_lcq_cpl_ready),
    .lcq_tx_row_valid (lcq_tx_row_valid),
    .tx_lcq_row_pop   (tx_lcq_row_pop),
    .rows_held_q      (rows_held_q),
    .row_count        (row_count),
    .np_valid_q       (np_valid_q),
    .cmd_empty        (cmd_empty),
    .hdr_empty        (hdr_empty),
    .hdr_head         (hdr_head),
    .hdr_drop         (hdr_drop),
    .owed_rows_q      (owed_rows_q),
    .drop_rows_q      (drop_rows_q),
    .tx_lcq_idle      (tx_lcq_idle),
    .lcq_err_flush_done(lcq_err_flush_done)
);
// verilator lint_on SYNCASYNCNET
// verilator lint_on UNUSEDSIGNAL
