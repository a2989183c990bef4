#include <set>

#include "top_tests.h"

namespace fbd {
namespace top {

namespace {

const uint32_t alu_ops[] = {VOP_VADD, VOP_VSUB, VOP_VMIN,  VOP_VMAX,   VOP_VAND,   VOP_VOR,   VOP_VXOR,
                            VOP_VSHL, VOP_VSRA, VOP_VSRL,  VOP_VSEL,   VOP_VMOV,   VOP_VBCAST, VOP_VBCASTI,
                            VOP_VSLIDE, VOP_VADDS, VOP_VSUBS};

// random vector slot instructions that never write port V twice in one cycle
class VectorGenerator {
 public:
  VectorGenerator(Bench &bench, int dot_percent) : bench_(bench), dot_percent_(dot_percent) {}

  uint64_t next(uint32_t forced_op = 0) {
    uint64_t instruction = choose(forced_op);
    ++cycle_;
    return instruction;
  }

 private:
  bool claim(int cycle) {
    if (busy_.count(cycle)) return false;
    busy_.insert(cycle);
    return true;
  }

  uint64_t alu(uint32_t op) {
    int lanes = bench_.config().lanes;
    uint32_t vd = bench_.random(32), va = bench_.random(32), vb = bench_.random(32), vc = bench_.random(32);
    uint32_t fields = bench_.random(1u << 23) & 0x7fff00;
    if (op == VOP_VSHL || op == VOP_VSRA || op == VOP_VSRL || op == VOP_VBCAST) fields |= bench_.random(16);
    if (op == VOP_VBCASTI) fields = bench_.random(65536);
    if (op == VOP_VSLIDE) fields = (fields & ~0x3fu) | bench_.random(static_cast<uint32_t>(lanes) + 1);
    return v_raw(op, vd, va, vb, vc, fields);
  }

  uint64_t dot() {
    uint32_t base = bench_.random(3);
    bool acc_write = bench_.chance(60);
    bool write_back = bench_.chance(60) || !acc_write;
    return v_dotr(static_cast<int>(bench_.random(32)), static_cast<int>(bench_.random(32)),
                  static_cast<int>(bench_.random(32)), static_cast<int>(bench_.random(32)),
                  static_cast<int>(bench_.random(16)), base, static_cast<int>(bench_.random(4)), acc_write, write_back);
  }

  uint64_t choose(uint32_t forced_op) {
    if (forced_op) return claim(cycle_ + 1) ? alu(forced_op) : 0;
    if (bench_.chance(10)) return 0;
    if (bench_.chance(dot_percent_)) {
      uint64_t instruction = dot();
      bool write_back = (instruction >> 12) & 1;
      if (!write_back || claim(cycle_ + 4)) return instruction;
      // the port is taken in that cycle, so keep only the accumulator write
      return (instruction & ~(uint64_t{1} << 12)) | (uint64_t{1} << 13);
    }
    if (!claim(cycle_ + 1)) return 0;
    return alu(alu_ops[bench_.random(sizeof alu_ops / sizeof alu_ops[0])]);
  }

  Bench &bench_;
  int dot_percent_;
  int cycle_ = 0;
  std::set<int> busy_;
};

uint64_t random_scalar(Bench &bench) {
  const uint32_t ops[] = {SOP_ADD, SOP_SUB, SOP_XOR, SOP_ADDI, SOP_XORI, SOP_LI, SOP_LUI, SOP_SRAI, SOP_NOP};
  uint32_t op = ops[bench.random(sizeof ops / sizeof ops[0])];
  return s_raw(op, bench.random(16), bench.random(16), bench.random(16), 0, 0, bench.random(65536));
}

void random_coef_sets(Bench &bench, Scenario &scenario) {
  for (int set = 0; set < COEF_SETS; ++set) {
    int coef[5];
    for (int &c : coef) c = static_cast<int>(bench.random(4096)) - 2048;
    if (bench.chance(50))
      for (int &c : coef) c /= 64;
    int shift = static_cast<int>(bench.random(24));
    int32_t bias = static_cast<int32_t>(bench.rng()()) >> bench.random(32);
    int low = static_cast<int>(bench.random(65536)) - 32768;
    int high = static_cast<int>(bench.random(65536)) - 32768;
    if (low > high && bench.chance(80)) std::swap(low, high);
    if (bench.chance(30)) {
      low = -32768;
      high = 32767;
    }
    add_coef_set(scenario, set, coef, shift, bias, low, high);
  }
}

void vector_program(Bench &bench, const std::string &name, int dot_percent, int length) {
  int lanes = bench.config().lanes;
  Program program;
  program.add(s_wfl());
  for (int reg = 0; reg < 8; ++reg) program.add(s_pop(reg));
  for (int reg = 0; reg < 16; ++reg) load_constant(program, reg, static_cast<uint32_t>(bench.rng()()));
  for (int reg = 8; reg < 32; ++reg) {
    if (reg % 3 == 0)
      program.add(0, v_bcast(reg, reg % 16));
    else if (reg % 3 == 1)
      program.add(0, v_bcasti(reg, bench.random(65536)));
    else
      program.add(0, v_xor(reg, reg % 8, (reg + 3) % 8));
  }
  for (int acc = 0; acc < 4; ++acc) program.add(0, v_dotr(0, acc, acc + 1, acc + 2, acc, DOT_BASE_BIAS, acc, true, false));
  program.nops(4);

  VectorGenerator generator(bench, dot_percent);
  for (uint32_t op : alu_ops) program.add(random_scalar(bench), generator.next(op));
  for (int index = 0; index < length; ++index) program.add(random_scalar(bench), generator.next());
  program.nops(2);
  program.add(s_halt());

  Scenario scenario = make_scenario(name, program);
  scenario.setup = {{CSR_IN_FORMAT, 1},
                    {CSR_LINE_WIDTH, 8 * static_cast<uint32_t>(lanes)},
                    {CSR_WFL_THRESHOLD, 0}};
  random_coef_sets(bench, scenario);
  auto lines = random_lines(bench, 1, 8 * lanes, 16);
  for (size_t index = 0; index < lines[0].size(); index += 7) lines[0][index] = 0;
  for (size_t index = 3; index < lines[0].size(); index += 11) lines[0][index] = index % 2 ? 0x8000 : 0x7fff;
  scenario.input = tb::make_lines(lines, 1, true);
  tb::run_and_compare(bench, scenario);
}

}  // namespace

TOP_TEST(vector_random) { vector_program(bench, "vector_random", 25, 400); }

TOP_TEST(vector_dot) { vector_program(bench, "vector_dot", 80, 300); }

}  // namespace top
}  // namespace fbd
