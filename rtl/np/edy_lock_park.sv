// Side queue of the lock stage: parked requests, the order among them, and
// the exit stage. A request parks with the slots of its line that are ahead of
// it and the lock entry that holds its line, and both are cleared as those
// slots leave and that entry is released. Each cycle we pick the oldest slot
// that may leave, register the pick, and send that slot out from the exit
// stage in the next cycle. Lines, ages and order stay in flops, and the rest
// of each parked request sits in a one-port RAM that the pick reads.
module edy_lock_park
  import edy_pkg::*;
#(
    localparam int unsigned LINE_W = 64 - LINE_LSB
) (
    input logic clk,
    input logic rst_n,
    input logic park_age_tick,
    // far side down, as the input before its register
    input logic park_far_down,
    // every slot becomes an orphan while the requester is down
    input logic park_req_down,

    // line of the request about to enter the decision stage
    input  logic [LINE_W-1:0] park_probe_line,
    output logic [N_PARK-1:0] park_probe_match,

    // park from the decision stage, into the lowest free slot
    input  logic                     park_push,
    input  np_req_t                  park_push_req,
    input  logic    [     AGE_W-1:0] park_push_age,
    input  logic                     park_push_atomic,
    input  logic    [    N_PARK-1:0] park_push_wait,
    input  logic                     park_push_blocked,
    input  logic    [LOCK_IDX_W-1:0] park_push_lock,
    input  logic                     park_push_orphan,
    output logic    [    N_PARK-1:0] park_free_slot,
    output logic                     park_empty,

    // lock entries released at the end of the cycle
    input logic [1:0]                 park_rel_valid,
    input logic [1:0][LOCK_IDX_W-1:0] park_rel_idx,

    // pick: a lock entry is left for a parked atomic
    input  logic park_entry_ok,
    output logic park_wants_entry,

    // exit stage
    output logic                     exit_valid,
    // the slot's request was read in the last cycle
    output logic                     exit_ready,
    output logic    [    N_PARK-1:0] exit_slot,
    output np_req_t                  exit_req,
    output logic    [     AGE_W-1:0] exit_age,
    output logic    [    LINE_W-1:0] exit_line,
    output logic                     exit_orphan,
    output logic                     exit_grant,
    input  logic                     exit_leave,
    input  logic    [LOCK_IDX_W-1:0] exit_lock
);

  localparam int unsigned SLOT_W = $clog2(N_PARK);

  // What the RAM keeps of a parked request: all but the line and the age
  typedef struct packed {
    logic [2:0]           fmt;
    logic [4:0]           typ;
    logic [2:0]           tc;
    logic [2:0]           attr;
    logic                 th;
    logic                 td;
    logic                 ep;
    logic [1:0]           at;
    logic [9:0]           length;
    logic [15:0]          req_id;
    logic [TAG_W-1:0]     tag;
    logic [3:0]           last_be;
    logic [3:0]           first_be;
    logic [LINE_LSB-1:0]  offset;
    logic [15:0]          cpl_id;
    logic [2:0]           cpl_status;
    logic                 bcm;
    logic [11:0]          byte_count;
    tlp_kind_e            kind;
    dest_e                dest;
    cpl_status_e          rej_status;
    logic [WIN_IDX_W-1:0] win;
    logic                 lut_hit;
    logic [LUT_IDX_W-1:0] lut_idx;
    logic                 fabric_only;
    logic [255:0]         operand;
  } park_word_t;

  // The line and the age have flops of their own
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic park_word_t park_pack(input np_req_t req);
    park_word_t word;
    word.fmt         = req.hdr.fmt;
    word.typ         = req.hdr.typ;
    word.tc          = req.hdr.tc;
    word.attr        = req.hdr.attr;
    word.th          = req.hdr.th;
    word.td          = req.hdr.td;
    word.ep          = req.hdr.ep;
    word.at          = req.hdr.at;
    word.length      = req.hdr.length;
    word.req_id      = req.hdr.req_id;
    word.tag         = req.hdr.tag;
    word.last_be     = req.hdr.last_be;
    word.first_be    = req.hdr.first_be;
    word.offset      = req.hdr.addr[LINE_LSB-1:0];
    word.cpl_id      = req.hdr.cpl_id;
    word.cpl_status  = req.hdr.cpl_status;
    word.bcm         = req.hdr.bcm;
    word.byte_count  = req.hdr.byte_count;
    word.kind        = req.kind;
    word.dest        = req.dest;
    word.rej_status  = req.rej_status;
    word.win         = req.win;
    word.lut_hit     = req.lut_hit;
    word.lut_idx     = req.lut_idx;
    word.fabric_only = req.fabric_only;
    word.operand     = req.operand;
    return word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic np_req_t park_unpack(input park_word_t word, input logic [LINE_W-1:0] line,
                                          input logic [AGE_W-1:0] age);
    np_req_t req;
    req.hdr.fmt        = word.fmt;
    req.hdr.typ        = word.typ;
    req.hdr.tc         = word.tc;
    req.hdr.attr       = word.attr;
    req.hdr.th         = word.th;
    req.hdr.td         = word.td;
    req.hdr.ep         = word.ep;
    req.hdr.at         = word.at;
    req.hdr.length     = word.length;
    req.hdr.req_id     = word.req_id;
    req.hdr.tag        = word.tag;
    req.hdr.last_be    = word.last_be;
    req.hdr.first_be   = word.first_be;
    req.hdr.addr       = {line, word.offset};
    req.hdr.cpl_id     = word.cpl_id;
    req.hdr.cpl_status = word.cpl_status;
    req.hdr.bcm        = word.bcm;
    req.hdr.byte_count = word.byte_count;
    req.kind           = word.kind;
    req.dest           = word.dest;
    req.rej_status     = word.rej_status;
    req.win            = word.win;
    req.lut_hit        = word.lut_hit;
    req.lut_idx        = word.lut_idx;
    req.fabric_only    = word.fabric_only;
    req.age            = age;
    req.operand        = word.operand;
    return req;
  endfunction

  function automatic logic [SLOT_W-1:0] slot_index(input logic [N_PARK-1:0] onehot);
    logic [SLOT_W-1:0] index;
    index = '0;
    for (int i = 0; i < N_PARK; i++) begin
      index = index | (SLOT_W'(i) & {SLOT_W{onehot[i]}});
    end
    return index;
  endfunction

  // Slot state
  logic [N_PARK-1:0]                 slot_valid_q;
  logic [N_PARK-1:0][    LINE_W-1:0] slot_line_q;
  logic [N_PARK-1:0][     AGE_W-1:0] slot_age_q;
  logic [N_PARK-1:0]                 slot_atomic_q;
  logic [N_PARK-1:0][    N_PARK-1:0] slot_wait_q;
  logic [N_PARK-1:0]                 slot_blocked_q;
  logic [N_PARK-1:0][LOCK_IDX_W-1:0] slot_lock_q;
  logic [N_PARK-1:0]                 slot_orphan_q;
  // older_q[i][j]: slot j parked before slot i
  logic [N_PARK-1:0][    N_PARK-1:0] older_q;

  logic [N_PARK-1:0][     AGE_W-1:0] slot_age_next;
  logic [N_PARK-1:0]                 slot_free_exit;
  logic [N_PARK-1:0]                 slot_free_exit_next;
  logic [N_PARK-1:0]                 slot_line_free_next;
  logic [N_PARK-1:0]                 slot_ready;
  logic [N_PARK-1:0]                 slot_eligible_read;
  logic [N_PARK-1:0]                 slot_eligible_all;
  logic [N_PARK-1:0]                 pick_read;
  logic [N_PARK-1:0]                 pick_all;
  logic [N_PARK-1:0]                 slot_valid_next;
  logic [N_PARK-1:0]                 leave_read_next;
  logic [N_PARK-1:0]                 leave_all_next;
  logic [N_PARK-1:0]                 leave_read_q;
  logic [N_PARK-1:0]                 leave_all_q;
  logic [N_PARK-1:0]                 pick_slot;
  logic                              pick_allowed;
  logic                              pick_any;
  logic                              wants_entry_q;
  logic                              pick;
  logic                              pick_grant;
  logic [N_PARK-1:0]                 exit_gone;
  logic [N_PARK-1:0]                 exit_waiters;
  logic [N_PARK-1:0]                 slot_released;
  logic [       1:0]                 rel_valid_q;
  logic [       1:0][LOCK_IDX_W-1:0] rel_idx_q;

  logic                              exit_valid_q;
  logic [N_PARK-1:0]                 exit_slot_q;
  logic                              exit_grant_q;

  function automatic logic [AGE_W-1:0] age_step(input logic [AGE_W-1:0] age, input logic tick);
    return (tick && (age != AGE_EXPIRED)) ? age + 1'b1 : age;
  endfunction

  // Line compare of the probe against every slot
  always_comb begin
    for (int i = 0; i < N_PARK; i++) begin
      park_probe_match[i] = slot_valid_q[i] && (slot_line_q[i] == park_probe_line);
    end
  end

  // Lowest free slot, with the slots below it found by a prefix OR in log steps
  always_comb begin
    logic [N_PARK-1:0] below;
    below = ~slot_valid_q << 1;
    for (int step = 1; step < N_PARK; step = step * 2) begin
      below = below | (below << step);
    end
    park_free_slot = ~slot_valid_q & ~below;
  end


  assign park_empty = (slot_valid_q == '0);

  // Which slots may leave. A slot of a live line leaves when nothing of its
  // line is ahead of it, its line is unlocked and, for an atomic, an entry is
  // left. An expired slot, or any slot while the far side is down, leaves
  // without a lock whatever its line. Whether an entry is left comes late,
  // so the pick is made both ways and park_entry_ok only selects.
  //
  // Both answers are registered from the state each slot will have in the
  // next cycle, because the pick addresses the request RAM and must start at
  // flops. The slot in the exit stage is masked where they are used.
  always_comb begin
    for (int i = 0; i < N_PARK; i++) begin
      logic line_free;
      logic atomic;
      slot_valid_next[i] = (park_push && park_free_slot[i]) || (slot_valid_q[i] && !exit_gone[i]);
      line_free = slot_valid_q[i] ? slot_line_free_next[i] :
          ((park_push_wait == '0) && !park_push_blocked);
      atomic = slot_valid_q[i] ? slot_atomic_q[i] : park_push_atomic;
      leave_all_next[i] = slot_valid_next[i] && (slot_free_exit_next[i] || line_free);
      leave_read_next[i] = slot_valid_next[i] && (slot_free_exit_next[i] || (line_free && !atomic));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leave_read_q <= '0;
      leave_all_q  <= '0;
    end else begin
      leave_read_q <= leave_read_next;
      leave_all_q  <= leave_all_next;
    end
  end

  always_comb begin
    for (int i = 0; i < N_PARK; i++) begin
      slot_ready[i] = !(exit_valid_q && exit_slot_q[i]);
      slot_eligible_read[i] = slot_ready[i] && leave_read_q[i];
      slot_eligible_all[i] = slot_ready[i] && leave_all_q[i];
    end
  end

  // Oldest eligible slot, for both answers of the entry check
  always_comb begin
    for (int i = 0; i < N_PARK; i++) begin
      pick_read[i] = slot_eligible_read[i] && ((slot_eligible_read & older_q[i]) == '0);
      pick_all[i]  = slot_eligible_all[i] && ((slot_eligible_all & older_q[i]) == '0);
    end
  end

  assign pick_slot = park_entry_ok ? pick_all : pick_read;
  assign pick_any = park_entry_ok ? (slot_eligible_all != '0) : (slot_eligible_read != '0);
  assign pick_allowed = !exit_valid_q || exit_leave;
  assign pick = pick_any && pick_allowed;
  assign pick_grant = park_entry_ok && ((pick_all & slot_atomic_q & ~slot_free_exit) != '0);

  // A parked atomic of a free line that waits for an entry holds back new
  // grants. The flag is registered from the state the slots will have in the
  // next cycle, so it is up as soon as such an atomic may leave and a new
  // atomic cannot take its entry first.
  always_comb begin
    for (int i = 0; i < N_PARK; i++) begin
      slot_line_free_next[i] = ((slot_wait_q[i] & ~exit_gone) == '0) && !exit_waiters[i] &&
                               (!slot_blocked_q[i] || slot_released[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wants_entry_q <= 1'b0;
    end else begin
      wants_entry_q <= ((slot_valid_q & ~exit_gone & ~slot_free_exit_next & slot_line_free_next &
                         slot_atomic_q) != '0);
    end
  end

  assign park_wants_entry = wants_entry_q;

  // Exit stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exit_valid_q <= 1'b0;
      exit_slot_q  <= '0;
      exit_grant_q <= 1'b0;
    end else if (pick_allowed) begin
      exit_valid_q <= pick;
      exit_slot_q  <= pick_slot;
      exit_grant_q <= pick_grant;
    end
  end

  assign exit_orphan = ((slot_orphan_q & exit_slot_q) != '0);

  always_comb begin
    exit_age  = '0;
    exit_line = '0;
    for (int i = 0; i < N_PARK; i++) begin
      exit_age  = exit_age | (slot_age_q[i] & {AGE_W{exit_slot_q[i]}});
      exit_line = exit_line | (slot_line_q[i] & {LINE_W{exit_slot_q[i]}});
    end
  end

  assign exit_valid = exit_valid_q;
  assign exit_slot  = exit_slot_q;
  assign exit_grant = exit_grant_q;

  // Request RAM. A park writes its slot and otherwise the exit stage of the
  // next cycle reads its slot, either the new pick or the held one. The
  // decision stage parks only while the exit stage is empty, so the two meet
  // only when a park and a new pick fall in one cycle. The park wins, and the
  // picked slot is read in the next cycle and leaves a cycle late.
  logic                    exit_next_valid;
  logic       [SLOT_W-1:0] exit_next_index;
  logic       [SLOT_W-1:0] pick_index;
  logic                    store_read;
  logic                    exit_ready_q;
  park_word_t              store_rdata;

  assign pick_index = park_entry_ok ? slot_index(pick_all) : slot_index(pick_read);
  assign exit_next_valid = pick_allowed ? pick : exit_valid_q;
  assign exit_next_index = pick_allowed ? pick_index : slot_index(exit_slot_q);
  assign store_read = exit_next_valid && !park_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exit_ready_q <= 1'b0;
    end else begin
      exit_ready_q <= store_read;
    end
  end

  edy_ram_sp #(
      .WIDTH($bits(park_word_t)),
      .DEPTH(N_PARK)
  ) u_store (
      .clk      (clk),
      .ram_en   (park_push || store_read),
      .ram_we   (park_push),
      .ram_addr (park_push ? slot_index(park_free_slot) : exit_next_index),
      .ram_wdata(park_pack(park_push_req)),
      .ram_rdata(store_rdata)
  );

  assign exit_ready = exit_ready_q;
  assign exit_req   = park_unpack(store_rdata, exit_line, exit_age);

  // Releases reach the parked slots a cycle late, to keep the release inputs
  // off the compares of every slot. A slot then leaves a cycle later. This is
  // safe because a released entry is picked for a new grant no earlier than
  // the cycle after its release, and granted no earlier than the cycle after
  // that, by which time the late release has been applied.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_valid_q <= '0;
      rel_idx_q   <= '0;
    end else begin
      rel_valid_q <= park_rel_valid;
      rel_idx_q   <= park_rel_idx;
    end
  end

  // Slots that wait on the leaving slot take over its lock entry
  assign exit_gone = exit_slot_q & {N_PARK{exit_leave}};
  always_comb begin
    for (int j = 0; j < N_PARK; j++) begin
      exit_waiters[j]  = exit_leave && exit_grant_q && ((slot_wait_q[j] & exit_slot_q) != '0);
      slot_released[j] = 1'b0;
      for (int k = 0; k < 2; k++) begin
        slot_released[j] = slot_released[j] || (rel_valid_q[k] && (rel_idx_q[k] == slot_lock_q[j]));
      end
    end
  end

  // Control state of the slots. The state of a new slot is written into
  // every free slot in every cycle, so the push itself only sets the valid
  // bit and the priority pick of the free slot stays off these few bits.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q   <= '0;
      slot_atomic_q  <= '0;
      slot_wait_q    <= '0;
      slot_blocked_q <= '0;
      slot_lock_q    <= '0;
      slot_orphan_q  <= '0;
      older_q        <= '0;
    end else begin
      for (int i = 0; i < N_PARK; i++) begin
        if (park_push && park_free_slot[i]) begin
          slot_valid_q[i] <= 1'b1;
        end else if (exit_gone[i]) begin
          slot_valid_q[i] <= 1'b0;
        end

        if (!slot_valid_q[i]) begin
          slot_atomic_q[i]  <= park_push_atomic;
          slot_wait_q[i]    <= park_push_wait;
          slot_blocked_q[i] <= park_push_blocked;
          slot_lock_q[i]    <= park_push_lock;
        end else begin
          slot_wait_q[i] <= slot_wait_q[i] & ~exit_gone;
          if (exit_waiters[i]) begin
            slot_blocked_q[i] <= 1'b1;
            slot_lock_q[i]    <= exit_lock;
          end else if (slot_released[i]) begin
            slot_blocked_q[i] <= 1'b0;
          end
        end
      end

      for (int i = 0; i < N_PARK; i++) begin
        if (park_req_down) begin
          slot_orphan_q[i] <= 1'b1;
        end else if (!slot_valid_q[i]) begin
          slot_orphan_q[i] <= park_push_orphan;
        end
      end

      // A free slot is younger than every other
      for (int i = 0; i < N_PARK; i++) begin
        for (int j = 0; j < N_PARK; j++) begin
          if (!slot_valid_q[i]) begin
            older_q[i][j] <= (i != j);
          end else if (!slot_valid_q[j]) begin
            older_q[i][j] <= 1'b0;
          end
        end
      end
    end
  end

  // The lowest free slot takes the line every cycle, and every free slot
  // the age, so the push only reaches the valid bits. Both are written before
  // any use, so neither is reset.
  always_comb begin
    for (int i = 0; i < N_PARK; i++) begin
      slot_age_next[i] = age_step(slot_valid_q[i] ? slot_age_q[i] : park_push_age, park_age_tick);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < N_PARK; i++) begin
      if (park_free_slot[i]) begin
        slot_line_q[i] <= park_push_req.hdr.addr[63:LINE_LSB];
      end
      slot_age_q[i] <= slot_age_next[i];
    end
  end

  // Whether a slot leaves without a lock is registered per slot, from the
  // far side's down input and the next age, to spread the fan-out of the
  // down state
  always_comb begin
    for (int i = 0; i < N_PARK; i++) begin
      slot_free_exit_next[i] = park_far_down || (slot_age_next[i] == AGE_EXPIRED);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free_exit <= '0;
    end else begin
      slot_free_exit <= slot_free_exit_next;
    end
  end

endmodule
