#include <array>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>

#include "line_pixel_program.h"
#include "top_tests.h"

namespace fbd {
namespace top {

namespace {

using namespace line_pixel;

constexpr uint32_t GAMMA_CTRL = 0x0c0;
constexpr uint32_t GAMMA_ZERO = 0x0c8;
constexpr uint32_t CHROMA_DOWN = 0x0e0;

// the reference tables as host writes to the shadow window and GAMMA_ZERO
bool add_reference_tables(Bench &bench, const std::string &root, const std::string &stem, Scenario &scenario) {
  std::string path = stem + "_tables.txt";
  if (run_python(root + "/dv/py/gamma_tables.py --tables " + path) != 0) {
    bench.fail("dv/py/gamma_tables.py failed");
    return false;
  }
  std::ifstream tables(path);
  std::string word;
  for (uint32_t table = 0; table < 4; ++table) {
    int index = 0;
    int zero = 0;
    std::string name;
    tables >> word >> index >> name >> word >> zero;
    for (uint32_t segment = 0; segment < 128; ++segment) {
      int number = 0;
      long base = 0;
      long slope = 0;
      tables >> number >> base >> slope;
      scenario.setup.push_back({HOST_GAMMA_BASE + 512 * table + 4 * segment,
                                (static_cast<uint32_t>(base) & 0xffff) | ((static_cast<uint32_t>(slope) & 0xffff) << 16)});
    }
    scenario.setup.push_back({GAMMA_ZERO + 4 * table, static_cast<uint32_t>(zero)});
  }
  if (!tables) {
    bench.fail("cannot parse the gamma table file");
    return false;
  }
  return true;
}

void line_gamma_422(Bench &bench, int width, int lines, int frames) {
  const tb::BuildConfig &config = bench.config();
  if (width > config.max_line) {
    bench.fail("line width " + std::to_string(width) + " exceeds MAX_LINE of this build");
    return;
  }
  const char *root = std::getenv("FBD_ROOT");
  const char *work = std::getenv("FBD_WORK");
  if (!root || !work) {
    bench.fail("FBD_ROOT and FBD_WORK must be set to run the pixel reference");
    return;
  }
  std::string name = "line_gamma_422_" + std::to_string(width);
  std::string stem = std::string(work) + "/" + name + "_s" + std::to_string(bench.seed());

  Shape shape;
  shape.lanes = config.lanes;
  shape.rows = config.win_rows;
  shape.taps = config.win_rows >= 5 ? 5 : 3;
  shape.words = (width + config.lanes - 1) / config.lanes;
  shape.width = width;
  const int *kernel = shape.taps == 5 ? kernel5 : kernel3;
  int kernel_sum = 0;
  for (int tap = 0; tap < shape.taps; ++tap) kernel_sum += kernel[tap];
  int filter_shift = 0;
  while ((1 << filter_shift) < kernel_sum * kernel_sum) ++filter_shift;

  Scenario scenario = make_scenario(name, line_program(shape, lines, frames));
  int threshold = 3 * (3 * config.lanes / 8);
  uint32_t chroma = (static_cast<uint32_t>(chroma_taps[0]) & 0xff) | (static_cast<uint32_t>(chroma_taps[1]) << 8) |
                    (static_cast<uint32_t>(chroma_taps[2]) << 15) | (static_cast<uint32_t>(chroma_taps[3]) << 22) |
                    (static_cast<uint32_t>(chroma_shift) << 29);
  scenario.setup = {{CSR_IN_FORMAT, 3},
                    {CSR_LINE_WIDTH, static_cast<uint32_t>(width)},
                    {CSR_OUT_WIDTH, static_cast<uint32_t>(2 * width)},
                    {CSR_WFL_THRESHOLD, static_cast<uint32_t>(threshold)},
                    {CHROMA_DOWN, chroma}};
  for (int row = 0; row < 3; ++row) {
    int coef[5] = {matrix[row][0], matrix[row][1], matrix[row][2], 0, 0};
    add_coef_set(scenario, row, coef, matrix_shift, matrix_bias[row], 0, 1023);
  }
  for (int row = 0; row < shape.taps; ++row) {
    int coef[5] = {0, 0, 0, 0, 0};
    for (int tap = 0; tap < shape.taps; ++tap) coef[tap] = kernel[row] * kernel[tap];
    add_coef_set(scenario, first_filter_set + row, coef, filter_shift, 0, 0, 1023);
  }
  if (!add_reference_tables(bench, root, stem, scenario)) return;
  scenario.setup.push_back({GAMMA_CTRL, 1});

  // 12-bit linear RGB placed at the top of each container: ramps, noise, and a few black and full-scale pixels
  std::vector<uint16_t> codes;
  for (int frame = 0; frame < frames; ++frame) {
    std::vector<std::vector<uint16_t>> frame_lines(static_cast<size_t>(lines));
    for (int line = 0; line < lines; ++line) {
      auto &containers = frame_lines[static_cast<size_t>(line)];
      for (int pixel = 0; pixel < width; ++pixel) {
        for (int component = 0; component < 3; ++component) {
          int value = (pixel * (component + 1) + line * 97 + frame * 511) % 4096;
          value = (value + static_cast<int>(bench.random(512))) % 4096;
          if (bench.chance(1)) value = bench.chance(50) ? 0 : 4095;
          codes.push_back(static_cast<uint16_t>(value));
          containers.push_back(static_cast<uint16_t>(value << 4));
        }
      }
    }
    auto beats = tb::make_lines(frame_lines, 3, true);
    scenario.input.insert(scenario.input.end(), beats.begin(), beats.end());
  }
  scenario.check_line_cycles = true;
  scenario.cycle_limit = static_cast<uint64_t>(frames) * lines * (shape.words + 8) * 12 * 3 + 40000;
  bench.set_watchdog(scenario.cycle_limit * 4 + 200000);
  bench.source.set_continuous();
  bench.sink.set_ready_percent(100);

  bool same = false;
  tb::Observed observed = tb::run_and_compare_observed(bench, scenario, &same);
  if (tb::model_only) return;

  std::ostringstream figures;
  size_t kept = 0;
  for (size_t line = 0; line < observed.line_cycles.size(); ++line) {
    figures << " " << observed.line_cycles[line] << (observed.line_contract[line] ? "" : "*");
    kept += observed.line_contract[line] ? 1 : 0;
  }
  bench.note("LINE_CYCLES per line (* where a stream stall broke the real-time contract):" + figures.str());
  if (kept == 0) bench.fail("no line kept the real-time contract, so LINE_CYCLES was never compared");

  std::vector<uint16_t> output;
  for (const auto &beat : observed.output) output.insert(output.end(), beat.data, beat.data + 8);
  write_raw(stem + "_in.raw", codes);
  write_raw(stem + "_out.raw", output);
  int chroma_fields[5] = {chroma_taps[0], chroma_taps[1], chroma_taps[2], chroma_taps[3], chroma_shift};
  std::ostringstream command;
  command << root << "/dv/py/line_gamma_422_reference.py --input " << stem << "_in.raw --observed " << stem
          << "_out.raw --width " << width << " --lines " << lines << " --frames " << frames << " --lanes "
          << config.lanes << " --matrix-shift " << matrix_shift << " --kernel=" << join(kernel, shape.taps)
          << " --filter-shift " << filter_shift << " --chroma=" << join(chroma_fields, 5);
  for (int row = 0; row < 3; ++row)
    command << " --matrix=" << join(matrix[row], 3) << "," << matrix_bias[row];
  int status = run_python(command.str());
  if (status != 0) bench.fail("pixel reference check failed (status " + std::to_string(status) + ")");
}

}  // namespace

TOP_TEST(line_gamma_422_3840) { line_gamma_422(bench, 3840, 4, 1); }

// width not a multiple of 32, two frames
TOP_TEST(line_gamma_422_odd_width) { line_gamma_422(bench, bench.config().max_line - 71, 3, 2); }

}  // namespace top
}  // namespace fbd
