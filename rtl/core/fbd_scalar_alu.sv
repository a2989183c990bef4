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

  always_comb begin
    unique case (operand_select_e)
      OPERAND_SEXT:  operand_e = {{(SREG_BITS - 16) {imm_e[15]}}, imm_e};
      OPERAND_ZEXT:  operand_e = {{(SREG_BITS - 16) {1'b0}}, imm_e};
      OPERAND_UPPER: operand_e = {imm_e, {(SREG_BITS - 16) {1'b0}}};
      default:       operand_e = rb_value_e;
    endcase
  end

  assign shift_e = operand_e[4:0];

  // Adds and compares take the register and the sign-extended immediate straight, in four adders
  // side by side, and the decoded operation only picks a result. This keeps the decode and the
  // operand select off the carry chains. The branch shares the register difference. An add or
  // compare with an immediate always has it sign extended, and min, max and sltu never take one.
  logic [SREG_BITS-1:0] immediate_e;
  logic [SREG_BITS-1:0] sum_register_e;
  logic [SREG_BITS-1:0] sum_immediate_e;
  logic [  SREG_BITS:0] difference_register_e;
  logic [SREG_BITS-1:0] difference_immediate_e;
  logic                 less_register_e;
  logic                 less_immediate_e;

  assign immediate_e = {{(SREG_BITS - 16) {imm_e[15]}}, imm_e};
  assign sum_register_e = SREG_BITS'(prefix_add(ra_value_e, rb_value_e, 1'b0));
  assign sum_immediate_e = SREG_BITS'(prefix_add(ra_value_e, immediate_e, 1'b0));
  assign difference_register_e = prefix_add(ra_value_e, ~rb_value_e, 1'b1);
  assign difference_immediate_e = SREG_BITS'(prefix_add(ra_value_e, ~immediate_e, 1'b1));
  assign less_register_e = less_signed(
      ra_value_e[SREG_BITS-1], rb_value_e[SREG_BITS-1], difference_register_e[SREG_BITS-1]
  );
  assign less_immediate_e = less_signed(
      ra_value_e[SREG_BITS-1], immediate_e[SREG_BITS-1], difference_immediate_e[SREG_BITS-1]
  );

  // one right shifter serves all three shifts, a left shift runs on the reversed operand
  logic                 shift_left_e;
  logic                 shift_fill_e;
  logic [SREG_BITS-1:0] shift_in_e;
  logic [SREG_BITS-1:0] shift_out_e;
  logic [SREG_BITS-1:0] shifted_e;

  assign shift_left_e = operation_e == ALU_SLL;
  assign shift_fill_e = operation_e == ALU_SRA && ra_value_e[SREG_BITS-1];

  always_comb begin
    for (int index = 0; index < SREG_BITS; index++) begin
      shift_in_e[index] = shift_left_e ? ra_value_e[SREG_BITS-1-index] : ra_value_e[index];
    end
  end

  assign shift_out_e = SREG_BITS'($signed({shift_fill_e, shift_in_e}) >>> shift_e);

  always_comb begin
    for (int index = 0; index < SREG_BITS; index++) begin
      shifted_e[index] = shift_left_e ? shift_out_e[SREG_BITS-1-index] : shift_out_e[index];
    end
  end

  // min and max, which take a register operand
  logic                 keep_ra_e;
  logic [SREG_BITS-1:0] bound_e;

  assign keep_ra_e = less_register_e != (operation_e == ALU_MAX);
  assign bound_e   = keep_ra_e ? ra_value_e : rb_value_e;

  always_comb begin
    unique case (operation_e)
      ALU_SUB:  alu_result_e = difference_register_e[SREG_BITS-1:0];
      ALU_AND:  alu_result_e = ra_value_e & operand_e;
      ALU_OR:   alu_result_e = ra_value_e | operand_e;
      ALU_XOR:  alu_result_e = ra_value_e ^ operand_e;
      ALU_SLL:  alu_result_e = shifted_e;
      ALU_SRL:  alu_result_e = shifted_e;
      ALU_SRA:  alu_result_e = shifted_e;
      ALU_SLT: begin
        alu_result_e = SREG_BITS'(
            (operand_select_e == OPERAND_RB) ? less_register_e : less_immediate_e
        );
      end
      ALU_SLTU: alu_result_e = SREG_BITS'(!difference_register_e[SREG_BITS]);
      ALU_MIN:  alu_result_e = bound_e;
      ALU_MAX:  alu_result_e = bound_e;
      ALU_PASS: alu_result_e = operand_e;
      default: begin
        alu_result_e = (operand_select_e == OPERAND_RB) ? sum_register_e : sum_immediate_e;
      end
    endcase
  end

  // branch compare
  logic branch_equal_e;
  logic branch_less_unsigned_e;

  assign branch_equal_e = ra_value_e == rb_value_e;
  assign branch_less_unsigned_e = !difference_register_e[SREG_BITS];

  always_comb begin
    unique case (condition_e)
      BRANCH_EQ:  branch_taken_e = branch_equal_e;
      BRANCH_NE:  branch_taken_e = !branch_equal_e;
      BRANCH_LT:  branch_taken_e = less_register_e;
      BRANCH_GE:  branch_taken_e = !less_register_e;
      BRANCH_LTU: branch_taken_e = branch_less_unsigned_e;
      BRANCH_GEU: branch_taken_e = !branch_less_unsigned_e;
      default:    branch_taken_e = 1'b1;
    endcase
  end

endmodule
