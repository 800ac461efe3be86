// Types shared by the ordering-queue modules
package edy_oq_pkg;

  import edy_pkg::*;

  localparam int unsigned ROWS_W = edy_xlate_pkg::STEER_ROWS_W;
  localparam int unsigned ROW_COUNT_W = $clog2(POST_ROWS + 1);

  // Header-stage fields of a slot that the queues keep
  typedef struct packed {
    rx_hdr_t              info;
    dest_e                dest;
    cpl_status_e          rej_status;
    logic [WIN_IDX_W-1:0] win;
    logic                 lut_hit;
    logic [LUT_IDX_W-1:0] lut_idx;
    logic                 fabric_only;
  } tlp_info_t;

  // What one slot does to the queues in a cycle
  typedef struct packed {
    logic [1:0]        row_push;
    logic [1:0]        row_last;
    row_t [1:0]        row;
    logic              cross_rows;
    logic              local_rows;
    logic              cross_hdr;
    logic              local_hdr;
    logic              cross_end;
    logic              local_end;
    logic              end_bad;
    logic [8:0]        credits;
    logic [ROWS_W-1:0] local_publish;
    logic              cross_np;
    logic              local_np;
    tlp_info_t         info;
    logic [255:0]      operand;
  } slot_step_t;

  // Queue write lanes of a cycle, slot 0 first, registered with the steps so
  // that the write enables do not hang off the lane selects of the data. The
  // end queue entries are narrow, so their data is laned here as well.
  typedef struct packed {
    logic [1:0] cross_hdr;
    logic [1:0] local_hdr;
    logic [1:0] cross_end;
    logic [1:0] local_end;
    logic [1:0] cross_np;
    logic [1:0] local_np;
    logic [3:0] cross_row;
    logic [3:0] local_row;
    logic [1:0] cross_end_bad;
    logic [1:0][8:0] cross_end_credits;
    logic [1:0][8:0] local_end_credits;
  } lane_push_t;

  // Modular stamp compare, as stamps never wrap within the life of an entry.
  // The borrow into the top bit comes from byte compares combined as a
  // look-ahead, because a plain subtract ripples right after the queue read.
  function automatic logic stamp_met(input seq_t done, input seq_t stamp);
    localparam int unsigned N_BYTE = (SEQ_W - 1 + 7) / 8;
    logic [N_BYTE*8-1:0] done_low;
    logic [N_BYTE*8-1:0] stamp_low;
    logic [N_BYTE-1:0] byte_less;
    logic [N_BYTE-1:0] byte_equal;
    logic borrow;
    done_low  = (N_BYTE * 8)'(done[SEQ_W-2:0]);
    stamp_low = (N_BYTE * 8)'(stamp[SEQ_W-2:0]);
    for (int b = 0; b < N_BYTE; b++) begin
      byte_less[b]  = done_low[b*8+:8] < stamp_low[b*8+:8];
      byte_equal[b] = done_low[b*8+:8] == stamp_low[b*8+:8];
    end
    borrow = 1'b0;
    for (int b = 0; b < N_BYTE; b++) begin
      borrow = byte_less[b] || (byte_equal[b] && borrow);
    end
    return !(done[SEQ_W-1] ^ stamp[SEQ_W-1] ^ borrow);
  endfunction

endpackage
