// Assertions of the record RAM and the stages that read it
// verilator lint_off UNUSEDSIGNAL
module edy_np_record_chk
  import edy_pkg::*;
  import edy_np_pkg::*;
#(
    parameter  int unsigned N_TAG     = N_TAG_DEF,
    localparam int unsigned TAG_IDX_W = $clog2(N_TAG)
) (
    input logic clk,
    input logic rst_n,

    input logic                      split_issue,
    input logic      [TAG_IDX_W-1:0] split_tag,
    input np_reply_t                 split_reply,

    input logic [1:0] bank_write,
    input logic [1:0] abt_grant,
    input logic [1:0] svc_bank_grant,
    input logic       svc_read,

    input logic                                      look_move,
    input logic       [TAG_IDX_W-1:0]                look_tag_q,
    input np_record_t                                look_record,
    input logic                                      svc_valid_q,
    input logic       [TAG_IDX_W-1:0]                svc_tag_q,
    input rw_cmd_t                                   svc_cmd,
    input logic       [          1:0]                abt_valid_q,
    input logic       [          1:0][TAG_IDX_W-1:0] abt_tag_q,
    input np_reply_t  [          1:0]                abt_reply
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

  // Every record as its piece issued, for comparison with what the stages read back
  np_reply_t issued_q[N_TAG];

  always_ff @(posedge clk) begin
    if (split_issue) begin
      issued_q[split_tag] <= split_reply;
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_bank
    a_one_access :
    assert property (@(posedge clk) disable iff (!armed) $onehot0(
        {bank_write[h], abt_grant[h], svc_bank_grant[h]}
    ));

    a_abort_fresh :
    assert property (@(posedge clk) disable iff (!armed)
        abt_valid_q[h] |-> abt_reply[h] == issued_q[abt_tag_q[h]]);
  end

  a_look_fresh :
  assert property (@(posedge clk) disable iff (!armed) look_move |-> record_reply(
      look_record
  ) == issued_q[look_tag_q]);
  a_command_fresh :
  assert property (@(posedge clk) disable iff (!armed) svc_valid_q |-> record_reply(
      svc_cmd.rec
  ) == issued_q[svc_tag_q]);

  c_service_waits :
  cover property (@(posedge clk) disable iff (!armed) svc_read && svc_bank_grant == '0);
  c_both_lanes_read :
  cover property (@(posedge clk) disable iff (!armed) abt_grant == 2'b11);

endmodule

bind edy_np_serve edy_np_record_chk #(
    .N_TAG(N_TAG)
) u_edy_np_record_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .split_issue   (split_issue),
    .split_tag     (split_tag),
    .split_reply   (split_reply),
    .bank_write    (u_record.bank_write),
    .abt_grant     (u_record.abt_grant),
    .svc_bank_grant(u_record.svc_bank_grant),
    .svc_read      (svc_read),
    .look_move     (look_move),
    .look_tag_q    (look_tag_q),
    .look_record   (look_record),
    .svc_valid_q   (svc_valid_q),
    .svc_tag_q     (svc_tag_q),
    .svc_cmd       (svc_cmd),
    .abt_valid_q   (abt_valid_q),
    .abt_tag_q     (abt_tag_q),
    .abt_reply     (abt_reply)
);
// verilator lint_on UNUSEDSIGNAL
