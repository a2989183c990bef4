module fbd_fetch_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       redirect,
    input logic       fetch_advance,
    input logic       loop_back,
    input logic       loop_pop,
    input logic [1:0] step_depth,
    input logic [1:0] redirect_depth
);

  logic       branch_exit;
  logic [1:0] levels_left;

  assign branch_exit = redirect && fetch_advance && redirect_depth < step_depth;
  assign levels_left = step_depth - redirect_depth;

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
  /* verilator lint_on UNUSEDSIGNAL */

  branch_exit_cg branch_exit_group = new();

endmodule

bind fbd_fetch fbd_fetch_cover u_fetch_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .redirect      (redirect),
    .fetch_advance (fetch_advance),
    .loop_back     (loop_back),
    .loop_pop      (u_loop_stack.inner_pop),
    .step_depth    (u_loop_stack.step_depth),
    .redirect_depth(u_loop_stack.redirect_depth)
);
