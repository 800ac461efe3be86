// Local posted FIFO head of one side, shared by the register file and the
// synchronization memory. A write to the memory goes to its posted port and
// every other write to the register file. The register file is held off
// while a write taken by the memory has not been reported performed, so local
// writes are performed, and reported, in arrival order.
module edy_local_post_split
  import edy_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            oq_split_post_valid,
    input  local_post_t                     oq_split_post,
    input  logic        [ROWS_PER_SLOT-1:0] oq_split_row_valid,
    input  row_t        [ROWS_PER_SLOT-1:0] oq_split_row,
    input  logic        [ROWS_PER_SLOT-1:0] oq_split_row_last,
    output logic                            split_oq_post_ready,
    output logic        [ROWS_PER_SLOT-1:0] split_oq_row_pop,
    output logic                            split_oq_post_done,
    output logic                            split_regs_post_valid,
    output local_post_t                     split_regs_post,
    output logic        [ROWS_PER_SLOT-1:0] split_regs_row_valid,
    output row_t        [ROWS_PER_SLOT-1:0] split_regs_row,
    output logic        [ROWS_PER_SLOT-1:0] split_regs_row_last,
    input  logic                            regs_split_post_ready,
    input  logic        [ROWS_PER_SLOT-1:0] regs_split_row_pop,
    input  logic                            regs_split_post_done,
    output logic                            split_sync_valid,
    output local_post_t                     split_sync_post,
    output row_t                            split_sync_row,
    output logic                            split_sync_last,
    input  logic                            sync_split_pop,
    input  logic                            sync_split_done
);

  localparam int unsigned OPEN_W = 3;

  logic              to_sync;
  logic              sync_take_last;
  logic [OPEN_W-1:0] sync_open_q;

  assign to_sync = (oq_split_post.dest == DEST_SYNC);

  // Memory writes taken and not yet performed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_open_q <= '0;
    end else begin
      sync_open_q <= sync_open_q + OPEN_W'(sync_take_last) - OPEN_W'(sync_split_done);
    end
  end

  // Register file
  assign split_regs_post_valid = oq_split_post_valid && !to_sync && (sync_open_q == '0);
  assign split_regs_post = oq_split_post;
  assign split_regs_row_valid = split_regs_post_valid ? oq_split_row_valid : '0;
  assign split_regs_row = oq_split_row;
  assign split_regs_row_last = oq_split_row_last;

  // Memory, one row at a time
  assign split_sync_valid = oq_split_post_valid && to_sync && oq_split_row_valid[0];
  assign split_sync_post = oq_split_post;
  assign split_sync_row = oq_split_row[0];
  assign split_sync_last = oq_split_row_last[0];

  // The memory's pop leaves its flop a cycle after it took the row, while the
  // FIFO still shows that row, so the row's last flag is taken from a flop of
  // ours as well and no path runs from the FIFO through us back to it
  logic row_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_last_q <= 1'b0;
    end else begin
      row_last_q <= oq_split_row_last[0];
    end
  end

  assign sync_take_last = sync_split_pop && row_last_q;

  // Only the owner of the head pops it
  assign split_oq_post_ready = regs_split_post_ready || sync_take_last;
  assign split_oq_row_pop = regs_split_row_pop | {1'b0, sync_split_pop};

  // Each reports a write the cycle after its last pop or grant, and the hold
  // above keeps their reports apart
  assign split_oq_post_done = regs_split_post_done || sync_split_done;

endmodule
