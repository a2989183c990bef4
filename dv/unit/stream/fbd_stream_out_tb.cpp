#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vfbd_stream_out.h"
#include "verilated.h"
#include "../../coverage/fbd_coverage.h"

namespace {

constexpr int kLanes = TB_LANES;
constexpr int kContainers = 8;
constexpr int kVectorBeats = kLanes / kContainers;
constexpr int kFifoDepth = 16;
constexpr int kMaxReported = 8;

struct Beat {
  uint16_t data[kContainers];
  bool last = false;
  bool user = false;
};

struct Push {
  std::vector<uint16_t> lanes;
  bool end_of_line = false;
  bool start_of_frame = false;
};

// beats of one push, from the reference manual's push rule
std::vector<Beat> expand(const Push& push, int out_width) {
  int count = kVectorBeats;
  if (push.end_of_line) {
    const int remainder = ((out_width - 1) % kLanes + kLanes) % kLanes + 1;
    count = (remainder + kContainers - 1) / kContainers;
  }
  std::vector<Beat> beats(count);
  for (int b = 0; b < count; b++) {
    for (int c = 0; c < kContainers; c++) beats[b].data[c] = push.lanes[b * kContainers + c];
    beats[b].user = push.start_of_frame && b == 0;
    beats[b].last = push.end_of_line && b == count - 1;
  }
  return beats;
}

class Result {
 public:
  explicit Result(std::string name) : name_(std::move(name)) {}

  template <typename... Args>
  void fail(const char* format, Args... args) {
    if (errors_ < kMaxReported) {
      std::printf("stream_out LANES=%d %s: error: ", kLanes, name_.c_str());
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

class Bench {
 public:
  explicit Bench(VerilatedContext* context)
      : context_(context), top_(std::make_unique<Vfbd_stream_out>(context)) {
    // start high so the resets see a falling edge
    top_->clk = 0;
    top_->rst_n = 1;
    top_->core_rst_n = 1;
    idle();
    top_->eval();
    top_->rst_n = 0;
    top_->core_rst_n = 0;
    top_->eval();
  }

  ~Bench() {
    top_->final();
    fbd::write_coverage(top_->contextp());
  }

  Vfbd_stream_out* top() { return top_.get(); }

  void idle() {
    top_->scalar_stream_out_push_e = 0;
    top_->scalar_stream_out_flags_e = 0;
    top_->m_axis_tready = 0;
  }

  void drive_vector(const std::vector<uint16_t>& lanes) {
    for (int w = 0; w < kLanes / 2; w++) {
      top_->vector_lsu_rdata_e[w] =
          static_cast<uint32_t>(lanes[2 * w]) | (static_cast<uint32_t>(lanes[2 * w + 1]) << 16);
    }
  }

  Beat output_beat() const {
    Beat beat;
    for (int w = 0; w < 4; w++) {
      beat.data[2 * w] = static_cast<uint16_t>(top_->m_axis_tdata[w]);
      beat.data[2 * w + 1] = static_cast<uint16_t>(top_->m_axis_tdata[w] >> 16);
    }
    beat.last = top_->m_axis_tlast;
    beat.user = top_->m_axis_tuser;
    return beat;
  }

  void tick() {
    top_->clk = 1;
    context_->timeInc(1);
    top_->eval();
    top_->clk = 0;
    context_->timeInc(1);
    top_->eval();
  }

  void reset_all() {
    top_->rst_n = 0;
    top_->core_rst_n = 0;
    idle();
    top_->eval();
    for (int i = 0; i < 3; i++) tick();
    top_->rst_n = 1;
    top_->core_rst_n = 1;
    top_->eval();
  }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vfbd_stream_out> top_;
};

bool same(const Beat& a, const Beat& b) {
  for (int c = 0; c < kContainers; c++) {
    if (a.data[c] != b.data[c]) return false;
  }
  return a.last == b.last && a.user == b.user;
}

Push random_push(std::mt19937& rng, double end_rate) {
  Push push;
  push.lanes.resize(kLanes);
  for (auto& lane : push.lanes) lane = static_cast<uint16_t>(rng());
  push.end_of_line = std::uniform_real_distribution<double>(0, 1)(rng) < end_rate;
  push.start_of_frame = (rng() % 5) == 0;
  return push;
}

// one cycle of traffic, pushing when ready and accepting with a random tready
class Traffic {
 public:
  Traffic(Bench& bench, Result& result, std::mt19937& rng, int out_width)
      : bench_(bench), result_(result), rng_(rng), out_width_(out_width) {}

  void cycle(bool may_push, double push_rate, double ready_rate) {
    auto* top = bench_.top();
    top->scalar_stream_out_push_e = 0;
    top->host_stream_out_width = out_width_;
    top->m_axis_tready = std::uniform_real_distribution<double>(0, 1)(rng_) < ready_rate;
    for (int w = 0; w < kLanes / 2; w++) top->vector_lsu_rdata_e[w] = rng_();
    top->scalar_stream_out_flags_e = rng_() & 3;
    top->eval();

    // push_ready may come up one cycle after a reset, but never without room
    const int count = top->stream_out_host_fifo_count;
    const bool room = kFifoDepth - count >= kVectorBeats;
    if (top->stream_out_scalar_push_ready && !room) {
      result_.fail("push_ready with %d beats queued", count);
    }
    if (!top->stream_out_scalar_push_ready && room && grace_ == 0) {
      result_.fail("push_ready low with %d beats queued", count);
    }
    if (grace_ > 0) grace_--;
    if (count > kFifoDepth) result_.fail("fifo count %d", count);
    if (count + (top->m_axis_tvalid ? 1 : 0) != static_cast<int>(pending_.size())) {
      result_.fail("%d beats queued and %d offered, expected %zu in total", count, top->m_axis_tvalid,
                   pending_.size());
    }

    Push push;
    bool pushed = false;
    if (may_push && top->stream_out_scalar_push_ready &&
        std::uniform_real_distribution<double>(0, 1)(rng_) < push_rate) {
      push = random_push(rng_, 0.3);
      bench_.drive_vector(push.lanes);
      top->scalar_stream_out_flags_e = (push.end_of_line ? 1 : 0) | (push.start_of_frame ? 2 : 0);
      top->scalar_stream_out_push_e = 1;
      pushed = true;
      pushes_++;
    }
    top->eval();

    if (top->m_axis_tvalid && top->m_axis_tready) {
      if (pending_.empty()) {
        result_.fail("beat accepted with nothing pushed");
      } else {
        if (!same(bench_.output_beat(), pending_.front())) {
          result_.fail("beat %llu differs from the model", (unsigned long long)accepted_);
        }
        pending_.pop_front();
      }
      accepted_++;
    }
    if (pushed) {
      for (const Beat& beat : expand(push, out_width_)) pending_.push_back(beat);
    }
    bench_.tick();
  }

  void after_reset() { grace_ = 1; }
  std::deque<Beat>& pending() { return pending_; }
  uint64_t pushes() const { return pushes_; }
  uint64_t accepted() const { return accepted_; }

 private:
  Bench& bench_;
  Result& result_;
  std::mt19937& rng_;
  int out_width_;
  std::deque<Beat> pending_;
  uint64_t pushes_ = 0;
  uint64_t accepted_ = 0;
  int grace_ = 1;
};

bool run_random(Bench& bench, uint32_t seed, int out_width, double push_rate, double ready_rate) {
  Result result("random OUT_WIDTH=" + std::to_string(out_width) + " ready=" +
                std::to_string(static_cast<int>(ready_rate * 100)) + "%");
  std::mt19937 rng(seed);
  bench.reset_all();
  Traffic traffic(bench, result, rng, out_width);
  for (int cycle = 0; cycle < 6000; cycle++) traffic.cycle(true, push_rate, ready_rate);
  for (int cycle = 0; cycle < 200 && !traffic.pending().empty(); cycle++) traffic.cycle(false, 0, 1.0);
  if (!traffic.pending().empty()) result.fail("%zu beats never left", traffic.pending().size());
  if (traffic.pushes() < 100) result.fail("only %llu pushes", (unsigned long long)traffic.pushes());
  bench.idle();
  return result.passed();
}

// a core soft reset empties the fifo but keeps the offered beat until it is accepted
bool run_core_reset(Bench& bench, uint32_t seed) {
  Result result("core reset with a beat offered");
  std::mt19937 rng(seed);
  auto* top = bench.top();
  const int out_width = 2 * kLanes + 5;
  bench.reset_all();
  Traffic traffic(bench, result, rng, out_width);
  for (int cycle = 0; cycle < 40; cycle++) traffic.cycle(true, 1.0, 0.0);
  top->eval();
  if (!top->m_axis_tvalid) result.fail("no beat offered before the reset");
  if (top->stream_out_host_fifo_count == 0) result.fail("fifo empty before the reset");
  const Beat offered = bench.output_beat();

  top->core_rst_n = 0;
  top->eval();
  for (int cycle = 0; cycle < 5; cycle++) {
    top->m_axis_tready = 0;
    top->scalar_stream_out_push_e = 0;
    top->eval();
    if (!top->m_axis_tvalid) result.fail("offered beat withdrawn in the core reset");
    if (!same(bench.output_beat(), offered)) result.fail("offered beat changed in the core reset");
    if (top->stream_out_host_fifo_count != 0) result.fail("fifo not empty in the core reset");
    if (top->stream_out_scalar_push_ready) result.fail("push_ready high in the core reset");
    bench.tick();
  }
  top->core_rst_n = 1;
  top->eval();

  // only the offered beat survives, then traffic from the first cycle after the reset
  traffic.after_reset();
  while (traffic.pending().size() > 1) traffic.pending().pop_back();
  for (int cycle = 0; cycle < 3000; cycle++) traffic.cycle(true, 0.8, 0.6);
  for (int cycle = 0; cycle < 200 && !traffic.pending().empty(); cycle++) traffic.cycle(false, 0, 1.0);
  if (!traffic.pending().empty()) result.fail("%zu beats never left", traffic.pending().size());
  bench.idle();
  return result.passed();
}

// the system reset clears the output register as well
bool run_system_reset(Bench& bench, uint32_t seed) {
  Result result("system reset");
  std::mt19937 rng(seed);
  auto* top = bench.top();
  bench.reset_all();
  Traffic traffic(bench, result, rng, kLanes);
  for (int cycle = 0; cycle < 30; cycle++) traffic.cycle(true, 1.0, 0.0);
  top->rst_n = 0;
  top->core_rst_n = 0;
  top->eval();
  for (int cycle = 0; cycle < 3; cycle++) {
    if (top->m_axis_tvalid) result.fail("tvalid high in the system reset");
    bench.tick();
  }
  top->rst_n = 1;
  top->core_rst_n = 1;
  top->eval();
  traffic.pending().clear();
  traffic.after_reset();
  for (int cycle = 0; cycle < 1000; cycle++) traffic.cycle(true, 0.5, 0.5);
  for (int cycle = 0; cycle < 200 && !traffic.pending().empty(); cycle++) traffic.cycle(false, 0, 1.0);
  if (!traffic.pending().empty()) result.fail("%zu beats never left", traffic.pending().size());
  bench.idle();
  return result.passed();
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  Bench bench(context.get());

  int passed = 0;
  int failed = 0;
  auto record = [&](bool ok, const std::string& name) {
    std::printf("- %s %s\n", ok ? "pass" : "FAIL", name.c_str());
    (ok ? passed : failed)++;
  };

  uint32_t seed = 100 + kLanes;
  const std::vector<int> widths = {kLanes, 1, 9, kLanes - 1, 3 * kLanes + 17, 3840, 0, 65535};
  for (int width : widths) {
    record(run_random(bench, seed++, width, 0.6, 0.5), "random OUT_WIDTH=" + std::to_string(width));
  }
  record(run_random(bench, seed++, 3 * kLanes + 8, 1.0, 1.0), "full rate");
  record(run_random(bench, seed++, 3 * kLanes + 8, 1.0, 0.1), "heavy back-pressure");
  record(run_random(bench, seed++, 3 * kLanes + 8, 0.1, 0.9), "sparse pushes");
  record(run_core_reset(bench, seed++), "core reset with a beat offered");
  record(run_system_reset(bench, seed++), "system reset");

  std::printf("stream_out LANES=%d: %d passed, %d failed\n", kLanes, passed, failed);
  const bool assertion_failed = context->gotError();
  if (assertion_failed) std::printf("stream_out LANES=%d: assertion failures reported\n", kLanes);
  return (failed == 0 && !assertion_failed) ? 0 : 1;
}
