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
    input logic test_mode,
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
    input logic [ACC_COUNT-1:0][LANES*ACC_BITS-1:0] accumulator,

    // clock gate enables and the values loaded under them
    input logic [DOT_TERMS_MAX-1:0] operand_load,
    input logic [DOT_TERMS_MAX*VREG_BITS-1:0] operand_next,
    input logic dot_issue,
    input logic [DOT_TERMS_MAX*COEF_BITS-1:0] coefficient_next,
    input logic [DOT_CONTROL_BITS-1:0] dot_control_next,
    input logic alu_issue,
    input logic [ALU_CONTROL_BITS-1:0] alu_control_next,
    input logic load_2,
    input logic [LANES*DOT_TERMS_MAX*PRODUCT_BITS-1:0] product_next,
    input logic load_3,
    input logic [LANES*SUM_BITS-1:0] sum_next,
    input logic [LANES*ACC_BITS-1:0] base_value_next,
    input logic [ACCUMULATE_CONTROL_BITS-1:0] dot_control_3_next,
    input logic [ACC_COUNT-1:0] accumulator_load,
    input logic [LANES*ACC_BITS-1:0] total_next,
    input logic load_4,
    input logic [ROUND_CONTROL_BITS-1:0] round_control_next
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

  // gated groups hold without their enable and load with it
  for (genvar t = 0; t < DOT_TERMS_MAX; t++) begin : gen_operand
    assert_operand_stable :
    assert property (@(posedge clk) disable iff (!rst_n) !operand_load[t] |=> $stable(
        operand_1[t*VREG_BITS+:VREG_BITS]
    ));

    assert_operand_load :
    assert property (@(posedge clk) disable iff (!rst_n)
        operand_load[t] |=> operand_1[t*VREG_BITS+:VREG_BITS] === $past(
        operand_next[t*VREG_BITS+:VREG_BITS]
    ));
  end

  assert_dot_1_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !dot_issue |=> $stable(
      {coefficient_1, dot_control_1}
  ));

  assert_dot_1_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      dot_issue |=> {coefficient_1, dot_control_1} === $past(
      {coefficient_next, dot_control_next}
  ));

  assert_alu_1_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !alu_issue |=> $stable(alu_control_1));

  assert_alu_1_load :
  assert property (@(posedge clk) disable iff (!rst_n) alu_issue |=> alu_control_1 === $past(
      alu_control_next
  ));

  assert_product_2_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !load_2 |=> $stable(
      {product_2, dot_control_2}
  ));

  assert_product_2_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_2 |=> {product_2, dot_control_2} === $past(
      {product_next, dot_control_1}
  ));

  assert_sum_3_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !load_3 |=> $stable(
      {sum_3, base_value_3, dot_control_3}
  ));

  assert_sum_3_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_3 |=> {sum_3, base_value_3, dot_control_3} === $past(
      {sum_next, base_value_next, dot_control_3_next}
  ));

  for (genvar a = 0; a < ACC_COUNT; a++) begin : gen_accumulator
    assert_accumulator_stable :
    assert property (@(posedge clk) disable iff (!rst_n) !accumulator_load[a] |=> $stable(
        accumulator[a]
    ));

    assert_accumulator_load :
    assert property (@(posedge clk) disable iff (!rst_n)
        accumulator_load[a] |=> accumulator[a] === $past(
        total_next
    ));
  end

  assert_total_4_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !load_4 |=> $stable(
      {total_4, round_control_4}
  ));

  assert_total_4_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_4 |=> {total_4, round_control_4} === $past(
      {total_next, round_control_next}
  ));

  // register file write groups, inside the generate scopes of the register file
  for (genvar index = 0; index < VREG_COUNT; index++) begin : gen_register
    assert_register_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        !fbd_vector.u_vrf.gen_register[index].register_write |=> $stable(
        fbd_vector.u_vrf.gen_register[index].register_q
    ));

    assert_register_load :
    assert property (@(posedge clk) disable iff (!rst_n)
        fbd_vector.u_vrf.gen_register[index].register_write
        |=> fbd_vector.u_vrf.gen_register[index].register_q === $past(
        fbd_vector.u_vrf.gen_register[index].register_wdata
    ));
  end

  // gated clocks against the enables of the flops behind them, every gate open in test mode
  localparam int unsigned TermOuterLo = 0;
  localparam int unsigned TermVa = 1;
  localparam int unsigned TermVb = 2;
  localparam int unsigned TermVc = 3;
  localparam int unsigned TermOuterHi = 4;
  localparam int unsigned StageGates = 9;
  localparam int unsigned Gates = StageGates + ACC_COUNT + VREG_COUNT;

  logic [Gates-1:0] gate_clock;
  logic [Gates-1:0] gate_load;

  // the outer pair of operands shares one gate
  assign gate_clock[StageGates-1:0] = {
    fbd_vector.total_4_clk,
    fbd_vector.sum_3_clk,
    fbd_vector.product_2_clk,
    fbd_vector.alu_1_clk,
    fbd_vector.dot_1_clk,
    fbd_vector.operand_vc_clk,
    fbd_vector.operand_vb_clk,
    fbd_vector.operand_va_clk,
    fbd_vector.operand_outer_clk
  };
  assign gate_load[StageGates-1:0] = {
    load_4,
    load_3,
    load_2,
    alu_issue,
    dot_issue,
    operand_load[TermVc],
    operand_load[TermVb],
    operand_load[TermVa],
    operand_load[TermOuterLo] || operand_load[TermOuterHi]
  };

  for (genvar a = 0; a < ACC_COUNT; a++) begin : gen_accumulator_gate
    assign gate_clock[StageGates+a] = fbd_vector.gen_accumulator[a].value_clk;
    assign gate_load[StageGates+a]  = accumulator_load[a];
  end

  for (genvar index = 0; index < VREG_COUNT; index++) begin : gen_register_gate
    assign gate_clock[StageGates+ACC_COUNT+index] = fbd_vector.u_vrf.gen_register[index].register_clk;
    assign gate_load[StageGates+ACC_COUNT+index]  = fbd_vector.u_vrf.gen_register[index].register_write;
  end

  // The toggles are read through this vector, because the simulator took a wrong sampled value of a
  // generate-local flop in $changed and $stable.
  logic [Gates-1:0] gate_pulse;

  for (genvar gate = 0; gate < Gates; gate++) begin : gen_gate
    logic pulse_q;

    // The toggle has no reset, so that it changes only on a gated pulse.
    always_ff @(posedge gate_clock[gate]) begin
      pulse_q <= pulse_q !== 1'b1;
    end

    assign gate_pulse[gate] = pulse_q;

    assert_gate_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) gate_load[gate] || test_mode |=> $changed(
        gate_pulse[gate]
    ));

    assert_gate_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) !gate_load[gate] && !test_mode |=> $stable(
        gate_pulse[gate]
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
    .test_mode(test_mode),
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
    .accumulator(accumulator_q),
    .operand_load(operand_load_e),
    .operand_next(operand_e),
    .dot_issue(dot_issue_e),
    .coefficient_next(coefficient_e),
    .dot_control_next(dot_control_e),
    .alu_issue(alu_issue_e),
    .alu_control_next(alu_control_e),
    .load_2(load_2),
    .product_next(product_1),
    .load_3(load_3),
    .sum_next(sum_2),
    .base_value_next(base_value_2),
    .dot_control_3_next(accumulate_control_2),
    .accumulator_load(accumulator_load_3),
    .total_next(total_3),
    .load_4(load_4),
    .round_control_next(round_control_3)
);
