// Pipelined lowest-index pick over a wide request vector.
// The requests are cut into groups of GROUP bits, and each group's any flag and
// lowest index are registered, so a pick costs a narrow encoder over the groups in
// the next cycle. The index taken in a cycle is masked out of the summaries made in
// that cycle, so one pick per cycle is sustained, and a pick whose request has
// dropped meanwhile is withheld. Each group's summary is made both with and without
// its registered first bit, so the take only selects between them.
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
    output logic [INDEX_W-1:0] pick_index,
    output logic               pick_any
);

  localparam int unsigned N_GROUP = N / GROUP;
  localparam int unsigned LOCAL_W = $clog2(GROUP);
  localparam int unsigned GROUP_SEL_W = INDEX_W - LOCAL_W;

  logic [N_GROUP-1:0]              group_any_q;
  logic [N_GROUP-1:0][LOCAL_W-1:0] group_first_q;
  logic [N_GROUP-1:0]              group_any_next;
  logic [N_GROUP-1:0][LOCAL_W-1:0] group_first_next;
  logic [N_GROUP-1:0]              group_hot;
  logic [N_GROUP-1:0]              group_live;

  if (N % GROUP != 0 || N_GROUP < 2) begin : g_size_check
    $error("edy_np_pick needs N a multiple of GROUP and at least two groups");
  end

  // Lowest group with a request, one-hot, from the registered summaries
  always_comb begin
    logic below;
    below = 1'b0;
    for (int g = 0; g < N_GROUP; g++) begin
      group_hot[g] = group_any_q[g] && !below;
      below = below || group_any_q[g];
    end
  end

  // The registered first request of every group is checked in parallel
  always_comb begin
    for (int g = 0; g < N_GROUP; g++) begin
      group_live[g] = pick_request[g*GROUP+32'(group_first_q[g])];
    end
  end

  always_comb begin
    pick_index = '0;
    for (int g = 0; g < N_GROUP; g++) begin
      if (group_hot[g]) pick_index = pick_index | {GROUP_SEL_W'(g), group_first_q[g]};
    end
  end

  assign pick_valid = (group_hot & group_live) != '0;

  // Some request was registered, whether or not it is still live
  assign pick_any   = group_any_q != '0;

  // Next summaries without the index taken now
  always_comb begin
    for (int g = 0; g < N_GROUP; g++) begin
      logic [  GROUP-1:0] bits;
      logic [  GROUP-1:0] rest;
      logic               rest_any;
      logic [LOCAL_W-1:0] bits_first;
      logic [LOCAL_W-1:0] rest_first;
      bits = pick_request[g*GROUP+:GROUP];
      rest = bits;
      rest[group_first_q[g]] = 1'b0;
      rest_any = |rest;
      bits_first = '0;
      rest_first = '0;
      for (int b = GROUP - 1; b >= 0; b--) begin
        if (bits[b]) bits_first = LOCAL_W'(b);
        if (rest[b]) rest_first = LOCAL_W'(b);
      end
      if (pick_take && group_hot[g]) begin
        group_any_next[g]   = rest_any;
        group_first_next[g] = rest_first;
      end else begin
        group_any_next[g]   = |bits;
        group_first_next[g] = bits_first;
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
