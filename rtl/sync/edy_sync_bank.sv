// One bank of the synchronization memory with its arbiter and ALU. A granted
// access reads or fully writes the RAM in its grant cycle. A partial write or
// an AtomicOp takes the old word in the data stage, one cycle later, and
// writes the new word back in the cycle after that, when the RAM port belongs
// to the write-back and nothing is granted. The data stage takes the word
// being written back instead of the RAM data when both are the same word.
module edy_sync_bank
  import edy_pkg::*;
  import edy_sync_pkg::*;
#(
    parameter int unsigned ROWS = 2048
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic           [SYNC_N_PORT-1:0] port_bank_valid,
    input  sync_word_req_t [SYNC_N_PORT-1:0] port_bank_req,
    output logic           [SYNC_N_PORT-1:0] bank_port_grant,
    output logic                             bank_port_rd_valid_d,
    output logic           [SYNC_PORT_W-1:0] bank_port_rd_port_d,
    output logic           [SYNC_WORD_W-1:0] bank_port_rd_word_d
);

  localparam int unsigned ROW_ADDR_W = $clog2(ROWS);
  localparam int unsigned SYNC_N_LANE = SYNC_WORD_W / 32;

  // Grant stage
  logic           [SYNC_N_PORT-1:0]                  eligible;
  logic           [SYNC_N_PORT-1:0]                  above_q;
  logic           [SYNC_N_PORT-1:0]                  eligible_above;
  logic           [SYNC_N_PORT-1:0]                  grant;
  logic           [SYNC_PORT_W-1:0]                  grant_port;
  logic                                              grant_any;
  sync_word_req_t                                    grant_req;

  // Data stage
  logic                                              valid_d;
  logic           [SYNC_PORT_W-1:0]                  port_d;
  sync_word_req_t                                    req_d;
  logic                                              rmw_d;
  logic                                              bypass_d;
  logic           [SYNC_WORD_W-1:0]                  word_d;
  logic           [SYNC_WORD_W-1:0]                  merged_d;
  logic           [SYNC_WORD_W-1:0]                  aligned_new_d;
  logic           [SYNC_WORD_W-1:0]                  aligned_ram_d;
  logic           [SYNC_WORD_W-1:0]                  aligned_d;
  logic           [SYNC_N_LANE-1:0]                  keep_d;
  logic           [SYNC_N_LANE-1:0][SYNC_N_LANE-1:0] from_alu_d;

  // Write-back stage
  logic                                              valid_w;
  logic           [ SYNC_ROW_W-1:0]                  row_w;
  logic           [SYNC_WORD_W-1:0]                  word_w;
  logic           [SYNC_N_LANE-1:0]                  keep_w;
  logic           [SYNC_N_LANE-1:0][SYNC_N_LANE-1:0] from_alu_w;
  logic           [SYNC_WORD_W-1:0]                  aligned_w;
  logic           [SYNC_WORD_W-1:0]                  operand_w;
  logic           [SYNC_WORD_W-1:0]                  compare_w;
  atomic_op_e                                        op_w;
  atomic_size_e                                      size_w;
  logic                                              cas_w;
  logic           [SYNC_WORD_W-1:0]                  alu_new_w;
  logic                                              alu_write_w;
  logic                                              write_w;
  logic           [SYNC_WORD_W-1:0]                  new_w;

  logic           [SYNC_WORD_W-1:0]                  ram_rdata;

  // A full write waits while any read-modify-write is in the data stage,
  // because a write-back of its word would land on top of it. We leave out
  // the row compare to keep it off the grant path, and the write loses at
  // most the one cycle before the write-back, which grants nothing anyway.
  always_comb begin
    for (int p = 0; p < SYNC_N_PORT; p++) begin
      eligible[p] = port_bank_valid[p] && !valid_w &&
          !(port_bank_req[p].kind == SYNC_WRITE_FULL && rmw_d);
    end
  end

  // Round robin: the lowest eligible port above the last grant, else the
  // lowest eligible port
  assign eligible_above = eligible & above_q;

  always_comb begin
    logic [SYNC_N_PORT-1:0] pool;
    pool = (eligible_above != '0) ? eligible_above : eligible;
    grant = '0;
    grant_port = '0;
    for (int p = SYNC_N_PORT - 1; p >= 0; p--) begin
      if (pool[p]) begin
        grant = '0;
        grant[p] = 1'b1;
        grant_port = SYNC_PORT_W'(p);
      end
    end
  end

  assign grant_any = (eligible != '0);
  assign bank_port_grant = grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_q <= '0;
    end else if (grant_any) begin
      for (int p = 0; p < SYNC_N_PORT; p++) above_q[p] <= (SYNC_PORT_W'(p) > grant_port);
    end
  end

  always_comb begin
    grant_req = '0;
    for (int p = 0; p < SYNC_N_PORT; p++) begin
      grant_req |= port_bank_req[p] & {$bits(sync_word_req_t) {grant[p]}};
    end
  end

  // RAM port: the write-back, or the granted access. The RAM takes its own
  // copies of the grant: the port in binary, which names the last port when
  // nothing is granted, and for the write data the winner between the two
  // posted ports. The RAM ignores both when nothing is granted, and these
  // don't-cares keep synthesis from merging them with the one-hot grant,
  // whose fan-out over the whole request was too slow ahead of the RAM pins.
  localparam int unsigned POST_LOW = sync_post_port(0);
  localparam int unsigned POST_HIGH = sync_post_port(1);

  logic                   ram_en;
  logic                   ram_we;
  logic [ ROW_ADDR_W-1:0] ram_addr;
  logic [SYNC_WORD_W-1:0] ram_wdata;
  logic [SYNC_PORT_W-1:0] ram_port;
  logic                   ram_post_high;
  logic [SYNC_PORT_W-1:0] ram_data_port;

  assign ram_port = grant_any ? grant_port : SYNC_PORT_W'(SYNC_N_PORT - 1);
  assign ram_post_high = eligible[POST_HIGH] &&
      !(eligible[POST_LOW] && (above_q[POST_LOW] || !above_q[POST_HIGH]));

  assign ram_en = valid_w || grant_any;
  assign ram_we = valid_w ? write_w : (port_bank_req[ram_port].kind == SYNC_WRITE_FULL);
  assign ram_addr = ROW_ADDR_W'(valid_w ? row_w : port_bank_req[ram_port].row);
  assign ram_data_port = ram_post_high ? SYNC_PORT_W'(POST_HIGH) : SYNC_PORT_W'(POST_LOW);
  assign ram_wdata = valid_w ? new_w : port_bank_req[ram_data_port].data;

  edy_ram_sp #(
      .WIDTH(SYNC_WORD_W),
      .DEPTH(ROWS)
  ) u_ram (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  // Data stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d <= 1'b0;
      rmw_d   <= 1'b0;
      port_d  <= '0;
    end else begin
      valid_d <= grant_any;
      rmw_d   <= grant_any && (grant_req.kind == SYNC_WRITE_PART || grant_req.kind == SYNC_ATOMIC);
      if (grant_any) port_d <= grant_port;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_any) req_d <= grant_req;
  end

  // A failed CAS leaves the word as the RAM already holds it, so it is
  // neither written back nor bypassed
  assign bypass_d = valid_w && write_w && (row_w == req_d.row);
  assign word_d   = bypass_d ? new_w : ram_rdata;

  // An AtomicOp keeps the whole old word here and takes its result later
  always_comb begin
    for (int i = 0; i < SYNC_WORD_BYTES; i++) begin
      merged_d[8*i+:8] = (req_d.byte_en[i] && req_d.kind != SYNC_ATOMIC) ? req_d.data[8*i+:8] :
          word_d[8*i+:8];
    end
  end

  // The bypassed word is aligned straight from the ALU result. The lane of
  // this stage picks the write-back selects and kept dwords from flops, so
  // that one AND-OR follows the ALU on the bypass loop instead of the result
  // placement and a shift.
  always_comb begin
    for (int j = 0; j < SYNC_N_LANE; j++) begin
      logic [           31:0] kept;
      logic [SYNC_N_LANE-1:0] take;
      kept = '0;
      take = '0;
      for (int i = j; i < SYNC_N_LANE; i++) begin
        if (int'(req_d.lane) == i - j) begin
          kept = {32{keep_w[i]}} & word_w[32*i+:32];
          take = from_alu_w[i];
        end
      end
      aligned_new_d[32*j+:32] = kept;
      for (int k = 0; k < SYNC_N_LANE; k++) begin
        aligned_new_d[32*j+:32] |= {32{take[k]}} & alu_new_w[32*k+:32];
      end
    end
  end

  assign aligned_ram_d = ram_rdata >> (32 * req_d.lane);
  assign aligned_d = bypass_d ? aligned_new_d : aligned_ram_d;

  // Which result dword each dword of the word takes, if any. We decode it
  // here into flops of its own, because a shift by the lane in the
  // write-back stage fanned out over the whole word on the bypass path.
  always_comb begin
    int unsigned size_dw;
    case (req_d.size)
      ATOMIC_32: size_dw = 1;
      ATOMIC_64: size_dw = 2;
      default:   size_dw = 4;
    endcase
    for (int i = 0; i < SYNC_N_LANE; i++) begin
      keep_d[i] = 1'b1;
      for (int k = 0; k < SYNC_N_LANE; k++) begin
        from_alu_d[i][k] = (req_d.kind == SYNC_ATOMIC) && (k <= i) && (k < size_dw) &&
            (int'(req_d.lane) == i - k);
        if (from_alu_d[i][k]) keep_d[i] = 1'b0;
      end
    end
  end

  assign bank_port_rd_valid_d = valid_d && (req_d.kind == SYNC_READ || req_d.kind == SYNC_ATOMIC);
  assign bank_port_rd_port_d  = port_d;
  assign bank_port_rd_word_d  = word_d;

  // Write-back stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_w <= 1'b0;
    end else begin
      valid_w <= rmw_d;
    end
  end

  always_ff @(posedge clk) begin
    if (rmw_d) begin
      row_w      <= req_d.row;
      cas_w      <= (req_d.kind == SYNC_ATOMIC) && (req_d.op == ATOMIC_CAS);
      word_w     <= merged_d;
      keep_w     <= keep_d;
      from_alu_w <= from_alu_d;
      aligned_w  <= aligned_d;
      operand_w  <= req_d.data;
      compare_w  <= req_d.compare;
      op_w       <= req_d.op;
      size_w     <= req_d.size;
    end
  end

  // The ALU has this stage to itself, and its result goes straight to the
  // RAM and to the data-stage bypass
  edy_atomic_alu u_alu (
      .alu_op     (op_w),
      .alu_size   (size_w),
      .alu_old    (aligned_w),
      .alu_operand(operand_w),
      .alu_compare(compare_w),
      .alu_new    (alu_new_w),
      .alu_write  (alu_write_w)
  );

  // Result dwords back into place, the rest of the word as merged
  always_comb begin
    for (int i = 0; i < SYNC_N_LANE; i++) begin
      new_w[32*i+:32] = {32{keep_w[i]}} & word_w[32*i+:32];
      for (int k = 0; k <= i; k++) begin
        new_w[32*i+:32] |= {32{from_alu_w[i][k]}} & alu_new_w[32*k+:32];
      end
    end
  end

  assign write_w = !cas_w || alu_write_w;

endmodule
