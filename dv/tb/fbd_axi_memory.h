#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <unordered_map>
#include <utility>
#include <vector>

namespace fbd {
namespace tb {

class Bench;
struct HostOp;

constexpr int AXI_BEAT_BYTES = 16;
constexpr int AXI_BEAT_SIZE = 4;
constexpr int AXI_BURST_INCR = 1;
constexpr int AXI_RESP_OKAY = 0;
constexpr int AXI_RESP_SLVERR = 2;
constexpr int AXI_RESP_DECERR = 3;

// rready and bready rise in this cycle after the first cycle with rst_n high
constexpr int AXI_READY_DELAY = 3;

// dma channel registers and fields
constexpr uint32_t CSR_DMA_SRC = 0x080;
constexpr uint32_t CSR_DMA_DST = 0x084;
constexpr uint32_t CSR_DMA_LENGTH = 0x088;
constexpr uint32_t CSR_DMA_CTRL = 0x08c;
constexpr uint32_t CSR_DMA_STATUS = 0x090;
constexpr uint32_t CSR_DMA_ERROR_ADDR = 0x094;

constexpr int DMA_TO_IMEM = 0;
constexpr int DMA_TO_DMEM = 1;
constexpr int DMA_TO_GAMMA = 2;
constexpr int DMA_FROM_DMEM = 3;

constexpr uint32_t DMA_START = 1u << 0;
constexpr uint32_t DMA_BUSY = 1u << 0;
constexpr uint32_t DMA_DONE = 1u << 1;
constexpr uint32_t DMA_ERROR = 1u << 2;
constexpr uint32_t DMA_ERROR_WRITE = 1u << 3;
constexpr uint32_t DMA_KIND_RESPONSE = 1u << 4;
constexpr uint32_t DMA_KIND_HALT = 2u << 4;
constexpr uint32_t DMA_KIND_RANGE = 3u << 4;
constexpr uint32_t DMA_LENGTH_MASK = 0x1fffff;

constexpr int DMA_MAX_BURST = 16;
constexpr int DMA_MAX_READS = 4;
constexpr int DMA_MAX_WRITES = 4;

constexpr uint32_t IMEM_BYTES = 0x8000;
constexpr uint32_t GAMMA_WINDOW_BYTES = 0x800;

inline uint32_t dma_ctrl(int direction) { return DMA_START | (static_cast<uint32_t>(direction & 3) << 1); }

struct DmaCommand {
  uint32_t source = 0;
  uint32_t destination = 0;
  uint32_t length = 0;
  int direction = DMA_TO_DMEM;
};

// address and beat count of each burst the engine must issue for a transfer
std::vector<std::pair<uint32_t, int>> dma_bursts(uint32_t address, uint32_t beats);

struct AxiBurst {
  bool write = false;
  uint32_t address = 0;
  int length = 0;
  int id = 0;
  int response = AXI_RESP_OKAY;
  uint64_t offer_cycle = 0;
  uint64_t accept_cycle = 0;
  uint64_t finish_cycle = 0;
};

struct AxiWriteBeat {
  uint16_t strobe = 0;
  uint64_t offer_cycle = 0;
  uint64_t accept_cycle = 0;
};

struct AxiCounters {
  uint64_t read_bursts = 0;
  uint64_t read_beats = 0;
  uint64_t write_bursts = 0;
  uint64_t write_beats = 0;
  uint64_t zero_strobe_beats = 0;
  uint64_t error_responses = 0;
  int reads_outstanding = 0;
  int max_reads_outstanding = 0;
  int writes_outstanding = 0;
  int max_writes_outstanding = 0;
};

// AXI4 slave for the m_axi port, 128-bit beats, INCR bursts, byte-addressed sparse contents
class AxiMemory {
 public:
  struct Timing {
    int aw_ready_percent = 50;
    int w_ready_percent = 50;
    int ar_ready_percent = 50;
    int read_latency = 8;
    int read_gap = 2;
    int write_latency = 6;
  };

  explicit AxiMemory(Bench &bench) : bench_(bench) {}

  // delays are drawn up to these bounds per burst and per beat
  void set_timing(const Timing &timing) { timing_ = timing; }
  const Timing &timing() const { return timing_; }

  // With idle expected, any valid on AR, AW or W fails the test.
  void set_expect_idle(bool idle) { expect_idle_ = idle; }
  // W beats with wstrb zero are legal only while the DMA soft reset or its drain may be running
  void set_drain(bool drain) { drain_ = drain; }
  // no R beat is offered before this cycle
  void hold_reads_until(uint64_t cycle) { read_hold_ = cycle; }

  // beats whose address lies in [first, last) answer with response; 0 as last clears the window
  void set_error_window(uint32_t first, uint32_t last, int response, bool reads, bool writes);

  void store(uint32_t address, const std::vector<uint8_t> &bytes);
  std::vector<uint8_t> load(uint32_t address, size_t count) const;
  void store_word(uint32_t address, uint32_t value);
  uint32_t load_word(uint32_t address) const;
  // unwritten bytes read as this function of their address
  static uint8_t fill(uint32_t address);

  const AxiCounters &counters() const { return counters_; }
  const std::vector<AxiBurst> &bursts() const { return bursts_; }
  const std::vector<AxiWriteBeat> &write_beats() const { return write_beats_; }
  // handshake cycle of every R beat since the counters were cleared
  const std::vector<uint64_t> &read_beat_cycles() const { return read_beat_cycles_; }
  void clear_counters();
  bool idle() const;
  // an AR, AW or W is offered and not yet taken
  bool offering() const { return ar_held_.valid || aw_held_.valid || w_held_.valid; }
  // first failing beat address answered, all ones when none
  uint32_t first_error_address() const { return first_error_address_; }
  // cycle of the first error response handshake, 0 when none
  uint64_t first_error_cycle() const { return first_error_cycle_; }

  void drive();
  void sample();
  void update();

 private:
  struct ReadBurst {
    size_t record;
    uint32_t address;
    int length;
    int id;
    int beat = 0;
    uint64_t due = 0;
  };

  struct WriteBeat {
    std::array<uint8_t, AXI_BEAT_BYTES> data;
    uint16_t strobe;
    bool last;
  };

  struct WriteBurst {
    size_t record = 0;
    uint32_t address = 0;
    int length = 0;
    int id = 0;
    std::vector<WriteBeat> beats;
    bool data_done = false;
  };

  struct Response {
    size_t record;
    int id;
    int code;
    uint64_t due;
  };

  struct Request {
    bool valid = false;
    uint32_t address = 0;
    int length = 0;
    int size = 0;
    int burst = 0;
    int id = 0;
  };

  struct DataBeat {
    bool valid = false;
    std::array<uint32_t, 4> words{};
    uint16_t strobe = 0;
    bool last = false;
  };

  static bool same(const Request &a, const Request &b);
  int response_for(uint32_t address, bool write) const;
  void check_request(const Request &request, bool write);
  void check_held(const char *channel, bool was_waiting, bool unchanged, bool valid);
  void check_ready(bool rready, bool bready);
  void attach_beat(const WriteBeat &beat);
  void complete_writes();
  void reset_state();
  void fail(const std::string &message);
  uint64_t delay(int bound);

  Bench &bench_;
  Timing timing_;
  bool expect_idle_ = true;
  bool drain_ = false;
  uint64_t read_hold_ = 0;

  uint32_t error_first_ = 0;
  uint32_t error_last_ = 0;
  int error_response_ = AXI_RESP_SLVERR;
  bool error_reads_ = false;
  bool error_writes_ = false;
  uint32_t first_error_address_ = 0xffffffffu;
  uint64_t first_error_cycle_ = 0;

  std::unordered_map<uint32_t, std::array<uint8_t, AXI_BEAT_BYTES>> beats_;
  std::deque<ReadBurst> reads_;
  std::deque<WriteBurst> writes_;
  std::deque<Response> responses_;
  std::vector<AxiBurst> bursts_;
  std::vector<AxiWriteBeat> write_beats_;
  std::vector<uint64_t> read_beat_cycles_;
  AxiCounters counters_;

  bool aw_ready_ = false;
  bool w_ready_ = false;
  bool ar_ready_ = false;
  bool r_valid_ = false;
  bool b_valid_ = false;
  bool r_fire_ = false;
  bool b_fire_ = false;
  std::array<uint32_t, 4> r_data_{};
  int r_code_ = AXI_RESP_OKAY;
  int r_id_ = 0;
  bool r_last_ = false;
  int b_code_ = AXI_RESP_OKAY;
  int b_id_ = 0;
  Request aw_;
  Request ar_;
  DataBeat w_;
  bool aw_fire_ = false;
  bool ar_fire_ = false;
  bool w_fire_ = false;

  // previous cycle, for the master's hold rule
  Request aw_held_;
  Request ar_held_;
  DataBeat w_held_;
  uint64_t aw_offer_ = 0;
  uint64_t ar_offer_ = 0;
  uint64_t w_offer_ = 0;
  bool in_reset_ = true;
  uint64_t out_of_reset_ = 0;
};

// Random transfers into and out of data-memory ranges that only this generator touches, one at a time, started
// by the host. A shadow of those ranges gives the expected contents on both sides.
class DmaTraffic {
 public:
  DmaTraffic(Bench &bench, uint32_t system_base);

  // beat-aligned data-memory byte range [first, last)
  void own(uint32_t first, uint32_t last);
  void set_directions(bool into, bool out_of);
  void set_max_beats(int beats) { max_beats_ = beats; }
  // fills the owned ranges by DMA and waits for it
  void initialize();
  void start(int percent);
  void stop();
  // host reads of every owned word against the shadow
  void verify();

  size_t transfers() const { return transfers_; }
  uint64_t beats() const { return beats_; }
  std::string summary() const;

 private:
  enum class State { Idle, Starting, Polling };

  DmaCommand pick();
  void tick();
  void launch(const DmaCommand &command);
  void finish(uint32_t status);

  Bench &bench_;
  uint32_t system_base_;
  std::vector<std::pair<uint32_t, uint32_t>> ranges_;
  std::unordered_map<uint32_t, uint8_t> shadow_;
  bool into_ = true;
  bool out_of_ = true;
  int max_beats_ = 24;
  int percent_ = 0;
  State state_ = State::Idle;
  DmaCommand command_;
  std::shared_ptr<HostOp> op_;
  std::function<void()> previous_tick_;
  bool running_ = false;
  size_t transfers_ = 0;
  uint64_t beats_ = 0;
  uint64_t busy_cycles_ = 0;
  uint64_t started_ = 0;
};

}  // namespace tb
}  // namespace fbd
