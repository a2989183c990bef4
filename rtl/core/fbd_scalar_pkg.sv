package fbd_scalar_pkg;

  import fbd_pkg::*;

  localparam int unsigned PORT_COUNT_BITS = $clog2(L_AT + 1);

  typedef enum logic [3:0] {
    ALU_ADD,
    ALU_SUB,
    ALU_AND,
    ALU_OR,
    ALU_XOR,
    ALU_SLL,
    ALU_SRL,
    ALU_SRA,
    ALU_SLT,
    ALU_SLTU,
    ALU_MIN,
    ALU_MAX,
    ALU_PASS
  } alu_function_e;

  typedef enum logic [1:0] {
    OPERAND_RB,
    OPERAND_SEXT,
    OPERAND_ZEXT,
    OPERAND_UPPER
  } alu_operand_e;

  typedef enum logic [2:0] {
    BRANCH_EQ,
    BRANCH_NE,
    BRANCH_LT,
    BRANCH_GE,
    BRANCH_LTU,
    BRANCH_GEU,
    BRANCH_ALWAYS
  } branch_condition_e;

  typedef struct packed {
    logic illegal;
    logic alu;
    alu_function_e alu_function;
    alu_operand_e alu_operand;
    logic csrr;
    logic csrw;
    logic branch;
    branch_condition_e branch_condition;
    logic loop;
    logic loop_register;
    logic halt;
    logic wfl;
    logic wff;
    logic pop;
    logic push;
    logic adv;
    logic mem;
    mem_op_e mem_op;
    logic mem_vector;
    logic mem_sync;
    logic mem_load;
    logic mem_offset;
    logic mem_update;
    logic mem_modulo;
    logic [PORT_COUNT_BITS-1:0] mem_latency;
  } scalar_decode_t;

  typedef struct packed {
    logic illegal;
    logic active;
    logic write;
    logic write_late;
  } vector_decode_t;

  // port P write distance follows from the class (gamma, chroma filter, pack and unpack)
  typedef struct packed {
    logic illegal;
    logic active;
    logic gamma;
    logic chroma;
  } pixel_decode_t;

  // Adds and compares on the issue path use this parallel-prefix adder, because synthesis builds the
  // + operator as a ripple of full adders, which is too slow after the register read.
  function automatic logic [SREG_BITS:0] prefix_add(
      input logic [SREG_BITS-1:0] left, input logic [SREG_BITS-1:0] right, input logic carry_in);
    logic [SREG_BITS-1:0] propagate;
    logic [SREG_BITS-1:0] group_propagate;
    logic [SREG_BITS-1:0] group_generate;
    logic [  SREG_BITS:0] carry;

    propagate = left ^ right;
    group_propagate = propagate;
    group_generate = left & right;
    group_generate[0] = group_generate[0] | (propagate[0] & carry_in);

    for (int level = 0; level < $clog2(SREG_BITS); level++) begin
      for (int index = SREG_BITS - 1; index >= (1 << level); index--) begin
        group_generate[index] = group_generate[index]
            | (group_propagate[index] & group_generate[index-(1<<level)]);
        group_propagate[index] = group_propagate[index] & group_propagate[index-(1<<level)];
      end
    end

    carry = {group_generate, carry_in};
    return {carry[SREG_BITS], propagate ^ carry[SREG_BITS-1:0]};
  endfunction

  // signed less-than from the difference left - right, taken modulo 2^SREG_BITS
  function automatic logic less_signed(input logic left_sign, input logic right_sign,
                                       input logic difference_sign);
    return left_sign != right_sign ? left_sign : difference_sign;
  endfunction

endpackage
