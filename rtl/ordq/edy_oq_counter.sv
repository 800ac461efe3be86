// Sequence counter that moves by up to three up or one down per cycle. Only
// the low byte is added within the cycle. The upper part keeps its neighbours
// +1 and -1 in registers and takes one of them on a carry or borrow, so no
// 32-bit carry chain lies between the step inputs and the count or its
// look-ahead outputs.
module edy_oq_counter
  import edy_pkg::*;
#(
    parameter int unsigned LOW_W = 8
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic [1:0] count_up,
    input  logic       count_down,
    input  logic [1:0] count_up_next,
    input  logic       count_down_next,
    output seq_t       count_value,
    output seq_t       count_plus_one,
    output seq_t       count_plus_two,
    output seq_t       count_plus_three,
    output seq_t       count_plus_four,
    output seq_t       count_plus_five,
    output seq_t       count_plus_six,
    output seq_t       count_plus_seven,
    output seq_t       count_plus_eight,
    output seq_t       count_minus_one,
    output seq_t       count_minus_two
);

  localparam int unsigned HIGH_W = SEQ_W - LOW_W;

  logic [ LOW_W-1:0] low_q;
  logic [HIGH_W-1:0] high_q;
  logic [HIGH_W-1:0] high_up_q;
  logic [HIGH_W-1:0] high_down_q;
  logic [ LOW_W-1:0] low_next;
  logic              low_bottom_q;
  logic              next_top;
  logic              next_near_top;
  logic              next_three_top;
  logic              next_bottom;
  logic              carry;
  logic              borrow;
  logic              carry_q;
  logic              borrow_q;
  logic              next_up_one;
  logic              next_up_two;
  logic              next_up_three;
  logic              next_down;
  logic [ LOW_W-1:0] low_one;
  logic [ LOW_W-1:0] low_two;
  logic [ LOW_W-1:0] low_three;
  logic [ LOW_W-1:0] low_four;
  logic [ LOW_W-1:0] low_five;
  logic [ LOW_W-1:0] low_six;
  logic [ LOW_W-1:0] low_seven;
  logic [ LOW_W-1:0] low_eight;

  // Low byte and its wrap. The wrap of a cycle is decided a cycle ahead from
  // the caller's next step, which must be the step it registers into
  // count_up and count_down, because the carry selects every upper flop.
  assign low_next = low_q + LOW_W'(count_up) - LOW_W'(count_down);
  assign next_top = (low_next == '1);
  assign next_near_top = (low_next >= LOW_W'((1 << LOW_W) - 2));
  assign next_three_top = (low_next >= LOW_W'((1 << LOW_W) - 3));
  assign next_bottom = (low_next == '0);
  assign next_up_one = (count_up_next == 2'd1 && !count_down_next) ||
      (count_up_next == 2'd2 && count_down_next);
  assign next_up_two = (count_up_next == 2'd2 && !count_down_next) ||
      (count_up_next == 2'd3 && count_down_next);
  assign next_up_three = (count_up_next == 2'd3) && !count_down_next;
  assign next_down = (count_up_next == 2'd0) && count_down_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_q  <= 1'b0;
      borrow_q <= 1'b0;
    end else begin
      carry_q  <= (next_up_one && next_top) || (next_up_two && next_near_top) ||
          (next_up_three && next_three_top);
      borrow_q <= next_down && next_bottom;
    end
  end

  assign carry  = carry_q;
  assign borrow = borrow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q <= '0;
    end else begin
      low_q <= low_next;
    end
  end

  // Neighbours of the upper part
  // A carry makes the old +1 neighbour the count and the old count the -1
  // neighbour, and a borrow the other way round, so both neighbours that can
  // be needed next are exact at once. The far neighbour is only needed once
  // the low byte has come most of the way round, at least 80 cycles later, so
  // we step it in a pipeline of one byte per stage and load it once that has
  // run through with the count unchanged. A single 24-bit step would be
  // mapped to a ripple chain longer than the clock.
  localparam int unsigned CHUNK_W = 8;
  localparam int unsigned N_CHUNK = (HIGH_W + CHUNK_W - 1) / CHUNK_W;
  localparam int unsigned PIPE_W = N_CHUNK * CHUNK_W;

  logic [N_CHUNK-1:0][PIPE_W-1:0] up_pipe_q;
  logic [N_CHUNK-1:0][PIPE_W-1:0] down_pipe_q;
  logic [N_CHUNK-1:0]             up_carry_q;
  logic [N_CHUNK-1:0]             down_borrow_q;
  logic [N_CHUNK-1:0]             changed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_pipe_q <= '0;
      down_pipe_q <= '0;
      up_carry_q <= '0;
      down_borrow_q <= '0;
      changed_q <= '1;
    end else begin
      for (int c = 0; c < N_CHUNK; c++) begin
        logic [PIPE_W-1:0] up_in;
        logic [PIPE_W-1:0] down_in;
        logic              carry_in;
        logic              borrow_in;
        up_in = (c == 0) ? PIPE_W'(high_q) : up_pipe_q[c-1];
        down_in = (c == 0) ? PIPE_W'(high_q) : down_pipe_q[c-1];
        carry_in = (c == 0) || up_carry_q[c-1];
        borrow_in = (c == 0) || down_borrow_q[c-1];
        up_pipe_q[c] <= up_in;
        down_pipe_q[c] <= down_in;
        up_pipe_q[c][c*CHUNK_W+:CHUNK_W] <= up_in[c*CHUNK_W+:CHUNK_W] + CHUNK_W'(carry_in);
        down_pipe_q[c][c*CHUNK_W+:CHUNK_W] <= down_in[c*CHUNK_W+:CHUNK_W] - CHUNK_W'(borrow_in);
        up_carry_q[c] <= carry_in && (up_in[c*CHUNK_W+:CHUNK_W] == '1);
        down_borrow_q[c] <= borrow_in && (down_in[c*CHUNK_W+:CHUNK_W] == '0);
      end
      changed_q <= {changed_q[N_CHUNK-2:0], carry || borrow};
    end
  end

  // Upper part and its neighbours
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_q <= '0;
      high_up_q <= HIGH_W'(1);
      high_down_q <= '1;
    end else if (carry) begin
      high_q <= high_up_q;
      high_down_q <= high_q;
    end else if (borrow) begin
      high_q <= high_down_q;
      high_up_q <= high_q;
    end else if (changed_q == '0) begin
      high_up_q   <= up_pipe_q[N_CHUNK-1][HIGH_W-1:0];
      high_down_q <= down_pipe_q[N_CHUNK-1][HIGH_W-1:0];
    end
  end

  // Count and its look-ahead values. The wrap of each look-ahead selects
  // every upper bit, so it comes from a register loaded from the next low
  // byte, rather than from the end of an incrementer.
  logic [8:1] low_wrap_q;
  logic       low_below_two_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_wrap_q <= '0;
      low_bottom_q <= 1'b1;
      low_below_two_q <= 1'b1;
    end else begin
      for (int n = 1; n <= 8; n++) begin
        low_wrap_q[n] <= (low_next >= LOW_W'((1 << LOW_W) - n));
      end
      low_bottom_q <= (low_next == '0);
      low_below_two_q <= (low_next < LOW_W'(2));
    end
  end

  assign low_one = low_q + LOW_W'(1);
  assign low_two = low_q + LOW_W'(2);
  assign low_three = low_q + LOW_W'(3);
  assign low_four = low_q + LOW_W'(4);
  assign low_five = low_q + LOW_W'(5);
  assign low_six = low_q + LOW_W'(6);
  assign low_seven = low_q + LOW_W'(7);
  assign low_eight = low_q + LOW_W'(8);
  assign count_value = {high_q, low_q};
  assign count_plus_one = {low_wrap_q[1] ? high_up_q : high_q, low_one};
  assign count_plus_two = {low_wrap_q[2] ? high_up_q : high_q, low_two};
  assign count_plus_three = {low_wrap_q[3] ? high_up_q : high_q, low_three};
  assign count_plus_four = {low_wrap_q[4] ? high_up_q : high_q, low_four};
  assign count_plus_five = {low_wrap_q[5] ? high_up_q : high_q, low_five};
  assign count_plus_six = {low_wrap_q[6] ? high_up_q : high_q, low_six};
  assign count_plus_seven = {low_wrap_q[7] ? high_up_q : high_q, low_seven};
  assign count_plus_eight = {low_wrap_q[8] ? high_up_q : high_q, low_eight};
  assign count_minus_one = {low_bottom_q ? high_down_q : high_q, low_q - 1'b1};
  assign count_minus_two = {low_below_two_q ? high_down_q : high_q, low_q - LOW_W'(2)};

endmodule
