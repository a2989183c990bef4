#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "fbd_tnr_memory.h"
#include "fbd_tnr_model.h"
#include "fbd_tnr_scoreboard.h"

class Vfbd_tnr_top;
class VerilatedContext;

namespace fbd {
namespace tnr {
namespace tb {

struct BuildConfig {
  int max_line;
  int range_y;
};

// set by the build through -D, one executable per configuration
BuildConfig build_config();

struct TestAbort : std::runtime_error {
  explicit TestAbort(const std::string &what) : std::runtime_error(what) {}
};

// host register map
constexpr uint32_t REG_CTRL = 0x000;
constexpr uint32_t REG_STATUS = 0x004;
constexpr uint32_t REG_IRQ_ENABLE = 0x008;
constexpr uint32_t REG_FRAME_COUNT = 0x00c;
constexpr uint32_t REG_READ_ERROR_ADDRESS = 0x010;
constexpr uint32_t REG_WRITE_ERROR_ADDRESS = 0x014;
constexpr uint32_t REG_PARAMS = 0x018;
constexpr uint32_t REG_WIDTH = 0x020;
constexpr uint32_t REG_HEIGHT = 0x024;
constexpr uint32_t REG_OUTPUT_DELAY = 0x028;
constexpr uint32_t REG_PENALTY = 0x02c;
constexpr uint32_t REG_BLEND_SHIFT = 0x030;
constexpr uint32_t REG_REF_BASE0 = 0x040;
constexpr uint32_t REG_REF_BASE1 = 0x044;
constexpr uint32_t REG_REF_PITCH = 0x048;
constexpr uint32_t REG_MV_BASE0 = 0x050;
constexpr uint32_t REG_MV_BASE1 = 0x054;
constexpr uint32_t REG_MV_PITCH = 0x058;
constexpr uint32_t REG_LUMA_WEIGHT = 0x100;
constexpr uint32_t REG_CHROMA_WEIGHT = 0x180;
constexpr uint32_t REG_SAD_FACTOR = 0x200;

constexpr uint32_t CTRL_ENABLE = 1u << 0;
constexpr uint32_t CTRL_SOFT_RESET = 1u << 1;
constexpr uint32_t STATUS_STICKY_MASK = 0x7f;
constexpr uint32_t STATUS_BUSY = 1u << 8;
constexpr uint32_t STATUS_RESET_ACTIVE = 1u << 9;
constexpr uint32_t STATUS_REFERENCE_VALID = 1u << 10;

constexpr int AXIL_OKAY = 0;
constexpr int AXIL_SLVERR = 2;

std::string hex(uint32_t value);
std::string describe(const Beat &beat);

struct HostOp {
  bool write = false;
  uint32_t address = 0;
  uint32_t data = 0;
  uint8_t strobe = 0xf;
  int expect = AXIL_OKAY;
  bool done = false;
  int response = -1;
  uint32_t read_data = 0;
};

using HostOpPtr = std::shared_ptr<HostOp>;

class Bench;

// AXI4-Lite master, one write and one read in flight
class HostPort {
 public:
  explicit HostPort(Bench &bench) : bench_(bench) {}

  HostOpPtr post_write(uint32_t address, uint32_t data, int expect = AXIL_OKAY, uint8_t strobe = 0xf);
  HostOpPtr post_read(uint32_t address, int expect = AXIL_OKAY);
  void write(uint32_t address, uint32_t data, int expect = AXIL_OKAY, uint8_t strobe = 0xf);
  uint32_t read(uint32_t address, int expect = AXIL_OKAY);
  void wait(const HostOpPtr &op);
  bool idle() const { return !write_ && !read_ && write_queue_.empty() && read_queue_.empty(); }
  bool fired() const { return aw_fire_ || w_fire_ || b_fire_ || ar_fire_ || r_fire_; }
  // called when both halves of a write were taken, and again with its response
  std::function<void(const HostOp &)> on_write_accepted;
  std::function<void(const HostOp &)> on_write_done;

  void drive();
  void sample();
  void update();
  void reset_state();
  // longest wait before a request's valid rises, 0 to offer every request at once
  void set_valid_delay(int cycles) { max_valid_delay_ = cycles; }

 private:
  int pick_delay();

  Bench &bench_;
  int max_valid_delay_ = 2;
  int ready_percent_ = 80;
  std::deque<HostOpPtr> write_queue_;
  std::deque<HostOpPtr> read_queue_;
  HostOpPtr write_;
  HostOpPtr read_;
  int aw_wait_ = 0;
  int w_wait_ = 0;
  int ar_wait_ = 0;
  bool aw_sent_ = false;
  bool w_sent_ = false;
  bool ar_sent_ = false;
  bool bready_ = false;
  bool rready_ = false;
  bool aw_fire_ = false;
  bool w_fire_ = false;
  bool b_fire_ = false;
  bool ar_fire_ = false;
  bool r_fire_ = false;
  int b_resp_ = 0;
  int r_resp_ = 0;
  uint32_t r_data_ = 0;
};

class StreamSource {
 public:
  enum class Mode { Continuous, Random, LineRate };

  explicit StreamSource(Bench &bench) : bench_(bench) {}

  void set_random(int valid_percent) {
    mode_ = Mode::Random;
    valid_percent_ = valid_percent;
  }
  // the first beat of a line is offered no earlier than period cycles after the previous line's first beat
  void set_line_rate(uint64_t period) {
    mode_ = Mode::LineRate;
    line_period_ = period;
  }
  // idle cycles before the next beat, for blanking between frames
  void enqueue(const std::vector<Beat> &beats, uint64_t gap_before = 0);
  size_t pending() const { return queue_.size(); }
  bool fired() const { return fire_; }
  bool tready() const { return tready_; }
  const Beat &fired_beat() const { return fired_beat_; }

  void drive();
  void sample();
  void update();

 private:
  struct Entry {
    Beat beat;
    uint64_t gap;
  };

  bool available(const Entry &entry);

  Bench &bench_;
  Mode mode_ = Mode::Continuous;
  int valid_percent_ = 100;
  uint64_t line_period_ = 0;
  std::deque<Entry> queue_;
  bool offering_ = false;
  bool line_start_ = true;
  bool have_line_start_ = false;
  uint64_t last_line_start_ = 0;
  uint64_t gap_until_ = 0;
  bool gap_armed_ = false;
  bool fire_ = false;
  bool tready_ = false;
  Beat fired_beat_;
};

class StreamSink {
 public:
  enum class Mode { Always, Random, MidLineStall };

  explicit StreamSink(Bench &bench) : bench_(bench) {}

  void set_random(int ready_percent) {
    mode_ = Mode::Random;
    ready_percent_ = ready_percent;
  }
  // tready low for stall_cycles after beat stall_beat of every line_step-th line was taken
  void set_mid_line_stall(int stall_beat, int stall_cycles, int line_step) {
    mode_ = Mode::MidLineStall;
    stall_beat_ = stall_beat;
    stall_cycles_ = stall_cycles;
    line_step_ = line_step;
  }
  // tready held low while set, whatever the mode
  void hold(bool hold) { hold_ = hold; }
  bool offered() const { return valid_; }
  bool fired() const { return fire_; }
  const Beat &fired_beat() const { return current_; }
  // cycle in which the beat just taken was first offered
  uint64_t fired_offer_cycle() const { return offer_cycle_; }
  uint64_t stalls() const { return stalls_; }

  void drive();
  void sample();
  void update();

 private:
  Bench &bench_;
  Mode mode_ = Mode::Always;
  int ready_percent_ = 100;
  int stall_beat_ = 0;
  int stall_cycles_ = 0;
  int line_step_ = 1;
  bool hold_ = false;
  int beat_in_line_ = 0;
  uint64_t line_ = 0;
  int stall_left_ = 0;
  uint64_t stalls_ = 0;
  bool ready_ = true;
  bool valid_ = false;
  bool fire_ = false;
  bool held_ = false;
  Beat held_beat_;
  Beat current_;
  uint64_t offer_cycle_ = 0;
};

// what a test asks the monitors to check beyond the model match
struct Checks {
  bool release = false;
  bool input_never_stalls = false;
};

class Bench {
 public:
  Bench(const std::string &test, uint64_t seed, int argc, char **argv);
  ~Bench();

  Vfbd_tnr_top &top() { return *top_; }
  bool irq() const;
  const BuildConfig &config() const { return config_; }
  uint64_t cycle() const { return cycle_; }
  uint32_t random(uint32_t below);
  int uniform(int low, int high);
  bool chance(int percent);
  double gaussian(double sigma);

  void tick(uint64_t count = 1);
  void tick_until(const std::function<bool()> &done, uint64_t limit, const std::string &what);
  bool in_reset() const { return !rst_n_; }
  // at_release runs in the last cycle of rst_n low, so what it queues is offered in the first cycle after
  void power_on_reset(const std::function<void()> &at_release = nullptr);

  void fail(const std::string &message);
  bool failed() const { return failures_ != 0; }
  void note(const std::string &message);

  // registers, with a shadow of the frame set for the model and the response of every access predicted from the
  // register map's range rules
  void write_register(uint32_t address, uint32_t value, uint8_t strobe = 0xf);
  uint32_t read_register(uint32_t address);
  HostOpPtr post_register_write(uint32_t address, uint32_t value, uint8_t strobe = 0xf);
  int register_response(uint32_t address, uint32_t value, bool write) const;
  // the value a read-write register holds, merged from every write the map accepted
  bool register_value(uint32_t address, uint32_t &value) const;
  // write one to clear sticky STATUS bits, only with no frame in flight
  void clear_status(uint32_t bits);
  void write_frame_registers(const FrameRegisters &registers);
  const FrameRegisters &shadow() const { return shadow_; }
  void set_enable(bool enable);

  // frames are planned with the scoreboard as they are queued
  void send_frame(const std::vector<Beat> &beats, uint64_t gap_before = 0);
  void send_stray(const std::vector<Beat> &beats, uint64_t gap_before = 0);
  // runs until every queued beat was taken and every started frame was checked
  void drain(uint64_t limit);
  // end of test: STATUS, FRAME_COUNT, error addresses and the whole memory against the model
  void finish();

  Checks checks;
  // called in every cycle out of rst_n once the ports were sampled, before the clock edge
  std::function<void()> on_cycle;
  // the watchdog fails a test after this many cycles with work pending and no transfer on any port
  uint64_t watchdog_cycles = 100000;

  HostPort host;
  StreamSource source;
  StreamSink sink;
  AxiMemory memory;
  Scoreboard board;

 private:
  void apply_shadow(uint32_t address, uint32_t value, FrameRegisters &registers, uint32_t &ctrl);
  void watch_progress();

  std::string test_;
  uint64_t seed_;
  BuildConfig config_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vfbd_tnr_top> top_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  bool rst_n_ = false;
  int failures_ = 0;
  FrameRegisters shadow_;
  uint32_t ctrl_ = 0;
  std::map<uint32_t, uint32_t> registers_;
};

}  // namespace tb
}  // namespace tnr
}  // namespace fbd
