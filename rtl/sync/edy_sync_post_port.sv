// Posted port of one side. Rows of a local write are taken from the local
// posted FIFO head into an input register, then into a two-row buffer with
// the byte enables worked out from the header, and each word of the front
// row is offered to its bank until granted. The pop of a row leaves a flop in
// the cycle after we take the row, so we take at most one row every two
// cycles. A write counts as performed once the last bank write of its last
// row is granted, and we report it in the following cycle.
module edy_sync_post_port
  import edy_pkg::*;
  import edy_sync_pkg::*;
#(
    parameter int unsigned SYNC_KIB = SYNC_KIB_DEF
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             split_sync_valid,
    input  local_post_t                      split_sync_post,
    input  row_t                             split_sync_row,
    input  logic                             split_sync_last,
    output logic                             sync_split_pop,
    output logic                             sync_split_done,
    output logic           [SYNC_N_BANK-1:0] port_bank_valid,
    output sync_word_req_t [SYNC_N_BANK-1:0] port_bank_req,
    input  logic           [SYNC_N_BANK-1:0] bank_port_grant
);

  localparam int unsigned SYNC_ADDR_W = $clog2(SYNC_KIB * 1024);
  localparam int unsigned DW_PER_ROW = ROW_BYTES / 4;

  typedef struct packed {
    logic [SYNC_ROW_W-1:0]  row;
    logic [ROW_BYTES-1:0]   byte_en;
    logic [SYNC_N_BANK-1:0] word_need;
    logic [SYNC_N_BANK-1:0] word_full;
    row_t                   data;
    logic                   last;
  } post_row_t;

  // Input register, with only the header fields that the byte enables need
  typedef struct packed {
    logic [SYNC_ROW_W-1:0] base_row;
    logic [3:0]            start_dw;
    logic [3:0]            end_dw;
    logic                  single;
    logic [3:0]            first_be;
    logic [3:0]            last_be;
    row_t                  data;
    logic                  last;
  } post_in_t;

  tlp_hdr_t                    hdr;
  logic      [           10:0] len_dw;
  logic      [            3:0] end_dw;
  logic                        take;
  logic                        in_ready;
  logic                        in_valid_q;
  post_in_t                    in_next;
  post_in_t                    in_q;
  logic                        push;
  logic                        open_q;
  logic      [ SYNC_ROW_W-1:0] next_row_q;
  post_row_t                   push_row;
  post_row_t                   head;
  logic                        buffer_full;
  logic                        buffer_empty;
  logic      [SYNC_N_BANK-1:0] done_q;
  logic      [SYNC_N_BANK-1:0] done_now;
  logic                        complete;

  assign hdr = split_sync_post.hdr;
  assign len_dw = length_dw(hdr.length);
  assign end_dw = hdr.addr[5:2] + len_dw[3:0] - 4'd1;

  // Input register
  // The row is loaded whenever the register can take one and qualified by
  // in_valid_q, so the late FIFO valid drives no data enables. The pop is
  // registered, because a pop that followed the FIFO's valid within the cycle
  // closed a loop through the ordering queue and the split. The FIFO still
  // shows the row while its pop is out, so we take nothing in that cycle.
  logic pop_q;

  assign in_ready = !in_valid_q || !buffer_full;
  assign take = split_sync_valid && in_ready && !pop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_q <= 1'b0;
    end else begin
      pop_q <= take;
    end
  end

  assign sync_split_pop = pop_q;

  always_comb begin
    in_next.base_row = SYNC_ROW_W'(hdr.addr[SYNC_ADDR_W-1:6]);
    in_next.start_dw = hdr.addr[5:2];
    in_next.end_dw = end_dw;
    in_next.single = (len_dw == 11'd1);
    in_next.first_be = hdr.first_be;
    in_next.last_be = hdr.last_be;
    in_next.data = split_sync_row;
    in_next.last = split_sync_last;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else if (in_ready) begin
      in_valid_q <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (in_ready) in_q <= in_next;
  end

  // Into the buffer
  assign push = in_valid_q && !buffer_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else if (push) begin
      open_q <= !in_q.last;
    end
  end

  always_ff @(posedge clk) begin
    if (push) next_row_q <= push_row.row + SYNC_ROW_W'(1);
  end

  // Byte enables of the row from its place in the write
  always_comb begin
    push_row.row  = open_q ? next_row_q : in_q.base_row;
    push_row.data = in_q.data;
    push_row.last = in_q.last;
    for (int d = 0; d < DW_PER_ROW; d++) begin
      logic [3:0] dword_be;
      logic       in_write;
      in_write = (open_q || 4'(d) >= in_q.start_dw) && (!in_q.last || 4'(d) <= in_q.end_dw);
      dword_be = 4'hF;
      if (in_q.last && 4'(d) == in_q.end_dw && !in_q.single) dword_be = in_q.last_be;
      if (!open_q && 4'(d) == in_q.start_dw) dword_be = in_q.first_be;
      push_row.byte_en[4*d+:4] = in_write ? dword_be : 4'h0;
    end
    for (int b = 0; b < SYNC_N_BANK; b++) begin
      push_row.word_need[b] = (push_row.byte_en[SYNC_WORD_BYTES*b+:SYNC_WORD_BYTES] != '0);
      push_row.word_full[b] = (&push_row.byte_en[SYNC_WORD_BYTES*b+:SYNC_WORD_BYTES]);
    end
  end

  edy_sync_queue2 #(
      .WIDTH($bits(post_row_t))
  ) u_buffer (
      .clk        (clk),
      .rst_n      (rst_n),
      .queue_push (push),
      .queue_wdata(push_row),
      .queue_pop  (complete),
      .queue_full (buffer_full),
      .queue_empty(buffer_empty),
      .queue_head (head)
  );

  // Words of the front row toward their banks
  always_comb begin
    for (int b = 0; b < SYNC_N_BANK; b++) begin
      port_bank_valid[b] = !buffer_empty && head.word_need[b] && !done_q[b];
      port_bank_req[b] = '0;
      port_bank_req[b].kind = head.word_full[b] ? SYNC_WRITE_FULL : SYNC_WRITE_PART;
      port_bank_req[b].row = head.row;
      port_bank_req[b].byte_en = head.byte_en[SYNC_WORD_BYTES*b+:SYNC_WORD_BYTES];
      port_bank_req[b].data = head.data[SYNC_WORD_W*b+:SYNC_WORD_W];
    end
  end

  assign done_now = done_q | bank_port_grant;
  assign complete = !buffer_empty && ((done_now & head.word_need) == head.word_need);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
      sync_split_done <= 1'b0;
    end else begin
      done_q <= complete ? '0 : done_now;
      sync_split_done <= complete && head.last;
    end
  end


  logic unused_inputs;
  assign unused_inputs = ^{
    split_sync_post.dest,
    hdr.addr[63:SYNC_ADDR_W],
    hdr.addr[1:0],
    hdr.fmt,
    hdr.typ,
    hdr.tc,
    hdr.attr,
    hdr.th,
    hdr.td,
    hdr.ep,
    hdr.at,
    hdr.req_id,
    hdr.tag,
    hdr.cpl_id,
    hdr.cpl_status,
    hdr.bcm,
    hdr.byte_count
  };

endmodule
