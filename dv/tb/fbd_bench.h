#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "fbd_axi_memory.h"
#include "fbd_encode.h"

class Vfbd_top;
class VerilatedContext;

namespace fbd {
namespace tb {

struct BuildConfig {
  int lanes;
  int win_rows;
  int max_line;
};

// values set by the build through -D, one executable per configuration
BuildConfig build_config();

// A build of a synthesized netlist has no bound probes, so the checks that read them are left out.
#ifdef FBD_PORTS_ONLY
constexpr bool ports_only = true;
#else
constexpr bool ports_only = false;
#endif

struct TestAbort : std::runtime_error {
  explicit TestAbort(const std::string &what) : std::runtime_error(what) {}
};

struct StreamBeat {
  uint16_t data[8];
  bool last;
  bool user;
};

bool operator==(const StreamBeat &a, const StreamBeat &b);
std::string describe(const StreamBeat &beat);

enum class Response { Okay = 0, SlvErr = 2, Any = -1 };

struct HostOp {
  bool write = false;
  uint32_t address = 0;
  uint32_t data = 0;
  uint8_t strobe = 0xf;
  Response expect = Response::Okay;
  bool done = false;
  int response = -1;
  uint32_t read_data = 0;
  uint64_t start_cycle = 0;
  uint64_t accept_cycle = 0;
  uint64_t done_cycle = 0;
  // cycle in which bvalid or rvalid was first high for this op, as the trace counts cycles
  uint64_t response_cycle = 0;
  // valid is not offered before this cycle
  uint64_t not_before = 0;
};

using HostOpPtr = std::shared_ptr<HostOp>;

class Bench;

class HostPort {
 public:
  explicit HostPort(Bench &bench) : bench_(bench) {}

  // delays of 0 give back-to-back transfers with valid asserted as soon as the op is queued
  void set_delays(int max_valid_delay, int ready_percent);

  HostOpPtr post_write(uint32_t address, uint32_t data, Response expect = Response::Okay, uint8_t strobe = 0xf);
  HostOpPtr post_read(uint32_t address, Response expect = Response::Okay);
  void write(uint32_t address, uint32_t data, Response expect = Response::Okay, uint8_t strobe = 0xf);
  uint32_t read(uint32_t address, Response expect = Response::Okay);
  void wait(const HostOpPtr &op);
  bool idle() const;

  void drive();
  void sample();
  void update();
  void reset_state();

 private:
  void finish(const HostOpPtr &op, int response, uint32_t data);
  int pick_delay();
  bool pick_ready();

  Bench &bench_;
  int max_valid_delay_ = 3;
  int ready_percent_ = 70;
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
  enum class Mode { Continuous, Random, Rate };

  explicit StreamSource(Bench &bench) : bench_(bench) {}

  void set_continuous() { mode_ = Mode::Continuous; }
  void set_random(int valid_percent);
  // one beat every period cycles (fractional), each line taking line_period cycles from its first beat
  void set_rate(double period, double line_period);
  void enqueue(const std::vector<StreamBeat> &beats);
  void clear();
  size_t pending() const { return queue_.size(); }
  size_t sent() const { return sent_; }
  bool offering() const { return offering_; }

  void drive();
  void sample();
  void update();

 private:
  bool available();

  Bench &bench_;
  Mode mode_ = Mode::Continuous;
  int valid_percent_ = 100;
  double period_ = 1.0;
  double line_period_ = 0.0;
  uint64_t rate_start_ = 0;
  bool rate_started_ = false;
  uint64_t line_index_ = 0;
  uint64_t beat_in_line_ = 0;
  std::deque<StreamBeat> queue_;
  bool offering_ = false;
  bool fire_ = false;
  size_t sent_ = 0;
};

struct ReceivedBeat {
  StreamBeat beat;
  uint64_t cycle;
};

class StreamSink {
 public:
  explicit StreamSink(Bench &bench) : bench_(bench) {}

  void set_ready_percent(int percent) {
    ready_percent_ = percent;
    policy_ = nullptr;
  }
  // the policy sees the cycle and the beats taken so far and returns tready
  void set_policy(std::function<bool(uint64_t, size_t)> policy) { policy_ = std::move(policy); }
  const std::vector<ReceivedBeat> &beats() const { return beats_; }
  void clear() { beats_.clear(); }
  bool offered() const { return valid_; }

  void drive();
  void sample();
  void update();

 private:
  Bench &bench_;
  int ready_percent_ = 100;
  std::function<bool(uint64_t, size_t)> policy_;
  bool ready_ = true;
  bool valid_ = false;
  bool fire_ = false;
  bool held_ = false;
  StreamBeat held_beat_{};
  StreamBeat current_{};
  std::vector<ReceivedBeat> beats_;
};

struct IssueRecord {
  uint32_t pc;
  uint64_t cycle;
  uint32_t port_stalls;
  uint32_t stream_stalls;
  uint32_t idle_cycles;
};

enum WritePort { PORT_SRF_A = 0, PORT_SRF_B = 1, PORT_VRF_L = 2, PORT_VRF_V = 3, PORT_VRF_P = 4 };

struct WriteRecord {
  int port;
  int index;
  uint64_t cycle;
  uint32_t scalar;
  std::vector<uint16_t> lanes;
};

// the arbiter's view at the first cycle of each core soft reset
struct CoreResetRecord {
  uint64_t cycle;
  bool core_inside;
  bool host_inside;
};

struct ErrorRecord {
  uint64_t cycle;
  int cause;
};

// data-memory requests as the wait probe numbers them
enum DmemRequester { DMEM_CORE = 0, DMEM_DMA = 1, DMEM_HOST = 2, DMEM_REQUESTERS = 3 };
enum DmemKind { DMEM_READ = 0, DMEM_WRITE = 1, DMEM_SYNC_READ = 2, DMEM_SYNC_WRITE = 3, DMEM_ATOMIC = 4, DMEM_KINDS = 5 };

// longest wait at each arbiter port, transfer and response cycles included
struct DmemWaits {
  uint32_t longest[DMEM_REQUESTERS][DMEM_KINDS] = {};
  uint64_t count[DMEM_REQUESTERS][DMEM_KINDS] = {};
};

class Trace {
 public:
  void clear();
  void on_cycle(bool issue, uint32_t pc, int stall, bool error, int cause);
  void on_scalar_write(int port, int index, uint32_t data);
  void on_vector_write(int port, int index, int lanes, const uint32_t *words);
  void on_dmem_wait(int requester, int kind, int cycles);

  std::vector<IssueRecord> issues;
  std::vector<WriteRecord> writes;
  std::vector<ErrorRecord> errors;
  std::vector<uint8_t> stall_by_cycle;
  // per cycle from first_cycle: 0 issue, 1 port stall, 2 stream stall, 3 idle
  std::vector<uint8_t> kind_by_cycle;
  uint64_t first_cycle = 0;
  std::function<void(const IssueRecord &)> on_issue;
  uint64_t cycle = 0;
  std::vector<CoreResetRecord> core_resets;
  DmemWaits dmem_waits;
  bool core_reset_level = false;

 private:
  uint32_t port_stalls_ = 0;
  uint32_t stream_stalls_ = 0;
  uint32_t idle_cycles_ = 0;
};

class Bench {
 public:
  Bench(const std::string &test, uint64_t seed, int argc, char **argv);
  ~Bench();

  Vfbd_top &top() { return *top_; }
  VerilatedContext &context() { return *context_; }
  const BuildConfig &config() const { return config_; }
  uint64_t cycle() const { return cycle_; }
  uint64_t seed() const { return seed_; }
  const std::string &test() const { return test_; }
  std::mt19937_64 &rng() { return rng_; }
  uint32_t random(uint32_t below);
  bool chance(int percent);

  void tick(uint64_t count = 1);
  void tick_until(const std::function<bool()> &done, uint64_t limit, const char *what);
  void set_rst_n(bool value) { rst_n_ = value; }
  bool in_reset() const { return !rst_n_; }
  void set_test_mode(bool value) { test_mode_ = value; }
  void power_on_reset(int cycles = 5);
  void set_watchdog(uint64_t cycles) { watchdog_ = cycle_ + cycles; }
  // called at the start of every cycle, for background traffic
  std::function<void()> on_tick;
  // called after every evaluation, for waveform and activity writers
  std::function<void()> on_eval;

  void fail(const std::string &message);
  bool failed() const { return failures_ != 0; }
  int failures() const { return failures_; }
  void note(const std::string &message);

  // program helpers built on the host port
  void load_program(const std::vector<enc::Bundle> &program, uint32_t first = 0);
  void write_coef_set(int set, const int coef[5], int shift, int32_t bias, int sat_lo, int sat_hi);
  void start(uint32_t start_pc = 0);
  void wait_halted(uint64_t limit);
  bool poll_halted(uint64_t limit);

  HostPort host;
  StreamSource source;
  StreamSink sink;
  AxiMemory memory;
  Trace trace;

 private:
  std::string test_;
  uint64_t seed_;
  BuildConfig config_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vfbd_top> top_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t watchdog_ = 0;
  bool rst_n_ = false;
  bool test_mode_ = false;
  int failures_ = 0;
};

Bench *current_bench();

}  // namespace tb
}  // namespace fbd
