// Row banks, fragment RAMs and row read pipe of the completion rewriter
module edy_cpl_rows
  import edy_pkg::*;
  import edy_np_pkg::*;
#(
    parameter  int unsigned N_TAG       = N_TAG_DEF,
    localparam int unsigned N_BANK      = 4,
    localparam int unsigned BANK_DEPTH  = N_TAG * SLOT_ROWS / N_BANK,
    localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH),
    localparam int unsigned TAG_IDX_W   = $clog2(N_TAG),
    localparam int unsigned ROW_DEPTH   = 8,
    localparam int unsigned ROW_COUNT_W = $clog2(ROW_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Bank writes, registered by the rewriter
    input logic [N_BANK-1:0]                  bank_write,
    input logic [N_BANK-1:0][BANK_ADDR_W-1:0] bank_addr_q,
    input row_t [N_BANK-1:0]                  bank_write_data,

    input logic                     frag_write_valid,
    input logic                     frag_write_tail,
    input logic     [TAG_IDX_W-1:0] frag_write_slot,
    input rw_frag_t                 frag_write,

    // Fragments of a piece being taken
    input logic                 head_frag_read,
    input logic                 tail_frag_read,
    input logic [TAG_IDX_W-1:0] frag_read_slot,

    // Piece in progress
    input logic                  piece_first_q,
    input logic                  piece_head_frag,
    input logic                  piece_tail_frag,
    input logic                  piece_engine_q,
    input logic                  piece_to_engine_q,
    input logic [LOCK_IDX_W-1:0] piece_lock_idx,
    input logic                  piece_poisoned,
    input logic [SLOT_ROW_W-1:0] piece_row_q,
    input logic [SLOT_ROW_W-1:0] piece_last_row,
    input row_t                  read_engine_row_q,

    input  logic                   row_read,
    input  logic                   row_keep,
    input  logic [ROW_COUNT_W-1:0] row_trim,
    input  logic [     OWED_W-1:0] hdr_rows,
    input  logic [            1:0] read_bank,
    output logic                   read_valid_q,

    output logic [ROWS_PER_SLOT-1:0] rw_tx_row_valid,
    output row_t [ROWS_PER_SLOT-1:0] rw_tx_row,
    input  logic [ROWS_PER_SLOT-1:0] tx_rw_row_pop,
    output logic [  ROW_COUNT_W-1:0] row_count,
    output logic [  ROW_COUNT_W-1:0] row_count_next,

    output logic      rw_atm_data_valid,
    output atm_data_t rw_atm_data
);

  localparam int unsigned FRAG_ENTRY_W = $bits(rw_frag_t);

  rw_frag_t                  head_frag_q;
  // A tail fragment always starts at dword 0 of the piece's last row
  /* verilator lint_off UNUSEDSIGNAL */
  rw_frag_t                  tail_frag_q;
  /* verilator lint_on UNUSEDSIGNAL */
  rw_frag_t                  head_frag_rdata;
  rw_frag_t                  tail_frag_rdata;
  logic                      read_engine_q;
  logic                      read_to_engine_q;
  logic                      read_keep_q;
  logic     [LOCK_IDX_W-1:0] read_lock_idx_q;
  logic                      read_poisoned_q;
  logic     [           1:0] read_bank_q;
  logic     [SLOT_ROW_W-1:0] read_row_q;
  logic                      read_head_q;
  logic                      read_tail_q;
  logic     [SLOT_ROW_W-1:0] read_tail_row_q;

  // Row banks
  row_t     [    N_BANK-1:0] bank_rdata;

  for (genvar b = 0; b < N_BANK; b++) begin : g_bank
    logic bank_read;
    assign bank_read = row_read && !piece_engine_q && (read_bank == 2'(b));
    edy_ram_sp #(
        .WIDTH(ROW_W),
        .DEPTH(BANK_DEPTH)
    ) u_bank (
        .clk      (clk),
        .ram_en   (bank_write[b] || bank_read),
        .ram_we   (bank_write[b]),
        .ram_addr (bank_addr_q[b]),
        .ram_wdata(bank_write_data[b]),
        .ram_rdata(bank_rdata[b])
    );
  end

  // Fragments are read when the piece is taken and held for its rows
  logic head_frag_write;
  logic tail_frag_write;

  assign head_frag_write = frag_write_valid && !frag_write_tail;
  assign tail_frag_write = frag_write_valid && frag_write_tail;

  edy_ram_sp #(
      .WIDTH(FRAG_ENTRY_W),
      .DEPTH(N_TAG)
  ) u_head_frag (
      .clk      (clk),
      .ram_en   (head_frag_write || head_frag_read),
      .ram_we   (head_frag_write),
      .ram_addr (head_frag_write ? frag_write_slot : frag_read_slot),
      .ram_wdata(frag_write),
      .ram_rdata(head_frag_rdata)
  );

  edy_ram_sp #(
      .WIDTH(FRAG_ENTRY_W),
      .DEPTH(N_TAG)
  ) u_tail_frag (
      .clk      (clk),
      .ram_en   (tail_frag_write || tail_frag_read),
      .ram_we   (tail_frag_write),
      .ram_addr (tail_frag_write ? frag_write_slot : frag_read_slot),
      .ram_wdata(frag_write),
      .ram_rdata(tail_frag_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_frag_q <= '0;
      tail_frag_q <= '0;
    end else if (piece_first_q) begin
      head_frag_q <= piece_head_frag ? head_frag_rdata : '0;
      tail_frag_q <= piece_tail_frag ? tail_frag_rdata : '0;
    end
  end

  // Row read pipe and fragment overlay

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q     <= 1'b0;
      read_engine_q    <= 1'b0;
      read_to_engine_q <= 1'b0;
      read_keep_q      <= 1'b0;
      read_lock_idx_q  <= '0;
      read_poisoned_q  <= 1'b0;
      read_bank_q      <= '0;
      read_row_q       <= '0;
      read_head_q      <= 1'b0;
      read_tail_q      <= 1'b0;
      read_tail_row_q  <= '0;
    end else begin
      read_valid_q <= row_read;
      if (row_read) begin
        read_engine_q    <= piece_engine_q;
        read_to_engine_q <= piece_to_engine_q;
        read_keep_q      <= row_keep;
        read_lock_idx_q  <= piece_lock_idx;
        read_poisoned_q  <= piece_poisoned;
        read_bank_q      <= read_bank;
        read_row_q       <= piece_row_q;
        read_head_q      <= piece_head_frag;
        read_tail_q      <= piece_tail_frag;
        read_tail_row_q  <= piece_last_row;
      end
    end
  end

  row_t row_out;

  logic [7:0][31:0] head_dwords;
  assign head_dwords = {96'b0, head_frag_q.data};

  always_comb begin
    row_out = read_engine_q ? read_engine_row_q : bank_rdata[read_bank_q];
    for (int d = 0; d < ROW_W / 32; d++) begin
      logic [5:0] position;
      logic [5:0] index;
      position = {1'b0, read_row_q[0], 4'(d)};
      index    = position - {2'b00, head_frag_q.offset};
      if (!read_engine_q && read_head_q && read_row_q <= SLOT_ROW_W'(1) &&
          position >= {2'b00, head_frag_q.offset} && index < {3'b000, head_frag_q.count}) begin
        row_out[32*d+:32] = head_dwords[index[2:0]];
      end
      // A count above the fragment's five dwords never comes from the tracker, and the bound
      // keeps the select inside the fragment
      if (!read_engine_q && read_tail_q && read_row_q == read_tail_row_q && d < FRAG_DW &&
          d < 32'(tail_frag_q.count)) begin
        row_out[32*d+:32] = tail_frag_q.data[32*d+:32];
      end
    end
  end

  // Row queue toward the egress. Its two heads are flops. The egress's pop comes from a
  // flop and counts as a ready, so only rows that are shown leave.
  logic [ROWS_PER_SLOT-1:0] row_taken;
  logic [ROWS_PER_SLOT-1:0] row_head_valid_next;
  logic [       OWED_W-1:0] owed_q;
  logic [       OWED_W-1:0] owed_left;

  assign row_taken = tx_rw_row_pop & rw_tx_row_valid;

  // Only the queue's heads are used, through the shown flags below
  /* verilator lint_off PINCONNECTEMPTY */
  edy_np_shift_fifo #(
      .WIDTH(ROW_W),
      .DEPTH(ROW_DEPTH)
  ) u_row_fifo (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fifo_push           (read_valid_q && !read_to_engine_q && read_keep_q),
      .fifo_wdata          (row_out),
      .fifo_pop            (row_taken),
      .fifo_trim           (row_trim),
      .fifo_head_valid     (),
      .fifo_head_valid_next(row_head_valid_next),
      .fifo_head           (rw_tx_row),
      .fifo_count          (row_count),
      .fifo_count_next     (row_count_next)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A row is shown to the egress only once its header is queued, because the egress fetches
  // every row it is shown and a drop of the requester may still trim a row read ahead.
  assign owed_left = owed_q - OWED_W'(row_taken[0]) - OWED_W'(row_taken[1] && row_taken[0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q          <= '0;
      rw_tx_row_valid <= '0;
    end else begin
      owed_q <= owed_left + hdr_rows;
      for (int k = 0; k < ROWS_PER_SLOT; k++) begin
        rw_tx_row_valid[k] <= row_head_valid_next[k] && (owed_left > OWED_W'(k));
      end
    end
  end

  // The row of an engine read is registered here, where the engine used to register it,
  // so it leaves us from flops and reaches the engine in the same cycle as before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rw_atm_data_valid <= 1'b0;
    end else begin
      rw_atm_data_valid <= read_valid_q && read_to_engine_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q && read_to_engine_q) begin
      rw_atm_data.lock_idx <= read_lock_idx_q;
      rw_atm_data.poisoned <= read_poisoned_q;
      rw_atm_data.row      <= row_out;
    end
  end

endmodule
