#include "top_tests.h"

namespace fbd {
namespace top {

namespace {

const uint32_t edge_values[] = {0x00000000, 0x00000001, 0xffffffff, 0x80000000, 0x7fffffff,
                                0x0000001f, 0x00000020, 0xfffffffe, 0x0000ffff, 0x00008000};

// r0 is an ordinary register, so it is cleared along with the rest
void clear_registers(Program &program, int first, int last) {
  program.add(s_li(0, 0));
  for (int reg = first; reg <= last; ++reg) program.add(s_li(reg, 0));
}

}  // namespace

TOP_TEST(scalar_alu) {
  Program program;
  for (int reg = 0; reg < 16; ++reg) {
    uint32_t value = reg < 10 ? edge_values[reg] : static_cast<uint32_t>(bench.rng()());
    load_constant(program, reg, value);
  }

  const uint32_t register_ops[] = {SOP_ADD, SOP_SUB, SOP_AND, SOP_OR,  SOP_XOR,  SOP_SLL,
                                   SOP_SRL, SOP_SRA, SOP_SLT, SOP_SLTU, SOP_MIN, SOP_MAX};
  const uint32_t immediate_ops[] = {SOP_ADDI, SOP_ANDI, SOP_ORI,  SOP_XORI, SOP_SLLI,
                                    SOP_SRLI, SOP_SRAI, SOP_SLTI, SOP_LI,   SOP_LUI};
  const int32_t immediates[] = {0, 1, -1, 0x7fff, -0x8000, 31, 16, 0x1234};
  for (uint32_t op : register_ops)
    for (int pair = 0; pair < 10; ++pair) program.add(s_alu(op, 10 + pair % 6, pair, (pair * 3 + 1) % 10));
  for (uint32_t op : immediate_ops)
    for (int32_t imm : immediates) program.add(s_imm(op, 10 + (imm & 3), static_cast<int>(bench.random(10)), imm));

  // a result is read by the very next bundle
  program.add(s_addi(1, 1, 5));
  program.add(s_add(2, 1, 1));
  program.add(s_sub(3, 2, 1));
  program.add(s_xor(1, 3, 2));

  // control registers from the core
  program.add(s_csrw(CSR_SCRATCH, 4));
  program.add(s_csrr(5, CSR_SCRATCH));
  program.add(s_csrr(6, CSR_ID));
  program.add(s_csrr(7, CSR_PARAMS));
  program.add(s_csrr(8, CSR_LINE_WIDTH));
  program.add(s_csrw(CSR_STATUS, 4));
  program.add(s_csrr(9, CSR_STATUS));
  program.add(s_csrw(coef_offset(3, 2), 3));
  program.add(s_csrr(9, coef_offset(3, 2)));
  program.add(s_csrw(CSR_OUT_WIDTH, 2));
  program.add(s_csrr(10, CSR_OUT_WIDTH));
  program.add(s_csrr(11, CSR_CAUSE));
  program.add(s_csrr(12, 0x3c));
  program.add(s_halt());
  tb::run_and_compare(bench, make_scenario("scalar_alu", program));
}

TOP_TEST(scalar_random) {
  Program program;
  for (int reg = 0; reg < 16; ++reg) load_constant(program, reg, static_cast<uint32_t>(bench.rng()()));
  const uint32_t ops[] = {SOP_ADD,  SOP_SUB,  SOP_AND,  SOP_OR,   SOP_XOR,  SOP_SLL,  SOP_SRL,  SOP_SRA,
                          SOP_SLT,  SOP_SLTU, SOP_MIN,  SOP_MAX,  SOP_ADDI, SOP_ANDI, SOP_ORI,  SOP_XORI,
                          SOP_SLLI, SOP_SRLI, SOP_SRAI, SOP_SLTI, SOP_LI,   SOP_LUI,  SOP_NOP};
  for (int index = 0; index < 400; ++index) {
    uint32_t op = ops[bench.random(sizeof ops / sizeof ops[0])];
    program.add(s_raw(op, bench.random(16), bench.random(16), bench.random(16), 0, bench.random(2048),
                      bench.random(65536)));
  }
  program.add(s_halt());
  tb::run_and_compare(bench, make_scenario("scalar_random", program));
}

TOP_TEST(branches) {
  Program program;
  load_constant(program, 1, 5);
  load_constant(program, 2, 0xfffffffb);
  load_constant(program, 3, 5);
  clear_registers(program, 4, 13);

  // every condition taken and not taken; delay slots write r4 and r5
  const uint32_t ops[] = {SOP_BEQ, SOP_BNE, SOP_BLT, SOP_BGE, SOP_BLTU, SOP_BGEU};
  const int operands[][2] = {{1, 3}, {1, 2}, {2, 1}};
  for (uint32_t op : ops) {
    for (const auto &pair : operands) {
      uint32_t branch = program.here();
      program.add(s_branch(op, pair[0], pair[1], branch + 5));
      program.add(s_addi(4, 4, 1));
      program.add(s_addi(5, 5, 2));
      program.add(s_addi(6, 6, 4));
      program.add(s_addi(7, 7, 8));
      program.add(s_addi(8, 8, 16));
    }
  }

  // branch in a delay slot, then a j
  uint32_t first = program.here();
  program.add(s_j(first + 10));
  program.add(s_beq(0, 0, first + 20));
  program.add(s_addi(9, 9, 1));
  program.pad_to(first + 10);
  program.add(s_addi(9, 9, 2));
  program.add(s_addi(9, 9, 4));
  program.add(s_addi(9, 9, 8));
  program.pad_to(first + 20);
  program.add(s_addi(9, 9, 16));

  // counted backward branch
  program.add(s_li(10, 6));
  uint32_t top = program.here();
  program.add(s_addi(10, 10, -1));
  program.add(s_addi(11, 10, 0));
  program.add(s_bne(10, 0, top));
  program.add(s_addi(12, 10, 100));
  program.add(s_nop());
  program.add(s_j(program.here() + 4));
  program.add(s_addi(13, 13, 1));
  program.add(s_addi(13, 13, 2));
  program.add(s_addi(13, 13, 4));
  program.add(s_halt());
  tb::run_and_compare(bench, make_scenario("branches", program));
}

// three levels, a register count, count zero and one, and a body past the loop buffer
TOP_TEST(loops_nested) {
  Program program;
  clear_registers(program, 2, 9);
  program.add(s_li(1, 3));
  uint32_t outer = program.here();
  uint32_t outer_end = outer + 12;
  uint32_t middle_end = outer_end - 1;
  uint32_t inner_end = middle_end - 1;
  program.add(s_loop(2, outer_end));
  program.add(s_addi(2, 2, 1));
  program.add();
  program.add(s_loopr(1, middle_end));
  program.add(s_addi(3, 3, 1));
  program.add();
  program.add(s_loop(4, inner_end));
  program.add();
  program.add(s_addi(4, 4, 1));
  program.add(s_addi(5, 5, 1));
  program.add(s_addi(5, 5, 2));
  program.pad_to(inner_end);
  program.add(s_addi(6, 6, 1));
  program.add(s_addi(7, 7, 1));
  program.add(s_addi(8, 8, 1));

  uint32_t zero = program.here();
  program.add(s_loop(0, zero + 4));
  program.add(s_addi(9, 9, 1));
  program.add(s_addi(9, 9, 2));
  program.add(s_addi(9, 9, 4));
  program.add(s_addi(9, 9, 8));
  program.add(s_addi(9, 9, 16));

  program.add(s_li(10, 0));
  uint32_t zero_register = program.here();
  program.add(s_loopr(10, zero_register + 3));
  program.add();
  program.add();
  program.add(s_addi(9, 9, 32));

  uint32_t once = program.here();
  program.add(s_loop(1, once + 3));
  program.add();
  program.add();
  program.add(s_addi(9, 9, 64));

  uint32_t single = program.here();
  program.add(s_loop(7, single + 3));
  program.add();
  program.add();
  program.add(s_addi(2, 2, 3));

  // a body of 80 bundles is fetched from the instruction memory
  uint32_t long_loop = program.here();
  program.add(s_loop(3, long_loop + 82));
  program.add();
  program.add();
  for (int index = 0; index < 80; ++index) program.add(s_addi(index % 8 + 2, index % 8 + 2, index));
  program.add(s_halt());
  tb::run_and_compare(bench, make_scenario("loops_nested", program));
}

// taken branches out of a body, inside a body and in the last bundle of a body
TOP_TEST(loop_branch_exit) {
  Program program;
  clear_registers(program, 2, 9);

  // leave the loop from the middle of its third iteration
  program.add(s_li(1, 3));
  uint32_t loop = program.here();
  uint32_t end = loop + 8;
  uint32_t after = end + 1;
  program.add(s_loop(10, end));
  program.add();
  program.add();
  program.add(s_addi(1, 1, -1));
  program.add(s_addi(2, 2, 1));
  program.add(s_beq(1, 0, after + 2));
  program.add(s_addi(3, 3, 1));
  program.add(s_addi(4, 4, 1));
  program.add(s_addi(5, 5, 1));
  program.add(s_addi(6, 6, 100));
  program.add(s_addi(6, 6, 200));
  program.add(s_addi(7, 7, 1));

  // branch in the last bundle of a body, taken on the second iteration only
  program.add(s_li(1, 2));
  uint32_t loop2 = program.here();
  uint32_t end2 = loop2 + 5;
  program.add(s_loop(4, end2));
  program.add();
  program.add();
  program.add(s_addi(1, 1, -1));
  program.add(s_addi(8, 8, 1));
  program.add(s_beq(1, 0, end2 + 6));
  program.add(s_addi(9, 9, 1));
  program.add(s_addi(9, 9, 2));
  program.add(s_addi(9, 9, 4));
  program.add(s_addi(9, 9, 8));
  program.add(s_addi(9, 9, 16));
  program.add(s_addi(9, 9, 32));

  // a branch that stays inside the body keeps the loop
  uint32_t loop3 = program.here();
  uint32_t end3 = loop3 + 9;
  program.add(s_loop(3, end3));
  program.add();
  program.add();
  program.add(s_j(loop3 + 7));
  program.add(s_addi(2, 2, 1));
  program.add(s_addi(3, 3, 1));
  program.add(s_addi(4, 4, 1));
  program.add(s_addi(5, 5, 1));
  program.add(s_addi(6, 6, 1));
  program.add(s_addi(7, 7, 1));

  // nested: a branch out of the inner body to the outer body's end pops only the inner loop
  uint32_t outer = program.here();
  uint32_t outer_end = outer + 12;
  program.add(s_loop(2, outer_end));
  program.add();
  program.add();
  program.add(s_loop(5, outer + 9));
  program.add();
  program.add();
  program.add(s_addi(8, 8, 1));
  program.add(s_j(outer_end - 1));
  program.add(s_addi(9, 9, 1));
  program.add(s_addi(9, 9, 2));
  program.add(s_addi(9, 9, 4));
  program.add(s_addi(2, 2, 5));
  program.add(s_addi(3, 3, 5));
  program.add(s_halt());
  tb::run_and_compare(bench, make_scenario("loop_branch_exit", program));
}

// a branch taken only in the first iteration skips bundles the loop buffer must still supply later
TOP_TEST(loop_first_iteration_branch) {
  Program program;
  clear_registers(program, 2, 8);
  program.add(s_li(1, 1));
  uint32_t loop = program.here();
  uint32_t body = loop + 3;
  uint32_t end = body + 11;
  program.add(s_loop(5, end));
  program.add();
  program.add();
  program.add(s_bne(1, 0, body + 7));
  program.add(s_li(1, 0));
  program.add(s_addi(2, 2, 1));
  program.add(s_addi(3, 3, 1));
  program.add(s_addi(4, 4, 1));
  program.add(s_addi(5, 5, 1));
  program.add(s_addi(6, 6, 1));
  program.add(s_addi(7, 7, 1));
  program.add(s_addi(8, 8, 1));
  program.add(s_addi(2, 2, 16));
  program.add(s_addi(3, 3, 16));
  program.add(s_addi(4, 4, 16));

  // the same at the last level of a three-deep nest
  program.add(s_li(1, 1));
  uint32_t outer = program.here();
  program.add(s_loop(2, outer + 20));
  program.add();
  program.add();
  program.add(s_loop(2, outer + 19));
  program.add();
  program.add();
  program.add(s_li(1, 1));
  program.add(s_loop(3, outer + 18));
  program.add();
  program.add();
  program.add(s_bne(1, 0, outer + 16));
  program.add(s_li(1, 0));
  program.add(s_addi(5, 5, 1));
  program.add(s_addi(6, 6, 1));
  program.add(s_addi(7, 7, 1));
  program.add(s_addi(8, 8, 1));
  program.add(s_addi(2, 2, 1));
  program.add(s_addi(3, 3, 1));
  program.add(s_addi(4, 4, 1));
  program.add(s_addi(5, 5, 2));
  program.add(s_addi(6, 6, 2));
  program.add(s_halt());
  tb::run_and_compare(bench, make_scenario("loop_first_iteration_branch", program));
}

}  // namespace top
}  // namespace fbd
