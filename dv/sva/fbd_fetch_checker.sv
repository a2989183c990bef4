module fbd_fetch_checker
  import fbd_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  scalar_fetch_start,
    input logic                  scalar_fetch_stop,
    input logic                  scalar_fetch_stall,
    input logic                  running,
    input logic    [PC_BITS-1:0] fetch_pc,
    input logic    [PC_BITS-1:0] fill_pc,
    input logic                  imem_ce,
    input logic                  imem_fetch_read,
    input logic                  buffer_read,
    input logic                  buffer_bypass,
    input logic                  buffer_entry_valid,
    input logic                  buffer_fill,
    input logic                  buffer_write,
    input logic                  f2_valid,
    input logic                  f2_fresh,
    input logic                  hold_load,
    input logic                  issue_load,
    input logic                  loop_back,
    input logic                  loop_pop,
    input logic                  loop_push,
    input logic                  redirect,
    input logic    [        1:0] loop_depth,
    input logic    [        1:0] redirect_depth,
    input logic                  loop_inner_valid,
    input logic    [        1:0] loop_inner_level,
    input logic                  loop_push_request,
    input logic    [        1:0] loop_step_depth,
    input logic    [        1:0] loop_enclosing_level,
    input logic    [        1:0] loop_push_level,
    input logic                  new_capture,
    input logic                  fetch_scalar_valid_e,
    input bundle_t               fetch_scalar_bundle_e,
    input logic                  fetch_scalar_range_fault_e,
    input logic                  host_fetch_imem_valid,
    input logic                  host_fetch_imem_write,
    input logic                  fetch_host_imem_rvalid
);

  localparam int unsigned IndexBits = $clog2(LOOP_BUFFER_DEPTH);

  logic                         launch;
  logic                         pipeline_flush;
  logic [LOOP_BUFFER_DEPTH-1:0] shadow_valid_q;
  logic [          PC_BITS-1:0] shadow_pc_q    [LOOP_BUFFER_DEPTH];
  logic [        IndexBits-1:0] fetch_index;
  logic [        IndexBits-1:0] fill_index;

  assign launch = imem_fetch_read || buffer_read;
  assign pipeline_flush = scalar_fetch_start || scalar_fetch_stop;
  assign fetch_index = fetch_pc[IndexBits-1:0];
  assign fill_index = fill_pc[IndexBits-1:0];

  // Track which address each buffer entry was filled from. The instruction memory only
  // changes while fetch is stopped, so the record is dropped at every start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_q <= '0;
    end else if (scalar_fetch_start) begin
      shadow_valid_q <= '0;
    end else if (buffer_write) begin
      shadow_valid_q[fill_index] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (buffer_write) begin
      shadow_pc_q[fill_index] <= fill_pc;
    end
  end

  // loop buffer reads
  assert_buffer_entry_valid :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_read |-> buffer_entry_valid);

  assert_buffer_entry_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_read |-> shadow_valid_q[fetch_index] &&
      shadow_pc_q[fetch_index] == fetch_pc);

  assert_buffer_fill_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_fill |=> buffer_write);

  assert_imem_off_for_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) (buffer_read || buffer_bypass) |-> !imem_ce);

  // macro reads and stalls
  assert_no_read_in_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
      scalar_fetch_stall |-> !launch && !buffer_bypass);

  assert_launch_captured :
  assert property (@(posedge clk) disable iff (!rst_n)
      launch |=> (issue_load || hold_load || pipeline_flush));

  assert_stalled_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      launch ##1 scalar_fetch_stall && !pipeline_flush |-> hold_load);

  assert_bypass_held :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_bypass |-> f2_fresh && hold_load);

  // loop stack levels
  assert_inner_level_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_inner_valid |-> loop_inner_level < 2'(LOOP_LEVELS));

  assert_enclosing_level_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_push_request && loop_step_depth != '0 |-> loop_enclosing_level < 2'(LOOP_LEVELS));

  // A push at level 3 would write no entry and wrap the depth to 0.
  assert_push_level_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) loop_push |-> loop_push_level < 2'(LOOP_LEVELS));

  // The loop stack writes a push on top of the stack after the fetch step and ignores the
  // branch pops, which is only right while no bundle pushes and redirects at once.
  assert_push_without_redirect :
  assert property (@(posedge clk) disable iff (!rst_n) loop_push_request |-> !redirect);

  // pipeline state
  assert_stopped_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      !running |-> !f2_valid && !fetch_scalar_valid_e);

  assert_range_bundle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_scalar_range_fault_e |-> fetch_scalar_bundle_e == '0);

  // host access
  assert_no_host_while_fetching :
  assert property (@(posedge clk) disable iff (!rst_n) host_fetch_imem_valid |-> !running);

  assert_host_read_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_fetch_imem_valid && !host_fetch_imem_write |=> fetch_host_imem_rvalid);

  assert_host_read_only :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_host_imem_rvalid |-> $past(
      host_fetch_imem_valid && !host_fetch_imem_write
  ));

  // corner cases reached
  cover_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) buffer_bypass);

  cover_hold_for_stall :
  cover property (@(posedge clk) disable iff (!rst_n) hold_load && scalar_fetch_stall);

  cover_stall_after_buffer_read :
  cover property (@(posedge clk) disable iff (!rst_n) buffer_read ##1 scalar_fetch_stall);

  cover_branch_with_loop_back :
  cover property (@(posedge clk) disable iff (!rst_n) redirect && loop_back && !scalar_fetch_stall);

  cover_branch_with_loop_pop :
  cover property (@(posedge clk) disable iff (!rst_n) redirect && loop_pop && !scalar_fetch_stall);

  cover_branch_pops_two :
  cover property (@(posedge clk) disable iff (!rst_n)
      redirect && !scalar_fetch_stall && loop_depth >= redirect_depth + 2'd2);

  cover_push_with_pop :
  cover property (@(posedge clk) disable iff (!rst_n) loop_push && loop_pop);

  cover_push_third_level :
  cover property (@(posedge clk) disable iff (!rst_n) loop_push && loop_depth == 2'd2 && !loop_pop);

  cover_capture_over_fill :
  cover property (@(posedge clk) disable iff (!rst_n) new_capture && buffer_write);

endmodule

bind fbd_fetch fbd_fetch_checker u_fetch_checker (
    .clk(clk),
    .rst_n(rst_n),
    .scalar_fetch_start(scalar_fetch_start),
    .scalar_fetch_stop(scalar_fetch_stop),
    .scalar_fetch_stall(scalar_fetch_stall),
    .running(running_q),
    .fetch_pc(fetch_pc_q[PC_BITS-1:0]),
    .fill_pc(f2_pc_q[PC_BITS-1:0]),
    .imem_ce(imem_ce),
    .imem_fetch_read(imem_fetch_read),
    .buffer_read(buffer_read),
    .buffer_bypass(buffer_bypass),
    .buffer_entry_valid(u_loop_buffer.entry_valid),
    .buffer_fill(u_loop_buffer.buffer_fill),
    .buffer_write(u_loop_buffer.fill_pending_q),
    .f2_valid(f2_valid_q),
    .f2_fresh(f2_fresh_q),
    .hold_load(hold_load),
    .issue_load(issue_load),
    .loop_back(loop_back),
    .loop_pop(u_loop_stack.inner_pop && fetch_advance),
    .loop_push(u_loop_stack.push_enable),
    .redirect(redirect),
    .loop_depth(u_loop_stack.depth_q),
    .redirect_depth(u_loop_stack.redirect_depth),
    .loop_inner_valid(u_loop_stack.inner_valid),
    .loop_inner_level(u_loop_stack.inner_level),
    .loop_push_request(u_loop_stack.push_request),
    .loop_step_depth(u_loop_stack.step_depth),
    .loop_enclosing_level      (u_loop_stack.inner_pop ? u_loop_stack.pop_level : u_loop_stack.inner_level),
    .loop_push_level(u_loop_stack.push_level),
    .new_capture(u_loop_buffer.new_capture),
    .fetch_scalar_valid_e(fetch_scalar_valid_e),
    .fetch_scalar_bundle_e(fetch_scalar_bundle_e),
    .fetch_scalar_range_fault_e(fetch_scalar_range_fault_e),
    .host_fetch_imem_valid(host_fetch_imem_valid),
    .host_fetch_imem_write(host_fetch_imem_write),
    .fetch_host_imem_rvalid(fetch_host_imem_rvalid)
);
