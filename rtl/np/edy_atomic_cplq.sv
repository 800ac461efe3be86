// Completion queue of the atomic engine.
// Emulated atomics wait here in the order their writes were numbered, which is the
// order in which the far egress sends them, so only the head compares its number with
// the egress's sent count. An atomic whose far side goes down first, or that times out,
// is answered with a Completer Abort instead of its old value. What is written once at
// the push sits in a one-port RAM, and the head is read ahead into a staging register.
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
    output logic      cplq_full,
    output logic      cplq_idle,

    input seq_t tx_atm_posted_sent,
    input logic age_tick,
    input logic err_atm_req_down,
    input logic err_atm_cpl_down,

    output logic     atm_rw_cpl_valid,
    output atm_cpl_t atm_rw_cpl,
    input  logic     rw_atm_cpl_ready,

    output logic                 atm_trk_done,
    output logic [WIN_IDX_W-1:0] atm_trk_done_win,

    // Timeout of an atomic whose data had arrived, logged by the tracker
    output logic       atm_trk_log,
    output np_record_t atm_trk_log_rec,
    input  logic       trk_atm_log_ok
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // Fields written once at the push
  typedef struct packed {
    np_record_t   rec;
    logic [127:0] data;
    logic         poisoned;
    logic         wait_sent;
    seq_t         seq;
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
  cplq_word_t                          ram_rdata;
  cplq_word_t                          head_q;
  logic                                head_valid_q;
  logic                                head_keep;
  logic                                head_bypass;
  logic                                fetch;
  logic                                fetch_q;
  logic                                head_valid;
  logic       [  AGE_W-1:0]            head_age;
  logic                                head_orphan;
  logic                                head_far_down;
  logic                                head_pop;
  logic                                sent_ok_q;
  logic                                head_go;

  assign cplq_full = (count_q == COUNT_W'(DEPTH));
  assign read_ptr_next = (read_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : read_ptr_q + 1'b1;

  assign push_word.rec = cplq_wdata.rec;
  assign push_word.data = cplq_wdata.data;
  assign push_word.poisoned = cplq_wdata.poisoned;
  assign push_word.wait_sent = cplq_wdata.wait_sent;
  assign push_word.seq = cplq_wdata.seq;

  // Entries age, and are marked orphaned or aborted, all at once. They are read only
  // between push and pop, so they need no reset.
  always_ff @(posedge clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      logic [AGE_W-1:0] age;
      logic             orphan;
      logic             far_down;
      if (cplq_push && write_ptr_q == PTR_W'(e)) begin
        age      = cplq_wdata.age;
        orphan   = cplq_wdata.orphan;
        far_down = cplq_wdata.far_down;
      end else begin
        age      = age_q[e];
        orphan   = orphan_q[e];
        far_down = far_down_q[e];
      end
      if (age_tick && age < AGE_EXPIRED) begin
        age = age + 1'b1;
      end
      age_q[e]      <= age;
      orphan_q[e]   <= orphan || err_atm_req_down;
      far_down_q[e] <= far_down || err_atm_cpl_down;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (cplq_push) begin
        write_ptr_q <= (write_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (head_pop) begin
        read_ptr_q <= read_ptr_next;
      end
      count_q <= count_q + COUNT_W'(cplq_push) - COUNT_W'(head_pop);
    end
  end

  // Head staging. The push cannot wait, so it takes the RAM port ahead of the read of
  // the next head, which then goes out a cycle later. A push that becomes the head at
  // once is staged straight from its data, because its RAM word is written only now.
  assign count_left  = count_q - COUNT_W'(head_pop);
  assign head_keep   = head_valid_q && !head_pop;
  assign head_bypass = cplq_push && (count_left == '0);
  assign fetch       = !cplq_push && !fetch_q && !head_keep && (count_left != '0);

  edy_ram_sp #(
      .WIDTH($bits(cplq_word_t)),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk      (clk),
      .ram_en   (cplq_push || fetch),
      .ram_we   (cplq_push),
      .ram_addr (cplq_push ? write_ptr_q : (head_pop ? read_ptr_next : read_ptr_q)),
      .ram_wdata(push_word),
      .ram_rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_q      <= 1'b0;
      head_valid_q <= 1'b0;
    end else begin
      fetch_q      <= fetch;
      head_valid_q <= head_keep || fetch_q || head_bypass;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_q) begin
      head_q <= ram_rdata;
    end else if (head_bypass) begin
      head_q <= push_word;
    end
  end

  assign head_valid    = head_valid_q;
  assign head_age      = age_q[read_ptr_q];
  assign head_orphan   = orphan_q[read_ptr_q];
  assign head_far_down = far_down_q[read_ptr_q];

  // The compare is registered, so a new head waits a cycle for it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_ok_q <= 1'b0;
    end else begin
      sent_ok_q <= head_valid && !head_pop && ($signed(tx_atm_posted_sent - head_q.seq) >= 0);
    end
  end

  logic head_log;

  // A timed-out head waits until its timeout can be logged
  assign head_log = head_valid && (head_age >= AGE_EXPIRED) && !head_far_down && !head_orphan &&
                    !err_atm_req_down;
  assign head_go = head_valid && (!head_q.wait_sent || sent_ok_q || head_far_down ||
                                  head_age >= AGE_EXPIRED) && (!head_log || trk_atm_log_ok);
  assign atm_trk_log = head_log && head_pop;
  assign atm_trk_log_rec = head_q.rec;

  // Output stage toward the rewriter; an orphan leaves without a completion
  logic                     out_valid_q;
  atm_cpl_t                 out_q;
  logic                     out_orphan_q;
  logic     [WIN_IDX_W-1:0] out_win_q;
  logic                     out_leave;
  logic                     out_drop;
  logic                     abort_now;

  assign out_drop  = out_orphan_q || err_atm_req_down;
  assign out_leave = out_valid_q && (out_drop || rw_atm_cpl_ready);
  assign head_pop  = head_go && (!out_valid_q || out_leave);
  assign abort_now = head_far_down || (head_age >= AGE_EXPIRED);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      out_q        <= '0;
      out_orphan_q <= 1'b0;
      out_win_q    <= '0;
    end else begin
      if (head_pop) begin
        out_valid_q    <= 1'b1;
        out_q.rec      <= head_q.rec;
        out_q.status   <= abort_now ? CPL_CA : CPL_SC;
        out_q.no_stamp <= abort_now;
        out_q.poisoned <= head_q.poisoned && !abort_now;
        out_q.data     <= head_q.data;
        out_orphan_q   <= head_orphan || err_atm_req_down;
        out_win_q      <= head_q.rec.win;
      end else if (out_leave) begin
        out_valid_q <= 1'b0;
      end else if (err_atm_req_down) begin
        out_orphan_q <= 1'b1;
      end
    end
  end

  assign atm_rw_cpl_valid = out_valid_q && !out_drop;
  assign atm_rw_cpl       = out_q;
  assign atm_trk_done     = out_leave;
  assign atm_trk_done_win = out_win_q;
  assign cplq_idle        = (count_q == '0) && !out_valid_q;

endmodule
