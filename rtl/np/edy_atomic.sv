// Atomic engine of one request path: AtomicOps through a window that run as a locked
// read-modify-write. Each atomic lives in the entry of its lock entry while it reads the
// target through the tracker and computes, so as many run at once as there are locks.
// Its posted write is numbered as the far egress takes it and the lock is released in
// the next cycle. The atomic then waits in the completion queue until the write has left,
// so the requester never sees an old value that the far node does not hold yet. An
// atomic that times out before its write is numbered writes nothing and leaves through
// the abort exit. The request fields and old values of the entries sit in one-port RAMs,
// and only the state, age, flags and the dword offset of each entry stay in flops.
module edy_atomic
  import edy_pkg::*;
  import edy_np_pkg::*;
#(
    parameter  int unsigned N_LOCK     = N_LOCK_DEF,
    localparam int unsigned LOCK_SEL_W = $clog2(N_LOCK)
) (
    input logic clk,
    input logic rst_n,

    // Emulated atomics from the lock stage, which always hold their lock
    input  logic     lck_atm_valid,
    input  lck_req_t lck_atm,
    output logic     atm_lck_ready,

    // Reads through the tracker, their data, and reads that ended without data
    output logic                   atm_trk_rd_valid,
    output split_in_t              atm_trk_rd,
    input  logic                   trk_atm_rd_ready,
    input  logic                   rw_atm_data_valid,
    input  atm_data_t              rw_atm_data,
    input  logic      [N_LOCK-1:0] trk_atm_end,

    // Writes toward the far egress, numbered by the ordering queue
    output logic      atm_tx_post_valid,
    output post_hdr_t atm_tx_post_hdr,
    output row_t      atm_tx_post_row,
    input  logic      tx_atm_post_ready,
    output logic      atm_oq_seq_take,
    input  seq_t      oq_atm_seq,
    input  seq_t      tx_atm_posted_sent,

    output logic                  atm_lck_rel_valid,
    output logic [LOCK_IDX_W-1:0] atm_lck_rel_idx,

    // Completions toward the requester, through the rewriter
    output logic                       atm_rw_cpl_valid,
    output atm_cpl_t                   atm_rw_cpl,
    input  logic                       rw_atm_cpl_ready,
    output logic                       atm_trk_done,
    output logic       [WIN_IDX_W-1:0] atm_trk_done_win,
    output logic                       atm_trk_done_lut,
    output logic                       atm_trk_log,
    input  logic                       trk_atm_log_ok,

    input  logic [15:0] cfg_atm_bdf,
    input  logic        age_tick,
    input  logic        err_atm_req_down,
    input  logic        err_atm_cpl_down,
    output logic        atm_flush_done
);

  typedef enum logic [2:0] {
    ATM_IDLE,
    ATM_ISSUE,
    ATM_READ,
    ATM_DATA,
    ATM_BUSY
  } atm_state_e;

  // What an entry keeps of its request, operands already split by operation
  typedef struct packed {
    logic [15:0]          req_id;
    logic [TAG_W-1:0]     tag;
    logic [2:0]           tc;
    logic [2:0]           attr;
    logic [63:0]          addr;
    atomic_op_e           op;
    atomic_size_e         size;
    logic [127:0]         operand;
    logic [127:0]         compare;
    logic [WIN_IDX_W-1:0] win;
    logic                 lut_hit;
  } atm_entry_t;

  // Operand size in dwords
  function automatic logic [2:0] size_dw(input atomic_size_e size);
    case (size)
      ATOMIC_32: return 3'd1;
      ATOMIC_64: return 3'd2;
      default:   return 3'd4;
    endcase
  endfunction

  function automatic logic [127:0] size_mask(input atomic_size_e size);
    case (size)
      ATOMIC_32: return {96'd0, {32{1'b1}}};
      ATOMIC_64: return {64'd0, {64{1'b1}}};
      default:   return {128{1'b1}};
    endcase
  endfunction

  function automatic logic [AGE_W-1:0] age_step(input logic [AGE_W-1:0] age, input logic tick);
    return (tick && age < AGE_EXPIRED) ? age + 1'b1 : age;
  endfunction

  if (N_LOCK < N_LOCK_MIN || N_LOCK > N_LOCK_MAX || (N_LOCK & (N_LOCK - 1)) != 0) begin : g_lock_check
    $error("edy_atomic: N_LOCK must be a power of two in range");
  end

  // Entry of a new atomic

  atm_entry_t                  accept_entry;
  logic                        accept;
  logic       [LOCK_SEL_W-1:0] accept_idx;

  // The atomic from the lock stage enters a register first, so the lock stage's flops drive
  // nothing but its D pins. Here and in every register after it, a request takes the tick and
  // the requester's down input of each cycle it spends there, the cycle it leaves included.
  logic     accept_q;
  /* verilator lint_off UNUSEDSIGNAL */
  lck_req_t lck_atm_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= 1'b0;
    end else begin
      accept_q <= lck_atm_valid;
    end
  end

  always_ff @(posedge clk) begin
    lck_atm_q         <= lck_atm;
    lck_atm_q.orphan  <= lck_atm.orphan || err_atm_req_down;
    lck_atm_q.req.age <= age_step(lck_atm.req.age, age_tick);
  end

  assign atm_lck_ready = 1'b1;
  assign accept = accept_q;
  assign accept_idx = LOCK_SEL_W'(lck_atm_q.lock_idx);

  // A CAS carries the compare value first and the swap value second
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    np_req_t request;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [10:0] len;
    request = lck_atm_q.req;
    len = length_dw(request.hdr.length);
    accept_entry = '0;
    accept_entry.req_id = request.hdr.req_id;
    accept_entry.tag = request.hdr.tag;
    accept_entry.tc = request.hdr.tc;
    accept_entry.attr = request.hdr.attr;
    accept_entry.addr = request.hdr.addr;
    accept_entry.win = request.win;
    accept_entry.lut_hit = request.lut_hit;
    case (request.kind)
      KIND_SWAP: accept_entry.op = ATOMIC_SWAP;
      KIND_CAS:  accept_entry.op = ATOMIC_CAS;
      default:   accept_entry.op = ATOMIC_FETCHADD;
    endcase
    if (request.kind == KIND_CAS) begin
      case (len)
        11'd2: begin
          accept_entry.size    = ATOMIC_32;
          accept_entry.compare = {96'b0, request.operand[31:0]};
          accept_entry.operand = {96'b0, request.operand[63:32]};
        end
        11'd4: begin
          accept_entry.size    = ATOMIC_64;
          accept_entry.compare = {64'b0, request.operand[63:0]};
          accept_entry.operand = {64'b0, request.operand[127:64]};
        end
        default: begin
          accept_entry.size    = ATOMIC_128;
          accept_entry.compare = request.operand[127:0];
          accept_entry.operand = request.operand[255:128];
        end
      endcase
    end else if (len == 11'd1) begin
      accept_entry.size    = ATOMIC_32;
      accept_entry.operand = {96'b0, request.operand[31:0]};
    end else begin
      accept_entry.size    = ATOMIC_64;
      accept_entry.operand = {64'b0, request.operand[63:0]};
    end
  end

  // Per-entry state

  atm_state_e [    N_LOCK-1:0]            state_q;
  logic       [    N_LOCK-1:0][AGE_W-1:0] age_q;
  logic       [    N_LOCK-1:0]            orphan_q;
  logic       [    N_LOCK-1:0][      3:0] offset_q;
  logic       [    N_LOCK-1:0]            poisoned_q;
  logic       [    N_LOCK-1:0]            rel_pending_q;

  logic       [    N_LOCK-1:0]            issue_request;
  logic       [    N_LOCK-1:0]            compute_request;
  logic                                   issue_load;
  logic       [LOCK_SEL_W-1:0]            issue_idx;
  logic                                   issue_any;
  logic                                   compute_load;
  logic       [LOCK_SEL_W-1:0]            compute_idx;
  logic                                   compute_any;
  logic                                   write_fire;
  logic       [LOCK_SEL_W-1:0]            write_idx;
  logic                                   pending_release;
  logic       [LOCK_SEL_W-1:0]            pending_idx;
  logic                                   data_valid_q;
  logic       [LOCK_SEL_W-1:0]            data_idx;
  logic       [    N_LOCK-1:0]            late_request;
  logic                                   late_any;
  logic       [LOCK_SEL_W-1:0]            late_idx;
  logic                                   exit_fire;
  logic       [LOCK_SEL_W-1:0]            exit_idx;

  logic       [    N_LOCK-1:0]            busy;
  logic       [    N_LOCK-1:0][AGE_W-1:0] age_stepped;
  logic       [    N_LOCK-1:0]            orphan_marked;

  // Entry reads in flight toward the read register and the ALU register
  logic                                   issue_fetch;
  logic                                   issue_fetch_q;
  logic       [LOCK_SEL_W-1:0]            issue_fetch_idx_q;
  logic                                   compute_fetch;
  logic                                   compute_fetch_q;
  logic       [LOCK_SEL_W-1:0]            compute_fetch_idx_q;
  logic                                   late_fetch;
  logic                                   late_fetch_q;
  logic       [LOCK_SEL_W-1:0]            late_fetch_idx_q;
  logic                                   late_load;
  logic                                   cplq_abort_ready;
  atm_entry_t                             entry_rdata;
  logic       [         127:0]            old_rdata;
  logic                                   read_valid_q;
  logic                                   alu_valid_q;
  logic                                   sum_valid_q;
  logic                                   result_valid_q;
  logic                                   late_valid_q;

  // Age and mark of each entry after this cycle, also taken by the reads of an entry
  always_comb begin
    for (int e = 0; e < N_LOCK; e++) begin
      age_stepped[e]   = age_step(age_q[e], age_tick);
      orphan_marked[e] = orphan_q[e] || err_atm_req_down;
    end
  end

  // An entry whose read is in flight is not read again
  always_comb begin
    for (int e = 0; e < N_LOCK; e++) begin
      busy[e] = (state_q[e] != ATM_IDLE);
      issue_request[e] = (state_q[e] == ATM_ISSUE) &&
                         !(issue_fetch_q && issue_fetch_idx_q == LOCK_SEL_W'(e));
      compute_request[e] = (state_q[e] == ATM_DATA) &&
                           !(compute_fetch_q && compute_fetch_idx_q == LOCK_SEL_W'(e)) &&
                           !(late_fetch_q && late_fetch_idx_q == LOCK_SEL_W'(e));
      late_request[e] = compute_request[e] && (age_q[e] >= AGE_EXPIRED);
    end
  end

  // Lowest index first
  always_comb begin
    issue_any = 1'b0;
    issue_idx = '0;
    compute_any = 1'b0;
    compute_idx = '0;
    late_any = 1'b0;
    late_idx = '0;
    pending_release = 1'b0;
    pending_idx = '0;
    for (int e = N_LOCK - 1; e >= 0; e--) begin
      if (issue_request[e]) begin
        issue_any = 1'b1;
        issue_idx = LOCK_SEL_W'(e);
      end
      if (compute_request[e]) begin
        compute_any = 1'b1;
        compute_idx = LOCK_SEL_W'(e);
      end
      if (late_request[e]) begin
        late_any = 1'b1;
        late_idx = LOCK_SEL_W'(e);
      end
      if (rel_pending_q[e]) begin
        pending_release = !write_fire;
        pending_idx = LOCK_SEL_W'(e);
      end
    end
  end

  // The rewriter registers the read's row. We take the target bytes out of it, the 16-byte
  // block of the address and then the operand's dword within it, and register only those.
  logic [127:0] data_old;
  logic [127:0] data_old_q;
  logic         data_poisoned_q;

  always_comb begin
    logic [  5:2] offset;
    logic [127:0] block;
    offset   = offset_q[LOCK_SEL_W'(rw_atm_data.lock_idx)];
    block    = rw_atm_data.row[128*offset[5:4]+:128];
    data_old = block >> {offset[3:2], 5'b0};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_q <= 1'b0;
    end else begin
      data_valid_q <= rw_atm_data_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rw_atm_data_valid) begin
      data_idx        <= LOCK_SEL_W'(rw_atm_data.lock_idx);
      data_poisoned_q <= rw_atm_data.poisoned;
      data_old_q      <= data_old;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= '{default: ATM_IDLE};
      age_q         <= '0;
      orphan_q      <= '0;
      poisoned_q    <= '0;
      rel_pending_q <= '0;
    end else begin
      for (int e = 0; e < N_LOCK; e++) begin
        logic [LOCK_SEL_W-1:0] index;
        index = LOCK_SEL_W'(e);

        if (state_q[e] != ATM_IDLE) begin
          age_q[e] <= age_stepped[e];
        end
        if (err_atm_req_down) begin
          orphan_q[e] <= 1'b1;
        end

        if (issue_load && issue_fetch_idx_q == index) begin
          state_q[e] <= ATM_READ;
        end
        if (data_valid_q && data_idx == index) begin
          state_q[e]    <= ATM_DATA;
          poisoned_q[e] <= data_poisoned_q;
        end
        if (trk_atm_end[e] || (exit_fire && exit_idx == index)) begin
          rel_pending_q[e] <= 1'b1;
        end
        if ((compute_load && compute_fetch_idx_q == index) ||
            (late_load && late_fetch_idx_q == index)) begin
          state_q[e] <= ATM_BUSY;
        end

        // The lock entry goes back with the write numbered, or later when the atomic was
        // aborted or its read ended
        if ((write_fire && write_idx == index) || (pending_release && pending_idx == index)) begin
          state_q[e]       <= ATM_IDLE;
          rel_pending_q[e] <= 1'b0;
        end

        if (accept && accept_idx == index) begin
          state_q[e]  <= ATM_ISSUE;
          age_q[e]    <= age_step(lck_atm_q.req.age, age_tick);
          orphan_q[e] <= lck_atm_q.orphan || err_atm_req_down;
        end
      end
    end
  end

  // The offset picks the old value out of the read's row in the cycle the data
  // arrives, when the entry RAM may be busy, so it stays in flops
  always_ff @(posedge clk) begin
    for (int e = 0; e < N_LOCK; e++) begin
      if (accept && accept_idx == LOCK_SEL_W'(e)) begin
        offset_q[e] <= accept_entry.addr[5:2];
      end
    end
  end

  // Entry and old-value RAMs. The accept cannot wait, so it writes the entry RAM
  // ahead of any read, and the arriving old value likewise writes the old-value
  // RAM. A read goes out only in a cycle its RAM is not written, the ALU's read
  // ahead of the tracker's. Each lands in its register in the next cycle if that
  // register is free then, and is otherwise dropped and made again. The late register is
  // read for in every cycle in which the abort exit can take an atomic, so that it passes
  // one timed-out entry per cycle.
  assign compute_fetch = compute_any && !accept && !data_valid_q &&
                         !(alu_valid_q && sum_valid_q && result_valid_q);
  assign late_fetch = late_any && !accept && !compute_fetch && (!late_valid_q || cplq_abort_ready);
  assign issue_fetch = issue_any && !accept && !compute_fetch && !late_fetch &&
                       (!read_valid_q || trk_atm_rd_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_fetch_q       <= 1'b0;
      issue_fetch_idx_q   <= '0;
      compute_fetch_q     <= 1'b0;
      compute_fetch_idx_q <= '0;
      late_fetch_q        <= 1'b0;
      late_fetch_idx_q    <= '0;
    end else begin
      issue_fetch_q   <= issue_fetch;
      compute_fetch_q <= compute_fetch;
      if (issue_fetch) begin
        issue_fetch_idx_q <= issue_idx;
      end
      if (compute_fetch) begin
        compute_fetch_idx_q <= compute_idx;
      end
      late_fetch_q <= late_fetch;
      if (late_fetch) begin
        late_fetch_idx_q <= late_idx;
      end
    end
  end

  edy_ram_sp #(
      .WIDTH($bits(atm_entry_t)),
      .DEPTH(N_LOCK)
  ) u_entry_ram (
      .clk      (clk),
      .ram_en   (accept || compute_fetch || late_fetch || issue_fetch),
      .ram_we   (accept),
      .ram_addr (accept ? accept_idx : (compute_fetch ? compute_idx :
                                        (late_fetch ? late_idx : issue_idx))),
      .ram_wdata(accept_entry),
      .ram_rdata(entry_rdata)
  );

  edy_ram_sp #(
      .WIDTH(128),
      .DEPTH(N_LOCK)
  ) u_old_ram (
      .clk      (clk),
      .ram_en   (data_valid_q || compute_fetch),
      .ram_we   (data_valid_q),
      .ram_addr (data_valid_q ? data_idx : compute_idx),
      .ram_wdata(data_old_q),
      .ram_rdata(old_rdata)
  );

  // Reads toward the tracker

  split_in_t read_q;
  split_in_t read_next;

  assign issue_load = issue_fetch_q && (!read_valid_q || trk_atm_rd_ready);

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    atm_entry_t source;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [2:0] dwords;
    source                         = entry_rdata;
    dwords                         = size_dw(source.size);
    read_next                      = '0;
    read_next.lck.req.hdr.fmt      = (source.addr[63:32] != '0) ? FMT_4DW_NODATA : FMT_3DW_NODATA;
    read_next.lck.req.hdr.typ      = TYPE_MEM;
    read_next.lck.req.hdr.tc       = source.tc;
    read_next.lck.req.hdr.attr     = source.attr;
    read_next.lck.req.hdr.length   = 10'(dwords);
    read_next.lck.req.hdr.req_id   = source.req_id;
    read_next.lck.req.hdr.tag      = source.tag;
    read_next.lck.req.hdr.first_be = 4'hF;
    read_next.lck.req.hdr.last_be  = (dwords == 3'd1) ? 4'h0 : 4'hF;
    read_next.lck.req.hdr.addr     = source.addr;
    read_next.lck.req.kind         = KIND_MRD;
    read_next.lck.req.dest         = DEST_CROSS;
    read_next.lck.req.win          = source.win;
    read_next.lck.req.lut_hit      = source.lut_hit;
    read_next.lck.req.age          = age_stepped[issue_fetch_idx_q];
    read_next.lck.locked           = 1'b1;
    read_next.lck.lock_idx         = LOCK_IDX_W'(issue_fetch_idx_q);
    read_next.engine               = 1'b1;
    read_next.orphan               = orphan_marked[issue_fetch_idx_q];
  end

  // A read held for the tracker keeps ageing and takes the down mark
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_q       <= '0;
    end else if (!read_valid_q || trk_atm_rd_ready) begin
      read_valid_q <= issue_fetch_q;
      read_q       <= read_next;
    end else begin
      read_q.lck.req.age <= age_step(read_q.lck.req.age, age_tick);
      read_q.orphan      <= read_q.orphan || err_atm_req_down;
    end
  end

  assign atm_trk_rd_valid = read_valid_q;
  assign atm_trk_rd       = read_q;

  // Compute. The operands are registered into the ALU, whose adds and compare are
  // registered in the sum stage. The result stage then holds the write's row and header
  // ready for the far egress, so the engine's outputs start from flops.

  typedef struct packed {
    logic [LOCK_SEL_W-1:0] idx;
    atm_entry_t            entry;
    logic [127:0]          old;
    logic                  poisoned;
    logic                  orphan;
    logic [AGE_W-1:0]      age;
  } atm_stage_t;

  // Header fields of the write that do not change while it waits
  typedef struct packed {
    logic [2:0]           fmt;
    logic [2:0]           tc;
    logic [2:0]           attr;
    logic [9:0]           length;
    logic [3:0]           last_be;
    logic [63:0]          addr;
    logic [WIN_IDX_W-1:0] win;
  } atm_post_t;

  atm_stage_t         alu_q;
  atm_stage_t         sum_q;
  atm_stage_t         result_q;
  logic [3:0][ 16:0] part_q;
  logic [3:0][ 16:0] part_carry_q;
  logic              sum_equal_q;
  logic               alu_move;
  logic               sum_move;
  logic       [127:0] sum_new;
  logic               sum_write;
  row_t               result_row_q;
  atm_post_t          result_post_q;
  logic               result_write_q;
  logic               result_fire;
  logic               cplq_full;
  logic               cplq_idle;
  logic               send_write;
  logic               post_ready_q;
  logic               cplq_full_next;
  logic               alu_free;
  logic               alu_exit;
  logic               sum_exit;
  logic               result_exit;
  logic               late_exit;
  logic               result_leave;

  // An atomic that times out in a stage leaves it sideways through the abort exit below,
  // so it never waits for the stage ahead, and it never reaches the result stage.
  assign alu_move     = alu_valid_q && (alu_q.age < AGE_EXPIRED) && (!sum_valid_q || sum_move);
  assign sum_move     = sum_valid_q && (sum_q.age < AGE_EXPIRED) && (!result_valid_q || result_leave);
  assign alu_free     = !alu_valid_q || alu_move || alu_exit;
  assign compute_load = compute_fetch_q && alu_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alu_valid_q <= 1'b0;
      alu_q       <= '0;
    end else if (alu_free) begin
      alu_valid_q    <= compute_fetch_q;
      alu_q.idx      <= compute_fetch_idx_q;
      alu_q.entry    <= entry_rdata;
      alu_q.old      <= old_rdata;
      alu_q.poisoned <= poisoned_q[compute_fetch_idx_q];
      alu_q.orphan   <= orphan_marked[compute_fetch_idx_q];
      alu_q.age      <= age_stepped[compute_fetch_idx_q];
    end else begin
      alu_q.orphan <= alu_q.orphan || err_atm_req_down;
      alu_q.age    <= age_step(alu_q.age, age_tick);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_q <= 1'b0;
      sum_q       <= '0;
    end else if (alu_move) begin
      sum_valid_q  <= 1'b1;
      sum_q        <= alu_q;
      sum_q.orphan <= alu_q.orphan || err_atm_req_down;
      sum_q.age    <= age_step(alu_q.age, age_tick);
    end else begin
      if (sum_move || sum_exit) begin
        sum_valid_q <= 1'b0;
      end
      sum_q.orphan <= sum_q.orphan || err_atm_req_down;
      sum_q.age    <= age_step(sum_q.age, age_tick);
    end
  end

  // Adds and compare. Each 16-bit part of the sum is added both without and with a carry
  // in, the latter as one add of the operands with a 1 below them, and the next stage
  // picks each part by the carry of the part below. A 32-bit add in one piece takes
  // most of a cycle here.
  always_ff @(posedge clk) begin
    if (alu_move) begin
      for (int p = 0; p < 4; p++) begin
        part_q[p]       <= {1'b0, alu_q.old[16*p+:16]} + {1'b0, alu_q.entry.operand[16*p+:16]};
        part_carry_q[p] <= 17'(({1'b0, alu_q.old[16*p+:16], 1'b1} +
                                {1'b0, alu_q.entry.operand[16*p+:16], 1'b1}) >> 1);
      end
      sum_equal_q <= ((alu_q.old ^ alu_q.entry.compare) & size_mask(alu_q.entry.size)) == '0;
    end
  end

  // New value, as the shared AtomicOp ALU gives it: bits above the operand size pass
  // through from the old value, and a failed compare only clears the write
  always_comb begin
    logic [127:0] mask;
    logic [127:0] sum;
    logic [ 63:0] wide;
    logic         carry;
    mask  = size_mask(sum_q.entry.size);
    carry = 1'b0;
    for (int p = 0; p < 4; p++) begin
      wide[16*p+:16] = carry ? part_carry_q[p][15:0] : part_q[p][15:0];
      carry          = carry ? part_carry_q[p][16] : part_q[p][16];
    end
    if (sum_q.entry.size == ATOMIC_32) begin
      sum = {sum_q.old[127:32], wide[31:0]};
    end else begin
      sum = {sum_q.old[127:64], wide};
    end
    case (sum_q.entry.op)
      ATOMIC_FETCHADD: begin
        sum_new   = sum;
        sum_write = 1'b1;
      end
      ATOMIC_SWAP: begin
        sum_new   = (sum_q.entry.operand & mask) | (sum_q.old & ~mask);
        sum_write = 1'b1;
      end
      default: begin
        sum_new   = (sum_q.entry.operand & mask) | (sum_q.old & ~mask);
        sum_write = sum_equal_q;
      end
    endcase
  end

  // Result stage: the write as the far egress takes it
  logic             result_valid_next;
  logic             result_write_next;
  logic [AGE_W-1:0] result_age_next;

  always_comb begin
    result_valid_next = result_valid_q;
    result_write_next = result_write_q;
    result_age_next   = age_step(result_q.age, age_tick);
    if (sum_move) begin
      result_valid_next = 1'b1;
      result_write_next = sum_write && !sum_q.poisoned;
      result_age_next   = age_step(sum_q.age, age_tick);
    end else if (result_leave) begin
      result_valid_next = 1'b0;
    end
  end

  // The write is offered only while the atomic has not timed out. One that times out
  // first is withdrawn and the atomic leaves through the abort exit, so no write follows
  // its Completer Abort.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
      result_q       <= '0;
      result_write_q <= 1'b0;
      post_ready_q   <= 1'b0;
    end else begin
      result_valid_q <= result_valid_next;
      result_write_q <= result_write_next;
      post_ready_q   <= result_valid_next && result_write_next && !cplq_full_next &&
                        (result_age_next < AGE_EXPIRED);
      if (sum_move) begin
        result_q        <= sum_q;
        result_q.orphan <= sum_q.orphan || err_atm_req_down;
        result_q.age    <= result_age_next;
      end else begin
        result_q.orphan <= result_q.orphan || err_atm_req_down;
        result_q.age    <= result_age_next;
      end
    end
  end

  atm_post_t post_next;

  always_comb begin
    logic [2:0] dwords;
    dwords            = size_dw(sum_q.entry.size);
    post_next.fmt     = (sum_q.entry.addr[63:32] != '0) ? FMT_4DW_DATA : FMT_3DW_DATA;
    post_next.tc      = sum_q.entry.tc;
    post_next.attr    = sum_q.entry.attr;
    post_next.length  = 10'(dwords);
    post_next.last_be = (dwords == 3'd1) ? 4'h0 : 4'hF;
    post_next.addr    = {sum_q.entry.addr[63:2], 2'b00};
    post_next.win     = sum_q.entry.win;
  end

  always_ff @(posedge clk) begin
    if (sum_move) begin
      result_row_q  <= row_t'({384'b0, sum_new}) << {sum_q.entry.addr[5:2], 5'b0};
      result_post_q <= post_next;
    end
  end

  // Poisoned data and a failed CAS write nothing. Toward a side that is down nothing
  // is sent, and the atomic ends with Completer Abort. One that writes nothing and has
  // timed out takes the abort exit instead of a slot.
  assign send_write = result_write_q && !err_atm_cpl_down;
  assign result_fire = result_valid_q &&
                       (send_write ? (post_ready_q && tx_atm_post_ready) :
                                     (!cplq_full && result_q.age < AGE_EXPIRED));
  assign result_leave = result_fire || result_exit;
  assign write_fire = result_fire;
  assign write_idx = result_q.idx;

  // The valid is registered from the next state of the stage, so only the far side's
  // down input is gated in after the flop
  assign atm_tx_post_valid = post_ready_q && !err_atm_cpl_down;
  assign atm_oq_seq_take   = atm_tx_post_valid && tx_atm_post_ready;

  always_comb begin
    atm_tx_post_hdr              = '0;
    atm_tx_post_hdr.hdr.fmt      = result_post_q.fmt;
    atm_tx_post_hdr.hdr.typ      = TYPE_MEM;
    atm_tx_post_hdr.hdr.tc       = result_post_q.tc;
    atm_tx_post_hdr.hdr.attr     = result_post_q.attr;
    atm_tx_post_hdr.hdr.length   = result_post_q.length;
    atm_tx_post_hdr.hdr.req_id   = cfg_atm_bdf;
    atm_tx_post_hdr.hdr.first_be = 4'hF;
    atm_tx_post_hdr.hdr.last_be  = result_post_q.last_be;
    atm_tx_post_hdr.hdr.addr     = result_post_q.addr;
    atm_tx_post_hdr.seq          = oq_atm_seq;
    atm_tx_post_hdr.win          = result_post_q.win;
  end

  assign atm_tx_post_row = result_row_q;

  // Lock release: a numbered write first, then atomics that were aborted and reads that
  // ended. It leaves from a flop, a cycle after the write was numbered, which only makes
  // the next atomic of the line start later.
  logic                  rel_valid_q;
  logic [LOCK_IDX_W-1:0] rel_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_valid_q <= 1'b0;
      rel_idx_q   <= '0;
    end else begin
      rel_valid_q <= write_fire || pending_release;
      if (write_fire) begin
        rel_idx_q <= LOCK_IDX_W'(write_idx);
      end else begin
        rel_idx_q <= LOCK_IDX_W'(pending_idx);
      end
    end
  end

  assign atm_lck_rel_valid = rel_valid_q;
  assign atm_lck_rel_idx   = rel_idx_q;

  // Completion record of an atomic
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic np_record_t atomic_record(input atm_entry_t entry,
                                               input logic [LOCK_SEL_W-1:0] index);
    np_record_t record;
    logic [2:0] dwords;
    dwords                = size_dw(entry.size);
    record                = '0;
    record.req_id         = entry.req_id;
    record.tag            = entry.tag;
    record.tc             = entry.tc;
    record.attr           = entry.attr;
    record.orig_remaining = 13'({dwords, 2'b00});
    record.start_addr     = entry.addr[6:0];
    record.piece_bytes    = 10'({dwords, 2'b00});
    record.win            = entry.win;
    record.atomic         = 1'b1;
    record.engine         = 1'b1;
    record.lock_idx       = LOCK_IDX_W'(index);
    return record;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Timed-out entries that still hold their old value are read into the late register
  // when the ALU is not fed, because the stages ahead of them may be held for longer than
  // the timeout
  atm_stage_t late_q;

  assign late_load = late_fetch_q && (!late_valid_q || late_exit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_valid_q <= 1'b0;
      late_q       <= '0;
    end else if (late_load) begin
      late_valid_q  <= 1'b1;
      late_q.idx    <= late_fetch_idx_q;
      late_q.entry  <= entry_rdata;
      late_q.orphan <= orphan_marked[late_fetch_idx_q];
      late_q.age    <= age_stepped[late_fetch_idx_q];
    end else begin
      if (late_exit) begin
        late_valid_q <= 1'b0;
      end
      late_q.orphan <= late_q.orphan || err_atm_req_down;
      late_q.age    <= age_step(late_q.age, age_tick);
    end
  end

  // Abort exit: one timed-out atomic a cycle leaves the result stage, a stage or the late
  // register with its Completer Abort, and writes nothing. Its entry is released later,
  // so that the exit waits for nothing but the completion queue.
  logic       exit_result;
  logic       exit_sum;
  logic       exit_alu;
  logic       exit_any;
  /* verilator lint_off UNUSEDSIGNAL */
  atm_stage_t exit_stage;
  /* verilator lint_on UNUSEDSIGNAL */

  assign exit_result = result_valid_q && (result_q.age >= AGE_EXPIRED);
  assign exit_sum    = sum_valid_q && (sum_q.age >= AGE_EXPIRED);
  assign exit_alu    = alu_valid_q && (alu_q.age >= AGE_EXPIRED);
  assign exit_any    = exit_result || exit_sum || exit_alu || late_valid_q;
  assign exit_fire   = exit_any && cplq_abort_ready;
  assign result_exit = exit_fire && exit_result;
  assign sum_exit    = exit_fire && !exit_result && exit_sum;
  assign alu_exit    = exit_fire && !exit_result && !exit_sum && exit_alu;
  assign late_exit   = exit_fire && !exit_result && !exit_sum && !exit_alu;

  always_comb begin
    if (exit_result) begin
      exit_stage = result_q;
    end else if (exit_sum) begin
      exit_stage = sum_q;
    end else if (exit_alu) begin
      exit_stage = alu_q;
    end else begin
      exit_stage = late_q;
    end
    exit_idx = exit_stage.idx;
  end

  // Completion queue
  atm_wait_t wait_entry;

  always_comb begin
    wait_entry                    = '0;
    wait_entry.rec                = atomic_record(result_q.entry, result_q.idx);
    wait_entry.data               = result_q.old;
    wait_entry.poisoned           = result_q.poisoned;
    wait_entry.wait_sent          = send_write;
    wait_entry.seq                = oq_atm_seq;
    wait_entry.orphan             = result_q.orphan || err_atm_req_down;
    wait_entry.far_down           = err_atm_cpl_down;
    wait_entry.age                = result_q.age;
  end

  edy_atomic_cplq #(
      .DEPTH(N_LOCK)
  ) u_cplq (
      .clk               (clk),
      .rst_n             (rst_n),
      .cplq_push         (result_fire),
      .cplq_wdata        (wait_entry),
      .cplq_counted      (!result_q.entry.lut_hit),
      .cplq_abort_valid  (exit_fire),
      .cplq_abort_rec    (atomic_record(exit_stage.entry, exit_stage.idx)),
      .cplq_abort_orphan (exit_stage.orphan || err_atm_req_down),
      .cplq_abort_counted(!exit_stage.entry.lut_hit),
      .cplq_abort_ready  (cplq_abort_ready),
      .cplq_full         (cplq_full),
      .cplq_full_next    (cplq_full_next),
      .cplq_idle         (cplq_idle),
      .tx_atm_posted_sent(tx_atm_posted_sent),
      .age_tick          (age_tick),
      .err_atm_req_down  (err_atm_req_down),
      .err_atm_cpl_down  (err_atm_cpl_down),
      .atm_rw_cpl_valid  (atm_rw_cpl_valid),
      .atm_rw_cpl        (atm_rw_cpl),
      .rw_atm_cpl_ready  (rw_atm_cpl_ready),
      .atm_trk_done      (atm_trk_done),
      .atm_trk_done_win  (atm_trk_done_win),
      .atm_trk_done_lut  (atm_trk_done_lut),
      .atm_trk_log       (atm_trk_log),
      .trk_atm_log_ok    (trk_atm_log_ok)
  );

  // Nothing is held toward the far side once every entry and stage is empty
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      atm_flush_done <= 1'b0;
    end else begin
      atm_flush_done <= (busy == '0) && !accept_q && !read_valid_q && !alu_valid_q && !sum_valid_q &&
                        !result_valid_q && !late_valid_q && cplq_idle && !data_valid_q && !rel_valid_q;
    end
  end

endmodule
