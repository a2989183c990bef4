module fbd_loop_stack
  import fbd_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         stack_clear,
    input  logic                         fetch_present,
    input  logic                         fetch_advance,
    input  logic   [          PC_BITS:0] fetch_pc,
    input  logic                         redirect,
    input  logic   [        PC_BITS-1:0] redirect_target,
    input  logic                         push_request,
    input  logic   [          PC_BITS:0] push_start,
    input  logic   [        PC_BITS-1:0] push_end,
    input  logic   [LOOP_COUNT_BITS-1:0] push_count,
    output logic                         loop_back,
    output logic   [        PC_BITS-1:0] loop_back_pc,
    output logic                         push_fault,
    output cause_e                       push_cause,
    output logic                         inner_valid,
    output logic   [        PC_BITS-1:0] inner_start,
    output logic   [        PC_BITS-1:0] inner_end,
    output logic                         inner_short
);

  localparam int unsigned DepthBits = $clog2(LOOP_LEVELS + 1);
  localparam int unsigned LevelBits = $clog2(LOOP_LEVELS);
  localparam int unsigned ViewLevels = 2 ** LevelBits;

  typedef struct packed {
    logic [PC_BITS-1:0] start_pc;
    logic [PC_BITS-1:0] end_pc;
    logic [LOOP_COUNT_BITS-1:0] count;
    logic short_body;
  } loop_entry_t;

  loop_entry_t                   entry_q         [LOOP_LEVELS];
  loop_entry_t                   entry_view      [ ViewLevels];
  logic        [  DepthBits-1:0] depth_q;

  logic        [  LevelBits-1:0] inner_level;
  loop_entry_t                   inner_entry;
  logic                          at_end;
  logic                          inner_pop;
  logic        [  DepthBits-1:0] step_depth;
  logic        [LOOP_LEVELS-1:0] contains_target;
  logic        [  DepthBits-1:0] redirect_depth;
  logic                          overflow;
  logic                          nest;
  logic        [    PC_BITS-1:0] enclosing_end;
  logic        [      PC_BITS:0] body_span;
  logic                          push_enable;
  logic        [  LevelBits-1:0] push_level;
  logic        [  DepthBits-1:0] depth_next;
  loop_entry_t                   new_entry;

  // innermost entry and end check
  // The view repeats the top level up to a power of two, so that the unused reads at depth 0 stay inside.
  for (genvar level = 0; level < ViewLevels; level++) begin : g_entry_view
    if (level < LOOP_LEVELS) begin : g_level
      assign entry_view[level] = entry_q[level];
    end else begin : g_spare
      assign entry_view[level] = entry_q[LOOP_LEVELS-1];
    end
  end

  assign inner_level = LevelBits'(depth_q - 1'b1);
  assign inner_entry = entry_view[inner_level];
  assign inner_valid = depth_q != '0;
  assign inner_start = inner_entry.start_pc;
  assign inner_end = inner_entry.end_pc;
  assign inner_short = inner_entry.short_body;

  assign at_end = fetch_present && inner_valid && (fetch_pc == {1'b0, inner_entry.end_pc});
  assign loop_back = at_end && (inner_entry.count > LOOP_COUNT_BITS'(1));
  assign loop_back_pc = inner_entry.start_pc;
  assign inner_pop = at_end && !loop_back;

  // stack after this cycle's fetch step
  assign step_depth = inner_pop ? depth_q - 1'b1 : depth_q;

  // branch pops, innermost outward until a body holds the target
  always_comb begin
    for (int level = 0; level < LOOP_LEVELS; level++) begin
      contains_target[level] = (redirect_target >= entry_q[level].start_pc) &&
          (redirect_target <= entry_q[level].end_pc);
    end
    redirect_depth = step_depth;
    for (int level = LOOP_LEVELS - 1; level >= 0; level--) begin
      if (redirect && (redirect_depth == DepthBits'(level + 1)) && !contains_target[level]) begin
        redirect_depth = DepthBits'(level);
      end
    end
  end

  // push checks against the stack after the fetch step
  //
  // The enclosing end is compared for both outcomes of the end check, which then only selects, to keep
  // the check off the push enable.
  logic [LevelBits-1:0] pop_level;
  logic [  PC_BITS-1:0] pop_enclosing_end;
  logic                 keep_nest;
  logic                 pop_nest;

  assign pop_level = LevelBits'(depth_q - 2'd2);
  assign enclosing_end = entry_view[inner_level].end_pc;
  assign pop_enclosing_end = entry_view[pop_level].end_pc;
  assign keep_nest = depth_q != '0 && push_end >= enclosing_end;
  assign pop_nest = depth_q > DepthBits'(1) && push_end >= pop_enclosing_end;
  assign body_span = {1'b0, push_end} - push_start;
  assign overflow = step_depth == DepthBits'(LOOP_LEVELS);
  assign nest = ({1'b0, push_end} < push_start) || (inner_pop ? pop_nest : keep_nest);
  assign push_fault = push_request && (overflow || nest);
  assign push_cause = overflow ? CAUSE_LOOP_OVERFLOW : CAUSE_LOOP_NEST;

  // A push and a redirect never come from one bundle, so a push goes on top of the stack after the
  // fetch step. This keeps the branch compare off the entry write.
  assign push_enable = fetch_advance && push_request && !push_fault;
  assign push_level = LevelBits'(step_depth);
  assign depth_next = push_enable ? step_depth + 1'b1 : redirect_depth;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      depth_q <= '0;
    end else if (stack_clear) begin
      depth_q <= '0;
    end else if (fetch_advance) begin
      depth_q <= depth_next;
    end
  end

  assign new_entry.start_pc = push_start[PC_BITS-1:0];
  assign new_entry.end_pc = push_end;
  assign new_entry.count = push_count;
  assign new_entry.short_body = body_span < (PC_BITS + 1)'(LOOP_BUFFER_DEPTH);

  for (genvar level = 0; level < LOOP_LEVELS; level++) begin : g_entry
    logic entry_push;
    logic entry_count_down;

    assign entry_push = !stack_clear && push_enable && (push_level == LevelBits'(level));
    assign entry_count_down = !stack_clear && fetch_advance && loop_back &&
        (inner_level == LevelBits'(level));

    always_ff @(posedge clk) begin
      if (entry_push) begin
        entry_q[level] <= new_entry;
      end else if (entry_count_down) begin
        entry_q[level].count <= entry_q[level].count - 1'b1;
      end
    end
  end

endmodule
