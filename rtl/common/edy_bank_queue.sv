// Queue in four one-port RAM banks, entry p in bank p mod 4, taking up to
// N_WRITE entries and handing out up to N_READ entries per cycle. Every entry
// carries SIDE_W side bits in flops beside the banks. Writes always win a
// bank; reads prefetch published entries in order into a small flop output
// FIFO. Pushed entries stay invisible until published, and a discard
// drops every unpublished entry before this cycle's pushes. When the reader
// has caught up, entries published in the cycle they are pushed also go
// straight into the output FIFO and skip the RAM read. With LATE_POP the
// pops only enter a register and are applied in the next cycle, while the
// outputs already skip the entries they took.
module edy_bank_queue #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned N_WRITE = 2,
    parameter int unsigned N_READ = 1,
    parameter int unsigned OUT_DEPTH = 4,
    parameter int unsigned SIDE_W = 1,
    parameter bit LATE_POP = 1'b0,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           queue_discard,
    input  logic                           queue_discard_next,
    input  logic [N_WRITE-1:0]             queue_push,
    input  logic [N_WRITE-1:0][ WIDTH-1:0] queue_wdata,
    input  logic [N_WRITE-1:0][SIDE_W-1:0] queue_wside,
    input  logic [COUNT_W-1:0]             queue_publish,
    input  logic [ N_READ-1:0]             queue_pop,
    output logic [ N_READ-1:0]             queue_valid,
    output logic [ N_READ-1:0][ WIDTH-1:0] queue_rdata,
    output logic [ N_READ-1:0][SIDE_W-1:0] queue_rside,
    output logic [COUNT_W-1:0]             queue_count,
    output logic [  PTR_W-1:0]             queue_write_ptr,
    output logic [  PTR_W-1:0]             queue_head_ptr
);

  localparam int unsigned N_BANK = 4;
  localparam int unsigned BANK_DEPTH = DEPTH / N_BANK;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned N_FILL = (N_WRITE > N_READ) ? N_WRITE : N_READ;
  localparam int unsigned FILL_COUNT_W = $clog2(N_FILL + 1);
  localparam int unsigned N_PICK = 1 << FILL_COUNT_W;

  if (DEPTH % N_BANK != 0 || DEPTH < 2 * N_BANK) begin : g_depth_check
    $error("edy_bank_queue needs DEPTH a multiple of four and at least eight");
  end
  if (DEPTH % 16 != 0 || DEPTH < 32) begin : g_side_check
    $error("edy_bank_queue needs DEPTH a multiple of 16 and at least 32 for its side bits");
  end
  if (N_WRITE > N_BANK || N_READ > 2 ||
      OUT_DEPTH < 2 * N_READ + 1 || OUT_DEPTH < N_WRITE) begin : g_port_check
    $error("edy_bank_queue port counts do not fit its banks or output FIFO");
  end

  function automatic logic [PTR_W-1:0] ptr_add(input logic [PTR_W-1:0] ptr,
                                               input logic [COUNT_W-1:0] amount);
    logic [PTR_W:0] sum;
    sum = {1'b0, ptr} + (PTR_W + 1)'(amount);
    return (sum >= (PTR_W + 1)'(DEPTH)) ? PTR_W'(sum - (PTR_W + 1)'(DEPTH)) : PTR_W'(sum);
  endfunction

  function automatic logic [OUT_PTR_W-1:0] out_add(input logic [OUT_PTR_W-1:0] ptr,
                                                   input logic [OUT_COUNT_W-1:0] amount);
    logic [OUT_PTR_W:0] sum;
    sum = {1'b0, ptr} + (OUT_PTR_W + 1)'(amount);
    return (sum >= (OUT_PTR_W + 1)'(OUT_DEPTH)) ?
        OUT_PTR_W'(sum - (OUT_PTR_W + 1)'(OUT_DEPTH)) : OUT_PTR_W'(sum);
  endfunction

  logic [      PTR_W-1:0]                  write_ptr_q;
  logic [      PTR_W-1:0]                  publish_ptr_q;
  logic [      PTR_W-1:0]                  read_ptr_q;
  logic [      PTR_W-1:0]                  head_ptr_q;
  logic [    COUNT_W-1:0]                  count_stored_q;
  logic [    COUNT_W-1:0]                  count_q;
  logic [    COUNT_W-1:0]                  unpublished_q;
  logic [    COUNT_W-1:0]                  unread_q;

  logic [      PTR_W-1:0]                  write_base;
  logic [    COUNT_W-1:0]                  push_count;
  logic [    COUNT_W-1:0]                  discard_count;
  logic [    COUNT_W-1:0]                  pop_count;
  logic [    COUNT_W-1:0]                  pop_late_q;
  logic [    COUNT_W-1:0]                  pop_apply;
  logic [OUT_COUNT_W-1:0]                  pop_skip;
  logic [OUT_COUNT_W-1:0]                  pop_skip_flags;
  logic [    N_WRITE-1:0][      PTR_W-1:0] push_pos;
  logic [       N_READ:0][    COUNT_W-1:0] unread_after;
  logic [     N_PICK-1:0][      PTR_W-1:0] read_ptr_after;
  logic [            3:0][      PTR_W-1:0] head_ptr_after;
  logic [    COUNT_W-1:0]                  unread_next;
  logic [      PTR_W-1:0]                  read_ptr_next;
  logic [      PTR_W-1:0]                  write_ptr_next;

  logic                                    bypass;
  logic [    N_WRITE-1:0]                  bypass_lane;
  logic [     N_BANK-1:0]                  bank_write;
  logic [     N_BANK-1:0][BANK_ADDR_W-1:0] bank_write_addr;
  logic [     N_BANK-1:0][      WIDTH-1:0] bank_wdata;

  logic [     N_READ-1:0]                  out_room;
  logic [     N_READ-1:0]                  read_issue;
  logic                                    issue_chain;
  logic [     N_PICK-1:0][     N_READ-1:0] issue_by_pushes;
  logic [     N_READ-1:0][      PTR_W-1:0] read_pos;
  logic [     N_BANK-1:0]                  bank_read;
  logic [     N_BANK-1:0][BANK_ADDR_W-1:0] bank_read_addr;
  logic [     N_BANK-1:0][      WIDTH-1:0] bank_rdata;

  logic [     N_READ-1:0]                  inflight_q;
  logic [     N_READ-1:0][            1:0] inflight_bank_q;
  logic [OUT_COUNT_W-1:0]                  inflight_count;

  logic [      WIDTH-1:0]                  out_mem         [OUT_DEPTH];
  logic [     SIDE_W-1:0]                  out_side        [OUT_DEPTH];
  logic [  OUT_PTR_W-1:0]                  out_write_q;
  logic [  OUT_PTR_W-1:0]                  out_read_q;
  logic [OUT_COUNT_W-1:0]                  out_count_q;
  logic [     N_FILL-1:0]                  fill_lane;
  logic [     N_FILL-1:0][      WIDTH-1:0] fill_data;
  logic [     N_FILL-1:0][     SIDE_W-1:0] fill_side;
  logic [OUT_COUNT_W-1:0]                  fill_count;

  // Push positions. The write pointer register already holds the base after
  // a discard of this cycle, taken from the caller's next discard, so the
  // late discard stays off the bank selects and the wide write data steering.
  assign write_base = write_ptr_q;
  assign discard_count = queue_discard ? unpublished_q : '0;

  always_comb begin
    if (queue_discard_next) begin
      write_ptr_next = ptr_add(publish_ptr_q, queue_publish);
    end else begin
      write_ptr_next = ptr_add(write_base, push_count);
    end
  end

  always_comb begin
    push_count = '0;
    for (int i = 0; i < N_WRITE; i++) begin
      push_pos[i] = ptr_add(write_base, COUNT_W'(i));
      push_count += COUNT_W'(queue_push[i]);
    end
  end

  always_comb begin
    pop_count = '0;
    for (int j = 0; j < N_READ; j++) begin
      pop_count += COUNT_W'(queue_pop[j]);
    end
  end

  // Late pops. The stored output FIFO and counts still hold the entries
  // popped in the cycle before, and pop_skip steps over them. The valid and
  // side outputs step with a copy of their own, marked keep so that synthesis
  // does not join it with pop_late_q, because the data select loads that one
  // with every data bit.
  if (LATE_POP) begin : g_late_pop
    (* keep *)
    logic [OUT_COUNT_W-1:0] pop_flags_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pop_late_q  <= '0;
        pop_flags_q <= '0;
      end else begin
        pop_late_q  <= pop_count;
        pop_flags_q <= OUT_COUNT_W'(pop_count);
      end
    end
    assign pop_apply = pop_late_q;
    assign pop_skip = OUT_COUNT_W'(pop_late_q);
    assign pop_skip_flags = pop_flags_q;
  end else begin : g_pop
    assign pop_late_q = '0;
    assign pop_apply = pop_count;
    assign pop_skip = '0;
    assign pop_skip_flags = '0;
  end

  assign count_q = count_stored_q - COUNT_W'(pop_skip);

  // Bypass when nothing older waits anywhere
  assign inflight_count = OUT_COUNT_W'($countones(inflight_q));
  // Whether a publish of each size fits the output FIFO comes from the
  // registers, so the late publish only picks one
  logic [OUT_DEPTH:1] bypass_fits;
  logic               bypass_room;

  always_comb begin
    bypass_room = 1'b0;
    for (int p = 1; p <= OUT_DEPTH; p++) begin
      bypass_fits[p] = (OUT_COUNT_W + 1)'(out_count_q) + (OUT_COUNT_W + 1)'(p) <=
          (OUT_COUNT_W + 1)'(OUT_DEPTH) + (OUT_COUNT_W + 1)'(pop_skip);
      if (queue_publish == COUNT_W'(p)) bypass_room = bypass_fits[p];
    end
  end

  assign bypass = (unread_q == '0) && (unpublished_q == discard_count) &&
      (inflight_q == '0) && bypass_room;

  always_comb begin
    for (int i = 0; i < N_WRITE; i++) begin
      bypass_lane[i] = bypass && queue_push[i] && (COUNT_W'(i) < queue_publish);
    end
  end

  // The wide data steering takes the low write pointer bits from a register
  // of its own, which holds their complement so that synthesis does not
  // merge it into write_ptr_q, because it drives every data bit of the banks
  logic [1:0] write_lane_n_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_lane_n_q <= '1;
    end else begin
      write_lane_n_q <= ~write_ptr_next[1:0];
    end
  end

  // Bank writes, also for entries that take the bypass, to keep the bypass
  // decision off the RAM address path. Lane i goes to bank (base + i) mod 4,
  // so each bank's lane and address follow from the write pointer alone and
  // the late pushes only enable the writes.
  always_comb begin
    logic [BANK_ADDR_W-1:0] row_addr;
    logic [BANK_ADDR_W-1:0] row_addr_next;
    row_addr = BANK_ADDR_W'(write_base >> 2);
    row_addr_next = (row_addr == BANK_ADDR_W'(BANK_DEPTH - 1)) ? '0 : row_addr + 1'b1;
    bank_write = '0;
    bank_write_addr = '0;
    bank_wdata = '0;
    for (int b = 0; b < N_BANK; b++) begin
      for (int i = 0; i < N_WRITE; i++) begin
        if (2'(b) - write_base[1:0] == 2'(i)) bank_write[b] = queue_push[i];
        if (2'(b) + write_lane_n_q == 2'(i) - 2'd1) bank_wdata[b] = queue_wdata[i];
      end
      bank_write_addr[b] = (2'(b) < write_base[1:0]) ? row_addr_next : row_addr;
    end
  end

  // Read prefetch into free banks
  // Room for read j, worked out from the registers for every late pop count,
  // which then picks one
  always_comb begin
    out_room = '0;
    for (int k = 0; k <= N_READ; k++) begin
      for (int j = 0; j < N_READ; j++) begin
        if (pop_skip == OUT_COUNT_W'(k) &&
            (OUT_COUNT_W + 1)'(out_count_q) + (OUT_COUNT_W + 1)'(inflight_count) +
            (OUT_COUNT_W + 1)'(j) < (OUT_COUNT_W + 1)'(OUT_DEPTH + k)) begin
          out_room[j] = 1'b1;
        end
      end
    end
  end

  // Read issue for every count of this cycle's pushes, which fill lanes from
  // lane 0, so the late push count only picks one
  always_comb begin
    for (int j = 0; j < N_READ; j++) begin
      read_pos[j] = ptr_add(read_ptr_q, COUNT_W'(j));
    end
    for (int c = 0; c < N_PICK; c++) begin
      logic [N_BANK-1:0] bank_busy;
      bank_busy = '0;
      for (int i = 0; i < N_WRITE; i++) begin
        if (i < c) bank_busy[push_pos[i][1:0]] = 1'b1;
      end
      issue_chain = 1'b1;
      for (int j = 0; j < N_READ; j++) begin
        issue_by_pushes[c][j] = issue_chain && (COUNT_W'(j) < unread_q) &&
            out_room[j] && !bank_busy[read_pos[j][1:0]];
        issue_chain = issue_by_pushes[c][j];
      end
    end
  end

  assign read_issue = issue_by_pushes[FILL_COUNT_W'(push_count)];

  // Each bank's read lane and row follow from the read pointer alone, as on
  // the write side, so the late issue only enables the read
  always_comb begin
    logic [BANK_ADDR_W-1:0] row_addr;
    logic [BANK_ADDR_W-1:0] row_addr_next;
    row_addr = BANK_ADDR_W'(read_ptr_q >> 2);
    row_addr_next = (row_addr == BANK_ADDR_W'(BANK_DEPTH - 1)) ? '0 : row_addr + 1'b1;
    bank_read = '0;
    for (int b = 0; b < N_BANK; b++) begin
      for (int j = 0; j < N_READ; j++) begin
        if (2'(b) - read_ptr_q[1:0] == 2'(j)) bank_read[b] = read_issue[j];
      end
      bank_read_addr[b] = (2'(b) < read_ptr_q[1:0]) ? row_addr_next : row_addr;
    end
  end

  for (genvar b = 0; b < N_BANK; b++) begin : g_bank
    edy_ram_sp #(
        .WIDTH(WIDTH),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .clk(clk),
        .ram_en(bank_write[b] || bank_read[b]),
        .ram_we(bank_write[b]),
        .ram_addr(bank_write[b] ? bank_write_addr[b] : bank_read_addr[b]),
        .ram_wdata(bank_wdata[b]),
        .ram_rdata(bank_rdata[b])
    );
  end

  // Side bits, one flop array by queue position beside the banks. A push
  // writes them at once, by bank like the RAM: each bank's lane and row come
  // from the write pointer alone, and the push only enables the write. A read
  // takes them in the cycle it is issued, through the 16-entry group of the
  // read pointer and the group after it, and they travel with the read. No
  // read is issued for an entry in the cycle it is pushed, so a read never
  // meets a write.
  localparam int unsigned SIDE_GROUP_W = 4;
  localparam int unsigned SIDE_GROUP = 1 << SIDE_GROUP_W;
  localparam int unsigned N_SIDE_GROUP = DEPTH / SIDE_GROUP;

  logic [DEPTH-1:0][SIDE_W-1:0] side_mem;
  logic [N_READ-1:0][SIDE_W-1:0] side_read;
  logic [N_READ-1:0][SIDE_W-1:0] inflight_side_q;
  logic [N_BANK-1:0][SIDE_W-1:0] bank_wside;
  logic [N_BANK-1:0][BANK_DEPTH-1:0] bank_row_hot;

  always_comb begin
    logic [BANK_DEPTH-1:0] row_hot;
    row_hot = BANK_DEPTH'(1) << write_base[PTR_W-1:2];
    bank_wside = '0;
    for (int b = 0; b < N_BANK; b++) begin
      for (int i = 0; i < N_WRITE; i++) begin
        if (2'(b) - write_base[1:0] == 2'(i)) bank_wside[b] = queue_wside[i];
      end
      bank_row_hot[b] = (2'(b) < write_base[1:0]) ?
          {row_hot[BANK_DEPTH-2:0], row_hot[BANK_DEPTH-1]} : row_hot;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < DEPTH; p++) begin
      if (bank_write[p%N_BANK] && bank_row_hot[p%N_BANK][p/N_BANK]) begin
        side_mem[p] <= bank_wside[p%N_BANK];
      end
    end
  end

  always_comb begin
    logic [N_SIDE_GROUP-1:0]             group_hot;
    logic [N_SIDE_GROUP-1:0]             group_next_hot;
    logic [2*SIDE_GROUP-1:0][SIDE_W-1:0] window;
    group_hot = N_SIDE_GROUP'(1) << read_ptr_q[PTR_W-1:SIDE_GROUP_W];
    group_next_hot = {group_hot[N_SIDE_GROUP-2:0], group_hot[N_SIDE_GROUP-1]};
    window = '0;
    for (int g = 0; g < N_SIDE_GROUP; g++) begin
      for (int e = 0; e < SIDE_GROUP; e++) begin
        window[e] |= side_mem[g*SIDE_GROUP+e] & {SIDE_W{group_hot[g]}};
        window[SIDE_GROUP+e] |= side_mem[g*SIDE_GROUP+e] & {SIDE_W{group_next_hot[g]}};
      end
    end
    for (int j = 0; j < N_READ; j++) begin
      side_read[j] = window[(SIDE_GROUP_W+1)'(read_ptr_q[SIDE_GROUP_W-1:0])+(SIDE_GROUP_W+1)'(j)];
    end
  end

  always_ff @(posedge clk) begin
    inflight_side_q <= side_read;
  end

  // The fill data select has a flop of its own, because it drives every bit
  // of the fill lanes. It holds the complement of any read in flight, so
  // that synthesis does not merge it into inflight_q.
  logic read_idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_idle_q <= 1'b1;
    end else begin
      read_idle_q <= read_issue == '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
      inflight_bank_q <= '0;
    end else begin
      inflight_q <= read_issue;
      for (int j = 0; j < N_READ; j++) begin
        inflight_bank_q[j] <= read_pos[j][1:0];
      end
    end
  end

  // Output FIFO fill from returning reads or the bypass
  always_comb begin
    fill_lane = '0;
    if (inflight_q != '0) begin
      for (int j = 0; j < N_READ; j++) begin
        fill_lane[j] = inflight_q[j];
      end
    end else begin
      for (int i = 0; i < N_WRITE; i++) begin
        fill_lane[i] = bypass_lane[i];
      end
    end
  end

  always_comb begin
    fill_data = '0;
    fill_side = '0;
    for (int f = 0; f < N_FILL; f++) begin
      if (f < N_READ && !read_idle_q) begin
        fill_data[f] = bank_rdata[inflight_bank_q[f]];
        fill_side[f] = inflight_side_q[f];
      end else if (f < N_WRITE) begin
        fill_data[f] = queue_wdata[f];
        fill_side[f] = queue_wside[f];
      end
    end
  end

  assign fill_count = OUT_COUNT_W'($countones(fill_lane));

  always_ff @(posedge clk) begin
    for (int f = 0; f < N_FILL; f++) begin
      if (fill_lane[f]) begin
        out_mem[out_add(out_write_q, OUT_COUNT_W'(f))]  <= fill_data[f];
        out_side[out_add(out_write_q, OUT_COUNT_W'(f))] <= fill_side[f];
      end
    end
  end

  // Output FIFO pointer and count for every fill and pop count, so the late
  // publish and pop only pick one. The tables have a power-of-two number of
  // rows, so that every index is defined.
  localparam int unsigned N_FILL_ROW = 1 << OUT_COUNT_W;
  localparam int unsigned POP_W = $clog2(N_READ + 1);
  localparam int unsigned N_POP_ROW = 1 << POP_W;

  logic [N_FILL_ROW-1:0][OUT_PTR_W-1:0]                  out_write_after;
  logic [N_FILL_ROW-1:0][N_POP_ROW-1:0][OUT_COUNT_W-1:0] out_count_after;
  logic [     POP_W-1:0]                                 pop_pick;

  always_comb begin
    for (int f = 0; f < N_FILL_ROW; f++) begin
      out_write_after[f] = (f <= N_FILL) ? out_add(out_write_q, OUT_COUNT_W'(f)) : out_write_q;
      for (int p = 0; p < N_POP_ROW; p++) begin
        out_count_after[f][p] = out_count_q + OUT_COUNT_W'(f) - OUT_COUNT_W'(p);
      end
    end
  end

  assign pop_pick = POP_W'(pop_apply);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_write_q <= '0;
      out_read_q  <= '0;
      out_count_q <= '0;
    end else begin
      out_write_q <= out_write_after[fill_count];
      out_read_q  <= out_add(out_read_q, OUT_COUNT_W'(pop_apply));
      out_count_q <= out_count_after[fill_count][pop_pick];
    end
  end

  // Output entries as AND-OR muxes, because OUT_DEPTH need not be a power of
  // two. Every front position that a late pop can leave at the head is
  // selected from the registers, and the late pop count picks among them.
  localparam int unsigned N_FRONT = LATE_POP ? 2 * N_READ : N_READ;

  logic [N_FRONT-1:0]             front_valid;
  logic [N_FRONT-1:0][ WIDTH-1:0] front_data;
  logic [N_FRONT-1:0][SIDE_W-1:0] front_side;

  always_comb begin
    for (int o = 0; o < N_FRONT; o++) begin
      front_valid[o] = out_count_q > OUT_COUNT_W'(o);
      front_data[o]  = '0;
      front_side[o]  = '0;
      for (int e = 0; e < OUT_DEPTH; e++) begin
        front_data[o] |= out_mem[e] & {WIDTH{out_add(
            out_read_q, OUT_COUNT_W'(o)
        ) == OUT_PTR_W'(e)}};
        front_side[o] |= out_side[e] & {SIDE_W{out_add(
            out_read_q, OUT_COUNT_W'(o)
        ) == OUT_PTR_W'(e)}};
      end
    end
    for (int j = 0; j < N_READ; j++) begin
      queue_valid[j] = 1'b0;
      queue_rdata[j] = '0;
      queue_rside[j] = '0;
      for (int k = 0; k <= N_READ; k++) begin
        if (j + k < N_FRONT && pop_skip == OUT_COUNT_W'(k)) begin
          queue_rdata[j] = front_data[j+k];
        end
        if (j + k < N_FRONT && pop_skip_flags == OUT_COUNT_W'(k)) begin
          queue_valid[j] = front_valid[j+k];
          queue_rside[j] = front_side[j+k];
        end
      end
    end
  end

  // Queue pointers
  // The unread count and the read and head pointers are formed for every
  // number of reads issued or entries popped, so the late decisions only pick
  // one of them. A bypass publishes only entries pushed in this cycle, at most
  // N_FILL, so its read pointer is picked from the same set.
  always_comb begin
    for (int k = 0; k <= N_READ; k++) begin
      unread_after[k] = (unread_q - COUNT_W'(k)) + queue_publish;
    end
    for (int k = 0; k < N_PICK; k++) begin
      read_ptr_after[k] = ptr_add(read_ptr_q, COUNT_W'(k));
    end
    for (int k = 0; k < 4; k++) begin
      head_ptr_after[k] = (k <= N_READ) ? ptr_add(head_ptr_q, COUNT_W'(k)) : head_ptr_q;
    end
    if (bypass) begin
      unread_next   = unread_q;
      read_ptr_next = read_ptr_after[FILL_COUNT_W'(queue_publish)];
    end else begin
      unread_next   = unread_after[$countones(read_issue)];
      read_ptr_next = read_ptr_after[$countones(read_issue)];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      publish_ptr_q <= '0;
      read_ptr_q <= '0;
      head_ptr_q <= '0;
      count_stored_q <= '0;
      unpublished_q <= '0;
      unread_q <= '0;
    end else begin
      write_ptr_q <= write_ptr_next;
      publish_ptr_q <= ptr_add(publish_ptr_q, queue_publish);
      read_ptr_q <= read_ptr_next;
      head_ptr_q <= head_ptr_after[pop_count[1:0]];
      count_stored_q <= count_stored_q - discard_count + push_count - pop_apply;
      unpublished_q <= unpublished_q - discard_count + push_count - queue_publish;
      unread_q <= unread_next;
    end
  end

  assign queue_count = count_q;
  assign queue_write_ptr = write_base;
  assign queue_head_ptr = head_ptr_q;

endmodule
