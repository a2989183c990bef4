#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "top_tests.h"
#ifdef FBD_ACTIVITY
#include "fbd_activity.h"
#endif

namespace fbd {
namespace top {

std::vector<TestEntry> &registry() {
  static std::vector<TestEntry> entries;
  return entries;
}

void load_constant(Program &program, int rd, uint32_t value) {
  program.add(s_lui(rd, value >> 16));
  program.add(s_ori(rd, rd, static_cast<int32_t>(value & 0xffff)));
}

std::vector<std::vector<uint16_t>> random_lines(Bench &bench, int lines, int containers, int bits) {
  std::vector<std::vector<uint16_t>> result(static_cast<size_t>(lines));
  for (auto &line : result) {
    line.resize(static_cast<size_t>(containers));
    for (auto &value : line) value = static_cast<uint16_t>(bench.random(1u << bits));
  }
  return result;
}

void add_coef_set(Scenario &scenario, int set, const int coef[5], int shift, int32_t bias, int sat_lo, int sat_hi) {
  scenario.setup.push_back({coef_offset(set, 0), coef_pair(coef[0], coef[1])});
  scenario.setup.push_back({coef_offset(set, 1), coef_pair(coef[2], coef[3])});
  scenario.setup.push_back({coef_offset(set, 2), coef_c4_shift(coef[4], shift)});
  scenario.setup.push_back({coef_offset(set, 3), static_cast<uint32_t>(bias)});
  scenario.setup.push_back({coef_offset(set, 4), coef_saturation(sat_lo, sat_hi)});
}

Scenario make_scenario(const std::string &name, const Program &program) {
  Scenario scenario;
  scenario.name = name;
  scenario.program = program.bundles();
  return scenario;
}

}  // namespace top
}  // namespace fbd

int main(int argc, char **argv) {
  std::string name;
  uint64_t seed = 1;
  for (int index = 1; index < argc; ++index) {
    if (!std::strcmp(argv[index], "--test") && index + 1 < argc) {
      name = argv[++index];
    } else if (!std::strcmp(argv[index], "--seed") && index + 1 < argc) {
      seed = std::strtoull(argv[++index], nullptr, 0);
    } else if (!std::strcmp(argv[index], "--model-only")) {
      fbd::tb::model_only = true;
    } else if (!std::strcmp(argv[index], "--list")) {
      for (const auto &entry : fbd::top::registry()) std::printf("%s\n", entry.name);
      return 0;
    }
  }

  const fbd::top::TestEntry *found = nullptr;
  for (const auto &entry : fbd::top::registry())
    if (name == entry.name) found = &entry;
  if (!found) {
    std::printf("FAIL unknown test '%s'\n", name.c_str());
    return 2;
  }

  fbd::tb::BuildConfig config = fbd::tb::build_config();
  char label[64];
  std::snprintf(label, sizeof label, "l%dr%dm%d", config.lanes, config.win_rows, config.max_line);
  bool passed = false;
  uint64_t cycles = 0;
  {
    fbd::tb::Bench bench(name, seed, argc, argv);
#ifdef FBD_ACTIVITY
    fbd::netlist::ActivityWindows activity(bench);
#endif
    try {
      bench.power_on_reset();
      found->function(bench);
    } catch (const fbd::tb::TestAbort &abort) {
      std::printf("  %s: stopped (%s)\n", name.c_str(), abort.what());
      if (!bench.failed()) bench.fail(abort.what());
    }
    passed = !bench.failed();
    cycles = bench.cycle();
  }
  std::printf("%s %s %s seed %llu, %llu cycles\n", passed ? "PASS" : "FAIL", label, name.c_str(),
              static_cast<unsigned long long>(seed), static_cast<unsigned long long>(cycles));
  return passed ? 0 : 1;
}
