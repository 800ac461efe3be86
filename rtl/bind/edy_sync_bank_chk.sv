// Assertions of one synchronization-memory bank
// verilator lint_off SYNCASYNCNET
module edy_sync_bank_chk
  import edy_pkg::*;
  import edy_sync_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic           [SYNC_N_PORT-1:0] port_bank_valid,
    input sync_word_req_t [SYNC_N_PORT-1:0] port_bank_req,
    input logic           [SYNC_N_PORT-1:0] bank_port_grant,
    input logic           [SYNC_N_PORT-1:0] eligible,
    input logic                             valid_d,
    input logic                             rmw_d,
    input sync_kind_e                       kind_d,
    input logic           [ SYNC_ROW_W-1:0] row_d,
    input logic           [SYNC_WORD_W-1:0] word_d,
    input logic                             valid_w,
    input logic           [ SYNC_ROW_W-1:0] row_w,
    input logic           [SYNC_WORD_W-1:0] new_w,
    input logic                             write_w,
    input logic           [SYNC_WORD_W-1:0] old_w
);

  // Checks are armed by the first reset. Flops start from random values and
  // rst_n may start high, so this checker-only flop relies on its initial
  // value, which is never taped out.
  logic reset_seen_q = 1'b0;
  logic armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  assign armed = rst_n && reset_seen_q;

  localparam int unsigned MAX_WAIT = 24;

  sync_kind_e                  granted_kind;
  logic       [SYNC_ROW_W-1:0] granted_row;

  always_comb begin
    granted_kind = SYNC_READ;
    granted_row  = '0;
    for (int p = 0; p < SYNC_N_PORT; p++) begin
      if (bank_port_grant[p]) begin
        granted_kind = port_bank_req[p].kind;
        granted_row  = port_bank_req[p].row;
      end
    end
  end

  // Arbiter
  a_one_grant :
  assert property (@(posedge clk) disable iff (!armed) $onehot0(bank_port_grant));
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!armed) (bank_port_grant & ~port_bank_valid) == '0);
  a_grant_when_eligible :
  assert property (@(posedge clk) disable iff (!armed) (eligible != '0) |-> (bank_port_grant != '0));
  a_writeback_owns_ram :
  assert property (@(posedge clk) disable iff (!armed) valid_w |-> bank_port_grant == '0);
  a_full_write_after_rmw :
  assert property (@(posedge clk) disable iff (!armed)
    (bank_port_grant != '0) && granted_kind == SYNC_WRITE_FULL && rmw_d |-> granted_row != row_d);

  // Data stage takes the word being written back, or the old word where a
  // failed CAS writes nothing
  a_bypass :
  assert property (@(posedge clk) disable iff (!armed)
    valid_d && kind_d != SYNC_WRITE_FULL && valid_w && row_w == row_d |->
      word_d == (write_w ? new_w : old_w));

  for (genvar p = 0; p < SYNC_N_PORT; p++) begin : g_port
    a_request_held :
    assert property (@(posedge clk) disable iff (!armed)
      port_bank_valid[p] && !bank_port_grant[p] |=> port_bank_valid[p] && $stable(
        port_bank_req[p]
    ));
    a_request_served :
    assert property (@(posedge clk) disable iff (!armed)
      port_bank_valid[p] |-> ##[0:MAX_WAIT] bank_port_grant[p]);
    c_granted :
    cover property (@(posedge clk) disable iff (!armed) bank_port_grant[p]);
  end

  c_bypass :
  cover property (@(posedge clk) disable iff (!armed) rmw_d && valid_w && row_w == row_d);
  c_full_write_held :
  cover property (@(posedge clk) disable iff (!armed)
    port_bank_valid != '0 && eligible == '0 && !valid_w);

endmodule

bind edy_sync_bank edy_sync_bank_chk u_edy_sync_bank_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .port_bank_valid(port_bank_valid),
    .port_bank_req  (port_bank_req),
    .bank_port_grant(bank_port_grant),
    .eligible       (eligible),
    .valid_d        (valid_d),
    .rmw_d          (rmw_d),
    .kind_d         (req_d.kind),
    .row_d          (req_d.row),
    .word_d         (word_d),
    .valid_w        (valid_w),
    .row_w          (row_w),
    .new_w          (new_w),
    .write_w        (write_w),
    .old_w          (word_w)
);
// verilator lint_on SYNCASYNCNET
