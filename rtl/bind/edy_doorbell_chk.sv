// Assertions of the doorbell unit and the MSI-X port of one side
// verilator lint_off UNUSEDSIGNAL
module edy_doorbell_chk
  import edy_pkg::*;
#(
    parameter  int unsigned SIDE   = 0,
    localparam int unsigned N_SIDE = 2
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  err_db_down       [N_SIDE],
    input logic                  db_ctl_msix_valid [N_SIDE],
    input logic                  ctl_db_msix_ready [N_SIDE],
    input logic [MSIX_VEC_W-1:0] db_ctl_msix_vector[N_SIDE],
    input logic [N_MSIX_VEC-1:0] raise             [N_SIDE],
    input logic [N_MSIX_VEC-1:0] pending_q         [N_SIDE],
    input logic [N_MSIX_VEC-1:0] due_q             [N_SIDE],
    input logic [N_MSIX_VEC-1:0] take              [N_SIDE],
    input seq_t [N_MSIX_VEC-1:0] stamp_q           [N_SIDE],
    input seq_t                  sent_q            [N_SIDE]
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

  // One side per instance, because properties inside generate loops over
  // unpacked arrays are not evaluated correctly by every simulator
  logic                  valid;
  logic                  ready;
  logic                  down;
  logic [MSIX_VEC_W-1:0] vector;
  logic [N_MSIX_VEC-1:0] side_raise;
  logic [N_MSIX_VEC-1:0] pending;
  logic [N_MSIX_VEC-1:0] due;
  logic [N_MSIX_VEC-1:0] side_take;
  seq_t                  sent;
  seq_t                  take_stamp;

  assign valid = db_ctl_msix_valid[SIDE];
  assign ready = ctl_db_msix_ready[SIDE];
  assign down = err_db_down[SIDE];
  assign vector = db_ctl_msix_vector[SIDE];
  assign side_raise = raise[SIDE];
  assign pending = pending_q[SIDE];
  assign due = due_q[SIDE];
  assign side_take = take[SIDE];
  assign sent = sent_q[SIDE];

  always_comb begin
    take_stamp = '0;
    for (int unsigned v = 0; v < N_MSIX_VEC; v++) begin
      if (side_take[v]) take_stamp = stamp_q[SIDE][v];
    end
  end

  // MSI-X handshake
  a_request_held :
  assert property (@(posedge clk) disable iff (!armed) valid && !ready |=> (valid && $stable(
      vector
  )) || down);
  a_vector_in_range :
  assert property (@(posedge clk) disable iff (!armed) valid |-> vector < MSIX_VEC_W'(N_MSIX_VEC));

  // Nothing toward a side in its down state
  a_no_request_down :
  assert property (@(posedge clk) disable iff (!armed) down |-> !valid);
  a_no_pending_down :
  assert property (@(posedge clk) disable iff (!armed) down |=> pending == '0);
  a_no_raise_down :
  assert property (@(posedge clk) disable iff (!armed) down |-> side_raise == '0);

  // Pending flags and stamps
  a_raise_pends :
  assert property (@(posedge clk) disable iff (!armed) side_raise != '0 |=> (pending & $past(
      side_raise
  )) == $past(
      side_raise
  ));
  a_take_one :
  assert property (@(posedge clk) disable iff (!armed) $onehot0(side_take));
  a_take_pending_due :
  assert property (@(posedge clk) disable iff (!armed) (side_take & ~(pending & due)) == '0);
  a_lowest_first :
  assert property (@(posedge clk) disable iff (!armed)
      side_take != '0 |-> (pending & due & (side_take - 1'b1)) == '0);
  a_stamp_met_at_take :
  assert property (@(posedge clk) disable iff (!armed) side_take != '0 |-> $signed(
      sent - take_stamp
  ) >= 0);

  c_merge :
  cover property (@(posedge clk) disable iff (!armed) (side_raise & pending) != '0);
  c_held :
  cover property (@(posedge clk) disable iff (!armed) valid && !ready [* 8]);
  c_error_vector :
  cover property (@(posedge clk) disable iff (!armed)
      valid && ready && vector == MSIX_VEC_W'(MSIX_VEC_ERR));

endmodule

bind edy_doorbell edy_doorbell_chk #(
    .SIDE(0)
) u_edy_doorbell_chk_a (
    .clk               (clk),
    .rst_n             (rst_n),
    .err_db_down       (err_db_down),
    .db_ctl_msix_valid (db_ctl_msix_valid),
    .ctl_db_msix_ready (ctl_db_msix_ready),
    .db_ctl_msix_vector(db_ctl_msix_vector),
    .raise             (raise),
    .pending_q         (pending_q),
    .due_q             (due_q),
    .take              (take),
    .stamp_q           (stamp_q),
    .sent_q            (sent_q)
);

bind edy_doorbell edy_doorbell_chk #(
    .SIDE(1)
) u_edy_doorbell_chk_b (
    .clk               (clk),
    .rst_n             (rst_n),
    .err_db_down       (err_db_down),
    .db_ctl_msix_valid (db_ctl_msix_valid),
    .ctl_db_msix_ready (ctl_db_msix_ready),
    .db_ctl_msix_vector(db_ctl_msix_vector),
    .raise             (raise),
    .pending_q         (pending_q),
    .due_q             (due_q),
    .take              (take),
    .stamp_q           (stamp_q),
    .sent_q            (sent_q)
);
// verilator lint_on UNUSEDSIGNAL
