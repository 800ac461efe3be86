// Reads in flight per window of the requester side, and their register reads.
// Beside them we count every crossing request of the side from its push into the
// crossing queue to its end, lookup hits included, and hold the side's non-posted
// header credits while NP_OPEN_HOLD or more are open.
module edy_np_inflight
  import edy_pkg::*;
#(
    parameter int unsigned N_WIN = N_WIN_DEF
) (
    input logic clk,
    input logic rst_n,

    input logic [N_SLOT-1:0]                oq_trk_inflight_inc,
    input logic [N_SLOT-1:0][WIN_IDX_W-1:0] oq_trk_inflight_win,

    // Finished reads
    input logic                                svc_done,
    input logic [WIN_IDX_W-1:0]                svc_done_win,
    input logic                                split_done,
    input logic [WIN_IDX_W-1:0]                split_done_win,
    input logic                                atm_trk_done,
    input logic [WIN_IDX_W-1:0]                atm_trk_done_win,
    input logic [          1:0]                abt_done,
    input logic [          1:0][WIN_IDX_W-1:0] abt_done_win,

    // Every crossing request, window and lookup hits alike
    input  logic [N_SLOT-1:0] oq_trk_np_enq,
    input  logic              svc_end,
    input  logic              split_end,
    input  logic [       1:0] abt_end,
    input  logic              atm_trk_done_lut,
    output logic              trk_oq_np_hold,

    // Register reads only
    /* verilator lint_off UNUSEDSIGNAL */
    input  reg_req_t                  regs_trk_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     [REG_DATA_W-1:0] trk_regs_rdata
);

  localparam int unsigned INFLIGHT_W = 16;

  logic [N_WIN-1:0][INFLIGHT_W-1:0] inflight_q;

  // Steps are counted per window and added a cycle later, to keep the service handshakes
  // off the adders
  logic [N_WIN-1:0][1:0] inflight_up_q;
  logic [N_WIN-1:0][2:0] inflight_down_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_up_q   <= '0;
      inflight_down_q <= '0;
    end else begin
      for (int w = 0; w < N_WIN; w++) begin
        logic [1:0] up;
        logic [2:0] down;
        up   = '0;
        down = '0;
        for (int s = 0; s < N_SLOT; s++) begin
          if (oq_trk_inflight_inc[s] && oq_trk_inflight_win[s] == WIN_IDX_W'(w)) begin
            up = up + 1'b1;
          end
        end
        if (svc_done && svc_done_win == WIN_IDX_W'(w)) begin
          down = down + 1'b1;
        end
        if (split_done && split_done_win == WIN_IDX_W'(w)) begin
          down = down + 1'b1;
        end
        if (atm_trk_done && atm_trk_done_win == WIN_IDX_W'(w)) begin
          down = down + 1'b1;
        end
        for (int h = 0; h < 2; h++) begin
          if (abt_done[h] && abt_done_win[h] == WIN_IDX_W'(w)) begin
            down = down + 1'b1;
          end
        end
        inflight_up_q[w]   <= up;
        inflight_down_q[w] <= down;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else begin
      for (int w = 0; w < N_WIN; w++) begin
        inflight_q[w] <= inflight_q[w] + INFLIGHT_W'(inflight_up_q[w]) -
                         INFLIGHT_W'(inflight_down_q[w]);
      end
    end
  end

  // Open requests. An emulated atomic ends on one of the engine's two flags. The
  // credit return loads only in cycles in which this count, two cycles behind the
  // pushes, is below NP_OPEN_HOLD, and with 2 pushes a cycle and the controller's
  // NPH_ADV credits no more than NP_OPEN_HOLD + 5 + NPH_ADV requests are ever open.
  localparam int unsigned OPEN_W = $clog2(NP_OPEN_MAX + 1);

  logic [       1:0] open_up_q;
  logic [       2:0] open_down_q;
  logic [OPEN_W-1:0] open_q;
  logic [OPEN_W-1:0] open_next;
  logic              open_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_up_q   <= '0;
      open_down_q <= '0;
    end else begin
      open_up_q   <= 2'(oq_trk_np_enq[0]) + 2'(oq_trk_np_enq[1]);
      open_down_q <= 3'(svc_end) + 3'(split_end) + 3'(abt_end[0]) + 3'(abt_end[1]) +
                     3'(atm_trk_done) + 3'(atm_trk_done_lut);
    end
  end

  assign open_next = open_q + OPEN_W'(open_up_q) - OPEN_W'(open_down_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= '0;
      open_hold_q <= 1'b0;
    end else begin
      open_q      <= open_next;
      open_hold_q <= open_next >= OPEN_W'(NP_OPEN_HOLD);
    end
  end

  assign trk_oq_np_hold = open_hold_q;

  // In-flight count of window w at REG_WIN_BASE + 32w + WIN_OFS_INFLIGHT
  function automatic logic [31:0] inflight_read(input logic [REG_ADDR_W-1:0] addr,
                                                input logic [N_WIN-1:0][INFLIGHT_W-1:0] counts);
    logic [REG_ADDR_W-1:0] offset;
    logic [31:0] value;
    offset = addr - REG_WIN_BASE;
    value  = '0;
    for (int w = 0; w < N_WIN; w++) begin
      if (addr >= REG_WIN_BASE && offset == REG_ADDR_W'(REG_WIN_STRIDE * w) + REG_ADDR_W'(WIN_OFS_INFLIGHT)) begin
        value = 32'(counts[w]);
      end
    end
    return value;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_regs_rdata <= '0;
    end else if (regs_trk_req.valid && !regs_trk_req.write) begin
      trk_regs_rdata[31:0] <= inflight_read(regs_trk_req.addr, inflight_q);
      trk_regs_rdata[63:32] <= regs_trk_req.wide ? inflight_read(
          regs_trk_req.addr + REG_ADDR_W'(4), inflight_q
      ) : '0;
    end else begin
      trk_regs_rdata <= '0;
    end
  end

endmodule
