// BAR0 register file of both sides. Each side drains its local posted FIFO
// one write per cycle, applies register writes it owns, forwards error-unit
// and doorbell writes on their register buses and discards the rest. Reads from the local
// completer are broadcast to the owners, which answer zero outside their own
// registers, and return in order three cycles later.
module edy_regfile
  import edy_pkg::*;
  import edy_regs_pkg::*;
#(
    parameter int unsigned N_WIN    = N_WIN_DEF,
    parameter int unsigned N_LUT    = N_LUT_DEF,
    parameter int unsigned N_TAG    = N_TAG_DEF,
    parameter int unsigned N_LOCK   = N_LOCK_DEF,
    parameter int unsigned SYNC_KIB = SYNC_KIB_DEF,
    localparam int unsigned N_SIDE  = 2
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            oq_regs_post_valid [N_SIDE],
    input  local_post_t                     oq_regs_post       [N_SIDE],
    input  logic        [ROWS_PER_SLOT-1:0] oq_regs_row_valid  [N_SIDE],
    input  row_t        [ROWS_PER_SLOT-1:0] oq_regs_row        [N_SIDE],
    input  logic        [ROWS_PER_SLOT-1:0] oq_regs_row_last   [N_SIDE],
    output logic                            regs_oq_post_ready [N_SIDE],
    output logic        [ROWS_PER_SLOT-1:0] regs_oq_row_pop    [N_SIDE],
    output logic                            regs_oq_post_done  [N_SIDE],
    input  logic                            lcq_regs_rd_valid  [N_SIDE],
    input  logic        [   REG_ADDR_W-1:0] lcq_regs_rd_addr   [N_SIDE],
    input  logic                            lcq_regs_rd_wide   [N_SIDE],
    output logic                            regs_lcq_rd_valid  [N_SIDE],
    output logic        [   REG_DATA_W-1:0] regs_lcq_rd_data   [N_SIDE],
    output reg_req_t                        regs_xl_req        [N_SIDE],
    input  logic        [   REG_DATA_W-1:0] xl_regs_rdata      [N_SIDE],
    output reg_req_t                        regs_err_req       [N_SIDE],
    input  logic        [   REG_DATA_W-1:0] err_regs_rdata     [N_SIDE],
    output reg_req_t                        regs_db_req        [N_SIDE],
    input  logic        [   REG_DATA_W-1:0] db_regs_rdata      [N_SIDE],
    output reg_req_t                        regs_trk_req       [N_SIDE],
    input  logic        [   REG_DATA_W-1:0] trk_regs_rdata     [N_SIDE],
    output logic        [CPL_TIMEOUT_W-1:0] regs_trk_timeout_us[N_SIDE],
    input  logic        [       N_SIDE-1:0] cfg_regs_link_up,
    input  logic        [       N_SIDE-1:0] err_regs_down
);

  localparam logic [31:0] CAPS_VALUE = 32'((N_WIN << CAPS_N_WIN_LSB) | ($clog2(
      N_LUT
  ) << CAPS_LUT_LOG2_LSB) | ($clog2(
      N_TAG
  ) << CAPS_TAG_LOG2_LSB) | ($clog2(
      N_LOCK
  ) << CAPS_LOCK_LOG2_LSB) | (($clog2(
      SYNC_KIB
  ) - CAPS_SYNC_LOG2_BIAS) << CAPS_SYNC_LOG2_LSB));

  localparam logic [REG_PAIR_W-1:0] PAIR_ID = REG_PAIR_W'(REG_ID >> 3);
  localparam logic [REG_PAIR_W-1:0] PAIR_STATUS = REG_PAIR_W'(REG_STATUS >> 3);
  localparam logic [REG_PAIR_W-1:0] PAIR_CPL_TIMEOUT = REG_PAIR_W'(REG_CPL_TIMEOUT >> 3);
  localparam logic [3:0] ERR_BLOCK = REG_ERR_STATUS[15:12];
  localparam logic [3:0] DB_BLOCK = REG_DB_RING[15:12];

  // Parameter ranges the capability fields can hold
  if (N_WIN >= (1 << CAPS_FIELD_W)) begin : g_bad_n_win
    $error("N_WIN does not fit CAPS");
  end
  if (SYNC_KIB < (1 << CAPS_SYNC_LOG2_BIAS)) begin : g_bad_sync
    $error("SYNC_KIB below the CAPS encoding");
  end

  for (genvar side = 0; side < N_SIDE; side++) begin : g_side
    localparam int unsigned PEER = N_SIDE - 1 - side;

    // Local posted FIFO head
    local_post_t                  head;
    logic        [REG_PAIR_W-1:0] head_pair;
    logic                         head_wide;
    logic                         head_reg;
    logic                         head_err;
    logic                         head_db;
    logic        [REG_DATA_W-1:0] head_data;
    logic        [REG_DATA_W-1:0] bus_data;
    logic                         bus_busy;
    logic                         row_pop_0;
    logic                         row_pop_1;
    logic                         head_done;

    assign head = oq_regs_post[side];
    assign head_pair = head.hdr.addr[REG_ADDR_W-1:3];
    assign head_wide = (length_dw(head.hdr.length) == 11'd2);
    assign head_reg = (head.dest == DEST_REG);
    assign head_err = head_reg && (head.hdr.addr[15:12] == ERR_BLOCK);
    assign head_db = head_reg && (head.hdr.addr[15:12] == DB_BLOCK);

    // A read owns the buses this cycle, so an error-unit or doorbell write waits
    assign bus_busy = (head_err || head_db) && lcq_regs_rd_valid[side];

    // The pops leave flops a cycle after the decision, because a pop that
    // followed the FIFO's outputs within the cycle closed a loop through the
    // ordering queue, the split and this unit. The rows popped are still shown
    // in the cycle the pop is out, so we decide nothing in that cycle, and the
    // FIFO drains one TLP every two cycles.
    logic [1:0] row_pop_q;
    logic       post_pop_q;
    logic       pop_out;

    assign pop_out = row_pop_q[0];

    assign row_pop_0 = oq_regs_post_valid[side] && oq_regs_row_valid[side][0] && !bus_busy &&
        !pop_out;
    assign row_pop_1 = row_pop_0 && oq_regs_row_valid[side][1] && !oq_regs_row_last[side][0];
    assign head_done = (row_pop_0 && oq_regs_row_last[side][0]) ||
        (row_pop_1 && oq_regs_row_last[side][1]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_pop_q  <= '0;
        post_pop_q <= 1'b0;
      end else begin
        row_pop_q  <= {row_pop_1, row_pop_0};
        post_pop_q <= head_done;
      end
    end

    assign regs_oq_row_pop[side] = row_pop_q;
    assign regs_oq_post_ready[side] = post_pop_q;

    // Register data of the write, low dword at the lower address. A register
    // write is one or two dwords within 8 bytes, so its only row is row 0.
    assign head_data = oq_regs_row[side][0][{head.hdr.addr[5:3], 6'd0}+:REG_DATA_W];
    assign bus_data = (!head_wide && head.hdr.addr[2]) ? {32'd0, head_data[63:32]} : head_data;

    // Completion timeout, where zero reads back as written and acts as one
    logic [CPL_TIMEOUT_W-1:0] timeout_q;
    logic                     timeout_write;
    logic [CPL_TIMEOUT_W-1:0] timeout_data;

    // A register write holds one row, and only bus writes wait for a read
    assign timeout_write = oq_regs_post_valid[side] && oq_regs_row_valid[side][0] &&
        oq_regs_row_last[side][0] && head_reg && (head_pair == PAIR_CPL_TIMEOUT) &&
        (head_wide || !head.hdr.addr[2]);
    assign timeout_data = head_data[CPL_TIMEOUT_W-1:0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        timeout_q <= CPL_TIMEOUT_RESET_US;
      end else if (timeout_write) begin
        timeout_q <= timeout_data;
      end
    end

    // The value passed on has a flop of its own, a cycle behind the register,
    // so the tracker's port leaves a flop and the head's data select does not
    // reach it
    logic [CPL_TIMEOUT_W-1:0] timeout_used_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        timeout_used_q <= (CPL_TIMEOUT_RESET_US == '0) ? CPL_TIMEOUT_W'(1) : CPL_TIMEOUT_RESET_US;
      end else begin
        timeout_used_q <= (timeout_q == '0) ? CPL_TIMEOUT_W'(1) : timeout_q;
      end
    end

    assign regs_trk_timeout_us[side] = timeout_used_q;

    // Read pipeline: bus, owner answer, merge
    logic                  rd_valid_1;
    logic [REG_ADDR_W-1:2] rd_addr_1;
    logic                  rd_wide_1;
    logic                  rd_valid_2;
    logic [REG_DATA_W-1:0] local_data_2;
    logic [REG_DATA_W-1:0] local_pair;
    logic [REG_DATA_W-1:0] local_data;
    logic [          31:0] status_dword;
    logic                  err_write_1;
    logic                  db_write_1;
    logic [REG_DATA_W-1:0] write_data_1;
    logic                  err_valid_1;
    logic                  err_wide_1;
    logic [REG_ADDR_W-1:0] err_addr_1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_valid_1 <= 1'b0;
        err_valid_1 <= 1'b0;
        err_write_1 <= 1'b0;
        db_write_1 <= 1'b0;
        rd_valid_2 <= 1'b0;
        regs_oq_post_done[side] <= 1'b0;
      end else begin
        rd_valid_1 <= lcq_regs_rd_valid[side];
        err_valid_1 <= lcq_regs_rd_valid[side] || (head_done && head_err);
        err_write_1 <= head_done && head_err;
        db_write_1 <= head_done && head_db;
        rd_valid_2 <= rd_valid_1;
        regs_oq_post_done[side] <= head_done;
      end
    end

    // The bus write data is captured from every valid head and qualified by
    // err_write_1 or db_write_1 alone, which keeps the pop decision off the
    // data enables
    always_ff @(posedge clk) begin
      if (lcq_regs_rd_valid[side]) begin
        rd_addr_1 <= lcq_regs_rd_addr[side][REG_ADDR_W-1:2];
        rd_wide_1 <= lcq_regs_rd_wide[side];
      end
      if (oq_regs_post_valid[side]) begin
        write_data_1 <= bus_data;
      end
    end

    // The error bus has request flops of its own. A read and an error-unit
    // write never meet in one cycle, so we pick between them ahead of the
    // flops, and the error unit's decode no longer starts behind the read
    // address fan-out into every owner and the write select.
    always_ff @(posedge clk) begin
      if (lcq_regs_rd_valid[side] || oq_regs_post_valid[side]) begin
        err_addr_1 <= lcq_regs_rd_valid[side] ? lcq_regs_rd_addr[side] :
            head.hdr.addr[REG_ADDR_W-1:0];
        err_wide_1 <= lcq_regs_rd_valid[side] ? lcq_regs_rd_wide[side] : head_wide;
      end
    end

    // Every owner's bus leaves request flops of its own. One shared copy
    // would carry the read decodes of all owners on its nets, and the
    // doorbell bus would pass the write select after its flops. The copies
    // are marked keep so that synthesis does not join them.
    (* keep *) logic                  xl_valid_1;
    (* keep *) logic                  xl_wide_1;
    (* keep *) logic [REG_ADDR_W-1:0] xl_addr_1;
    (* keep *) logic                  trk_valid_1;
    (* keep *) logic                  trk_wide_1;
    (* keep *) logic [REG_ADDR_W-1:0] trk_addr_1;
    logic                             db_valid_1;
    logic                             db_wide_1;
    logic            [REG_ADDR_W-1:0] db_addr_1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        xl_valid_1  <= 1'b0;
        trk_valid_1 <= 1'b0;
        db_valid_1  <= 1'b0;
      end else begin
        xl_valid_1  <= lcq_regs_rd_valid[side];
        trk_valid_1 <= lcq_regs_rd_valid[side];
        db_valid_1  <= lcq_regs_rd_valid[side] || (head_done && head_db);
      end
    end

    always_ff @(posedge clk) begin
      if (lcq_regs_rd_valid[side]) begin
        xl_addr_1  <= lcq_regs_rd_addr[side];
        xl_wide_1  <= lcq_regs_rd_wide[side];
        trk_addr_1 <= lcq_regs_rd_addr[side];
        trk_wide_1 <= lcq_regs_rd_wide[side];
      end
      if (lcq_regs_rd_valid[side] || oq_regs_post_valid[side]) begin
        db_addr_1 <= lcq_regs_rd_valid[side] ? lcq_regs_rd_addr[side] :
            head.hdr.addr[REG_ADDR_W-1:0];
        db_wide_1 <= lcq_regs_rd_valid[side] ? lcq_regs_rd_wide[side] : head_wide;
      end
    end

    always_comb begin
      regs_xl_req[side]        = '0;
      regs_xl_req[side].valid  = xl_valid_1;
      regs_xl_req[side].wide   = xl_wide_1;
      regs_xl_req[side].addr   = xl_addr_1;
      regs_trk_req[side]       = '0;
      regs_trk_req[side].valid = trk_valid_1;
      regs_trk_req[side].wide  = trk_wide_1;
      regs_trk_req[side].addr  = trk_addr_1;
      regs_db_req[side].valid  = db_valid_1;
      regs_db_req[side].write  = db_write_1;
      regs_db_req[side].wide   = db_wide_1;
      regs_db_req[side].addr   = db_addr_1;
      regs_db_req[side].wdata  = write_data_1;
      regs_err_req[side].valid = err_valid_1;
      regs_err_req[side].write = err_write_1;
      regs_err_req[side].wide  = err_wide_1;
      regs_err_req[side].addr  = err_addr_1;
      regs_err_req[side].wdata = write_data_1;
    end

    // Registers served here
    always_comb begin
      status_dword = '0;
      status_dword[STATUS_LINK_UP_BIT] = cfg_regs_link_up[side];
      status_dword[STATUS_PEER_LINK_UP_BIT] = cfg_regs_link_up[PEER];
      status_dword[STATUS_DOWN_BIT] = err_regs_down[side];
      status_dword[STATUS_PEER_DOWN_BIT] = err_regs_down[PEER];
    end

    always_comb begin
      case (rd_addr_1[REG_ADDR_W-1:3])
        PAIR_ID: local_pair = {CAPS_VALUE, EDY_ID_VALUE};
        PAIR_STATUS: local_pair = {status_dword, 32'd0};
        PAIR_CPL_TIMEOUT: local_pair = {32'd0, 32'(timeout_q)};
        default: local_pair = '0;
      endcase
      if (rd_wide_1) local_data = local_pair;
      else local_data = {32'd0, rd_addr_1[2] ? local_pair[63:32] : local_pair[31:0]};
    end

    always_ff @(posedge clk) begin
      if (rd_valid_1) local_data_2 <= local_data;
    end

    // Owners answer zero outside their registers
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_lcq_rd_valid[side] <= 1'b0;
      end else begin
        regs_lcq_rd_valid[side] <= rd_valid_2;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_valid_2) begin
        regs_lcq_rd_data[side] <= local_data_2 | xl_regs_rdata[side] | err_regs_rdata[side] |
            trk_regs_rdata[side] | db_regs_rdata[side];
      end
    end
  end

endmodule
