// Local completer of one side. Requests are classified as they are taken and
// then walked one step per cycle: a register read, an AtomicOp, a reject, or
// one 64-byte row of a synchronization-memory read, with a completion header
// at every piece boundary of the requester's Max_Payload_Size and RCB. A step
// that reads data first reserves its row in the row queue, so the data always
// has room and the register file and the memory never wait on the egress.
// Requests of a link that went down are still performed, but their headers
// and rows are dropped here instead of being handed to the egress.
module edy_lcq
  import edy_pkg::*;
  import edy_sync_pkg::*;
#(
    parameter int unsigned SYNC_KIB = SYNC_KIB_DEF
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       oq_lcq_np_valid,
    input  np_req_t                    oq_lcq_np,
    input  logic      [           1:0] oq_lcq_np_enq,
    input  logic                       err_lcq_down,
    input  logic                       regs_lcq_rd_valid,
    input  logic      [REG_DATA_W-1:0] regs_lcq_rd_data,
    input  logic                       sync_lcq_ready,
    input  logic                       sync_lcq_rd_valid,
    input  row_t                       sync_lcq_rd_row,
    input  seq_t                       oq_lcq_seq_count,
    input  cfg_side_t                  cfg_lcq,
    input  logic                       tx_lcq_cpl_ready,
    input  logic      [           1:0] tx_lcq_row_pop,
    input  logic                       tx_lcq_idle,
    output logic                       lcq_oq_np_ready,
    output logic                       lcq_regs_rd_valid,
    output logic      [REG_ADDR_W-1:0] lcq_regs_rd_addr,
    output logic                       lcq_regs_rd_wide,
    output logic                       lcq_sync_valid,
    output sync_np_t                   lcq_sync_access,
    output logic                       lcq_tx_cpl_valid,
    output cpl_out_t                   lcq_tx_cpl,
    output logic      [           1:0] lcq_tx_row_valid,
    output row_t      [           1:0] lcq_tx_row,
    output logic                       lcq_err_flush_done
);

  localparam int unsigned SYNC_ADDR_W = $clog2(SYNC_KIB * 1024);
  localparam int unsigned HDR_DEPTH = 4;
  localparam int unsigned ROW_DEPTH = 8;
  localparam int unsigned ROW_COUNT_W = $clog2(ROW_DEPTH + 1);
  localparam int unsigned REG_DEPTH = ROW_DEPTH;
  localparam int unsigned PAGE_ROW_W = 6;
  localparam int unsigned OPEN_W = $clog2(NPH_ADV + 4);
  localparam int unsigned TALLY_W = 7;

  typedef enum logic [1:0] {
    CMD_REJECT   = 2'd0,
    CMD_REG_READ = 2'd1,
    CMD_ATOMIC   = 2'd2,
    CMD_READ     = 2'd3
  } cmd_class_e;

  // Classified request, with what the pieces of a read need
  typedef struct packed {
    cmd_class_e            cls;
    tlp_hdr_t              cpl;
    sync_np_t access;
    logic [REG_ADDR_W-1:0] reg_addr;
    logic                  reg_wide;
    logic [10:0]           start_dw;
    logic [10:0]           end_dw;
    logic [12:0]           end_byte;
    logic [PAGE_ROW_W:0]   first_boundary_row;
    logic [10:0]           first_len_dw;
    logic [PAGE_ROW_W-1:0] last_row;
    logic [1:0]            first_word;
    logic [1:0]            last_word;
  } cmd_t;

  // Nothing is taken before the first cycle out of reset
  logic running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Input register
  // The request is loaded whenever the register can take one and qualified
  // by np_valid_q, so the late valid of the ordering queue drives no data
  // enables, and classification starts from flops.
  logic    np_ready;
  logic    np_valid_q;
  np_req_t np_q;
  logic    cmd_full;

  assign np_ready = !np_valid_q || !cmd_full;
  assign lcq_oq_np_ready = running && np_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      np_valid_q <= 1'b0;
    end else if (np_ready) begin
      np_valid_q <= oq_lcq_np_valid && running;
    end
  end

  always_ff @(posedge clk) begin
    if (np_ready) np_q <= oq_lcq_np;
  end

  // Classification
  tlp_hdr_t                   req;
  logic     [           10:0] req_dw;
  logic     [            1:0] first_skip;
  logic     [            1:0] end_skip;
  logic     [           12:0] req_bytes;
  logic     [           10:0] mps_dw;
  logic     [           10:0] rcb_dw;
  logic                       is_atomic;
  logic     [            3:0] atomic_dw;
  logic     [           10:0] first_span_dw;
  logic     [SYNC_WORD_W-1:0] cas_operand;
  cmd_t                       cmd_in;

  assign req = np_q.hdr;
  assign req_dw = length_dw(req.length);
  assign first_skip = first_byte_offset(req.first_be);

  // Bytes left off after the last enabled byte, so that the end of a read
  // takes one add from its length instead of the byte count and a second add
  always_comb begin
    logic [3:1] end_be;
    end_be = (req_dw == 11'd1) ? req.first_be[3:1] : req.last_be[3:1];
    if (end_be[3]) end_skip = 2'd0;
    else if (end_be[2]) end_skip = 2'd1;
    else if (end_be[1]) end_skip = 2'd2;
    else end_skip = 2'd3;
  end

  assign req_bytes = read_byte_count(req_dw, req.first_be, req.last_be);

  // The payload and completion boundary sizes are registered, because the
  // configuration sideband comes straight from the controller
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mps_dw <= 11'd32;
      rcb_dw <= 11'd16;
    end else begin
      mps_dw <= 11'(size_code_bytes(cfg_lcq.max_payload) >> 2);
      rcb_dw <= cfg_lcq.rcb_128 ? 11'd32 : 11'd16;
    end
  end

  assign is_atomic = (np_q.kind == KIND_FETCHADD) || (np_q.kind == KIND_SWAP) ||
      (np_q.kind == KIND_CAS);
  assign atomic_dw = (np_q.kind == KIND_CAS) ? req_dw[4:1] : req_dw[3:0];

  // The swap value of a CAS by its length alone, so that the request kind
  // only drives the last select of the operand
  always_comb begin
    case (req_dw[4:1])
      4'd1: cas_operand = SYNC_WORD_W'(np_q.operand[63:32]);
      4'd2: cas_operand = SYNC_WORD_W'(np_q.operand[127:64]);
      default: cas_operand = np_q.operand[255:128];
    endcase
  end

  // The first piece of a read runs to the RCB boundary at or below one
  // Max_Payload_Size past its start, and Max_Payload_Size is a multiple of
  // the RCB
  assign first_span_dw = mps_dw - (11'(req.addr[11:2]) & (rcb_dw - 11'd1));

  always_comb begin
    logic [10:0] last_dw;
    cmd_in = '0;
    if (np_q.dest == DEST_REG && np_q.kind == KIND_MRD) begin
      cmd_in.cls = CMD_REG_READ;
    end else if (np_q.dest == DEST_SYNC && np_q.kind == KIND_MRD) begin
      cmd_in.cls = CMD_READ;
    end else if (np_q.dest == DEST_SYNC && is_atomic) begin
      cmd_in.cls = CMD_ATOMIC;
    end else begin
      cmd_in.cls = CMD_REJECT;
    end

    // Header fields every completion shares
    cmd_in.cpl.typ = TYPE_CPL;
    cmd_in.cpl.tc = req.tc;
    cmd_in.cpl.attr = req.attr;
    cmd_in.cpl.req_id = req.req_id;
    cmd_in.cpl.tag = req.tag;
    cmd_in.cpl.cpl_id = cfg_lcq.bdf;
    cmd_in.cpl.fmt = FMT_3DW_DATA;
    cmd_in.cpl.cpl_status = CPL_SC;
    case (cmd_in.cls)
      CMD_REJECT: begin
        cmd_in.cpl.fmt = FMT_3DW_NODATA;
        cmd_in.cpl.cpl_status = (np_q.dest == DEST_REJECT) ? np_q.rej_status : CPL_UR;
        if (np_q.kind == KIND_MRD) begin
          cmd_in.cpl.byte_count = 12'(req_bytes);
          cmd_in.cpl.addr[6:0]  = {req.addr[6:2], first_skip};
        end else begin
          cmd_in.cpl.byte_count = 12'd4;
        end
      end
      CMD_REG_READ: begin
        cmd_in.cpl.length = req.length;
        cmd_in.cpl.byte_count = {req_dw[9:0], 2'b00};
        cmd_in.cpl.addr[6:0] = req.addr[6:0];
      end
      CMD_ATOMIC: begin
        cmd_in.cpl.length = 10'(atomic_dw);
        cmd_in.cpl.byte_count = 12'({atomic_dw, 2'b00});
        cmd_in.cpl.addr[6:0] = req.addr[6:0];
      end
      default: begin
        cmd_in.cpl.byte_count = 12'(req_bytes);
        cmd_in.cpl.addr[6:0]  = {req.addr[6:2], first_skip};
      end
    endcase

    // Register read
    cmd_in.reg_addr = req.addr[REG_ADDR_W-1:0];
    cmd_in.reg_wide = (req_dw == 11'd2);

    // AtomicOp on one word, with the compare value of a CAS first
    cmd_in.access.row = SYNC_ROW_W'(req.addr[SYNC_ADDR_W-1:6]);
    cmd_in.access.bank_mask = SYNC_N_BANK'(1) << req.addr[5:4];
    cmd_in.access.atomic = 1'b1;
    cmd_in.access.lane = req.addr[3:2];
    case (np_q.kind)
      KIND_SWAP: cmd_in.access.op = ATOMIC_SWAP;
      KIND_CAS:  cmd_in.access.op = ATOMIC_CAS;
      default:   cmd_in.access.op = ATOMIC_FETCHADD;
    endcase
    case (atomic_dw)
      4'd1: cmd_in.access.size = ATOMIC_32;
      4'd2: cmd_in.access.size = ATOMIC_64;
      default: cmd_in.access.size = ATOMIC_128;
    endcase
    if (np_q.kind == KIND_CAS) begin
      cmd_in.access.compare = np_q.operand[SYNC_WORD_W-1:0];
      cmd_in.access.operand = cas_operand;
    end else begin
      cmd_in.access.operand = np_q.operand[SYNC_WORD_W-1:0];
    end

    // Memory read span in dwords of its 4 KiB page
    last_dw = 11'(req.addr[11:2]) + req_dw - 11'd1;
    cmd_in.start_dw = 11'(req.addr[11:2]);
    cmd_in.end_dw = last_dw + 11'd1;
    cmd_in.end_byte = {cmd_in.end_dw, 2'b00} - 13'(end_skip);
    cmd_in.first_boundary_row = (PAGE_ROW_W + 1)'((12'(req.addr[11:2]) + 12'(mps_dw)) >> 4) &
        ~(PAGE_ROW_W + 1)'((rcb_dw - 11'd1) >> 4);
    cmd_in.first_len_dw = (req_dw < first_span_dw) ? req_dw : first_span_dw;
    cmd_in.last_row = last_dw[9:4];
    cmd_in.first_word = req.addr[5:4];
    cmd_in.last_word = last_dw[3:2];
  end

  // Classified requests
  cmd_t cmd;
  logic cmd_push;
  logic cmd_pop;
  logic cmd_empty;

  assign cmd_push = np_valid_q && !cmd_full;

  edy_sync_queue2 #(
      .WIDTH($bits(cmd_t))
  ) u_cmd (
      .clk        (clk),
      .rst_n      (rst_n),
      .queue_push (cmd_push),
      .queue_wdata(cmd_in),
      .queue_pop  (cmd_pop),
      .queue_full (cmd_full),
      .queue_empty(cmd_empty),
      .queue_head (cmd)
  );

  // Orphans of a link drop
  // A request is an orphan when it entered the local queue of the ordering
  // queue in or before the last cycle with err_lcq_down high. From that queue
  // to the step that ends it, requests stay in order, so the orphans are
  // always the oldest ones and we only count them, as the lock stage does.
  // The queue holds at most NPH_ADV requests, and three more wait here.
  logic [OPEN_W-1:0] open_q;
  logic [OPEN_W-1:0] open_next;
  logic [OPEN_W-1:0] orphan_q;
  logic              step_orphan;

  assign open_next = open_q + OPEN_W'(oq_lcq_np_enq[0]) + OPEN_W'(oq_lcq_np_enq[1]) - OPEN_W'(cmd_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q   <= '0;
      orphan_q <= '0;
    end else begin
      open_q <= open_next;
      if (err_lcq_down) begin
        orphan_q <= open_next;
      end else if (cmd_pop && orphan_q != '0) begin
        orphan_q <= orphan_q - 1'b1;
      end
    end
  end

  assign step_orphan = err_lcq_down || (orphan_q != '0);

  // Walk state of a memory read
  logic                   walking_q;
  logic [ PAGE_ROW_W-1:0] row_q;
  logic [   PAGE_ROW_W:0] piece_row_q;
  logic [ PAGE_ROW_W-1:0] step_row;
  logic                   step_first;
  logic                   step_last;
  logic                   piece_start;
  logic [SYNC_N_BANK-1:0] step_mask;

  assign step_first = !walking_q;
  assign step_row = walking_q ? row_q : cmd.start_dw[9:4];
  assign step_last = (step_row == cmd.last_row);

  // Past the first step the row is row_q, so the piece compare here and the
  // next boundary below take it from there, off the walk flag's select
  assign piece_start = step_first || ({1'b0, row_q} == piece_row_q);

  always_comb begin
    for (int w = 0; w < SYNC_N_BANK; w++) begin
      step_mask[w] = (!step_first || 2'(w) >= cmd.first_word) && (!step_last || 2'(w) <= cmd.last_word);
    end
  end

  // Piece of a memory read starting at this row. Past the first step, the
  // dwords and bytes left from the next row are kept in flops, so that no
  // add, compare and subtract follow each other in the step.
  logic [PAGE_ROW_W:0] piece_boundary_row;
  logic [11:0] left_dw_q;
  logic [11:0] left_byte_q;
  logic [10:0] next_row_dw;
  tlp_hdr_t    piece_cpl;

  assign piece_boundary_row = step_first ? cmd.first_boundary_row :
      {1'b0, row_q} + (PAGE_ROW_W + 1)'(mps_dw >> 4);
  assign next_row_dw = {1'b0, step_row + PAGE_ROW_W'(1), 4'd0};

  always_comb begin
    piece_cpl = cmd.cpl;
    if (step_first) begin
      piece_cpl.length = 10'(cmd.first_len_dw);
    end else begin
      piece_cpl.length = 10'((left_dw_q < 12'(mps_dw)) ? left_dw_q : 12'(mps_dw));
      piece_cpl.byte_count = left_byte_q;
      piece_cpl.addr[6:0] = {row_q[0], 6'd0};
    end
  end

  // Room for the step
  logic hdr_full;
  logic rows_room;
  logic regs_idle;
  logic sync_idle;
  logic go;
  logic go_read_row;

  always_comb begin
    go = 1'b0;
    if (!cmd_empty) begin
      case (cmd.cls)
        CMD_REJECT: go = !hdr_full;
        CMD_REG_READ: go = !hdr_full && rows_room && sync_idle;
        CMD_ATOMIC: go = !hdr_full && rows_room && regs_idle && sync_lcq_ready;
        default: go = (!piece_start || !hdr_full) && rows_room && regs_idle && sync_lcq_ready;
      endcase
    end
  end

  assign go_read_row = go && (cmd.cls == CMD_READ);
  assign cmd_pop = go && (cmd.cls != CMD_READ || step_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking_q <= 1'b0;
    end else if (go_read_row) begin
      walking_q <= !step_last;
    end
  end

  always_ff @(posedge clk) begin
    if (go_read_row) row_q <= step_row + PAGE_ROW_W'(1);
    if (go_read_row && piece_start) piece_row_q <= piece_boundary_row;
  end

  always_ff @(posedge clk) begin
    if (go_read_row) begin
      left_dw_q   <= 12'(cmd.end_dw) - 12'(next_row_dw);
      left_byte_q <= 12'(cmd.end_byte - {next_row_dw, 2'b00});
    end
  end

  // Register read
  assign lcq_regs_rd_valid = go && (cmd.cls == CMD_REG_READ);
  assign lcq_regs_rd_addr  = cmd.reg_addr;
  assign lcq_regs_rd_wide  = cmd.reg_wide;

  // Memory access
  always_comb begin
    lcq_sync_access = cmd.access;
    if (cmd.cls == CMD_READ) begin
      lcq_sync_access = '0;
      lcq_sync_access.row = {cmd.access.row[SYNC_ROW_W-1:PAGE_ROW_W], step_row};
      lcq_sync_access.bank_mask = step_mask;
    end
  end

  assign lcq_sync_valid = go && (cmd.cls == CMD_ATOMIC || cmd.cls == CMD_READ);

  // Completion headers, stamped as they are made
  cpl_out_t       hdr_in;
  cpl_out_t       hdr_head;
  logic           hdr_push;
  logic           hdr_pop;
  logic           hdr_empty;
  logic     [2:0] hdr_count;

  assign hdr_push = go && (cmd.cls != CMD_READ || piece_start);
  assign hdr_in.hdr = (cmd.cls == CMD_READ) ? piece_cpl : cmd.cpl;
  assign hdr_in.stamp = oq_lcq_seq_count;
  assign hdr_in.no_stamp = (cmd.cls == CMD_REJECT);

  edy_fifo #(
      .WIDTH($bits(cpl_out_t)),
      .DEPTH(HDR_DEPTH)
  ) u_hdr (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (hdr_push),
      .fifo_wdata(hdr_in),
      .fifo_pop  (hdr_pop),
      .fifo_full (hdr_full),
      .fifo_empty(hdr_empty),
      .fifo_rdata(hdr_head),
      .fifo_count(hdr_count)
  );

  // Orphan headers at the front of the queue. A push takes the mark of its
  // step, and every header queued in a down cycle is marked, so the marked
  // ones are always the oldest and a count of them is enough.
  logic [2:0] hdr_orphans_q;
  logic [2:0] hdr_count_next;
  logic       head_orphan;
  logic       hdr_give;
  logic       hdr_drop;

  assign hdr_count_next = hdr_count + 3'(hdr_push) - 3'(hdr_pop);
  assign head_orphan = err_lcq_down || (hdr_orphans_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_orphans_q <= '0;
    end else if (err_lcq_down) begin
      hdr_orphans_q <= hdr_count_next;
    end else begin
      hdr_orphans_q <= hdr_orphans_q + 3'(hdr_push && step_orphan) - 3'(hdr_drop);
    end
  end

  // An orphan header is dropped only once the egress has taken every row it
  // is owed, because the rows of the dropped one come next in the row queue
  logic [TALLY_W-1:0] owed_rows_q;
  logic [TALLY_W-1:0] drop_rows_q;
  logic [TALLY_W-1:0] head_rows;

  assign lcq_tx_cpl_valid = !hdr_empty && !head_orphan;
  assign lcq_tx_cpl = hdr_head;
  assign hdr_give = lcq_tx_cpl_valid && tx_lcq_cpl_ready;
  assign hdr_drop = !hdr_empty && head_orphan && (owed_rows_q == '0);
  assign hdr_pop = hdr_give || hdr_drop;

  // Rows of the head completion, from the dword of its lower address
  always_comb begin
    logic [12:0] span;
    span = 13'({hdr_head.hdr.addr[5:2], 2'b00}) + {length_dw(hdr_head.hdr.length), 2'b00} + 13'd63;
    head_rows = hdr_head.hdr.fmt[1] ? TALLY_W'(span >> 6) : '0;
  end

  // Data in flight from each source. A source starts only when the other has
  // nothing in flight, so rows reach the row queue in step order.
  logic [ROW_COUNT_W-1:0] regs_open_q;
  logic [ROW_COUNT_W-1:0] sync_open_q;
  logic [ROW_COUNT_W-1:0] rows_held_q;
  logic                   sync_issue;
  logic [            1:0] row_pops;
  logic [            1:0] row_pop;

  assign sync_issue = lcq_sync_valid;
  assign row_pops   = 2'(row_pop[0]) + 2'(row_pop[1]);
  assign regs_idle  = (regs_open_q == '0);
  assign sync_idle  = (sync_open_q == '0);
  assign rows_room  = (rows_held_q < ROW_COUNT_W'(ROW_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_open_q <= '0;
      sync_open_q <= '0;
      rows_held_q <= '0;
    end else begin
      regs_open_q <= regs_open_q + ROW_COUNT_W'(lcq_regs_rd_valid) - ROW_COUNT_W'(regs_lcq_rd_valid);
      sync_open_q <= sync_open_q + ROW_COUNT_W'(sync_issue) - ROW_COUNT_W'(sync_lcq_rd_valid);
      rows_held_q <= rows_held_q + ROW_COUNT_W'(lcq_regs_rd_valid || sync_issue) - ROW_COUNT_W'(row_pops);
    end
  end

  // Dword place of each register read in its row
  logic [            3:0] regs_dw;
  logic                   regs_dw_full;
  logic                   regs_dw_empty;
  logic [ROW_COUNT_W-1:0] regs_dw_count;

  edy_fifo #(
      .WIDTH(4),
      .DEPTH(REG_DEPTH)
  ) u_regs_dw (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (lcq_regs_rd_valid),
      .fifo_wdata(cmd.cpl.addr[5:2]),
      .fifo_pop  (regs_lcq_rd_valid),
      .fifo_full (regs_dw_full),
      .fifo_empty(regs_dw_empty),
      .fifo_rdata(regs_dw),
      .fifo_count(regs_dw_count)
  );

  // Row queue toward the egress
  logic                   row_push;
  row_t                   row_in;
  logic [ROW_COUNT_W-1:0] row_count;
  logic [            1:0] row_valid;
  logic [            1:0] drop_pop;

  assign row_push = regs_lcq_rd_valid || sync_lcq_rd_valid;
  assign row_in = regs_lcq_rd_valid ? row_t'(regs_lcq_rd_data) << (32 * regs_dw) : sync_lcq_rd_row;

  edy_np_fifo2 #(
      .WIDTH(ROW_W),
      .DEPTH(ROW_DEPTH)
  ) u_rows (
      .clk            (clk),
      .rst_n          (rst_n),
      .fifo_clear     (1'b0),
      .fifo_push      (row_push),
      .fifo_wdata     (row_in),
      .fifo_pop       (row_pop),
      .fifo_head_valid(row_valid),
      .fifo_head      (lcq_tx_row),
      .fifo_count     (row_count)
  );

  // Rows of dropped headers leave at the front, up to two a cycle, and the
  // egress sees no row until they are gone. The egress pop is a ready from a
  // register, and a row goes where it is high and the row is shown. The
  // egress fetches every row it is shown, so it sees only the rows of headers
  // it has been given, this cycle's included.
  logic [TALLY_W-1:0] owed_shown;
  logic [            1:0] row_taken;

  assign drop_pop[0] = row_valid[0] && (drop_rows_q != '0);
  assign drop_pop[1] = row_valid[1] && (drop_rows_q > TALLY_W'(1));
  assign owed_shown = owed_rows_q + (hdr_give ? head_rows : '0);
  assign lcq_tx_row_valid[0] = (drop_rows_q == '0) && row_valid[0] && (owed_shown != '0);
  assign lcq_tx_row_valid[1] = (drop_rows_q == '0) && row_valid[1] && (owed_shown > TALLY_W'(1));
  assign row_taken = tx_lcq_row_pop & lcq_tx_row_valid;
  assign row_pop = row_taken | drop_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_rows_q <= '0;
      drop_rows_q <= '0;
    end else begin
      owed_rows_q <= owed_rows_q + (hdr_give ? head_rows : '0)
          - TALLY_W'(row_taken[0]) - TALLY_W'(row_taken[1]);
      drop_rows_q <= drop_rows_q + (hdr_drop ? head_rows : '0)
          - TALLY_W'(drop_pop[0]) - TALLY_W'(drop_pop[1]);
    end
  end

  // Flush toward a down side. The egress drops what it was given and says
  // when it holds nothing of ours, so we are done once it does and it is
  // owed no row.
  logic flush_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_done_q <= 1'b0;
    end else begin
      flush_done_q <= tx_lcq_idle && (owed_rows_q == '0) && !hdr_give;
    end
  end

  assign lcq_err_flush_done = flush_done_q;

  logic unused_inputs;
  assign unused_inputs = ^{
    req_bytes[12],
    regs_dw_full,
    regs_dw_empty,
    regs_dw_count,
    row_count,
    req.addr[63:SYNC_ADDR_W],
    req.fmt,
    req.typ,
    req.th,
    req.td,
    req.ep,
    req.at,
    req.cpl_id,
    req.cpl_status,
    req.bcm,
    req.byte_count,
    np_q.win,
    np_q.lut_hit,
    np_q.lut_idx,
    np_q.fabric_only,
    np_q.age,
    cfg_lcq.link_up,
    cfg_lcq.bus_master_en,
    cfg_lcq.max_read_req,
    cfg_lcq.ext_tag_en,
    cfg_lcq.atomic_req_en
  };

endmodule
