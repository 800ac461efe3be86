// Translation state layout and register fields owned by translation
package edy_xlate_pkg;

  import edy_pkg::*;

  // Register fields
  localparam int unsigned CTRL_RID_CHECK_EN_BIT = 0;

  localparam int unsigned WIN_ADDR_LSB = 12;
  localparam int unsigned WIN_CTRL_EN_BIT = 0;
  localparam int unsigned WIN_CTRL_FABRIC_ONLY_BIT = 1;
  localparam int unsigned WIN_CTRL_SIZE_LSB = 8;
  localparam int unsigned WIN_CTRL_SIZE_W = 6;
  localparam int unsigned WIN_SIZE_LOG2_MIN = 12;

  localparam int unsigned LUT_ENTRY_STRIDE = 8;
  localparam int unsigned LUT_VALID_BIT = 0;
  localparam int unsigned LUT_FABRIC_ONLY_BIT = 1;
  localparam int unsigned LUT_ADDR_LSB = 12;

  localparam int unsigned RID_ENTRY_STRIDE = 4;
  localparam int unsigned RID_VALID_BIT = 31;
  localparam int unsigned RID_ID_W = 16;

  // Register pairs: a write or read names an 8-byte aligned pair of
  // registers, with an enable per dword
  localparam int unsigned PAIR_W = REG_ADDR_W - 3;
  typedef logic [PAIR_W-1:0] pair_t;

  localparam pair_t PAIR_CTRL = pair_t'(REG_CTRL >> 3);
  localparam pair_t PAIR_WIN_BASE = pair_t'(REG_WIN_BASE >> 3);
  localparam int unsigned WIN_PAIR_STRIDE = REG_WIN_STRIDE / 8;
  localparam pair_t PAIR_LUT_BASE = pair_t'(REG_LUT_BASE >> 3);
  localparam pair_t PAIR_RID_BASE = pair_t'(REG_RID_BASE >> 3);

  // Addresses above 4 KiB inside a window or lookup segment
  localparam int unsigned HIGH_ADDR_W = 64 - WIN_ADDR_LSB;
  typedef logic [HIGH_ADDR_W-1:0] high_addr_t;

  // Translation state write, decoded from a BAR0 write into one select per
  // register dword so that the state stage only muxes. The window size and
  // base checks of the data are decoded with it, to keep them off the
  // compare path of lane 1.
  localparam int unsigned WIN_PAIRS = 3;

  typedef struct packed {
    logic valid;
    logic ctrl;
    logic [N_WIN_MAX-1:0][WIN_PAIRS-1:0] win_lo;
    logic [N_WIN_MAX-1:0][WIN_PAIRS-1:0] win_hi;
    logic lut_lo;
    logic lut_hi;
    logic [LUT_IDX_W-1:0] lut_idx;
    logic [N_RID-1:0] rid;
    logic [REG_DATA_W-1:0] data;
    high_addr_t size_mask;
    logic size_ok;
    logic lo_in_lower;
    logic hi_in_lower;
  } state_write_t;

  // Window registers, with the size decoded into a mask of the address bits
  // above 4 KiB and the base checks kept beside the base
  typedef struct packed {
    high_addr_t base;
    high_addr_t xlat;
    logic enable;
    logic fabric_only;
    logic [WIN_CTRL_SIZE_W-1:0] size_log2;
    high_addr_t size_mask;
    logic size_ok;
    logic base_lo_in_lower;
    logic base_hi_in_lower;
  } win_state_t;

  typedef struct packed {
    logic valid;
    logic fabric_only;
    high_addr_t base;
  } lut_entry_t;

  typedef struct packed {
    logic valid;
    logic [RID_ID_W-1:0] id;
  } rid_entry_t;

  // Queue and row counts of a slot's TLP for the ordering queue, decoded
  // with the destination so that the queue's steering starts from flops
  localparam int unsigned STEER_ROWS_W = 7;

  typedef struct packed {
    logic                    cross_post;
    logic                    local_post;
    logic                    cross_np;
    logic                    local_np;
    logic                    drop;
    logic                    class_posted;
    logic                    class_np;
    logic [8:0]              credits;
    logic [STEER_ROWS_W-1:0] rows;
    logic [2:0]              rows_beyond;
  } xl_steer_t;

  // Class from Fmt and Type, queue from the destination. rows counts the
  // 64-byte rows of an address-aligned payload, and rows_beyond[k] is set
  // when the payload reaches past its first k rows.
  function automatic xl_steer_t steer_decode(input logic [2:1] fmt, input logic [4:0] typ,
                                             input logic [9:0] length, input logic [5:0] start,
                                             input dest_e dest);
    xl_steer_t   steer;
    logic        data;
    logic        posted;
    logic        cpl;
    logic [12:0] end_byte;
    data = fmt[1] && !fmt[2];
    posted = (typ == TYPE_MEM && data) || (typ[4:3] == 2'b10);
    cpl = (typ == TYPE_CPL) || (typ == TYPE_CPL_LOCK);
    end_byte = 13'(start) + {length_dw(length), 2'b00};
    steer = '0;
    steer.class_posted = posted;
    steer.class_np = !posted && !cpl;
    steer.credits = data ? data_credits(length_dw(length)) : '0;
    steer.rows = STEER_ROWS_W'((end_byte + 13'd63) >> 6);
    for (int unsigned k = 0; k < 3; k++) begin
      steer.rows_beyond[k] = end_byte > 13'(64 * k);
    end
    if (cpl) begin
      steer.drop = 1'b0;
    end else if (posted) begin
      steer.cross_post = data && (dest == DEST_CROSS);
      steer.local_post = data && (dest == DEST_REG || dest == DEST_SYNC);
      steer.drop = !steer.cross_post && !steer.local_post;
    end else begin
      steer.cross_np = (dest == DEST_CROSS);
      steer.local_np = (dest == DEST_REG || dest == DEST_SYNC || dest == DEST_REJECT);
      steer.drop = !steer.cross_np && !steer.local_np;
    end
    return steer;
  endfunction

endpackage
