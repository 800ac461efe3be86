// Translation state: control, direct windows, lookup entries and the
// requester-ID table, written in arrival order by BAR0 writes.
// Lane 0 sees the state before this beat's writes and lane 1 sees it after
// lane 0's write, so a write in slot 0 already steers the TLP in slot 1.
// Both writes land at the clock edge, before the next beat is compared.
module edy_xlate_state
  import edy_pkg::*;
  import edy_xlate_pkg::*;
#(
    parameter  int unsigned N_WIN = N_WIN_DEF,
    parameter  int unsigned N_LUT = N_LUT_DEF,
    localparam int unsigned LUT_W = $clog2(N_LUT)
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  state_write_t [    N_SLOT-1:0]               lane_state_write_s1,
    input  logic         [    N_SLOT-1:0][   LUT_W-1:0] lane_state_lut_idx_s1,
    input  logic         [    N_SLOT-1:0][RID_ID_W-1:0] lane_state_req_id_s1,
    output win_state_t   [    N_SLOT-1:0][   N_WIN-1:0] state_lane_win_s1,
    output logic         [    N_SLOT-1:0]               state_lane_rid_check_s1,
    output logic         [    N_SLOT-1:0]               state_lane_rid_hit_s1,
    output lut_entry_t   [    N_SLOT-1:0]               state_lane_lut_s1,
    input  reg_req_t                                    regs_xl_req,
    output logic         [REG_DATA_W-1:0]               xl_regs_rdata
);

  localparam int unsigned RID_PAIRS = N_RID * RID_ENTRY_STRIDE / 8;
  localparam int unsigned RID_PAIR_W = $clog2(RID_PAIRS);

  // Write application, one register pair at a time. Each function takes the
  // whole decoded write and looks only at its own selects.
  // verilator lint_off UNUSEDSIGNAL
  function automatic win_state_t win_apply(input win_state_t cur, input state_write_t wr,
                                           input int unsigned index);
    win_state_t next;
    next = cur;
    if (wr.win_lo[index][0]) begin
      next.base[19:0] = wr.data[31:WIN_ADDR_LSB];
      next.base_lo_in_lower = wr.lo_in_lower;
    end
    if (wr.win_hi[index][0]) begin
      next.base[HIGH_ADDR_W-1:20] = wr.data[63:32];
      next.base_hi_in_lower = wr.hi_in_lower;
    end
    if (wr.win_lo[index][1]) next.xlat[19:0] = wr.data[31:WIN_ADDR_LSB];
    if (wr.win_hi[index][1]) next.xlat[HIGH_ADDR_W-1:20] = wr.data[63:32];
    if (wr.win_lo[index][2]) begin
      next.enable      = wr.data[WIN_CTRL_EN_BIT];
      next.fabric_only = wr.data[WIN_CTRL_FABRIC_ONLY_BIT];
      next.size_log2   = wr.data[WIN_CTRL_SIZE_LSB+:WIN_CTRL_SIZE_W];
      next.size_mask   = wr.size_mask;
      next.size_ok     = wr.size_ok;
    end
    return next;
  endfunction

  function automatic logic lut_hit(input state_write_t wr, input logic [LUT_W-1:0] index);
    return (wr.lut_lo || wr.lut_hi) && (wr.lut_idx[LUT_W-1:0] == index);
  endfunction

  function automatic lut_entry_t lut_apply(input lut_entry_t cur, input state_write_t wr,
                                           input logic [LUT_W-1:0] index);
    lut_entry_t next;
    next = cur;
    if (wr.lut_idx[LUT_W-1:0] == index) begin
      if (wr.lut_lo) begin
        next.valid       = wr.data[LUT_VALID_BIT];
        next.fabric_only = wr.data[LUT_FABRIC_ONLY_BIT];
        next.base[19:0]  = wr.data[31:LUT_ADDR_LSB];
      end
      if (wr.lut_hi) next.base[HIGH_ADDR_W-1:20] = wr.data[63:32];
    end
    return next;
  endfunction

  function automatic rid_entry_t rid_apply(input rid_entry_t cur, input state_write_t wr,
                                           input int unsigned index);
    rid_entry_t next;
    logic [31:0] dword;
    next  = cur;
    dword = (((index * RID_ENTRY_STRIDE / 4) % 2) == 1) ? wr.data[63:32] : wr.data[31:0];
    if (wr.rid[index]) begin
      next.valid = dword[RID_VALID_BIT];
      next.id    = dword[RID_ID_W-1:0];
    end
    return next;
  endfunction

  // An entry's fields read as zero until their half is first written
  function automatic lut_entry_t lut_view(input lut_entry_t fields, input logic lo_written,
                                          input logic hi_written);
    lut_entry_t view;
    view.valid                  = fields.valid && lo_written;
    view.fabric_only            = fields.fabric_only && lo_written;
    view.base[19:0]             = lo_written ? fields.base[19:0] : '0;
    view.base[HIGH_ADDR_W-1:20] = hi_written ? fields.base[HIGH_ADDR_W-1:20] : '0;
    return view;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // A window resets disabled, at base 0, which lies in the lower half
  localparam win_state_t WIN_RESET = '{
      base_lo_in_lower: 1'b1,
      base_hi_in_lower: 1'b1,
      default: '0
  };

  state_write_t             write_0;
  state_write_t             write_1;
  logic                     rid_check_q;
  logic                     rid_check_mid;
  logic                     rid_check_next;
  win_state_t   [N_WIN-1:0] win_q;
  win_state_t   [N_WIN-1:0] win_mid;
  lut_entry_t   [N_LUT-1:0] lut_fields_q;
  logic         [N_LUT-1:0] lut_lo_written_q;
  logic         [N_LUT-1:0] lut_hi_written_q;
  rid_entry_t   [N_RID-1:0] rid_q;
  rid_entry_t   [N_RID-1:0] rid_mid;

  assign write_0 = lane_state_write_s1[0];
  assign write_1 = lane_state_write_s1[1];

  // Control, lane 0 write then lane 1 write
  always_comb begin
    rid_check_mid = rid_check_q;
    if (write_0.ctrl) rid_check_mid = write_0.data[CTRL_RID_CHECK_EN_BIT];
    rid_check_next = rid_check_mid;
    if (write_1.ctrl) rid_check_next = write_1.data[CTRL_RID_CHECK_EN_BIT];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rid_check_q <= 1'b0;
    end else if (write_0.ctrl || write_1.ctrl) begin
      rid_check_q <= rid_check_next;
    end
  end

  // Windows
  for (genvar w = 0; w < N_WIN; w++) begin : g_win
    win_state_t window_next;
    logic       window_write;

    assign win_mid[w] = win_apply(win_q[w], write_0, w);
    assign window_next = win_apply(win_mid[w], write_1, w);
    assign window_write = (write_0.win_lo[w] | write_0.win_hi[w] | write_1.win_lo[w] |
                           write_1.win_hi[w]) != '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        win_q[w] <= WIN_RESET;
      end else if (window_write) begin
        win_q[w] <= window_next;
      end
    end
  end

  // Lookup entries. Only the marks of the halves written since reset are
  // reset. The fields are plain flops, which saves the reset on 54 bits of
  // every entry, and read through lut_view, so an entry is invalid and reads
  // as zero after reset whatever its flops hold.
  for (genvar i = 0; i < N_LUT; i++) begin : g_lut
    logic hit_0;
    logic hit_1;
    logic lo_write;
    logic hi_write;

    assign hit_0 = lut_hit(write_0, LUT_W'(i));
    assign hit_1 = lut_hit(write_1, LUT_W'(i));
    assign lo_write = (hit_0 && write_0.lut_lo) || (hit_1 && write_1.lut_lo);
    assign hi_write = (hit_0 && write_0.lut_hi) || (hit_1 && write_1.lut_hi);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lut_lo_written_q[i] <= 1'b0;
        lut_hi_written_q[i] <= 1'b0;
      end else begin
        if (lo_write) lut_lo_written_q[i] <= 1'b1;
        if (hi_write) lut_hi_written_q[i] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (hit_0 || hit_1) begin
        lut_fields_q[i] <=
            lut_apply(lut_apply(lut_fields_q[i], write_0, LUT_W'(i)), write_1, LUT_W'(i));
      end
    end
  end

  // Requester-ID table
  for (genvar i = 0; i < N_RID; i++) begin : g_rid
    assign rid_mid[i] = rid_apply(rid_q[i], write_0, i);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rid_q[i] <= '0;
      end else if (write_0.rid[i] || write_1.rid[i]) begin
        rid_q[i] <= rid_apply(rid_mid[i], write_1, i);
      end
    end
  end

  // Lane views
  assign state_lane_win_s1[0]       = win_q;
  assign state_lane_win_s1[1]       = win_mid;
  assign state_lane_rid_check_s1[0] = rid_check_q;
  assign state_lane_rid_check_s1[1] = rid_check_mid;

  always_comb begin
    state_lane_rid_hit_s1 = '0;
    for (int unsigned i = 0; i < N_RID; i++) begin
      if (rid_q[i].valid && (rid_q[i].id == lane_state_req_id_s1[0])) begin
        state_lane_rid_hit_s1[0] = 1'b1;
      end
      if (rid_mid[i].valid && (rid_mid[i].id == lane_state_req_id_s1[1])) begin
        state_lane_rid_hit_s1[1] = 1'b1;
      end
    end
  end

  // Lane 1 reads the entry as lane 0's write leaves it
  lut_entry_t [N_SLOT-1:0] lane_entry;

  for (genvar lane = 0; lane < N_SLOT; lane++) begin : g_lane_lut
    assign lane_entry[lane] = lut_view(
        lut_fields_q[lane_state_lut_idx_s1[lane]],
        lut_lo_written_q[lane_state_lut_idx_s1[lane]],
        lut_hi_written_q[lane_state_lut_idx_s1[lane]]
    );
  end

  assign state_lane_lut_s1[0] = lane_entry[0];
  assign state_lane_lut_s1[1] = lut_apply(
      lane_entry[1], lane_state_write_s1[0], lane_state_lut_idx_s1[1]
  );

  // Register read-back

  function automatic logic [31:0] win_ctrl_dword(input logic enable, input logic fabric_only,
                                                 input logic [WIN_CTRL_SIZE_W-1:0] size_log2);
    logic [31:0] dword;
    dword = '0;
    dword[WIN_CTRL_EN_BIT] = enable;
    dword[WIN_CTRL_FABRIC_ONLY_BIT] = fabric_only;
    dword[WIN_CTRL_SIZE_LSB+:WIN_CTRL_SIZE_W] = size_log2;
    return dword;
  endfunction

  function automatic logic [31:0] rid_dword(input rid_entry_t entry);
    logic [31:0] dword;
    dword = '0;
    dword[RID_VALID_BIT] = entry.valid;
    dword[RID_ID_W-1:0] = entry.id;
    return dword;
  endfunction

  // The register blocks sit on boundaries of their own size, so each block
  // is found by its upper address bits and indexed by the lower ones. The
  // blocks are then ORed, with no compare chain or subtraction in front of
  // the data muxes.
  localparam int unsigned WIN_FIELD_W = $clog2(WIN_PAIR_STRIDE);
  localparam int unsigned WIN_BLOCK_W = WIN_FIELD_W + WIN_IDX_W;

  if (int'(PAIR_WIN_BASE) % (1 << WIN_BLOCK_W) != 0 || int'(PAIR_LUT_BASE) % N_LUT != 0 ||
      int'(PAIR_RID_BASE) % RID_PAIRS != 0 || (1 << RID_PAIR_W) != RID_PAIRS) begin : g_bad_map
    $error("translation register blocks are not aligned to their size");
  end

  logic       [ REG_DATA_W-1:0] read_pair;
  logic       [ REG_DATA_W-1:0] read_data;
  pair_t                        read_pair_addr;
  logic       [  WIN_IDX_W-1:0] win_index;
  logic       [WIN_FIELD_W-1:0] win_field;
  logic       [      LUT_W-1:0] lut_index;
  logic       [ RID_PAIR_W-1:0] rid_index;
  logic                         ctrl_hit;
  logic                         win_hit;
  logic                         lut_hit_read;
  logic                         rid_hit;
  logic                         read_upper;
  logic       [ REG_DATA_W-1:0] win_pair;
  logic       [ REG_DATA_W-1:0] lut_pair;
  logic       [ REG_DATA_W-1:0] rid_pair;
  lut_entry_t                   read_entry;
  // The decoded size and base checks are not registers of their own
  // verilator lint_off UNUSEDSIGNAL
  win_state_t                   read_win;
  // verilator lint_on UNUSEDSIGNAL

  // Translation state is written only by the TLP stream
  logic                         unused_write_data;
  assign unused_write_data = ^regs_xl_req.wdata;

  assign read_pair_addr = regs_xl_req.addr[REG_ADDR_W-1:3];
  assign win_index = read_pair_addr[WIN_BLOCK_W-1:WIN_FIELD_W];
  assign win_field = read_pair_addr[WIN_FIELD_W-1:0];
  assign lut_index = read_pair_addr[LUT_W-1:0];
  assign rid_index = read_pair_addr[RID_PAIR_W-1:0];

  assign ctrl_hit = (read_pair_addr == PAIR_CTRL);
  assign win_hit = (read_pair_addr[PAIR_W-1:WIN_BLOCK_W] == PAIR_WIN_BASE[PAIR_W-1:WIN_BLOCK_W]) &&
      (32'(win_index) < N_WIN);
  assign lut_hit_read = (read_pair_addr[PAIR_W-1:LUT_W] == PAIR_LUT_BASE[PAIR_W-1:LUT_W]);
  assign rid_hit = (read_pair_addr[PAIR_W-1:RID_PAIR_W] == PAIR_RID_BASE[PAIR_W-1:RID_PAIR_W]);

  // Every read select is a one-hot AND-OR behind a decode of the address,
  // so each request bit drives a decoder rather than every leaf of a wide mux
  // tree. The request comes from another unit's flop, and that flop cannot
  // drive thousands of select pins within the cycle.
  logic [N_WIN-1:0] win_read_hot;
  logic [N_LUT-1:0] lut_read_hot;
  logic [RID_PAIRS-1:0] rid_read_hot;

  always_comb begin
    for (int unsigned w = 0; w < N_WIN; w++) begin
      win_read_hot[w] = (win_index == WIN_IDX_W'(w));
    end
    for (int unsigned i = 0; i < N_LUT; i++) begin
      lut_read_hot[i] = (lut_index == LUT_W'(i));
    end
    for (int unsigned i = 0; i < RID_PAIRS; i++) begin
      rid_read_hot[i] = (rid_index == RID_PAIR_W'(i));
    end
  end

  always_comb begin
    read_win = '0;
    for (int unsigned w = 0; w < N_WIN; w++) begin
      read_win |= win_q[w] & {$bits(win_state_t){win_read_hot[w]}};
    end
    case (win_field)
      2'd0: win_pair = {read_win.base, {WIN_ADDR_LSB{1'b0}}};
      2'd1: win_pair = {read_win.xlat, {WIN_ADDR_LSB{1'b0}}};
      2'd2:
      win_pair = {32'd0, win_ctrl_dword(read_win.enable, read_win.fabric_only, read_win.size_log2)};
      default: win_pair = '0;
    endcase
  end

  // The lookup entries are ORed as a balanced tree, leaves at N_LUT and up
  lut_entry_t [2*N_LUT-1:1] lut_or;

  always_comb begin
    for (int unsigned i = 0; i < N_LUT; i++) begin
      lut_or[N_LUT+i] = lut_view(lut_fields_q[i], lut_lo_written_q[i], lut_hi_written_q[i]) &
          {$bits(lut_entry_t){lut_read_hot[i]}};
    end
    for (int unsigned n = N_LUT - 1; n >= 1; n--) begin
      lut_or[n] = lut_or[2*n] | lut_or[2*n+1];
    end
    read_entry = lut_or[1];
    rid_pair = '0;
    for (int unsigned i = 0; i < RID_PAIRS; i++) begin
      rid_pair |= {rid_dword(rid_q[2*i+1]), rid_dword(rid_q[2*i])} & {REG_DATA_W{rid_read_hot[i]}};
    end
  end

  assign lut_pair = {
    read_entry.base, {(LUT_ADDR_LSB - 2) {1'b0}}, read_entry.fabric_only, read_entry.valid
  };

  always_comb begin
    read_pair = '0;
    read_pair[CTRL_RID_CHECK_EN_BIT] = ctrl_hit && rid_check_q;
    read_pair |= {REG_DATA_W{win_hit}} & win_pair;
    read_pair |= {REG_DATA_W{lut_hit_read}} & lut_pair;
    read_pair |= {REG_DATA_W{rid_hit}} & rid_pair;
  end

  // A 32-bit read of the upper dword of a pair returns it in the low half
  assign read_upper = regs_xl_req.addr[2] && !regs_xl_req.wide;

  always_comb begin
    read_data[31:0]  = read_upper ? read_pair[63:32] : read_pair[31:0];
    read_data[63:32] = regs_xl_req.wide ? read_pair[63:32] : 32'd0;
    if (!regs_xl_req.valid || regs_xl_req.write) read_data = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xl_regs_rdata <= '0;
    end else begin
      xl_regs_rdata <= read_data;
    end
  end

endmodule
