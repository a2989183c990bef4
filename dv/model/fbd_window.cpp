#include "fbd_window.h"

#include <algorithm>

#include "fbd_encode.h"

namespace fbd {

Window::Window(int lanes, int rows, int max_line)
    : lanes_(lanes), rows_(rows), halo_((rows - 1) / 2), words_(max_line / lanes) {
  reset();
}

void Window::reset() {
  index_ = 0;
  pass_mode_ = enc::ADV_NORMAL;
  pass_width_ = 1;
  cells_.assign(rows_, std::vector<uint16_t>(2 * lanes_ + halo_, 0));
  presented_ = cells_;
  last_pixel_.assign(rows_, 0);
  row_buffer_.resize(rows_ - 1);
  for (int r = 0; r < rows_ - 1; ++r) row_buffer_[r] = r;
  buffers_.assign(rows_ - 1, std::vector<std::vector<uint16_t>>(words_, std::vector<uint16_t>(lanes_, 0)));
}

// Shift by one word and append, replicating the last pixel into lanes past the line end.
void Window::append(int row, const std::vector<uint16_t> &word, int first_pixel, int line_width) {
  std::vector<uint16_t> &cells = cells_[row];
  std::copy(cells.begin() + lanes_, cells.end(), cells.begin());
  int valid = line_width - first_pixel;
  for (int i = 0; i < lanes_; ++i) {
    uint16_t value = i < valid ? word[i] : word[valid - 1];
    cells[lanes_ + halo_ + i] = value;
  }
  if (valid <= lanes_) last_pixel_[row] = word[valid - 1];
}

void Window::advance(uint32_t mode, const std::vector<uint16_t> &source, int line_width) {
  if (index_ == 0) {
    pass_mode_ = mode;
    pass_width_ = std::max(1, line_width);
  }
  int words = (pass_width_ + lanes_ - 1) / lanes_;
  int k = index_;
  int stored = rows_ - 1;

  if (k < words) {
    int address = k % words_;
    std::vector<uint16_t> incoming = source;
    if (pass_mode_ == enc::ADV_FLUSH) incoming = buffers_[row_buffer_[stored - 1]][address];

    // read every stored word before the write into the oldest buffer
    std::vector<std::vector<uint16_t>> row_words(rows_);
    for (int r = 0; r < stored; ++r) {
      row_words[r] = pass_mode_ == enc::ADV_FIRST ? incoming : buffers_[row_buffer_[r]][address];
    }
    row_words[stored] = incoming;

    if (pass_mode_ == enc::ADV_FIRST) {
      for (int b = 0; b < stored; ++b) buffers_[b][address] = incoming;
    } else {
      buffers_[row_buffer_[0]][address] = incoming;
    }

    for (int r = 0; r < rows_; ++r) append(r, row_words[r], lanes_ * k, pass_width_);
  } else {
    for (int r = 0; r < rows_; ++r) {
      std::vector<uint16_t> copies(lanes_, last_pixel_[r]);
      std::vector<uint16_t> &cells = cells_[r];
      std::copy(cells.begin() + lanes_, cells.end(), cells.begin());
      std::copy(copies.begin(), copies.end(), cells.begin() + lanes_ + halo_);
    }

    // the buffer just written becomes the newest stored line
    int written = row_buffer_[0];
    for (int r = 0; r + 1 < stored; ++r) row_buffer_[r] = row_buffer_[r + 1];
    row_buffer_[stored - 1] = written;
  }

  if (k == 1) {
    for (int r = 0; r < rows_; ++r) {
      for (int j = 0; j < halo_; ++j) cells_[r][j] = cells_[r][halo_];
    }
  }

  index_ = k == words ? 0 : k + 1;
}

}  // namespace fbd
