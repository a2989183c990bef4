module fbd_scalar_alu
  import fbd_pkg::*;
  import fbd_scalar_pkg::*;
(
    input  alu_function_e                     operation_e,
    input  alu_operand_e                      operand_select_e,
    input  branch_condition_e                 condition_e,
    input  logic              [SREG_BITS-1:0] ra_value_e,
    input  logic              [SREG_BITS-1:0] rb_value_e,
    input  logic              [         15:0] imm_e,
    output logic              [SREG_BITS-1:0] alu_result_e,
    output logic                              branch_taken_e
);

  logic [SREG_BITS-1:0] operand_e;
  logic [          4:0] shift_e;
  logic                 less_signed_e;
  logic                 less_unsigned_e;

  always_comb begin
    unique case (operand_select_e)
      OPERAND_SEXT:  operand_e = {{(SREG_BITS - 16) {imm_e[15]}}, imm_e};
      OPERAND_ZEXT:  operand_e = {{(SREG_BITS - 16) {1'b0}}, imm_e};
      OPERAND_UPPER: operand_e = {imm_e, {(SREG_BITS - 16) {1'b0}}};
      default:       operand_e = rb_value_e;
    endcase
  end

  assign shift_e = operand_e[4:0];
  assign less_signed_e = $signed(ra_value_e) < $signed(operand_e);
  assign less_unsigned_e = ra_value_e < operand_e;

  always_comb begin
    unique case (operation_e)
      ALU_SUB:  alu_result_e = ra_value_e - operand_e;
      ALU_AND:  alu_result_e = ra_value_e & operand_e;
      ALU_OR:   alu_result_e = ra_value_e | operand_e;
      ALU_XOR:  alu_result_e = ra_value_e ^ operand_e;
      ALU_SLL:  alu_result_e = ra_value_e << shift_e;
      ALU_SRL:  alu_result_e = ra_value_e >> shift_e;
      ALU_SRA:  alu_result_e = SREG_BITS'($signed(ra_value_e) >>> shift_e);
      ALU_SLT:  alu_result_e = SREG_BITS'(less_signed_e);
      ALU_SLTU: alu_result_e = SREG_BITS'(less_unsigned_e);
      ALU_MIN:  alu_result_e = less_signed_e ? ra_value_e : operand_e;
      ALU_MAX:  alu_result_e = less_signed_e ? operand_e : ra_value_e;
      ALU_PASS: alu_result_e = operand_e;
      default:  alu_result_e = ra_value_e + operand_e;
    endcase
  end

  // branch compare uses rb directly so it stays off the operand mux
  logic branch_equal_e;
  logic branch_less_e;
  logic branch_less_unsigned_e;

  assign branch_equal_e = ra_value_e == rb_value_e;
  assign branch_less_e = $signed(ra_value_e) < $signed(rb_value_e);
  assign branch_less_unsigned_e = ra_value_e < rb_value_e;

  always_comb begin
    unique case (condition_e)
      BRANCH_EQ:  branch_taken_e = branch_equal_e;
      BRANCH_NE:  branch_taken_e = !branch_equal_e;
      BRANCH_LT:  branch_taken_e = branch_less_e;
      BRANCH_GE:  branch_taken_e = !branch_less_e;
      BRANCH_LTU: branch_taken_e = branch_less_unsigned_e;
      BRANCH_GEU: branch_taken_e = !branch_less_unsigned_e;
      default:    branch_taken_e = 1'b1;
    endcase
  end

endmodule
