// Request splitter of one request path.
// Requests from the lock stage, and the reads of the atomic engine, wait in a two-entry
// buffer and are cut into pieces, one per cycle, each taking the lowest free tag. A
// request that expires, or whose far side goes down, before all its pieces are out is
// cut short and the rest is answered with a completer abort. A buffered request that
// expires while the splitter is held on the one ahead is answered from the buffer.
module edy_np_split
  import edy_pkg::*;
  import edy_np_pkg::*;
#(
    parameter  int unsigned N_TAG     = N_TAG_DEF,
    localparam int unsigned TAG_IDX_W = $clog2(N_TAG)
) (
    input logic clk,
    input logic rst_n,

    input  logic     lck_trk_np_valid,
    input  lck_req_t lck_trk_np,
    output logic     trk_lck_np_ready,

    // Reads of emulated atomics; the engine goes first
    input  logic      atm_trk_rd_valid,
    input  split_in_t atm_trk_rd,
    output logic      trk_atm_rd_ready,

    output logic    trk_tx_np_valid,
    output np_out_t trk_tx_np,
    input  logic    tx_trk_np_ready,

    // Only the far side's bdf, read request size and tag enable are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_side_t cfg_trk_cpl,
    /* verilator lint_on UNUSEDSIGNAL */
    input seq_t      oqx_trk_seq_count,
    input logic      err_trk_req_down,
    input logic      err_trk_cpl_down,
    input logic      age_tick_q,

    input logic [    N_TAG-1:0]                tag_alloc_q,
    input logic [    N_TAG-1:0]                tag_token_wait_q,
    input logic [    N_TAG-1:0]                tag_token_discard_q,
    input logic                                svc_valid_q,
    input logic [TAG_IDX_W-1:0]                svc_tag_q,
    input logic [          2:0]                stage_valid_q,
    input logic [          2:0][TAG_IDX_W-1:0] stage_tag_q,
    input logic                                rw_trk_cmd_ready,
    input logic                                abt_lane_free,

    // New piece
    output logic                       split_issue,
    output logic       [TAG_IDX_W-1:0] split_tag,
    output np_record_t                 split_record,
    output logic       [    AGE_W-1:0] split_age,
    output logic                       split_orphan,
    output logic                       split_head,
    output logic                       split_lead,
    output logic                       split_last,

    // Link to the previous piece of the request, or cut the chain after it
    output logic [TAG_IDX_W-1:0] split_prev,
    output logic                 split_link,
    output logic                 split_cut_done,
    output logic                 split_cut_mark,

    // Tagless abort, and a request finished here
    output logic                     split_abort_go,
    output logic                     split_tail_wait,
    output logic                     split_log,
    input  logic                     split_log_ok,
    output rw_cmd_t                  split_abort_cmd,
    output logic                     split_finished,
    output logic    [ WIN_IDX_W-1:0] split_win,
    output logic                     split_counted,
    output logic                     split_locked,
    output logic                     split_engine,
    output logic    [LOCK_IDX_W-1:0] split_lock_idx,
    output logic                     split_busy
);

  localparam int unsigned BASE_TAGS = 256;

  logic                     split_valid_q;
  // The held request keeps its whole np_req_t, of which translation fields go unused
  /* verilator lint_off UNUSEDSIGNAL */
  np_req_t                  split_req_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [     AGE_W-1:0] split_age_q;
  logic                     split_locked_q;
  logic                     split_engine_q;
  logic    [LOCK_IDX_W-1:0] split_lock_idx_q;
  logic                     split_orphan_q;
  logic                     split_first_q;
  logic    [ TAG_IDX_W-1:0] split_prev_q;
  logic    [          10:0] split_dw_rest_q;
  logic    [          11:0] split_addr_lo_q;
  logic    [          12:0] split_remaining_q;
  logic    [          10:0] split_piece_dw_q;
  logic    [          10:0] split_cur_dw_q;
  logic                     split_cur_last_q;
  logic    [          12:0] split_cur_bytes_q;
  logic                     split_is_read_q;

  logic                     accept;
  logic                     accept_lock;
  logic                     accept_atm;
  logic    [          10:0] accept_len_dw;
  logic    [          12:0] accept_total;
  logic    [          10:0] accept_piece_dw;
  logic    [          10:0] load_dw;
  logic                     load_last;
  logic    [          10:0] load_dw_rest;
  logic    [          12:0] load_bytes;
  logic    [          10:0] next_dw;
  logic                     next_last;
  logic    [          12:0] next_bytes;
  logic    [          10:0] next_dw_rest;
  logic                     orphan_in;

  logic    [          10:0] piece_dw;
  logic                     piece_last;
  logic    [           3:0] piece_first_be;
  logic    [           3:0] piece_last_be;
  logic    [          12:0] piece_bytes;
  logic    [           6:0] piece_start;
  logic    [          63:0] piece_addr;
  np_out_t                  piece_out;

  logic                     split_expired;
  logic                     split_atomic;
  logic                     split_cut;
  logic                     prev_waiting;
  logic                     prev_ended;
  logic                     prev_wait_q;
  logic                     prev_discard_q;
  logic                     prev_busy;
  logic                     prev_busy_q;
  logic                     split_stall;
  logic                     issue;

  logic                     split_abort_req;
  logic                     split_abort_fire;
  logic                     own_abort_go;
  logic                     own_log;
  logic                     own_finished;
  rw_cmd_t                  own_abort_cmd;
  logic                     split_done;
  logic                     split_done_request;

  logic                     pick_valid;
  logic    [ TAG_IDX_W-1:0] pick_tag;
  logic                     pick_take;
  logic                     alloc_valid_q;
  logic    [ TAG_IDX_W-1:0] alloc_tag_q;
  logic                     alloc_valid;
  logic    [ TAG_IDX_W-1:0] alloc_tag;
  logic    [     N_TAG-1:0] alloc_request;

  logic                     np_fifo_clear;
  // Only the first head of the request queue is presented
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [           1:0] np_fifo_head_valid;
  np_out_t [           1:0] np_fifo_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [           1:0] np_fifo_count;
  logic    [           1:0] np_fifo_pop;

  // The lock stage marks the requests of the old link
  assign orphan_in = err_trk_req_down || lck_trk_np.orphan;

  // Two-entry input buffer, so that ready comes from a flop and one request per
  // cycle still flows. Buffered requests keep ageing.
  split_in_t [1:0] inbuf_q;
  logic      [1:0] inbuf_valid_q;
  logic      [1:0] inbuf_orphan_q;
  logic            load;
  np_req_t         head_req;
  split_in_t       in_entry;
  logic            in_orphan;

  // Expired request answered from the buffer past the splitter
  logic            pass_index;
  // The buffer keeps its own orphan flag, and an abort needs few request fields
  /* verilator lint_off UNUSEDSIGNAL */
  split_in_t       pass_entry;
  np_req_t         pass_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            pass_valid;
  logic            pass_orphan;
  logic            pass_go;
  logic            pass_fire;
  rw_cmd_t         pass_cmd;

  function automatic split_in_t aged(input split_in_t request, input logic tick);
    split_in_t result;
    result = request;
    if (tick && request.lck.req.age < AGE_EXPIRED) begin
      result.lck.req.age = request.lck.req.age + 1'b1;
    end
    return result;
  endfunction

  assign trk_atm_rd_ready = !inbuf_valid_q[1];
  assign trk_lck_np_ready = !inbuf_valid_q[1] && !atm_trk_rd_valid;
  assign accept_atm = atm_trk_rd_valid && trk_atm_rd_ready;
  assign accept_lock = lck_trk_np_valid && trk_lck_np_ready;
  assign accept = accept_atm || accept_lock;
  assign head_req = inbuf_q[0].lck.req;

  always_comb begin
    if (accept_atm) begin
      in_entry  = atm_trk_rd;
      in_orphan = atm_trk_rd.orphan || err_trk_req_down;
    end else begin
      in_entry        = '0;
      in_entry.lck    = lck_trk_np;
      in_entry.orphan = orphan_in;
      in_orphan       = orphan_in;
    end
  end
  assign load = inbuf_valid_q[0] && (!split_valid_q || split_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inbuf_q        <= '0;
      inbuf_valid_q  <= '0;
      inbuf_orphan_q <= '0;
    end else begin
      split_in_t [1:0] entry;
      logic [1:0]    valid;
      logic [1:0]    orphan;
      entry  = inbuf_q;
      valid  = inbuf_valid_q;
      orphan = inbuf_orphan_q | {2{err_trk_req_down}};
      if (load || (pass_fire && pass_index == 1'b0)) begin
        entry[0]  = entry[1];
        valid     = {1'b0, valid[1]};
        orphan[0] = orphan[1];
      end else if (pass_fire) begin
        valid[1] = 1'b0;
      end
      for (int e = 0; e < 2; e++) begin
        entry[e] = aged(entry[e], age_tick_q);
      end
      if (accept) begin
        if (!valid[0]) begin
          entry[0]  = aged(in_entry, age_tick_q);
          valid[0]  = 1'b1;
          orphan[0] = in_orphan;
        end else begin
          entry[1]  = aged(in_entry, age_tick_q);
          valid[1]  = 1'b1;
          orphan[1] = in_orphan;
        end
      end
      inbuf_q        <= entry;
      inbuf_valid_q  <= valid;
      inbuf_orphan_q <= orphan;
    end
  end

  // Byte enables of a piece: a one-dword piece carries its enables in first_be
  function automatic logic [7:0] piece_enables(input logic [10:0] dw, input logic first,
                                               input logic last, input logic [3:0] first_be,
                                               input logic [3:0] last_be);
    if (dw == 11'd1) return {first ? first_be : last_be, 4'h0};
    return {first ? first_be : 4'hF, last ? last_be : 4'hF};
  endfunction

  // Byte count of a whole request; the extent of a CAS is half its payload
  function automatic logic [12:0] request_bytes(input tlp_kind_e kind, input logic [10:0] dw,
                                                input logic [3:0] first_be,
                                                input logic [3:0] last_be);
    case (kind)
      KIND_MRD: return read_byte_count(dw, first_be, last_be);
      KIND_CAS: return 13'({dw, 1'b0});
      default: return 13'({dw, 2'b00});
    endcase
  endfunction

  // Request geometry at loading
  always_comb begin
    accept_len_dw = length_dw(head_req.hdr.length);
    accept_total  = request_bytes(head_req.kind, accept_len_dw, head_req.hdr.first_be,
                                  head_req.hdr.last_be);
    if (head_req.kind != KIND_MRD) begin
      accept_piece_dw = 11'd1024;
    end else if (cfg_trk_cpl.max_read_req >= 3'd2) begin
      accept_piece_dw = 11'(PIECE_MAX_BYTES / 4);
    end else begin
      accept_piece_dw = 11'(size_code_bytes(cfg_trk_cpl.max_read_req) >> 2);
    end
  end

  // The size of each piece is worked out a step ahead and held in flops, so that issuing a
  // piece costs one adder per field. A request longer than a piece is first cut at the last
  // 128-byte boundary within one piece of its start, so every piece but the last ends on
  // any RCB. We also keep the dwords left after the current piece rather than with it, so
  // the next piece's size and byte count need no subtraction at issue.
  always_comb begin
    logic [11:0] first_cut_end;
    logic [ 7:0] enables;
    first_cut_end = (12'(head_req.hdr.addr[11:2]) + 12'(accept_piece_dw)) & ~12'(31);
    load_last = (accept_len_dw <= accept_piece_dw);
    load_dw = load_last ? accept_len_dw : 11'(first_cut_end - 12'(head_req.hdr.addr[11:2]));
    load_dw_rest = load_last ? '0 :
        11'(12'(accept_len_dw) + 12'(head_req.hdr.addr[11:2]) - first_cut_end);
    enables = piece_enables(load_dw, 1'b1, load_last, head_req.hdr.first_be, head_req.hdr.last_be);
    if (head_req.kind == KIND_MRD) begin
      load_bytes = read_byte_count(load_dw, enables[7:4], enables[3:0]);
    end else begin
      load_bytes = accept_total;
    end
  end

  // Next piece, both ways, and the last flag picks
  always_comb begin
    logic [ 7:0] last_enables;
    logic [ 7:0] middle_enables;
    logic [12:0] last_bytes;
    logic [12:0] middle_bytes;
    last_enables = piece_enables(split_dw_rest_q, 1'b0, 1'b1, split_req_q.hdr.first_be,
                                 split_req_q.hdr.last_be);
    middle_enables = piece_enables(split_piece_dw_q, 1'b0, 1'b0, split_req_q.hdr.first_be,
                                   split_req_q.hdr.last_be);
    last_bytes = read_byte_count(split_dw_rest_q, last_enables[7:4], last_enables[3:0]);
    middle_bytes = read_byte_count(split_piece_dw_q, middle_enables[7:4], middle_enables[3:0]);
    next_last = (split_dw_rest_q <= split_piece_dw_q);
    next_dw = next_last ? split_dw_rest_q : split_piece_dw_q;
    next_bytes = next_last ? last_bytes : middle_bytes;
    next_dw_rest = next_last ? '0 : split_dw_rest_q - split_piece_dw_q;
  end

  // Piece to issue
  always_comb begin
    logic [7:0] enables;
    piece_dw = split_cur_dw_q;
    piece_last = split_cur_last_q;
    piece_bytes = split_cur_bytes_q;
    enables = piece_enables(piece_dw, split_first_q, piece_last, split_req_q.hdr.first_be,
                            split_req_q.hdr.last_be);
    piece_first_be = enables[7:4];
    piece_last_be = enables[3:0];
    if (split_is_read_q) begin
      piece_start = {split_addr_lo_q[6:2], first_byte_offset(piece_first_be)};
    end else begin
      piece_start = split_addr_lo_q[6:0];
    end
    piece_addr             = {split_req_q.hdr.addr[63:12], split_addr_lo_q[11:2], 2'b00};

    piece_out              = '0;
    piece_out.hdr          = split_req_q.hdr;
    piece_out.hdr.fmt      = {1'b0, split_req_q.hdr.fmt[1], piece_addr[63:32] != '0};
    piece_out.hdr.td       = 1'b0;
    piece_out.hdr.ep       = 1'b0;
    piece_out.hdr.length   = piece_dw[9:0];
    piece_out.hdr.req_id   = cfg_trk_cpl.bdf;
    piece_out.hdr.tag      = TAG_W'(alloc_tag);
    piece_out.hdr.first_be = piece_first_be;
    piece_out.hdr.last_be  = piece_last_be;
    piece_out.hdr.addr     = piece_addr;
    piece_out.stamp        = oqx_trk_seq_count;
    piece_out.operand      = split_req_q.operand;
  end

  // Allocation from tags that are free; tags past 255 need 10-bit tags. The pick is
  // registered, so a piece goes out with a tag chosen the cycle before. A free tag stays
  // free until we issue it, and the held tag is kept out of the next picks. A lower tag
  // that comes free replaces the held one, so the lowest free tag still goes first.
  always_comb begin
    for (int t = 0; t < N_TAG; t++) begin
      alloc_request[t] = !tag_alloc_q[t] && (t < BASE_TAGS || cfg_trk_cpl.ext_tag_en) &&
                         !(alloc_valid_q && alloc_tag_q == TAG_IDX_W'(t));
    end
  end

  edy_np_pick #(
      .N(N_TAG)
  ) u_alloc_pick (
      .clk         (clk),
      .rst_n       (rst_n),
      .pick_request(alloc_request),
      .pick_take   (pick_take),
      .pick_valid  (pick_valid),
      .pick_index  (pick_tag),
      /* verilator lint_off PINCONNECTEMPTY */
      .pick_any    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // A held tag past 255 is given back when 10-bit tags are turned off
  assign alloc_valid = alloc_valid_q && (32'(alloc_tag_q) < BASE_TAGS || cfg_trk_cpl.ext_tag_en);
  assign alloc_tag   = alloc_tag_q;
  assign pick_take   = pick_valid && (!alloc_valid || issue || pick_tag < alloc_tag_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_valid_q <= 1'b0;
      alloc_tag_q   <= '0;
    end else if (!alloc_valid || issue || pick_take) begin
      alloc_valid_q <= pick_valid;
      alloc_tag_q   <= pick_tag;
    end
  end

  // Splitter decisions
  assign split_atomic = split_engine_q || (split_req_q.kind == KIND_FETCHADD) ||
                        (split_req_q.kind == KIND_SWAP) || (split_req_q.kind == KIND_CAS);
  assign split_expired = (split_age_q >= AGE_EXPIRED) || err_trk_cpl_down;

  // The token state of the previous piece is read through a register. It changes only
  // while a service stage holds that piece, so we stall then and for one cycle after.
  always_comb begin
    prev_busy = svc_valid_q && (svc_tag_q == split_prev_q);
    for (int k = 0; k < 3; k++) begin
      if (stage_valid_q[k] && stage_tag_q[k] == split_prev_q) prev_busy = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_wait_q    <= 1'b0;
      prev_discard_q <= 1'b0;
      prev_busy_q    <= 1'b0;
    end else begin
      prev_wait_q    <= !load && !issue && tag_token_wait_q[split_prev_q];
      prev_discard_q <= tag_token_discard_q[split_prev_q];
      prev_busy_q    <= prev_busy && !load && !issue;
    end
  end

  assign prev_waiting = !split_first_q && prev_wait_q;
  assign prev_ended = prev_waiting && prev_discard_q;
  assign split_stall = !split_first_q && (prev_busy || prev_busy_q);
  assign split_cut = split_valid_q && !split_stall && (split_expired || prev_ended);

  // Tagless completer abort: nothing issued yet, or the rest after a piece already served
  assign split_abort_req = split_cut && !split_orphan_q && !prev_ended && !err_trk_req_down &&
                           (split_first_q || prev_waiting);
  // With nothing issued the abort takes an open slot of the abort path, else it follows the
  // served pieces on the command port
  // An abort for a request that expired waits until its timeout can be logged
  assign own_log = split_abort_req && (split_age_q >= AGE_EXPIRED) && !err_trk_cpl_down;
  assign own_abort_go = split_abort_req && (!own_log || split_log_ok);
  assign split_abort_fire = own_abort_go &&
                            (split_first_q ? abt_lane_free : (!svc_valid_q && rw_trk_cmd_ready));

  // The service holds its command stage while a tail abort is due. The flag is made from
  // flops and the far side's down input only, because the issue logic behind split_abort_go
  // is too deep for a flop that every service move reads. It can rise a cycle before the
  // abort goes, while the stall on the previous piece clears.
  assign split_tail_wait = split_valid_q && prev_waiting && !prev_discard_q && !split_orphan_q &&
                           (err_trk_cpl_down || (split_age_q >= AGE_EXPIRED && split_log_ok));

  assign issue = split_valid_q && !split_stall && !split_expired && !prev_ended && alloc_valid &&
                 (np_fifo_count < 2'd2);

  assign split_done = (issue && piece_last) ||
                      (split_cut && (!split_abort_req || split_abort_fire));
  // The request is finished here unless a served piece will finish it
  assign split_done_request = split_cut && (split_first_q || prev_waiting);

  always_comb begin
    own_abort_cmd                    = '0;
    own_abort_cmd.action             = ACT_END;
    own_abort_cmd.status             = CPL_CA;
    own_abort_cmd.no_stamp           = 1'b1;
    own_abort_cmd.rec.req_id         = split_req_q.hdr.req_id;
    own_abort_cmd.rec.tag            = split_req_q.hdr.tag;
    own_abort_cmd.rec.tc             = split_req_q.hdr.tc;
    own_abort_cmd.rec.attr           = split_req_q.hdr.attr;
    own_abort_cmd.rec.orig_remaining = split_remaining_q;
    own_abort_cmd.rec.win            = split_req_q.win;
    own_abort_cmd.rec.atomic         = split_atomic;
    own_abort_cmd.rec.engine         = split_engine_q;
    own_abort_cmd.rec.locked         = split_locked_q;
    own_abort_cmd.rec.lock_idx       = split_lock_idx_q;
    if (split_first_q && split_is_read_q) begin
      own_abort_cmd.rec.start_addr = {
        split_addr_lo_q[6:2], first_byte_offset(split_req_q.hdr.first_be)
      };
    end else begin
      own_abort_cmd.rec.start_addr = {split_addr_lo_q[6:2], 2'b00};
    end
  end

  // A buffered request that has expired behind a held splitter is answered from the
  // buffer, ahead of the request in the splitter. Nothing of it has left, so it needs
  // one tagless abort on the abort path and no tag. It waits while the splitter issues or
  // finishes a request, because both use the same outputs toward the tracker.
  assign pass_index = !(inbuf_valid_q[0] && inbuf_q[0].lck.req.age >= AGE_EXPIRED);
  assign pass_entry = inbuf_q[pass_index];
  assign pass_req   = pass_entry.lck.req;

  always_comb begin
    pass_cmd                    = '0;
    pass_cmd.action             = ACT_END;
    pass_cmd.status             = CPL_CA;
    pass_cmd.no_stamp           = 1'b1;
    pass_cmd.rec.req_id         = pass_req.hdr.req_id;
    pass_cmd.rec.tag            = pass_req.hdr.tag;
    pass_cmd.rec.tc             = pass_req.hdr.tc;
    pass_cmd.rec.attr           = pass_req.hdr.attr;
    pass_cmd.rec.orig_remaining = request_bytes(pass_req.kind, length_dw(pass_req.hdr.length),
                                                pass_req.hdr.first_be, pass_req.hdr.last_be);
    pass_cmd.rec.win            = pass_req.win;
    pass_cmd.rec.atomic         = pass_entry.engine || (pass_req.kind == KIND_FETCHADD) ||
                                  (pass_req.kind == KIND_SWAP) || (pass_req.kind == KIND_CAS);
    pass_cmd.rec.engine         = pass_entry.engine;
    pass_cmd.rec.locked         = pass_entry.lck.locked;
    pass_cmd.rec.lock_idx       = pass_entry.lck.lock_idx;
    if (pass_req.kind == KIND_MRD) begin
      pass_cmd.rec.start_addr = {pass_req.hdr.addr[6:2], first_byte_offset(pass_req.hdr.first_be)};
    end else begin
      pass_cmd.rec.start_addr = {pass_req.hdr.addr[6:2], 2'b00};
    end
  end

  assign pass_valid = split_valid_q && !split_cut && !issue && !err_trk_cpl_down &&
                      inbuf_valid_q[pass_index] && (pass_req.age >= AGE_EXPIRED);
  assign pass_orphan = inbuf_orphan_q[pass_index] || err_trk_req_down;
  assign pass_go = pass_valid && !pass_orphan && split_log_ok;
  assign pass_fire = pass_valid && (pass_orphan || (split_log_ok && abt_lane_free));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_valid_q     <= 1'b0;
      split_req_q       <= '0;
      split_age_q       <= '0;
      split_locked_q    <= 1'b0;
      split_engine_q    <= 1'b0;
      split_lock_idx_q  <= '0;
      split_orphan_q    <= 1'b0;
      split_first_q     <= 1'b0;
      split_prev_q      <= '0;
      split_dw_rest_q   <= '0;
      split_addr_lo_q   <= '0;
      split_remaining_q <= '0;
      split_piece_dw_q  <= '0;
      split_cur_dw_q    <= '0;
      split_cur_last_q  <= 1'b0;
      split_cur_bytes_q <= '0;
      split_is_read_q   <= 1'b0;
    end else begin
      if (load) begin
        split_valid_q     <= 1'b1;
        split_req_q       <= head_req;
        split_age_q       <= aged(inbuf_q[0], age_tick_q).lck.req.age;
        split_locked_q    <= inbuf_q[0].lck.locked;
        split_engine_q    <= inbuf_q[0].engine;
        split_lock_idx_q  <= inbuf_q[0].lck.lock_idx;
        split_orphan_q    <= inbuf_orphan_q[0] || err_trk_req_down;
        split_first_q     <= 1'b1;
        split_dw_rest_q   <= load_dw_rest;
        split_addr_lo_q   <= {head_req.hdr.addr[11:2], 2'b00};
        split_remaining_q <= accept_total;
        split_piece_dw_q  <= accept_piece_dw;
        split_cur_dw_q    <= load_dw;
        split_cur_last_q  <= load_last;
        split_cur_bytes_q <= load_bytes;
        split_is_read_q   <= (head_req.kind == KIND_MRD);
      end else begin
        if (split_done) begin
          split_valid_q <= 1'b0;
        end
        if (age_tick_q && split_age_q < AGE_EXPIRED) begin
          split_age_q <= split_age_q + 1'b1;
        end
        if (err_trk_req_down) begin
          split_orphan_q <= 1'b1;
        end
        if (issue) begin
          split_first_q     <= 1'b0;
          split_prev_q      <= alloc_tag;
          split_dw_rest_q   <= next_dw_rest;
          split_addr_lo_q   <= split_addr_lo_q + {piece_dw[9:0], 2'b00};
          split_remaining_q <= split_remaining_q - piece_bytes;
          split_cur_dw_q    <= next_dw;
          split_cur_last_q  <= next_last;
          split_cur_bytes_q <= next_bytes;
        end
      end
    end
  end

  // Requests toward the far egress; withdrawn when the far side goes down
  assign np_fifo_clear = err_trk_cpl_down;
  assign trk_tx_np_valid = np_fifo_head_valid[0] && !err_trk_cpl_down;
  assign trk_tx_np = np_fifo_head[0];
  assign np_fifo_pop = {1'b0, trk_tx_np_valid && tx_trk_np_ready};

  edy_np_fifo2 #(
      .WIDTH($bits(np_out_t)),
      .DEPTH(2)
  ) u_np_fifo (
      .clk            (clk),
      .rst_n          (rst_n),
      .fifo_clear     (np_fifo_clear),
      .fifo_push      (issue),
      .fifo_wdata     (piece_out),
      .fifo_pop       (np_fifo_pop),
      .fifo_head_valid(np_fifo_head_valid),
      .fifo_head      (np_fifo_head),
      .fifo_count     (np_fifo_count)
  );

  // Toward the tracker
  assign split_issue    = issue;
  assign split_tag      = alloc_tag;
  assign split_age      = split_age_q;
  assign split_orphan   = split_orphan_q || err_trk_req_down;
  assign split_head     = split_first_q || prev_waiting;
  assign split_lead     = split_first_q || pass_valid;
  assign split_last     = piece_last;
  assign split_prev     = split_prev_q;
  assign split_link     = split_valid_q && !split_first_q && issue;
  assign split_cut_done = split_valid_q && !split_first_q && split_done && split_cut;
  assign split_cut_mark = !prev_ended;
  assign own_finished   = split_done && split_done_request;
  assign split_finished = own_finished || pass_fire;
  assign split_win      = pass_valid ? pass_entry.lck.req.win : split_req_q.win;
  assign split_counted  = pass_valid ? !pass_entry.lck.req.lut_hit : !split_req_q.lut_hit;
  assign split_locked   = pass_valid ? pass_entry.lck.locked : split_locked_q;
  assign split_engine   = pass_valid ? pass_entry.engine : split_engine_q;
  assign split_lock_idx = pass_valid ? pass_entry.lck.lock_idx : split_lock_idx_q;
  assign split_abort_go = own_abort_go || pass_go;
  assign split_log      = own_log || (pass_valid && !pass_orphan);
  assign split_abort_cmd = pass_valid ? pass_cmd : own_abort_cmd;
  assign split_busy     = split_valid_q || (np_fifo_count != '0) || (inbuf_valid_q != '0);

  always_comb begin
    split_record                = '0;
    split_record.req_id         = split_req_q.hdr.req_id;
    split_record.tag            = split_req_q.hdr.tag;
    split_record.tc             = split_req_q.hdr.tc;
    split_record.attr           = split_req_q.hdr.attr;
    split_record.orig_remaining = split_remaining_q;
    split_record.start_addr     = piece_start;
    split_record.piece_bytes    = piece_bytes[9:0];
    split_record.win            = split_req_q.win;
    split_record.atomic         = split_atomic;
    split_record.engine         = split_engine_q;
    split_record.locked         = split_locked_q;
    split_record.lock_idx       = split_lock_idx_q;
  end

endmodule
