module fbd_vector_checker
  import fbd_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT,
    localparam int unsigned VREG_BITS = LANES * LANE_BITS,
    localparam int unsigned PRODUCT_BITS = LANE_BITS + COEF_BITS,
    localparam int unsigned SUM_BITS = PRODUCT_BITS + 3,
    localparam int unsigned ALU_CONTROL_BITS = $bits(vector_op_e) + 6 + VREG_INDEX_BITS,
    localparam int unsigned DOT_CONTROL_BITS = VREG_INDEX_BITS + $bits(
        dot_base_e
    ) + ACC_INDEX_BITS + 2 + BIAS_BITS + SHIFT_BITS + 2 * LANE_BITS,
    localparam int unsigned ACCUMULATE_CONTROL_BITS = VREG_INDEX_BITS + ACC_INDEX_BITS + 2 + SHIFT_BITS + 2 * LANE_BITS,
    localparam int unsigned ROUND_CONTROL_BITS = VREG_INDEX_BITS + 1 + SHIFT_BITS + 2 * LANE_BITS + 1
) (
    input logic clk,
    input logic rst_n,
    input logic scalar_core_stall,

    // register file writes
    input logic                       lsu_write,
    input logic [VREG_INDEX_BITS-1:0] lsu_waddr,
    input logic                       pixel_write,
    input logic [VREG_INDEX_BITS-1:0] pixel_waddr,
    input logic                       port_v_write,
    input logic [VREG_INDEX_BITS-1:0] port_v_waddr,
    input logic [      VREG_BITS-1:0] port_v_wdata,
    input logic                       alu_write_1,
    input logic                       dot_write_4,

    // trace
    input logic                       vector_trace_write,
    input logic [VREG_INDEX_BITS-1:0] vector_trace_waddr,
    input logic [      VREG_BITS-1:0] vector_trace_wdata,

    // stage contents
    input logic alu_valid_1,
    input logic dot_valid_1,
    input logic dot_valid_2,
    input logic dot_valid_3,
    input logic write_valid_4,
    input logic [DOT_TERMS_MAX*VREG_BITS-1:0] operand_1,
    input logic [DOT_TERMS_MAX*COEF_BITS-1:0] coefficient_1,
    input logic [ALU_CONTROL_BITS-1:0] alu_control_1,
    input logic [DOT_CONTROL_BITS-1:0] dot_control_1,
    input logic [LANES*DOT_TERMS_MAX*PRODUCT_BITS-1:0] product_2,
    input logic [DOT_CONTROL_BITS-1:0] dot_control_2,
    input logic [LANES*SUM_BITS-1:0] sum_3,
    input logic [LANES*ACC_BITS-1:0] base_value_3,
    input logic [ACCUMULATE_CONTROL_BITS-1:0] dot_control_3,
    input logic [LANES*ACC_BITS-1:0] total_4,
    input logic [ROUND_CONTROL_BITS-1:0] round_control_4,

    // accumulators
    input logic                                          accumulator_write_3,
    input logic [ACC_INDEX_BITS-1:0]                     accumulator_index_3,
    input logic [     ACC_COUNT-1:0][LANES*ACC_BITS-1:0] accumulator
);

  // The disable iff clauses sample the asynchronous reset on the clock, which
  // is intended in a checker.
  /* verilator lint_off SYNCASYNCNET */

  // idle stages hold their registers
  assert_stage_1_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !alu_valid_1 && !dot_valid_1 |-> $stable(
      operand_1
  ));

  assert_stage_1_alu_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !alu_valid_1 |-> $stable(alu_control_1));

  assert_stage_1_dot_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !dot_valid_1 |-> $stable(
      {coefficient_1, dot_control_1}
  ));

  assert_stage_2_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !dot_valid_2 |-> $stable(
      {product_2, dot_control_2}
  ));

  assert_stage_3_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !dot_valid_3 |-> $stable(
      {sum_3, base_value_3, dot_control_3}
  ));

  assert_stage_4_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !write_valid_4 |-> $stable(
      {total_4, round_control_4}
  ));

  // accumulators change only when written
  for (genvar a = 0; a < ACC_COUNT; a++) begin : gen_accumulator
    assert_accumulator_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(accumulator_write_3 && accumulator_index_3 == ACC_INDEX_BITS'(a)) |=> $stable(
        accumulator[a]
    ));
  end

  // a stall freezes the pipeline
  assert_stall_freezes :
  assert property (@(posedge clk) disable iff (!rst_n) scalar_core_stall |=> $stable(
      {
        alu_valid_1,
        dot_valid_1,
        dot_valid_2,
        dot_valid_3,
        write_valid_4,
        operand_1,
        coefficient_1,
        alu_control_1,
        dot_control_1,
        product_2,
        dot_control_2,
        sum_3,
        base_value_3,
        dot_control_3,
        total_4,
        round_control_4,
        accumulator
      }
  ));

  assert_no_write_in_stall :
  assert property (@(posedge clk) disable iff (!rst_n) scalar_core_stall |-> !port_v_write);

  // write ports, which the scalar scoreboard keeps apart
  assert_one_port_v_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(alu_write_1 && dot_write_4));

  assert_ports_l_v_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(lsu_write && port_v_write && lsu_waddr == port_v_waddr));

  assert_ports_l_p_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(lsu_write && pixel_write && lsu_waddr == pixel_waddr));

  assert_ports_v_p_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(port_v_write && pixel_write && port_v_waddr == pixel_waddr));

  // trace mirrors port V
  assert_trace_port_v :
  assert property (@(posedge clk) disable iff (!rst_n)
      vector_trace_write == port_v_write && (!port_v_write || (vector_trace_waddr == port_v_waddr
      && vector_trace_wdata == port_v_wdata)));

  // known controls
  assert_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {scalar_core_stall, lsu_write, pixel_write, port_v_write}
  ));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind fbd_vector fbd_vector_checker #(
    .LANES(LANES)
) u_vector_checker (
    .clk(clk),
    .rst_n(rst_n),
    .scalar_core_stall(scalar_core_stall),
    .lsu_write(scalar_vector_lsu_write),
    .lsu_waddr(scalar_vector_lsu_waddr),
    .pixel_write(pixel_vector_write),
    .pixel_waddr(pixel_vector_waddr),
    .port_v_write(port_v_write),
    .port_v_waddr(port_v_waddr),
    .port_v_wdata(port_v_wdata),
    .alu_write_1(alu_write_1),
    .dot_write_4(dot_write_4),
    .vector_trace_write(vector_trace_write),
    .vector_trace_waddr(vector_trace_waddr),
    .vector_trace_wdata(vector_trace_wdata),
    .alu_valid_1(alu_valid_1_q),
    .dot_valid_1(dot_valid_1_q),
    .dot_valid_2(dot_valid_2_q),
    .dot_valid_3(dot_valid_3_q),
    .write_valid_4(write_valid_4_q),
    .operand_1(operand_1_q),
    .coefficient_1(coefficient_1_q),
    .alu_control_1(alu_control_1_q),
    .dot_control_1(dot_control_1_q),
    .product_2(product_2_q),
    .dot_control_2(dot_control_2_q),
    .sum_3(sum_3_q),
    .base_value_3(base_value_3_q),
    .dot_control_3(dot_control_3_q),
    .total_4(total_4_q),
    .round_control_4(round_control_4_q),
    .accumulator_write_3(accumulator_write_3),
    .accumulator_index_3(dot_control_3_q.acc),
    .accumulator(accumulator_q)
);
