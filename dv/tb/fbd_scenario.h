#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <utility>
#include <vector>

#include "fbd_bench.h"

namespace fbd {

struct Config;

namespace tb {

struct Scenario {
  std::string name;
  std::vector<enc::Bundle> program;
  uint32_t start_pc = 0;
  // control register writes made by the host before the run, in order
  std::vector<std::pair<uint32_t, uint32_t>> setup;
  std::vector<StreamBeat> input;
  uint64_t cycle_limit = 200000;
  bool check_line_cycles = false;
  // data-memory words the RTL already holds, given to the model before the run
  std::vector<std::pair<uint32_t, uint32_t>> model_memory;
  // data-memory byte addresses read by the host after the halt and compared with the model
  std::vector<uint32_t> memory_reads;
  // every load, tas and faa must write its register exactly at its fixed latency
  bool check_access_latency = false;
  // for tests that load the program and start the core themselves
  bool preloaded = false;
  std::function<void(Bench &)> launch;
};

struct Expected {
  bool halted = false;
  std::vector<uint32_t> pcs;
  std::vector<uint32_t> port_stalls;
  std::vector<WriteRecord> writes;
  std::vector<StreamBeat> output;
  uint32_t cause = 0;
  uint32_t error_pc = 0;
  std::vector<uint32_t> line_cycles;
  uint32_t line_cycles_after_halt = 0;
  std::vector<uint32_t> memory;
  // ERROR_STATUS at the halt, which compare() leaves to the test
  uint32_t error_status = 0;
  // the last bundle issued when the model reached each stage
  std::vector<uint32_t> stage_pcs;
};

// host writes and input given while the core waits after the bundle at waiting_pc
struct Stage {
  uint32_t waiting_pc = 0;
  std::vector<std::pair<uint32_t, uint32_t>> host;
  std::vector<StreamBeat> input;
};

struct Observed {
  std::vector<IssueRecord> issues;
  std::vector<WriteRecord> writes;
  std::vector<StreamBeat> output;
  uint32_t cause = 0;
  uint32_t error_pc = 0;
  std::vector<uint32_t> line_cycles;
  uint32_t line_cycles_after_halt = 0;
  // true where no stream stall or idle cycle fell between a wfl release and the next wfl
  std::vector<bool> line_contract;
  std::vector<uint32_t> memory;
  uint64_t first_cycle = 0;
  std::vector<uint8_t> kind_by_cycle;
};

// the reference model side, kept in one file so that only it depends on the model's interface
// model settings of a build, with the data memory
Config model_config(const BuildConfig &config);
Expected run_model(const Scenario &scenario, const BuildConfig &config);
// the model takes each stage in turn when it blocks
Expected run_model_staged(const Scenario &scenario, const BuildConfig &config, const std::vector<Stage> &stages);
uint32_t model_reset_value(uint32_t offset, const BuildConfig &config);

// with this set, scenarios run on the model alone and print a summary, to check test programs
extern bool model_only;

Observed run_rtl(Bench &bench, const Scenario &scenario);
bool compare(Bench &bench, const Scenario &scenario, const Expected &expected, const Observed &observed);
bool run_and_compare(Bench &bench, const Scenario &scenario);
Observed run_and_compare_observed(Bench &bench, const Scenario &scenario, bool *same);

// input beats for lines of pixels with the given number of components, containers in pixel order
std::vector<StreamBeat> make_lines(const std::vector<std::vector<uint16_t>> &lines, int components,
                                   bool start_of_frame);

}  // namespace tb
}  // namespace fbd
