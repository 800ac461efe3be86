// Pipelined lowest-index pick over a wide request vector.
// The requests are cut into groups of GROUP bits, and each group's any flag and
// lowest index are registered, so a pick costs a narrow encoder over the groups in
// the next cycle. The index taken in a cycle is masked out of the summaries made in
// that cycle, so one pick per cycle is sustained, and a pick whose request has
// dropped meanwhile is withheld.
module edy_np_pick #(
    parameter  int unsigned N       = 256,
    parameter  int unsigned GROUP   = 16,
    localparam int unsigned INDEX_W = $clog2(N)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [      N-1:0] pick_request,
    input  logic               pick_take,
    output logic               pick_valid,
    output logic [INDEX_W-1:0] pick_index
);

  localparam int unsigned N_GROUP = N / GROUP;
  localparam int unsigned LOCAL_W = $clog2(GROUP);
  localparam int unsigned GROUP_SEL_W = INDEX_W - LOCAL_W;

  logic [    N_GROUP-1:0]              group_any_q;
  logic [    N_GROUP-1:0][LOCAL_W-1:0] group_first_q;
  logic [    N_GROUP-1:0]              group_any_next;
  logic [    N_GROUP-1:0][LOCAL_W-1:0] group_first_next;
  logic                                group_found;
  logic [GROUP_SEL_W-1:0]              group_sel;
  logic [    INDEX_W-1:0]              index_sel;

  if (N % GROUP != 0 || N_GROUP < 2) begin : g_size_check
    $error("edy_np_pick needs N a multiple of GROUP and at least two groups");
  end

  // Group select from the registered summaries
  always_comb begin
    group_found = 1'b0;
    group_sel   = '0;
    for (int g = N_GROUP - 1; g >= 0; g--) begin
      if (group_any_q[g]) begin
        group_found = 1'b1;
        group_sel   = GROUP_SEL_W'(g);
      end
    end
  end

  assign index_sel  = {group_sel, group_first_q[group_sel]};
  assign pick_valid = group_found && pick_request[index_sel];
  assign pick_index = index_sel;

  // Next summaries without the index taken now
  always_comb begin
    for (int g = 0; g < N_GROUP; g++) begin
      logic [GROUP-1:0] bits;
      bits = pick_request[g*GROUP+:GROUP];
      if (pick_take && group_sel == GROUP_SEL_W'(g)) begin
        bits[group_first_q[g]] = 1'b0;
      end
      group_any_next[g]   = |bits;
      group_first_next[g] = '0;
      for (int b = GROUP - 1; b >= 0; b--) begin
        if (bits[b]) begin
          group_first_next[g] = LOCAL_W'(b);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_any_q   <= '0;
      group_first_q <= '0;
    end else begin
      group_any_q   <= group_any_next;
      group_first_q <= group_first_next;
    end
  end

endmodule
