module fbd_fetch_cover
  import fbd_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       redirect,
    input logic                       fetch_advance,
    input logic                       loop_back,
    input logic                       loop_pop,
    input logic [                1:0] step_depth,
    input logic [                1:0] redirect_depth,
    input logic                       push_request,
    input logic                       push_enable,
    input logic                       push_overflow,
    input logic [                1:0] push_level,
    input logic [LOOP_COUNT_BITS-1:0] push_count
);

  typedef enum logic [2:0] {
    PUSH_LEVEL_ONE,
    PUSH_LEVEL_TWO,
    PUSH_LEVEL_THREE,
    PUSH_OVERFLOW,
    PUSH_NEST
  } push_outcome_e;

  push_outcome_e       push_outcome;

  logic                branch_exit;
  logic          [1:0] levels_left;

  assign branch_exit = redirect && fetch_advance && redirect_depth < step_depth;
  assign levels_left = step_depth - redirect_depth;

  always_comb begin
    if (push_enable) begin
      push_outcome = push_outcome_e'(push_level);
    end else if (push_overflow) begin
      push_outcome = PUSH_OVERFLOW;
    end else begin
      push_outcome = PUSH_NEST;
    end
  end

  // loop exits on a taken branch, by the levels left and the loop end met in the same cycle
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup branch_exit_cg @(posedge clk iff (rst_n && branch_exit));
    levels_left_cp: coverpoint levels_left {
      bins one = {2'd1}; bins two = {2'd2}; bins three = {2'd3};
    }
    loop_end_cp: coverpoint {
      loop_back, loop_pop
    } {
      bins inside_body = {2'b00}; bins at_loop_back = {2'b10}; bins at_last_iteration = {2'b01};
    }
  endgroup

  // loop pushes by the level they take, the two faults, and a count of one
  covergroup loop_push_cg @(posedge clk iff (rst_n && fetch_advance && push_request));
    outcome_cp: coverpoint push_outcome {
      bins level_one = {PUSH_LEVEL_ONE};
      bins level_two = {PUSH_LEVEL_TWO};
      bins level_three = {PUSH_LEVEL_THREE};
      bins overflow = {PUSH_OVERFLOW};
      bins nest = {PUSH_NEST};
    }
    count_cp: coverpoint push_count {bins one = {1}; bins more = {[2 : $]};}
  endgroup
  /* verilator lint_on UNUSEDSIGNAL */

  branch_exit_cg branch_exit_group = new();
  loop_push_cg   loop_push = new();

endmodule

bind fbd_fetch fbd_fetch_cover u_fetch_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .redirect      (redirect),
    .fetch_advance (fetch_advance),
    .loop_back     (loop_back),
    .loop_pop      (u_loop_stack.inner_pop),
    .step_depth    (u_loop_stack.step_depth),
    .redirect_depth(u_loop_stack.redirect_depth),
    .push_request  (push_request),
    .push_enable   (u_loop_stack.push_enable),
    .push_overflow (u_loop_stack.overflow),
    .push_level    (u_loop_stack.push_level),
    .push_count    (scalar_fetch_loop_count_e)
);
