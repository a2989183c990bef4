#include "fbd_model.h"
#include "fbd_scenario.h"

namespace fbd {
namespace tb {

Config model_config(const BuildConfig &config) {
  Config result;
  result.lanes = config.lanes;
  result.win_rows = config.win_rows;
  result.max_line = config.max_line;
  result.has_data_memory = true;
  return result;
}

namespace {

bool is_wfl(const enc::Bundle &bundle) { return enc::field(enc::scalar_slot(bundle), 42, 6) == enc::SOP_WFL; }

void feed(Model &model, const std::vector<StreamBeat> &beats) {
  for (const StreamBeat &beat : beats) {
    Beat converted;
    for (int k = 0; k < 8; ++k) converted.data[static_cast<size_t>(k)] = beat.data[k];
    converted.last = beat.last;
    converted.user = beat.user;
    model.feed(converted);
  }
}

}  // namespace

Expected run_model(const Scenario &scenario, const BuildConfig &config) { return run_model_staged(scenario, config, {}); }

Expected run_model_staged(const Scenario &scenario, const BuildConfig &config, const std::vector<Stage> &stages) {
  Model model(model_config(config));
  for (const auto &write : scenario.setup) model.host_write(write.first, write.second);
  for (const auto &word : scenario.model_memory) model.host_write(enc::HOST_DMEM_BASE + word.first, word.second);
  for (size_t index = 0; index < scenario.program.size(); ++index)
    model.write_bundle(static_cast<uint32_t>(index), scenario.program[index]);
  feed(model, scenario.input);
  model.host_write(enc::CSR_START_PC, scenario.start_pc);
  model.run();

  Expected expected;
  size_t seen_issues = 0;
  size_t wfl_count = 0;
  size_t next_stage = 0;
  Model::State state = Model::State::Running;
  while (model.cycle() < scenario.cycle_limit) {
    state = model.step();
    if (state == Model::State::Blocked && next_stage < stages.size()) {
      const Stage &stage = stages[next_stage++];
      expected.stage_pcs.push_back(model.pc());
      for (const auto &write : stage.host) model.host_write(write.first, write.second);
      feed(model, stage.input);
      state = Model::State::Running;
    }
    for (; seen_issues < model.issues().size(); ++seen_issues) {
      uint32_t pc = model.issues()[seen_issues].pc;
      if (pc < scenario.program.size() && is_wfl(scenario.program[pc])) {
        if (wfl_count > 0) expected.line_cycles.push_back(model.line_cycles());
        ++wfl_count;
      }
    }
    if (state != Model::State::Running) break;
  }
  expected.halted = state == Model::State::Halted;
  expected.line_cycles_after_halt = model.line_cycles();

  for (const Issue &issue : model.issues()) {
    expected.pcs.push_back(issue.pc);
    expected.port_stalls.push_back(issue.port_stall_cycles);
  }
  for (const RegWrite &write : model.writes()) {
    WriteRecord record{static_cast<int>(write.port), write.index, write.cycle, write.scalar, write.vector};
    expected.writes.push_back(record);
  }
  for (const Beat &beat : model.output()) {
    StreamBeat converted{};
    for (int k = 0; k < 8; ++k) converted.data[k] = beat.data[static_cast<size_t>(k)];
    converted.last = beat.last;
    converted.user = beat.user;
    expected.output.push_back(converted);
  }
  for (uint32_t address : scenario.memory_reads) expected.memory.push_back(model.host_read(enc::HOST_DMEM_BASE + address));
  expected.cause = model.cause();
  expected.error_pc = model.error_pc();
  expected.error_status = model.error_status();
  return expected;
}

uint32_t model_reset_value(uint32_t offset, const BuildConfig &config) {
  Model model(model_config(config));
  return model.host_read(offset);
}

}  // namespace tb
}  // namespace fbd
