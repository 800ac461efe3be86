// Row prefetch of one egress source. The scheduler decides from the front
// of this buffer, so neither the source's rows nor the decision reach the
// other side. The pop toward the source is a ready from a register, high for
// each row we will have room for, and the source gives up the rows it shows
// under it. We copy them in the same cycle, up to two a cycle.
module edy_tx_fetch
  import edy_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    parameter bit          ENDS  = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic fetch_clear,

    // Source front
    input  logic [ROWS_PER_SLOT-1:0] src_fetch_valid,
    input  row_t [ROWS_PER_SLOT-1:0] src_fetch_row,
    input  logic [ROWS_PER_SLOT-1:0] src_fetch_last,
    input  logic                     src_fetch_tlp_done,
    input  logic                     src_fetch_tlp_bad,
    input  logic                     src_fetch_tlp_bad_next,
    output logic [ROWS_PER_SLOT-1:0] fetch_src_pop,

    // Front toward the scheduler
    input  logic [ROWS_PER_SLOT-1:0] sched_fetch_pop,
    output logic [ROWS_PER_SLOT-1:0] fetch_sched_valid,
    output row_t [ROWS_PER_SLOT-1:0] fetch_sched_row,
    output logic [ROWS_PER_SLOT-1:0] fetch_sched_last,
    output logic                     fetch_sched_tlp_done,
    output logic                     fetch_sched_tlp_bad,
    output logic                     fetch_sched_tlp_bad_next,
    output logic                     fetch_take,
    output logic                     fetch_empty
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("edy_tx_fetch needs a power-of-two DEPTH of at least 2");
  end

  row_t [DEPTH-1:0] entry_row;
  logic [DEPTH-1:0] entry_last;
  logic [DEPTH-1:0] entry_bad;

  logic [  PTR_W-1:0] read_ptr;
  logic [  PTR_W-1:0] write_ptr;
  logic [COUNT_W-1:0] count;
  logic [COUNT_W-1:0] count_next;
  logic [        1:0] taken;

  // Rows that leave the source in this cycle. Rows are shown packed and the
  // ready is packed, so the taken rows are too.
  assign taken = src_fetch_valid & fetch_src_pop & {2{!fetch_clear}};
  assign fetch_take = taken[0];

  // The source's rows and the scheduler's pop both come late, so the count
  // and pointers after every number of rows in and out are formed from the
  // registers and the two only pick one
  logic [2:0][2:0][COUNT_W-1:0] count_after;
  logic [2:0][  PTR_W-1:0] read_after;
  logic [2:0][  PTR_W-1:0] write_after;
  logic [2:0][COUNT_W-1:0] count_in;

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      for (int t = 0; t < 3; t++) begin
        count_after[k][t] = count + COUNT_W'(t) - COUNT_W'(k);
      end
      read_after[k]  = read_ptr + PTR_W'(k);
      write_after[k] = write_ptr + PTR_W'(k);
    end
    for (int k = 0; k < 3; k++) begin
      count_in[k] = taken[1] ? count_after[k][2] : taken[0] ? count_after[k][1] : count_after[k][0];
    end
  end

  assign count_next = sched_fetch_pop[1] ? count_in[2] :
                      sched_fetch_pop[0] ? count_in[1] : count_in[0];

  // Ready for the next cycle, room for one and for two, picked the same way
  logic [2:0][2:0][1:0] room_after;
  logic [2:0][1:0]      room_in;
  logic [1:0]           room_next;

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      for (int t = 0; t < 3; t++) begin
        room_after[k][t] = {count_after[k][t] <= COUNT_W'(DEPTH - 2),
                            count_after[k][t] <= COUNT_W'(DEPTH - 1)};
      end
      room_in[k] = taken[1] ? room_after[k][2] : taken[0] ? room_after[k][1] : room_after[k][0];
    end
  end

  assign room_next = sched_fetch_pop[1] ? room_in[2] :
                     sched_fetch_pop[0] ? room_in[1] : room_in[0];

  // Bad flag of each front row that ends its TLP
  logic [1:0] bad_in;

  assign bad_in[0] = src_fetch_tlp_bad;
  assign bad_in[1] = src_fetch_last[0] ? src_fetch_tlp_bad_next : src_fetch_tlp_bad;

  // Storage
  always_ff @(posedge clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (taken[0] && write_ptr == PTR_W'(e)) begin
        entry_row[e]  <= src_fetch_row[0];
        entry_last[e] <= src_fetch_last[0];
        entry_bad[e]  <= bad_in[0];
      end
      if (taken[1] && write_ptr + PTR_W'(1) == PTR_W'(e)) begin
        entry_row[e]  <= src_fetch_row[1];
        entry_last[e] <= src_fetch_last[1];
        entry_bad[e]  <= bad_in[1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr <= '0;
      write_ptr <= '0;
      count <= '0;
      fetch_src_pop <= '0;
    end else if (fetch_clear) begin
      read_ptr <= '0;
      write_ptr <= '0;
      count <= '0;
      fetch_src_pop <= '0;
    end else begin
      read_ptr <= sched_fetch_pop[1] ? read_after[2] : sched_fetch_pop[0] ? read_after[1] : read_after[0];
      write_ptr <= taken[1] ? write_after[2] : taken[0] ? write_after[1] : write_after[0];
      count <= count_next;
      fetch_src_pop <= room_next;
    end
  end

  // Front rows
  assign fetch_sched_valid = {count >= COUNT_W'(2), count != '0};
  assign fetch_sched_row   = {entry_row[read_ptr+PTR_W'(1)], entry_row[read_ptr]};
  assign fetch_sched_last  = {entry_last[read_ptr+PTR_W'(1)], entry_last[read_ptr]} & fetch_sched_valid;
  assign fetch_empty       = (count == '0);

  if (ENDS) begin : g_ends
    // End of the front TLP. When its last row is not here yet, the source's
    // own front is still inside it, so its registered flags apply. A last row
    // that leaves the source moves it to the next TLP, so they are dropped for
    // a cycle.
    logic src_done_q;
    logic src_bad_q;
    logic leaving;

    assign leaving = (taken[0] && src_fetch_last[0]) || (taken[1] && src_fetch_last[1]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        src_done_q <= 1'b0;
        src_bad_q  <= 1'b0;
      end else begin
        src_done_q <= src_fetch_tlp_done && !leaving && !fetch_clear;
        src_bad_q  <= src_fetch_tlp_bad && !leaving && !fetch_clear;
      end
    end

    always_comb begin
      logic found;
      found = 1'b0;
      fetch_sched_tlp_done = src_done_q;
      fetch_sched_tlp_bad = src_bad_q;
      for (int k = 0; k < DEPTH; k++) begin
        if (!found && COUNT_W'(k) < count && entry_last[read_ptr+PTR_W'(k)]) begin
          found = 1'b1;
          fetch_sched_tlp_done = 1'b1;
          fetch_sched_tlp_bad = entry_bad[read_ptr+PTR_W'(k)];
        end
      end
    end

    // Only read beside a front row that ends the TLP before it
    assign fetch_sched_tlp_bad_next = entry_bad[read_ptr+PTR_W'(1)];
  end else begin : g_no_ends
    assign fetch_sched_tlp_done = 1'b0;
    assign fetch_sched_tlp_bad = 1'b0;
    assign fetch_sched_tlp_bad_next = 1'b0;

    logic unused_ends;
    assign unused_ends = ^{entry_bad, src_fetch_tlp_done, src_fetch_tlp_bad_next};
  end

endmodule
