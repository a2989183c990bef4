#include <algorithm>
#include <cstdio>

#include "top_tests.h"

namespace fbd {
namespace top {

namespace {

class DotBlock {
 public:
  DotBlock(Bench &bench, Program &program) : bench_(bench), program_(program) {}

  void add(bool vertical, bool terms5, int row, int column, int acc, bool first, int vd, bool write_back,
           int set = -1) {
    if (set < 0) set = static_cast<int>(bench_.random(12));
    uint32_t base = first ? (bench_.chance(50) ? DOT_BASE_ZERO : DOT_BASE_BIAS) : DOT_BASE_ACC;
    uint64_t instruction = vertical ? v_dotv(vd, set, terms5, base, acc, true, write_back, row, column)
                                    : v_doth(vd, set, terms5, base, acc, true, write_back, row, column);
    program_.add(0, instruction);
  }

 private:
  Bench &bench_;
  Program &program_;
};

// 1x1, 3x3 both ways, the outermost cells, and 5x5 and 7x7 where the window has the rows
void add_products(DotBlock &dots, int rows) {
  int halo = (rows - 1) / 2;
  dots.add(false, false, halo, 0, 0, true, 10, true, 12);
  for (int row = -1; row <= 1; ++row) dots.add(false, false, halo + row, 0, 1, row == -1, 11, row == 1);
  for (int column = -1; column <= 1; ++column) dots.add(true, false, 0, column, 2, column == -1, 12, column == 1);

  dots.add(false, false, 0, halo - 1, 3, true, 20, true);
  dots.add(false, false, rows - 1, 1 - halo, 3, true, 21, true);
  dots.add(true, false, halo - 1, -halo, 3, true, 22, true);
  dots.add(true, false, 1 - halo, halo, 3, true, 23, true);

  if (halo >= 2) {
    for (int row = -2; row <= 2; ++row) dots.add(false, true, halo + row, 0, 0, row == -2, 13, row == 2);
    for (int column = -2; column <= 2; ++column) dots.add(true, true, 0, column, 1, column == -2, 14, column == 2);
  }
  if (halo >= 3) {
    // seven taps as five at column -1 and three at column +2, one tap shared
    for (int row = 0; row < rows; ++row) {
      dots.add(false, true, row, -1, 2, row == 0, 15, false);
      dots.add(false, false, row, 2, 2, false, 15, row == rows - 1);
    }
  }
}

// random coefficient sets 0 to 11 and the identity in set 12
void add_window_sets(Bench &bench, Scenario &scenario) {
  for (int set = 0; set < 12; ++set) {
    int coef[5];
    for (int &c : coef) c = static_cast<int>(bench.random(64)) - 16;
    add_coef_set(scenario, set, coef, static_cast<int>(bench.random(8)), static_cast<int32_t>(bench.random(256)) - 128,
                 -32768, 32767);
  }
  int identity[5] = {0, 1, 0, 0, 0};
  add_coef_set(scenario, 12, identity, 0, 0, -32768, 32767);
}

}  // namespace

Scenario window_scenario(Bench &bench, const std::string &name, int width, int lines, bool pop_after_adv,
                         int64_t line_width) {
  const tb::BuildConfig &config = bench.config();
  int lanes = config.lanes;
  int rows = config.win_rows;
  int halo = (rows - 1) / 2;
  int words = (width + lanes - 1) / lanes;
  int settle = 1 + lanes / 16;
  int interval = 2 * (lanes / 16);

  Program program;
  DotBlock dots(bench, program);
  program.add(s_wff());
  for (int pass = 0; pass < lines + halo; ++pass) {
    bool input = pass < lines;
    uint32_t mode = pass == 0 ? ADV_FIRST : input ? ADV_NORMAL : ADV_FLUSH;
    if (input) program.add(s_wfl());
    if (input && pop_after_adv) program.add(s_pop(1));
    for (int word = 0; word <= words; ++word) {
      uint32_t adv_at = program.here();
      if (input && word < words && !pop_after_adv) {
        program.add(s_pop(1));
        adv_at = program.add(s_adv(1, word == 0 ? mode : ADV_NORMAL));
      } else {
        program.add(s_adv(1, word == 0 ? mode : ADV_NORMAL));
        if (input && pop_after_adv && word + 1 < words) program.add(s_pop(1));
      }
      program.pad_to(adv_at + static_cast<uint32_t>(settle));
      if (word == 0) {
        program.pad_to(adv_at + static_cast<uint32_t>(interval));
        continue;
      }

      add_products(dots, rows);
      program.nops(4);
      program.add(s_push(halo >= 2 ? 13 : 11, word == words));
      program.pad_to(adv_at + static_cast<uint32_t>(interval));
    }
  }
  program.add(s_halt());

  Scenario scenario = make_scenario(name, program);
  scenario.setup = {{CSR_IN_FORMAT, 1},
                    {CSR_LINE_WIDTH, static_cast<uint32_t>(line_width < 0 ? width : line_width)},
                    {CSR_OUT_WIDTH, static_cast<uint32_t>(width)},
                    {CSR_WFL_THRESHOLD, 0}};
  add_window_sets(bench, scenario);
  scenario.input = tb::make_lines(random_lines(bench, lines, width, 12), 1, true);
  scenario.cycle_limit = 400000;
  return scenario;
}

TOP_TEST(window_edges) {
  int lanes = bench.config().lanes;
  for (int width : {lanes, lanes + 1, 2 * lanes - 1, 3 * lanes + 5}) {
    Scenario scenario = window_scenario(bench, "window_width_" + std::to_string(width), width, 3, false);
    tb::run_and_compare(bench, scenario);
  }
}

// LINE_WIDTH of 0, 1 and LANES - 1: one partial word per line, the input framed as one group
TOP_TEST(line_width_small) {
  int lanes = bench.config().lanes;
  for (int written : {0, 1, lanes - 1}) {
    int width = std::max(written, 1);
    Scenario scenario = window_scenario(bench, "line_width_" + std::to_string(written), width, 3, false, written);
    bench.host.write(CSR_ERROR_STATUS, 0xf);
    tb::Expected expected = tb::run_model(scenario, bench.config());
    if (tb::model_only) continue;
    tb::Observed observed = tb::run_rtl(bench, scenario);
    tb::compare(bench, scenario, expected, observed);
    uint32_t errors = bench.host.read(CSR_ERROR_STATUS);
    if (errors != expected.error_status)
      bench.fail(scenario.name + ": ERROR_STATUS " + std::to_string(errors) + ", the model gives " +
                 std::to_string(expected.error_status));
  }
}

namespace {

void wait_in_wfl(Bench &bench, uint32_t waiting_pc) {
  uint64_t end = bench.cycle() + 100000;
  while (true) {
    bool drained = bench.source.pending() == 0 && !bench.source.offering();
    uint32_t status = bench.host.read(CSR_STATUS);
    uint32_t pc = bench.host.read(CSR_PC);
    if (drained && ((status >> STATUS_WAITING) & 1) && pc == waiting_pc) return;
    if (bench.cycle() > end) {
      bench.fail("core never waited after pc " + std::to_string(waiting_pc) + " (pc " + std::to_string(pc) +
                 ", status " + std::to_string(status) + ")");
      throw tb::TestAbort("stage");
    }
    bench.tick(4);
  }
}

std::vector<StreamBeat> line_beats(const std::vector<uint16_t> &pixels, bool start_of_frame) {
  return tb::make_lines({pixels}, 1, start_of_frame);
}

}  // namespace

// LINE_WIDTH written in the middle of a pass, with part of a line already taken at the input and once with a
// line start held. The window keeps the width of advance 0 to the end of its pass, and the input unit frames each
// line with the width of its first beat's handshake, so line 2 keeps two groups while pass 2 takes three words
// and advances once without a pop. Line 2 framed with the new width would end short and shift line 3.
TOP_TEST(line_width_change) {
  const int lanes = bench.config().lanes;
  const int rows = bench.config().win_rows;
  const int halo = (rows - 1) / 2;
  const int settle = 1 + lanes / 16;
  const int interval = 2 * (lanes / 16);
  const int group_beats = lanes / 8;
  const int lines = 4;
  const int wide = 3 * lanes + 5;
  const int narrow = lanes + 3;
  const int last = 3 * lanes - 1;
  auto words_of = [lanes](int width) { return (width + lanes - 1) / lanes; };

  // width sampled by the window for each pass and by the input unit for each line
  const int pass_width[] = {wide, narrow, last, last};
  const int line_width[] = {wide, narrow, narrow, last};
  std::vector<std::vector<uint16_t>> pixels;
  for (int line = 0; line < lines; ++line)
    pixels.push_back(random_lines(bench, 1, line_width[line], 12).front());

  Program program;
  DotBlock dots(bench, program);
  program.add(s_li(2, 127));
  program.add(s_wff());
  std::vector<uint32_t> waits;
  for (int pass = 0; pass < lines + halo; ++pass) {
    bool input = pass < lines;
    uint32_t mode = pass == 0 ? ADV_FIRST : input ? ADV_NORMAL : ADV_FLUSH;
    int width = pass_width[std::min(pass, lines - 1)];
    int words = words_of(width);
    int pops = input ? words_of(line_width[pass]) : 0;
    if (input) program.add(s_wfl());
    for (int word = 0; word <= words; ++word) {
      if (word < pops) program.add(s_pop(1));
      uint32_t adv_at = program.add(s_adv(1, word == 0 ? mode : ADV_NORMAL));
      program.pad_to(adv_at + static_cast<uint32_t>(settle));
      if (word > 0) {
        add_products(dots, rows);
        program.nops(4);
        program.add(s_push(halo >= 2 ? 13 : 11, word == words));
      }
      program.pad_to(adv_at + static_cast<uint32_t>(interval));

      // the input is empty at the first wait and holds line 2 without its tlast at the second
      if ((pass == 0 || pass == 1) && word == 1) {
        if (pass == 1) program.add(s_csrw(CSR_WFL_THRESHOLD, 2));
        waits.push_back(program.add());
        program.add(s_wfl());
      }
    }
    // pops the window pass leaves for the line
    for (int word = words; word < pops; ++word) program.add(s_pop(3));
  }
  program.add(s_halt());

  Scenario scenario = make_scenario("line_width_change", program);
  scenario.setup = {{CSR_IN_FORMAT, 1},
                    {CSR_LINE_WIDTH, static_cast<uint32_t>(wide)},
                    {CSR_OUT_WIDTH, static_cast<uint32_t>(lanes)},
                    {CSR_WFL_THRESHOLD, 1}};
  add_window_sets(bench, scenario);
  scenario.cycle_limit = 400000;

  std::vector<StreamBeat> first = line_beats(pixels[0], true);
  std::vector<StreamBeat> second = line_beats(pixels[2], false);
  size_t split_first = static_cast<size_t>(2 * group_beats);
  size_t split_second = static_cast<size_t>(group_beats);
  scenario.input.assign(first.begin(), first.begin() + static_cast<long>(split_first));

  std::vector<tb::Stage> stages(2);
  stages[0].waiting_pc = waits[0];
  stages[0].host = {{CSR_LINE_WIDTH, static_cast<uint32_t>(narrow)}};
  stages[0].input.assign(first.begin() + static_cast<long>(split_first), first.end());
  std::vector<StreamBeat> beats = line_beats(pixels[1], false);
  stages[0].input.insert(stages[0].input.end(), beats.begin(), beats.end());
  stages[0].input.insert(stages[0].input.end(), second.begin(), second.begin() + static_cast<long>(split_second));
  stages[1].waiting_pc = waits[1];
  stages[1].host = {{CSR_LINE_WIDTH, static_cast<uint32_t>(last)}};
  stages[1].input.assign(second.begin() + static_cast<long>(split_second), second.end());
  beats = line_beats(pixels[3], false);
  stages[1].input.insert(stages[1].input.end(), beats.begin(), beats.end());

  tb::Expected expected = tb::run_model_staged(scenario, bench.config(), stages);
  for (size_t index = 0; index < stages.size(); ++index)
    if (index >= expected.stage_pcs.size() || expected.stage_pcs[index] != stages[index].waiting_pc)
      bench.fail("the model did not wait after pc " + std::to_string(stages[index].waiting_pc) + " at stage " +
                 std::to_string(index));
  if (tb::model_only) {
    std::printf("  model %s: %s, cause %u, %zu issues, %zu writes, %zu output beats\n", scenario.name.c_str(),
                expected.halted ? "halted" : "not halted", expected.cause, expected.pcs.size(), expected.writes.size(),
                expected.output.size());
    if (!expected.halted) bench.fail("model did not halt");
    return;
  }
  scenario.launch = [&stages](Bench &target) {
    target.start(0);
    for (const tb::Stage &stage : stages) {
      wait_in_wfl(target, stage.waiting_pc);
      for (const auto &write : stage.host) target.host.write(write.first, write.second);
      target.source.enqueue(stage.input);
    }
  };
  tb::Observed observed = tb::run_rtl(bench, scenario);
  tb::compare(bench, scenario, expected, observed);
  uint32_t errors = bench.host.read(CSR_ERROR_STATUS);
  if (errors != expected.error_status)
    bench.fail("ERROR_STATUS " + std::to_string(errors) + ", the model gives " + std::to_string(expected.error_status));
}

}  // namespace top
}  // namespace fbd
