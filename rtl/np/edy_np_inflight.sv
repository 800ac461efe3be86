// Reads in flight per window of the requester side, and their register reads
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
