#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <unordered_map>
#include <vector>

#include "fbd_tnr_model.h"

namespace fbd {
namespace tnr {
namespace tb {

class Bench;

constexpr int AXI_SIZE_16_BYTES = 4;
constexpr int AXI_BURST_INCR = 1;
constexpr int AXI_OKAY = 0;
constexpr int AXI_SLVERR = 2;
constexpr int AXI_DECERR = 3;
constexpr int AXI_BURST_BEATS_MAX = 16;
constexpr int AXI_READS_OUTSTANDING_MAX = 12;
// every container of a read beat answered with an error
constexpr uint16_t ERROR_READ_PATTERN = 0xdead;

struct BusBurst {
  bool write = false;
  uint32_t address = 0;
  int beats = 0;
  bool error = false;
  // answered DECERR rather than SLVERR
  bool decode = false;
  // taken before a soft reset held, so it belongs to no frame after it
  bool drained = false;
  uint64_t accept_cycle = 0;
  uint64_t done_cycle = 0;
};

// AXI4 slave behind m_axi: one beat-granular store, bursts checked against the master's rules
class AxiMemory {
 public:
  struct Timing {
    int ar_ready_percent = 60;
    int aw_ready_percent = 60;
    int w_ready_percent = 70;
    int read_latency = 40;
    int read_spread = 20;
    int r_gap_percent = 10;
    int write_latency = 8;
  };

  explicit AxiMemory(Bench &bench);

  void set_timing(const Timing &timing) { timing_ = timing; }
  void set_error_rule(const ErrorRule &rule) { error_rule_ = rule; }
  // error bursts where this also holds answer DECERR instead of SLVERR
  void set_decode_error_rule(const ErrorRule &rule) { decode_error_rule_ = rule; }
  const ErrorRule &error_rule() const { return error_rule_; }
  // contents of a beat never written, shared with the model's memory
  const std::array<uint8_t, BEAT_BYTES> &fill() const { return fill_; }

  std::array<uint8_t, BEAT_BYTES> read_beat(uint32_t address) const;
  const std::unordered_map<uint32_t, std::array<uint8_t, BEAT_BYTES>> &written() const { return beats_; }
  bool idle() const;
  bool fired() const { return ar_fire_ || aw_fire_ || w_fire_ || r_fire_ || b_fire_; }
  int reads_outstanding() const { return reads_outstanding_; }
  // write bursts taken whose W beats or response are still to come
  size_t writes_outstanding() const { return writes_.size() + responses_.size(); }
  int max_reads_outstanding() const { return max_reads_outstanding_; }
  // AR and AW taken since reset of the bench
  size_t bursts_taken() const { return bursts_.size(); }
  const std::vector<BusBurst> &bursts() const { return bursts_; }
  // the first error response of a burst that no soft reset drained, since the last clear
  bool first_error(bool write, uint32_t &address) const;
  void clear_first_error(bool read, bool write);
  // cycle from which the block is out of its soft reset, as the bus shows it
  uint64_t soft_reset_exit_cycle() const { return soft_reset_exit_cycle_; }
  bool in_soft_reset() const { return forbid_requests_; }
  // soft reset: every write burst still owed data may finish with wstrb zero, and no AR or AW may be taken
  void open_drain();
  uint64_t drained_beats() const { return drained_beats_; }
  // forbid from the response of the write that sets CTRL.SOFT_RESET; the release waits for the drain, because the
  // block stays in the soft reset until every outstanding read beat, W beat and write response has passed
  void forbid_requests(bool forbid);

  // AR taken, and write response taken
  std::function<void(const BusBurst &)> on_read;
  std::function<void(const BusBurst &)> on_write;

  void drive();
  void sample();
  void update();

 private:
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
    std::array<uint8_t, BEAT_BYTES> bytes{};
    uint16_t strobe = 0;
    bool last = false;
  };

  struct ReadBurst {
    size_t record;
    int beat = 0;
    uint64_t due = 0;
  };

  struct WriteBurst {
    size_t record;
    std::vector<DataBeat> beats;
    bool drainable = false;
  };

  struct Response {
    size_t record;
    std::vector<DataBeat> beats;
    uint64_t due;
  };

  void check_request(const Request &request, const char *channel);
  void check_held(const char *channel, bool was_waiting, bool valid, bool unchanged);
  void reset_state();
  void fail(const std::string &message);
  static bool same(const Request &a, const Request &b);

  Bench &bench_;
  Timing timing_;
  ErrorRule error_rule_;
  ErrorRule decode_error_rule_;
  std::array<uint8_t, BEAT_BYTES> fill_{};
  std::unordered_map<uint32_t, std::array<uint8_t, BEAT_BYTES>> beats_;
  std::vector<BusBurst> bursts_;
  std::deque<ReadBurst> reads_;
  std::deque<WriteBurst> writes_;
  std::deque<Response> responses_;
  int reads_outstanding_ = 0;
  int max_reads_outstanding_ = 0;
  uint64_t last_read_due_ = 0;
  bool forbid_requests_ = false;
  bool release_pending_ = false;
  uint64_t forbid_cycle_ = 0;
  uint64_t soft_reset_exit_cycle_ = 0;
  bool draining_ = false;
  bool read_error_seen_ = false;
  bool write_error_seen_ = false;
  uint32_t read_error_address_ = 0;
  uint32_t write_error_address_ = 0;
  uint64_t ar_offer_cycle_ = 0;
  uint64_t aw_offer_cycle_ = 0;
  uint64_t w_offer_cycle_ = 0;
  uint64_t drained_beats_ = 0;

  bool in_reset_ = true;
  bool ar_ready_ = false;
  bool aw_ready_ = false;
  bool w_ready_ = false;
  bool r_valid_ = false;
  bool b_valid_ = false;
  std::array<uint8_t, BEAT_BYTES> r_bytes_{};
  int r_code_ = AXI_OKAY;
  bool r_last_ = false;
  int b_code_ = AXI_OKAY;
  bool ar_fire_ = false;
  bool aw_fire_ = false;
  bool w_fire_ = false;
  bool r_fire_ = false;
  bool b_fire_ = false;
  Request ar_;
  Request aw_;
  DataBeat w_;
  Request ar_held_;
  Request aw_held_;
  DataBeat w_held_;
};

}  // namespace tb
}  // namespace tnr
}  // namespace fbd
