#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <sstream>

#include "fbd_model.h"
#include "top_tests.h"

namespace fbd {
namespace top {

namespace {

constexpr uint32_t GAMMA_CTRL = 0x0c0;
constexpr uint32_t GAMMA_STATUS = 0x0c4;
constexpr uint32_t GAMMA_ZERO = 0x0c8;
constexpr uint32_t CHROMA_DOWN = 0x0e0;
constexpr uint32_t CHROMA_UP = 0x0e4;
constexpr int STATUS_WAITING_BIT = 4;

using Writes = std::vector<std::pair<uint32_t, uint32_t>>;
using tb::HostOpPtr;

struct GammaSet {
  uint32_t words[4][128];
  uint32_t zero[4];
};

std::string work_stem(Bench &bench) {
  const char *work = std::getenv("FBD_WORK");
  if (!work) throw tb::TestAbort("FBD_WORK is not set");
  return std::string(work) + "/" + bench.test() + "_s" + std::to_string(bench.seed());
}

std::string root_path() {
  const char *root = std::getenv("FBD_ROOT");
  if (!root) throw tb::TestAbort("FBD_ROOT is not set");
  return root;
}

void run_python(Bench &bench, const std::string &arguments) {
  const char *python = std::getenv("PYTHON");
  std::string command = std::string(python ? python : "python3") + " " + arguments;
  std::fflush(stdout);
  int status = std::system(command.c_str());
  if (status != 0) {
    bench.fail("reference script failed (status " + std::to_string(status) + "): " + command);
    throw tb::TestAbort("reference script");
  }
}

std::string reference_script() { return root_path() + "/dv/py/pixel_reference.py"; }

// the four reference tables and the formula output for every 12-bit code
GammaSet reference_tables(Bench &bench, std::vector<std::vector<int>> *expected = nullptr) {
  std::string stem = work_stem(bench);
  run_python(bench, root_path() + "/dv/py/gamma_tables.py --tables " + stem + "_tables.txt --expected " + stem +
                        "_expected.txt");
  GammaSet set{};
  std::ifstream tables(stem + "_tables.txt");
  std::string word;
  for (int table = 0; table < 4; ++table) {
    int index = 0;
    std::string name;
    int zero = 0;
    tables >> word >> index >> name >> word >> zero;
    set.zero[table] = static_cast<uint32_t>(zero);
    for (int segment = 0; segment < 128; ++segment) {
      int number = 0;
      long base = 0;
      long slope = 0;
      tables >> number >> base >> slope;
      set.words[table][segment] =
          (static_cast<uint32_t>(base) & 0xffff) | ((static_cast<uint32_t>(slope) & 0xffff) << 16);
    }
  }
  if (!tables) {
    bench.fail("cannot parse the gamma table file");
    throw tb::TestAbort("gamma tables");
  }
  if (expected) {
    std::ifstream values(stem + "_expected.txt");
    expected->assign(4, std::vector<int>(4096));
    for (int table = 0; table < 4; ++table) {
      int index = 0;
      values >> word >> index;
      for (int code = 0; code < 4096; ++code) values >> (*expected)[table][code];
    }
    if (!values) {
      bench.fail("cannot parse the gamma formula file");
      throw tb::TestAbort("gamma formula");
    }
  }
  return set;
}

GammaSet rotated(const GammaSet &set, int by) {
  GammaSet result{};
  for (int table = 0; table < 4; ++table) {
    int from = (table + by) % 4;
    std::copy(set.words[from], set.words[from] + 128, result.words[table]);
    result.zero[table] = set.zero[from] + static_cast<uint32_t>(by);
  }
  return result;
}

void add_tables(Writes &writes, const GammaSet &set) {
  for (int table = 0; table < 4; ++table) {
    for (int segment = 0; segment < 128; ++segment)
      writes.push_back({HOST_GAMMA_BASE + 512 * table + 4 * segment, set.words[table][segment]});
    writes.push_back({GAMMA_ZERO + 4 * static_cast<uint32_t>(table), set.zero[table]});
  }
}

std::vector<uint16_t> random_inputs(Bench &bench, int count) {
  std::vector<uint16_t> values(static_cast<size_t>(count));
  for (uint16_t &value : values) {
    uint32_t pick = bench.random(8);
    if (pick == 0) {
      value = 0;
    } else if (pick == 1) {
      value = static_cast<uint16_t>(bench.random(64));
    } else {
      value = static_cast<uint16_t>(bench.random(65536) >> bench.random(12));
    }
  }
  return values;
}

// cycles from the previous response to the next, over back-to-back writes
uint64_t longest_service(const std::vector<HostOpPtr> &ops) {
  uint64_t longest = 0;
  for (size_t index = 1; index < ops.size(); ++index) {
    uint64_t start = std::max(ops[index]->start_cycle, ops[index - 1]->done_cycle);
    longest = std::max(longest, ops[index]->done_cycle - start);
  }
  return longest;
}

std::vector<uint16_t> output_containers(const tb::Observed &observed) {
  std::vector<uint16_t> result;
  for (const StreamBeat &beat : observed.output) result.insert(result.end(), beat.data, beat.data + 8);
  return result;
}

// one frame start per stage: the core waits in the wff after waiting_pc while the host writes and the input lands
struct Stage {
  uint32_t waiting_pc = 0;
  Writes host;
  std::vector<StreamBeat> input;
  // posted with the input and never waited for; the model does not see them, so they must not change what a
  // later gamma reads
  Writes racing;
  int racing_lead = 0;
};

struct StagedRun {
  std::vector<Stage> stages;
  std::vector<HostOpPtr> racing_ops;
};

Model model_for(const tb::BuildConfig &config) {
  Config model_config;
  model_config.lanes = config.lanes;
  model_config.win_rows = config.win_rows;
  model_config.max_line = config.max_line;
  return Model(model_config);
}

void feed_model(Model &model, const std::vector<StreamBeat> &beats) {
  for (const StreamBeat &beat : beats) {
    Beat converted;
    for (int k = 0; k < 8; ++k) converted.data[static_cast<size_t>(k)] = beat.data[k];
    converted.last = beat.last;
    converted.user = beat.user;
    model.feed(converted);
  }
}

// runs a model that may carry state from earlier runs, and returns what this run added
tb::Expected continue_model(Bench &bench, Model &model, const Scenario &scenario, const StagedRun *run) {
  size_t first_issue = model.issues().size();
  size_t first_write = model.writes().size();
  size_t first_beat = model.output().size();
  for (const auto &write : scenario.setup) model.host_write(write.first, write.second);
  for (size_t index = 0; index < scenario.program.size(); ++index)
    model.write_bundle(static_cast<uint32_t>(index), scenario.program[index]);
  feed_model(model, scenario.input);
  model.host_write(CSR_START_PC, scenario.start_pc);
  model.host_write(CSR_CTRL, 1u << CTRL_RUN);

  size_t next = 0;
  uint64_t limit = model.cycle() + scenario.cycle_limit;
  Model::State state = Model::State::Running;
  while (model.cycle() < limit) {
    state = model.step();
    if (state == Model::State::Halted) break;
    if (state == Model::State::Blocked) {
      if (!run || next == run->stages.size()) break;
      const Stage &stage = run->stages[next++];
      if (model.pc() != stage.waiting_pc)
        bench.fail("model reached stage " + std::to_string(next) + " after pc " + std::to_string(model.pc()) +
                   ", the test expects " + std::to_string(stage.waiting_pc));
      for (const auto &write : stage.host) model.host_write(write.first, write.second);
      feed_model(model, stage.input);
    }
  }

  tb::Expected expected;
  expected.halted = state == Model::State::Halted;
  for (size_t index = first_issue; index < model.issues().size(); ++index) {
    expected.pcs.push_back(model.issues()[index].pc);
    expected.port_stalls.push_back(model.issues()[index].port_stall_cycles);
  }
  for (size_t index = first_write; index < model.writes().size(); ++index) {
    const RegWrite &write = model.writes()[index];
    expected.writes.push_back({static_cast<int>(write.port), write.index, write.cycle, write.scalar, write.vector});
  }
  for (size_t index = first_beat; index < model.output().size(); ++index) {
    const Beat &beat = model.output()[index];
    StreamBeat converted{};
    for (int k = 0; k < 8; ++k) converted.data[k] = beat.data[static_cast<size_t>(k)];
    converted.last = beat.last;
    converted.user = beat.user;
    expected.output.push_back(converted);
  }
  expected.cause = model.cause();
  expected.error_pc = model.error_pc();
  expected.line_cycles_after_halt = model.line_cycles();
  return expected;
}

tb::Expected staged_model(Bench &bench, const Scenario &scenario, const StagedRun &run) {
  Model model = model_for(bench.config());
  return continue_model(bench, model, scenario, &run);
}

void wait_for_stage(Bench &bench, uint32_t waiting_pc) {
  uint64_t end = bench.cycle() + 200000;
  while (true) {
    bool drained = bench.source.pending() == 0 && !bench.source.offering();
    uint32_t status = bench.host.read(CSR_STATUS);
    uint32_t pc = bench.host.read(CSR_PC);
    if (drained && ((status >> STATUS_WAITING_BIT) & 1) && pc == waiting_pc) return;
    if (bench.cycle() > end) {
      bench.fail("core never waited after pc " + std::to_string(waiting_pc) + " (pc " + std::to_string(pc) +
                 ", status " + std::to_string(status) + ")");
      throw tb::TestAbort("stage");
    }
    bench.tick(4);
  }
}

tb::Observed staged_rtl(Bench &bench, Scenario scenario, StagedRun &run) {
  scenario.launch = [&run, start = scenario.start_pc](Bench &target) {
    target.start(start);
    for (const Stage &stage : run.stages) {
      wait_for_stage(target, stage.waiting_pc);
      for (const auto &write : stage.host) target.host.post_write(write.first, write.second);
      target.tick_until([&] { return target.host.idle(); }, 20000, "stage host writes");
      for (const auto &write : stage.racing) run.racing_ops.push_back(target.host.post_write(write.first, write.second));
      target.tick(static_cast<uint64_t>(stage.racing_lead));
      target.source.enqueue(stage.input);
    }
  };
  return tb::run_rtl(bench, scenario);
}

bool staged_compare(Bench &bench, const Scenario &scenario, StagedRun &run, tb::Observed *observed_out = nullptr) {
  tb::Expected expected = staged_model(bench, scenario, run);
  if (tb::model_only) {
    std::printf("  model %s: %s, cause %u, %zu issues, %zu writes, %zu output beats\n", scenario.name.c_str(),
                expected.halted ? "halted" : "not halted", expected.cause, expected.pcs.size(), expected.writes.size(),
                expected.output.size());
    if (!expected.halted) bench.fail("model did not halt");
    return expected.halted;
  }
  tb::Observed observed = staged_rtl(bench, scenario, run);
  bool same = tb::compare(bench, scenario, expected, observed);
  if (observed_out) *observed_out = observed;
  return same;
}

// every 12-bit code of the four reference tables, then segment edges, zero and full scale
TOP_TEST(pixel_gamma_tables) {
  const int lanes = bench.config().lanes;
  const int width = 1024;
  std::vector<std::vector<int>> formula;
  GammaSet set = reference_tables(bench, &formula);
  std::string curve_path = work_stem(bench) + "_curve.txt";
  if (!tb::model_only) run_python(bench, reference_script() + " curve --output " + curve_path);

  std::vector<uint16_t> inputs;
  for (int code = 0; code < 4096; ++code) inputs.push_back(static_cast<uint16_t>(code << 4));
  for (int x = 0; x < 256; ++x) inputs.push_back(static_cast<uint16_t>(x));
  for (int position = 3; position < 16; ++position) {
    for (int leading = 0; leading < 8; ++leading) {
      int start = (8 + leading) << (position - 3);
      int span = 1 << (position - 3);
      for (int x : {start, start + 1, start + span / 2, start + span - 1, start - 1})
        inputs.push_back(static_cast<uint16_t>(x));
    }
  }
  for (int x : {0xffff, 0xfffe, 0xfff0, 0xffef, 0x8000, 0x7fff, 0}) inputs.push_back(static_cast<uint16_t>(x));
  std::vector<uint16_t> filler = random_inputs(bench, 5 * width);
  for (size_t index = 0; inputs.size() % width != 0; ++index) inputs.push_back(filler[index]);
  int lines = static_cast<int>(inputs.size()) / width;
  int words = lines * width / lanes;

  Scenario scenario;
  scenario.name = "gamma_tables";
  scenario.setup = {{CSR_IN_FORMAT, 1}, {CSR_LINE_WIDTH, static_cast<uint32_t>(width)}};
  add_tables(scenario.setup, set);
  scenario.setup.push_back({GAMMA_CTRL, 1});
  std::vector<std::vector<uint16_t>> line_values;
  for (int line = 0; line < lines; ++line)
    line_values.emplace_back(inputs.begin() + line * width, inputs.begin() + (line + 1) * width);
  scenario.input = tb::make_lines(line_values, 1, true);

  Program program;
  uint32_t loop = program.add();
  program.nops(2);
  uint32_t body = program.here();
  program.pad_to(body + 14);
  for (int table = 0; table < 4; ++table)
    program.set(body + 1 + 2 * static_cast<uint32_t>(table), 0, 0, p_raw(POP_GAMMA, 2 + table, 1, 0, table));
  program.set_scalar(body, s_pop(1));
  for (int table = 0; table < 4; ++table)
    program.set_scalar(body + 7 + 2 * static_cast<uint32_t>(table), s_push(2 + table));
  program.set_scalar(loop, s_loop(static_cast<uint32_t>(words), body + 13));
  program.nops(6);
  program.add(s_halt());
  scenario.program = program.bundles();
  scenario.cycle_limit = static_cast<uint64_t>(words) * 14 * 4 + 50000;

  bool same = false;
  tb::Observed observed = tb::run_and_compare_observed(bench, scenario, &same);
  if (tb::model_only) return;

  // against the NumPy formula bit for bit and the double-precision curves within 1 LSB at 12 bits
  std::vector<uint16_t> output = output_containers(observed);
  if (output.size() != static_cast<size_t>(4 * words * lanes)) {
    bench.fail("gamma output holds " + std::to_string(output.size()) + " values, expected " +
               std::to_string(4 * words * lanes));
    return;
  }
  std::ifstream curve_file(curve_path);
  std::vector<std::vector<double>> curve(4, std::vector<double>(4096));
  for (auto &row : curve)
    for (double &value : row) curve_file >> value;
  if (!curve_file) {
    bench.fail("cannot read the curve file");
    return;
  }
  int formula_errors = 0;
  int curve_errors = 0;
  double worst[4] = {0, 0, 0, 0};
  int worst_code[4] = {0, 0, 0, 0};
  for (int code = 0; code < 4096; ++code) {
    int word = code / lanes;
    int lane = code % lanes;
    for (int table = 0; table < 4; ++table) {
      int seen = output[static_cast<size_t>((4 * word + table) * lanes + lane)];
      if (seen != formula[table][code] && ++formula_errors <= 5)
        bench.fail("table " + std::to_string(table) + " code " + std::to_string(code) + ": NumPy formula " +
                   std::to_string(formula[table][code]) + ", seen " + std::to_string(seen));
      double error = std::fabs(seen / 8.0 - curve[table][code]);
      if (error > worst[table]) {
        worst[table] = error;
        worst_code[table] = code;
      }
      if (error > 1.0 && ++curve_errors <= 5)
        bench.fail("table " + std::to_string(table) + " code " + std::to_string(code) + ": " +
                   std::to_string(seen / 8.0) + " against the curve's " + std::to_string(curve[table][code]));
    }
  }
  char text[200];
  std::snprintf(text, sizeof text,
                "worst error against the curve in 12-bit LSB: %.4f at %d, %.4f at %d, %.4f at %d, %.4f at %d", worst[0],
                worst_code[0], worst[1], worst_code[1], worst[2], worst_code[2], worst[3], worst_code[3]);
  bench.note(text);
}

// table swaps with a gamma in the pop's bundle and one just before the pop, with shadow writes racing the swap
TOP_TEST(pixel_gamma_swap) {
  const int lanes = bench.config().lanes;
  GammaSet first = reference_tables(bench);
  GammaSet second = rotated(first, 1);
  GammaSet third = rotated(first, 2);

  auto frame = [&](int salt) {
    std::vector<uint16_t> values = random_inputs(bench, lanes);
    values[static_cast<size_t>(salt % lanes)] = 0;
    return tb::make_lines({values}, 1, true);
  };

  Scenario scenario;
  scenario.name = "gamma_swap";
  scenario.setup = {{CSR_IN_FORMAT, 1}, {CSR_LINE_WIDTH, static_cast<uint32_t>(lanes)}};
  add_tables(scenario.setup, first);
  scenario.setup.push_back({GAMMA_CTRL, 1});
  scenario.input = frame(1);

  Program program;
  program.add(s_li(1, 1));
  program.add(s_wff());
  program.add(s_pop(1));
  program.add(0, 0, p_raw(POP_GAMMA, 2, 1, 0, 0));
  uint32_t first_wait = program.add();
  program.add(s_wff());
  program.add(s_pop(4), 0, p_raw(POP_GAMMA, 3, 1, 0, 0));
  program.add();
  program.add(0, 0, p_raw(POP_GAMMA, 5, 1, 0, 0));
  program.add();
  program.add(0, 0, p_raw(POP_GAMMA, 6, 4, 0, 3));
  uint32_t second_wait = program.add(s_csrw(GAMMA_CTRL, 1));
  program.add(s_wff());
  program.add(0, 0, p_raw(POP_GAMMA, 7, 1, 0, 0));
  program.add(s_pop(8));
  program.add(0, 0, p_raw(POP_GAMMA, 9, 1, 0, 0));
  program.add();
  program.add(0, 0, p_raw(POP_GAMMA, 10, 8, 0, 3));
  program.nops(6);
  program.add(s_csrr(11, GAMMA_STATUS));
  program.add(s_csrr(12, GAMMA_CTRL));
  program.add(s_csrr(13, CSR_IRQ_STATUS));
  program.add(s_halt());
  scenario.program = program.bundles();

  // the racing writes carry what the bank about to become active already holds
  StagedRun run;
  Stage stage;
  stage.waiting_pc = first_wait;
  add_tables(stage.host, second);
  stage.host.push_back({GAMMA_CTRL, 1});
  stage.input = frame(2);
  add_tables(stage.racing, second);
  stage.racing_lead = static_cast<int>(bench.seed() % 8);
  run.stages.push_back(stage);

  stage = Stage();
  stage.waiting_pc = second_wait;
  add_tables(stage.host, second);
  add_tables(stage.host, third);
  stage.input = frame(3);
  add_tables(stage.racing, third);
  stage.racing_lead = static_cast<int>((bench.seed() * 3) % 8);
  run.stages.push_back(stage);

  bench.host.set_delays(0, 100);
  std::vector<HostOpPtr> reference;
  for (int index = 0; index < 32; ++index)
    reference.push_back(bench.host.post_write(HOST_GAMMA_BASE + 4 * static_cast<uint32_t>(index), first.words[0][index]));
  bench.tick_until([&] { return bench.host.idle(); }, 20000, "reference shadow writes");
  uint64_t baseline = longest_service(reference);
  staged_compare(bench, scenario, run);
  if (tb::model_only) return;
  bench.tick_until([&] { return bench.host.idle(); }, 20000, "racing shadow writes");
  uint64_t longest = longest_service(run.racing_ops);
  bench.note("racing shadow writes: " + std::to_string(run.racing_ops.size()) + ", longest service " +
             std::to_string(longest) + " cycles, " + std::to_string(baseline) + " with the core halted");
  if (longest > baseline + 2)
    bench.fail("a shadow write waited more than two cycles: " + std::to_string(longest) + " against " +
               std::to_string(baseline));
  bench.host.set_delays(3, 70);
}

// A register access, shadow window included, takes effect in the cycle before its response rises.
constexpr uint64_t RESPONSE_AFTER_EFFECT = 1;

uint64_t effect_cycle(const HostOpPtr &op) { return op->response_cycle - RESPONSE_AFTER_EFFECT; }

using Results = std::map<std::pair<int, int>, std::vector<std::vector<uint16_t>>>;

Results results_by_register(const std::vector<tb::WriteRecord> &writes) {
  Results results;
  for (const tb::WriteRecord &write : writes) {
    bool scalar = write.port <= tb::PORT_SRF_B;
    std::vector<uint16_t> value = write.lanes;
    if (scalar) value = {static_cast<uint16_t>(write.scalar), static_cast<uint16_t>(write.scalar >> 16)};
    results[{scalar ? 0 : 1, write.index}].push_back(value);
  }
  return results;
}

bool same_results(const tb::Expected &expected, const tb::Observed &observed) {
  if (expected.output.size() != observed.output.size()) return false;
  for (size_t index = 0; index < expected.output.size(); ++index)
    if (!(expected.output[index] == observed.output[index])) return false;
  return results_by_register(expected.writes) == results_by_register(observed.writes);
}

// Gammas every second bundle while the host writes the shadow bank, then a swap to what it wrote. The racing
// case posts the writes right behind the run command, shifted by the seed, so the first ones meet the
// start-of-frame swap.
void shadow_writes_case(Bench &bench, bool racing) {
  const int lanes = bench.config().lanes;
  GammaSet first = reference_tables(bench);
  GammaSet second = rotated(first, 3);
  const int groups_per_line = 8;
  const int lines = 60;
  const int iterations = lines * groups_per_line;

  Scenario scenario;
  scenario.name = racing ? "gamma_shadow_writes" : "gamma_shadow_writes_after_swap";
  scenario.setup = {{CSR_IN_FORMAT, 1}, {CSR_LINE_WIDTH, static_cast<uint32_t>(lanes * groups_per_line)}};
  add_tables(scenario.setup, first);
  scenario.setup.push_back({GAMMA_CTRL, 1});
  std::vector<std::vector<uint16_t>> values;
  for (int line = 0; line < lines; ++line) values.push_back(random_inputs(bench, lanes * groups_per_line));
  scenario.input = tb::make_lines(values, 1, true);

  Program program;
  uint32_t loop = program.add();
  program.nops(2);
  uint32_t body = program.here();
  program.pad_to(body + 8);
  program.set_scalar(body, s_pop(1));
  for (int table = 0; table < 4; ++table)
    program.set(body + 1 + 2 * static_cast<uint32_t>(table), 0, 0, p_raw(POP_GAMMA, 2 + table, 1, 0, table));
  program.set_scalar(loop, s_loop(static_cast<uint32_t>(iterations), body + 7));
  uint32_t wait = program.add();
  program.add(s_wff());
  program.add(s_pop(1));
  for (int table = 0; table < 4; ++table) {
    program.add(0, 0, p_raw(POP_GAMMA, 10 + table, 1, 0, table));
    program.add();
  }
  program.nops(6);
  program.add(s_halt());
  scenario.program = program.bundles();
  scenario.cycle_limit = static_cast<uint64_t>(iterations) * 8 * 3 + 50000;

  // the zero values go first, because zero inputs are common and the first writes are the ones that race
  bench.host.set_delays(0, 100);
  Writes pass;
  add_tables(pass, second);
  std::stable_partition(pass.begin(), pass.end(), [](const std::pair<uint32_t, uint32_t> &write) {
    return write.first >= GAMMA_ZERO && write.first < GAMMA_ZERO + 16;
  });
  std::vector<HostOpPtr> reference;
  for (size_t index = 0; index < 32; ++index) reference.push_back(bench.host.post_write(pass[index].first, pass[index].second));
  bench.tick_until([&] { return bench.host.idle(); }, 20000, "reference shadow writes");
  uint64_t baseline = longest_service(reference);

  StagedRun run;
  Stage stage;
  stage.waiting_pc = wait;
  stage.host.push_back({GAMMA_CTRL, 1});
  stage.input = tb::make_lines({random_inputs(bench, lanes)}, 1, true);
  run.stages.push_back(stage);

  if (tb::model_only) {
    StagedRun model_run = run;
    model_run.stages[0].host.insert(model_run.stages[0].host.begin(), pass.begin(), pass.end());
    staged_model(bench, scenario, model_run);
    return;
  }

  // the swap is bracketed by GAMMA_STATUS reads polled back to back from the run command on
  std::vector<HostOpPtr> writes;
  std::vector<HostOpPtr> polls;
  HostOpPtr run_command;
  uint32_t initial_bank = 0;
  auto post_pass = [&](Bench &target) {
    for (int round = 0; round < 2; ++round)
      for (const auto &write : pass) writes.push_back(target.host.post_write(write.first, write.second));
  };
  scenario.launch = [&](Bench &target) {
    initial_bank = target.host.read(GAMMA_STATUS) & 1;
    target.host.write(CSR_START_PC, 0);
    target.host.write(CSR_IRQ_STATUS, 0xff);
    run_command = target.host.post_write(CSR_CTRL, 1u << CTRL_RUN);
    target.host.wait(run_command);
    if (racing) {
      target.tick(bench.seed() % 3);
      post_pass(target);
    }
    uint64_t end = target.cycle() + 20000;
    while (polls.empty() || (polls.back()->read_data & 1) == initial_bank) {
      if (target.cycle() > end) {
        target.fail("GAMMA_STATUS never showed the swap");
        throw tb::TestAbort("swap");
      }
      polls.push_back(target.host.post_read(GAMMA_STATUS));
      target.host.wait(polls.back());
    }
    uint32_t irq_status = target.host.read(CSR_IRQ_STATUS);
    if (!((irq_status >> IRQ_GAMMA_SWAP) & 1))
      target.fail("IRQ_STATUS.GAMMA_SWAP clear after GAMMA_STATUS showed the swap");
    if (!racing) post_pass(target);
    target.tick_until([&] { return target.host.idle(); }, 40000, "shadow writes");
    for (const Stage &item : run.stages) {
      wait_for_stage(target, item.waiting_pc);
      for (const auto &write : item.host) target.host.write(write.first, write.second);
      target.source.enqueue(item.input);
    }
  };
  tb::Observed observed = tb::run_rtl(bench, scenario);

  // the swap cycle S satisfies last_old <= S < first_new
  uint64_t last_old = run_command->response_cycle;
  uint64_t first_new = effect_cycle(polls.back());
  for (const HostOpPtr &poll : polls)
    if ((poll->read_data & 1) == initial_bank) last_old = std::max(last_old, effect_cycle(poll));
  for (const HostOpPtr &write : writes) {
    if (write->response_cycle == 0) {
      bench.fail("shadow write to " + std::to_string(write->address) + " never answered");
      return;
    }
  }

  // A write taken in or before the swap cycle goes to the bank that becomes active, so the model takes it
  // before the run. A later one lands in the new shadow and reaches the model at the stage.
  struct Candidate {
    uint64_t swap;
    size_t before;
    tb::Expected expected;
  };
  std::vector<Candidate> candidates;
  std::vector<bool> previous;
  auto add_candidate = [&](uint64_t swap, const std::vector<bool> &before) {
    Scenario model_scenario = scenario;
    StagedRun model_run = run;
    Writes later;
    size_t count = 0;
    for (size_t index = 0; index < writes.size(); ++index) {
      std::pair<uint32_t, uint32_t> write{writes[index]->address, writes[index]->data};
      if (before[index]) {
        model_scenario.setup.push_back(write);
        ++count;
      } else {
        later.push_back(write);
      }
    }
    model_run.stages[0].host.insert(model_run.stages[0].host.begin(), later.begin(), later.end());
    candidates.push_back({swap, count, staged_model(bench, model_scenario, model_run)});
  };
  for (uint64_t swap = last_old; swap < first_new; ++swap) {
    std::vector<bool> before;
    for (const HostOpPtr &write : writes) before.push_back(effect_cycle(write) <= swap);
    if (!candidates.empty() && before == previous) continue;
    previous = before;
    add_candidate(swap, before);
  }

  // in the racing case every write after the swap must not fit as well, or the race decided nothing
  if (racing) {
    add_candidate(0, std::vector<bool>(writes.size(), false));
    if (same_results(candidates.back().expected, observed))
      bench.fail("the result does not depend on the writes that met the swap, so the racing case checks nothing");
    candidates.pop_back();
  }
  size_t chosen = 0;
  int matching = 0;
  for (size_t index = 0; index < candidates.size(); ++index) {
    if (!same_results(candidates[index].expected, observed)) continue;
    if (matching++ == 0) chosen = index;
  }
  const Candidate &candidate = candidates[chosen];
  bench.note("swap in cycle " + std::to_string(last_old) + " to " + std::to_string(first_new - 1) + " by " +
             std::to_string(polls.size()) + " GAMMA_STATUS reads, " + std::to_string(candidates.size()) +
             " orderings of the writes, " + std::to_string(matching) + " matching; " +
             std::to_string(candidate.before) + " of " + std::to_string(writes.size()) +
             " writes taken before the swap");
  tb::compare(bench, scenario, candidate.expected, observed);
  if (racing && (candidate.before == 0 || candidate.before == writes.size()))
    bench.fail("no shadow write met the swap, so the racing case was not exercised");
  if (!racing && candidate.before != 0) bench.fail("a shadow write posted after the swap was seen was taken before it");

  uint64_t longest = longest_service(writes);
  uint64_t during = 0;
  uint64_t loop_end = 0;
  for (const tb::IssueRecord &issue : observed.issues)
    if (issue.pc == wait) loop_end = issue.cycle;
  for (const HostOpPtr &op : writes) during += op->done_cycle < loop_end ? 1 : 0;
  bench.note(std::to_string(writes.size()) + " shadow writes, " + std::to_string(during) +
             " of them while the core ran; longest " + std::to_string(longest) + " cycles, " +
             std::to_string(baseline) + " with the core halted");
  if (longest > baseline)
    bench.fail("a shadow write took " + std::to_string(longest) + " cycles during gammas, " +
               std::to_string(baseline) + " with the core halted");
  if (during < pass.size()) bench.fail("fewer than one table set was written while the gammas ran");
}

TOP_TEST(pixel_gamma_shadow_writes) { shadow_writes_case(bench, true); }

TOP_TEST(pixel_gamma_shadow_writes_after_swap) { shadow_writes_case(bench, false); }

// gammas in flight while the output stalls the core, every phase of the two table reads
void backpressure_case(Bench &bench, int ready_percent, int hold_cycles) {
  const int lanes = bench.config().lanes;
  GammaSet set = reference_tables(bench);
  const int words = 96;

  Scenario scenario;
  scenario.name = "gamma_backpressure";
  scenario.setup = {{CSR_IN_FORMAT, 1}, {CSR_LINE_WIDTH, static_cast<uint32_t>(lanes * words)}};
  add_tables(scenario.setup, set);
  scenario.setup.push_back({GAMMA_CTRL, 1});
  scenario.input = tb::make_lines({random_inputs(bench, lanes * words)}, 1, true);

  // block j pops and converts word j and pushes the four results of word j - 1
  Program program;
  auto block = [&](bool convert, bool push) {
    uint32_t base = program.here();
    program.pad_to(base + 8);
    if (convert) {
      program.set_scalar(base, s_pop(1));
      for (int table = 0; table < 4; ++table)
        program.set(base + 1 + 2 * static_cast<uint32_t>(table), 0, 0, p_raw(POP_GAMMA, 2 + table, 1, 0, table));
    }
    if (push) {
      const uint32_t offsets[4] = {2, 4, 6, 7};
      for (int table = 0; table < 4; ++table) program.set_scalar(base + offsets[table], s_push(2 + table));
    }
    return base;
  };
  block(true, false);
  uint32_t before = program.here();
  block(true, true);
  uint32_t body = block(true, true);
  program.set_scalar(before + 5, s_loop(static_cast<uint32_t>(words - 2), body + 7));
  block(false, true);
  program.add(s_halt());
  scenario.program = program.bundles();

  size_t total = static_cast<size_t>(4 * words * lanes / 8);
  size_t hold_at = total / 2;
  uint64_t hold_end = 0;
  bench.sink.set_policy([&, ready_percent, hold_cycles](uint64_t cycle, size_t taken) {
    if (taken >= hold_at && hold_end == 0) hold_end = cycle + static_cast<uint64_t>(hold_cycles);
    if (hold_end != 0 && cycle < hold_end) return false;
    return bench.chance(ready_percent);
  });
  tb::run_and_compare(bench, scenario);
  bench.sink.set_ready_percent(100);
}

TOP_TEST(pixel_gamma_backpressure) {
  int ready[3] = {50, 25, 80};
  int hold[3] = {200, 37, 500};
  int pick = static_cast<int>(bench.seed() % 3);
  backpressure_case(bench, ready[pick], hold[pick]);
}

struct ChromaLine {
  int width;
  int c[4];
  int down_shift;
  int u0;
  int u1;
  int up_shift;
};

uint32_t down_word(const ChromaLine &line) {
  return (static_cast<uint32_t>(line.c[0]) & 0xff) | ((static_cast<uint32_t>(line.c[1]) & 0x7f) << 8) |
         ((static_cast<uint32_t>(line.c[2]) & 0x7f) << 15) | ((static_cast<uint32_t>(line.c[3]) & 0x7f) << 22) |
         ((static_cast<uint32_t>(line.down_shift) & 7) << 29);
}

uint32_t up_word(const ChromaLine &line) {
  return (static_cast<uint32_t>(line.u0) & 0xff) | ((static_cast<uint32_t>(line.u1) & 0xff) << 8) |
         ((static_cast<uint32_t>(line.up_shift) & 0xf) << 16);
}

// down, both ups, pack and unpack of each word; block k converts input word k
uint32_t chroma_line_program(Program &program, int words) {
  uint32_t wait = program.add();
  program.add(s_wff());
  for (int k = 0; k <= words + 1; ++k) {
    uint32_t base = program.here();
    program.pad_to(base + 16);
    auto set_pixel = [&](uint32_t offset, uint32_t pixel) {
      const Bundle &b = program.bundles()[base + offset];
      program.set(base + offset, scalar_slot(b), vector_slot(b), pixel);
    };
    if (k < words) {
      program.set_scalar(base + 0, s_pop(1));
      program.set_scalar(base + 1, s_pop(2));
    }
    if (k <= words) set_pixel(2, p_raw(POP_DOWN, 3, 1, 2, 0, k == 0));
    if (k >= 1) {
      set_pixel(5, p_raw(POP_UP, 4, 3, 0, 0, k == 1, 0));
      set_pixel(6, p_raw(POP_UP, 5, 3, 0, 0, k == 1, 1));
    }
    if (k >= 1 && k <= words) program.set_scalar(base + 5, s_push(3));
    if (k >= 2) {
      set_pixel(9, p_raw(POP_PACKLO, 6, 4, 5));
      set_pixel(10, p_raw(POP_PACKHI, 7, 4, 5));
      set_pixel(12, p_raw(POP_UNPACKY, 8, 6, 7));
      set_pixel(13, p_raw(POP_UNPACKC, 9, 6, 7));
      const uint32_t offsets[6] = {8, 9, 11, 12, 14, 15};
      for (int index = 0; index < 6; ++index) program.set_scalar(base + offsets[index], s_push(4 + index));
    }
  }
  return wait;
}

// down and up at widths that are not a multiple of 32 against SciPy, with pack and unpack
TOP_TEST(pixel_chroma) {
  const int lanes = bench.config().lanes;
  std::vector<ChromaLine> lines = {{333, {68, 44, 0, -14}, 7, 9, -1, 4},
                                   {200, {40, 30, 12, 2}, 7, 5, -1, 3},
                                   {45, {64, 32, 0, 0}, 7, 9, -1, 4},
                                   {1001, {68, 44, 0, -14}, 7, 1, 0, 1}};
  if (bench.seed() % 2 == 0) std::reverse(lines.begin(), lines.end());

  // values mostly in the 10-bit range, a few at the ends of the 16-bit range to reach saturation
  std::vector<int16_t> raw;
  std::vector<std::vector<StreamBeat>> frames;
  for (const ChromaLine &line : lines) {
    std::vector<uint16_t> containers;
    std::vector<int16_t> cb;
    std::vector<int16_t> cr;
    for (int pixel = 0; pixel < line.width; ++pixel) {
      for (std::vector<int16_t> *component : {&cb, &cr}) {
        int value = static_cast<int>(bench.random(1024)) - 64;
        if (bench.chance(3)) value = bench.chance(50) ? 32767 : -32768;
        component->push_back(static_cast<int16_t>(value));
      }
      containers.push_back(static_cast<uint16_t>(cb.back()));
      containers.push_back(static_cast<uint16_t>(cr.back()));
    }
    raw.insert(raw.end(), cb.begin(), cb.end());
    raw.insert(raw.end(), cr.begin(), cr.end());
    frames.push_back(tb::make_lines({containers}, 2, true));
  }

  Scenario scenario;
  scenario.name = "chroma";
  scenario.setup = {{CSR_IN_FORMAT, 2},
                    {CSR_LINE_WIDTH, static_cast<uint32_t>(lines[0].width)},
                    {CHROMA_DOWN, down_word(lines[0])},
                    {CHROMA_UP, up_word(lines[0])}};
  scenario.input = frames[0];
  StagedRun run;
  Program program;
  for (size_t index = 0; index < lines.size(); ++index) {
    int words = (lines[index].width + lanes - 1) / lanes;
    uint32_t wait = chroma_line_program(program, words);
    if (index == 0) continue;
    Stage stage;
    stage.waiting_pc = wait;
    stage.host = {{CSR_LINE_WIDTH, static_cast<uint32_t>(lines[index].width)},
                  {CHROMA_DOWN, down_word(lines[index])},
                  {CHROMA_UP, up_word(lines[index])}};
    stage.input = frames[index];
    run.stages.push_back(stage);
  }
  // the first wait bundle precedes the first line, which is already in the input
  program.add(s_halt());
  scenario.program = program.bundles();
  if (scenario.program.size() > IMEM_DEPTH) {
    bench.fail("chroma program does not fit the instruction memory");
    return;
  }

  tb::Observed observed;
  staged_compare(bench, scenario, run, &observed);
  if (tb::model_only) return;

  std::string stem = work_stem(bench);
  {
    std::ofstream file(stem + "_chroma_in.raw", std::ios::binary);
    for (int16_t value : raw) {
      char bytes[2] = {static_cast<char>(value & 0xff), static_cast<char>((value >> 8) & 0xff)};
      file.write(bytes, 2);
    }
  }
  std::ostringstream arguments;
  arguments << reference_script() << " chroma --lanes " << lanes << " --input " << stem << "_chroma_in.raw"
            << " --output " << stem << "_chroma_expected.raw";
  for (const ChromaLine &line : lines)
    arguments << " --line " << line.width << "," << line.c[0] << "," << line.c[1] << "," << line.c[2] << ","
              << line.c[3] << "," << line.down_shift << "," << line.u0 << "," << line.u1 << "," << line.up_shift;
  run_python(bench, arguments.str());

  std::ifstream file(stem + "_chroma_expected.raw", std::ios::binary);
  std::vector<uint16_t> expected;
  char bytes[2];
  while (file.read(bytes, 2))
    expected.push_back(static_cast<uint16_t>(static_cast<uint8_t>(bytes[0]) | (static_cast<uint8_t>(bytes[1]) << 8)));
  std::vector<uint16_t> seen = output_containers(observed);
  if (seen.size() != expected.size()) {
    bench.fail("chroma output holds " + std::to_string(seen.size()) + " values, SciPy " +
               std::to_string(expected.size()));
    return;
  }
  int errors = 0;
  for (size_t index = 0; index < seen.size(); ++index) {
    if (seen[index] != expected[index] && ++errors <= 5)
      bench.fail("chroma output vector " + std::to_string(index / lanes) + " lane " + std::to_string(index % lanes) +
                 ": SciPy " + std::to_string(static_cast<int16_t>(expected[index])) + ", seen " +
                 std::to_string(static_cast<int16_t>(seen[index])));
  }
}

// a small program with the reference tables active, started by a start-of-frame pop into v1
Scenario gamma_case(Bench &bench, const GammaSet &set, const std::string &name,
                    const std::vector<std::array<uint64_t, 3>> &bundles, int lines = 1) {
  const int lanes = bench.config().lanes;
  Scenario scenario;
  scenario.name = name;
  scenario.setup = {{CSR_IN_FORMAT, 1}, {CSR_LINE_WIDTH, static_cast<uint32_t>(lanes)}};
  add_tables(scenario.setup, set);
  scenario.setup.push_back({GAMMA_CTRL, 1});
  std::vector<std::vector<uint16_t>> values;
  for (int line = 0; line < lines; ++line) values.push_back(random_inputs(bench, lanes));
  scenario.input = tb::make_lines(values, 1, true);
  Program program;
  program.add(s_pop(1), v_bcasti(20, 0x5a5a));
  program.add(0, v_bcasti(21, 0x0123));
  program.add(0, v_bcasti(22, 0x7654));
  for (const auto &bundle : bundles) program.add(bundle[0], bundle[1], static_cast<uint32_t>(bundle[2]));
  program.nops(6);
  program.add(s_halt());
  scenario.program = program.bundles();
  return scenario;
}

// a faulting pop leaves its line in the input FIFO, so every case ends with a core soft reset
void flush_core(Bench &bench) {
  bench.source.clear();
  bench.host.write(CSR_CTRL, 1u << CTRL_CORE_RESET);
  bench.tick(4);
  bench.host.write(CSR_CTRL, 0);
}

TOP_TEST(pixel_errors) {
  GammaSet set = reference_tables(bench);
  uint64_t gamma5 = p_raw(POP_GAMMA, 5, 1, 0, 1);
  struct Case {
    const char *name;
    std::vector<std::array<uint64_t, 3>> bundles;
    int lines;
  };
  const std::vector<Case> cases = {
      {"busy_packlo", {{0, 0, gamma5}, {s_li(3, 9), v_add(13, 20, 21), p_raw(POP_PACKLO, 6, 20, 21)}}, 1},
      {"busy_gamma", {{0, 0, gamma5}, {0, 0, p_raw(POP_GAMMA, 6, 1, 0, 2)}}, 1},
      {"busy_after_stall", {{0, 0, gamma5}, {s_pop(2), 0, p_raw(POP_UP, 6, 20, 0, 0, true, 1)}}, 2},
      {"busy_nop_fields", {{0, 0, gamma5}, {0, 0, 0x07ffffff}, {0, 0, p_raw(POP_GAMMA, 6, 1, 0, 3)}}, 1},
      {"undefined_opcode_08", {{0, 0, p_raw(0x08, 6, 1, 2)}}, 1},
      {"conflict_packlo_after_gamma", {{0, 0, gamma5}, {}, {}, {}, {0, 0, p_raw(POP_PACKLO, 6, 20, 21)}}, 1},
      {"conflict_down_after_gamma", {{0, 0, gamma5}, {}, {}, {0, 0, p_raw(POP_DOWN, 6, 20, 21, 0, true)}}, 1},
      {"conflict_unpackc_after_down",
       {{0, 0, p_raw(POP_DOWN, 6, 20, 21, 0, true)}, {0, 0, p_raw(POP_UNPACKC, 7, 20, 21)}},
       1},
      {"up_before_gamma_write", {{0, 0, gamma5}, {}, {0, 0, p_raw(POP_UP, 6, 20, 0, 0, true)}}, 1},
      {"conflict_vector_same_register", {{0, 0, gamma5}, {}, {}, {}, {0, v_add(5, 20, 21), 0}}, 1},
      {"conflict_same_bundle", {{0, v_add(5, 20, 21), p_raw(POP_PACKLO, 5, 20, 22)}}, 1},
      {"conflict_pop_after_pack", {{0, 0, p_raw(POP_PACKHI, 5, 20, 21)}, {s_pop(5), 0, 0}}, 2},
      {"no_conflict_other_register", {{0, 0, gamma5}, {}, {}, {}, {0, v_add(6, 20, 21), 0}}, 1}};
  bench.source.set_random(30);
  for (const Case &item : cases) {
    tb::run_and_compare(bench, gamma_case(bench, set, item.name, item.bundles, item.lines));
    flush_core(bench);
  }
  bench.source.set_continuous();
}

// results appear exactly at the latency: vmov copies read the destination one to six bundles later
TOP_TEST(pixel_latency) {
  GammaSet set = reference_tables(bench);
  struct Case {
    const char *name;
    uint64_t pixel;
  };
  const Case cases[] = {{"latency_gamma", p_raw(POP_GAMMA, 2, 1, 0, 0)},
                        {"latency_down", p_raw(POP_DOWN, 2, 1, 20, 0, true)},
                        {"latency_up", p_raw(POP_UP, 2, 1, 0, 0, true, 1)},
                        {"latency_packlo", p_raw(POP_PACKLO, 2, 1, 21)},
                        {"latency_unpackc", p_raw(POP_UNPACKC, 2, 1, 21)}};
  for (const Case &item : cases) {
    std::vector<std::array<uint64_t, 3>> bundles = {{0, v_bcasti(2, 0x3c3c), 0}, {}, {0, 0, item.pixel}};
    for (int k = 1; k <= 6; ++k) bundles.push_back({0, v_mov(10 + k, 2), 0});
    tb::run_and_compare(bench, gamma_case(bench, set, item.name, bundles));
  }
}

// rst_n and the core soft reset against the bank, the arm and the tables
TOP_TEST(pixel_resets) {
  const int lanes = bench.config().lanes;
  GammaSet first = reference_tables(bench);
  GammaSet second = rotated(first, 1);
  GammaSet third = rotated(first, 2);
  Model model = model_for(bench.config());

  auto both_write = [&](uint32_t address, uint32_t data) {
    model.host_write(address, data);
    bench.host.write(address, data, model.host_error() ? Response::SlvErr : Response::Okay);
  };
  auto both_read = [&](uint32_t address, const std::string &what) {
    uint32_t want = model.host_read(address);
    uint32_t seen = bench.host.read(address);
    if (want != seen) bench.fail(what + ": model " + std::to_string(want) + ", seen " + std::to_string(seen));
  };

  // swap to the first set, then arm and hold a core soft reset while the second set goes to the shadow
  Scenario swap = gamma_case(bench, first, "reset_swap", {{0, 0, p_raw(POP_GAMMA, 2, 1, 0, 0)}});
  tb::Expected expected = continue_model(bench, model, swap, nullptr);
  if (tb::model_only) return;
  tb::compare(bench, swap, expected, tb::run_rtl(bench, swap));
  both_read(GAMMA_STATUS, "GAMMA_STATUS after the swap");
  both_write(GAMMA_CTRL, 1);
  both_write(CSR_CTRL, 1u << CTRL_CORE_RESET);
  Writes shadow;
  add_tables(shadow, second);
  for (const auto &write : shadow) both_write(write.first, write.second);
  both_write(CSR_CTRL, 0);
  both_read(GAMMA_STATUS, "GAMMA_STATUS after a core soft reset");
  both_read(GAMMA_CTRL, "GAMMA_CTRL after a core soft reset");

  // the active tables survive, and the kept arm swaps to the shadow at the next frame
  Scenario kept;
  kept.name = "reset_kept_tables";
  std::vector<uint16_t> values = random_inputs(bench, lanes);
  kept.input = tb::make_lines({values}, 1, false);
  auto frame = tb::make_lines({random_inputs(bench, lanes)}, 1, true);
  kept.input.insert(kept.input.end(), frame.begin(), frame.end());
  Program program;
  program.add(s_pop(1));
  program.add(0, 0, p_raw(POP_GAMMA, 3, 1, 0, 1));
  program.add();
  program.add(s_wff());
  program.add(s_pop(4));
  program.add(0, 0, p_raw(POP_GAMMA, 5, 1, 0, 1));
  program.nops(6);
  program.add(s_csrr(6, GAMMA_STATUS));
  program.add(s_halt());
  kept.program = program.bundles();
  expected = continue_model(bench, model, kept, nullptr);
  tb::compare(bench, kept, expected, tb::run_rtl(bench, kept));

  // rst_n: bank 0 and no arm; shadow writes posted from the first cycle after release all land
  bench.power_on_reset();
  model = model_for(bench.config());
  Writes fresh;
  add_tables(fresh, third);
  std::vector<HostOpPtr> ops;
  for (const auto &write : fresh) {
    ops.push_back(bench.host.post_write(write.first, write.second));
    model.host_write(write.first, write.second);
  }
  bench.tick_until([&] { return bench.host.idle(); }, 20000, "shadow writes after rst_n");
  if (ops.front()->accept_cycle == 0 && !ops.front()->done) bench.fail("first shadow write after rst_n never taken");
  both_read(GAMMA_STATUS, "GAMMA_STATUS after rst_n");
  both_read(GAMMA_CTRL, "GAMMA_CTRL after rst_n");
  Scenario after = gamma_case(bench, third, "reset_first_cycle_writes", {{0, 0, p_raw(POP_GAMMA, 2, 1, 0, 2)}});
  after.setup = {{CSR_IN_FORMAT, 1}, {CSR_LINE_WIDTH, static_cast<uint32_t>(lanes)}, {GAMMA_CTRL, 1}};
  expected = continue_model(bench, model, after, nullptr);
  tb::compare(bench, after, expected, tb::run_rtl(bench, after));
}

}  // namespace

}  // namespace top
}  // namespace fbd
