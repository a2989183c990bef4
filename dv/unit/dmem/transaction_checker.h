#pragma once

#include <algorithm>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "dmem_types.h"

namespace dmem {

struct Observation {
  uint64_t cycle = 0;
  bool core_reset = false;
  bool dma_reset = false;
  bool valid[kRequesters] = {};
  Request request[kRequesters];
  bool ready[kRequesters] = {};
  bool response_valid[kRequesters] = {};
  Line response_data[kRequesters] = {};
  bool core_idle = false;
};

struct LatencyStats {
  int maximum[kRequesters][KINDS] = {};
  long count[kRequesters][KINDS] = {};

  void add(const LatencyStats& other) {
    for (int r = 0; r < kRequesters; r++)
      for (int k = 0; k < KINDS; k++) {
        maximum[r][k] = std::max(maximum[r][k], other.maximum[r][k]);
        count[r][k] += other.count[r][k];
      }
  }
};

// grant cycles are inferred from response cycles (a read answers two cycles after its grant, a write and a
// store phase one) and every access is applied in that order. processing runs a fixed delay behind the ports,
// so a response dropped by a requester reset is known before its possible grant cycles are reached.
class TransactionChecker {
 public:
  using Report = std::function<void(const std::string&)>;

  explicit TransactionChecker(Report report) : report_(std::move(report)) {}

  Memory memory;
  LatencyStats stats;

  void system_reset();
  void observe(const Observation& observation);
  void flush();
  long checked_reads() const { return checked_reads_; }
  long checked_atomics() const { return checked_atomics_; }

 private:
  static constexpr uint64_t kDelay = 24;

  struct Outstanding {
    bool valid = false;
    Request request;
    uint64_t transfer = 0;
    bool reset_seen = false;
    bool late = false;
  };

  struct Event {
    uint64_t grant = 0;
    uint64_t transfer = 0;
    int requester = 0;
    Request request;
    Line data{};
  };

  struct Uncertain {
    uint32_t start = 0;
    uint32_t count = 0;
    uint64_t from = 0;
    uint64_t until = 0;
  };

  struct Touch {
    uint64_t grant = 0;
    uint64_t transfer = 0;
    int requester = 0;
    bool atomic = false;
  };

  Report report_;
  Outstanding outstanding_[kRequesters];
  std::multimap<uint64_t, Event> events_;
  std::vector<Uncertain> uncertain_;
  std::map<uint32_t, std::deque<Touch>> touches_;
  long checked_reads_ = 0;
  long checked_atomics_ = 0;

  void fail(uint64_t cycle, const char* format, ...);
  void resolve_dropped(int requester, uint64_t done_by);
  void process_until(uint64_t last_grant);
  void process_cycle(uint64_t grant, std::vector<Event>& events);
  void apply_uncertain(uint64_t grant);
  void check_order(const Event& event, uint32_t word_address);
};

}  // namespace dmem
