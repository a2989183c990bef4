#include "selftest.h"

namespace selftest {

using namespace fbd::enc;
using State = fbd::Model::State;

namespace {

constexpr uint32_t GAMMA_CTRL = 0x0c0;
constexpr uint32_t GAMMA_STATUS = 0x0c4;
constexpr uint32_t GAMMA_ZERO = 0x0c8;
constexpr uint32_t CHROMA_DOWN = 0x0e0;
constexpr uint32_t CHROMA_UP = 0x0e4;

uint32_t segment_address(int table, int segment) {
  return HOST_GAMMA_BASE + 512 * static_cast<uint32_t>(table) + 4 * static_cast<uint32_t>(segment);
}

uint32_t segment_word(int base, int slope) {
  return (static_cast<uint32_t>(base) & 0xffff) | ((static_cast<uint32_t>(slope) & 0xffff) << 16);
}

uint32_t down_fields(int c0, int c1, int c2, int c3, int shift) {
  return (static_cast<uint32_t>(c0) & 0xff) | ((static_cast<uint32_t>(c1) & 0x7f) << 8) |
         ((static_cast<uint32_t>(c2) & 0x7f) << 15) | ((static_cast<uint32_t>(c3) & 0x7f) << 22) |
         ((static_cast<uint32_t>(shift) & 7) << 29);
}

uint32_t up_fields(int u0, int u1, int shift) {
  return (static_cast<uint32_t>(u0) & 0xff) | ((static_cast<uint32_t>(u1) & 0xff) << 8) |
         ((static_cast<uint32_t>(shift) & 0xf) << 16);
}

// the values repeated over every lane
std::vector<uint16_t> repeat(const std::vector<int> &values) {
  std::vector<uint16_t> lanes(config.lanes);
  for (int i = 0; i < config.lanes; ++i) lanes[i] = static_cast<uint16_t>(values[i % values.size()]);
  return lanes;
}

// the values in the first lanes, fill in the rest
std::vector<uint16_t> prefix(const std::vector<int> &values, int fill) {
  std::vector<uint16_t> lanes(config.lanes, static_cast<uint16_t>(fill));
  for (size_t i = 0; i < values.size() && i < lanes.size(); ++i) lanes[i] = static_cast<uint16_t>(values[i]);
  return lanes;
}

std::vector<uint16_t> ramp(int base, int step) {
  std::vector<uint16_t> lanes(config.lanes);
  for (int i = 0; i < config.lanes; ++i) lanes[i] = static_cast<uint16_t>(base + step * i);
  return lanes;
}

// one-vector lines, one component
void feed_vector(Bench &b, const std::vector<uint16_t> &lanes, bool start_of_frame = false) {
  b.feed_containers(lanes, start_of_frame, true);
}

void fill_table(Bench &b, int table, int base, int zero) {
  for (int segment = 0; segment < 128; ++segment) b.csr(segment_address(table, segment), segment_word(base, 0));
  b.csr(GAMMA_ZERO + 4 * static_cast<uint32_t>(table), static_cast<uint32_t>(zero));
}

// gamma of a constant table: the zero value for 0, else the base
std::vector<uint16_t> constant_gamma(const std::vector<uint16_t> &source, int base, int zero) {
  std::vector<uint16_t> result(source.size());
  for (size_t i = 0; i < source.size(); ++i) result[i] = static_cast<uint16_t>(source[i] ? base : zero);
  return result;
}

// gamma formula on hand-worked inputs, segment edges and the clamp
void gamma_formula() {
  Bench b;
  for (int segment = 0; segment < 128; ++segment) {
    int slope = 400;
    if (segment == 32) slope = 100;
    if (segment == 33) slope = -101;
    if (segment == 70) slope = -1;
    if (segment == 71) slope = 1;
    if (segment == 127) slope = 4096;
    b.csr(segment_address(1, segment), segment_word(1000 + 10 * segment, slope));
  }
  b.csr(GAMMA_ZERO + 4, 0x1234);
  b.csr(segment_address(2, 127), segment_word(65500, 32767));
  b.csr(segment_address(2, 39), segment_word(10, -32768));
  b.csr(segment_address(2, 120), segment_word(65535, 0));
  b.csr(GAMMA_ZERO + 8, 0xffff);
  b.csr(GAMMA_CTRL, 1);

  const std::vector<int> inputs = {0, 1, 2, 3, 7, 8, 15, 16, 17, 19, 464, 465, 495, 496, 0x8fff, 0xffff};
  const std::vector<int> outputs = {0x1234, 1000, 1080, 1120, 1220, 1240, 1310, 1320,
                                    1370,   1280, 1700, 1699, 1710, 1711, 2600, 6365};
  b.csr(CSR_LINE_WIDTH, static_cast<uint32_t>(config.lanes));
  feed_vector(b, repeat(inputs), true);
  feed_vector(b, repeat({0xffff, 0x1f, 0, 0x8000}));
  b.put(0, s_pop(1));
  b.put(1, s_pop(2));
  b.put(2, 0, 0, p_raw(POP_GAMMA, 3, 1, 0, 1));
  b.put(4, 0, 0, p_raw(POP_GAMMA, 4, 2, 0, 2));
  b.put(10, s_halt());
  check(b.go() == State::Halted, "gamma formula run");
  expect_eq(b.model.cause(), CAUSE_NONE, "gamma formula no error");
  expect_lanes(b.model.vreg(3), repeat(outputs), "gamma formula at segment edges");
  expect_lanes(b.model.vreg(4), repeat({65535, 0, 65535, 65535}), "gamma clamp and zero value");
}

// arm, the start-of-frame pops of a group, and a gamma in the pop's bundle or just before it
void gamma_swap() {
  Bench b;
  b.csr(CSR_IN_FORMAT, 2);
  b.csr(CSR_LINE_WIDTH, static_cast<uint32_t>(config.lanes));
  fill_table(b, 0, 111, 112);
  b.csr(GAMMA_CTRL, 1);
  const std::vector<uint16_t> source = repeat({5, 0, 0x1234, 0xffff});
  std::vector<uint16_t> frame(2 * config.lanes);
  for (int i = 0; i < config.lanes; ++i) frame[2 * i] = source[i];
  b.feed_containers(frame, true, true);

  uint32_t pc = 0;
  b.put(pc++, s_li(1, 1));
  b.put(pc++, s_li(2, 0));
  b.put(pc++, s_pop(1));
  b.put(pc++, s_pop(9));
  b.put(pc++, 0, 0, p_raw(POP_GAMMA, 2, 1, 0));
  b.put(pc++, s_wff());
  b.put(pc++, s_pop(10), 0, p_raw(POP_GAMMA, 3, 1, 0));
  b.put(pc++, s_pop(11));
  b.put(pc++, 0, 0, p_raw(POP_GAMMA, 4, 1, 0));
  b.put(pc++, s_csrw(GAMMA_CTRL, 1));
  b.put(pc++, s_wff());
  b.put(pc++, 0, 0, p_raw(POP_GAMMA, 5, 1, 0));
  b.put(pc++, s_pop(12));
  b.put(pc++, s_pop(13), 0, p_raw(POP_GAMMA, 6, 1, 0));
  b.put(pc++, s_csrw(GAMMA_CTRL, 1));
  b.put(pc++, s_wff());
  b.put(pc++, s_pop(14));
  b.put(pc++, s_csrw(GAMMA_CTRL, 1));
  b.put(pc++, s_pop(15));
  b.put(pc++, 0, 0, p_raw(POP_GAMMA, 7, 1, 0));
  b.put(pc++, s_csrw(GAMMA_CTRL, 1));
  b.put(pc++, s_wff());
  b.put(pc++, s_pop(16));
  b.put(pc++, s_pop(17));
  b.put(pc++, 0, 0, p_raw(POP_GAMMA, 8, 1, 0));
  b.put(pc++, s_wff());
  b.put(pc++, s_pop(18));
  b.put(pc++, s_csrw(GAMMA_CTRL, 1));
  b.put(pc++, s_pop(19));
  b.put(pc++, s_csrr(3, GAMMA_CTRL), 0, p_raw(POP_GAMMA, 20, 1, 0));
  b.put(pc++, s_csrr(4, GAMMA_STATUS));
  pc += 6;
  b.put(pc, s_halt());

  check(b.go() == State::Blocked, "swap run waits for frame 2");
  expect_eq(b.model.host_read(GAMMA_STATUS), 1u, "first start-of-frame pop swaps");
  expect_eq(b.model.host_read(GAMMA_CTRL), 0u, "swap clears ARM");
  check((b.model.irq_status() >> IRQ_GAMMA_SWAP) & 1, "swap sets IRQ_STATUS.GAMMA_SWAP");
  fill_table(b, 0, 222, 223);
  b.csr(GAMMA_CTRL, 1);
  for (int frame_index = 2; frame_index <= 6; ++frame_index) b.feed_containers(frame, true, true);
  check(b.model.run_until(200000) == State::Halted, "swap run halts");
  expect_eq(b.model.cause(), CAUSE_NONE, "swap run no error");

  expect_lanes(b.model.vreg(2), constant_gamma(source, 111, 112), "gamma after the first swap");
  expect_lanes(b.model.vreg(3), constant_gamma(source, 111, 112), "gamma in the pop's bundle uses the old bank");
  expect_lanes(b.model.vreg(4), constant_gamma(source, 222, 223), "gamma after the pop uses the new bank");
  expect_lanes(b.model.vreg(5), constant_gamma(source, 222, 223), "gamma just before the pop uses the old bank");
  expect_lanes(b.model.vreg(6), constant_gamma(source, 111, 112), "gamma just after the pop uses the new bank");
  expect_lanes(b.model.vreg(7), constant_gamma(source, 111, 112), "arm between the pops of a group swaps twice");
  expect_lanes(b.model.vreg(8), constant_gamma(source, 222, 223), "second pop of a group without a new arm");
  expect_lanes(b.model.vreg(20), constant_gamma(source, 111, 112), "arm after the first pop of a group");
  expect_eq(b.model.sreg(3), 0u, "swap clears ARM, read by csrr");
  expect_eq(b.model.sreg(4), 1u, "GAMMA_STATUS read by csrr");
  expect_eq(b.model.host_read(GAMMA_STATUS), 1u, "bank after seven swaps");
  expect_eq(b.model.host_read(GAMMA_CTRL), 0u, "ARM after the last swap");
}

// a pop of a later group or a frame without ARM leaves the banks
void gamma_no_swap() {
  Bench b;
  b.csr(CSR_LINE_WIDTH, static_cast<uint32_t>(2 * config.lanes));
  fill_table(b, 3, 300, 301);
  b.feed_containers(ramp(1, 1), true, false);
  b.feed_containers(ramp(1, 1), false, true);
  b.put(0, s_pop(1));
  b.put(1, s_li(1, 1));
  b.put(2, s_csrw(GAMMA_CTRL, 1));
  b.put(3, s_pop(2));
  b.put(4, 0, 0, p_raw(POP_GAMMA, 3, 2, 0, 3));
  b.put(10, s_halt());
  b.go();
  expect_eq(b.model.host_read(GAMMA_STATUS), 0u, "pop of a later group does not swap");
  expect_eq(b.model.host_read(GAMMA_CTRL), 1u, "ARM stays set");
  expect_lanes(b.model.vreg(3), std::vector<uint16_t>(config.lanes, 0), "gamma reads the untouched bank");
  check(!((b.model.irq_status() >> IRQ_GAMMA_SWAP) & 1), "no swap interrupt");
}

void gamma_registers() {
  Bench b;
  fbd::Model &m = b.model;
  for (uint32_t offset : {GAMMA_CTRL, GAMMA_STATUS, CHROMA_DOWN, CHROMA_UP}) {
    expect_eq(m.host_read(offset), 0u, "reset value of " + std::to_string(offset));
    check(!m.host_error(), "pixel register mapped " + std::to_string(offset));
  }
  for (uint32_t table = 0; table < 4; ++table) {
    m.host_write(GAMMA_ZERO + 4 * table, 0xabcd);
    check(!m.host_error(), "GAMMA_ZERO write accepted");
    expect_eq(m.host_read(GAMMA_ZERO + 4 * table), 0u, "GAMMA_ZERO reads 0");
    check(!m.host_error(), "GAMMA_ZERO read is OKAY");
  }
  m.host_read(0x0d8);
  check(m.host_error(), "0x0d8 stays unmapped");
  m.host_write(GAMMA_STATUS, 1);
  check(m.host_error(), "GAMMA_STATUS write is SLVERR");
  expect_eq(m.host_read(GAMMA_STATUS), 0u, "GAMMA_STATUS unchanged");

  expect_eq(m.host_read(HOST_GAMMA_BASE), 0u, "window reads 0");
  check(!m.host_error(), "window read is OKAY");
  m.host_write(segment_address(3, 127), 0xabcd1234, 0x1);
  check(!m.host_error(), "window write is OKAY");
  expect_eq(m.pixel().table(1, 3).base[127], 0x1234u, "window ignores wstrb, base");
  expect_eq(static_cast<uint16_t>(m.pixel().table(1, 3).slope[127]), 0xabcdu, "window ignores wstrb, slope");
  m.host_write(GAMMA_ZERO + 8, 0x5678, 0x2);
  expect_eq(m.pixel().table(1, 2).zero, 0x5678u, "GAMMA_ZERO ignores wstrb");
  expect_eq(m.pixel().table(0, 2).zero, 0u, "GAMMA_ZERO writes the shadow bank only");
  m.host_read(HOST_GAMMA_BASE + 0x800);
  check(m.host_error(), "past the window is SLVERR");

  m.host_write(GAMMA_CTRL, 1, 0x2);
  expect_eq(m.host_read(GAMMA_CTRL), 0u, "GAMMA_CTRL honours wstrb");
  m.host_write(GAMMA_CTRL, 0xffffffff);
  expect_eq(m.host_read(GAMMA_CTRL), 1u, "GAMMA_CTRL keeps ARM only");
  m.host_write(GAMMA_CTRL, 0);
  expect_eq(m.host_read(GAMMA_CTRL), 0u, "ARM = 0 cancels the swap");
  m.host_write(CHROMA_DOWN, 0xffffffff);
  expect_eq(m.host_read(CHROMA_DOWN), 0xffffffffu, "CHROMA_DOWN width");
  m.host_write(CHROMA_UP, 0xffffffff);
  expect_eq(m.host_read(CHROMA_UP), 0xfffffu, "CHROMA_UP width");
  m.host_write(CHROMA_UP, 0x00012345, 0x1);
  expect_eq(m.host_read(CHROMA_UP), 0xfff45u, "CHROMA_UP honours wstrb");

  // csrw reaches GAMMA_CTRL and the chroma registers but not GAMMA_ZERO
  b.put(0, s_li(1, 0x0123));
  b.put(1, s_csrw(GAMMA_CTRL, 1));
  b.put(2, s_csrw(CHROMA_DOWN, 1));
  b.put(3, s_csrw(CHROMA_UP, 1));
  b.put(4, s_csrw(GAMMA_ZERO, 1));
  b.put(5, s_csrr(2, GAMMA_CTRL));
  b.put(6, s_csrr(3, GAMMA_ZERO));
  b.put(7, s_halt());
  b.go();
  expect_eq(m.host_read(GAMMA_CTRL), 1u, "csrw GAMMA_CTRL");
  expect_eq(m.host_read(CHROMA_DOWN), 0x0123u, "csrw CHROMA_DOWN");
  expect_eq(m.host_read(CHROMA_UP), 0x0123u, "csrw CHROMA_UP");
  expect_eq(m.sreg(2), 1u, "csrr GAMMA_CTRL");
  expect_eq(m.sreg(3), 0u, "csrr GAMMA_ZERO reads 0");
  expect_eq(m.pixel().table(1, 0).zero, 0xabcdu, "csrw GAMMA_ZERO has no effect");

  // a build without the pixel slot
  fbd::Config bare = config;
  bare.has_pixel = false;
  Bench n(bare);
  n.model.host_read(GAMMA_CTRL);
  check(n.model.host_error(), "no pixel slot: GAMMA_CTRL unmapped");
  n.model.host_write(HOST_GAMMA_BASE, 1);
  check(n.model.host_error(), "no pixel slot: window unmapped");
  n.put(0, 0, 0, p_raw(POP_PACKLO, 1, 2, 3));
  n.put(1, s_halt());
  n.go();
  expect_eq(n.model.cause(), CAUSE_ILLEGAL, "no pixel slot: pixel instruction ILLEGAL");
}

// the slot is busy in the issue cycle after a gamma, stalls included
void busy_rule() {
  {
    Bench b;
    b.put(0, 0, 0, p_raw(POP_GAMMA, 1, 2, 0));
    b.put(1, s_li(5, 7), 0, p_raw(POP_PACKLO, 3, 4, 4));
    b.put(2, s_halt());
    b.go();
    expect_eq(b.model.cause(), CAUSE_ILLEGAL, "pixel instruction after a gamma");
    expect_eq(b.model.error_pc(), 1u, "busy fault at the second bundle");
    expect_eq(b.model.sreg(5), 7u, "other slots of the faulting bundle complete");
    bool packed = false;
    for (const fbd::RegWrite &write : b.model.writes()) packed |= write.port == fbd::Port::VrfP && write.index == 3;
    check(!packed, "faulting pack writes nothing");
  }
  {
    Bench b;
    b.put(0, 0, 0, p_raw(POP_GAMMA, 1, 2, 0));
    b.put(1, 0, 0, p_raw(POP_GAMMA, 3, 2, 0));
    b.put(2, s_halt());
    b.go();
    expect_eq(b.model.cause(), CAUSE_ILLEGAL, "gamma after a gamma");
  }
  {
    Bench b;
    b.put(0, 0, 0, p_raw(POP_GAMMA, 1, 2, 0));
    b.put(1, 0, 0, 0x07ffffff);
    b.put(2, 0, 0, p_raw(POP_GAMMA, 3, 2, 0));
    b.put(5, 0, 0, p_raw(POP_UNPACKC, 4, 2, 2));
    b.put(10, s_halt());
    b.go();
    expect_eq(b.model.cause(), CAUSE_NONE, "pixel nop after a gamma, gamma every second bundle");
  }
  {
    Bench b;
    b.csr(CSR_LINE_WIDTH, static_cast<uint32_t>(config.lanes));
    b.put(0, 0, 0, p_raw(POP_GAMMA, 1, 2, 0));
    b.put(1, s_pop(6), 0, p_raw(POP_UP, 3, 4, 0, 0, true));
    b.put(2, s_halt());
    check(b.go() == State::Blocked, "pop stalls after the gamma");
    feed_vector(b, ramp(1, 1));
    b.model.run_until(1000);
    expect_eq(b.model.cause(), CAUSE_ILLEGAL, "stall does not lift the busy cycle");
    expect_eq(b.model.error_pc(), 1u, "busy fault after the stall");
  }
}

// gamma 6, down and up 3, pack and unpack 2
void latencies() {
  struct Case {
    uint32_t pixel;
    int latency;
    const char *name;
  };
  const Case cases[] = {{p_raw(POP_GAMMA, 2, 1, 0), 6, "gamma"},
                        {p_raw(POP_DOWN, 2, 1, 1, 0, true), 3, "down"},
                        {p_raw(POP_UP, 2, 1, 0, 0, true, 1), 3, "up"},
                        {p_raw(POP_PACKHI, 2, 1, 1), 2, "packhi"},
                        {p_raw(POP_UNPACKY, 2, 1, 1), 2, "unpacky"}};
  for (const Case &item : cases) {
    Bench b;
    b.csr(CSR_LINE_WIDTH, static_cast<uint32_t>(config.lanes));
    feed_vector(b, ramp(1, 1));
    b.put(0, s_pop(1), v_bcasti(2, 0x5555));
    b.put(2, 0, 0, item.pixel);
    for (int k = 1; k <= 6; ++k) b.put(2 + k, 0, v_mov(10 + k, 2));
    b.put(10, s_halt());
    b.go();
    std::string name = item.name;
    expect_eq(b.model.cause(), CAUSE_NONE, name + " latency run");
    for (int k = 1; k <= 6; ++k) {
      bool seen = b.model.vreg(10 + k) != std::vector<uint16_t>(config.lanes, 0x5555);
      check(seen == (k >= item.latency), name + " result seen " + std::to_string(k) + " bundles later");
    }
    uint64_t issue = 0;
    for (const fbd::Issue &i : b.model.issues())
      if (i.pc == 2) issue = i.cycle;
    bool logged = false;
    for (const fbd::RegWrite &write : b.model.writes()) {
      if (write.port != fbd::Port::VrfP) continue;
      logged = true;
      expect_eq(write.cycle, issue + item.latency - 1, name + " port P write cycle");
      expect_eq(write.index, 2, name + " port P register");
    }
    check(logged, name + " writes through port P");
  }
}

uint32_t conflict_case(const std::vector<std::pair<uint32_t, std::array<uint64_t, 3>>> &bundles, uint32_t *pc) {
  Bench b;
  b.csr(CSR_LINE_WIDTH, static_cast<uint32_t>(config.lanes));
  feed_vector(b, ramp(1, 1));
  feed_vector(b, ramp(1, 1));
  for (const auto &item : bundles)
    b.put(item.first, item.second[0], item.second[1], static_cast<uint32_t>(item.second[2]));
  b.put(20, s_halt());
  b.go();
  if (pc) *pc = b.model.error_pc();
  return b.model.cause();
}

void port_conflicts() {
  uint64_t gamma5 = p_raw(POP_GAMMA, 5, 1, 0);
  uint32_t pc = 0;
  expect_eq(conflict_case({{0, {0, 0, gamma5}}, {4, {0, 0, p_raw(POP_PACKLO, 6, 1, 1)}}}, &pc),
            CAUSE_WRITE_CONFLICT, "packlo four bundles after a gamma");
  expect_eq(pc, 4u, "the later instruction faults");
  expect_eq(conflict_case({{0, {0, 0, gamma5}}, {3, {0, 0, p_raw(POP_DOWN, 6, 1, 1, 0, true)}}}, &pc),
            CAUSE_WRITE_CONFLICT, "down three bundles after a gamma");
  expect_eq(conflict_case({{0, {0, 0, p_raw(POP_DOWN, 6, 1, 1, 0, true)}}, {1, {0, 0, p_raw(POP_UNPACKC, 7, 1, 1)}}},
                          &pc),
            CAUSE_WRITE_CONFLICT, "unpackc after a down");
  expect_eq(conflict_case({{0, {0, 0, gamma5}}, {2, {0, 0, p_raw(POP_UP, 6, 1, 0, 0, true)}}}, &pc), CAUSE_NONE,
            "up two bundles after a gamma writes a cycle earlier");
  expect_eq(conflict_case({{0, {0, 0, gamma5}}, {4, {0, v_add(5, 1, 1), 0}}}, &pc), CAUSE_WRITE_CONFLICT,
            "vector write to the gamma's register in its cycle");
  expect_eq(pc, 4u, "the vector instruction faults");
  expect_eq(conflict_case({{0, {0, 0, gamma5}}, {4, {0, v_add(6, 1, 1), 0}}}, &pc), CAUSE_NONE,
            "vector write to another register");
  expect_eq(conflict_case({{0, {s_pop(1), 0, 0}}, {1, {0, v_add(5, 1, 1), p_raw(POP_PACKLO, 5, 1, 1)}}}, &pc),
            CAUSE_WRITE_CONFLICT, "pack and vector ALU to one register in one bundle");
  expect_eq(conflict_case({{0, {0, 0, p_raw(POP_PACKLO, 5, 1, 1)}}, {1, {s_pop(5), 0, 0}}}, &pc),
            CAUSE_WRITE_CONFLICT, "pop into the register a pack writes in that cycle");
  expect_eq(pc, 1u, "the pop faults");

  // in one bundle the pixel instruction faults and the vector slot's write is kept
  Bench b;
  b.put(0, 0, v_bcasti(1, 0x4444));
  b.put(2, 0, v_bcasti(5, 0x1111), p_raw(POP_PACKLO, 5, 1, 1));
  b.put(3, s_halt());
  b.go();
  expect_eq(b.model.cause(), CAUSE_WRITE_CONFLICT, "same-bundle conflict");
  expect_lanes(b.model.vreg(5), std::vector<uint16_t>(config.lanes, 0x1111), "vector write kept over the pixel");
}

// down: hand-worked seven-tap half-band on a five-pixel line
void chroma_down() {
  const int lanes = config.lanes;
  Bench b;
  b.csr(CSR_LINE_WIDTH, static_cast<uint32_t>(lanes));
  b.csr(CHROMA_DOWN, down_fields(68, 44, 0, -14, 7));
  feed_vector(b, prefix({100, 200, 300, 400, 500}, 9999));
  feed_vector(b, prefix({-100, -200, -300, -400, -500}, 7777));
  b.put(0, s_pop(1));
  b.put(1, s_pop(2));
  b.put(2, s_wff());
  b.put(3, s_pop(8), 0, p_raw(POP_DOWN, 3, 1, 2, 0, true));
  b.put(4, s_li(1, static_cast<int32_t>(down_fields(2, 0, 0, 0, 0))));
  b.put(5, s_wff());
  b.put(6, 0, v_bcasti(9, 0x3333));
  b.put(8, 0, 0, p_raw(POP_DOWN, 4, 9, 9));
  b.put(9, s_csrw(CHROMA_DOWN, 1), 0, p_raw(POP_DOWN, 5, 9, 9));
  b.put(10, 0, 0, p_raw(POP_DOWN, 6, 9, 9));
  b.put(14, s_halt());

  // the short lines only release the two wff
  check(b.go() == State::Blocked, "down waits for the width change");
  b.csr(CSR_LINE_WIDTH, 5);
  b.feed_containers({1, 2, 3, 4, 5}, true, true);
  check(b.model.run_until(1000) == State::Blocked, "down waits after the line start");
  b.csr(CSR_LINE_WIDTH, 100);
  b.feed_containers({1, 2, 3, 4, 5}, true, true);
  check(b.model.run_until(1000) == State::Halted, "down run halts");
  expect_eq(b.model.cause(), CAUSE_NONE, "down no error");

  std::vector<uint16_t> word_before(lanes);
  for (int i = 0; i < lanes; ++i) word_before[i] = static_cast<uint16_t>(i % 2 ? -100 : 100);
  word_before[lanes - 2] = 89;
  word_before[lanes - 1] = static_cast<uint16_t>(-89);
  expect_lanes(b.model.vreg(3), word_before, "line start gives word -1");

  std::vector<uint16_t> word0(lanes);
  const int cb[4] = {102, 300, 498, 511};
  const int cr[4] = {-102, -300, -498, -511};
  for (int i = 0; i < lanes / 2; ++i) {
    word0[2 * i] = static_cast<uint16_t>(i < 4 ? cb[i] : 500);
    word0[2 * i + 1] = static_cast<uint16_t>(i < 4 ? cr[i] : -500);
  }
  expect_lanes(b.model.vreg(4), word0, "word 0 of a five-pixel line, width sampled at line start");
  expect_lanes(b.model.vreg(5), repeat({500, -500}), "edge replicated past the width");
  expect_lanes(b.model.vreg(6), repeat({1000, -1000}), "CHROMA_DOWN read in the issue cycle");
}

// a line start samples LINE_WIDTH above MAX_LINE as MAX_LINE, so the last pixel of a full line is replicated
std::vector<uint16_t> down_last_word(uint32_t line_width) {
  const int words = config.max_line / config.lanes;
  Bench b;
  b.csr(CSR_LINE_WIDTH, line_width);
  b.csr(CHROMA_DOWN, down_fields(68, 44, 0, -14, 7));
  for (int word = 0; word <= words; ++word) {
    b.put(static_cast<uint32_t>(3 * word), 0, v_bcasti(1, static_cast<uint32_t>(100 + 100 * word)));
    b.put(static_cast<uint32_t>(3 * word + 2), 0, 0, p_raw(POP_DOWN, 2, 1, 1, 0, word == 0));
  }
  b.put(static_cast<uint32_t>(3 * words + 6), s_halt());
  b.go();
  return b.model.vreg(2);
}

void chroma_width_clamp() {
  std::vector<uint16_t> at_max = down_last_word(static_cast<uint32_t>(config.max_line));
  expect_lanes(down_last_word(0x3fff), at_max, "down samples LINE_WIDTH 16383 as MAX_LINE");
  expect_lanes(down_last_word(static_cast<uint32_t>(config.max_line) + 1), at_max,
               "down samples LINE_WIDTH MAX_LINE + 1 as MAX_LINE");
  check(at_max[config.lanes - 1] != 0, "last word of a full line replicates its last pixel");
}

// down on a ramp two words long, interior exact, and saturation
void chroma_down_ramp() {
  const int lanes = config.lanes;
  const int width = lanes + 3;
  Bench b;
  b.csr(CSR_LINE_WIDTH, static_cast<uint32_t>(lanes));
  b.csr(CHROMA_DOWN, down_fields(68, 44, 0, -14, 7));
  feed_vector(b, ramp(0, 10));
  feed_vector(b, ramp(10 * lanes, 10));
  feed_vector(b, ramp(5, 0));
  feed_vector(b, ramp(-6, 0));
  b.put(0, s_pop(1));
  b.put(1, s_pop(2));
  b.put(2, s_pop(7));
  b.put(3, s_pop(8));
  b.put(4, s_wff());
  b.put(5, 0, 0, p_raw(POP_DOWN, 3, 1, 1, 0, true));
  b.put(6, 0, 0, p_raw(POP_DOWN, 4, 2, 2));
  b.put(7, 0, 0, p_raw(POP_DOWN, 5, 7, 7));
  b.put(8, s_li(1, static_cast<int32_t>(down_fields(127, 0, 0, 0, 0))));
  b.put(9, s_csrw(CHROMA_DOWN, 1));
  b.put(10, 0, 0, p_raw(POP_DOWN, 6, 1, 1, 0, true));
  b.put(11, s_li(2, 30000), v_bcasti(9, 0));
  b.put(13, 0, v_bcast(10, 2));
  b.put(15, 0, v_sub(11, 9, 10));
  b.put(17, 0, 0, p_raw(POP_DOWN, 12, 10, 11, 0, true));
  b.put(22, s_halt());
  check(b.go() == State::Blocked, "ramp waits for the width");
  b.csr(CSR_LINE_WIDTH, static_cast<uint32_t>(width));
  feed_vector(b, ramp(1, 1), true);
  check(b.model.run_until(1000) == State::Halted, "ramp halts");

  // interior pixels of a ramp come out exactly; ends worked by hand
  std::vector<uint16_t> word0(lanes);
  for (int i = 0; i < lanes / 2; ++i) word0[2 * i] = word0[2 * i + 1] = static_cast<uint16_t>(20 * i);
  word0[0] = word0[1] = 0;
  word0[2] = word0[3] = 19;
  expect_lanes(b.model.vreg(4), word0, "ramp word 0");

  // word 1 holds the last three pixels, 10 P up to P = width - 1
  std::vector<uint16_t> word1(lanes);
  auto e = [&](int p) { return 10 * std::min(std::max(p, 0), width - 1); };
  for (int i = 0; i < lanes / 2; ++i) {
    int p = lanes + 2 * i;
    int total = 68 * e(p) + 44 * (e(p - 1) + e(p + 1)) - 14 * (e(p - 3) + e(p + 3));
    word1[2 * i] = word1[2 * i + 1] = static_cast<uint16_t>((total + 64) >> 7);
  }
  expect_lanes(b.model.vreg(5), word1, "ramp word 1 at the right edge");
  expect_lanes(b.model.vreg(12), repeat({32767, -32768}), "down saturates");
}

// up: hand-worked four-tap interpolation with separate Cb and Cr line states
void chroma_up() {
  const int lanes = config.lanes;
  Bench b;
  b.csr(CSR_LINE_WIDTH, 8);
  b.csr(CHROMA_UP, up_fields(9, -1, 4));
  b.csr(CSR_LINE_WIDTH, static_cast<uint32_t>(lanes));
  feed_vector(b, prefix({100, -100, 200, -200, 400, -400, 800, -800}, 5555));
  b.put(0, s_pop(1));
  b.put(1, s_wff());
  b.put(2, 0, 0, p_raw(POP_UP, 3, 1, 0, 0, true, 0));
  b.put(3, 0, 0, p_raw(POP_UP, 4, 1, 0, 0, true, 1));
  b.put(4, 0, 0, p_raw(POP_UP, 5, 9, 0, 0, false, 0));
  b.put(5, 0, 0, p_raw(POP_UP, 6, 9, 0, 0, false, 1));
  b.put(10, s_halt());
  check(b.go() == State::Blocked, "up waits for the width");
  b.csr(CSR_LINE_WIDTH, 8);
  feed_vector(b, ramp(1, 1), true);
  check(b.model.run_until(1000) == State::Halted, "up run halts");
  expect_eq(b.model.cause(), CAUSE_NONE, "up no error");

  std::vector<uint16_t> cb_before(lanes, 100);
  std::vector<uint16_t> cr_before(lanes, static_cast<uint16_t>(-100));
  cb_before[lanes - 1] = 94;
  cr_before[lanes - 1] = static_cast<uint16_t>(-94);
  expect_lanes(b.model.vreg(3), cb_before, "up Cb word -1");
  expect_lanes(b.model.vreg(4), cr_before, "up Cr word -1");

  const int cb[8] = {100, 138, 200, 281, 400, 613, 800, 825};
  const int cr[8] = {-100, -137, -200, -281, -400, -612, -800, -825};
  std::vector<uint16_t> cb_word(lanes, 800);
  std::vector<uint16_t> cr_word(lanes, static_cast<uint16_t>(-800));
  for (int i = 0; i < 8; ++i) {
    cb_word[i] = static_cast<uint16_t>(cb[i]);
    cr_word[i] = static_cast<uint16_t>(cr[i]);
  }
  expect_lanes(b.model.vreg(5), cb_word, "up Cb word 0");
  expect_lanes(b.model.vreg(6), cr_word, "up Cr word 0");

  Bench s;
  s.csr(CSR_LINE_WIDTH, static_cast<uint32_t>(lanes));
  s.csr(CHROMA_UP, up_fields(127, 0, 0));
  feed_vector(s, repeat({30000, -30000}));
  s.put(0, s_pop(1));
  s.put(1, 0, 0, p_raw(POP_UP, 2, 1, 0, 0, true, 0));
  s.put(2, 0, 0, p_raw(POP_UP, 3, 1, 0, 0, true, 1));
  s.put(3, 0, 0, p_raw(POP_UP, 2, 1, 0, 0, false, 0));
  s.put(4, 0, 0, p_raw(POP_UP, 3, 1, 0, 0, false, 1));
  s.put(10, s_halt());
  s.go();
  expect_lanes(s.model.vreg(2), repeat({30000, 32767}), "up saturates high");
  expect_lanes(s.model.vreg(3), repeat({-30000, -32768}), "up saturates low");
}

void pack_unpack() {
  const int lanes = config.lanes;
  Bench b;
  b.csr(CSR_LINE_WIDTH, static_cast<uint32_t>(lanes));
  feed_vector(b, ramp(0, 1));
  feed_vector(b, ramp(0x100, 1));
  b.put(0, s_pop(1));
  b.put(1, s_pop(2));
  b.put(2, 0, 0, p_raw(POP_PACKLO, 3, 1, 2));
  b.put(3, 0, 0, p_raw(POP_PACKHI, 4, 1, 2));
  b.put(5, 0, 0, p_raw(POP_UNPACKY, 5, 3, 4));
  b.put(6, 0, 0, p_raw(POP_UNPACKC, 6, 3, 4));
  b.put(8, s_halt());
  b.go();
  std::vector<uint16_t> low(lanes);
  std::vector<uint16_t> high(lanes);
  for (int i = 0; i < lanes / 2; ++i) {
    low[2 * i] = static_cast<uint16_t>(i);
    low[2 * i + 1] = static_cast<uint16_t>(0x100 + i);
    high[2 * i] = static_cast<uint16_t>(lanes / 2 + i);
    high[2 * i + 1] = static_cast<uint16_t>(0x100 + lanes / 2 + i);
  }
  expect_lanes(b.model.vreg(3), low, "packlo");
  expect_lanes(b.model.vreg(4), high, "packhi");
  expect_lanes(b.model.vreg(5), ramp(0, 1), "unpacky returns Y");
  expect_lanes(b.model.vreg(6), ramp(0x100, 1), "unpackc returns CbCr");
}

void pixel_resets() {
  Bench b;
  fill_table(b, 1, 700, 701);
  b.csr(GAMMA_CTRL, 1);
  b.csr(CSR_LINE_WIDTH, static_cast<uint32_t>(config.lanes));
  feed_vector(b, ramp(1, 1), true);
  b.put(0, s_pop(1));
  b.put(1, s_li(1, 1));
  b.put(2, s_csrw(GAMMA_CTRL, 1), 0, p_raw(POP_GAMMA, 2, 1, 0, 1));
  b.put(3, s_wff());
  b.put(10, s_halt());
  check(b.go() == State::Blocked, "gamma in flight at the reset");
  b.csr(CSR_CTRL, 1u << CTRL_CORE_RESET);
  fill_table(b, 1, 800, 801);
  b.csr(CSR_CTRL, 0);
  bool written = false;
  for (const fbd::RegWrite &write : b.model.writes()) written |= write.port == fbd::Port::VrfP;
  check(!written, "core soft reset drops the gamma in flight");
  expect_eq(b.model.host_read(GAMMA_STATUS), 1u, "core soft reset keeps the bank");
  expect_eq(b.model.host_read(GAMMA_CTRL), 1u, "core soft reset keeps ARM");
  expect_eq(b.model.pixel().table(0, 1).base[5], 800u, "shadow writes taken during a core soft reset");
  expect_eq(b.model.pixel().table(1, 1).base[5], 700u, "core soft reset keeps the active tables");

  // a host halt lets the gamma in flight finish
  Bench h;
  h.put(0, 0, v_bcasti(1, 3));
  h.put(2, 0, 0, p_raw(POP_GAMMA, 2, 1, 0));
  h.put(3, s_wfl());
  h.go();
  h.csr(CSR_CTRL, 1u << CTRL_HALT);
  written = false;
  for (const fbd::RegWrite &write : h.model.writes()) written |= write.port == fbd::Port::VrfP && write.index == 2;
  check(written, "gamma in flight completes after a host halt");
}

}  // namespace

void test_pixel() {
  gamma_formula();
  gamma_swap();
  gamma_no_swap();
  gamma_registers();
  busy_rule();
  latencies();
  port_conflicts();
  chroma_down();
  chroma_down_ramp();
  chroma_up();
  chroma_width_clamp();
  pack_unpack();
  pixel_resets();
}

}  // namespace selftest
