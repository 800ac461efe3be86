// Types shared by the tracker and the completion rewriter of one request path
package edy_np_pkg;
  import edy_pkg::*;

  localparam int unsigned SLOT_ROWS = 9;
  localparam int unsigned PIECE_MAX_BYTES = 512;
  localparam int unsigned FRAG_DW = 5;
  localparam int unsigned FRAG_W = FRAG_DW * 32;
  localparam int unsigned SLOT_ROW_W = 4;
  localparam int unsigned BYTE_POS_W = 11;
  // Engine completions that may pass a waiting tracker command
  localparam int unsigned ENGINE_END_RUN = 4;
  // Rows owed to the egress: a full row queue, the read pipe and the piece in progress
  localparam int unsigned OWED_MAX = 8 + 1 + SLOT_ROWS;
  localparam int unsigned OWED_W = $clog2(OWED_MAX + 1);

  // What the rewriter makes of one piece
  typedef enum logic [1:0] {
    ACT_FORWARD,
    ACT_END,
    ACT_DROP
  } rw_action_e;

  // Rewrite record of a piece, kept per tag. An atomic is answered with the
  // AtomicOp completion shape, and an engine piece is the read of an emulated
  // atomic, whose data goes to the atomic engine. A locked piece holds lock_idx.
  typedef struct packed {
    logic [15:0]           req_id;
    logic [TAG_W-1:0]      tag;
    logic [2:0]            tc;
    logic [2:0]            attr;
    logic [12:0]           orig_remaining;
    logic [6:0]            start_addr;
    logic [9:0]            piece_bytes;
    logic [WIN_IDX_W-1:0]  win;
    logic                  atomic;
    logic                  engine;
    logic                  locked;
    logic [LOCK_IDX_W-1:0] lock_idx;
  } np_record_t;

  // The fields of a record that the completion lanes, the lock release and the in-flight
  // counts read every cycle stay in flops per tag
  typedef struct packed {
    logic [6:0]            start_addr;
    logic [WIN_IDX_W-1:0]  win;
    logic                  atomic;
    logic                  engine;
    logic [LOCK_IDX_W-1:0] lock_idx;
  } np_tag_info_t;

  // The rest is read only by tag when a piece is answered, and lives in the record RAM
  typedef struct packed {
    logic [15:0]      req_id;
    logic [TAG_W-1:0] tag;
    logic [2:0]       tc;
    logic [2:0]       attr;
    logic [12:0]      orig_remaining;
    logic [9:0]       piece_bytes;
    logic             locked;
  } np_reply_t;

  // Each half takes only its own fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic np_tag_info_t record_info(input np_record_t record);
    np_tag_info_t info;
    info.start_addr = record.start_addr;
    info.win        = record.win;
    info.atomic     = record.atomic;
    info.engine     = record.engine;
    info.lock_idx   = record.lock_idx;
    return info;
  endfunction

  function automatic np_reply_t record_reply(input np_record_t record);
    np_reply_t reply;
    reply.req_id         = record.req_id;
    reply.tag            = record.tag;
    reply.tc             = record.tc;
    reply.attr           = record.attr;
    reply.orig_remaining = record.orig_remaining;
    reply.piece_bytes    = record.piece_bytes;
    reply.locked         = record.locked;
    return reply;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic np_record_t record_join(input np_tag_info_t info, input np_reply_t reply);
    np_record_t record;
    record.req_id         = reply.req_id;
    record.tag            = reply.tag;
    record.tc             = reply.tc;
    record.attr           = reply.attr;
    record.orig_remaining = reply.orig_remaining;
    record.start_addr     = info.start_addr;
    record.piece_bytes    = reply.piece_bytes;
    record.win            = info.win;
    record.atomic         = info.atomic;
    record.engine         = info.engine;
    record.locked         = reply.locked;
    record.lock_idx       = info.lock_idx;
    return record;
  endfunction

  // A request entering the splitter, from the lock stage or the atomic engine
  typedef struct packed {
    lck_req_t lck;
    logic     engine;
    logic     orphan;
  } split_in_t;

  // Read data of an emulated atomic, from the rewriter to the atomic engine
  typedef struct packed {
    logic [LOCK_IDX_W-1:0] lock_idx;
    logic                  poisoned;
    row_t                  row;
  } atm_data_t;

  // Completion of an emulated atomic toward the requester, through the rewriter
  typedef struct packed {
    np_record_t   rec;
    cpl_status_e  status;
    logic         no_stamp;
    logic         poisoned;
    logic [127:0] data;
  } atm_cpl_t;

  // One piece handed to the rewriter
  typedef struct packed {
    rw_action_e       action;
    np_record_t       rec;
    logic [TAG_W-1:0] slot;
    cpl_status_e      status;
    logic             poisoned;
    logic             no_stamp;
    logic             head_frag;
    logic             tail_frag;
    logic             abort_tail;
  } rw_cmd_t;

  // A data-less completer abort for a read that has sent nothing yet
  typedef struct packed {
    np_record_t  rec;
    cpl_status_e status;
  } rw_abort_t;

  // Reassembly writes for the rows that the rewriter registered last cycle. The data
  // of a native atomic is moved from where its completion's lower address put it
  // (row_src, frag_src) to the dwords of the request's address (row_dest, frag_offset).
  typedef struct packed {
    logic [ROWS_PER_SLOT-1:0] row_valid;
    logic [TAG_W-1:0]         row_slot;
    logic [SLOT_ROW_W-1:0]    row_first;
    logic                     row_native;
    logic [3:0]               row_src;
    logic [3:0]               row_dest;
    logic                     frag_valid;
    logic                     frag_tail;
    logic [TAG_W-1:0]         frag_slot;
    logic [3:0]               frag_offset;
    logic [3:0]               frag_src;
    logic [2:0]               frag_count;
  } rw_wr_t;

  // A fragment as stored: dword 0 lands at frag_offset of its first row
  typedef struct packed {
    logic [3:0]        offset;
    logic [2:0]        count;
    logic [FRAG_W-1:0] data;
  } rw_frag_t;

  // Outcome of the checks on one completion header
  typedef struct packed {
    logic        known;
    logic        consume;
    logic        write;
    logic        final_cpl;
    logic        status_end;
    cpl_status_e status;
    logic        bad_end;
    logic        log;
    err_type_e   log_type;
    logic [9:0]  bytes;
  } chk_result_t;

  // What one parser lane did to a tag, slot 0 before slot 1
  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] tag;
    logic             hdr_update;
    chk_result_t      result;
    logic             eop;
    logic             land;
    logic             eop_end;
    logic             far_close;
    logic             poisoned;
    logic             frag;
    logic             frag_tail;
    logic [9:0]       new_remaining;
    logic [9:0]       new_rel_next;
  } slot_event_t;

  // An emulated atomic after its write was numbered, waiting for the write to leave
  typedef struct packed {
    np_record_t       rec;
    logic [127:0]     data;
    logic             poisoned;
    logic             wait_sent;
    seq_t             seq;
    logic             orphan;
    logic             far_down;
    logic [AGE_W-1:0] age;
  } atm_wait_t;

endpackage
