#include "selftest.h"

namespace selftest {

using namespace fbd::enc;

namespace {

uint64_t dotr_wb(int vd, int set, uint32_t base) { return v_dotr(vd, 1, 2, 3, set, base, 0, false, true); }

void operands(Bench &b, uint16_t a, uint16_t bvalue, uint16_t c) {
  b.put(0, 0, v_bcasti(1, a));
  b.put(1, 0, v_bcasti(2, bvalue));
  b.put(2, 0, v_bcasti(3, c));
}

void sums_and_rounding() {
  Bench b;
  b.coef(1, {1, 2, 3, -4, 5}, 0, -100000, -32768, 32767);
  b.coef(2, {1, 2, 3, -4, 5}, 4, -100000, -32768, 32767);
  operands(b, 100, 0xfff9, 2000);
  b.put(4, 0, dotr_wb(4, 1, DOT_BASE_ZERO));
  b.put(5, 0, dotr_wb(5, 2, DOT_BASE_BIAS));
  b.put(6, 0, dotr_wb(6, 1, DOT_BASE_BIAS));
  b.put(7, s_halt());
  b.go();
  expect_lanes(b.model.vreg(4), splat(6086), "dotr three terms");
  expect_lanes(b.model.vreg(5), splat(0xe912), "bias, shift and round");
  expect_lanes(b.model.vreg(6), splat(0x8000), "saturates at sat_lo");
}

void rounding_half_up() {
  struct Case {
    int16_t input;
    uint16_t result;
  };
  for (Case c : {Case{24, 2}, Case{-24, 0xffff}, Case{23, 1}, Case{-25, 0xfffe}, Case{8, 1}, Case{-8, 0}}) {
    Bench b;
    b.coef(3, {1, 0, 0, 0, 0}, 4, 0, -32768, 32767);
    operands(b, static_cast<uint16_t>(c.input), 0, 0);
    b.put(4, 0, dotr_wb(4, 3, DOT_BASE_ZERO));
    b.put(5, s_halt());
    b.go();
    expect_lanes(b.model.vreg(4), splat(c.result), "round half up of " + std::to_string(c.input) + "/16");
  }
}

void saturation() {
  struct Case {
    int16_t input;
    uint16_t result;
  };
  for (Case c : {Case{100, 20}, Case{-100, 0xfff6}, Case{5, 5}}) {
    Bench b;
    b.coef(4, {1, 0, 0, 0, 0}, 0, 0, -10, 20);
    operands(b, static_cast<uint16_t>(c.input), 0, 0);
    b.put(4, 0, dotr_wb(4, 4, DOT_BASE_ZERO));
    b.put(5, s_halt());
    b.go();
    expect_lanes(b.model.vreg(4), splat(c.result), "clamp " + std::to_string(c.input) + " to -10..20");
  }
}

// 2732 sums of 3 * 2^26 pass 2^39 and wrap to -2^39 + 2^28
void accumulator_wrap() {
  Bench b;
  b.coef(5, {-2048, -2048, -2048, 0, 0}, 0, 0, -32768, 32767);
  operands(b, 0x8000, 0x8000, 0x8000);
  b.put(4, 0, v_dotr(0, 1, 2, 3, 5, DOT_BASE_ZERO, 1, true, false));
  b.put(5, s_loop(2731, 8));
  b.put(8, 0, v_dotr(0, 1, 2, 3, 5, DOT_BASE_ACC, 1, true, false));
  b.put(9, 0, v_dotr(9, 1, 2, 3, 5, DOT_BASE_ACC, 1, false, true));
  b.put(10, s_halt());
  b.go();
  int64_t want = -(int64_t{1} << 39) + (int64_t{1} << 28);
  bool all = true;
  for (int i = 0; i < config.lanes; ++i) all = all && b.model.acc(1, i) == want;
  check(all, "40-bit accumulator wraps", "got " + std::to_string(b.model.acc(1, 0)));
  expect_lanes(b.model.vreg(9), splat(0x8000), "wrapped sum saturates low");
}

void latencies() {
  Bench b;
  b.coef(1, {1, 0, 0, 0, 0}, 0, 0, -32768, 32767);
  operands(b, 77, 0, 0);
  b.put(3, 0, v_bcasti(4, 0x1111));
  b.put(5, 0, dotr_wb(4, 1, DOT_BASE_ZERO));
  b.put(9, 0, v_mov(5, 4));
  b.put(10, 0, v_mov(6, 4));
  b.put(11, 0, v_dotr(0, 1, 2, 3, 1, DOT_BASE_ZERO, 2, true, false));
  b.put(12, 0, v_dotr(7, 1, 2, 3, 1, DOT_BASE_ACC, 2, true, true));
  b.put(13, 0, v_dotr(0, 1, 2, 3, 1, DOT_BASE_ACC, 2, false, false));
  b.put(14, s_halt());
  b.go();
  expect_lanes(b.model.vreg(5), splat(0x1111), "dot result unseen after four cycles");
  expect_lanes(b.model.vreg(6), splat(77), "dot result seen after five cycles");
  expect_lanes(b.model.vreg(7), splat(154), "accumulator seen by the next bundle");
  check(b.model.acc(2, 0) == 154, "dot with neither write has no effect");
}

void coefficient_write() {
  Bench b;
  b.coef(6, {1, 0, 0, 0, 0}, 0, 0, -32768, 32767);
  operands(b, 10, 0, 0);
  b.put(3, s_li(5, 3));
  b.put(4, s_csrw(coef_offset(6, 0), 5), dotr_wb(7, 6, DOT_BASE_ZERO));
  b.put(5, 0, dotr_wb(8, 6, DOT_BASE_ZERO));
  b.put(10, s_halt());
  b.go();
  expect_lanes(b.model.vreg(7), splat(10), "dot in the csrw bundle reads the old set");
  expect_lanes(b.model.vreg(8), splat(30), "dot in the next bundle reads the new set");
  expect_eq(b.model.host_read(coef_offset(6, 0)), 3u, "csrw reaches the coefficient set");
}

}  // namespace

void test_dot() {
  sums_and_rounding();
  rounding_half_up();
  saturation();
  accumulator_wrap();
  latencies();
  coefficient_write();
}

}  // namespace selftest
