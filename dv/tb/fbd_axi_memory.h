#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <unordered_map>
#include <vector>

namespace fbd {
namespace tb {

class Bench;

constexpr int AXI_BEAT_BYTES = 16;
constexpr int AXI_BEAT_SIZE = 4;
constexpr int AXI_BURST_INCR = 1;
constexpr int AXI_RESP_OKAY = 0;
constexpr int AXI_RESP_SLVERR = 2;
constexpr int AXI_RESP_DECERR = 3;

struct AxiBurst {
  bool write = false;
  uint32_t address = 0;
  int length = 0;
  int id = 0;
  int response = AXI_RESP_OKAY;
  uint64_t accept_cycle = 0;
  uint64_t finish_cycle = 0;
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

  // With idle expected, any valid on AR, AW or W and any low rready or bready out of reset fail the test.
  void set_expect_idle(bool idle) { expect_idle_ = idle; }
  void set_max_burst(int beats) { max_burst_ = beats; }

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
  void clear_counters();
  bool idle() const;
  // first failing beat address answered, all ones when none
  uint32_t first_error_address() const { return first_error_address_; }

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
    bool has_address = false;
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
  void attach_beat(const WriteBeat &beat);
  void attach_address(size_t record, const Request &request);
  void check_beats(WriteBurst &burst);
  void complete_writes();
  void reset_state();
  void fail(const std::string &message);
  uint64_t delay(int bound);

  Bench &bench_;
  Timing timing_;
  bool expect_idle_ = true;
  int max_burst_ = 16;

  uint32_t error_first_ = 0;
  uint32_t error_last_ = 0;
  int error_response_ = AXI_RESP_SLVERR;
  bool error_reads_ = false;
  bool error_writes_ = false;
  uint32_t first_error_address_ = 0xffffffffu;

  std::unordered_map<uint32_t, std::array<uint8_t, AXI_BEAT_BYTES>> beats_;
  std::deque<ReadBurst> reads_;
  std::deque<WriteBurst> writes_;
  std::deque<Response> responses_;
  std::vector<AxiBurst> bursts_;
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
  bool in_reset_ = true;
};

}  // namespace tb
}  // namespace fbd
