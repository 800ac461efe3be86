// Lock stage of one request path. Crossing non-posted requests pass in
// arrival order. An atomic takes a lock entry on its 64-byte line, and a
// request whose line is locked or has a parked request waits in the side
// queue while requests to other lines go on. The line of the input head is
// compared with the lock table and the side queue one cycle before the
// decision stage, and the match vectors are kept exact as the tables change,
// so the decision itself reads only flops. Parked requests leave through the
// exit stage of the side queue, never through the decision stage. Requests
// that entered before the requester's link went down leave marked as orphans.
module edy_lock
  import edy_pkg::*;
#(
    parameter int unsigned N_LOCK = N_LOCK_DEF
) (
    input logic clk,
    input logic rst_n,

    input  logic    oq_lck_np_valid,
    input  np_req_t oq_lck_np,
    output logic    lck_oq_np_ready,
    // requests entering the crossing queue in this cycle, lane 0 first
    input  logic [1:0] oq_lck_np_enq,

    output logic     lck_trk_np_valid,
    output lck_req_t lck_trk_np,
    input  logic     trk_lck_np_ready,

    input logic [1:0]                 rel_lck_valid,
    input logic [1:0][LOCK_IDX_W-1:0] rel_lck_idx,

    input logic trk_lck_age_tick,

    input  logic err_lck_far_down,
    input  logic err_lck_req_down,
    output logic lck_flush_done
);

  localparam int unsigned LINE_W = 64 - LINE_LSB;
  localparam int unsigned PARK_COUNT_W = $clog2(N_PARK + 1);
  localparam int unsigned QUEUE_COUNT_W = $clog2(NPH_ADV + 1);

  typedef logic [LINE_W-1:0] line_t;

  if (N_LOCK < N_LOCK_MIN || N_LOCK > N_LOCK_MAX || N_LOCK > (1 << LOCK_IDX_W)) begin : g_size_check
    $error("edy_lock needs N_LOCK from N_LOCK_MIN to N_LOCK_MAX");
  end

  function automatic logic is_atomic(input tlp_kind_e kind);
    return (kind == KIND_FETCHADD) || (kind == KIND_SWAP) || (kind == KIND_CAS);
  endfunction

  // Lowest set bit, with the bits below it found by a prefix OR in log steps
  function automatic logic [N_LOCK-1:0] lowest_set(input logic [N_LOCK-1:0] bits);
    logic [N_LOCK-1:0] below;
    below = bits << 1;
    for (int step = 1; step < N_LOCK; step = step * 2) begin
      below = below | (below << step);
    end
    return bits & ~below;
  endfunction

  function automatic logic [AGE_W-1:0] age_step(input logic [AGE_W-1:0] age, input logic tick);
    return (tick && (age != AGE_EXPIRED)) ? age + 1'b1 : age;
  endfunction

  logic far_down_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_down_q <= 1'b0;
    end else begin
      far_down_q <= err_lck_far_down;
    end
  end

  // Releases as a mask of entries
  logic [N_LOCK-1:0] rel_mask;

  always_comb begin
    for (int e = 0; e < N_LOCK; e++) begin
      rel_mask[e] = (rel_lck_valid[0] && (rel_lck_idx[0] == LOCK_IDX_W'(e))) ||
                    (rel_lck_valid[1] && (rel_lck_idx[1] == LOCK_IDX_W'(e)));
    end
  end

  // Input ring and the decision stage's request
  logic                  in_push;
  logic                  in_room_next;
  logic                  in_ready_q;
  logic                  in_valid;
  line_t                 head_line;
  tlp_kind_e             head_kind;
  logic                  head_same_line;
  logic                  in_empty;
  logic                  dec_valid_q;
  np_req_t               dec_req;
  logic      [AGE_W-1:0] dec_age;
  logic                  dec_expired;
  logic                  dec_orphan;
  logic                  dec_load;
  logic                  dec_leave;

  // The ready leaves a flop. It is made from the ring's next count, and its reset keeps it
  // low in the first cycle after reset, so nothing is taken then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ready_q <= 1'b0;
    end else begin
      in_ready_q <= in_room_next;
    end
  end

  assign lck_oq_np_ready = in_ready_q;
  assign in_push = oq_lck_np_valid && lck_oq_np_ready;

  // Orphans in the crossing queue. It holds at most NPH_ADV requests, because
  // each one holds a header credit until it leaves. While the requester is
  // down every request in it is an orphan, and the orphans leave first.
  logic [QUEUE_COUNT_W-1:0] queue_count_q;
  logic [QUEUE_COUNT_W-1:0] queue_orphans_q;
  logic [QUEUE_COUNT_W-1:0] queue_count_next;
  logic                     in_orphan;

  assign queue_count_next = queue_count_q + QUEUE_COUNT_W'(oq_lck_np_enq[0]) +
                            QUEUE_COUNT_W'(oq_lck_np_enq[1]) - QUEUE_COUNT_W'(in_push);
  assign in_orphan = err_lck_req_down || (queue_orphans_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q   <= '0;
      queue_orphans_q <= '0;
    end else begin
      queue_count_q <= queue_count_next;
      if (err_lck_req_down) begin
        queue_orphans_q <= queue_count_next;
      end else if (in_push && queue_orphans_q != '0) begin
        queue_orphans_q <= queue_orphans_q - 1'b1;
      end
    end
  end

  edy_lock_in u_in (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_age_tick      (trk_lck_age_tick),
      .in_push          (in_push),
      .in_wdata         (oq_lck_np),
      .in_orphan        (in_orphan),
      .in_room_next     (in_room_next),
      .in_req_down      (err_lck_req_down),
      .in_head_valid    (in_valid),
      .in_head_line     (head_line),
      .in_head_kind     (head_kind),
      .in_head_same_line(head_same_line),
      .in_load          (dec_load),
      .in_leave         (dec_leave),
      .in_dec_valid     (dec_valid_q),
      .in_dec           (dec_req),
      .in_dec_age       (dec_age),
      .in_dec_expired   (dec_expired),
      .in_dec_orphan    (dec_orphan),
      .in_empty         (in_empty)
  );

  // Lock table
  logic  [    N_LOCK-1:0] lock_valid_q;
  line_t [    N_LOCK-1:0] lock_line_q;
  logic  [    N_LOCK-1:0] lock_pick_q;
  logic                   lock_pick_valid_q;
  logic  [    N_LOCK-1:0] lock_spare_q;
  logic                   lock_move;
  logic                   lock_spare_any_q;
  logic                   lock_spare_many;
  logic  [    N_LOCK-1:0] lock_other;
  logic  [LOCK_IDX_W-1:0] lock_first_idx;
  logic                   lock_free_one;
  logic                   lock_free_two;
  logic                   grant;
  line_t                  grant_line;

  // The entry for the next grant is chosen a cycle ahead and held in a
  // one-hot register, so a grant only gates ready-made write enables. The
  // other free entries are kept in a register of their own, which keeps the
  // wide fan-out of the pick off the choice of the next one. After a grant we
  // move to the lowest other free entry. An entry released while the table
  // is full is picked up a cycle after its release, to keep the release
  // inputs off the pick.
  assign lock_other = lowest_set(lock_spare_q);
  assign lock_move  = grant || !lock_pick_valid_q;

  always_comb begin
    lock_first_idx = '0;
    for (int e = 0; e < N_LOCK; e++) begin
      lock_first_idx = lock_first_idx | (LOCK_IDX_W'(e) & {LOCK_IDX_W{lock_pick_q[e]}});
    end
  end

  // Whether a spare is left is also kept in a flop, from both outcomes of the move
  assign lock_spare_many = ((lock_spare_q & ~lock_other) != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_pick_q       <= N_LOCK'(1);
      lock_pick_valid_q <= 1'b1;
      lock_spare_q      <= ~N_LOCK'(1);
      lock_spare_any_q  <= 1'b1;
    end else begin
      if (lock_move) begin
        lock_pick_q       <= lock_other;
        lock_pick_valid_q <= lock_spare_any_q;
      end
      lock_spare_q <= (lock_spare_q & ~(lock_other &{N_LOCK{lock_move}})) | rel_mask;
      lock_spare_any_q <= (lock_move ? lock_spare_many : lock_spare_any_q) || (rel_mask != '0);
    end
  end

  assign lock_free_one = lock_pick_valid_q;
  assign lock_free_two = lock_pick_valid_q && lock_spare_any_q;

  // Side queue
  line_t                       park_probe_line;
  logic     [      N_PARK-1:0] park_probe_match;
  logic                        park_push;
  logic     [      N_PARK-1:0] park_free_slot;
  logic                        park_empty;
  logic                        park_entry_ok;
  logic                        park_wants_entry;
  logic                        dec_may_grant;
  logic     [PARK_COUNT_W-1:0] park_count_q;
  logic                        park_full;
  logic                        park_blocked;
  logic     [  LOCK_IDX_W-1:0] park_lock;

  logic                        exit_valid;
  logic                        exit_ready;
  logic     [      N_PARK-1:0] exit_slot;
  np_req_t                     exit_req;
  logic     [       AGE_W-1:0] exit_age;
  line_t                       exit_line;
  logic                        exit_orphan;
  logic                        exit_grant;
  logic                        exit_leave;

  // Output buffer
  logic                        out_push;
  logic                        out_from_exit;
  lck_req_t                    out_wdata;
  logic     [       AGE_W-1:0] out_wage;
  logic                        out_wmark;
  logic                        out_rmark;
  logic                        out_valid;
  lck_req_t                    out_rdata;
  logic     [       AGE_W-1:0] out_rage;
  logic                        out_full;
  logic                        out_empty;

  // Decision stage
  logic                        dec_atomic_q;
  logic     [      N_LOCK-1:0] dec_lock_q;
  logic     [      N_PARK-1:0] dec_park_q;
  logic                        dec_lock_hit;
  logic                        dec_park_hit;
  logic                        dec_free_pass;
  logic                        dec_to_park;
  logic                        dec_to_grant;
  logic                        dec_fits;
  logic                        dec_exit_match;

  // Compare of the input head, a cycle ahead of the decision
  logic     [      N_LOCK-1:0] head_lock_match;
  logic                        head_after_dec;

  assign park_probe_line = head_line;

  always_comb begin
    for (int e = 0; e < N_LOCK; e++) begin
      head_lock_match[e] = lock_valid_q[e] && (lock_line_q[e] == head_line);
    end
  end

  // The request in the decision stage is the one pushed just before the head
  assign head_after_dec = dec_valid_q && head_same_line;

  // Decide. An expired request, or any request while the far side is down,
  // goes on without a lock. Otherwise a request parks behind a lock or a
  // parked request of its line, an atomic takes an entry, and a read passes.
  assign dec_lock_hit = (dec_lock_q != '0);
  assign dec_park_hit = (dec_park_q != '0);
  assign dec_free_pass = far_down_q || dec_expired;
  assign dec_to_park = !dec_free_pass && (dec_lock_hit || dec_park_hit);
  assign dec_to_grant = !dec_free_pass && !dec_park_hit && !dec_lock_hit && dec_atomic_q;
  assign dec_fits = dec_to_park ? !park_full :
      (!dec_to_grant || (lock_free_one && !park_wants_entry));

  // The exit stage goes first. A parked request picked in this cycle may see
  // the decision stage leave beside it, which is safe because the two are of
  // different lines and the pick counts this grant. Grants wait while a
  // parked atomic of a free line waits for an entry, so it cannot starve.
  assign dec_leave = dec_valid_q && !exit_valid && (dec_to_park || !out_full) && dec_fits;
  assign dec_load = in_valid && !exit_valid && (!dec_valid_q || dec_leave);

  assign exit_leave = exit_valid && exit_ready && !out_full;
  assign dec_exit_match = ((dec_park_q & exit_slot) != '0);

  assign grant = (dec_leave && dec_to_grant) || (exit_leave && exit_grant);
  assign grant_line = exit_valid ? exit_line : dec_req.hdr.addr[63:LINE_LSB];
  assign park_push = dec_leave && dec_to_park;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_atomic_q <= 1'b0;
      dec_lock_q   <= '0;
      dec_park_q   <= '0;
    end else if (dec_load) begin
      dec_atomic_q <= is_atomic(head_kind);
      dec_lock_q   <= (head_lock_match & ~rel_mask) |
                      (lock_pick_q & {N_LOCK{dec_leave && dec_to_grant && head_after_dec}});
      dec_park_q <= park_probe_match | (park_free_slot & {N_PARK{park_push && head_after_dec}});
    end else begin
      dec_lock_q <= (dec_lock_q & ~rel_mask) |
                    (lock_pick_q & {N_LOCK{exit_leave && exit_grant && dec_exit_match}});
      dec_park_q <= dec_park_q & ~(exit_slot &{N_PARK{exit_leave}});
    end
  end

  // Lock table update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_valid_q <= '0;
    end else begin
      for (int e = 0; e < N_LOCK; e++) begin
        if (grant && lock_pick_q[e]) begin
          lock_valid_q[e] <= 1'b1;
        end else if (rel_mask[e]) begin
          lock_valid_q[e] <= 1'b0;
        end
      end
    end
  end

  // The picked entry is free, so its line is written every cycle and the
  // grant only sets the valid bit
  always_ff @(posedge clk) begin
    for (int e = 0; e < N_LOCK; e++) begin
      if (lock_pick_q[e]) begin
        lock_line_q[e] <= grant_line;
      end
    end
  end

  // Side queue occupancy, counted when a slot is taken or left
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_count_q <= '0;
    end else begin
      park_count_q <= park_count_q + PARK_COUNT_W'(park_push) - PARK_COUNT_W'(exit_leave);
    end
  end

  assign park_full = (park_count_q == PARK_COUNT_W'(N_PARK));

  // A parked atomic is picked only with an entry left after a grant of this
  // cycle. A pick needs the exit stage to leave, so its grant is counted
  // whether it leaves or not.
  assign dec_may_grant = dec_valid_q && dec_to_grant && !park_wants_entry;
  assign park_entry_ok = (exit_valid ? exit_grant : dec_may_grant) ? lock_free_two : lock_free_one;

  // The entry that holds the line of a parking request. A release in this
  // cycle reaches the new slot a cycle late, like every other slot.
  always_comb begin
    park_lock = '0;
    for (int e = 0; e < N_LOCK; e++) begin
      park_lock = park_lock | (LOCK_IDX_W'(e) & {LOCK_IDX_W{dec_lock_q[e]}});
    end
  end

  assign park_blocked = dec_lock_hit;

  edy_lock_park u_park (
      .clk              (clk),
      .rst_n            (rst_n),
      .park_age_tick    (trk_lck_age_tick),
      .park_far_down    (err_lck_far_down),
      .park_req_down    (err_lck_req_down),
      .park_probe_line  (park_probe_line),
      .park_probe_match (park_probe_match),
      .park_push        (park_push),
      .park_push_req    (dec_req),
      .park_push_age    (dec_age),
      .park_push_atomic (dec_atomic_q),
      .park_push_wait   (dec_park_q),
      .park_push_blocked(park_blocked),
      .park_push_lock   (park_lock),
      .park_push_orphan (dec_orphan),
      .park_free_slot   (park_free_slot),
      .park_empty       (park_empty),
      .park_rel_valid   (rel_lck_valid),
      .park_rel_idx     (rel_lck_idx),
      .park_entry_ok    (park_entry_ok),
      .park_wants_entry (park_wants_entry),
      .exit_valid       (exit_valid),
      .exit_ready       (exit_ready),
      .exit_slot        (exit_slot),
      .exit_req         (exit_req),
      .exit_age         (exit_age),
      .exit_line        (exit_line),
      .exit_orphan      (exit_orphan),
      .exit_grant       (exit_grant),
      .exit_leave       (exit_leave),
      .exit_lock        (lock_first_idx)
  );

  // Toward the issue stage
  assign out_push = (dec_leave && !dec_to_park) || exit_leave;

  // The output data is steered by the exit slot rather than by exit_valid,
  // which is the same whenever the exit stage holds a request, so the wide
  // select stays off the flop that gates the pick
  assign out_from_exit = (exit_slot != '0);

  always_comb begin
    if (out_from_exit) begin
      out_wdata.req      = exit_req;
      out_wdata.locked   = exit_grant;
      out_wdata.lock_idx = exit_grant ? lock_first_idx : '0;
      out_wage           = exit_age;
      out_wmark          = exit_orphan;
    end else begin
      out_wdata.req      = dec_req;
      out_wdata.locked   = dec_to_grant;
      out_wdata.lock_idx = dec_to_grant ? lock_first_idx : '0;
      out_wage           = dec_age;
      out_wmark          = dec_orphan;
    end
    // The mark has flops of its own in the buffer
    out_wdata.orphan = 1'b0;
  end

  edy_lock_buf #(
      .WIDTH($bits(lck_req_t))
  ) u_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .buf_age_tick(trk_lck_age_tick),
      .buf_push    (out_push),
      .buf_wdata   (out_wdata),
      .buf_wage    (out_wage),
      .buf_wmark   (out_wmark),
      .buf_mark_all(err_lck_req_down),
      .buf_pop     (lck_trk_np_valid && trk_lck_np_ready),
      .buf_valid   (out_valid),
      .buf_rdata   (out_rdata),
      .buf_rage    (out_rage),
      .buf_rmark   (out_rmark),
      .buf_full    (out_full),
      .buf_empty   (out_empty)
  );

  assign lck_trk_np_valid = out_valid;

  always_comb begin
    lck_trk_np = out_rdata;
    lck_trk_np.req.age = out_rage;
    lck_trk_np.orphan = out_rmark;
  end

  // Flush done comes from a flop. Nothing can be inside a cycle after the
  // stage was empty and took nothing, and the flag rises a cycle after the
  // last request has left.
  logic flush_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_done_q <= 1'b0;
    end else begin
      flush_done_q <= in_empty && !dec_valid_q && park_empty && !exit_valid && out_empty &&
          !in_push;
    end
  end

  assign lck_flush_done = flush_done_q;

endmodule
