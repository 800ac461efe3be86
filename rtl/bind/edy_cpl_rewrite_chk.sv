// Assertions of the completion rewriter
// verilator lint_off UNUSEDSIGNAL
module edy_cpl_rewrite_chk
  import edy_pkg::*;
  import edy_np_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input rw_wr_t    trk_rw_wr,
    input logic      trk_rw_cmd_valid,
    input rw_cmd_t   trk_rw_cmd,
    input logic      rw_trk_cmd_ready,
    input cfg_side_t cfg_rw_req,

    input logic                         rw_tx_cpl_valid,
    input cpl_out_t                     rw_tx_cpl,
    input logic                         tx_rw_cpl_ready,
    input logic     [ROWS_PER_SLOT-1:0] rw_tx_row_valid,
    input logic     [ROWS_PER_SLOT-1:0] tx_rw_row_pop,
    input logic     [              1:0] rw_tx_abort_valid,
    input cpl_out_t [              1:0] rw_tx_abort,
    input logic                         tx_rw_abort_ready,

    // Internals
    input logic                       hdr_push,
    input logic                       hdr_full,
    input cpl_out_t                   hdr_wdata,
    input logic                       row_read,
    input logic                       read_engine,
    input logic     [            1:0] read_bank,
    input logic     [            3:0] bank_write,
    input logic                       read_valid_q,
    input logic                       read_to_engine,
    input logic     [$clog2(8+1)-1:0] row_count,
    input logic     [$clog2(4+1)-1:0] hdr_count,
    input logic                       row_push,
    input logic     [$clog2(8+1)-1:0] row_trim,
    input logic     [     OWED_W-1:0] rows_owed,
    input logic                       piece_valid,
    input logic                       rw_err_flush_done,

    // Command and engine buffers, and the end of each forwarded piece's rows
    input logic       [1:0] cmd_buf_valid,
    input logic             cmd_push,
    input logic             cmd_accept,
    input logic       [1:0] engine_buf_valid,
    input logic             engine_push,
    input logic             engine_load,
    input logic             engine_end,
    input logic [$clog2(ENGINE_END_RUN+1)-1:0] engine_run,
    input logic             rw_atm_cpl_ready,
    input logic             err_rw_req_down,
    input logic             piece_rows_end,
    input logic [TAG_W-1:0] piece_slot,
    input logic             rw_trk_rows_read,
    input logic             abort_ready,
    input logic       [1:0] abort_buf_valid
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

  // Buffers toward the tracker and the engine: the readies are their room, and a push
  // never meets two full entries
  a_cmd_ready_room :
  assert property (@(posedge clk) disable iff (!armed) rw_trk_cmd_ready == !cmd_buf_valid[1]);
  a_cmd_no_gap :
  assert property (@(posedge clk) disable iff (!armed) cmd_buf_valid != 2'b10);
  a_cmd_take_valid :
  assert property (@(posedge clk) disable iff (!armed) cmd_accept |-> cmd_buf_valid[0]);
  a_engine_ready_room :
  assert property (@(posedge clk) disable iff (!armed) rw_atm_cpl_ready == !engine_buf_valid[1]);
  a_engine_no_gap :
  assert property (@(posedge clk) disable iff (!armed) engine_buf_valid != 2'b10);
  a_engine_down_drop :
  assert property (@(posedge clk) disable iff (!armed)
      err_rw_req_down |-> !engine_load && !engine_push);

  // Engine loads while a tracker command waits
  int unsigned engine_passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_passed_q <= 0;
    end else if (!cmd_buf_valid[0] || cmd_accept) begin
      engine_passed_q <= 0;
    end else if (engine_load) begin
      engine_passed_q <= engine_passed_q + 1;
    end
  end

  a_engine_run :
  assert property (@(posedge clk) disable iff (!armed) engine_passed_q <= ENGINE_END_RUN);

  // Engine run at its cap
  logic engine_run_full;
  logic cmd_after_engine_run;

  assign engine_run_full = cmd_buf_valid[0] && 32'(engine_run) == ENGINE_END_RUN;
  assign cmd_after_engine_run = cmd_accept && 32'(engine_run) == ENGINE_END_RUN &&
                                engine_buf_valid[0] && engine_end;

  c_engine_run_full :
  cover property (@(posedge clk) disable iff (!armed) engine_run_full);
  c_cmd_after_engine_run :
  cover property (@(posedge clk) disable iff (!armed) cmd_after_engine_run);

  // Hit counts of the two covers above, for the unit testbench to read
  int unsigned engine_run_full_hits_q;
  int unsigned cmd_after_engine_run_hits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_run_full_hits_q      <= 0;
      cmd_after_engine_run_hits_q <= 0;
    end else begin
      if (engine_run_full) engine_run_full_hits_q <= engine_run_full_hits_q + 1;
      if (cmd_after_engine_run) cmd_after_engine_run_hits_q <= cmd_after_engine_run_hits_q + 1;
    end
  end

  a_abort_ready_room :
  assert property (@(posedge clk) disable iff (!armed) abort_ready == !abort_buf_valid[1]);
  a_abort_no_gap :
  assert property (@(posedge clk) disable iff (!armed) abort_buf_valid != 2'b10);

  // Every forwarded piece taken from the tracker has its rows read in the order taken, and
  // the report follows a cycle later, which is what the tracker's list of tags expects
  localparam int unsigned FWD_DEPTH = 8;
  logic [FWD_DEPTH-1:0][TAG_W-1:0] fwd_slot_q;
  logic [2:0] fwd_write_q;
  logic [2:0] fwd_read_q;
  logic [3:0] fwd_count_q;
  logic       rows_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_write_q <= '0;
      fwd_read_q  <= '0;
      fwd_count_q <= '0;
      rows_end_q  <= 1'b0;
    end else begin
      if (trk_rw_cmd_valid && rw_trk_cmd_ready && trk_rw_cmd.action == ACT_FORWARD) begin
        fwd_slot_q[fwd_write_q] <= trk_rw_cmd.slot;
        fwd_write_q <= fwd_write_q + 1'b1;
      end
      if (piece_rows_end) begin
        fwd_read_q <= fwd_read_q + 1'b1;
      end
      fwd_count_q <= fwd_count_q + 4'(trk_rw_cmd_valid && rw_trk_cmd_ready &&
                                      trk_rw_cmd.action == ACT_FORWARD) - 4'(piece_rows_end);
      rows_end_q <= piece_rows_end;
    end
  end

  a_rows_in_order :
  assert property (@(posedge clk) disable iff (!armed)
      piece_rows_end |-> fwd_count_q != '0 && piece_slot == fwd_slot_q[fwd_read_q]);
  a_rows_read_late :
  assert property (@(posedge clk) disable iff (!armed) rw_trk_rows_read == rows_end_q);
  a_forward_depth :
  assert property (@(posedge clk) disable iff (!armed) fwd_count_q <= 4'd3);

  logic [12:0] payload_max;
  assign payload_max = size_code_bytes(cfg_rw_req.max_payload);

  // Handshakes toward the egress
  a_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {rw_tx_cpl_valid, rw_tx_row_valid, rw_trk_cmd_ready}
  ));
  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!armed)
      rw_tx_cpl_valid && !tx_rw_cpl_ready |=> rw_tx_cpl_valid && $stable(
      rw_tx_cpl
  ));
  a_abort_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(rw_tx_abort_valid));
  a_abort_order :
  assert property (@(posedge clk) disable iff (!armed) rw_tx_abort_valid != 2'b10);
  a_abort_hold :
  assert property (@(posedge clk) disable iff (!armed)
      rw_tx_abort_valid != '0 && !tx_rw_abort_ready |=>
      $stable(
      rw_tx_abort_valid
  ) && $stable(
      rw_tx_abort
  ));
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!armed) tx_rw_row_pop != 2'b10);

  // Queues never overrun
  a_hdr_room :
  assert property (@(posedge clk) disable iff (!armed) hdr_push |-> !hdr_full);

  // A row read for the atomic engine goes to the engine and is never pushed, so it may be
  // read while the row queue is full
  a_row_room :
  assert property (@(posedge clk) disable iff (!armed) read_valid_q && !read_to_engine |->
                   row_count < 4'd8 || (tx_rw_row_pop & rw_tx_row_valid) != '0);

  // Rows read ahead of their headers are never shown to the egress, so a trim finds them
  // still in the queue
  a_trim_held :
  assert property (@(posedge clk) disable iff (!armed) row_trim <= row_count);
  a_rows_owed_bound :
  assert property (@(posedge clk) disable iff (!armed) rows_owed <= OWED_W'(OWED_MAX));
  // With no piece and no row on its way, every row owed by a queued header is in the queue
  a_rows_owed :
  assert property (@(posedge clk) disable iff (!armed)
      !piece_valid && !read_valid_q && row_trim == '0 |-> rows_owed == OWED_W'(row_count));

  // One access per bank and cycle, writes first
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!armed)
      row_read && !read_engine |-> !bank_write[read_bank]);

  // Completions toward the requester respect its max payload and RCB
  a_cpl_payload :
  assert property (@(posedge clk) disable iff (!armed)
      hdr_push && hdr_wdata.hdr.fmt[1] |-> 13'({length_dw(
      hdr_wdata.hdr.length
  ), 2'b00}) <= payload_max);
  a_cpl_rcb :
  assert property (@(posedge clk) disable iff (!armed)
      hdr_push && hdr_wdata.hdr.fmt[1] &&
      (hdr_wdata.hdr.byte_count == '0 ||
       13'(hdr_wdata.hdr.byte_count) > 13'({length_dw(
      hdr_wdata.hdr.length
  ), 2'b00}) - 13'(hdr_wdata.hdr.addr[1:0])) |->
      (cfg_rw_req.rcb_128 ? (5'(hdr_wdata.hdr.addr[6:2] + 5'(length_dw(
      hdr_wdata.hdr.length
  ))) == '0) : (4'(hdr_wdata.hdr.addr[5:2] + 4'(length_dw(
      hdr_wdata.hdr.length
  ))) == '0)));
  a_status_no_data :
  assert property (@(posedge clk) disable iff (!armed)
      hdr_push && hdr_wdata.hdr.cpl_status != CPL_SC |-> !hdr_wdata.hdr.fmt[1] &&
      hdr_wdata.hdr.length == '0);

  // Flush toward a requester that went down. Once reported it holds for as long as the side
  // is down, and nothing is queued for the egress meanwhile.
  a_flush_empty :
  assert property (@(posedge clk) disable iff (!armed)
      rw_err_flush_done && err_rw_req_down |-> hdr_count == '0 && !rw_tx_cpl_valid && !hdr_push &&
      row_count == '0 && rw_tx_row_valid == '0 && !row_push && rw_tx_abort_valid == '0);
  a_flush_holds :
  assert property (@(posedge clk) disable iff (!armed)
      rw_err_flush_done && err_rw_req_down |=> rw_err_flush_done);
  a_flush_only_down :
  assert property (@(posedge clk) disable iff (!armed) rw_err_flush_done |-> $past(
      err_rw_req_down
  ));

  c_flush_done :
  cover property (@(posedge clk) disable iff (!armed) $rose(rw_err_flush_done));
  c_split_cpl :
  cover property (@(posedge clk) disable iff (!armed)
      hdr_push && hdr_wdata.hdr.fmt[1] &&
      hdr_wdata.hdr.byte_count != 12'(hdr_wdata.hdr.length * 4));
  c_abort :
  cover property (@(posedge clk) disable iff (!armed) hdr_push && hdr_wdata.no_stamp);

endmodule

bind edy_cpl_rewrite edy_cpl_rewrite_chk u_edy_cpl_rewrite_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .trk_rw_wr        (trk_rw_wr),
    .trk_rw_cmd_valid (trk_rw_cmd_valid),
    .trk_rw_cmd       (trk_rw_cmd),
    .rw_trk_cmd_ready (rw_trk_cmd_ready),
    .cfg_rw_req       (cfg_rw_req),
    .rw_tx_cpl_valid  (rw_tx_cpl_valid),
    .rw_tx_cpl        (rw_tx_cpl),
    .tx_rw_cpl_ready  (tx_rw_cpl_ready),
    .rw_tx_row_valid  (rw_tx_row_valid),
    .tx_rw_row_pop    (tx_rw_row_pop),
    .rw_tx_abort_valid(rw_tx_abort_valid),
    .rw_tx_abort      (rw_tx_abort),
    .tx_rw_abort_ready(tx_rw_abort_ready),
    .hdr_push         (hdr_push),
    .hdr_full         (hdr_full),
    .hdr_wdata        (hdr_wdata),
    .row_read         (row_read),
    .read_engine      (piece_engine_q),
    .read_bank        (read_bank),
    .bank_write       (bank_write),
    .read_valid_q     (read_valid_q),
    .read_to_engine   (u_rows.read_to_engine_q),
    .row_count        (row_count),
    .hdr_count        (hdr_count),
    .row_push         (u_rows.u_row_fifo.fifo_push),
    .row_trim         (row_trim_q),
    .rows_owed        (u_rows.owed_q),
    .piece_valid      (piece_valid_q),
    .rw_err_flush_done(rw_err_flush_done),
    .cmd_buf_valid    (u_cmd_buf.valid_q),
    .cmd_push         (cmd_push),
    .cmd_accept       (cmd_accept),
    .engine_buf_valid (u_engine_buf.valid_q),
    .engine_push      (engine_push),
    .engine_load      (engine_load),
    .engine_end       (engine_end),
    .engine_run       (engine_run_q),
    .rw_atm_cpl_ready (rw_atm_cpl_ready),
    .err_rw_req_down  (err_rw_req_down),
    .piece_rows_end   (piece_valid_q && piece_done && piece_q.action == ACT_FORWARD &&
                       !piece_engine_q),
    .piece_slot       (piece_q.slot),
    .rw_trk_rows_read (rw_trk_rows_read),
    .abort_ready      (rw_trk_abort_ready),
    .abort_buf_valid  (u_abort.u_buf.valid_q)
);
// verilator lint_on UNUSEDSIGNAL
