#include "fbd_stream.h"

#include <algorithm>

namespace fbd {

namespace {
constexpr int FIFO_DEPTH = 64;
}

void StreamIn::clear() {
  queue_.clear();
  group_ = 0;
  component_ = 0;
  short_line_ = false;
  discarding_ = false;
  assembled_ = false;
  errors_ = 0;
}

// Drop the tail of a long line. A start-of-frame beat ends the drop because it opens a new line.
void StreamIn::settle() {
  while (discarding_ && !queue_.empty()) {
    if (queue_.front().user) {
      discarding_ = false;
      break;
    }
    bool last = queue_.front().last;
    queue_.pop_front();
    if (last) discarding_ = false;
  }
}

bool StreamIn::assemble(int lanes, int components, int line_width) {
  if (assembled_) return true;
  settle();

  if (group_ == 0) line_width_ = std::max(1, !queue_.empty() && queue_.front().width ? queue_.front().width : line_width);
  int groups = (line_width_ + lanes - 1) / lanes;
  int pixels = std::min(lanes, line_width_ - lanes * group_);
  int needed = (pixels * components + 7) / 8;
  bool last_group = group_ == groups - 1;

  std::vector<std::vector<uint16_t>> data(components, std::vector<uint16_t>(lanes, 0));
  int used = 0;
  bool ends_short = false;
  bool ends_long = false;

  if (!short_line_) {
    bool stopped = false;
    for (int j = 0; j < needed; ++j) {
      if (j >= static_cast<int>(queue_.size())) return false;
      const Beat &beat = queue_[j];
      if (beat.user && !(group_ == 0 && j == 0)) {
        ends_short = true;
        stopped = true;
        break;
      }
      for (int k = 0; k < 8; ++k) {
        int container = 8 * j + k;
        int pixel = container / components;
        if (pixel < pixels) data[container % components][pixel] = beat.data[k];
      }
      used = j + 1;
      if (beat.last) {
        if (!(last_group && j == needed - 1)) ends_short = true;
        stopped = true;
        break;
      }
    }
    if (!stopped && last_group) ends_long = true;
  }

  data_ = std::move(data);
  assembled_ = true;
  assembled_beats_ = used;
  assembled_components_ = components;
  assembled_groups_ = groups;
  ends_short_ = ends_short;
  ends_long_ = ends_long;
  if (ends_short) errors_ |= LINE_SHORT;
  if (ends_long) errors_ |= LINE_LONG;
  return true;
}

std::vector<uint16_t> StreamIn::take() {
  std::vector<uint16_t> result = data_[component_];
  ++component_;
  if (component_ < assembled_components_) return result;

  // last component consumes the group
  for (int j = 0; j < assembled_beats_; ++j) queue_.pop_front();
  if (ends_short_) short_line_ = true;
  if (ends_long_) discarding_ = true;
  component_ = 0;
  assembled_ = false;
  ++group_;
  if (group_ >= assembled_groups_) {
    group_ = 0;
    short_line_ = false;
  }
  return result;
}

bool StreamIn::wfl_ready(uint32_t threshold) {
  settle();
  int held = std::min<int>(FIFO_DEPTH, static_cast<int>(queue_.size()));
  if (held >= static_cast<int>(threshold)) return true;
  for (int j = 0; j < held; ++j) {
    if (queue_[j].last) return true;
  }
  return false;
}

bool StreamIn::wff() {
  settle();
  while (!queue_.empty() && !queue_.front().user) {
    queue_.pop_front();
    assembled_ = false;
    component_ = 0;
  }
  return !queue_.empty();
}

uint32_t StreamIn::take_errors() {
  uint32_t errors = errors_;
  errors_ = 0;
  return errors;
}

int StreamIn::held() const { return std::min<int>(FIFO_DEPTH, static_cast<int>(queue_.size())); }

}  // namespace fbd
