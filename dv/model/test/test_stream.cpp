#include "selftest.h"

namespace selftest {

using namespace fbd::enc;
using State = fbd::Model::State;

namespace {

std::vector<uint16_t> ramp(int count, uint16_t base) {
  std::vector<uint16_t> values(count);
  for (int i = 0; i < count; ++i) values[i] = static_cast<uint16_t>(base + i);
  return values;
}

std::vector<uint16_t> lanes_of(const std::vector<uint16_t> &values, int first, int count) {
  std::vector<uint16_t> lanes(config.lanes, 0);
  for (int i = 0; i < config.lanes && i < count; ++i) lanes[i] = values[first + i];
  return lanes;
}

void pops(Bench &b, int count) {
  for (int i = 0; i < count; ++i) b.put(static_cast<uint32_t>(i), s_pop(1 + i));
  b.put(static_cast<uint32_t>(count), s_halt());
}

void components() {
  const int lanes = config.lanes;
  const int width = lanes + 3;
  Bench b;
  b.csr(CSR_IN_FORMAT, 3);
  b.csr(CSR_LINE_WIDTH, static_cast<uint32_t>(width));
  std::vector<uint16_t> containers = ramp(3 * width, 0x100);
  b.feed_containers(containers, true, true);
  pops(b, 6);
  check(b.go() == State::Halted, "three components run");
  for (int group = 0; group < 2; ++group) {
    for (int k = 0; k < 3; ++k) {
      std::vector<uint16_t> want(lanes, 0);
      for (int i = 0; i < lanes; ++i) {
        int p = lanes * group + i;
        if (p < width) want[i] = containers[3 * p + k];
      }
      expect_lanes(b.model.vreg(1 + 3 * group + k), want,
                   "group " + std::to_string(group) + " component " + std::to_string(k));
    }
  }
  expect_eq(b.model.error_status(), 0u, "exact line has no error");
  expect_eq(b.model.host_read(CSR_STREAM_STATUS) & 0x7f, 0u, "line consumed");
}

void four_components() {
  const int lanes = config.lanes;
  Bench b;
  b.csr(CSR_IN_FORMAT, 4);
  b.csr(CSR_LINE_WIDTH, static_cast<uint32_t>(lanes));
  std::vector<uint16_t> containers = ramp(4 * lanes, 0x2000);
  b.feed_containers(containers, false, true);
  pops(b, 4);
  b.go();
  for (int k = 0; k < 4; ++k) {
    std::vector<uint16_t> want(lanes);
    for (int i = 0; i < lanes; ++i) want[i] = containers[4 * i + k];
    expect_lanes(b.model.vreg(1 + k), want, "four components, component " + std::to_string(k));
  }
}

// the tlast beat carries its own containers, the beats after it read 0
void short_line() {
  const int lanes = config.lanes;
  Bench b;
  b.csr(CSR_LINE_WIDTH, static_cast<uint32_t>(2 * lanes));
  std::vector<uint16_t> line_a = ramp(lanes + 8, 0x300);
  for (int i = lanes + 3; i < lanes + 8; ++i) line_a[i] = 0xdead;
  b.feed_containers(line_a, false, true);
  std::vector<uint16_t> line_b = ramp(2 * lanes, 0x500);
  b.feed_containers(line_b, false, true);
  pops(b, 4);
  b.go();
  expect_lanes(b.model.vreg(1), lanes_of(line_a, 0, lanes), "short line first group");
  std::vector<uint16_t> tail(lanes, 0);
  for (int i = 0; i < 8; ++i) tail[i] = line_a[lanes + i];
  expect_lanes(b.model.vreg(2), tail, "short line tail beat");
  expect_lanes(b.model.vreg(3), lanes_of(line_b, 0, lanes), "next line after a short line");
  expect_lanes(b.model.vreg(4), lanes_of(line_b, lanes, lanes), "next line second group");
  expect_eq(b.model.error_status(), 1u << ERROR_LINE_SHORT, "LINE_SHORT");
  check(b.model.irq_status() & (1u << IRQ_STREAM_ERROR), "stream error irq");
}

void short_line_before_group() {
  const int lanes = config.lanes;
  Bench b;
  b.csr(CSR_LINE_WIDTH, static_cast<uint32_t>(3 * lanes));
  std::vector<uint16_t> line_a = ramp(lanes, 0x300);
  b.feed_containers(line_a, false, true);
  std::vector<uint16_t> line_b = ramp(3 * lanes, 0x600);
  b.feed_containers(line_b, false, true);
  pops(b, 6);
  check(b.go() == State::Halted, "zero groups of a short line do not wait");
  expect_lanes(b.model.vreg(1), line_a, "short line of one group");
  expect_lanes(b.model.vreg(2), splat(0), "missing group reads 0");
  expect_lanes(b.model.vreg(3), splat(0), "second missing group reads 0");
  expect_lanes(b.model.vreg(4), lanes_of(line_b, 0, lanes), "following line intact");
  expect_lanes(b.model.vreg(6), lanes_of(line_b, 2 * lanes, lanes), "following line last group");
}

void long_line() {
  const int lanes = config.lanes;
  Bench b;
  b.csr(CSR_LINE_WIDTH, static_cast<uint32_t>(lanes));
  std::vector<uint16_t> line_a = ramp(lanes + 16, 0x700);
  b.feed_containers(line_a, false, true);
  std::vector<uint16_t> line_b = ramp(lanes, 0x900);
  b.feed_containers(line_b, false, true);
  pops(b, 2);
  b.go();
  expect_lanes(b.model.vreg(1), lanes_of(line_a, 0, lanes), "long line first group");
  expect_lanes(b.model.vreg(2), line_b, "beats up to tlast discarded");
  expect_eq(b.model.error_status(), 1u << ERROR_LINE_LONG, "LINE_LONG");
}

void start_of_frame_mid_line() {
  const int lanes = config.lanes;
  Bench b;
  b.csr(CSR_LINE_WIDTH, static_cast<uint32_t>(2 * lanes));
  std::vector<uint16_t> line_a = ramp(16, 0xa00);
  b.feed_containers(line_a, true, false);
  std::vector<uint16_t> line_b = ramp(2 * lanes, 0xb00);
  b.feed_containers(line_b, true, true);
  pops(b, 4);
  b.go();
  expect_lanes(b.model.vreg(1), lanes_of(line_a, 0, 16), "line cut by tuser");
  expect_lanes(b.model.vreg(2), splat(0), "rest of the cut line reads 0");
  expect_lanes(b.model.vreg(3), lanes_of(line_b, 0, lanes), "tuser beat starts the next line");
  expect_lanes(b.model.vreg(4), lanes_of(line_b, lanes, lanes), "next line second group");
  expect_eq(b.model.error_status(), 1u << ERROR_LINE_SHORT, "tuser mid-line is a short line");
}

void wait_for_frame() {
  const int lanes = config.lanes;
  Bench b;
  b.csr(CSR_LINE_WIDTH, static_cast<uint32_t>(lanes));
  b.feed_containers(ramp(24, 0xc00), false, false);
  b.put(0, s_wff());
  b.put(1, s_pop(1));
  b.put(2, s_halt());
  check(b.go() == State::Blocked, "wff blocks without a frame start");
  std::vector<uint16_t> frame = ramp(lanes, 0xd00);
  b.feed_containers(frame, true, true);
  check(b.model.run_until(1000) == State::Halted, "wff releases at tuser");
  expect_lanes(b.model.vreg(1), frame, "beats before the frame discarded");
}

void wait_for_line() {
  const int lanes = config.lanes;
  const int beats = lanes / 8;
  Bench b;
  b.csr(CSR_LINE_WIDTH, static_cast<uint32_t>(lanes));
  b.csr(CSR_WFL_THRESHOLD, static_cast<uint32_t>(beats));
  b.csr(CSR_OUT_WIDTH, static_cast<uint32_t>(lanes));
  b.put(0, s_wfl());
  b.put(1, s_pop(1));
  b.put(2, s_push(1, true, false));
  b.put(3, s_j(0));
  std::vector<uint16_t> line = ramp(lanes, 0xe00);
  std::vector<uint16_t> first(line.begin(), line.begin() + 8 * (beats - 1));
  b.feed_containers(first, false, false);
  check(b.go() == State::Blocked, "wfl below threshold blocks");
  expect_eq(b.model.cycle(), 0u, "stream stall costs no model time");
  check(b.model.host_read(CSR_STATUS) & (1u << STATUS_WAITING), "waiting status");
  fbd::Beat tail;
  for (int k = 0; k < 8; ++k) tail.data[k] = line[8 * (beats - 1) + k];
  tail.last = true;
  b.model.feed(tail);
  b.feed_containers(ramp(lanes, 0xf00), false, true);
  check(b.model.run_until(1000) == State::Blocked, "two lines then wfl blocks");
  expect_pcs(b.model, {0, 1, 2, 3, 4, 5, 0, 1, 2, 3, 4, 5}, "line loop issue order");
  expect_eq(b.model.line_cycles(), 6u, "LINE_CYCLES from release to the next wfl");
  check(b.model.irq_status() & (1u << IRQ_LINE), "line irq");
  expect_eq(b.model.output().size(), static_cast<size_t>(2 * beats), "one vector pushed per line");

  // threshold zero releases at once, a tlast releases below the threshold
  Bench c;
  c.csr(CSR_WFL_THRESHOLD, 100);
  c.put(0, s_wfl());
  c.put(1, s_nop());
  c.put(2, s_halt());
  c.feed_containers(ramp(8, 1), false, true);
  check(c.go() == State::Halted, "tlast releases wfl");
  expect_eq(c.model.line_cycles(), 0u, "a halt leaves the line count unchanged");

  Bench d;
  d.csr(CSR_WFL_THRESHOLD, 3);
  d.put(0, s_wfl());
  d.put(1, s_halt());
  d.feed_containers(ramp(16, 1), false, false);
  check(d.go() == State::Blocked, "two beats under a threshold of three");
  d.feed_containers(ramp(8, 1), false, false);
  check(d.model.run_until(100) == State::Halted, "three beats meet a threshold of three");
}

// A run that ends while a line is counted leaves LINE_CYCLES at the last completed line, and so does the first
// wfl of the next run.
void line_count_across_runs() {
  enum class Ending { Halt, HostHalt, Error, CoreReset };
  const std::pair<Ending, std::string> endings[] = {{Ending::Halt, "halt"},
                                                    {Ending::HostHalt, "host halt"},
                                                    {Ending::Error, "program error"},
                                                    {Ending::CoreReset, "core soft reset"}};
  for (const auto &ending : endings) {
    const std::string tag = "line count across a " + ending.second + ": ";
    Bench b;
    b.csr(CSR_WFL_THRESHOLD, 0);

    // first run, eleven cycles from the first release to the second wfl
    b.put(0, s_wfl());
    b.put(11, s_wfl());
    if (ending.first == Ending::Halt) b.put(15, s_halt());
    if (ending.first == Ending::Error) b.put(15, s_raw(0x3f, 0, 0, 0, 0, 0, 0));
    if (ending.first == Ending::HostHalt || ending.first == Ending::CoreReset) b.put(12, s_j(12));

    // second run, six cycles from its first release to its second wfl
    b.put(100, s_wfl());
    b.put(103, s_csrr(1, CSR_LINE_CYCLES));
    b.put(106, s_wfl());
    b.put(107, s_halt());

    State state = b.go(0, 60);
    if (ending.first == Ending::HostHalt) {
      check(state == State::Running, tag + "still running before the host halt");
      b.csr(CSR_CTRL, 1u << CTRL_HALT);
    } else if (ending.first == Ending::CoreReset) {
      check(state == State::Running, tag + "still running before the reset");
      b.csr(CSR_CTRL, 1u << CTRL_CORE_RESET);
      b.csr(CSR_CTRL, 0);
    } else {
      check(state == State::Halted, tag + "first run halts");
    }
    check(b.model.halted(), tag + "core halted after the first run");
    expect_eq(b.model.line_cycles(), 11u, tag + "LINE_CYCLES after the first run");
    expect_eq(b.model.cause(), ending.first == Ending::Error ? CAUSE_ILLEGAL : CAUSE_NONE, tag + "CAUSE");

    check(b.go(100, 1000) == State::Halted, tag + "second run halts");
    expect_eq(b.model.sreg(1), 11u, tag + "LINE_CYCLES after the first wfl of the second run");
    expect_eq(b.model.line_cycles(), 6u, tag + "LINE_CYCLES after the second wfl of the second run");
    expect_eq(b.model.cause(), CAUSE_NONE, tag + "CAUSE cleared by the run");
    expect_eq(b.model.error_pc(), 0u, tag + "ERROR_PC cleared by the run");
  }
}

void push_trim() {
  const int lanes = config.lanes;
  struct Case {
    int out_width;
    int beats;
  };
  for (Case c : {Case{2 * lanes + 5, 1}, Case{2 * lanes + 9, 2}, Case{2 * lanes, lanes / 8}, Case{1, 1}}) {
    Bench b;
    b.csr(CSR_LINE_WIDTH, static_cast<uint32_t>(lanes));
    b.csr(CSR_OUT_WIDTH, static_cast<uint32_t>(c.out_width));
    std::vector<uint16_t> line = ramp(lanes, 0x1000);
    b.feed_containers(line, false, true);
    b.put(0, s_pop(1));
    b.put(1, s_push(1, false, true));
    b.put(2, s_push(1, true, false));
    b.put(3, s_halt());
    b.go();
    const std::vector<fbd::Beat> &out = b.model.output();
    std::string tag = "out width " + std::to_string(c.out_width) + ": ";
    expect_eq(out.size(), static_cast<size_t>(lanes / 8 + c.beats), tag + "beats");
    if (out.size() != static_cast<size_t>(lanes / 8 + c.beats)) continue;
    check(out[0].user && !out[0].last, tag + "start of frame on the first beat");
    bool flags = true;
    bool data = true;
    for (size_t j = 0; j < out.size(); ++j) {
      size_t beat = j < static_cast<size_t>(lanes / 8) ? j : j - lanes / 8;
      bool last = j == out.size() - 1;
      flags = flags && out[j].last == last && out[j].user == (j == 0);
      for (int k = 0; k < 8; ++k) data = data && out[j].data[k] == line[8 * beat + k];
    }
    check(flags, tag + "tlast only on the last kept beat");
    check(data, tag + "lane 0 first");
  }
}

void blocked_pop() {
  Bench b;
  b.csr(CSR_LINE_WIDTH, static_cast<uint32_t>(config.lanes));
  b.put(0, s_li(1, 1));
  b.put(1, s_pop(2));
  b.put(2, s_halt());
  check(b.go() == State::Blocked, "pop blocks without input");
  b.feed_containers(ramp(config.lanes, 0x40), false, true);
  check(b.model.run_until(100) == State::Halted, "pop resumes");
  check(b.model.issues().size() == 3 && b.model.issues()[1].cycle == 1, "pop issues on the next model cycle");
}

// each line keeps the LINE_WIDTH of its first beat's arrival, whenever it is popped, and 0 frames one pixel
void width_per_line() {
  const int lanes = config.lanes;
  const int wide = 2 * lanes + 5;
  const int narrow = lanes - 1;
  Bench b;
  b.csr(CSR_LINE_WIDTH, static_cast<uint32_t>(wide));
  std::vector<uint16_t> first = ramp(wide, 0x100);
  std::vector<uint16_t> second = ramp(wide, 0x400);
  std::vector<uint16_t> third = ramp(narrow, 0x700);
  b.feed_containers(first, true, true);
  b.feed_containers(second, false, true);
  b.csr(CSR_LINE_WIDTH, static_cast<uint32_t>(narrow));
  b.feed_containers(third, false, true);
  b.csr(CSR_LINE_WIDTH, 0);
  b.feed_containers({0x7ff}, false, true);
  b.csr(CSR_LINE_WIDTH, static_cast<uint32_t>(wide));
  pops(b, 8);
  check(b.go() == State::Halted, "width per line runs");
  expect_lanes(b.model.vreg(3), lanes_of(first, 2 * lanes, 5), "first line ends after its third group");
  expect_lanes(b.model.vreg(6), lanes_of(second, 2 * lanes, 5), "held line keeps the width of its first beat");
  expect_lanes(b.model.vreg(7), lanes_of(third, 0, narrow), "next line takes the new width as one group");
  expect_lanes(b.model.vreg(8), lanes_of({0x7ff}, 0, 1), "width 0 frames one pixel");
  expect_eq(b.model.error_status(), 0u, "no short or long line");
}

}  // namespace

void test_stream() {
  components();
  four_components();
  short_line();
  short_line_before_group();
  long_line();
  start_of_frame_mid_line();
  wait_for_frame();
  wait_for_line();
  line_count_across_runs();
  push_trim();
  blocked_pop();
  width_per_line();
}

}  // namespace selftest
