// Two-entry buffer whose entries count completion-timeout ticks while they wait, with a
// mark per entry that can be set in all entries at once
module edy_lock_buf
  import edy_pkg::*;
#(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             buf_age_tick,
    input  logic             buf_push,
    input  logic [WIDTH-1:0] buf_wdata,
    input  logic [AGE_W-1:0] buf_wage,
    input  logic             buf_wmark,
    input  logic             buf_mark_all,
    input  logic             buf_pop,
    output logic             buf_valid,
    output logic [WIDTH-1:0] buf_rdata,
    output logic [AGE_W-1:0] buf_rage,
    output logic             buf_rmark,
    output logic             buf_full,
    output logic             buf_empty
);

  logic [      1:0]            valid_q;
  logic [      1:0][WIDTH-1:0] data_q;
  logic [      1:0][AGE_W-1:0] age_q;
  logic [      1:0]            mark_q;
  logic [AGE_W-1:0]            wage_step;

  function automatic logic [AGE_W-1:0] age_step(input logic [AGE_W-1:0] age, input logic tick);
    return (tick && (age != AGE_EXPIRED)) ? age + 1'b1 : age;
  endfunction

  assign wage_step = age_step(buf_wage, buf_age_tick);

  // Entry 0 is the head and drives the outputs from its flops. A push lands
  // in the first entry that is free after the pop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q[0] <= (buf_pop ? valid_q[1] : valid_q[0]) || buf_push;
      valid_q[1] <= (buf_pop ? 1'b0 : valid_q[1]) ||
          (buf_push && (buf_pop ? valid_q[1] : valid_q[0]));
    end
  end

  // Marks follow the data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q <= '0;
    end else if (buf_mark_all) begin
      mark_q <= '1;
    end else begin
      if (buf_pop && valid_q[1]) begin
        mark_q[0] <= mark_q[1];
      end else if (buf_pop || !valid_q[0]) begin
        mark_q[0] <= buf_wmark;
      end
      if (buf_pop || !valid_q[1]) begin
        mark_q[1] <= buf_wmark;
      end
    end
  end

  // Every entry that is free after the pop takes the input, so the late push
  // only reaches the valid bits. The age travels with the data and is written
  // before any use, so neither is reset.
  always_ff @(posedge clk) begin
    if (buf_pop && valid_q[1]) begin
      data_q[0] <= data_q[1];
      age_q[0]  <= age_step(age_q[1], buf_age_tick);
    end else if (buf_pop || !valid_q[0]) begin
      data_q[0] <= buf_wdata;
      age_q[0]  <= wage_step;
    end else begin
      age_q[0] <= age_step(age_q[0], buf_age_tick);
    end
    if (buf_pop || !valid_q[1]) begin
      data_q[1] <= buf_wdata;
      age_q[1]  <= wage_step;
    end else begin
      age_q[1] <= age_step(age_q[1], buf_age_tick);
    end
  end

  assign buf_valid = valid_q[0];
  assign buf_rdata = data_q[0];
  assign buf_rage  = age_q[0];
  assign buf_rmark = mark_q[0];
  assign buf_full  = valid_q[1];
  assign buf_empty = !valid_q[0];

endmodule
