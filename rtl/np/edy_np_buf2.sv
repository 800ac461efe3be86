// Two-entry buffer whose ready is a flop. The incoming word is written into the entry
// that is free after this cycle's pop whether or not it is valid, so the sender's valid
// reaches only the valid flops and its data only the D pins.
module edy_np_buf2 #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             buf_clear,
    input  logic             buf_mark,
    input  logic             buf_push,
    input  logic [WIDTH-1:0] buf_wdata,
    output logic             buf_room,
    input  logic             buf_pop,
    output logic             buf_valid,
    output logic [WIDTH-1:0] buf_head,
    output logic             buf_head_marked
);

  logic [1:0][WIDTH-1:0] entry_q;
  logic [1:0]            valid_q;
  logic [1:0]            mark_q;
  logic [1:0]            kept;

  // Entries left after the pop, packed at entry 0
  assign kept = buf_pop ? {1'b0, valid_q[1]} : valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= '0;
      buf_room <= 1'b1;
    end else begin
      logic [1:0] valid;
      valid = buf_clear ? 2'b00 : kept;
      if (buf_push) begin
        valid = valid[0] ? 2'b11 : 2'b01;
      end
      valid_q  <= valid;
      buf_room <= !valid[1];
    end
  end

  // Marks move with their entries. A mark sets every entry held or pushed in its cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q <= '0;
    end else begin
      if (!kept[0]) begin
        mark_q[0] <= buf_mark;
      end else if (buf_pop) begin
        mark_q[0] <= mark_q[1] || buf_mark;
      end else begin
        mark_q[0] <= mark_q[0] || buf_mark;
      end
      if (kept == 2'b01) begin
        mark_q[1] <= buf_mark;
      end else begin
        mark_q[1] <= mark_q[1] || buf_mark;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!kept[0]) begin
      entry_q[0] <= buf_wdata;
    end else if (buf_pop) begin
      entry_q[0] <= entry_q[1];
    end
    if (kept == 2'b01) begin
      entry_q[1] <= buf_wdata;
    end
  end

  assign buf_valid = valid_q[0];
  assign buf_head  = entry_q[0];
  assign buf_head_marked = mark_q[0];

endmodule
