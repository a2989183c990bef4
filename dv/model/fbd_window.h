#pragma once

#include <cstdint>
#include <vector>

namespace fbd {

class Window {
 public:
  Window(int lanes, int rows, int max_line);
  void reset();

  // updates the rows and line buffers at once; publish() makes the rows visible to dot products. The line width
  // counts only at advance 0 of a pass.
  void advance(uint32_t mode, const std::vector<uint16_t> &source, int line_width);
  void publish() { presented_ = cells_; }

  uint16_t cell(int row, int column) const { return presented_[row][column]; }
  int advance_index() const { return index_; }

 private:
  void append(int row, const std::vector<uint16_t> &word, int first_pixel, int line_width);

  int lanes_;
  int rows_;
  int halo_;
  int words_;
  int index_ = 0;
  uint32_t pass_mode_ = 0;
  int pass_width_ = 1;
  std::vector<std::vector<uint16_t>> cells_;
  std::vector<std::vector<uint16_t>> presented_;
  std::vector<uint16_t> last_pixel_;
  std::vector<int> row_buffer_;
  std::vector<std::vector<std::vector<uint16_t>>> buffers_;
};

}  // namespace fbd
