// Reassembly buffer and completion rewriter of one request path.
// Every tag owns a slot of nine 64-byte rows spread over four one-port banks by row
// and tag. Lane 0 of the parser writes at most two consecutive rows per cycle, which
// always fall in two different banks, and lane 1 only ever carries the first five
// payload dwords of a completion, which we keep per tag in two small fragment RAMs
// instead, so writes never collide. The rewriter takes pieces in chain order from the
// tracker, cuts them to the requester's max payload on RCB boundaries and rebuilds
// the requester's completion headers. Aborts of reads that sent nothing yet take a
// separate header-only path, two per cycle. The read data of an emulated atomic goes to
// the atomic engine instead, and the engine's completions come back in through here.
module edy_cpl_rewrite
  import edy_pkg::*;
  import edy_np_pkg::*;
#(
    parameter int unsigned N_TAG = N_TAG_DEF
) (
    input logic clk,
    input logic rst_n,

    input xl_slot_t [N_SLOT-1:0] xl_rw_slot,
    input rw_wr_t                trk_rw_wr,

    input  logic    trk_rw_cmd_valid,
    input  rw_cmd_t trk_rw_cmd,
    output logic    rw_trk_cmd_ready,
    output logic    rw_trk_rows_read,

    input  logic      [1:0] trk_rw_abort_valid,
    input  rw_abort_t [1:0] trk_rw_abort,
    output logic            rw_trk_abort_ready,

    // Atomic engine: read data out, completions in
    output logic      rw_atm_data_valid,
    output atm_data_t rw_atm_data,
    input  logic      atm_rw_cpl_valid,
    input  atm_cpl_t  atm_rw_cpl,
    output logic      rw_atm_cpl_ready,
    input  logic      err_rw_req_down,

    // The requester side's bdf, max payload and RCB are used
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_side_t cfg_rw_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input seq_t      oqy_rw_seq_count,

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

  localparam int unsigned N_BANK = 4;
  localparam int unsigned SLOT_TOTAL = N_TAG * SLOT_ROWS;
  localparam int unsigned BANK_DEPTH = SLOT_TOTAL / N_BANK;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned GLOBAL_W = $clog2(SLOT_TOTAL);
  localparam int unsigned TAG_IDX_W = $clog2(N_TAG);
  localparam int unsigned HDR_DEPTH = 4;
  localparam int unsigned ROW_DEPTH = 8;
  localparam int unsigned ROW_COUNT_W = $clog2(ROW_DEPTH + 1);
  localparam int unsigned ENGINE_RUN_W = $clog2(ENGINE_END_RUN + 1);

  // Global row index of a slot row, nine rows per tag
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [GLOBAL_W-1:0] global_row(input logic [TAG_W-1:0] slot,
                                                     input logic [SLOT_ROW_W-1:0] row);
    logic [TAG_IDX_W-1:0] tag;
    tag = TAG_IDX_W'(slot);
    return GLOBAL_W'({tag, 3'b000}) + GLOBAL_W'(tag) + GLOBAL_W'(row);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Row capture and buffer writes

  // Rows wait two cycles, while the tracker registers the slot and checks it
  row_t [ROWS_PER_SLOT-1:0] lane0_row_s1;
  row_t [ROWS_PER_SLOT-1:0] lane1_row_s1;
  row_t [ROWS_PER_SLOT-1:0] lane0_row_q;
  row_t [ROWS_PER_SLOT-1:0] lane1_row_q;
  logic [       N_SLOT-1:0] lane_rows_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_rows_s1 <= '0;
    end else begin
      lane_rows_s1 <= {xl_rw_slot[1].row_valid != '0, xl_rw_slot[0].row_valid != '0};
    end
  end

  always_ff @(posedge clk) begin
    if (xl_rw_slot[0].row_valid != '0) begin
      lane0_row_s1 <= xl_rw_slot[0].row;
    end
    if (xl_rw_slot[1].row_valid != '0) begin
      lane1_row_s1 <= xl_rw_slot[1].row;
    end
    if (lane_rows_s1[0]) begin
      lane0_row_q <= lane0_row_s1;
    end
    if (lane_rows_s1[1]) begin
      lane1_row_q <= lane1_row_s1;
    end
  end

  // Bank writes are decoded here and performed a cycle later. A row is read only after its
  // piece has landed, which is later still.
  logic [       N_BANK-1:0]                  write_bank;
  logic [       N_BANK-1:0][BANK_ADDR_W-1:0] write_addr;
  logic [       N_BANK-1:0]                  write_row;
  row_t [ROWS_PER_SLOT-1:0]                  lane0_row_w;
  logic [       N_BANK-1:0]                  bank_write;
  logic [       N_BANK-1:0]                  bank_write_row;
  row_t [       N_BANK-1:0]                  bank_write_data;
  logic [       N_BANK-1:0][BANK_ADDR_W-1:0] bank_addr;
  logic [       N_BANK-1:0][BANK_ADDR_W-1:0] bank_addr_q;

  // The row read decision takes its own copy of the write flags, so the flags that load
  // the macro pins stay off the path to the tracker's ready. The copy is marked keep
  // because synthesis would otherwise join it with its twin.
  (* keep *)
  logic [       N_BANK-1:0]                  bank_busy_q;

  always_comb begin
    write_bank = '0;
    write_addr = '0;
    write_row  = '0;
    for (int k = 0; k < ROWS_PER_SLOT; k++) begin
      logic [GLOBAL_W-1:0] row;
      row = global_row(trk_rw_wr.row_slot, trk_rw_wr.row_first) + GLOBAL_W'(k);
      if (trk_rw_wr.row_valid[k]) begin
        write_bank[row[1:0]] = 1'b1;
        write_addr[row[1:0]] = BANK_ADDR_W'(row >> 2);
        write_row[row[1:0]]  = 1'(k);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_write     <= '0;
      bank_busy_q    <= '0;
      bank_write_row <= '0;
    end else begin
      bank_write     <= write_bank;
      bank_busy_q    <= write_bank;
      bank_write_row <= write_row;
    end
  end

  // A native atomic's operand, at most four dwords, is taken from the two captured rows
  // at its lower address and placed at the dwords of its request address
  row_t native_row;

  always_comb begin
    logic [2*ROW_W-1:0] both_rows;
    logic [      127:0] operand;
    both_rows = {lane0_row_q[1], lane0_row_q[0]};
    for (int j = 0; j < 4; j++) begin
      operand[32*j+:32] = both_rows[32*(32'(trk_rw_wr.row_src)+j)+:32];
    end
    native_row = row_t'({384'b0, operand}) << {trk_rw_wr.row_dest, 5'b0};
  end

  always_ff @(posedge clk) begin
    if (trk_rw_wr.row_valid != '0) begin
      lane0_row_w    <= lane0_row_q;
      lane0_row_w[0] <= trk_rw_wr.row_native ? native_row : lane0_row_q[0];
    end
  end

  always_comb begin
    for (int b = 0; b < N_BANK; b++) begin
      bank_write_data[b] = lane0_row_w[bank_write_row[b]];
    end
  end

  // Fragment of lane 1: dword j sits at dword offset + j of the two captured rows. It is
  // registered and written a cycle later, like the bank rows, so the tracker's write
  // control reaches only these flops. A piece's fragment is read several cycles after its
  // write, and a read that meets the write waits a cycle.
  rw_frag_t                 frag_write;
  rw_frag_t                 frag_write_q;
  logic                     frag_valid_q;
  logic                     frag_tail_q;
  logic     [TAG_IDX_W-1:0] frag_slot_q;

  always_comb begin
    logic [2*ROW_W-1:0] both_rows;
    both_rows         = {lane1_row_q[1], lane1_row_q[0]};
    frag_write.offset = trk_rw_wr.frag_offset;
    frag_write.count  = trk_rw_wr.frag_count;
    for (int j = 0; j < FRAG_DW; j++) begin
      frag_write.data[32*j+:32] = both_rows[32*(32'(trk_rw_wr.frag_src)+j)+:32];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frag_valid_q <= 1'b0;
    end else begin
      frag_valid_q <= trk_rw_wr.frag_valid;
    end
  end

  always_ff @(posedge clk) begin
    frag_write_q <= frag_write;
    frag_tail_q  <= trk_rw_wr.frag_tail;
    frag_slot_q  <= TAG_IDX_W'(trk_rw_wr.frag_slot);
  end

  // Piece stage

  logic                               piece_valid_q;
  // The slot is only used when the piece is taken, to start the row address
  /* verilator lint_off UNUSEDSIGNAL */
  rw_cmd_t                            piece_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               piece_first_q;
  logic     [         BYTE_POS_W-1:0] piece_pos_q;
  logic     [         SLOT_ROW_W-1:0] piece_row_q;
  logic                               piece_hdr_done_q;
  logic                               piece_rows_done_q;
  logic                               piece_tail_done_q;
  logic                               piece_discard_q;
  logic                               piece_discard_new_q;
  logic                               load_discard;
  logic     [         SLOT_ROW_W:0]   rows_covered;
  logic     [        ROW_COUNT_W-1:0] rows_ahead;
  logic     [        ROW_COUNT_W-1:0] row_trim_q;
  logic                               row_keep;

  logic                               cmd_accept;
  rw_cmd_t                            engine_cmd;
  logic                               engine_load;
  logic                               engine_end;
  logic                               engine_turn_q;
  logic                               engine_first;
  logic     [       ENGINE_RUN_W-1:0] engine_run_q;
  logic                               piece_engine_q;
  logic                               piece_to_engine_q;
  row_t                               engine_row_q;
  row_t                               read_engine_row_q;
  logic                               cmd_load;
  logic                               frag_conflict;
  logic                               piece_done;

  logic     [         BYTE_POS_W-1:0] piece_end;
  logic     [         SLOT_ROW_W-1:0] piece_last_row;
  logic     [         BYTE_POS_W-1:0] chunk_limit;
  logic     [         BYTE_POS_W-1:0] chunk_end;
  logic     [         BYTE_POS_W-1:0] rcb_mask;
  logic                               chunk_last;

  logic                               hdr_push;
  cpl_out_t                           hdr_wdata;
  logic                               hdr_full;
  logic     [$clog2(HDR_DEPTH+1)-1:0] hdr_count;
  logic     [$clog2(HDR_DEPTH+1)-1:0] hdr_count_next;
  logic                               hdr_full_q;

  logic                               row_read;
  logic                               read_global_load;
  logic     [           GLOBAL_W-1:0] read_global_next;
  logic     [           GLOBAL_W-1:0] read_global_after;
  logic     [           GLOBAL_W-1:0] read_global_q;
  logic     [                    1:0] read_bank;
  logic     [        ROW_COUNT_W-1:0] row_count;
  // The read flag is read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               read_valid_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [        ROW_COUNT_W-1:0] row_count_next;
  logic                               row_room_q;

  // Command buffer. Pieces and ends from the tracker wait in two flop entries, so the
  // ready toward the tracker is a flop and the piece stage reads only our own flops. A
  // drop needs nothing from us and is taken without an entry. The tracker keeps the tag
  // of every forwarded piece here until we report its rows read, in order. The tracker
  // turns its own pieces into drops while the requester is down, but not the ones it
  // already gave us, so every entry held in a down cycle is marked and later discarded.
  logic          cmd_buf_valid;
  logic          cmd_buf_room_q;
  logic          cmd_push;
  logic          cmd_valid;
  rw_cmd_t       cmd;
  logic          cmd_orphan;
  logic          rows_read_q;

  // Engine completions wait in two flop entries in the same way
  logic           engine_buf_valid;
  logic           engine_buf_room_q;
  logic           engine_push;
  logic           engine_valid;
  atm_cpl_t       engine_cpl;

  assign cmd_push  = trk_rw_cmd_valid && cmd_buf_room_q && (trk_rw_cmd.action != ACT_DROP);
  assign cmd_valid = cmd_buf_valid;

  edy_np_buf2 #(
      .WIDTH($bits(rw_cmd_t))
  ) u_cmd_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .buf_clear(1'b0),
      .buf_mark (err_rw_req_down),
      .buf_push (cmd_push),
      .buf_wdata(trk_rw_cmd),
      .buf_room (cmd_buf_room_q),
      .buf_pop  (cmd_accept),
      .buf_valid(cmd_buf_valid),
      .buf_head (cmd),
      .buf_head_marked(cmd_orphan)
  );

  assign rw_trk_cmd_ready = cmd_buf_room_q;

  assign frag_conflict = frag_valid_q && (cmd.action == ACT_FORWARD) &&
                         ((cmd.head_frag && !frag_tail_q) || (cmd.tail_frag && frag_tail_q));
  assign cmd_accept = cmd_valid && (!piece_valid_q || piece_done) && !frag_conflict &&
                      !(engine_valid && engine_first);
  assign cmd_load = cmd_accept;

  // Rows read, reported from a flop a cycle late, which only holds the tag a cycle longer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_read_q <= 1'b0;
    end else begin
      rows_read_q <= piece_valid_q && piece_done && (piece_q.action == ACT_FORWARD) &&
                     !piece_engine_q;
    end
  end

  assign rw_trk_rows_read = rows_read_q;

  // Engine completions reach none of our selects but through their buffer. Entries that
  // wait while the requester is down are dropped, as the engine drops its own.

  // A push never meets the clear: nothing is pushed while the requester is down
  assign engine_push  = atm_rw_cpl_valid && engine_buf_room_q && !err_rw_req_down;
  assign engine_valid = engine_buf_valid;

  edy_np_buf2 #(
      .WIDTH($bits(atm_cpl_t))
  ) u_engine_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .buf_clear(err_rw_req_down),
      .buf_mark (1'b0),
      .buf_push (engine_push),
      .buf_wdata(atm_rw_cpl),
      .buf_room (engine_buf_room_q),
      .buf_pop  (engine_load),
      .buf_valid(engine_buf_valid),
      .buf_head (engine_cpl),
      /* verilator lint_off PINCONNECTEMPTY */
      .buf_head_marked()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign rw_atm_cpl_ready = engine_buf_room_q;

  // Engine ends go ahead of a waiting command, so a far side's drop clears the engine fast,
  // but at most ENGINE_END_RUN engine completions pass one command. Otherwise the two alternate.
  assign engine_end   = engine_cpl.status != CPL_SC;
  assign engine_first = engine_turn_q ||
                        (engine_end && engine_run_q != ENGINE_RUN_W'(ENGINE_END_RUN));
  assign engine_load  = engine_valid && !err_rw_req_down && (!piece_valid_q || piece_done) &&
                        (!cmd_valid || engine_first);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_turn_q <= 1'b0;
    end else if (engine_load) begin
      engine_turn_q <= 1'b0;
    end else if (cmd_accept && engine_valid) begin
      engine_turn_q <= 1'b1;
    end
  end

  // Engine loads that passed a waiting command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_run_q <= '0;
    end else if (!cmd_valid || cmd_accept) begin
      engine_run_q <= '0;
    end else if (engine_load) begin
      engine_run_q <= engine_run_q + ENGINE_RUN_W'(1);
    end
  end

  always_comb begin
    engine_cmd          = '0;
    engine_cmd.action   = (engine_cpl.status == CPL_SC) ? ACT_FORWARD : ACT_END;
    engine_cmd.rec      = engine_cpl.rec;
    engine_cmd.status   = engine_cpl.status;
    engine_cmd.poisoned = engine_cpl.poisoned;
    engine_cmd.no_stamp = engine_cpl.no_stamp;
  end

  // The old value is placed at its address in the row, as the egress expects
  // The row moves on with its read, because the next engine completion may load the
  // piece stage in the same cycle
  always_ff @(posedge clk) begin
    if (row_read && piece_engine_q) begin
      read_engine_row_q <= engine_row_q;
    end
    if (engine_load) begin
      engine_row_q <= row_t'({384'b0, engine_cpl.data}) << {engine_cpl.rec.start_addr[5:2], 5'b0};
    end
  end

  // Piece geometry, positions counted from the piece's row 0 with bit 6 of the address.
  // The end, the last row and the limit of the next completion are registered when the
  // piece loads and the limit steps on with each header, so the piece's end is decided by
  // a compare of flops. The payload size and RCB are taken at the load as well, so a change
  // of them applies from the next piece.
  logic   [BYTE_POS_W-1:0] load_start;
  logic   [BYTE_POS_W-1:0] load_bytes;
  logic   [BYTE_POS_W-1:0] payload_max;
  logic   [BYTE_POS_W-1:0] payload_max_q;
  logic   [BYTE_POS_W-1:0] rcb_mask_q;
  logic   [BYTE_POS_W-1:0] piece_end_q;
  logic   [BYTE_POS_W-1:0] chunk_limit_q;
  logic   [SLOT_ROW_W-1:0] piece_last_row_q;

  assign rcb_mask = cfg_rw_req.rcb_128 ? ~BYTE_POS_W'(127) : ~BYTE_POS_W'(63);
  assign payload_max = (cfg_rw_req.max_payload >= 3'd3) ? BYTE_POS_W'(1024) :
                                                          BYTE_POS_W'(size_code_bytes(
      cfg_rw_req.max_payload));

  assign load_start = BYTE_POS_W'(cmd_load ? cmd.rec.start_addr : engine_cmd.rec.start_addr);
  assign load_bytes = BYTE_POS_W'(cmd_load ? cmd.rec.piece_bytes : engine_cmd.rec.piece_bytes);

  always_ff @(posedge clk) begin
    if (cmd_load || engine_load) begin
      payload_max_q    <= payload_max;
      rcb_mask_q       <= rcb_mask;
      piece_end_q      <= load_start + load_bytes;
      chunk_limit_q    <= (load_start + payload_max) & rcb_mask;
      piece_last_row_q <= SLOT_ROW_W'((BYTE_POS_W'(load_start[5:0]) + load_bytes -
                                       BYTE_POS_W'(1)) >> 6);
    end else if (piece_valid_q && !piece_done && hdr_push && !piece_hdr_done_q && !chunk_last) begin
      chunk_limit_q <= (chunk_limit_q + payload_max_q) & rcb_mask_q;
    end
  end

  assign piece_end      = piece_end_q;
  assign piece_last_row = piece_last_row_q;
  assign chunk_limit    = chunk_limit_q;
  assign chunk_last     = (piece_end <= chunk_limit);
  assign chunk_end      = chunk_last ? piece_end : chunk_limit;

  // Completion header of the next chunk, or of the end of the request
  always_comb begin
    logic [BYTE_POS_W-1:0] consumed;
    logic                  tail_abort;
    tail_abort           = piece_hdr_done_q && piece_q.abort_tail;
    consumed             = piece_pos_q - BYTE_POS_W'(piece_q.rec.start_addr);
    hdr_wdata            = '0;
    hdr_wdata.hdr.typ    = TYPE_CPL;
    hdr_wdata.hdr.tc     = piece_q.rec.tc;
    hdr_wdata.hdr.attr   = piece_q.rec.attr;
    hdr_wdata.hdr.req_id = piece_q.rec.req_id;
    hdr_wdata.hdr.tag    = piece_q.rec.tag;
    hdr_wdata.hdr.cpl_id = cfg_rw_req.bdf;
    hdr_wdata.stamp      = oqy_rw_seq_count;
    if (piece_q.action == ACT_END) begin
      hdr_wdata.hdr.fmt        = FMT_3DW_NODATA;
      hdr_wdata.hdr.cpl_status = piece_q.status;
      hdr_wdata.hdr.byte_count = piece_q.rec.atomic ? 12'd4 : piece_q.rec.orig_remaining[11:0];
      hdr_wdata.hdr.addr[6:0]  = piece_q.rec.atomic ? 7'd0 : piece_q.rec.start_addr;
      hdr_wdata.no_stamp       = piece_q.no_stamp;
    end else if (tail_abort) begin
      hdr_wdata.hdr.fmt        = FMT_3DW_NODATA;
      hdr_wdata.hdr.cpl_status = CPL_CA;
      hdr_wdata.hdr.byte_count = 12'(piece_q.rec.orig_remaining - 13'(piece_q.rec.piece_bytes));
      hdr_wdata.hdr.addr[6:0]  = {piece_q.rec.start_addr[6:2], 2'b00};
      hdr_wdata.no_stamp       = 1'b1;
    end else begin
      hdr_wdata.hdr.fmt        = FMT_3DW_DATA;
      hdr_wdata.hdr.ep         = piece_q.poisoned;
      hdr_wdata.hdr.cpl_status = CPL_SC;
      hdr_wdata.hdr.length     = 10'(((chunk_end + BYTE_POS_W'(3)) >> 2) - (piece_pos_q >> 2));
      hdr_wdata.hdr.byte_count = 12'(piece_q.rec.orig_remaining - 13'(consumed));
      hdr_wdata.hdr.addr[6:0]  = piece_pos_q[6:0];
    end
  end

  // Orphaned pieces
  // A piece of a requester that went down sends no more headers, even after the side is
  // up again. Its rows are still read, so the tracker frees the tag as usual, but only
  // the rows of headers already queued go on to the egress, which drains them with their
  // headers. Chunks end on 64-byte lines, so the rows below the position reached are
  // exactly those of queued headers. Engine data is never discarded, because the engine
  // must still perform the atomic's write.
  assign load_discard = (cmd_orphan || err_rw_req_down) &&
                        !(cmd.rec.engine && cmd.action == ACT_FORWARD);

  assign rows_covered = (piece_pos_q == BYTE_POS_W'(piece_q.rec.start_addr)) ? '0 :
                        (SLOT_ROW_W + 1)'(((piece_pos_q + BYTE_POS_W'(63)) >> 6) -
                                          BYTE_POS_W'(piece_q.rec.start_addr[6]));
  assign row_keep = !piece_discard_q || ({1'b0, piece_row_q} < rows_covered);

  // Rows read ahead of the headers before the discard started are already queued, at
  // the tail behind every row that a header owns. They are trimmed a cycle after the
  // discard starts, once the last of them has left the read pipe.
  assign rows_ahead = ({1'b0, piece_row_q} > rows_covered) ?
                      ROW_COUNT_W'({1'b0, piece_row_q} - rows_covered) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_trim_q <= '0;
    end else begin
      row_trim_q <= piece_discard_new_q ? rows_ahead : '0;
    end
  end

  // Rows of a data header pushed in this cycle, from the row of its first byte to that of its last
  logic [OWED_W-1:0] hdr_rows;

  assign hdr_rows = (hdr_push && piece_q.action == ACT_FORWARD && !piece_hdr_done_q) ?
                    OWED_W'((({1'b0, chunk_end} + 12'd63) >> 6) - 12'(piece_pos_q >> 6)) : '0;

  // Header and row steps of this cycle
  always_comb begin
    hdr_push = 1'b0;
    row_read = 1'b0;
    if (piece_valid_q && !hdr_full && !piece_discard_q) begin
      if (piece_q.action == ACT_END) begin
        hdr_push = 1'b1;
      end else if (!piece_hdr_done_q || (piece_q.abort_tail && !piece_tail_done_q)) begin
        hdr_push = 1'b1;
      end
    end
    // Rows for the engine need no room in the row queue, and the engine's own rows
    // need no bank
    if (piece_valid_q && piece_q.action == ACT_FORWARD && !piece_rows_done_q &&
        (piece_to_engine_q || row_room_q) &&
        (piece_engine_q || !bank_busy_q[read_bank])) begin
      row_read = 1'b1;
    end
  end

  always_comb begin
    if (piece_discard_q) begin
      piece_done = (piece_q.action == ACT_END) || piece_rows_done_q ||
                   (row_read && piece_row_q == piece_last_row);
    end else if (piece_q.action == ACT_END) begin
      piece_done = hdr_push;
    end else begin
      piece_done = (piece_hdr_done_q || (hdr_push && chunk_last && !piece_q.abort_tail)) &&
                   (piece_rows_done_q || (row_read && piece_row_q == piece_last_row)) &&
                   (!piece_q.abort_tail || piece_tail_done_q || (hdr_push && piece_hdr_done_q));
    end
  end

  // Read row address
  assign read_bank = read_global_q[1:0];
  assign read_global_load = cmd_load || (row_read && !piece_done);
  assign read_global_next = cmd_load ? global_row(cmd.slot, '0) : read_global_q + 1'b1;
  assign read_global_after = read_global_load ? read_global_next : read_global_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_global_q <= '0;
    end else if (read_global_load) begin
      read_global_q <= read_global_next;
    end
  end

  // Each bank gets its own address register, loaded with next cycle's write or read
  // address, so the pins of a bank start from flops that drive no other bank
  always_comb begin
    for (int b = 0; b < N_BANK; b++) begin
      bank_addr[b] = write_bank[b] ? write_addr[b] : BANK_ADDR_W'(read_global_after >> 2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_addr_q <= '0;
    end else begin
      bank_addr_q <= bank_addr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piece_valid_q     <= 1'b0;
      piece_q           <= '0;
      piece_engine_q    <= 1'b0;
      piece_to_engine_q <= 1'b0;
      piece_first_q     <= 1'b0;
      piece_pos_q       <= '0;
      piece_row_q       <= '0;
      piece_hdr_done_q  <= 1'b0;
      piece_rows_done_q <= 1'b0;
      piece_tail_done_q <= 1'b0;
      piece_discard_q   <= 1'b0;
      piece_discard_new_q <= 1'b0;
    end else begin
      piece_first_q       <= cmd_load;
      piece_discard_new_q <= 1'b0;
      if (cmd_load) begin
        piece_valid_q     <= 1'b1;
        piece_q           <= cmd;
        piece_engine_q    <= 1'b0;
        piece_to_engine_q <= cmd.rec.engine && (cmd.action == ACT_FORWARD);
        piece_pos_q       <= BYTE_POS_W'(cmd.rec.start_addr);
        piece_row_q       <= '0;
        piece_hdr_done_q  <= cmd.rec.engine && (cmd.action == ACT_FORWARD);
        piece_rows_done_q <= (cmd.action != ACT_FORWARD);
        piece_tail_done_q <= 1'b0;
        piece_discard_q   <= load_discard;
      end else if (engine_load) begin
        piece_valid_q     <= 1'b1;
        piece_q           <= engine_cmd;
        piece_engine_q    <= 1'b1;
        piece_to_engine_q <= 1'b0;
        piece_pos_q       <= BYTE_POS_W'(engine_cmd.rec.start_addr);
        piece_row_q       <= '0;
        piece_hdr_done_q  <= 1'b0;
        piece_rows_done_q <= (engine_cmd.action != ACT_FORWARD);
        piece_tail_done_q <= 1'b0;
        piece_discard_q   <= 1'b0;
      end else if (piece_done) begin
        piece_valid_q <= 1'b0;
      end else if (piece_valid_q) begin
        if (err_rw_req_down && !piece_to_engine_q && !piece_discard_q) begin
          piece_discard_q     <= 1'b1;
          piece_discard_new_q <= 1'b1;
        end
        if (hdr_push) begin
          if (piece_hdr_done_q) begin
            piece_tail_done_q <= 1'b1;
          end else begin
            piece_pos_q <= chunk_end;
            if (chunk_last) begin
              piece_hdr_done_q <= 1'b1;
            end
          end
        end
        if (row_read) begin
          piece_row_q <= piece_row_q + 1'b1;
          if (piece_row_q == piece_last_row) begin
            piece_rows_done_q <= 1'b1;
          end
        end
      end
    end
  end

  // Room for one more row in the row queue, counting the row read in this cycle, which
  // enters the queue in the next. Registered, so the row read decision reads a flop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_room_q <= 1'b1;
    end else begin
      row_room_q <= (32'(row_count_next) + 32'(row_read) < ROW_DEPTH);
    end
  end

  // Row banks and fragments
  edy_cpl_rows #(
      .N_TAG(N_TAG)
  ) u_rows (
      .clk              (clk),
      .rst_n            (rst_n),
      .bank_write       (bank_write),
      .bank_addr_q      (bank_addr_q),
      .bank_write_data  (bank_write_data),
      .frag_write_valid (frag_valid_q),
      .frag_write_tail  (frag_tail_q),
      .frag_write_slot  (frag_slot_q),
      .frag_write       (frag_write_q),
      .head_frag_read   (cmd_load && cmd.head_frag),
      .tail_frag_read   (cmd_load && cmd.tail_frag),
      .frag_read_slot   (TAG_IDX_W'(cmd.slot)),
      .piece_first_q    (piece_first_q),
      .piece_head_frag  (piece_q.head_frag),
      .piece_tail_frag  (piece_q.tail_frag),
      .piece_engine_q   (piece_engine_q),
      .piece_to_engine_q(piece_to_engine_q),
      .piece_lock_idx   (piece_q.rec.lock_idx),
      .piece_poisoned   (piece_q.poisoned),
      .piece_row_q      (piece_row_q),
      .piece_last_row   (piece_last_row),
      .read_engine_row_q(read_engine_row_q),
      .row_read         (row_read),
      .row_keep         (row_keep),
      .row_trim         (row_trim_q),
      .hdr_rows         (hdr_rows),
      .read_bank        (read_bank),
      .read_valid_q     (read_valid_q),
      .rw_tx_row_valid  (rw_tx_row_valid),
      .rw_tx_row        (rw_tx_row),
      .tx_rw_row_pop    (tx_rw_row_pop),
      .row_count        (row_count),
      .row_count_next   (row_count_next),
      .rw_atm_data_valid(rw_atm_data_valid),
      .rw_atm_data      (rw_atm_data)
  );

  // Header queue, its head in flops
  // Only the first head is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [1:0] hdr_head_valid;
  cpl_out_t [1:0] hdr_head;
  /* verilator lint_on UNUSEDSIGNAL */

  edy_np_shift_fifo #(
      .WIDTH($bits(cpl_out_t)),
      .DEPTH(HDR_DEPTH)
  ) u_hdr_fifo (
      .clk            (clk),
      .rst_n          (rst_n),
      .fifo_push      (hdr_push),
      .fifo_wdata     (hdr_wdata),
      .fifo_pop       ({1'b0, tx_rw_cpl_ready}),
      .fifo_trim      ('0),
      .fifo_head_valid(hdr_head_valid),
      /* verilator lint_off PINCONNECTEMPTY */
      .fifo_head_valid_next(),
      /* verilator lint_on PINCONNECTEMPTY */
      .fifo_head      (hdr_head),
      .fifo_count     (hdr_count),
      .fifo_count_next(hdr_count_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_full_q <= 1'b0;
    end else begin
      hdr_full_q <= (hdr_count_next == ($clog2(HDR_DEPTH + 1))'(HDR_DEPTH));
    end
  end

  assign hdr_full        = hdr_full_q;
  assign rw_tx_cpl_valid = hdr_head_valid[0];
  assign rw_tx_cpl       = hdr_head[0];

  // Flush toward a requester that went down. The side stays down until neither we nor the
  // egress hold anything of the old link, because the egress drops what it gets only while
  // the side is down.
  logic piece_quiet;
  logic row_kept_q;
  logic flush_done_q;

  assign piece_quiet = !piece_valid_q || piece_to_engine_q ||
                       (piece_discard_q &&
                        (piece_rows_done_q || ({1'b0, piece_row_q} >= rows_covered)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_kept_q <= 1'b0;
    end else begin
      row_kept_q <= row_read && row_keep && !piece_to_engine_q;
    end
  end

  // Our counts are taken before this cycle's pops, and the egress's idle flag counts this
  // cycle's takes, so a header or row handed over in one cycle is seen by one of them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_done_q <= 1'b0;
    end else begin
      flush_done_q <= err_rw_req_down && piece_quiet && (hdr_count == '0) && (row_count == '0) &&
                      !row_kept_q && (rw_tx_abort_valid == '0) && tx_rw_idle;
    end
  end

  assign rw_err_flush_done = flush_done_q;

  // Abort path
  edy_cpl_abort u_abort (
      .clk               (clk),
      .rst_n             (rst_n),
      .trk_rw_abort_valid(trk_rw_abort_valid),
      .trk_rw_abort      (trk_rw_abort),
      .rw_trk_abort_ready(rw_trk_abort_ready),
      .err_rw_req_down   (err_rw_req_down),
      .cfg_rw_bdf        (cfg_rw_req.bdf),
      .oqy_rw_seq_count  (oqy_rw_seq_count),
      .rw_tx_abort_valid (rw_tx_abort_valid),
      .rw_tx_abort       (rw_tx_abort),
      .tx_rw_abort_ready (tx_rw_abort_ready)
  );

endmodule
