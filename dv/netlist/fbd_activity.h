#pragma once

#include <cstdint>
#include <memory>
#include <string>

#include "fbd_bench.h"

class VerilatedSaifC;

namespace fbd {
namespace netlist {

// Switching activity of one active-line window and one blanking window, each written to a SAIF
// file of its own. Both windows are placed by the output stream alone, so the same placement
// holds for the RTL and the netlist: the active window opens a given number of cycles after the
// first beat of an output line, the blanking window a given number after its last beat.
class ActivityWindows {
 public:
  explicit ActivityWindows(tb::Bench &bench);
  ~ActivityWindows();

 private:
  struct Window {
    const char *name;
    std::unique_ptr<VerilatedSaifC> start;
    std::unique_ptr<VerilatedSaifC> saif;
    uint64_t offset;
    uint64_t cycles;
    uint64_t first = 0;
    bool placed = false;
    bool open = false;
    bool done = false;
    size_t beats = 0;
  };

  void on_eval();
  void step(Window &window, uint64_t anchor_cycle);

  tb::Bench &bench_;
  std::string stem_;
  bool enabled_ = false;
  size_t line_ = 0;
  Window active_{"active", nullptr, nullptr, 0, 0};
  Window blanking_{"blanking", nullptr, nullptr, 0, 0};
  size_t beats_seen_ = 0;
  size_t lines_seen_ = 0;
  uint64_t line_first_cycle_ = 0;
  uint64_t line_last_cycle_ = 0;
  bool line_started_ = false;
  bool line_finished_ = false;
};

}  // namespace netlist
}  // namespace fbd
