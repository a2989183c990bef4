#pragma once

#include <cstdint>
#include <optional>
#include <string>
#include <vector>

#include "dmem_types.h"

namespace dmem {

struct PortState {
  bool ready[kRequesters] = {};
  bool response_valid[kRequesters] = {};
  Line response_data[kRequesters] = {};
  Line response_known[kRequesters] = {};
  Request response_request[kRequesters] = {};
  bool core_idle = false;
};

// the arbiter cycle by cycle, following the grant rules of the data memory chapter
class ArbiterModel {
 public:
  Memory memory;

  // how often each rule decided a grant
  struct Counts {
    long table_holds = 0;
    long age_holds = 0;
    long promotions = 0;
    long promoted_grants = 0;
    long promoted_waits = 0;
    long bank_conflicts = 0;
  } counts;

  void reset();
  PortState outputs(bool core_reset, bool dma_reset) const;
  void step(const std::optional<Request> (&transfer)[kRequesters]);
  const std::vector<std::string>& grants() const { return grant_log_; }
  void clear_log() { grant_log_.clear(); }
  uint64_t cycle() const { return cycle_; }

 private:
  struct Waiting {
    bool valid = false;
    Request request;
    uint64_t transfer = 0;
  };

  struct StorePhase {
    bool valid = false;
    uint64_t load_grant = 0;
    uint32_t word_address = 0;
    uint32_t old_word = 0;
    uint32_t new_word = 0;
    bool old_known = false;
    bool new_known = false;
    bool promoted = false;
  };

  struct Response {
    bool valid = false;
    uint64_t cycle = 0;
    Request request;
    Line data{};
    Line known{};
  };

  uint64_t cycle_ = 0;
  Waiting waiting_[kRequesters];
  StorePhase store_[kRequesters];
  bool table_valid_[kRequesters] = {};
  uint32_t table_word_[kRequesters] = {};
  bool outstanding_[kRequesters] = {};
  Response response_[kRequesters];
  Request current_[kRequesters];
  int pointer_ = CORE;
  std::vector<std::string> grant_log_;

  bool held_by_table(const Request& request) const;
  bool held_by_age(int requester) const;
  void log(const char* what, int requester, const Request& request);
};

}  // namespace dmem
