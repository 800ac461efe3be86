// Internal types of the ingress parser
package edy_rx_parse_pkg;

  import edy_pkg::*;

  localparam int unsigned DW_PER_BEAT = BEAT_W / 32;
  localparam int unsigned DW_IDX_W = $clog2(DW_PER_BEAT);
  localparam int unsigned DW_CNT_W = DW_IDX_W + 1;
  localparam int unsigned LEN_W = 11;

  // Saturation point of the dword counter; above any legal TLP size
  localparam logic [LEN_W-1:0] TOTAL_DW_MAX = '1;

  typedef logic [DW_PER_BEAT-1:0][31:0] beat_dw_t;

  // Source of the pending row register
  typedef enum logic [1:0] {
    PEND_FROM_ROT0,
    PEND_FROM_MERGE0,
    PEND_FROM_ROT1
  } pend_src_e;

  // One slot between header decode and row assembly
  typedef struct packed {
    logic                     hdr_valid;
    rx_hdr_t                  info;
    logic [DW_IDX_W-1:0]      rot;
    logic [DW_IDX_W-1:0]      merge_pos;
    logic                     row0_pending;
    logic [ROWS_PER_SLOT-1:0] row_valid;
    logic [ROWS_PER_SLOT-1:0] close_row_valid;
    logic                     eop;
    logic                     eop_bad;
    err_type_e                eop_reason;
    logic                     open_after;
    logic                     stray_eop;
  } slot_ctl_t;

endpackage
