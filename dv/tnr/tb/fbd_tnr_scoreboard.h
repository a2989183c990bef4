#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "fbd_tnr_model.h"

namespace fbd {
namespace tnr {
namespace tb {

class Bench;
struct BusBurst;

struct FrameRecord {
  int index = 0;
  FrameRegisters registers;
  FrameResult expected;
  bool well_formed = true;
  uint64_t start_cycle = 0;
  std::vector<uint64_t> arrivals;
  std::vector<Beat> received;
  int mismatches = 0;
  std::multiset<std::pair<uint32_t, int>> pending_reads;
  std::multiset<std::pair<uint32_t, int>> pending_writes;
  // beats this frame writes, as the model left them
  std::map<uint32_t, std::array<uint8_t, BEAT_BYTES>> written;
  // reference beats read, by address
  std::map<uint32_t, int> reference_reads;
  std::vector<uint16_t> vectors;
  bool output_done = false;
  bool checked = false;
  // cut by a soft reset: its output ends early and its memory traffic drains
  bool cut = false;
};

// runs the model one frame at a time as the design starts each frame, and holds the design's output, bursts and
// memory against it
class Scoreboard {
 public:
  explicit Scoreboard(Bench &bench);

  void configure(const ModelConfig &config, const std::array<uint8_t, BEAT_BYTES> &fill);

  void plan_frame(const std::vector<Beat> &beats, bool well_formed);
  void plan_stray(const std::vector<Beat> &beats);
  void reset();
  void soft_reset();
  // rst_n, which also clears STATUS and FRAME_COUNT
  void power_on();
  void enable_rise();

  void on_input(const Beat &beat, uint64_t cycle, const FrameRegisters &registers);
  void on_input_cycle(bool tready, uint64_t cycle);
  void on_output(const Beat &beat, uint64_t offer_cycle);
  void on_read(const BusBurst &burst);
  void on_write(const BusBurst &burst);

  // every planned beat started its frame and every started frame was checked
  bool settled() const;
  bool work_pending() const;
  size_t planned() const { return planned_.size(); }
  const std::deque<FrameRecord> &frames() const { return frames_; }
  // output frames completed since rst_n, as FRAME_COUNT counts them
  uint64_t frames_done() const { return frames_done_ - done_from_; }
  uint32_t expected_status(bool release_checked) const;
  // sticky bits cleared by the host with no frame in flight
  void clear_status(uint32_t bits);
  bool expected_reference_valid() const;
  // cycles from each input line's arrival to its output line's offer, over the lines the release check covered
  uint64_t release_lines() const { return release_lines_; }
  int64_t release_min() const { return release_min_; }
  int64_t release_max() const { return release_max_; }
  // cycles with s_axis_tready low inside a well-formed frame, counted while input stalls are checked
  uint64_t input_stall_cycles() const { return input_stall_cycles_; }
  // frames that never completed, with what is missing
  void report_unfinished();
  // every beat the model's memory holds against the design's memory
  void compare_memory();

 private:
  struct Planned {
    std::vector<Beat> beats;
    bool well_formed;
  };

  void start_frame(const Beat &beat, uint64_t cycle, const FrameRegisters &registers);
  void try_check(FrameRecord &frame);
  void check_reads(FrameRecord &frame);
  void collect_vectors(FrameRecord &frame);
  std::string where(const FrameRecord &frame) const;

  Bench &bench_;
  std::unique_ptr<Model> model_;
  Memory model_memory_;
  std::deque<Planned> planned_;
  std::vector<Beat> stray_;
  uint32_t stray_status_ = 0;
  uint32_t cleared_status_ = 0;
  size_t frames_before_clear_ = 0;
  uint64_t done_before_clear_ = 0;
  size_t status_from_ = 0;
  uint64_t done_from_ = 0;
  std::deque<FrameRecord> frames_;
  int next_index_ = 0;

  // input side
  bool started_since_reset_ = false;
  bool in_frame_ = false;
  bool input_well_formed_ = false;
  size_t input_beat_ = 0;
  int input_line_ = 0;
  bool line_start_ = true;
  const std::vector<Beat> *input_plan_ = nullptr;
  std::vector<Beat> current_plan_;

  // output side
  size_t output_frame_ = 0;
  uint64_t frames_done_ = 0;
  uint64_t release_lines_ = 0;
  int64_t release_min_ = 0;
  int64_t release_max_ = 0;
  uint64_t input_stall_cycles_ = 0;
  bool stall_reported_ = false;
};

}  // namespace tb
}  // namespace tnr
}  // namespace fbd
