#include <array>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>

#include "top_tests.h"

namespace fbd {
namespace top {

namespace {

constexpr uint32_t GAMMA_CTRL = 0x0c0;
constexpr uint32_t GAMMA_ZERO = 0x0c8;
constexpr uint32_t CHROMA_DOWN = 0x0e0;

// BT.709 rows from 12.3 gamma output to 10-bit studio-range Y'CbCr, 15 fractional bits
const int matrix[3][3] = {{186, 627, 63}, {-103, -345, 448}, {448, -407, -41}};
const int32_t matrix_bias[3] = {64 << 15, 512 << 15, 512 << 15};
const int matrix_shift = 15;

const int kernel5[5] = {1, 4, 6, 4, 1};
const int kernel3[3] = {1, 2, 1};
const int first_filter_set = 3;

// seven-tap co-sited low-pass, gain 128, no negative taps so the 10-bit range holds
const int chroma_taps[4] = {40, 30, 12, 2};
const int chroma_shift = 7;

struct Shape {
  int lanes;
  int rows;
  int taps;
  int words;
  int width;
};

// slots of one 12-bundle block, filled from the four stages of the word pipeline
struct Block {
  uint64_t scalar[12] = {};
  uint64_t vector[12] = {};
  uint32_t pixel[12] = {};
};

// Block j holds stage 0 of word j (pops, gammas), stage 1 of word j - 1 (matrix, advance), stage 2 of word
// j - 2 (down, filter) and stage 3 of word j - 3 (pack, push). The window and down both give word k - 1 for
// word k, so stages 2 and 3 of "word" k handle output word k - 1.
Block line_block(const Shape &shape, int j, bool first_line) {
  Block block;
  const int n = shape.words;
  int k = j;
  if (k < n) {
    for (int component = 0; component < 3; ++component) block.scalar[component] = s_pop(1 + component);
    block.pixel[1] = p_raw(POP_GAMMA, 4, 1, 0, 0);
    block.pixel[6] = p_raw(POP_GAMMA, 5, 2, 0, 0);
    block.pixel[8] = p_raw(POP_GAMMA, 6, 3, 0, 0);
  }
  k = j - 1;
  if (k >= 0 && k < n) {
    block.vector[2] = v_dotr(8, 4, 5, 6, 1, DOT_BASE_BIAS, 0, false, true);
    block.vector[3] = v_dotr(7, 4, 5, 6, 0, DOT_BASE_BIAS, 0, false, true);
    block.vector[4] = v_dotr(9, 4, 5, 6, 2, DOT_BASE_BIAS, 0, false, true);
  }
  if (k >= 0 && k <= n) block.scalar[8] = s_adv(7, k == 0 && first_line ? ADV_FIRST : ADV_NORMAL);
  k = j - 2;
  if (k >= 0 && k <= n) block.pixel[5] = p_raw(POP_DOWN, 10, 8, 9, 0, k == 0);
  if (k >= 1 && k <= n) {
    for (int row = 0; row < shape.taps; ++row) {
      bool last = row == shape.taps - 1;
      block.vector[5 + row] = v_doth(11, first_filter_set + row, shape.taps == 5, row == 0 ? DOT_BASE_ZERO : DOT_BASE_ACC,
                                     0, true, last, shape.rows - shape.taps + row, 0);
    }
  }
  k = j - 3;
  if (k >= 1 && k <= n) {
    block.pixel[3] = p_raw(POP_PACKLO, 12, 11, 10);
    block.pixel[4] = p_raw(POP_PACKHI, 13, 11, 10);
    // the last word sends only its pixels; a word of half a vector or less needs no packhi push
    int valid = shape.width - shape.lanes * (n - 1);
    bool last_word = k == n;
    bool low_only = last_word && valid <= shape.lanes / 2;
    block.scalar[5] = s_push(12, low_only);
    if (!low_only) block.scalar[6] = s_push(13, last_word);
  }
  return block;
}

uint32_t emit(Program &program, const Block &block) {
  uint32_t base = program.here();
  for (int index = 0; index < 12; ++index) program.add(block.scalar[index], block.vector[index], block.pixel[index]);
  return base;
}

// wfl, then the blocks with the steady middle under a loop; returns the last bundle
uint32_t line_body(Program &program, const Shape &shape, bool first_line) {
  const int n = shape.words;
  program.add(s_wfl());
  if (n < 6) {
    for (int j = 0; j <= n + 3; ++j) emit(program, line_block(shape, j, first_line));
    return program.here() - 1;
  }
  for (int j = 0; j < 3; ++j) emit(program, line_block(shape, j, first_line));
  Block before = line_block(shape, 3, first_line);
  uint32_t before_base = emit(program, before);
  uint32_t body = emit(program, line_block(shape, 4, first_line));
  program.set_scalar(before_base + 9, s_loopr(5, body + 11));
  for (int j = n; j <= n + 3; ++j) emit(program, line_block(shape, j, first_line));
  return program.here() - 1;
}

Program line_program(const Shape &shape, int lines, int frames) {
  Program program;
  program.add(s_li(5, shape.words - 4));
  program.add(s_li(6, lines - 1));
  uint32_t frame_loop = program.add();
  program.nops(2);
  program.add(s_wff());
  line_body(program, shape, true);
  uint32_t line_loop = program.add();
  program.nops(2);
  uint32_t line_end = line_body(program, shape, false);
  program.set_scalar(line_loop, s_loopr(6, line_end));
  uint32_t frame_end = program.add();
  program.set_scalar(frame_loop, s_loop(static_cast<uint32_t>(frames), frame_end));
  program.add(s_halt());
  return program;
}

std::string join(const int *values, int count) {
  std::ostringstream text;
  for (int index = 0; index < count; ++index) text << (index ? "," : "") << values[index];
  return text.str();
}

void write_raw(const std::string &path, const std::vector<uint16_t> &values) {
  std::ofstream file(path, std::ios::binary);
  for (uint16_t value : values) {
    char bytes[2] = {static_cast<char>(value & 0xff), static_cast<char>(value >> 8)};
    file.write(bytes, 2);
  }
}

int run_python(const std::string &arguments) {
  const char *python = std::getenv("PYTHON");
  std::fflush(stdout);
  return std::system((std::string(python ? python : "python3") + " " + arguments).c_str());
}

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
