#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vfbd_stream_in.h"
#include "verilated.h"
#include "../../coverage/fbd_coverage.h"

namespace {

constexpr int kLanes = TB_LANES;
constexpr int kContainers = 8;
constexpr int kFifoDepth = 64;
constexpr int kMaxReported = 8;
constexpr uint64_t kCycleLimit = 100000;
constexpr int kMaxLine = 4096;

// line width as every unit samples it
int clamp_width(int width) { return std::min(std::max(width, 1), kMaxLine); }

struct Beat {
  uint16_t data[kContainers];
  bool last = false;
  bool user = false;
};

// expected groups, built from the beat list by the rules of the reference manual
struct Group {
  std::vector<std::vector<uint16_t>> components;
  bool frame_start = false;
  int beats = 0;
  bool has_last = false;
};

struct BeatOutcome {
  bool kept = false;
  bool line_short = false;
  bool line_long = false;
};

class Framer {
 public:
  Framer(int components, int width) : components_(components), register_width_(width) {}

  // register_width is LINE_WIDTH in the cycle of the beat's handshake, taken at a line's first beat
  BeatOutcome feed(const Beat& beat, int register_width = -1) {
    BeatOutcome outcome;
    if (discarding_) {
      if (beat.user) {
        discarding_ = false;
      } else {
        if (beat.last) discarding_ = false;
        return outcome;
      }
    }
    if (beat.user && in_line_) {
      outcome.line_short = true;
      finish_line();
    }
    if (!in_line_) {
      in_line_ = true;
      width_ = clamp_width(register_width >= 0 ? register_width : register_width_);
      line_beats_ = (width_ * components_ + kContainers - 1) / kContainers;
      line_.clear();
      line_user_ = beat.user;
      line_last_index_ = -1;
    }
    outcome.kept = true;
    line_.push_back(beat);
    if (beat.last) {
      line_last_index_ = static_cast<int>(line_.size()) - 1;
      if (static_cast<int>(line_.size()) < line_beats_) outcome.line_short = true;
      finish_line();
    } else if (static_cast<int>(line_.size()) == line_beats_) {
      outcome.line_long = true;
      finish_line();
      discarding_ = true;
    }
    return outcome;
  }

  std::deque<Group>& groups() { return groups_; }

 private:
  void finish_line() {
    in_line_ = false;
    const int group_containers = kLanes * components_;
    const int group_beats = group_containers / kContainers;
    const int groups = (width_ + kLanes - 1) / kLanes;
    for (int g = 0; g < groups; g++) {
      Group group;
      group.frame_start = (g == 0) && line_user_;
      group.components.assign(components_, std::vector<uint16_t>(kLanes, 0));
      for (int lane = 0; lane < kLanes; lane++) {
        const int pixel = g * kLanes + lane;
        if (pixel >= width_) continue;
        for (int k = 0; k < components_; k++) {
          const int container = pixel * components_ + k;
          const int beat = container / kContainers;
          if (beat < static_cast<int>(line_.size())) {
            group.components[k][lane] = line_[beat].data[container % kContainers];
          }
        }
      }
      const int first = g * group_beats;
      const int received = static_cast<int>(line_.size());
      group.beats = std::max(0, std::min(received, first + group_beats) - first);
      group.has_last = line_last_index_ >= first && line_last_index_ < first + group_beats;
      groups_.push_back(group);
    }
  }

  int components_;
  int register_width_;
  int width_ = 1;
  int line_beats_ = 1;
  bool in_line_ = false;
  bool discarding_ = false;
  bool line_user_ = false;
  int line_last_index_ = -1;
  std::vector<Beat> line_;
  std::deque<Group> groups_;
};

// stimulus streams
enum class LineKind { Normal, Short, Long, LongNoLast, MissingLast, UserMidLine };

class StreamBuilder {
 public:
  StreamBuilder(std::mt19937& rng, int components, int width)
      : rng_(rng), components_(components), width_(width) {
    line_beats_ = (width_ * components_ + kContainers - 1) / kContainers;
  }

  void line(LineKind kind, bool frame_start) {
    int count = line_beats_;
    bool last_at_end = true;
    switch (kind) {
      case LineKind::Normal:
        break;
      case LineKind::Short:
        count = 1 + static_cast<int>(rng_() % std::max(1, line_beats_ - 1));
        count = std::min(count, line_beats_ - 1);
        count = std::max(count, 1);
        break;
      case LineKind::Long:
        count = line_beats_ + 1 + static_cast<int>(rng_() % 5);
        break;
      case LineKind::LongNoLast:
        count = line_beats_ + 1 + static_cast<int>(rng_() % 5);
        last_at_end = false;
        break;
      case LineKind::MissingLast:
        last_at_end = false;
        break;
      case LineKind::UserMidLine:
        count = std::max(1, static_cast<int>(rng_() % std::max(1, line_beats_ - 1)));
        last_at_end = false;
        break;
    }
    for (int i = 0; i < count; i++) {
      Beat beat;
      for (auto& value : beat.data) value = static_cast<uint16_t>(rng_());
      beat.user = frame_start && i == 0;
      beat.last = last_at_end && i == count - 1;
      beats_.push_back(beat);
    }
  }

  void garbage(int count) {
    for (int i = 0; i < count; i++) {
      Beat beat;
      for (auto& value : beat.data) value = static_cast<uint16_t>(rng_());
      beat.last = (rng_() % 4) == 0;
      beats_.push_back(beat);
    }
  }

  void frame(int lines) {
    for (int l = 0; l < lines; l++) line(LineKind::Normal, l == 0);
  }

  std::vector<Beat>& beats() { return beats_; }
  int line_beats() const { return line_beats_; }

 private:
  std::mt19937& rng_;
  int components_;
  int width_;
  int line_beats_;
  std::vector<Beat> beats_;
};

struct Scenario {
  std::string name;
  int components = 1;
  int in_format = 1;
  int width = kLanes;
  int threshold = 0;
  std::vector<Beat> beats;
  double source_rate = 0.7;
  double pop_rate = 0.7;
  std::vector<int> wff_after_pops;
  int wff_delay = 0;
  bool wfl_gate = false;
  int groups_per_line = 1;
  int reset_after_cycles = -1;
  // LINE_WIDTH while each beat is offered, random in the cycles between beats
  std::vector<int> beat_widths;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context)
      : context_(context), top_(std::make_unique<Vfbd_stream_in>(context)) {
    // start high so the reset sees a falling edge
    top_->clk = 0;
    top_->rst_n = 1;
    top_->test_mode = 0;
    idle();
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
  }

  ~Bench() {
    top_->final();
    fbd::write_coverage(top_->contextp());
  }

  Vfbd_stream_in* top() { return top_.get(); }

  void idle() {
    top_->s_axis_tvalid = 0;
    top_->s_axis_tlast = 0;
    top_->s_axis_tuser = 0;
    for (int w = 0; w < 4; w++) top_->s_axis_tdata[w] = 0;
    top_->scalar_stream_in_pop_e = 0;
    top_->scalar_stream_in_wff_wait = 0;
  }

  void drive_beat(const Beat& beat) {
    top_->s_axis_tvalid = 1;
    for (int w = 0; w < 4; w++) {
      top_->s_axis_tdata[w] =
          static_cast<uint32_t>(beat.data[2 * w]) | (static_cast<uint32_t>(beat.data[2 * w + 1]) << 16);
    }
    top_->s_axis_tlast = beat.last;
    top_->s_axis_tuser = beat.user;
  }

  uint16_t pop_lane(int lane) const {
    const uint32_t word = top_->stream_in_scalar_pop_data[lane / 2];
    return static_cast<uint16_t>((lane % 2) ? (word >> 16) : word);
  }

  void tick() {
    top_->clk = 1;
    context_->timeInc(1);
    top_->eval();
    top_->clk = 0;
    context_->timeInc(1);
    top_->eval();
    cycle_++;
  }

  void reset(int cycles) {
    top_->rst_n = 0;
    idle();
    top_->eval();
    for (int i = 0; i < cycles; i++) tick();
    top_->rst_n = 1;
    top_->eval();
  }

  uint64_t cycle() const { return cycle_; }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vfbd_stream_in> top_;
  uint64_t cycle_ = 0;
};

class Result {
 public:
  explicit Result(std::string name) : name_(std::move(name)) {}

  template <typename... Args>
  void fail(const char* format, Args... args) {
    if (errors_ < kMaxReported) {
      std::printf("stream_in LANES=%d %s: error: ", kLanes, name_.c_str());
      std::printf(format, args...);
      std::printf("\n");
    }
    errors_++;
  }

  bool passed() const { return errors_ == 0; }

 private:
  std::string name_;
  int errors_ = 0;
};

// one scenario against the model, true when nothing mismatched
bool run_scenario(Bench& bench, const Scenario& scenario, uint32_t seed, int* pop_stalls = nullptr) {
  Result result(scenario.name);
  std::mt19937 rng(seed);
  auto* top = bench.top();

  top->host_stream_in_components = scenario.in_format;
  top->host_stream_in_line_width = scenario.width;
  top->host_stream_in_wfl_threshold = scenario.threshold;
  bench.reset(3);

  Framer framer(scenario.components, scenario.width);
  std::vector<BeatOutcome> outcomes;
  for (size_t i = 0; i < scenario.beats.size(); i++)
    outcomes.push_back(framer.feed(scenario.beats[i], scenario.beat_widths.empty() ? -1 : scenario.beat_widths[i]));
  std::deque<Group>& expected = framer.groups();
  const size_t total_groups = expected.size();

  size_t next_beat = 0;
  bool offering = false;
  int component = 0;
  size_t groups_released = 0;
  size_t groups_popped = 0;
  int held = 0;
  int held_last = 0;
  int pending_held = 0;
  int pending_held_last = 0;
  bool last_cycle_short = false;
  bool last_cycle_long = false;
  bool wff_active = false;
  size_t next_wff = 0;
  int wff_wait_cycles = -1;
  int wfl_skip = 2;
  bool line_open = !scenario.wfl_gate;
  int line_groups_left = scenario.groups_per_line;

  const uint64_t start = bench.cycle();
  while (groups_released < total_groups) {
    if (bench.cycle() - start > kCycleLimit) {
      result.fail("time-out with %zu of %zu groups released", groups_released, total_groups);
      break;
    }

    // source with random gaps, an offered beat is held until accepted
    if (!offering && next_beat < scenario.beats.size() &&
        std::uniform_real_distribution<double>(0, 1)(rng) < scenario.source_rate) {
      offering = true;
    }
    if (offering) {
      bench.drive_beat(scenario.beats[next_beat]);
    } else {
      top->s_axis_tvalid = 0;
      top->s_axis_tlast = rng() & 1;
      top->s_axis_tuser = rng() & 1;
    }
    if (!scenario.beat_widths.empty()) {
      top->host_stream_in_line_width = offering ? scenario.beat_widths[next_beat] : rng() & 0x3fff;
    }

    // core side: wff, wfl gate and pops
    top->eval();
    top->scalar_stream_in_pop_e = 0;
    top->scalar_stream_in_wff_wait = 0;
    bool released_now = false;
    // the core may idle before a wff, so that whole groups are waiting
    if (!wff_active && wff_wait_cycles < 0 && next_wff < scenario.wff_after_pops.size() &&
        groups_popped >= static_cast<size_t>(scenario.wff_after_pops[next_wff])) {
      wff_wait_cycles = scenario.wff_delay;
      next_wff++;
    }
    if (wff_wait_cycles == 0) {
      wff_active = true;
    }
    if (wff_wait_cycles >= 0) wff_wait_cycles--;
    if (wff_wait_cycles >= 0) {
      // idle before the wff
    } else if (wff_active) {
      top->scalar_stream_in_wff_wait = 1;
      top->eval();
      if (top->stream_in_scalar_wff_ready) {
        wff_active = false;
        released_now = true;
        while (!expected.empty() && !expected.front().frame_start) {
          held -= expected.front().beats;
          held_last -= expected.front().has_last ? 1 : 0;
          expected.pop_front();
          groups_released++;
          component = 0;
        }
        if (expected.empty()) result.fail("wff released with no frame start left");
        wfl_skip = 2;
      }
    } else if (!line_open) {
      if (top->stream_in_scalar_wfl_ready) {
        line_open = true;
        line_groups_left = scenario.groups_per_line;
      }
    } else if (top->stream_in_scalar_pop_ready &&
               std::uniform_real_distribution<double>(0, 1)(rng) < scenario.pop_rate) {
      top->scalar_stream_in_pop_e = 1;
    } else if (pop_stalls && !top->stream_in_scalar_pop_ready) {
      (*pop_stalls)++;
    }
    top->eval();

    // checks on this cycle's outputs
    if (top->stream_in_host_line_short != last_cycle_short) {
      result.fail("cycle %llu: line_short %d, expected %d", (unsigned long long)bench.cycle(),
                  top->stream_in_host_line_short, last_cycle_short);
    }
    if (top->stream_in_host_line_long != last_cycle_long) {
      result.fail("cycle %llu: line_long %d, expected %d", (unsigned long long)bench.cycle(),
                  top->stream_in_host_line_long, last_cycle_long);
    }
    if (wfl_skip > 0) {
      wfl_skip--;
    } else if (!wff_active && !released_now) {
      const bool expect_wfl = held >= scenario.threshold || held_last > 0;
      if (top->stream_in_scalar_wfl_ready != expect_wfl) {
        result.fail("cycle %llu: wfl_ready %d, expected %d (held %d, tlast beats %d)",
                    (unsigned long long)bench.cycle(), top->stream_in_scalar_wfl_ready, expect_wfl,
                    held, held_last);
      }
    }
    if (top->stream_in_host_fifo_count > kFifoDepth) {
      result.fail("fifo count %d", top->stream_in_host_fifo_count);
    }

    if (top->scalar_stream_in_pop_e) {
      if (expected.empty()) {
        result.fail("pop with no group expected");
      } else {
        const Group& group = expected.front();
        if (top->stream_in_scalar_pop_frame_start != group.frame_start) {
          result.fail("group %zu: frame_start %d, expected %d", groups_released,
                      top->stream_in_scalar_pop_frame_start, group.frame_start);
        }
        for (int lane = 0; lane < kLanes; lane++) {
          if (bench.pop_lane(lane) != group.components[component][lane]) {
            result.fail("group %zu component %d lane %d: 0x%04x, expected 0x%04x", groups_released,
                        component, lane, bench.pop_lane(lane), group.components[component][lane]);
            break;
          }
        }
        component++;
        if (component == scenario.components) {
          component = 0;
          pending_held -= group.beats;
          pending_held_last -= group.has_last ? 1 : 0;
          expected.pop_front();
          groups_released++;
          groups_popped++;
          if (scenario.wfl_gate && --line_groups_left == 0) line_open = false;
        }
      }
    }

    // input handshake
    last_cycle_short = false;
    last_cycle_long = false;
    if (offering && top->s_axis_tready) {
      const BeatOutcome& outcome = outcomes[next_beat];
      last_cycle_short = outcome.line_short;
      last_cycle_long = outcome.line_long;
      if (outcome.kept) {
        pending_held++;
        if (scenario.beats[next_beat].last) pending_held_last++;
      }
      next_beat++;
      offering = false;
    }

    bench.tick();
    held += pending_held;
    held_last += pending_held_last;
    pending_held = 0;
    pending_held_last = 0;
  }
  bench.idle();
  return result.passed();
}

Scenario clean_scenario(std::mt19937& rng, int components, int width) {
  Scenario scenario;
  scenario.name = "clean C=" + std::to_string(components) + " W=" + std::to_string(width);
  scenario.components = components;
  scenario.in_format = components;
  scenario.width = width;
  scenario.threshold = static_cast<int>(rng() % 128);
  StreamBuilder builder(rng, components, width);
  builder.frame(3);
  builder.frame(2);
  scenario.beats = builder.beats();
  return scenario;
}

Scenario error_scenario(std::mt19937& rng, int components, int width) {
  Scenario scenario;
  scenario.name = "errors C=" + std::to_string(components) + " W=" + std::to_string(width);
  scenario.components = components;
  scenario.in_format = components;
  scenario.width = width;
  scenario.threshold = static_cast<int>(rng() % 128);
  scenario.source_rate = 0.5;
  scenario.pop_rate = 0.5;
  StreamBuilder builder(rng, components, width);
  builder.line(LineKind::Normal, true);
  builder.line(LineKind::Short, false);
  builder.line(LineKind::Long, false);
  builder.line(LineKind::Normal, false);
  builder.line(LineKind::UserMidLine, false);
  builder.line(LineKind::Normal, true);
  builder.line(LineKind::MissingLast, false);
  builder.line(LineKind::Normal, false);
  builder.line(LineKind::Normal, false);
  builder.line(LineKind::LongNoLast, false);
  builder.line(LineKind::Short, true);
  builder.line(LineKind::Normal, false);
  scenario.beats = builder.beats();
  return scenario;
}

Scenario wff_scenario(std::mt19937& rng, int components, int width) {
  Scenario scenario;
  scenario.name = "wff C=" + std::to_string(components) + " W=" + std::to_string(width);
  scenario.components = components;
  scenario.in_format = components;
  scenario.width = width;
  scenario.threshold = static_cast<int>(rng() % 128);
  StreamBuilder builder(rng, components, width);
  const int groups_per_line = (width + kLanes - 1) / kLanes;
  builder.garbage(37);
  builder.frame(2);
  builder.line(LineKind::Normal, false);
  builder.garbage(5);
  builder.frame(2);
  builder.frame(1);
  scenario.beats = builder.beats();
  // first wff discards the garbage, the second lands inside a frame, the third on a frame start
  scenario.wff_after_pops = {0, groups_per_line + 1, 3 * groups_per_line + 1};
  return scenario;
}

Scenario wfl_scenario(std::mt19937& rng, int components, int width) {
  Scenario scenario;
  scenario.name = "wfl gate C=" + std::to_string(components) + " W=" + std::to_string(width);
  scenario.components = components;
  scenario.in_format = components;
  scenario.width = width;
  scenario.wfl_gate = true;
  scenario.groups_per_line = (width + kLanes - 1) / kLanes;
  scenario.source_rate = 0.3;
  scenario.pop_rate = 1.0;
  StreamBuilder builder(rng, components, width);
  scenario.threshold = std::min(100, builder.line_beats() + 3);
  builder.frame(4);
  scenario.beats = builder.beats();
  return scenario;
}

// LINE_WIDTH changes while lines are held: 0, partial words, MAX_LINE and above, with
// a new value offered in every cycle that is not a line's first beat
Scenario width_scenario(std::mt19937& rng, int components, const std::vector<int>& widths, double pop_rate) {
  Scenario scenario;
  scenario.name = "line widths C=" + std::to_string(components) + " pops " + std::to_string(int(pop_rate * 100)) + "%";
  scenario.components = components;
  scenario.in_format = components;
  scenario.threshold = static_cast<int>(rng() % 128);
  scenario.source_rate = 1.0;
  scenario.pop_rate = pop_rate;
  const LineKind kinds[] = {LineKind::Normal, LineKind::Normal, LineKind::Short, LineKind::Long,
                            LineKind::LongNoLast, LineKind::UserMidLine};
  for (size_t line = 0; line < widths.size(); line++) {
    StreamBuilder builder(rng, components, clamp_width(widths[line]));
    LineKind kind = line == 0 ? LineKind::Normal : kinds[rng() % 6];
    builder.line(kind, line == 0 || rng() % 5 == 0);
    for (size_t beat = 0; beat < builder.beats().size(); beat++) {
      scenario.beats.push_back(builder.beats()[beat]);
      scenario.beat_widths.push_back(beat == 0 ? widths[line] : static_cast<int>(rng() & 0x3fff));
    }
  }
  return scenario;
}

// 4K60 reference rate: 12 beats per 19.4 cycles in, one group of three pops every 19 cycles out
bool run_rate_test(Bench& bench, int threshold, int* stalls_out) {
  Result result("rate threshold=" + std::to_string(threshold));
  auto* top = bench.top();
  constexpr int kComponents = 3;
  constexpr int kWidth = 3840;
  constexpr int kLinePeriod = 2666;
  constexpr int kLines = 3;
  constexpr double kCyclesPerBeat = 19.4 / 12.0;
  const int beats_per_line = kWidth * kComponents / kContainers;
  const int groups_per_line = kWidth / kLanes;

  top->host_stream_in_components = kComponents;
  top->host_stream_in_line_width = kWidth;
  top->host_stream_in_wfl_threshold = threshold;
  bench.reset(3);

  std::mt19937 rng(99);
  StreamBuilder builder(rng, kComponents, kWidth);
  builder.frame(kLines);
  const auto& beats = builder.beats();
  Framer framer(kComponents, kWidth);
  for (const auto& beat : beats) framer.feed(beat);
  auto& expected = framer.groups();

  const uint64_t start = bench.cycle();
  size_t next_beat = 0;
  int stalls = 0;
  int peak = 0;
  for (int line = 0; line < kLines && result.passed(); line++) {
    bool released = false;
    uint64_t release = 0;
    int group = 0;
    int component = 0;
    uint64_t next_pop = 0;
    while (group < groups_per_line) {
      if (bench.cycle() - start > static_cast<uint64_t>(kLinePeriod) * (kLines + 2)) {
        result.fail("time-out in line %d", line);
        break;
      }
      const size_t line_beat = next_beat - static_cast<size_t>(line) * beats_per_line;
      const uint64_t due = start + static_cast<uint64_t>(line) * kLinePeriod +
                           static_cast<uint64_t>(line_beat * kCyclesPerBeat + 0.999);
      if (next_beat < beats.size() && line_beat < static_cast<size_t>(beats_per_line) &&
          bench.cycle() >= due) {
        bench.drive_beat(beats[next_beat]);
      } else {
        top->s_axis_tvalid = 0;
      }
      top->scalar_stream_in_pop_e = 0;
      top->eval();
      if (!released) {
        if (top->stream_in_scalar_wfl_ready) {
          released = true;
          release = bench.cycle();
          next_pop = release + 1;
        }
      } else if (bench.cycle() >= next_pop) {
        if (top->stream_in_scalar_pop_ready) {
          top->scalar_stream_in_pop_e = 1;
          top->eval();
          const Group& expect = expected.front();
          for (int lane = 0; lane < kLanes; lane++) {
            if (bench.pop_lane(lane) != expect.components[component][lane]) {
              result.fail("line %d group %d: data mismatch in lane %d", line, group, lane);
              break;
            }
          }
          component++;
          if (component == kComponents) {
            component = 0;
            expected.pop_front();
            group++;
            next_pop = release + 1 + static_cast<uint64_t>(group) * 19 + stalls;
          } else {
            next_pop += 6;
          }
        } else {
          stalls++;
          next_pop++;
        }
      }
      if (top->s_axis_tvalid && top->s_axis_tready) next_beat++;
      peak = std::max(peak, static_cast<int>(top->stream_in_host_fifo_count));
      bench.tick();
    }
  }
  std::printf("- rate threshold %d: %d pop stall cycles after release, fifo peak %d beats\n", threshold,
              stalls, peak);
  *stalls_out = stalls;
  bench.idle();
  return result.passed();
}

// core soft reset with beats and groups in flight, then a beat offered in the first cycle after it
bool run_reset_test(Bench& bench, std::mt19937& rng) {
  Result result("reset in traffic");
  auto* top = bench.top();
  constexpr int kComponents = 2;
  const int width = 3 * kLanes + 3;
  top->host_stream_in_components = kComponents;
  top->host_stream_in_line_width = width;
  top->host_stream_in_wfl_threshold = 10;
  bench.reset(2);

  StreamBuilder builder(rng, kComponents, width);
  builder.frame(2);
  const auto beats = builder.beats();
  size_t next = 0;
  for (int cycle = 0; cycle < 60; cycle++) {
    bench.drive_beat(beats[next % beats.size()]);
    top->eval();
    if (top->s_axis_tready) next++;
    bench.tick();
  }
  if (top->stream_in_host_fifo_count == 0) result.fail("fifo empty before the reset");

  // reset held with the source still offering
  top->rst_n = 0;
  bench.drive_beat(beats[0]);
  top->eval();
  for (int cycle = 0; cycle < 4; cycle++) {
    if (top->s_axis_tready) result.fail("tready high in reset");
    if (top->stream_in_scalar_pop_ready) result.fail("pop_ready high in reset");
    if (top->stream_in_host_fifo_count != 0) result.fail("fifo not empty in reset");
    bench.tick();
  }
  top->rst_n = 1;
  top->eval();
  bench.idle();

  Scenario scenario = clean_scenario(rng, kComponents, width);
  scenario.name = "after reset";
  scenario.source_rate = 1.0;
  // drive straight on, without another reset, from the first cycle after release
  top->host_stream_in_components = scenario.in_format;
  top->host_stream_in_line_width = scenario.width;
  top->host_stream_in_wfl_threshold = scenario.threshold;
  Framer framer(scenario.components, scenario.width);
  for (const auto& beat : scenario.beats) framer.feed(beat);
  auto& expected = framer.groups();
  size_t beat = 0;
  int component = 0;
  uint64_t limit = bench.cycle() + 20000;
  while (!expected.empty() && bench.cycle() < limit) {
    if (beat < scenario.beats.size()) {
      bench.drive_beat(scenario.beats[beat]);
    } else {
      top->s_axis_tvalid = 0;
    }
    top->scalar_stream_in_pop_e = 0;
    top->eval();
    if (top->stream_in_scalar_pop_ready) {
      top->scalar_stream_in_pop_e = 1;
      top->eval();
      for (int lane = 0; lane < kLanes; lane++) {
        if (bench.pop_lane(lane) != expected.front().components[component][lane]) {
          result.fail("after reset: mismatch in lane %d", lane);
          break;
        }
      }
      if (++component == kComponents) {
        component = 0;
        expected.pop_front();
      }
    }
    if (top->s_axis_tvalid && top->s_axis_tready) beat++;
    bench.tick();
  }
  if (!expected.empty()) result.fail("after reset: %zu groups never arrived", expected.size());
  bench.idle();
  return result.passed();
}

// how a short line ends in the pad timing test
enum class LineEnd { UserMidGroup, UserAtGroup, LastInGroup };

std::string line_end_name(LineEnd end) {
  switch (end) {
    case LineEnd::UserMidGroup: return "tuser mid-group";
    case LineEnd::UserAtGroup: return "tuser at a group boundary";
    case LineEnd::LastInGroup: return "tlast in a partial group";
  }
  return "";
}

// A line of four groups ends early at full input rate while the core pops every group in the first cycle it can.
// Each group must come up three cycles after the handshake of the beat that completes it, and the zero groups
// one per cycle after that, 3 + k cycles after the handshake of the beat that ended the line.
bool run_pad_timing_test(Bench& bench, std::mt19937& rng, LineEnd end) {
  Result result("pad timing, " + line_end_name(end));
  auto* top = bench.top();
  const int width = 4 * kLanes;
  const int group_beats = kLanes / kContainers;
  top->host_stream_in_components = 1;
  top->host_stream_in_line_width = width;
  top->host_stream_in_wfl_threshold = 1;
  bench.reset(2);
  bench.tick();

  // short line, a pause, then a full line
  StreamBuilder builder(rng, 1, width);
  builder.line(LineKind::Normal, true);
  std::vector<Beat> beats = builder.beats();
  const int kept = end == LineEnd::UserAtGroup ? 2 * group_beats : group_beats + group_beats / 2;
  beats.resize(static_cast<size_t>(kept));
  if (end == LineEnd::LastInGroup) beats.back().last = true;
  const size_t pause_at = beats.size();
  builder.beats().clear();
  builder.line(LineKind::Normal, true);
  beats.insert(beats.end(), builder.beats().begin(), builder.beats().end());

  Framer framer(1, width);
  for (const auto& beat : beats) framer.feed(beat);
  auto& expected = framer.groups();
  const size_t short_groups = 4;
  const int full_groups = kept / group_beats;

  std::vector<uint64_t> handshake;
  std::vector<uint64_t> popped;
  size_t next = 0;
  int pause = 12;
  const uint64_t limit = bench.cycle() + 2000;
  while (!expected.empty() && bench.cycle() < limit) {
    const bool offer = next < beats.size() && (next != pause_at || pause == 0);
    if (next == pause_at && pause > 0) pause--;
    if (offer) {
      bench.drive_beat(beats[next]);
    } else {
      top->s_axis_tvalid = 0;
    }
    top->scalar_stream_in_pop_e = 0;
    top->eval();
    if (top->stream_in_scalar_pop_ready) {
      top->scalar_stream_in_pop_e = 1;
      top->eval();
      for (int lane = 0; lane < kLanes; lane++) {
        if (bench.pop_lane(lane) != expected.front().components[0][lane]) {
          result.fail("group %zu: lane %d is %04x, expected %04x", popped.size(), lane, bench.pop_lane(lane),
                      expected.front().components[0][lane]);
          break;
        }
      }
      popped.push_back(bench.cycle());
      expected.pop_front();
    }
    if (offer && top->s_axis_tready) {
      handshake.push_back(bench.cycle());
      next++;
    }
    bench.tick();
  }
  if (!expected.empty()) result.fail("%zu groups never came up", expected.size());
  if (popped.size() < short_groups || handshake.size() <= pause_at) {
    bench.idle();
    return false;
  }

  // the groups of the short line against the handshakes
  const uint64_t end_cycle = handshake[end == LineEnd::LastInGroup ? pause_at - 1 : pause_at];
  for (size_t group = 0; group < short_groups; group++) {
    uint64_t due;
    if (static_cast<int>(group) < full_groups) {
      due = handshake[(group + 1) * group_beats - 1] + 3;
    } else if (end != LineEnd::UserAtGroup && static_cast<int>(group) == full_groups) {
      due = end_cycle + 3;
    } else {
      const int zero_group = static_cast<int>(group) - (end == LineEnd::UserAtGroup ? full_groups : full_groups + 1);
      due = end_cycle + 4 + static_cast<uint64_t>(zero_group);
    }
    if (popped[group] != due) {
      result.fail("group %zu popped %lld cycles after the line ended, expected %lld", group,
                  static_cast<long long>(popped[group] - end_cycle), static_cast<long long>(due - end_cycle));
    }
  }
  bench.idle();
  return result.passed();
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  Bench bench(context.get());
  std::mt19937 rng(1234 + kLanes);

  int passed = 0;
  int failed = 0;
  auto record = [&](bool ok, const std::string& name) {
    std::printf("- %s %s\n", ok ? "pass" : "FAIL", name.c_str());
    (ok ? passed : failed)++;
  };

  std::vector<int> widths = {kLanes, 2 * kLanes + 1, 3 * kLanes + 5, 5 * kLanes - 3};
  uint32_t seed = 1;
  for (int components = 1; components <= 4; components++) {
    for (int width : widths) {
      Scenario scenario = clean_scenario(rng, components, width);
      record(run_scenario(bench, scenario, seed++), scenario.name);
    }
    for (int width : {2 * kLanes + 3, 4 * kLanes}) {
      Scenario scenario = error_scenario(rng, components, width);
      record(run_scenario(bench, scenario, seed++), scenario.name);
    }
    Scenario wff = wff_scenario(rng, components, 3 * kLanes - 1);
    record(run_scenario(bench, wff, seed++), wff.name);
    Scenario waiting = wff_scenario(rng, components, 2 * kLanes + 2);
    waiting.wff_delay = 80;
    waiting.source_rate = 1.0;
    waiting.name = "wff with groups waiting C=" + std::to_string(components);
    record(run_scenario(bench, waiting, seed++), waiting.name);
    Scenario wfl = wfl_scenario(rng, components, 2 * kLanes + 7);
    record(run_scenario(bench, wfl, seed++), wfl.name);
  }

  // codes 0 and 5 to 7 act as one component
  for (int code : {0, 5, 6, 7}) {
    Scenario scenario = clean_scenario(rng, 1, 2 * kLanes + 1);
    scenario.in_format = code;
    scenario.name = "format code " + std::to_string(code);
    record(run_scenario(bench, scenario, seed++), scenario.name);
  }

  // long random mix, back-to-back pops and source at full rate
  for (int components = 1; components <= 4; components++) {
    Scenario scenario = error_scenario(rng, components, 7 * kLanes + 9);
    scenario.source_rate = 1.0;
    scenario.pop_rate = 1.0;
    scenario.name = "full rate C=" + std::to_string(components);
    record(run_scenario(bench, scenario, seed++), scenario.name);
  }

  // every line width from the register's range, at a slow and at a full pop rate
  for (int components : {1, 3, 4}) {
    std::vector<int> widths = {0, 1, kLanes - 1, kLanes, 0, kLanes + 1, 2, 3 * kLanes + 5, 1, kLanes - 1};
    if (components == 1) {
      widths.insert(widths.end(), {kMaxLine, 0, 16383, kMaxLine + 1, 5, kMaxLine - 1, 0});
    }
    for (int line = 0; line < 24; line++) widths.push_back(static_cast<int>(rng() % (5 * kLanes)));
    for (double pop_rate : {0.2, 1.0}) {
      Scenario scenario = width_scenario(rng, components, widths, pop_rate);
      record(run_scenario(bench, scenario, seed++), scenario.name);
    }
  }

  record(run_reset_test(bench, rng), "reset in traffic");

  for (LineEnd end : {LineEnd::UserMidGroup, LineEnd::UserAtGroup, LineEnd::LastInGroup}) {
    record(run_pad_timing_test(bench, rng, end), "pad timing, " + line_end_name(end));
  }

  if (kLanes == 32) {
    for (int threshold : {42, 48}) {
      int stalls = 0;
      const bool ok = run_rate_test(bench, threshold, &stalls);
      record(ok && stalls == 0, "4K60 rate, threshold " + std::to_string(threshold) + ", no pop stall");
    }
  }

  std::printf("stream_in LANES=%d: %d passed, %d failed\n", kLanes, passed, failed);
  const bool assertion_failed = context->gotError();
  if (assertion_failed) std::printf("stream_in LANES=%d: assertion failures reported\n", kLanes);
  return (failed == 0 && !assertion_failed) ? 0 : 1;
}
