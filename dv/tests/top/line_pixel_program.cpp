#include "line_pixel_program.h"

#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>

namespace fbd {
namespace top {
namespace line_pixel {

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

namespace {

uint32_t emit(Program &program, const Block &block) {
  uint32_t base = program.here();
  for (int index = 0; index < 12; ++index) program.add(block.scalar[index], block.vector[index], block.pixel[index]);
  return base;
}

}  // namespace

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

}  // namespace line_pixel
}  // namespace top
}  // namespace fbd
