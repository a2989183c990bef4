#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "fbd_bench.h"
#include "fbd_model.h"

namespace fbd {
namespace tb {

// Random host accesses to data-memory words that only the host touches, one at a time, each checked
// against a model that sees the same accesses in the same order.
class HostTraffic {
 public:
  explicit HostTraffic(Bench &bench);

  // byte addresses in the data memory, word aligned; sync words must lie in the synchronisation window
  void own(const std::vector<uint32_t> &plain, const std::vector<uint32_t> &sync);
  void initialize();
  void start(int percent);
  void stop();

  uint32_t word(uint32_t address) { return model_.host_read(enc::HOST_DMEM_BASE + address); }
  size_t completed() const { return completed_; }
  size_t atomics() const { return atomics_; }
  std::string summary() const;

 private:
  void tick();
  void post();
  void finish();

  Bench &bench_;
  Model model_;
  std::vector<uint32_t> plain_;
  std::vector<uint32_t> sync_;
  int percent_ = 0;
  HostOpPtr op_;
  uint32_t expected_ = 0;
  bool check_data_ = false;
  size_t completed_ = 0;
  size_t atomics_ = 0;
  size_t refused_ = 0;
};

}  // namespace tb
}  // namespace fbd
