// Row prefetch of one egress source. Rows are copied from the source's front
// as soon as they show and there is room, and the pop that takes them leaves
// a register in the next cycle. The scheduler decides from the front of this
// buffer, so neither the source's rows nor our pops pass the decision. A row
// stays at the source's front until its pop, so only rows behind the ones
// being popped are new, which allows one row per cycle on average.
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
  logic [        1:0] fly;
  logic [        1:0] take;
  logic [        1:0] fresh;
  logic [        1:0] pops;
  logic [COUNT_W-1:0] space;

  // Rows in flight are still at the source's front, ahead of the new ones
  assign fly   = 2'(fetch_src_pop[0]) + 2'(fetch_src_pop[1]);
  assign space = COUNT_W'(DEPTH) - count;

  always_comb begin
    case (fly)
      2'd0:    fresh = 2'(src_fetch_valid[0]) + 2'(src_fetch_valid[1]);
      2'd1:    fresh = 2'(src_fetch_valid[1]);
      default: fresh = 2'd0;
    endcase
    take = fresh;
    if (COUNT_W'(take) > space) take = 2'(space);
    if (fetch_clear) take = 2'd0;
  end

  assign pops = 2'(sched_fetch_pop[0]) + 2'(sched_fetch_pop[1]);
  assign fetch_take = (take != 2'd0);

  // Bad flag of each front row that ends its TLP
  logic [1:0] bad_in;

  assign bad_in[0] = src_fetch_tlp_bad;
  assign bad_in[1] = src_fetch_last[0] ? src_fetch_tlp_bad_next : src_fetch_tlp_bad;

  // Storage. The data select depends on registers only.
  always_ff @(posedge clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (take != 2'd0 && write_ptr == PTR_W'(e)) begin
        entry_row[e]  <= (fly == 2'd0) ? src_fetch_row[0] : src_fetch_row[1];
        entry_last[e] <= (fly == 2'd0) ? src_fetch_last[0] : src_fetch_last[1];
        entry_bad[e]  <= (fly == 2'd0) ? bad_in[0] : bad_in[1];
      end
      if (take == 2'd2 && write_ptr + PTR_W'(1) == PTR_W'(e)) begin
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
      read_ptr <= read_ptr + PTR_W'(pops);
      write_ptr <= write_ptr + PTR_W'(take);
      count <= count + COUNT_W'(take) - COUNT_W'(pops);
      fetch_src_pop <= {take == 2'd2, take != 2'd0};
    end
  end

  // Front rows
  assign fetch_sched_valid = {count >= COUNT_W'(2), count != '0};
  assign fetch_sched_row   = {entry_row[read_ptr+PTR_W'(1)], entry_row[read_ptr]};
  assign fetch_sched_last  = {entry_last[read_ptr+PTR_W'(1)], entry_last[read_ptr]} & fetch_sched_valid;
  assign fetch_empty       = (count == '0);

  if (ENDS) begin : g_ends
    // End of the front TLP. When its last row is not here yet, the source's
    // own front is still inside it, so its registered flags apply. A pop of
    // a last row moves the source to the next TLP, so they are dropped for a
    // cycle.
    logic src_done_q;
    logic src_bad_q;
    logic leaving;

    assign leaving = (fetch_src_pop[0] && src_fetch_last[0]) ||
        (fetch_src_pop[1] && src_fetch_last[1]);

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
