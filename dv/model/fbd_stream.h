#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

namespace fbd {

struct Beat {
  std::array<uint16_t, 8> data{};
  bool last = false;
  bool user = false;
  // LINE_WIDTH as sampled at the beat's handshake, 0 where the feeder gave none
  int width = 0;
};

// input unit: framing of lines into groups and planar component vectors
class StreamIn {
 public:
  static constexpr uint32_t LINE_SHORT = 1;
  static constexpr uint32_t LINE_LONG = 2;

  void feed(const Beat &beat) { queue_.push_back(beat); }
  void clear();

  // a line is framed with the width sampled at its first beat
  bool assemble(int lanes, int components, int line_width);
  std::vector<uint16_t> take();
  // the assembled group holds the start-of-frame beat; valid between assemble() and the last take()
  bool frame_start() const {
    return assembled_ && group_ == 0 && !short_line_ && assembled_beats_ > 0 && queue_.front().user;
  }

  bool wfl_ready(uint32_t threshold);
  bool wff();

  uint32_t take_errors();
  int held() const;

 private:
  void settle();

  std::deque<Beat> queue_;
  int group_ = 0;
  int component_ = 0;
  int line_width_ = 1;
  bool short_line_ = false;
  bool discarding_ = false;

  bool assembled_ = false;
  int assembled_beats_ = 0;
  int assembled_components_ = 1;
  int assembled_groups_ = 1;
  bool ends_short_ = false;
  bool ends_long_ = false;
  std::vector<std::vector<uint16_t>> data_;
  uint32_t errors_ = 0;
};

}  // namespace fbd
