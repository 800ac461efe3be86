// Completion queue of the atomic engine.
// Emulated atomics wait here in the order their writes were numbered, which is the
// order in which the far egress sends them, so only the head compares its number with
// the egress's sent count. An atomic whose far side goes down first, or that times out,
// is answered with a Completer Abort instead of its old value. A slot that times out
// behind the head is answered at once through the abort lane and then only waits to be
// passed over. What is written once at the push sits in a one-port RAM, two slots to a
// word, and the head's word is read ahead into a register.
module edy_atomic_cplq
  import edy_pkg::*;
  import edy_np_pkg::*;
#(
    parameter int unsigned DEPTH = N_LOCK_DEF
) (
    input logic clk,
    input logic rst_n,

    input  logic      cplq_push,
    input  atm_wait_t cplq_wdata,
    input  logic      cplq_counted,
    output logic      cplq_full,
    output logic      cplq_full_next,
    output logic      cplq_idle,

    // Atomics that timed out before their write was numbered, answered without a slot
    input  logic       cplq_abort_valid,
    input  np_record_t cplq_abort_rec,
    input  logic       cplq_abort_orphan,
    input  logic       cplq_abort_counted,
    output logic       cplq_abort_ready,

    input seq_t tx_atm_posted_sent,
    input logic age_tick,
    input logic err_atm_req_down,
    input logic err_atm_cpl_down,

    output logic     atm_rw_cpl_valid,
    output atm_cpl_t atm_rw_cpl,
    input  logic     rw_atm_cpl_ready,

    output logic                 atm_trk_done,
    output logic [WIN_IDX_W-1:0] atm_trk_done_win,
    output logic                 atm_trk_done_lut,

    // Timeout of an atomic whose data had arrived, logged by the tracker
    output logic atm_trk_log,
    input  logic trk_atm_log_ok
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  if (DEPTH < 4 || (DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("edy_atomic_cplq: DEPTH must be a power of two, at least 4");
  end

  // Fields written once at the push
  typedef struct packed {
    np_record_t   rec;
    logic [127:0] data;
    logic         poisoned;
    logic         wait_sent;
    seq_t         seq;
    logic         counted;
  } cplq_word_t;

  logic       [  DEPTH-1:0][AGE_W-1:0] age_q;
  logic       [  DEPTH-1:0]            orphan_q;
  logic       [  DEPTH-1:0]            far_down_q;
  logic       [  PTR_W-1:0]            write_ptr_q;
  logic       [  PTR_W-1:0]            read_ptr_q;
  logic       [  PTR_W-1:0]            read_ptr_next;
  logic       [COUNT_W-1:0]            count_q;
  logic       [COUNT_W-1:0]            count_left;
  cplq_word_t                          push_word;
  cplq_word_t                          head_q;
  logic                                head_valid_q;
  logic                                fetch;
  logic                                fetch_q;
  logic                                head_valid;
  logic                                head_expired;
  logic                                head_orphan;
  logic                                head_far_down;
  logic                                head_pop;
  logic                                sent_ok_q;
  logic                                head_go;

  logic [COUNT_W-1:0] count_next;
  logic               full_q;

  // The full flag is registered, so the engine's write valid can be made from flops
  assign count_next     = count_q + COUNT_W'(cplq_push) - COUNT_W'(head_pop);
  assign cplq_full_next = (count_next == COUNT_W'(DEPTH));
  assign cplq_full      = full_q;
  assign read_ptr_next = (read_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : read_ptr_q + 1'b1;

  assign push_word.rec = cplq_wdata.rec;
  assign push_word.data = cplq_wdata.data;
  assign push_word.poisoned = cplq_wdata.poisoned;
  assign push_word.wait_sent = cplq_wdata.wait_sent;
  assign push_word.seq = cplq_wdata.seq;
  assign push_word.counted = cplq_counted;

  // Entries age, and are marked orphaned or aborted, all at once. They are read only
  // between push and pop, so they need no reset.
  logic [DEPTH-1:0][AGE_W-1:0] age_next;
  logic [DEPTH-1:0]            orphan_next;
  logic [DEPTH-1:0]            far_down_next;

  // The push is decided late in the cycle, so its select comes after the tick's step
  always_comb begin
    logic [AGE_W-1:0] push_age;
    push_age = cplq_wdata.age;
    if (age_tick && push_age < AGE_EXPIRED) begin
      push_age = push_age + 1'b1;
    end
    for (int e = 0; e < DEPTH; e++) begin
      logic [AGE_W-1:0] age;
      logic             push_here;
      age = age_q[e];
      if (age_tick && age < AGE_EXPIRED) begin
        age = age + 1'b1;
      end
      push_here        = cplq_push && write_ptr_q == PTR_W'(e);
      age_next[e]      = push_here ? push_age : age;
      orphan_next[e]   = (push_here ? cplq_wdata.orphan : orphan_q[e]) || err_atm_req_down;
      far_down_next[e] = (push_here ? cplq_wdata.far_down : far_down_q[e]) || err_atm_cpl_down;
    end
  end

  always_ff @(posedge clk) begin
    age_q      <= age_next;
    orphan_q   <= orphan_next;
    far_down_q <= far_down_next;
  end

  // Slots in use, and slots already answered through the abort lane
  logic [DEPTH-1:0] used_q;
  logic [DEPTH-1:0] answered_q;
  logic             lane_take;
  logic [PTR_W-1:0] lane_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q     <= '0;
      answered_q <= '0;
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        if (head_pop && read_ptr_q == PTR_W'(e)) begin
          used_q[e] <= 1'b0;
        end
        if (lane_take && lane_slot == PTR_W'(e)) begin
          answered_q[e] <= 1'b1;
        end
        if (cplq_push && write_ptr_q == PTR_W'(e)) begin
          used_q[e]     <= 1'b1;
          answered_q[e] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      full_q      <= 1'b0;
    end else begin
      if (cplq_push) begin
        write_ptr_q <= (write_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (head_pop) begin
        read_ptr_q <= read_ptr_next;
      end
      count_q <= count_next;
      full_q  <= cplq_full_next;
    end
  end

  // Head word. Slots are paired in the RAM, slot 2k in the low half of word k and slot
  // 2k+1 in the high half, and an even push waits in even_q until its partner comes, so
  // the RAM is written at most every other cycle. A pair write cannot wait, so a head
  // read that meets one goes out in the next cycle, where the push is even. The head
  // register holds the whole word, and an odd head never needs a read of its own.
  cplq_word_t [1:0] head_pair_q;
  cplq_word_t [1:0] head_pair_next;
  cplq_word_t [1:0] ram_rdata;
  cplq_word_t       even_q;
  logic       [1:0] held_q;
  logic       [1:0] held_next;
  logic       [PTR_W-1:0] read_ptr_after;
  logic             word_change;
  logic             pair_write;
  logic             capture;
  logic             fetch_owed;

  assign count_left     = count_q - COUNT_W'(head_pop);
  assign read_ptr_after = head_pop ? read_ptr_next : read_ptr_q;
  assign word_change    = head_pop && read_ptr_q[0];
  assign pair_write     = cplq_push && write_ptr_q[0];

  // A push lands in the head register when it falls in the head word on this lap
  assign capture = cplq_push && (write_ptr_q[PTR_W-1:1] == read_ptr_after[PTR_W-1:1]) &&
                   (write_ptr_q[0] >= read_ptr_after[0]);

  always_comb begin
    head_pair_next = head_pair_q;
    held_next      = word_change ? 2'b00 : held_q;

    // New head word whose even slot still waits for its partner
    if (word_change && count_left == COUNT_W'(1)) begin
      head_pair_next[0] = even_q;
      held_next[0]      = 1'b1;
    end

    if (capture) begin
      head_pair_next[write_ptr_q[0]] = push_word;
      held_next[write_ptr_q[0]]      = 1'b1;
    end

    if (fetch_q) begin
      head_pair_next = ram_rdata;
      held_next      = 2'b11;
    end
  end

  // Only a whole word sits in the RAM without a copy in flops
  assign fetch_owed = !fetch_q && (count_left != '0) && !held_next[read_ptr_after[0]];
  assign fetch      = fetch_owed && !pair_write;

  // Abort lane. It picks a word with a timed-out slot behind the head that still owes a
  // completion and reads it while the head's word is held, holding the head back for that
  // cycle, so no head read can be owed and the port is picked from flops. The next word is
  // picked as a read goes out, so a word can be read in every cycle, and the halves of a
  // landed word are answered from the answer register, one per cycle. Timed-out slots are
  // then answered at one per cycle whether a word holds one or two of them. An even slot
  // whose partner has not come yet is only in even_q. The head does not move while the lane
  // reads or holds a word, so a slot in the lane never becomes the head.
  localparam int unsigned WORD_W = PTR_W - 1;

  logic [  DEPTH-1:0] lane_late;
  logic [DEPTH/2-1:0] lane_word_late;
  logic               lane_any;
  logic [ WORD_W-1:0] lane_pick;
  logic               lane_busy_q;
  logic [ WORD_W-1:0] lane_word_q;
  logic               lane_port;
  logic               lane_read;
  logic               lane_read_q;
  logic [ WORD_W-1:0] lane_read_word_q;
  logic [ WORD_W-1:0] lane_land_word;
  logic               lane_next;
  logic               lane_in_even;
  logic               lane_from_even;
  logic               lane_land;
  logic               lane_load;
  logic [        1:0] lane_land_mask;
  logic [        1:0] lane_valid_q;
  logic [        1:0] lane_valid_left;
  logic [ WORD_W-1:0] lane_answer_q;
  np_record_t [1:0]   lane_rec_q;
  logic [        1:0] lane_counted_q;
  logic               lane_half;

  // The picked word, the word landing and the halves waiting in the answer register are not
  // picked again
  always_comb begin
    lane_any  = 1'b0;
    lane_pick = '0;
    for (int e = 0; e < DEPTH; e++) begin
      lane_late[e] = used_q[e] && !answered_q[e] && (age_q[e] >= AGE_EXPIRED) && !orphan_q[e] &&
                     !far_down_q[e] && (read_ptr_q != PTR_W'(e));
    end
    for (int w = DEPTH / 2 - 1; w >= 0; w--) begin
      logic answering;
      answering = (lane_answer_q == WORD_W'(w));
      lane_word_late[w] = ((lane_late[2*w] && !(answering && lane_valid_q[0])) ||
                           (lane_late[2*w+1] && !(answering && lane_valid_q[1]))) &&
                          !(lane_busy_q && lane_word_q == WORD_W'(w)) &&
                          !(lane_read_q && lane_read_word_q == WORD_W'(w));
      if (lane_word_late[w]) begin
        lane_any  = 1'b1;
        lane_pick = WORD_W'(w);
      end
    end
  end

  assign lane_in_even   = (write_ptr_q == {lane_word_q, 1'b1});
  assign lane_from_even = lane_busy_q && !lane_read_q && lane_in_even;
  assign lane_port      = lane_busy_q && !lane_in_even && held_q[read_ptr_q[0]];
  assign lane_read      = lane_port && !pair_write;

  // A word lands in the answer register if that is empty after this cycle's answer, and is
  // otherwise dropped, to be picked again. A half answered in this cycle is not loaded again.
  assign lane_half       = !lane_valid_q[0];
  assign lane_slot       = {lane_answer_q, lane_half};
  assign lane_valid_left = lane_take ? (lane_valid_q & ~(2'b01 << lane_half)) : lane_valid_q;
  assign lane_land       = lane_read_q || lane_from_even;
  assign lane_land_word  = lane_read_q ? lane_read_word_q : lane_word_q;
  assign lane_load       = lane_land && (lane_valid_left == '0);
  assign lane_next       = !lane_busy_q || lane_read || (lane_from_even && lane_load);
  always_comb begin
    logic again;
    again = (lane_answer_q == lane_land_word);
    lane_land_mask[0] = lane_late[{lane_land_word, 1'b0}] && !(again && lane_valid_q[0]);
    lane_land_mask[1] = lane_late[{lane_land_word, 1'b1}] && !(again && lane_valid_q[1]) &&
                        !lane_from_even;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_busy_q      <= 1'b0;
      lane_word_q      <= '0;
      lane_read_q      <= 1'b0;
      lane_read_word_q <= '0;
      lane_valid_q     <= '0;
      lane_answer_q    <= '0;
    end else begin
      lane_read_q  <= lane_read;
      lane_valid_q <= lane_load ? lane_land_mask : lane_valid_left;
      if (lane_read) begin
        lane_read_word_q <= lane_word_q;
      end
      if (lane_load) begin
        lane_answer_q <= lane_land_word;
      end
      if (lane_next) begin
        lane_busy_q <= lane_any;
        lane_word_q <= lane_pick;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lane_load && lane_read_q) begin
      lane_rec_q[0]     <= ram_rdata[0].rec;
      lane_rec_q[1]     <= ram_rdata[1].rec;
      lane_counted_q[0] <= ram_rdata[0].counted;
      lane_counted_q[1] <= ram_rdata[1].counted;
    end else if (lane_load) begin
      lane_rec_q[0]     <= even_q.rec;
      lane_counted_q[0] <= even_q.counted;
    end
  end

  edy_ram_sp #(
      .WIDTH(2 * $bits(cplq_word_t)),
      .DEPTH(DEPTH / 2)
  ) u_ram (
      .clk      (clk),
      .ram_en   (pair_write || fetch || lane_port),
      .ram_we   (pair_write),
      .ram_addr (pair_write ? write_ptr_q[PTR_W-1:1] :
                 (lane_port ? lane_word_q : read_ptr_after[PTR_W-1:1])),
      .ram_wdata({push_word, even_q}),
      .ram_rdata(ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (cplq_push && !write_ptr_q[0]) begin
      even_q <= push_word;
    end
    head_pair_q <= head_pair_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_q      <= 1'b0;
      held_q       <= 2'b00;
      head_valid_q <= 1'b0;
    end else begin
      fetch_q      <= fetch;
      held_q       <= held_next;
      head_valid_q <= held_next[read_ptr_after[0]];
    end
  end

  assign head_q        = head_pair_q[read_ptr_q[0]];
  assign head_valid    = head_valid_q;
  // The head slot's flags are registered from the next state of the slot that will be
  // the head, so the decision to pop reads no slot select
  logic head_expired_q;
  logic head_orphan_q;
  logic head_far_down_q;

  // Both candidates, the head staying and the head moving on, are picked from flops, and
  // the late pop and push only choose between them
  logic [PTR_W-1:0] stay_slot;
  logic [PTR_W-1:0] move_slot;
  logic             stay_expired;
  logic             move_expired;
  logic             push_expired;

  assign stay_slot    = read_ptr_q;
  assign move_slot    = read_ptr_next;
  assign stay_expired = (age_q[stay_slot] >= AGE_EXPIRED) ||
                        (age_tick && age_q[stay_slot] == AGE_EXPIRED - 1'b1);
  assign move_expired = (age_q[move_slot] >= AGE_EXPIRED) ||
                        (age_tick && age_q[move_slot] == AGE_EXPIRED - 1'b1);
  assign push_expired = (cplq_wdata.age >= AGE_EXPIRED) ||
                        (age_tick && cplq_wdata.age == AGE_EXPIRED - 1'b1);

  logic push_stay;
  logic push_move;

  assign push_stay = cplq_push && (write_ptr_q == stay_slot);
  assign push_move = cplq_push && (write_ptr_q == move_slot);

  logic head_answered_q;

  always_ff @(posedge clk) begin
    if (head_pop ? push_move : push_stay) begin
      head_expired_q  <= push_expired;
      head_orphan_q   <= cplq_wdata.orphan || err_atm_req_down;
      head_far_down_q <= cplq_wdata.far_down || err_atm_cpl_down;
      head_answered_q <= 1'b0;
    end else if (head_pop) begin
      head_expired_q  <= move_expired;
      head_orphan_q   <= orphan_q[move_slot] || err_atm_req_down;
      head_far_down_q <= far_down_q[move_slot] || err_atm_cpl_down;
      head_answered_q <= answered_q[move_slot];
    end else begin
      head_expired_q  <= stay_expired;
      head_orphan_q   <= orphan_q[stay_slot] || err_atm_req_down;
      head_far_down_q <= far_down_q[stay_slot] || err_atm_cpl_down;
      head_answered_q <= answered_q[stay_slot];
    end
  end

  assign head_expired  = head_expired_q;
  assign head_orphan   = head_orphan_q;
  assign head_far_down = head_far_down_q;

  // The compare is registered, so a new head waits a cycle for it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_ok_q <= 1'b0;
    end else begin
      sent_ok_q <= head_valid && !head_pop && ($signed(tx_atm_posted_sent - head_q.seq) >= 0);
    end
  end

  // Atomics aborted by the engine wait in two registers for the output stage, entry 0 ahead.
  // The ready is registered as room for one more after this cycle, so with one abort leaving
  // in every cycle the buffer still takes one in every cycle.
  logic       [1:0] abort_valid_q;
  np_record_t [1:0] abort_rec_q;
  logic       [1:0] abort_orphan_q;
  logic       [1:0] abort_far_down_q;
  logic       [1:0] abort_counted_q;
  logic             abort_ready_q;
  logic             abort_push;
  logic             abort_take;
  logic             abort_slot;
  logic       [1:0] abort_valid_next;

  assign abort_push       = cplq_abort_valid && abort_ready_q;
  assign cplq_abort_ready = abort_ready_q;

  // Entry 1 moves up when entry 0 leaves, and a new abort fills the first free entry
  assign abort_slot = abort_take ? abort_valid_q[1] : abort_valid_q[0];

  always_comb begin
    abort_valid_next = abort_take ? {1'b0, abort_valid_q[1]} : abort_valid_q;
    if (abort_push) begin
      abort_valid_next[abort_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_valid_q <= 2'b00;
      abort_ready_q <= 1'b0;
    end else begin
      abort_valid_q <= abort_valid_next;
      abort_ready_q <= !abort_valid_next[1];
    end
  end

  always_ff @(posedge clk) begin
    if (abort_push && !abort_slot) begin
      abort_rec_q[0]      <= cplq_abort_rec;
      abort_orphan_q[0]   <= cplq_abort_orphan || err_atm_req_down;
      abort_far_down_q[0] <= err_atm_cpl_down;
      abort_counted_q[0]  <= cplq_abort_counted;
    end else if (abort_take) begin
      abort_rec_q[0]      <= abort_rec_q[1];
      abort_orphan_q[0]   <= abort_orphan_q[1] || err_atm_req_down;
      abort_far_down_q[0] <= abort_far_down_q[1] || err_atm_cpl_down;
      abort_counted_q[0]  <= abort_counted_q[1];
    end else begin
      abort_orphan_q[0]   <= abort_orphan_q[0] || err_atm_req_down;
      abort_far_down_q[0] <= abort_far_down_q[0] || err_atm_cpl_down;
    end

    if (abort_push && abort_slot) begin
      abort_rec_q[1]      <= cplq_abort_rec;
      abort_orphan_q[1]   <= cplq_abort_orphan || err_atm_req_down;
      abort_far_down_q[1] <= err_atm_cpl_down;
      abort_counted_q[1]  <= cplq_abort_counted;
    end else begin
      abort_orphan_q[1]   <= abort_orphan_q[1] || err_atm_req_down;
      abort_far_down_q[1] <= abort_far_down_q[1] || err_atm_cpl_down;
    end
  end

  // A timeout waits until it can be logged. The log leaves from flops a cycle later, so the
  // tracker's flag toward us keeps room for one more log than it has counted.
  logic head_log;
  logic abort_log;
  logic lane_log;
  logic log_free;
  logic log_q;
  logic lane_orphan;

  assign log_free    = trk_atm_log_ok;
  assign lane_orphan = orphan_q[lane_slot] || err_atm_req_down;
  assign head_log    = head_valid && head_expired && !head_far_down && !head_orphan &&
                       !head_answered_q && !err_atm_req_down;
  assign abort_log   = !abort_orphan_q[0] && !abort_far_down_q[0] && !err_atm_req_down;
  assign lane_log    = !lane_orphan && !far_down_q[lane_slot];
  assign head_go = head_valid && (!head_q.wait_sent || sent_ok_q || head_far_down ||
                                  head_expired || head_answered_q) && (!head_log || log_free);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_q <= 1'b0;
    end else begin
      log_q <= (head_log && head_pop) || (abort_log && abort_take) || (lane_log && lane_take);
    end
  end

  assign atm_trk_log = log_q;

  // Output stage toward the rewriter; an orphan leaves without a completion
  logic                     out_valid_q;
  atm_cpl_t                 out_q;
  logic                     out_orphan_q;
  logic     [WIN_IDX_W-1:0] out_win_q;
  logic                     out_counted_q;
  logic                     out_lut_q;
  logic                     out_leave;
  logic                     out_drop;
  logic                     abort_now;

  logic out_take;

  // The engine's aborts go first, then the lane, then the head
  assign out_drop   = out_orphan_q || err_atm_req_down;
  assign out_leave  = out_valid_q && (out_drop || rw_atm_cpl_ready);
  assign out_take   = !out_valid_q || out_leave;
  assign abort_take = abort_valid_q[0] && out_take && (!abort_log || log_free);
  assign lane_take  = (lane_valid_q != '0) && !abort_valid_q[0] && out_take &&
                      (!lane_log || log_free);
  assign head_pop   = head_go && !abort_valid_q[0] && (lane_valid_q == '0) && !lane_port &&
                      !lane_land && out_take;
  assign abort_now  = head_far_down || head_expired;

  logic                 out_send_q;
  logic                 done_q;
  logic [WIN_IDX_W-1:0] done_win_q;
  logic                 done_lut_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q   <= 1'b0;
      out_send_q    <= 1'b0;
      out_q         <= '0;
      out_orphan_q  <= 1'b0;
      out_win_q     <= '0;
      out_counted_q <= 1'b0;
      out_lut_q     <= 1'b0;
      done_q        <= 1'b0;
      done_win_q    <= '0;
      done_lut_q    <= 1'b0;
    end else begin
      done_q     <= out_leave && out_counted_q;
      done_win_q <= out_win_q;
      done_lut_q <= out_leave && out_lut_q;
      if (abort_take || lane_take) begin
        out_valid_q    <= 1'b1;
        out_send_q     <= abort_take ? !(abort_orphan_q[0] || err_atm_req_down) : !lane_orphan;
        out_q.rec      <= abort_take ? abort_rec_q[0] : lane_rec_q[lane_half];
        out_q.status   <= CPL_CA;
        out_q.no_stamp <= 1'b1;
        out_q.poisoned <= 1'b0;
        out_q.data     <= '0;
        out_orphan_q   <= abort_take ? (abort_orphan_q[0] || err_atm_req_down) : lane_orphan;
        out_win_q      <= abort_take ? abort_rec_q[0].win : lane_rec_q[lane_half].win;
        out_counted_q  <= abort_take ? abort_counted_q[0] : lane_counted_q[lane_half];
        out_lut_q      <= abort_take ? !abort_counted_q[0] : !lane_counted_q[lane_half];
      end else if (head_pop) begin
        // A head answered through the lane only makes way
        out_valid_q    <= 1'b1;
        out_send_q     <= !(head_orphan || err_atm_req_down || head_answered_q);
        out_q.rec      <= head_q.rec;
        out_q.status   <= abort_now ? CPL_CA : CPL_SC;
        out_q.no_stamp <= abort_now;
        out_q.poisoned <= head_q.poisoned && !abort_now;
        out_q.data     <= head_q.data;
        out_orphan_q   <= head_orphan || err_atm_req_down || head_answered_q;
        out_win_q      <= head_q.rec.win;
        out_counted_q  <= head_q.counted && !head_answered_q;
        out_lut_q      <= !head_q.counted && !head_answered_q;
      end else if (out_leave) begin
        out_valid_q <= 1'b0;
        out_send_q  <= 1'b0;
      end else if (err_atm_req_down) begin
        out_orphan_q <= 1'b1;
        out_send_q   <= 1'b0;
      end
    end
  end

  // The valid is a flop. In a cycle with the requester down the rewriter takes nothing, and
  // we count the completion as dropped. The end toward the tracker's in-flight count is
  // registered with its window, and an atomic through a lookup entry ends on
  // atm_trk_done_lut instead.
  assign atm_rw_cpl_valid = out_send_q;
  assign atm_rw_cpl       = out_q;
  assign atm_trk_done     = done_q;
  assign atm_trk_done_win = done_win_q;
  assign atm_trk_done_lut = done_lut_q;
  assign cplq_idle        = (count_q == '0) && !out_valid_q && (abort_valid_q == '0);

endmodule
