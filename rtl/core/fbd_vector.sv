module fbd_vector
  import fbd_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT,
    parameter int unsigned WIN_ROWS = WIN_ROWS_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic test_mode,

    input logic scalar_core_stall,

    input logic                          scalar_vector_issue_e,
    input vector_instr_t                 scalar_vector_instr_e,
    input logic          [LANE_BITS-1:0] scalar_vector_bcast_e,

    input  logic [VREG_INDEX_BITS-1:0] scalar_vector_lsu_raddr_e,
    output logic [LANES*LANE_BITS-1:0] vector_lsu_rdata_e,

    input logic                       scalar_vector_lsu_write,
    input logic [VREG_INDEX_BITS-1:0] scalar_vector_lsu_waddr,
    input logic [LANES*LANE_BITS-1:0] scalar_vector_lsu_wdata,

    input logic                       pixel_vector_write,
    input logic [VREG_INDEX_BITS-1:0] pixel_vector_waddr,
    input logic [LANES*LANE_BITS-1:0] pixel_vector_wdata,

    input  logic [VREG_INDEX_BITS-1:0] pixel_vector_raddr_a,
    input  logic [VREG_INDEX_BITS-1:0] pixel_vector_raddr_b,
    output logic [LANES*LANE_BITS-1:0] vector_pixel_rdata_a,
    output logic [LANES*LANE_BITS-1:0] vector_pixel_rdata_b,

    input logic [WIN_ROWS*(LANES+WIN_ROWS-1)*LANE_BITS-1:0] window_vector_cells,
    input logic [COEF_SETS*$bits(coef_set_t)-1:0] host_vector_coef,

    output logic                       vector_trace_write,
    output logic [VREG_INDEX_BITS-1:0] vector_trace_waddr,
    output logic [LANES*LANE_BITS-1:0] vector_trace_wdata
);

  localparam int unsigned VREG_BITS = LANES * LANE_BITS;
  localparam int unsigned PRODUCT_BITS = LANE_BITS + COEF_BITS;
  localparam int unsigned SUM_BITS = PRODUCT_BITS + 3;
  localparam int unsigned COEF_SET_BITS = $bits(coef_set_t);

  localparam int unsigned READ_VA = 0;
  localparam int unsigned READ_VB = 1;
  localparam int unsigned READ_VC = 2;
  localparam int unsigned READ_PIXEL_A = 3;
  localparam int unsigned READ_PIXEL_B = 4;
  localparam int unsigned READ_LSU = 5;
  localparam int unsigned READ_PORTS = 6;

  localparam int unsigned WRITE_L = 0;
  localparam int unsigned WRITE_V = 1;
  localparam int unsigned WRITE_P = 2;
  localparam int unsigned WRITE_PORTS = 3;

  // term positions: three-term products use the middle three
  localparam int unsigned TERM_OUTER_LO = 0;
  localparam int unsigned TERM_VA = 1;
  localparam int unsigned TERM_VB = 2;
  localparam int unsigned TERM_VC = 3;
  localparam int unsigned TERM_OUTER_HI = 4;

  typedef logic [LANES-1:0][LANE_BITS-1:0] vector_t;

  typedef struct packed {
    vector_op_e op;
    logic [5:0] amount;
    logic [VREG_INDEX_BITS-1:0] vd;
  } alu_control_t;

  typedef struct packed {
    logic [VREG_INDEX_BITS-1:0] vd;
    dot_base_e base;
    logic [ACC_INDEX_BITS-1:0] acc;
    logic acc_write;
    logic write_back;
    logic [BIAS_BITS-1:0] bias;
    logic [SHIFT_BITS-1:0] shift;
    logic [LANE_BITS-1:0] sat_lo;
    logic [LANE_BITS-1:0] sat_hi;
  } dot_control_t;

  // base and bias are used up in +2
  typedef struct packed {
    logic [VREG_INDEX_BITS-1:0] vd;
    logic [ACC_INDEX_BITS-1:0] acc;
    logic acc_write;
    logic write_back;
    logic [SHIFT_BITS-1:0] shift;
    logic [LANE_BITS-1:0] sat_lo;
    logic [LANE_BITS-1:0] sat_hi;
  } accumulate_control_t;

  typedef struct packed {
    logic [VREG_INDEX_BITS-1:0] vd;
    logic shift_zero;
    logic [SHIFT_BITS-1:0] shift_less_one;
    logic [LANE_BITS-1:0] sat_lo;
    logic [LANE_BITS-1:0] sat_hi;
    logic sat_crossed;
  } round_control_t;

  logic advance;

  assign advance = !scalar_core_stall;

  // decode
  vector_instr_t instr_e;
  dot_fields_t dot_fields_e;
  logic window_dot_e;
  logic register_dot_e;
  logic dot_e;
  logic alu_e;
  logic uses_vb_e;
  logic uses_vc_e;
  logic dot_issue_e;
  logic alu_issue_e;

  logic unused_reserved_e;

  assign instr_e = scalar_vector_instr_e;
  assign dot_fields_e = dot_fields_t'(instr_e.fields);
  assign unused_reserved_e = ^dot_fields_e.reserved;

  assign window_dot_e = (instr_e.op == VOP_DOTH) || (instr_e.op == VOP_DOTV);
  assign register_dot_e = (instr_e.op == VOP_DOTR);

  // a dot product that writes nothing is dropped here
  assign dot_e = (window_dot_e || register_dot_e) && (dot_fields_e.acc_write || dot_fields_e.write_back);
  assign alu_e = (instr_e.op >= VOP_VADD) && (instr_e.op <= VOP_VSUBS);

  always_comb begin
    unique case (instr_e.op)
      VOP_VADD, VOP_VSUB, VOP_VMIN, VOP_VMAX, VOP_VAND, VOP_VOR, VOP_VXOR, VOP_VSEL, VOP_VSLIDE,
      VOP_VADDS, VOP_VSUBS:
      uses_vb_e = 1'b1;
      default: uses_vb_e = 1'b0;
    endcase
  end

  assign uses_vc_e   = (instr_e.op == VOP_VSEL);

  assign dot_issue_e = scalar_vector_issue_e && advance && dot_e;
  assign alu_issue_e = scalar_vector_issue_e && advance && alu_e;

  // register file
  logic [READ_PORTS-1:0][VREG_INDEX_BITS-1:0] vrf_read_address;
  logic [READ_PORTS-1:0][VREG_BITS-1:0] vrf_read_data;
  logic [WRITE_PORTS-1:0] vrf_write_enable;
  logic [WRITE_PORTS-1:0][VREG_INDEX_BITS-1:0] vrf_write_address;
  logic [WRITE_PORTS-1:0][VREG_BITS-1:0] vrf_write_data;
  logic port_v_write;
  logic [VREG_INDEX_BITS-1:0] port_v_waddr;
  vector_t port_v_wdata;

  assign vrf_read_address[READ_VA] = instr_e.va;
  assign vrf_read_address[READ_VB] = instr_e.vb;
  assign vrf_read_address[READ_VC] = instr_e.vc;
  assign vrf_read_address[READ_PIXEL_A] = pixel_vector_raddr_a;
  assign vrf_read_address[READ_PIXEL_B] = pixel_vector_raddr_b;
  assign vrf_read_address[READ_LSU] = scalar_vector_lsu_raddr_e;

  assign vrf_write_enable[WRITE_L] = scalar_vector_lsu_write;
  assign vrf_write_address[WRITE_L] = scalar_vector_lsu_waddr;
  assign vrf_write_data[WRITE_L] = scalar_vector_lsu_wdata;
  assign vrf_write_enable[WRITE_V] = port_v_write;
  assign vrf_write_address[WRITE_V] = port_v_waddr;
  assign vrf_write_data[WRITE_V] = port_v_wdata;
  assign vrf_write_enable[WRITE_P] = pixel_vector_write;
  assign vrf_write_address[WRITE_P] = pixel_vector_waddr;
  assign vrf_write_data[WRITE_P] = pixel_vector_wdata;

  fbd_vrf #(
      .LANES(LANES),
      .READ_PORTS(READ_PORTS),
      .WRITE_PORTS(WRITE_PORTS)
  ) u_vrf (
      .clk(clk),
      .test_mode(test_mode),
      .read_address(vrf_read_address),
      .read_data(vrf_read_data),
      .write_enable(vrf_write_enable),
      .write_address(vrf_write_address),
      .write_data(vrf_write_data)
  );

  assign vector_lsu_rdata_e   = vrf_read_data[READ_LSU];
  assign vector_pixel_rdata_a = vrf_read_data[READ_PIXEL_A];
  assign vector_pixel_rdata_b = vrf_read_data[READ_PIXEL_B];

  // window terms
  logic [DOT_TERMS_MAX-1:0][LANES-1:0][LANE_BITS-1:0] window_operand_e;

  fbd_dot_operands #(
      .LANES(LANES),
      .WIN_ROWS(WIN_ROWS)
  ) u_dot_operands (
      .window_cells(window_vector_cells),
      .vertical(instr_e.op == VOP_DOTV),
      .row(dot_fields_e.row),
      .column(dot_fields_e.column),
      .operands(window_operand_e)
  );

  // operand select
  vector_t [DOT_TERMS_MAX-1:0] operand_e;
  logic [DOT_TERMS_MAX-1:0] operand_load_e;
  vector_t first_operand_e;

  always_comb begin
    unique case (instr_e.op)
      VOP_VBCAST: first_operand_e = {LANES{scalar_vector_bcast_e}};
      VOP_VBCASTI: first_operand_e = {LANES{instr_e.fields[LANE_BITS-1:0]}};
      default: first_operand_e = vrf_read_data[READ_VA];
    endcase
  end

  always_comb begin
    if (window_dot_e) begin
      operand_e = window_operand_e;
    end else begin
      operand_e = '0;
      operand_e[TERM_VA] = first_operand_e;
      operand_e[TERM_VB] = vrf_read_data[READ_VB];
      operand_e[TERM_VC] = vrf_read_data[READ_VC];
    end
  end

  assign operand_load_e[TERM_OUTER_LO] = dot_issue_e && window_dot_e && dot_fields_e.terms5;
  assign operand_load_e[TERM_VA] = dot_issue_e || alu_issue_e;
  assign operand_load_e[TERM_VB] = dot_issue_e || (alu_issue_e && uses_vb_e);
  assign operand_load_e[TERM_VC] = dot_issue_e || (alu_issue_e && uses_vc_e);
  assign operand_load_e[TERM_OUTER_HI] = operand_load_e[TERM_OUTER_LO];

  // coefficient set, read in the issue cycle
  coef_set_t coef_set[COEF_SETS];
  coef_set_t coef_set_e;
  logic [DOT_TERMS_MAX-1:0][COEF_BITS-1:0] coefficient_e;
  dot_control_t dot_control_e;
  alu_control_t alu_control_e;

  for (genvar s = 0; s < COEF_SETS; s++) begin : gen_coef_set
    assign coef_set[s] = coef_set_t'(host_vector_coef[s*COEF_SET_BITS+:COEF_SET_BITS]);
  end

  assign coef_set_e = coef_set[dot_fields_e.set];

  // Three-term products zero the outer coefficients, so the outer operand
  // registers can keep stale values without affecting the sum.
  always_comb begin
    if (dot_fields_e.terms5 && window_dot_e) begin
      coefficient_e = {coef_set_e.c4, coef_set_e.c3, coef_set_e.c2, coef_set_e.c1, coef_set_e.c0};
    end else begin
      coefficient_e = {COEF_BITS'(0), coef_set_e.c2, coef_set_e.c1, coef_set_e.c0, COEF_BITS'(0)};
    end
  end

  always_comb begin
    dot_control_e.vd = instr_e.vd;
    dot_control_e.base = dot_fields_e.base;
    dot_control_e.acc = dot_fields_e.acc;
    dot_control_e.acc_write = dot_fields_e.acc_write;
    dot_control_e.write_back = dot_fields_e.write_back;
    dot_control_e.bias = coef_set_e.bias;
    dot_control_e.shift = coef_set_e.shift;
    dot_control_e.sat_lo = coef_set_e.sat_lo;
    dot_control_e.sat_hi = coef_set_e.sat_hi;
  end

  always_comb begin
    alu_control_e.op = instr_e.op;
    alu_control_e.amount = instr_e.fields[5:0];
    alu_control_e.vd = instr_e.vd;
  end

  // stage valid bits
  logic alu_valid_1_q;
  logic dot_valid_1_q;
  logic dot_valid_2_q;
  logic dot_valid_3_q;
  logic write_valid_4_q;
  dot_control_t dot_control_1_q;
  dot_control_t dot_control_2_q;
  accumulate_control_t dot_control_3_q;
  logic load_2;
  logic load_3;
  logic load_4;
  logic accumulator_write_3;

  assign load_2 = dot_valid_1_q && advance;
  assign load_3 = dot_valid_2_q && advance;
  assign load_4 = dot_valid_3_q && dot_control_3_q.write_back && advance;
  assign accumulator_write_3 = dot_valid_3_q && dot_control_3_q.acc_write && advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alu_valid_1_q   <= 1'b0;
      dot_valid_1_q   <= 1'b0;
      dot_valid_2_q   <= 1'b0;
      dot_valid_3_q   <= 1'b0;
      write_valid_4_q <= 1'b0;
    end else if (advance) begin
      alu_valid_1_q   <= alu_issue_e;
      dot_valid_1_q   <= dot_issue_e;
      dot_valid_2_q   <= dot_valid_1_q;
      dot_valid_3_q   <= dot_valid_2_q;
      write_valid_4_q <= dot_valid_3_q && dot_control_3_q.write_back;
    end
  end

  // stage +1: operands and controls
  vector_t [DOT_TERMS_MAX-1:0] operand_1_q;
  logic [DOT_TERMS_MAX-1:0][COEF_BITS-1:0] coefficient_1_q;
  alu_control_t alu_control_1_q;
  logic operand_outer_clk;
  logic operand_va_clk;
  logic operand_vb_clk;
  logic operand_vc_clk;
  logic [DOT_TERMS_MAX-1:0] operand_clk;
  logic dot_1_clk;
  logic alu_1_clk;

  fbd_clock_gate u_clock_gate_operand_outer (
      .clk(clk),
      .enable(operand_load_e[TERM_OUTER_LO]),
      .test_enable(test_mode),
      .gated_clk(operand_outer_clk)
  );

  fbd_clock_gate u_clock_gate_operand_va (
      .clk(clk),
      .enable(operand_load_e[TERM_VA]),
      .test_enable(test_mode),
      .gated_clk(operand_va_clk)
  );

  fbd_clock_gate u_clock_gate_operand_vb (
      .clk(clk),
      .enable(operand_load_e[TERM_VB]),
      .test_enable(test_mode),
      .gated_clk(operand_vb_clk)
  );

  fbd_clock_gate u_clock_gate_operand_vc (
      .clk(clk),
      .enable(operand_load_e[TERM_VC]),
      .test_enable(test_mode),
      .gated_clk(operand_vc_clk)
  );

  // the outer pair shares one clock
  assign operand_clk[TERM_OUTER_LO] = operand_outer_clk;
  assign operand_clk[TERM_VA] = operand_va_clk;
  assign operand_clk[TERM_VB] = operand_vb_clk;
  assign operand_clk[TERM_VC] = operand_vc_clk;
  assign operand_clk[TERM_OUTER_HI] = operand_outer_clk;

  for (genvar t = 0; t < DOT_TERMS_MAX; t++) begin : gen_operand
    vector_t term_q;

    always_ff @(posedge operand_clk[t]) begin
      if (operand_load_e[t]) begin
        term_q <= operand_e[t];
      end
    end

    assign operand_1_q[t] = term_q;
  end

  fbd_clock_gate u_clock_gate_dot_1 (
      .clk(clk),
      .enable(dot_issue_e),
      .test_enable(test_mode),
      .gated_clk(dot_1_clk)
  );

  always_ff @(posedge dot_1_clk) begin
    if (dot_issue_e) begin
      coefficient_1_q <= coefficient_e;
      dot_control_1_q <= dot_control_e;
    end
  end

  fbd_clock_gate u_clock_gate_alu_1 (
      .clk(clk),
      .enable(alu_issue_e),
      .test_enable(test_mode),
      .gated_clk(alu_1_clk)
  );

  always_ff @(posedge alu_1_clk) begin
    if (alu_issue_e) begin
      alu_control_1_q <= alu_control_e;
    end
  end

  // vector alu
  vector_t alu_result_1;

  fbd_valu #(
      .LANES(LANES)
  ) u_valu (
      .op(alu_control_1_q.op),
      .amount(alu_control_1_q.amount),
      .operand_a(operand_1_q[TERM_VA]),
      .operand_b(operand_1_q[TERM_VB]),
      .operand_c(operand_1_q[TERM_VC]),
      .result(alu_result_1)
  );

  // lanes
  logic [LANES-1:0][DOT_TERMS_MAX-1:0][PRODUCT_BITS-1:0] product_1;
  logic [LANES-1:0][DOT_TERMS_MAX-1:0][PRODUCT_BITS-1:0] product_2_q;
  logic [LANES-1:0][SUM_BITS-1:0] sum_2;
  logic [LANES-1:0][SUM_BITS-1:0] sum_3_q;
  logic [LANES-1:0][ACC_BITS-1:0] base_value_2;
  logic [LANES-1:0][ACC_BITS-1:0] base_value_3_q;
  logic [LANES-1:0][ACC_BITS-1:0] total_3;
  logic [ACC_COUNT-1:0][LANES-1:0][ACC_BITS-1:0] accumulator_q;
  logic [LANES-1:0][ACC_BITS-1:0] total_4_q;
  round_control_t round_control_4_q;
  vector_t dot_result_4;
  logic accumulator_bypass_2;

  // the product in +3 writes the accumulator that the one in +2 reads
  assign accumulator_bypass_2 = dot_valid_3_q && dot_control_3_q.acc_write &&
      (dot_control_2_q.base == DOT_BASE_ACC) && (dot_control_3_q.acc == dot_control_2_q.acc);

  for (genvar i = 0; i < LANES; i++) begin : gen_lane
    logic [DOT_TERMS_MAX-1:0][LANE_BITS-1:0] lane_operand_1;

    for (genvar t = 0; t < DOT_TERMS_MAX; t++) begin : gen_term
      assign lane_operand_1[t] = operand_1_q[t][i];
    end

    fbd_mac_lane #(
        .PRODUCT_BITS(PRODUCT_BITS),
        .SUM_BITS(SUM_BITS)
    ) u_mac_lane (
        .operand_1(lane_operand_1),
        .coefficient_1(coefficient_1_q),
        .product_1(product_1[i]),
        .product_2(product_2_q[i]),
        .sum_2(sum_2[i]),
        .base_2(dot_control_2_q.base),
        .bias_2(dot_control_2_q.bias),
        .accumulator_2(accumulator_q[dot_control_2_q.acc][i]),
        .bypass_2(accumulator_bypass_2),
        .base_value_2(base_value_2[i]),
        .sum_3(sum_3_q[i]),
        .base_value_3(base_value_3_q[i]),
        .total_3(total_3[i]),
        .total_4(total_4_q[i]),
        .shift_zero_4(round_control_4_q.shift_zero),
        .shift_less_one_4(round_control_4_q.shift_less_one),
        .sat_lo_4(round_control_4_q.sat_lo),
        .sat_hi_4(round_control_4_q.sat_hi),
        .sat_crossed_4(round_control_4_q.sat_crossed),
        .result_4(dot_result_4[i])
    );
  end

  // stage +2: products
  logic product_2_clk;

  fbd_clock_gate u_clock_gate_product_2 (
      .clk(clk),
      .enable(load_2),
      .test_enable(test_mode),
      .gated_clk(product_2_clk)
  );

  always_ff @(posedge product_2_clk) begin
    if (load_2) begin
      product_2_q <= product_1;
      dot_control_2_q <= dot_control_1_q;
    end
  end

  // stage +3: sums and bases
  accumulate_control_t accumulate_control_2;

  always_comb begin
    accumulate_control_2.vd = dot_control_2_q.vd;
    accumulate_control_2.acc = dot_control_2_q.acc;
    accumulate_control_2.acc_write = dot_control_2_q.acc_write;
    accumulate_control_2.write_back = dot_control_2_q.write_back;
    accumulate_control_2.shift = dot_control_2_q.shift;
    accumulate_control_2.sat_lo = dot_control_2_q.sat_lo;
    accumulate_control_2.sat_hi = dot_control_2_q.sat_hi;
  end

  logic sum_3_clk;

  fbd_clock_gate u_clock_gate_sum_3 (
      .clk(clk),
      .enable(load_3),
      .test_enable(test_mode),
      .gated_clk(sum_3_clk)
  );

  always_ff @(posedge sum_3_clk) begin
    if (load_3) begin
      sum_3_q <= sum_2;
      base_value_3_q <= base_value_2;
      dot_control_3_q <= accumulate_control_2;
    end
  end

  // accumulators, read in +2 and written in +3
  logic [ACC_COUNT-1:0] accumulator_load_3;

  for (genvar a = 0; a < ACC_COUNT; a++) begin : gen_accumulator
    logic [LANES-1:0][ACC_BITS-1:0] value_q;
    logic value_clk;

    assign accumulator_load_3[a] = accumulator_write_3 && (dot_control_3_q.acc == ACC_INDEX_BITS'(a));

    fbd_clock_gate u_clock_gate_accumulator (
        .clk(clk),
        .enable(accumulator_load_3[a]),
        .test_enable(test_mode),
        .gated_clk(value_clk)
    );

    always_ff @(posedge value_clk) begin
      if (accumulator_load_3[a]) begin
        value_q <= total_3;
      end
    end

    assign accumulator_q[a] = value_q;
  end

  // stage +4: totals for rounding
  round_control_t round_control_3;

  always_comb begin
    round_control_3.vd = dot_control_3_q.vd;
    round_control_3.shift_zero = (dot_control_3_q.shift == '0);
    round_control_3.shift_less_one = dot_control_3_q.shift - SHIFT_BITS'(1);
    round_control_3.sat_lo = dot_control_3_q.sat_lo;
    round_control_3.sat_hi = dot_control_3_q.sat_hi;
    round_control_3.sat_crossed = signed'(dot_control_3_q.sat_lo) > signed'(dot_control_3_q.sat_hi);
  end

  logic total_4_clk;

  fbd_clock_gate u_clock_gate_total_4 (
      .clk(clk),
      .enable(load_4),
      .test_enable(test_mode),
      .gated_clk(total_4_clk)
  );

  always_ff @(posedge total_4_clk) begin
    if (load_4) begin
      total_4_q <= total_3;
      round_control_4_q <= round_control_3;
    end
  end

  // port V, where a dot product write outranks a vector alu write
  //
  // The address and data are selected by the stage valid bit without the stall, which keeps
  // the stall off the 512-bit select. They only matter when port_v_write is set.
  logic alu_write_1;
  logic dot_write_4;

  assign alu_write_1 = alu_valid_1_q && advance;
  assign dot_write_4 = write_valid_4_q && advance;

  always_comb begin
    port_v_write = alu_write_1 || dot_write_4;
    if (write_valid_4_q) begin
      port_v_waddr = round_control_4_q.vd;
      port_v_wdata = dot_result_4;
    end else begin
      port_v_waddr = alu_control_1_q.vd;
      port_v_wdata = alu_result_1;
    end
  end

  assign vector_trace_write = port_v_write;
  assign vector_trace_waddr = port_v_waddr;
  assign vector_trace_wdata = port_v_wdata;

endmodule
