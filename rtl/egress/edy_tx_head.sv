// Two-entry head queue of one egress source. Each entry keeps a flag that
// says its stamp has been sent. The flag is worked out on the way in and
// again every cycle from the registered sent count, so a head that follows
// a popped one can start in the next cycle. Entries stay in place and a
// read pointer picks the head, to keep the late pop off the wide data. The
// source's ready is a register, loaded from the count after this cycle's
// push and pop.
module edy_tx_head
  import edy_pkg::*;
#(
    parameter int unsigned WIDTH = 8
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  seq_t                        sent_head_count,
    input  logic                        src_head_push,
    input  logic [WIDTH-1:0]            src_head_data,
    input  seq_t                        src_head_stamp,
    input  logic                        src_head_no_stamp,
    input  logic                        sched_head_pop,
    input  logic                        head_block,
    output logic                        head_ready,
    output logic [      1:0]            head_valid,
    output logic [      1:0][WIDTH-1:0] head_data,
    output logic [      1:0]            head_stamp_ok,
    output logic                        head_full
);

  localparam int unsigned DEPTH = 2;

  logic [DEPTH-1:0][WIDTH-1:0] entry_data;
  seq_t [DEPTH-1:0]            entry_stamp;
  logic [DEPTH-1:0]            entry_ok;
  logic [      1:0]            count;
  logic [      1:0]            count_next;
  logic                        read_ptr;
  logic                        write_ptr;
  logic                        pop;
  logic [DEPTH-1:0]            met;
  logic                        met_in;

  function automatic logic stamp_sent(input seq_t sent, input seq_t stamp);
    logic signed [SEQ_W-1:0] lead;
    lead = $signed(sent - stamp);
    return lead >= 0;
  endfunction

  for (genvar e = 0; e < DEPTH; e++) begin : g_met
    assign met[e] = stamp_sent(sent_head_count, entry_stamp[e]);
  end

  assign met_in = src_head_no_stamp || stamp_sent(sent_head_count, src_head_stamp);
  assign pop = sched_head_pop && (count != 2'd0);

  // Pointers, count and ready
  assign count_next = count + 2'(src_head_push) - 2'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
      read_ptr <= 1'b0;
      write_ptr <= 1'b0;
      head_ready <= 1'b0;
    end else begin
      count <= count_next;
      head_ready <= !head_block && (count_next != 2'd2);
      if (pop) read_ptr <= !read_ptr;
      if (src_head_push) write_ptr <= !write_ptr;
    end
  end

  // Stamp flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_ok <= '0;
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        if (src_head_push && (write_ptr == 1'(e))) entry_ok[e] <= met_in;
        else entry_ok[e] <= entry_ok[e] || met[e];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (src_head_push && (write_ptr == 1'(e))) begin
        entry_data[e]  <= src_head_data;
        entry_stamp[e] <= src_head_no_stamp ? sent_head_count : src_head_stamp;
      end
    end
  end

  // Head first
  assign head_valid = {count == 2'd2, count != 2'd0};
  assign head_data = {entry_data[!read_ptr], entry_data[read_ptr]};
  assign head_stamp_ok = {entry_ok[!read_ptr], entry_ok[read_ptr]};
  assign head_full = (count == 2'd2);

endmodule
