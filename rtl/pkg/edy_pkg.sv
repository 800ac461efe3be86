// Shared types, widths and encodings of the bridge
package edy_pkg;

  // Datapath geometry
  localparam int unsigned BEAT_W = 512;
  localparam int unsigned SEG_W = 256;
  localparam int unsigned N_SEG = 2;
  localparam int unsigned DW_PER_SEG = SEG_W / 32;
  localparam int unsigned ROW_BYTES = 64;
  localparam int unsigned ROW_W = ROW_BYTES * 8;
  localparam int unsigned N_SLOT = 2;
  localparam int unsigned ROWS_PER_SLOT = 2;

  // Parameter defaults and ranges
  localparam int unsigned N_WIN_DEF = 8;
  localparam int unsigned N_WIN_MIN = 2;
  localparam int unsigned N_WIN_MAX = 8;
  localparam int unsigned N_LUT_DEF = 128;
  localparam int unsigned N_LUT_MIN = 16;
  localparam int unsigned N_LUT_MAX = 256;
  localparam int unsigned N_TAG_DEF = 256;
  localparam int unsigned N_TAG_MIN = 32;
  localparam int unsigned N_TAG_MAX = 512;
  localparam int unsigned N_LOCK_DEF = 32;
  localparam int unsigned N_LOCK_MIN = 8;
  localparam int unsigned N_LOCK_MAX = 64;
  localparam int unsigned SYNC_KIB_DEF = 128;
  localparam int unsigned SYNC_KIB_MIN = 16;
  localparam int unsigned SYNC_KIB_MAX = 256;
  localparam int unsigned N_RID = 64;
  localparam int unsigned BAR2_LOG2_DEF = 36;
  localparam int unsigned BAR0_LOG2 = 16;

  localparam int unsigned WIN_IDX_W = 3;
  localparam int unsigned LUT_IDX_W = 8;
  localparam int unsigned TAG_W = 10;

  // Advertised receive credits, per side
  localparam int unsigned PH_ADV = 64;
  localparam int unsigned PD_ADV = 1024;
  localparam int unsigned NPH_ADV = 64;
  localparam int unsigned NPD_ADV = 128;
  localparam int unsigned HDR_CRED_W = 8;
  localparam int unsigned DATA_CRED_W = 12;
  localparam int unsigned HDR_RET_W = 2;
  localparam int unsigned DATA_RET_W = 10;

  // Crossing requests of a side open toward the far side: non-posted header
  // credits are held from NP_OPEN_HOLD on, so no more than NP_OPEN_MAX are open
  localparam int unsigned NP_OPEN_HOLD = 448;
  localparam int unsigned NP_OPEN_MAX = 528;

  // Posted data buffer rows: D/4 + 2H
  localparam int unsigned POST_ROWS = PD_ADV / 4 + 2 * PH_ADV;

  // Posted sequence numbers and stamps; wide enough that a stamp never
  // wraps within the longest life of a request
  localparam int unsigned SEQ_W = 32;

  // Completion timeout ages: a tick is one eighth of the period, and a request
  // expires at its ninth tick so that it never ends before the full period
  localparam int unsigned AGE_W = 4;
  localparam logic [AGE_W-1:0] AGE_EXPIRED = AGE_W'(9);

  // Register bus
  localparam int unsigned REG_ADDR_W = 16;
  localparam int unsigned REG_DATA_W = 64;

  localparam int unsigned MSIX_VEC_W = 11;

  // Doorbells, scratchpads and MSI-X vectors of one side
  localparam int unsigned N_DOORBELL = 32;
  localparam int unsigned N_SPAD = 16;
  localparam int unsigned MSIX_VEC_ERR = 32;
  localparam int unsigned N_MSIX_VEC = N_DOORBELL + 1;

  // Lock table and side queue of one request path
  localparam int unsigned LOCK_IDX_W = 6;
  localparam int unsigned N_PARK = 32;
  localparam int unsigned LINE_LSB = 6;

  // Synchronization memory geometry
  localparam int unsigned SYNC_WORD_BYTES = 16;
  localparam int unsigned SYNC_N_BANK = 4;

  // AtomicOp operation and operand size, as the ALU takes them
  typedef enum logic [1:0] {
    ATOMIC_FETCHADD = 2'd0,
    ATOMIC_SWAP     = 2'd1,
    ATOMIC_CAS      = 2'd2
  } atomic_op_e;

  typedef enum logic [1:0] {
    ATOMIC_32  = 2'd0,
    ATOMIC_64  = 2'd1,
    ATOMIC_128 = 2'd2
  } atomic_size_e;

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [SEQ_W-1:0] seq_t;

  // Header field encodings
  typedef enum logic [2:0] {
    FMT_3DW_NODATA = 3'b000,
    FMT_4DW_NODATA = 3'b001,
    FMT_3DW_DATA   = 3'b010,
    FMT_4DW_DATA   = 3'b011,
    FMT_PREFIX     = 3'b100
  } tlp_fmt_e;

  localparam logic [4:0] TYPE_MEM = 5'b0_0000;
  localparam logic [4:0] TYPE_MEM_LOCK = 5'b0_0001;
  localparam logic [4:0] TYPE_IO = 5'b0_0010;
  localparam logic [4:0] TYPE_CFG0 = 5'b0_0100;
  localparam logic [4:0] TYPE_CFG1 = 5'b0_0101;
  localparam logic [4:0] TYPE_CPL = 5'b0_1010;
  localparam logic [4:0] TYPE_CPL_LOCK = 5'b0_1011;
  localparam logic [4:0] TYPE_FETCHADD = 5'b0_1100;
  localparam logic [4:0] TYPE_SWAP = 5'b0_1101;
  localparam logic [4:0] TYPE_CAS = 5'b0_1110;
  localparam logic [4:0] TYPE_MSG_MASK = 5'b1_0000;

  typedef enum logic [2:0] {
    CPL_SC  = 3'b000,
    CPL_UR  = 3'b001,
    CPL_CRS = 3'b010,
    CPL_CA  = 3'b100
  } cpl_status_e;

  // Decoded kind of a received TLP
  typedef enum logic [3:0] {
    KIND_MWR,
    KIND_MRD,
    KIND_FETCHADD,
    KIND_SWAP,
    KIND_CAS,
    KIND_CPL,
    KIND_CPLD,
    KIND_MSG,
    KIND_UNSUP_NP,
    KIND_UNSUP_P,
    KIND_BAD
  } tlp_kind_e;

  // Error types; the value is the bit of the status register and the
  // index of the counter
  typedef enum logic [3:0] {
    ERR_MALFORMED   = 4'd0,
    ERR_POISONED    = 4'd1,
    ERR_UNSUPPORTED = 4'd2,
    ERR_UNKNOWN_RID = 4'd3,
    ERR_PEER_DOWN   = 4'd4,
    ERR_UNEXP_CPL   = 4'd5,
    ERR_BAD_CPL     = 4'd6,
    ERR_CPL_TIMEOUT = 4'd7,
    ERR_CPL_STATUS  = 4'd8,
    ERR_RX_DISCARD  = 4'd9,
    ERR_LINK_DOWN   = 4'd10,
    ERR_CPL_OVERRUN = 4'd11
  } err_type_e;
  localparam int unsigned N_ERR_TYPE = 12;

  // Where translation sends a TLP
  typedef enum logic [2:0] {
    DEST_CROSS,
    DEST_REG,
    DEST_SYNC,
    DEST_CPL,
    DEST_REJECT,
    DEST_DROP
  } dest_e;

  // TLP header, decoded. A completion keeps bits 7:0 of dword 2 in addr[7:0],
  // its lower address and the reserved bit above it. A four-dword header is
  // decoded in the request layout whatever its type.
  typedef struct packed {
    logic [2:0]       fmt;
    logic [4:0]       typ;
    logic [2:0]       tc;
    logic [2:0]       attr;
    logic             th;
    logic             td;
    logic             ep;
    logic [1:0]       at;
    logic [9:0]       length;
    logic [15:0]      req_id;
    logic [TAG_W-1:0] tag;
    logic [3:0]       last_be;
    logic [3:0]       first_be;
    logic [63:0]      addr;
    logic [15:0]      cpl_id;
    logic [2:0]       cpl_status;
    logic             bcm;
    logic [11:0]      byte_count;
  } tlp_hdr_t;

  // Header bits that the decode leaves out, kept for the error log: LN (bit
  // 17 of dword 0) and bits 1:0 of a request's last address dword, which the
  // address field clears
  typedef struct packed {
    logic       ln;
    logic [1:0] addr_low;
  } hdr_rest_t;

  // Header as the parser delivers it
  typedef struct packed {
    tlp_hdr_t    hdr;
    hdr_rest_t   rest;
    tlp_kind_e   kind;
    logic [2:0]  bar;
    logic [10:0] extent_dw;
    logic        bad;
    err_type_e   reason;
  } rx_hdr_t;

  // One TLP slot of a beat: slot 0 is the TLP with data in segment 0,
  // slot 1 the TLP that starts in segment 1
  typedef struct packed {
    logic                     hdr_valid;
    rx_hdr_t                  info;
    logic [ROWS_PER_SLOT-1:0] row_valid;
    row_t [ROWS_PER_SLOT-1:0] row;
    logic                     eop;
    logic                     eop_bad;
    err_type_e                eop_reason;
  } rx_slot_t;

  // A slot after translation, header and rows still aligned
  typedef struct packed {
    logic                     hdr_valid;
    rx_hdr_t                  info;
    dest_e                    dest;
    cpl_status_e              rej_status;
    err_type_e                reason;
    logic [WIN_IDX_W-1:0]     win;
    logic                     lut_hit;
    logic [LUT_IDX_W-1:0]     lut_idx;
    logic                     fabric_only;
    logic [ROWS_PER_SLOT-1:0] row_valid;
    row_t [ROWS_PER_SLOT-1:0] row;
    logic                     eop;
    logic                     eop_bad;
    err_type_e                eop_reason;
  } xl_slot_t;

  // Posted write at the head of a crossing FIFO, ready to send
  typedef struct packed {
    tlp_hdr_t             hdr;
    seq_t                 seq;
    logic [WIN_IDX_W-1:0] win;
  } post_hdr_t;

  // Local posted write at the head of the local FIFO
  typedef struct packed {
    tlp_hdr_t hdr;
    dest_e    dest;
  } local_post_t;

  // Non-posted request leaving an ingress queue
  typedef struct packed {
    tlp_hdr_t             hdr;
    tlp_kind_e            kind;
    dest_e                dest;
    cpl_status_e          rej_status;
    logic [WIN_IDX_W-1:0] win;
    logic                 lut_hit;
    logic [LUT_IDX_W-1:0] lut_idx;
    logic                 fabric_only;
    logic [AGE_W-1:0]     age;
    logic [255:0]         operand;
  } np_req_t;

  // Non-posted request after the lock stage; an atomic carries the lock
  // entry that it holds on its line, and an orphan was accepted before its
  // requester's link went down
  typedef struct packed {
    np_req_t               req;
    logic                  locked;
    logic [LOCK_IDX_W-1:0] lock_idx;
    logic                  orphan;
  } lck_req_t;

  // Non-posted request toward an egress
  typedef struct packed {
    tlp_hdr_t     hdr;
    seq_t         stamp;
    logic [255:0] operand;
  } np_out_t;

  // Completion toward an egress; no_stamp for data-less UR and CA made by
  // the bridge
  typedef struct packed {
    tlp_hdr_t hdr;
    seq_t     stamp;
    logic     no_stamp;
  } cpl_out_t;

  // Error event toward a side's error unit
  typedef struct packed {
    logic      valid;
    err_type_e typ;
    tlp_hdr_t  hdr;
    hdr_rest_t rest;
  } err_evt_t;

  // Register bus; rdata returns exactly REG_RD_LAT cycles after a read
  localparam int unsigned REG_RD_LAT = 1;
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic                  wide;
    logic [REG_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0] wdata;
  } reg_req_t;

  // Controller configuration sideband of one side
  typedef struct packed {
    logic        link_up;
    logic        bus_master_en;
    logic [15:0] bdf;
    logic [2:0]  max_payload;
    logic [2:0]  max_read_req;
    logic        rcb_128;
    logic        ext_tag_en;
    logic        atomic_req_en;
  } cfg_side_t;

  // TX credit limits from a controller
  typedef struct packed {
    logic [HDR_CRED_W-1:0] ph_limit;
    logic [DATA_CRED_W-1:0] pd_limit;
    logic [HDR_CRED_W-1:0] nph_limit;
    logic [DATA_CRED_W-1:0] npd_limit;
    logic [HDR_CRED_W-1:0] cplh_limit;
    logic [DATA_CRED_W-1:0] cpld_limit;
    logic ph_inf;
    logic pd_inf;
    logic nph_inf;
    logic npd_inf;
    logic cplh_inf;
    logic cpld_inf;
  } tx_credit_t;

  // Register map of BAR0 (byte offsets)
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_CAPS = 16'h0004;
  localparam logic [15:0] REG_CTRL = 16'h0008;
  localparam logic [15:0] REG_STATUS = 16'h000C;
  localparam logic [15:0] REG_CPL_TIMEOUT = 16'h0010;
  localparam logic [15:0] REG_WIN_BASE = 16'h0100;
  localparam int unsigned REG_WIN_STRIDE = 32;
  localparam logic [4:0] WIN_OFS_BASE_LO = 5'h00;
  localparam logic [4:0] WIN_OFS_BASE_HI = 5'h04;
  localparam logic [4:0] WIN_OFS_XLAT_LO = 5'h08;
  localparam logic [4:0] WIN_OFS_XLAT_HI = 5'h0C;
  localparam logic [4:0] WIN_OFS_CTRL = 5'h10;
  localparam logic [4:0] WIN_OFS_INFLIGHT = 5'h14;
  localparam logic [15:0] REG_LUT_BASE = 16'h1000;
  localparam logic [15:0] REG_RID_BASE = 16'h1800;
  localparam logic [15:0] REG_DB_RING = 16'h2000;
  localparam logic [15:0] REG_DB_STATUS = 16'h2004;
  localparam logic [15:0] REG_DB_MASK = 16'h2008;
  localparam logic [15:0] REG_SPAD_OUT = 16'h2100;
  localparam logic [15:0] REG_SPAD_IN = 16'h2140;
  localparam logic [15:0] REG_ERR_STATUS = 16'h3000;
  localparam logic [15:0] REG_ERR_MASK = 16'h3004;
  localparam logic [15:0] REG_ERR_FIRST = 16'h3008;
  localparam logic [15:0] REG_ERR_HDR_LOG = 16'h3010;
  localparam logic [15:0] REG_ERR_COUNT = 16'h3100;

  localparam logic [31:0] EDY_ID_VALUE = 32'hED70_0100;
  localparam logic [15:0] CPL_TIMEOUT_RESET_US = 16'd50000;

  // Bytes of a max payload or read request size encoding
  function automatic logic [12:0] size_code_bytes(input logic [2:0] code);
    return 13'd128 << code;
  endfunction

  // Dword count of a length field, 0 meaning 1024
  function automatic logic [10:0] length_dw(input logic [9:0] length);
    return (length == 10'd0) ? 11'd1024 : {1'b0, length};
  endfunction

  // Pack a decoded header into stream dwords, dword 0 in bits [31:0] and
  // each dword with its first byte in bits [31:24]
  function automatic logic [127:0] hdr_encode(input tlp_hdr_t h);
    logic [31:0] dw0;
    logic [31:0] dw1;
    logic [31:0] dw2;
    logic [31:0] dw3;
    logic        is_cpl;
    is_cpl = (h.typ == TYPE_CPL) || (h.typ == TYPE_CPL_LOCK);
    dw0 = {
      h.fmt,
      h.typ,
      h.tag[9],
      h.tc,
      h.tag[8],
      h.attr[2],
      1'b0,
      h.th,
      h.td,
      h.ep,
      h.attr[1:0],
      h.at,
      h.length
    };
    if (is_cpl) begin
      dw1 = {h.cpl_id, h.cpl_status, h.bcm, h.byte_count};
      dw2 = {h.req_id, h.tag[7:0], 1'b0, h.addr[6:0]};
      dw3 = '0;
    end else begin
      dw1 = {h.req_id, h.tag[7:0], h.last_be, h.first_be};
      if (h.fmt[0]) begin
        dw2 = h.addr[63:32];
        dw3 = {h.addr[31:2], 2'b00};
      end else begin
        dw2 = {h.addr[31:2], 2'b00};
        dw3 = '0;
      end
    end
    return {dw3, dw2, dw1, dw0};
  endfunction

  // Data credits of a payload of length dwords
  function automatic logic [8:0] data_credits(input logic [10:0] len_dw);
    return 9'((len_dw + 11'd3) >> 2);
  endfunction

  // Offset of the first enabled byte in a dword
  function automatic logic [1:0] first_byte_offset(input logic [3:0] first_be);
    if (first_be[0]) return 2'd0;
    if (first_be[1]) return 2'd1;
    if (first_be[2]) return 2'd2;
    if (first_be[3]) return 2'd3;
    return 2'd0;
  endfunction

  // Byte count of a memory read request, from its length and byte enables
  function automatic logic [12:0] read_byte_count(
      input logic [10:0] len_dw, input logic [3:0] first_be, input logic [3:0] last_be);
    logic [1:0] head_skip;
    logic [1:0] tail_skip;
    if (len_dw == 11'd1) begin
      casez (first_be)
        4'b1??1: return 13'd4;
        4'b01?1, 4'b1?10: return 13'd3;
        4'b0011, 4'b0110, 4'b1100: return 13'd2;
        default: return 13'd1;
      endcase
    end
    head_skip = first_byte_offset(first_be);
    if (last_be[3]) tail_skip = 2'd0;
    else if (last_be[2]) tail_skip = 2'd1;
    else if (last_be[1]) tail_skip = 2'd2;
    else tail_skip = 2'd3;
    return 13'({len_dw, 2'b00} - {11'd0, head_skip} - {11'd0, tail_skip});
  endfunction

endpackage
