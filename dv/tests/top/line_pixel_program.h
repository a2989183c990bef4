#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "top_tests.h"

namespace fbd {
namespace top {
namespace line_pixel {

// program constants shared with the NumPy reference
extern const int matrix[3][3];
extern const int32_t matrix_bias[3];
extern const int matrix_shift;
extern const int kernel5[5];
extern const int kernel3[3];
extern const int first_filter_set;
extern const int chroma_taps[4];
extern const int chroma_shift;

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

Block line_block(const Shape &shape, int j, bool first_line);
uint32_t line_body(Program &program, const Shape &shape, bool first_line);
Program line_program(const Shape &shape, int lines, int frames);

std::string join(const int *values, int count);
void write_raw(const std::string &path, const std::vector<uint16_t> &values);
int run_python(const std::string &arguments);

}  // namespace line_pixel
}  // namespace top
}  // namespace fbd
