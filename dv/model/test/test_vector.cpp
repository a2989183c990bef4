#include "selftest.h"

namespace selftest {

using namespace fbd::enc;

namespace {

const uint16_t pattern_a[8] = {0x7fff, 0x8000, 0x0001, 0xffff, 0x1234, 0x8001, 0x0000, 0x4000};
const uint16_t pattern_b[8] = {0x0001, 0x0001, 0xffff, 0xffff, 0x4321, 0x7fff, 0x8000, 0x4000};
const uint16_t pattern_c[8] = {0x0000, 0x0001, 0x0000, 0x0005, 0x0000, 0x8000, 0x0001, 0x0000};

std::vector<uint16_t> repeat(const uint16_t (&pattern)[8]) {
  std::vector<uint16_t> lanes(config.lanes);
  for (int i = 0; i < config.lanes; ++i) lanes[i] = pattern[i % 8];
  return lanes;
}

// three stream lines of one vector each give v1, v2 and v3
void load_patterns(Bench &b) {
  b.csr(CSR_LINE_WIDTH, static_cast<uint32_t>(config.lanes));
  b.feed_containers(repeat(pattern_a), false, true);
  b.feed_containers(repeat(pattern_b), false, true);
  b.feed_containers(repeat(pattern_c), false, true);
  b.put(0, s_pop(1));
  b.put(1, s_pop(2));
  b.put(2, s_pop(3));
  b.put(3, s_lui(1, 1));
  b.put(4, s_ori(1, 1, 0x2345));
}

void lanewise() {
  Bench b;
  load_patterns(b);
  uint32_t pc = 5;
  b.put(pc++, 0, v_add(10, 1, 2));
  b.put(pc++, 0, v_sub(11, 1, 2));
  b.put(pc++, 0, v_min(12, 1, 2));
  b.put(pc++, 0, v_max(13, 1, 2));
  b.put(pc++, 0, v_and(14, 1, 2));
  b.put(pc++, 0, v_or(15, 1, 2));
  b.put(pc++, 0, v_xor(16, 1, 2));
  b.put(pc++, 0, v_shl(17, 1, 4));
  b.put(pc++, 0, v_sra(18, 1, 3));
  b.put(pc++, 0, v_srl(19, 1, 3));
  b.put(pc++, 0, v_sel(20, 1, 2, 3));
  b.put(pc++, 0, v_mov(21, 1));
  b.put(pc++, 0, v_bcast(22, 1));
  b.put(pc++, 0, v_bcasti(23, 0xbeef));
  b.put(pc++, 0, v_adds(24, 1, 2));
  b.put(pc++, 0, v_subs(25, 1, 2));
  b.put(pc++, 0, v_slide(26, 1, 2, 5));
  b.put(pc++, 0, v_slide(27, 1, 2, 0));
  b.put(pc++, 0, v_slide(28, 1, 2, config.lanes));
  b.put(pc++, s_halt());
  b.go();
  const fbd::Model &m = b.model;
  expect_eq(m.cause(), CAUSE_NONE, "vector alu no error");

  struct Expect {
    int reg;
    uint16_t lanes[8];
    const char *name;
  };
  const Expect table[] = {
      {10, {0x8000, 0x8001, 0x0000, 0xfffe, 0x5555, 0x0000, 0x8000, 0x8000}, "vadd wraps"},
      {11, {0x7ffe, 0x7fff, 0x0002, 0x0000, 0xcf13, 0x0002, 0x8000, 0x0000}, "vsub wraps"},
      {12, {0x0001, 0x8000, 0xffff, 0xffff, 0x1234, 0x8001, 0x8000, 0x4000}, "vmin signed"},
      {13, {0x7fff, 0x0001, 0x0001, 0xffff, 0x4321, 0x7fff, 0x0000, 0x4000}, "vmax signed"},
      {14, {0x0001, 0x0000, 0x0001, 0xffff, 0x0220, 0x0001, 0x0000, 0x4000}, "vand"},
      {15, {0x7fff, 0x8001, 0xffff, 0xffff, 0x5335, 0xffff, 0x8000, 0x4000}, "vor"},
      {16, {0x7ffe, 0x8001, 0xfffe, 0x0000, 0x5115, 0xfffe, 0x8000, 0x0000}, "vxor"},
      {17, {0xfff0, 0x0000, 0x0010, 0xfff0, 0x2340, 0x0010, 0x0000, 0x0000}, "vshl"},
      {18, {0x0fff, 0xf000, 0x0000, 0xffff, 0x0246, 0xf000, 0x0000, 0x0800}, "vsra"},
      {19, {0x0fff, 0x1000, 0x0000, 0x1fff, 0x0246, 0x1000, 0x0000, 0x0800}, "vsrl"},
      {20, {0x0001, 0x8000, 0xffff, 0xffff, 0x4321, 0x8001, 0x0000, 0x4000}, "vsel"},
      {21, {0x7fff, 0x8000, 0x0001, 0xffff, 0x1234, 0x8001, 0x0000, 0x4000}, "vmov"},
      {22, {0x2345, 0x2345, 0x2345, 0x2345, 0x2345, 0x2345, 0x2345, 0x2345}, "vbcast low half"},
      {23, {0xbeef, 0xbeef, 0xbeef, 0xbeef, 0xbeef, 0xbeef, 0xbeef, 0xbeef}, "vbcasti"},
      {24, {0x7fff, 0x8001, 0x0000, 0xfffe, 0x5555, 0x0000, 0x8000, 0x7fff}, "vadds saturates"},
      {25, {0x7ffe, 0x8000, 0x0002, 0x0000, 0xcf13, 0x8000, 0x7fff, 0x0000}, "vsubs saturates"},
  };
  for (const Expect &e : table) {
    std::vector<uint16_t> want(config.lanes);
    for (int i = 0; i < config.lanes; ++i) want[i] = e.lanes[i % 8];
    expect_lanes(m.vreg(e.reg), want, e.name);
  }

  std::vector<uint16_t> slide(config.lanes);
  for (int i = 0; i < config.lanes; ++i) {
    int index = i + 5;
    slide[i] = index < config.lanes ? pattern_a[index % 8] : pattern_b[(index - config.lanes) % 8];
  }
  expect_lanes(m.vreg(26), slide, "vslide by 5");
  expect_lanes(m.vreg(27), repeat(pattern_a), "vslide by 0 is va");
  expect_lanes(m.vreg(28), repeat(pattern_b), "vslide by LANES is vb");
}

void alu_latency() {
  Bench b;
  b.put(0, 0, v_bcasti(1, 0x1111));
  b.put(2, 0, v_bcasti(1, 0x2222));
  b.put(3, 0, v_mov(2, 1));
  b.put(4, 0, v_mov(3, 1));
  b.put(5, s_halt());
  b.go();
  expect_lanes(b.model.vreg(2), splat(0x1111), "vector alu result unseen after one cycle");
  expect_lanes(b.model.vreg(3), splat(0x2222), "vector alu result seen after two cycles");
}

}  // namespace

void test_vector() {
  lanewise();
  alu_latency();
}

}  // namespace selftest
