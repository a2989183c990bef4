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

}  // namespace

Scenario window_scenario(Bench &bench, const std::string &name, int width, int lines, bool pop_after_adv) {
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

      // 1x1, then 3x3 both ways
      dots.add(false, false, halo, 0, 0, true, 10, true, 12);
      for (int row = -1; row <= 1; ++row) dots.add(false, false, halo + row, 0, 1, row == -1, 11, row == 1);
      for (int column = -1; column <= 1; ++column) dots.add(true, false, 0, column, 2, column == -1, 12, column == 1);

      // terms that reach the outermost cells
      dots.add(false, false, 0, halo - 1, 3, true, 20, true);
      dots.add(false, false, rows - 1, 1 - halo, 3, true, 21, true);
      dots.add(true, false, halo - 1, -halo, 3, true, 22, true);
      dots.add(true, false, 1 - halo, halo, 3, true, 23, true);

      if (halo >= 2) {
        for (int row = -2; row <= 2; ++row) dots.add(false, true, halo + row, 0, 0, row == -2, 13, row == 2);
        for (int column = -2; column <= 2; ++column)
          dots.add(true, true, 0, column, 1, column == -2, 14, column == 2);
      }
      if (halo >= 3) {
        // seven taps as five at column -1 and three at column +2, one tap shared
        for (int row = 0; row < rows; ++row) {
          dots.add(false, true, row, -1, 2, row == 0, 15, false);
          dots.add(false, false, row, 2, 2, false, 15, row == rows - 1);
        }
      }
      program.nops(4);
      program.add(s_push(halo >= 2 ? 13 : 11, word == words));
      program.pad_to(adv_at + static_cast<uint32_t>(interval));
    }
  }
  program.add(s_halt());

  Scenario scenario = make_scenario(name, program);
  scenario.setup = {{CSR_IN_FORMAT, 1},
                    {CSR_LINE_WIDTH, static_cast<uint32_t>(width)},
                    {CSR_OUT_WIDTH, static_cast<uint32_t>(width)},
                    {CSR_WFL_THRESHOLD, 0}};
  for (int set = 0; set < 12; ++set) {
    int coef[5];
    for (int &c : coef) c = static_cast<int>(bench.random(64)) - 16;
    add_coef_set(scenario, set, coef, static_cast<int>(bench.random(8)), static_cast<int32_t>(bench.random(256)) - 128,
                 -32768, 32767);
  }
  int identity[5] = {0, 1, 0, 0, 0};
  add_coef_set(scenario, 12, identity, 0, 0, -32768, 32767);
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

}  // namespace top
}  // namespace fbd
