// Input ring of the lock stage. Requests stay in their entry from arrival
// until they leave the decision stage, which only moves a pointer, so the
// decision never steers the wide payload. Every entry counts
// completion-timeout ticks.
module edy_lock_in
  import edy_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_age_tick,

    input  logic    in_push,
    input  np_req_t in_wdata,
    input  logic    in_orphan,
    output logic    in_room_next,

    // every entry becomes an orphan while the requester is down
    input logic in_req_down,

    // next request for the decision stage
    output logic                      in_head_valid,
    output logic      [63-LINE_LSB:0] in_head_line,
    output tlp_kind_e                 in_head_kind,
    // the head has the line of the request pushed just before it
    output logic                      in_head_same_line,

    // request in the decision stage
    input  logic                in_load,
    input  logic                in_leave,
    output logic                in_dec_valid,
    output np_req_t             in_dec,
    output logic    [AGE_W-1:0] in_dec_age,
    output logic                in_dec_expired,
    output logic                in_dec_orphan,
    output logic                in_empty
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = 2;

  typedef struct packed {
    logic [63-LINE_LSB:0] line;
    tlp_kind_e            kind;
  } head_t;

  logic      [    DEPTH-1:0]            valid_q;
  np_req_t   [    DEPTH-1:0]            data_q;
  logic      [    DEPTH-1:0][AGE_W-1:0] age_q;
  logic      [    DEPTH-1:0][AGE_W-1:0] age_next;
  logic      [    DEPTH-1:0]            expired_q;
  logic      [    DEPTH-1:0]            same_line_q;
  logic      [    DEPTH-1:0]            orphan_q;
  logic      [    PTR_W-1:0]            last_ptr;
  logic      [    PTR_W-1:0]            write_ptr_q;
  logic      [    PTR_W-1:0]            head_ptr_q;
  logic      [    PTR_W-1:0]            dec_ptr_q;
  logic                                 dec_valid_q;
  logic      [          2:0]            used;
  logic      [    PTR_W-1:0]            head_after_ptr;
  head_t                                head_stay;
  head_t                                head_move;
  logic      [63-LINE_LSB:0]            head_line_q;
  tlp_kind_e                            head_kind_q;

  function automatic logic [AGE_W-1:0] age_step(input logic [AGE_W-1:0] age, input logic tick);
    return (tick && (age != AGE_EXPIRED)) ? age + 1'b1 : age;
  endfunction

  // The decision stage holds one entry and two more may wait, so one entry is always free
  always_comb begin
    used = '0;
    for (int i = 0; i < DEPTH; i++) begin
      used = used + 3'(valid_q[i]);
    end
  end

  assign in_room_next = ((used + 3'(in_push) - 3'(in_leave)) < 3'd3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q     <= '0;
      write_ptr_q <= '0;
      head_ptr_q  <= '0;
      dec_ptr_q   <= '0;
      dec_valid_q <= 1'b0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (in_push && write_ptr_q == PTR_W'(i)) begin
          valid_q[i] <= 1'b1;
        end else if (in_leave && dec_ptr_q == PTR_W'(i)) begin
          valid_q[i] <= 1'b0;
        end
      end
      if (in_push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (in_load) begin
        head_ptr_q <= head_ptr_q + 1'b1;
        dec_ptr_q  <= head_ptr_q;
      end
      dec_valid_q <= in_load || (dec_valid_q && !in_leave);
    end
  end

  // Orphan marks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      orphan_q <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (in_req_down) begin
          orphan_q[i] <= 1'b1;
        end else if (in_push && write_ptr_q == PTR_W'(i)) begin
          orphan_q[i] <= in_orphan;
        end
      end
    end
  end

  // The free entry at the write pointer takes the input every cycle. The age
  // travels with the data and is written before any use, so neither is reset.
  // Whether an age has expired is kept beside it, to keep the compare off the
  // decision.
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      if (!valid_q[i] && write_ptr_q == PTR_W'(i)) begin
        age_next[i] = age_step(in_wdata.age, in_age_tick);
      end else begin
        age_next[i] = age_step(age_q[i], in_age_tick);
      end
    end
  end

  // Each entry also records whether its line is that of the entry pushed
  // before it, so the decision stage knows from a flop whether the head
  // follows it on the same line
  assign last_ptr = write_ptr_q - 1'b1;

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (!valid_q[i] && write_ptr_q == PTR_W'(i)) begin
        data_q[i] <= in_wdata;
        same_line_q[i] <= (in_wdata.hdr.addr[63:LINE_LSB] ==
                           data_q[last_ptr].hdr.addr[63:LINE_LSB]);
      end
      age_q[i]     <= age_next[i];
      expired_q[i] <= (age_next[i] == AGE_EXPIRED);
    end
  end

  // The line and kind of the head are kept in flops of their own, so the
  // compare of the head starts from flops. Each candidate is what its entry
  // will hold after this cycle, and the load only selects.
  assign head_after_ptr = head_ptr_q + 1'b1;
  always_comb begin
    if (!valid_q[head_ptr_q] && write_ptr_q == head_ptr_q) begin
      head_stay = '{line: in_wdata.hdr.addr[63:LINE_LSB], kind: in_wdata.kind};
    end else begin
      head_stay = '{
          line: data_q[head_ptr_q].hdr.addr[63:LINE_LSB],
          kind: data_q[head_ptr_q].kind
      };
    end
    if (!valid_q[head_after_ptr] && write_ptr_q == head_after_ptr) begin
      head_move = '{line: in_wdata.hdr.addr[63:LINE_LSB], kind: in_wdata.kind};
    end else begin
      head_move = '{
          line: data_q[head_after_ptr].hdr.addr[63:LINE_LSB],
          kind: data_q[head_after_ptr].kind
      };
    end
  end

  always_ff @(posedge clk) begin
    if (in_load) begin
      head_line_q <= head_move.line;
      head_kind_q <= head_move.kind;
    end else begin
      head_line_q <= head_stay.line;
      head_kind_q <= head_stay.kind;
    end
  end

  assign in_head_valid = valid_q[head_ptr_q];
  assign in_head_line = head_line_q;
  assign in_head_kind = head_kind_q;
  assign in_head_same_line = same_line_q[head_ptr_q];
  assign in_dec_valid = dec_valid_q;
  assign in_dec = data_q[dec_ptr_q];
  assign in_dec_age = age_q[dec_ptr_q];
  assign in_dec_expired = expired_q[dec_ptr_q];
  assign in_dec_orphan = orphan_q[dec_ptr_q];
  assign in_empty = (valid_q == '0);

endmodule
