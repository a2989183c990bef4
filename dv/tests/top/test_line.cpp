#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>

#include "top_tests.h"

namespace fbd {
namespace top {

namespace {

// BT.709 luma and chroma rows in 10 fractional bits, 12-bit RGB in and Y'CbCr out
const int luma_row[3] = {218, 732, 74};
const int blue_row[3] = {-117, -395, 512};
const int red_row[3] = {512, -465, -47};
const int matrix_shift = 10;
const int32_t luma_bias = 64 << matrix_shift;
const int32_t chroma_bias = 2048 << matrix_shift;

// asymmetric kernels so that a mirrored window shows up
const int kernel5[5] = {-1, 3, 8, 5, 1};
const int kernel3[3] = {1, 5, 2};

const int block = 19;
const int first_filter_set = 3;

struct LineShape {
  int lanes;
  int rows;
  int halo;
  int taps;
  int words;
};

struct BlockParts {
  bool filter = false;
  bool push = false;
  bool end_of_line = false;
  bool pops = false;
  bool advance = false;
  uint32_t mode = ADV_NORMAL;
};

// one word of the line: filter and push the word behind, convert and advance the word ahead
uint32_t word_block(Program &program, const LineShape &shape, const BlockParts &parts, int length = block) {
  uint32_t base = program.here();
  program.pad_to(base + static_cast<uint32_t>(length));
  int margin = shape.taps / 2;
  if (parts.filter) {
    for (int tap = 0; tap < shape.taps; ++tap) {
      bool last = tap == shape.taps - 1;
      program.set_vector(base + tap, v_doth(6, first_filter_set + tap, shape.taps == 5,
                                            tap == 0 ? DOT_BASE_ZERO : DOT_BASE_ACC, 0, true, last,
                                            shape.halo - margin + tap, 0));
    }
  }
  if (parts.pops) {
    for (int component = 0; component < 3; ++component) {
      program.set_scalar(base + component, s_pop(component));
      program.set_vector(base + 5 + component, v_dotr(3 + component, 0, 1, 2, component, DOT_BASE_BIAS, 0, false, true));
    }
  }
  if (parts.push) program.set_scalar(base + 9, s_push(6, parts.end_of_line));
  if (parts.advance) program.set_scalar(base + 12, s_adv(3, parts.mode));
  return base;
}

// a pass over one line; returns its last bundle
uint32_t line_pass(Program &program, const LineShape &shape, bool input, uint32_t mode) {
  if (input) program.add(s_wfl());
  BlockParts head;
  head.pops = input;
  head.advance = true;
  head.mode = mode;
  word_block(program, shape, head);
  head.mode = ADV_NORMAL;
  uint32_t second = word_block(program, shape, head);

  BlockParts body = head;
  body.filter = true;
  body.push = true;
  uint32_t loop_body = word_block(program, shape, body);
  program.set_scalar(second + 16, s_loopr(5, loop_body + block - 1));

  BlockParts tail;
  tail.filter = true;
  tail.push = true;
  tail.advance = true;
  word_block(program, shape, tail);

  BlockParts last;
  last.filter = true;
  last.push = true;
  last.end_of_line = true;
  return word_block(program, shape, last, 10) + 9;
}

Program line_program(const LineShape &shape, int lines, int frames) {
  Program program;
  program.add(s_li(5, shape.words - 2));
  program.add(s_li(6, lines - 1));
  program.add(s_li(7, shape.halo));
  uint32_t frame_loop = program.add(s_loop(static_cast<uint32_t>(frames), 0));
  program.add();
  program.add();
  program.add(s_wff());
  line_pass(program, shape, true, ADV_FIRST);

  uint32_t normal_loop = program.add(s_loopr(6, 0));
  program.add();
  program.add();
  uint32_t normal_end = line_pass(program, shape, true, ADV_NORMAL);
  program.set_scalar(normal_loop, s_loopr(6, normal_end));

  uint32_t flush_loop = program.add(s_loopr(7, 0));
  program.add();
  program.add();
  uint32_t flush_end = line_pass(program, shape, false, ADV_FLUSH);
  program.set_scalar(flush_loop, s_loopr(7, flush_end));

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

void line_test(Bench &bench, int width, int lines, int frames, bool camera_rate, int64_t line_width = -1) {
  const tb::BuildConfig &config = bench.config();
  if (width > config.max_line) {
    bench.fail("line width " + std::to_string(width) + " exceeds MAX_LINE of this build");
    return;
  }
  LineShape shape;
  shape.lanes = config.lanes;
  shape.rows = config.win_rows;
  shape.halo = (config.win_rows - 1) / 2;
  shape.taps = config.win_rows >= 5 ? 5 : 3;
  shape.words = (width + config.lanes - 1) / config.lanes;
  const int *kernel = shape.taps == 5 ? kernel5 : kernel3;
  int kernel_sum = 0;
  for (int tap = 0; tap < shape.taps; ++tap) kernel_sum += kernel[tap];
  int filter_shift = 0;
  while ((1 << filter_shift) < kernel_sum * kernel_sum) ++filter_shift;

  std::string name = "line_" + std::to_string(line_width < 0 ? width : line_width);
  Scenario scenario = make_scenario(name, line_program(shape, lines, frames));
  int beats_per_group = 3 * config.lanes / 8;
  int threshold = camera_rate ? 42 : 3 * beats_per_group;
  scenario.setup = {{CSR_IN_FORMAT, 3},
                    {CSR_LINE_WIDTH, static_cast<uint32_t>(line_width < 0 ? width : line_width)},
                    {CSR_OUT_WIDTH, static_cast<uint32_t>(width)},
                    {CSR_WFL_THRESHOLD, static_cast<uint32_t>(threshold)}};
  const int *matrix[3] = {luma_row, blue_row, red_row};
  const int32_t bias[3] = {luma_bias, chroma_bias, chroma_bias};
  for (int row = 0; row < 3; ++row) {
    int coef[5] = {matrix[row][0], matrix[row][1], matrix[row][2], 0, 0};
    add_coef_set(scenario, row, coef, matrix_shift, bias[row], 0, 4095);
  }
  for (int row = 0; row < shape.taps; ++row) {
    int coef[5] = {0, 0, 0, 0, 0};
    for (int tap = 0; tap < shape.taps; ++tap) coef[tap] = kernel[row] * kernel[tap];
    add_coef_set(scenario, first_filter_set + row, coef, filter_shift, 0, 0, 4095);
  }

  // frames of RGB with smooth ramps, noise and a few full-scale pixels
  std::vector<uint16_t> pixels;
  for (int frame = 0; frame < frames; ++frame) {
    std::vector<std::vector<uint16_t>> frame_lines(static_cast<size_t>(lines));
    for (int line = 0; line < lines; ++line) {
      auto &containers = frame_lines[static_cast<size_t>(line)];
      for (int pixel = 0; pixel < width; ++pixel) {
        for (int component = 0; component < 3; ++component) {
          int value = (pixel * (component + 1) + line * 97 + frame * 511) % 4096;
          value = (value + static_cast<int>(bench.random(512))) % 4096;
          if (bench.chance(1)) value = bench.chance(50) ? 0 : 4095;
          containers.push_back(static_cast<uint16_t>(value));
        }
      }
      pixels.insert(pixels.end(), containers.begin(), containers.end());
    }
    auto beats = tb::make_lines(frame_lines, 3, true);
    scenario.input.insert(scenario.input.end(), beats.begin(), beats.end());
  }
  scenario.check_line_cycles = true;
  scenario.cycle_limit = static_cast<uint64_t>(frames) * (lines + shape.halo) * (shape.words + 3) * block * 3 + 20000;
  bench.set_watchdog(scenario.cycle_limit * 4 + 200000);

  if (camera_rate) {
    // 3840 active pixels of 4400 at 594 MHz against a 360 MHz core clock
    double pixels_per_cycle = 594.0 / 360.0;
    bench.source.set_rate(8.0 / (3.0 * pixels_per_cycle), 4400.0 / pixels_per_cycle);
  } else {
    bench.source.set_continuous();
  }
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

  // pixel check against the NumPy and SciPy reference
  int padded = (width + 7) / 8 * 8;
  std::vector<uint16_t> output;
  for (const auto &beat : observed.output) output.insert(output.end(), beat.data, beat.data + 8);
  const char *root = std::getenv("FBD_ROOT");
  const char *work = std::getenv("FBD_WORK");
  if (!root || !work) {
    bench.fail("FBD_ROOT and FBD_WORK must be set to run the pixel reference");
    return;
  }
  std::string stem = std::string(work) + "/" + name + "_s" + std::to_string(bench.seed());
  write_raw(stem + "_in.raw", pixels);
  write_raw(stem + "_out.raw", output);
  const char *python = std::getenv("PYTHON");
  std::ostringstream command;
  command << (python ? python : "python3") << " " << root << "/dv/py/line_reference.py"
          << " --input " << stem << "_in.raw --observed " << stem << "_out.raw"
          << " --width " << width << " --lines " << lines << " --frames " << frames << " --halo " << shape.halo
          << " --padded-width " << padded << " --matrix=" << join(luma_row, 3) << " --matrix-bias " << luma_bias
          << " --matrix-shift " << matrix_shift << " --kernel=" << join(kernel, shape.taps) << " --filter-shift "
          << filter_shift << " --clamp=0,4095";
  std::fflush(stdout);
  int status = std::system(command.str().c_str());
  if (status != 0) bench.fail("pixel reference check failed (status " + std::to_string(status) + ")");
}

}  // namespace

TOP_TEST(line_2048) { line_test(bench, 2048, 4, 1, false); }

TOP_TEST(line_3840_camera_rate) { line_test(bench, 3840, 4, 1, true); }

TOP_TEST(line_4096) { line_test(bench, 4096, 4, 1, false); }

TOP_TEST(line_8192) { line_test(bench, 8192, 4, 1, false); }

// width not a multiple of 32, two frames
TOP_TEST(line_odd_width) { line_test(bench, bench.config().max_line - 71, 3, 2, false); }

// LINE_WIDTH at MAX_LINE, one above and at the field's maximum, each taken as MAX_LINE
TOP_TEST(line_width_max) {
  const int max_line = bench.config().max_line;
  for (int64_t written : {int64_t{max_line}, int64_t{max_line} + 1, int64_t{0x3fff}}) {
    line_test(bench, max_line, 3, 1, false, written);
    if (bench.failed()) return;
  }
}

}  // namespace top
}  // namespace fbd
