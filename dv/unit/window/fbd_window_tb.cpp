#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vfbd_window.h"
#include "verilated.h"
#include "../../coverage/fbd_coverage.h"

namespace {

constexpr int kLanes = TB_LANES;
constexpr int kWinRows = TB_WIN_ROWS;
constexpr int kMaxLine = TB_MAX_LINE;
constexpr int kHalo = (kWinRows - 1) / 2;
constexpr int kWinCols = kLanes + 2 * kHalo;
constexpr int kStored = kWinRows - 1;
constexpr int kRowsPerWord = kLanes / 16;
constexpr int kInterval = 2 * kRowsPerWord;
constexpr int kLatency = 1 + kRowsPerWord;
// ready rises after the read of word 0 that follows a reset
constexpr int kResetBusy = 2;
constexpr int kUnknown = -1;
constexpr int kMaxReported = 12;
constexpr int kFramesPerSeed = 15;
const std::array<uint32_t, 5> kSeeds = {11, 12, 13, 14, 15};

enum Mode { kNormal = 0, kFirst = 1, kFlush = 2 };

using Window = std::vector<int>;

struct Line {
  bool known = false;
  std::vector<uint16_t> pixels;
};

// The window as the programmer sees it: after advance c of a pass, cell j of row r
// is pixel L*(c-1)+j-H of the line that row shows, clamped to the line at both
// ends, with pixels before the line unknown at advance 0.
class WindowModel {
 public:
  void reset() {
    stored_.assign(kStored, Line{});
    next_ = 0;
  }

  Window advance(int mode, const std::vector<uint16_t>& word, int width_register) {
    if (next_ == 0) {
      width_ = std::clamp(width_register, 1, kMaxLine);
      words_ = (width_ + kLanes - 1) / kLanes;
      mode_ = mode;
      incoming_.known = true;
      incoming_.pixels.assign(width_, 0);
      pass_stored_ = stored_;
    }

    const int c = next_;
    if (c < words_ && mode_ != kFlush) {
      for (int lane = 0; lane < kLanes; lane++) {
        const int pixel = c * kLanes + lane;
        if (pixel < width_) incoming_.pixels[pixel] = word[lane];
      }
    }

    Window expected(kWinRows * kWinCols, kUnknown);
    for (int row = 0; row < kWinRows; row++) {
      const Line& line = row_line(row);
      if (!line.known) continue;
      for (int column = 0; column < kWinCols; column++) {
        const int pixel = kLanes * (c - 1) + column - kHalo;
        if (c == 0 && pixel < 0) continue;
        const int clamped = std::clamp(pixel, 0, width_ - 1);
        if (clamped >= static_cast<int>(line.pixels.size())) continue;
        expected[row * kWinCols + column] = line.pixels[clamped];
      }
    }

    if (c == words_) {
      Line newest = stored_.back();
      if (mode_ == kFirst) {
        stored_.assign(kStored, incoming_);
      } else {
        stored_.erase(stored_.begin());
        stored_.push_back(mode_ == kFlush ? newest : incoming_);
      }
      next_ = 0;
    } else {
      next_++;
    }
    return expected;
  }

  int words() const { return words_; }

 private:
  const Line& row_line(int row) const {
    if (row < kStored) return mode_ == kFirst ? incoming_ : pass_stored_[row];
    return mode_ == kFlush ? pass_stored_.back() : incoming_;
  }

  std::vector<Line> stored_ = std::vector<Line>(kStored);
  std::vector<Line> pass_stored_ = std::vector<Line>(kStored);
  Line incoming_;
  int next_ = 0;
  int width_ = kLanes;
  int words_ = 1;
  int mode_ = kNormal;
};

struct Advance {
  uint64_t issue;
  Window expected;
};

struct Stimulus {
  bool stall = false;
  bool adv = false;
  int mode = kNormal;
  std::vector<uint16_t> word = std::vector<uint16_t>(kLanes, 0);
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context)
      : context_(context), top_(std::make_unique<Vfbd_window>(context)) {
    top_->clk = 0;
    top_->rst_n = 1;
    top_->test_mode = 0;
    top_->host_window_line_width = kMaxLine;
    top_->eval();
  }

  ~Bench() {
    top_->final();
    fbd::write_coverage(top_->contextp());
  }

  void seed(uint32_t value, int stall_percent) {
    generator_.seed(value);
    stall_percent_ = stall_percent;
  }

  std::mt19937& generator() { return generator_; }

  bool chance(int percent) { return static_cast<int>(generator_() % 100) < percent; }

  int uniform(int low, int high) {
    return low + static_cast<int>(generator_() % static_cast<uint32_t>(high - low + 1));
  }

  void set_width(int width) { width_ = width; }

  void reset(int cycles) {
    top_->rst_n = 0;
    top_->eval();
    for (int cycle = 0; cycle < cycles; cycle++) {
      drive(random_stimulus(false));
      clock();
    }
    top_->rst_n = 1;
    model_.reset();
    history_.clear();
    visible_.clear();
    issue_ = 0;
    has_advanced_ = false;
  }

  // one cycle; returns true when the advance was accepted
  bool cycle(bool want_adv, int mode, const std::vector<uint16_t>& word) {
    Stimulus stimulus = random_stimulus(want_adv);
    if (want_adv && !stimulus.stall) {
      stimulus.mode = mode;
      stimulus.word = word;
    }
    drive(stimulus);
    top_->clk = 0;
    top_->eval();

    bool accepted = false;
    if (!stimulus.stall) {
      check_issue_cycle();
      if (want_adv) {
        accepted = true;
        history_.push_back({issue_, model_.advance(mode, word, width_)});
        last_adv_issue_ = issue_;
        has_advanced_ = true;
      }
      issue_++;
    }
    clock();
    if (context_->errorCount() != checker_errors_) {
      checker_errors_ = context_->errorCount();
      fail("bound checker assertion failed");
    }
    return accepted;
  }

  // issue cycles until an advance may be issued after `gap` extra cycles
  bool interval_met(int gap) const {
    if (!has_advanced_) return issue_ >= static_cast<uint64_t>(kResetBusy + gap);
    return issue_ - last_adv_issue_ >= static_cast<uint64_t>(kInterval + gap);
  }

  void idle(int cycles) {
    for (int cycle = 0; cycle < cycles; cycle++) cycle_idle();
  }

  void cycle_idle() { cycle(false, kNormal, std::vector<uint16_t>(kLanes, 0)); }

  std::vector<uint16_t> random_word() {
    std::vector<uint16_t> word(kLanes);
    for (auto& lane : word) lane = static_cast<uint16_t>(generator_());
    return word;
  }

  int errors() const { return errors_; }
  uint64_t checked_cells() const { return checked_cells_; }
  uint64_t checked_windows() const { return checked_windows_; }
  uint64_t cycles() const { return cycles_; }
  const WindowModel& model() const { return model_; }

  template <typename... Args>
  void fail(const char* format, Args... args) {
    if (errors_ < kMaxReported) {
      std::printf("window L%d R%d M%d: error: ", kLanes, kWinRows, kMaxLine);
      std::printf(format, args...);
      std::printf("\n");
    }
    errors_++;
  }

 private:
  Stimulus random_stimulus(bool want_adv) {
    Stimulus stimulus;
    stimulus.stall = chance(stall_percent_);
    // an advance held in a stalled issue stage, or noise that must be ignored
    stimulus.adv = want_adv || (stimulus.stall && chance(30));
    stimulus.mode = uniform(0, 3);
    stimulus.word = random_word();
    return stimulus;
  }

  void drive(const Stimulus& stimulus) {
    top_->scalar_core_stall = stimulus.stall;
    top_->scalar_window_adv_e = stimulus.adv;
    top_->scalar_window_adv_mode_e = static_cast<uint8_t>(stimulus.mode);
    top_->host_window_line_width = static_cast<uint16_t>(width_);
    for (int lane = 0; lane < kLanes; lane += 2) {
      top_->vector_lsu_rdata_e[lane / 2] =
          static_cast<uint32_t>(stimulus.word[lane]) |
          (static_cast<uint32_t>(stimulus.word[lane + 1]) << 16);
    }
  }

  void clock() {
    context_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 0;
    top_->eval();
    cycles_++;
  }

  uint16_t cell(int row, int column) const {
    const int index = row * kWinCols + column;
    const uint32_t word = top_->window_vector_cells[index / 2];
    return static_cast<uint16_t>((index % 2) ? (word >> 16) : word);
  }

  // a bundle issuing now reads the window of the last advance at least kLatency
  // issue cycles old, and the advance rule says when ready must be high
  void check_issue_cycle() {
    while (!history_.empty() && history_.front().issue + kLatency <= issue_) {
      visible_ = history_.front().expected;
      history_.pop_front();
    }

    const bool ready = top_->window_scalar_adv_ready;
    if (has_advanced_) {
      const bool expected_ready = issue_ - last_adv_issue_ >= static_cast<uint64_t>(kInterval);
      if (ready != expected_ready) {
        fail("issue cycle %llu: ready %d, expected %d", static_cast<unsigned long long>(issue_),
             ready, expected_ready);
      }
    } else if (ready != (issue_ >= static_cast<uint64_t>(kResetBusy))) {
      fail("issue cycle %llu after reset: ready %d", static_cast<unsigned long long>(issue_),
           ready);
    }

    if (visible_.empty()) return;
    checked_windows_++;
    for (int row = 0; row < kWinRows; row++) {
      for (int column = 0; column < kWinCols; column++) {
        const int expected = visible_[row * kWinCols + column];
        if (expected == kUnknown) continue;
        checked_cells_++;
        const int actual = cell(row, column);
        if (actual != expected) {
          fail("issue cycle %llu: row %d cell %d is %04x, expected %04x",
               static_cast<unsigned long long>(issue_), row, column, actual, expected);
        }
      }
    }
  }

  VerilatedContext* context_;
  std::unique_ptr<Vfbd_window> top_;
  std::mt19937 generator_;
  WindowModel model_;
  std::deque<Advance> history_;
  Window visible_;
  int stall_percent_ = 0;
  int width_ = kMaxLine;
  uint64_t issue_ = 0;
  uint64_t last_adv_issue_ = 0;
  bool has_advanced_ = false;
  int checker_errors_ = 0;
  int errors_ = 0;
  uint64_t checked_cells_ = 0;
  uint64_t checked_windows_ = 0;
  uint64_t cycles_ = 0;
};

int pick_width(Bench& bench, int frame) {
  const int round_up = kLanes * ((kMaxLine / kLanes) / 2);
  const std::array<int, 15> fixed = {
      kLanes,
      kMaxLine,
      kLanes * 5 + 1,
      kMaxLine - kLanes + 1,
      kLanes + 1,
      round_up - 1,
      3 * kLanes - kHalo,
      kMaxLine - 1,
      kLanes * 3,
      kLanes * 2 + kHalo,
      0,
      1,
      kLanes - 1,
      kMaxLine + 1,
      16383,
  };
  if (frame < static_cast<int>(fixed.size())) return fixed[frame];
  if (bench.chance(30)) return bench.uniform(kLanes, 4 * kLanes);
  return bench.uniform(kLanes, kMaxLine);
}

int pick_gap(Bench& bench) {
  const int roll = bench.uniform(0, 99);
  if (roll < 60) return 0;
  if (roll < 90) return bench.uniform(1, 4);
  return bench.uniform(5, 40);
}

// one frame: a first-line pass, normal passes and flush passes, with an
// optional reset in the middle of an advance sequence
bool run_frame(Bench& bench, int frame) {
  const int errors_before = bench.errors();
  const int width = pick_width(bench, frame);
  const int lines = bench.uniform(1, 5);
  // extra flush passes make the lines written by flush passes visible
  int flushes = kHalo;
  const int flush_roll = bench.uniform(0, 99);
  if (flush_roll < 30) flushes = bench.uniform(kHalo + 1, kHalo + 2);
  if (flush_roll >= 90) flushes = bench.uniform(0, kHalo - 1);

  std::vector<int> passes = {kFirst};
  for (int line = 1; line < lines; line++) passes.push_back(kNormal);
  for (int flush = 0; flush < flushes; flush++) passes.push_back(kFlush);

  const int words = (std::clamp(width, 1, kMaxLine) + kLanes - 1) / kLanes;
  const bool with_reset = bench.chance(15);
  const int reset_pass = bench.uniform(0, static_cast<int>(passes.size()) - 1);
  const int reset_advance = bench.uniform(0, words);

  bench.set_width(width);
  bench.idle(bench.uniform(0, 3));

  // the register may change anywhere after advance 0 of a pass, which samples it
  const bool rewrite_width = bench.chance(50);
  for (int pass = 0; pass < static_cast<int>(passes.size()); pass++) {
    bench.set_width(width);
    for (int advance = 0; advance <= words; advance++) {
      if (advance == 1 && rewrite_width) bench.set_width(bench.uniform(0, 16383));
      const int gap = pick_gap(bench);
      while (!bench.interval_met(gap)) bench.cycle_idle();

      const int mode = advance == 0 ? passes[pass] : bench.uniform(0, 3);
      const std::vector<uint16_t> word = bench.random_word();
      while (!bench.cycle(true, mode, word)) {
      }

      if (with_reset && pass == reset_pass && advance == reset_advance) {
        bench.idle(bench.uniform(0, 4));
        bench.reset(bench.uniform(1, 3));
        return bench.errors() == errors_before;
      }
    }
  }

  bench.idle(kLatency + bench.uniform(0, 3));
  return bench.errors() == errors_before;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  int passed = 0;
  int failed = 0;
  uint64_t cells = 0;
  uint64_t windows = 0;
  uint64_t cycles = 0;
  {
    Bench bench(context.get());
    const std::array<int, 5> stall_percents = {0, 10, 35, 60, 20};
    for (size_t index = 0; index < kSeeds.size(); index++) {
      bench.seed(kSeeds[index], stall_percents[index]);
      bench.reset(2);
      for (int frame = 0; frame < kFramesPerSeed; frame++) {
        if (run_frame(bench, frame)) {
          passed++;
        } else {
          failed++;
        }
      }
    }
    cells = bench.checked_cells();
    windows = bench.checked_windows();
    cycles = bench.cycles();
  }

  // a run that compared nothing proves nothing
  if (windows == 0 || cells == 0) {
    std::printf("window L%d R%d M%d: error: no window was compared\n", kLanes, kWinRows,
                kMaxLine);
    failed++;
  }

  std::printf("window L%d R%d M%d: %llu cycles, %llu windows, %llu cells compared\n", kLanes,
              kWinRows, kMaxLine, static_cast<unsigned long long>(cycles),
              static_cast<unsigned long long>(windows), static_cast<unsigned long long>(cells));
  std::printf("window L%d R%d M%d: %d passed, %d failed\n", kLanes, kWinRows, kMaxLine, passed,
              failed);
  return failed == 0 ? 0 : 1;
}
