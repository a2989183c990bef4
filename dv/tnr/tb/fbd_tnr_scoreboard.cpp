#include "fbd_tnr_scoreboard.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

#include "fbd_tnr_bench.h"
#include "fbd_tnr_memory.h"

namespace fbd {
namespace tnr {
namespace tb {

namespace {

constexpr int MISMATCHES_REPORTED = 4;

bool same_beat(const Beat &a, const Beat &b) { return a.data == b.data && a.last == b.last && a.user == b.user; }

std::string bytes_text(const std::array<uint8_t, BEAT_BYTES> &bytes) {
  std::string text;
  char part[8];
  for (int container = CONTAINERS - 1; container >= 0; --container) {
    std::snprintf(part, sizeof part, "%02x%02x%s", bytes[static_cast<size_t>(2 * container + 1)],
                  bytes[static_cast<size_t>(2 * container)], container ? " " : "");
    text += part;
  }
  return text;
}

int motion_row_beats(const FrameRegisters &registers) { return (static_cast<int>(registers.width) / 8 + 7) / 8; }

// reference buffer, line and beat of an address, or motion field buffer, row and beat
std::string locate(const FrameRegisters &registers, uint32_t address) {
  char text[96];
  uint32_t line_bytes = 4 * registers.width;
  for (int buffer = 0; buffer < 2; ++buffer) {
    uint32_t base = registers.ref_base[static_cast<size_t>(buffer)];
    if (registers.ref_pitch && address >= base && address - base < registers.height * registers.ref_pitch &&
        (address - base) % registers.ref_pitch < line_bytes) {
      std::snprintf(text, sizeof text, "reference buffer %d line %u beat %u", buffer, (address - base) / registers.ref_pitch,
                    (address - base) % registers.ref_pitch / BEAT_BYTES);
      return text;
    }
    base = registers.mv_base[static_cast<size_t>(buffer)];
    uint32_t rows = registers.height / 4;
    if (registers.mv_pitch && address >= base && address - base < rows * registers.mv_pitch) {
      std::snprintf(text, sizeof text, "motion field buffer %d row %u beat %u", buffer, (address - base) / registers.mv_pitch,
                    (address - base) % registers.mv_pitch / BEAT_BYTES);
      return text;
    }
  }
  return "no buffer of the frame";
}

}  // namespace

Scoreboard::Scoreboard(Bench &bench) : bench_(bench) {}

void Scoreboard::configure(const ModelConfig &config, const std::array<uint8_t, BEAT_BYTES> &fill) {
  model_.reset(new Model(config));
  model_memory_.fill = fill;
}

std::string Scoreboard::where(const FrameRecord &frame) const {
  return "frame " + std::to_string(frame.index) + " (" + std::to_string(frame.registers.width) + "x" +
         std::to_string(frame.registers.height) + ")";
}

void Scoreboard::plan_frame(const std::vector<Beat> &beats, bool well_formed) {
  planned_.push_back(Planned{beats, well_formed});
}

void Scoreboard::plan_stray(const std::vector<Beat> &beats) {
  if (!planned_.empty()) {
    // beats after a frame belong to it, up to the next frame's first beat
    planned_.back().beats.insert(planned_.back().beats.end(), beats.begin(), beats.end());
    planned_.back().well_formed = false;
  }
}

void Scoreboard::reset() {
  model_->reset();
  in_frame_ = false;
  started_since_reset_ = false;
  input_plan_ = nullptr;
}

void Scoreboard::soft_reset() {
  for (FrameRecord &frame : frames_) {
    if (frame.checked) continue;
    frame.cut = true;
    frame.pending_reads.clear();
    frame.pending_writes.clear();
  }
  reset();
}

void Scoreboard::power_on() {
  soft_reset();
  stray_.clear();
  stray_status_ = 0;
  cleared_status_ = 0;
  status_from_ = frames_before_clear_ = frames_.size();
  done_from_ = done_before_clear_ = frames_done_;
}

void Scoreboard::enable_rise() { model_->enable_rise(); }

void Scoreboard::start_frame(const Beat &beat, uint64_t cycle, const FrameRegisters &registers) {
  if (input_plan_ && input_beat_ < input_plan_->size())
    bench_.fail("frame start after " + std::to_string(input_beat_) + " of the " +
                std::to_string(input_plan_->size()) + " beats queued for the previous frame");
  if (!stray_.empty()) {
    stray_status_ |= model_->drop_stray(stray_);
    stray_.clear();
  }
  if (planned_.empty()) {
    bench_.fail("frame start with no frame queued");
    throw TestAbort("input out of step");
  }

  FrameRecord frame;
  frame.index = next_index_++;
  frame.registers = registers;
  frame.well_formed = planned_.front().well_formed;
  frame.start_cycle = cycle;
  current_plan_ = std::move(planned_.front().beats);
  planned_.pop_front();
  frame.expected = model_->run_frame(registers, current_plan_, model_memory_, bench_.memory.error_rule());
  for (const Burst &burst : frame.expected.reads) frame.pending_reads.insert({burst.address, burst.beats});
  for (const Burst &burst : frame.expected.writes) {
    frame.pending_writes.insert({burst.address, burst.beats});
    for (int index = 0; index < burst.beats; ++index) {
      uint32_t address = burst.address + static_cast<uint32_t>(index) * BEAT_BYTES;
      frame.written[address] = model_memory_.read_beat(address);
    }
  }
  if (frame.expected.output.empty()) bench_.fail(where(frame) + ": the model gives no output beat");
  frames_.push_back(std::move(frame));

  input_plan_ = &current_plan_;
  started_since_reset_ = true;
  input_beat_ = 0;
  input_line_ = 0;
  line_start_ = true;
  in_frame_ = true;
  input_well_formed_ = frames_.back().well_formed;
  stall_reported_ = false;
  (void)beat;
}

void Scoreboard::on_input(const Beat &beat, uint64_t cycle, const FrameRegisters &registers) {
  if (beat.user) start_frame(beat, cycle, registers);
  if (!started_since_reset_) {
    stray_.push_back(beat);
    return;
  }
  if (input_plan_ && input_beat_ < input_plan_->size() && !same_beat((*input_plan_)[input_beat_], beat))
    bench_.fail("s_axis beat " + std::to_string(input_beat_) + " of frame " + std::to_string(frames_.back().index) +
                " is not the queued beat");
  ++input_beat_;

  FrameRecord &frame = frames_.back();
  if (line_start_ && input_line_ < static_cast<int>(frame.registers.height)) frame.arrivals.push_back(cycle);
  line_start_ = beat.last;
  if (beat.last && ++input_line_ >= static_cast<int>(frame.registers.height)) in_frame_ = false;
}

void Scoreboard::on_input_cycle(bool tready, uint64_t cycle) {
  if (!bench_.checks.input_never_stalls || !in_frame_ || !input_well_formed_ || tready) return;
  ++input_stall_cycles_;
  // one report per frame
  if (stall_reported_) return;
  stall_reported_ = true;
  char text[160];
  std::snprintf(text, sizeof text, "s_axis_tready low inside frame %d at line %d, cycle %llu", frames_.back().index,
                input_line_, static_cast<unsigned long long>(cycle));
  bench_.fail(text);
}

void Scoreboard::on_output(const Beat &beat, uint64_t offer_cycle) {
  // the first frame after a soft reset begins with tuser, after the beat that was on offer
  if (beat.user)
    while (output_frame_ < frames_.size() && frames_[output_frame_].cut) ++output_frame_;
  if (output_frame_ >= frames_.size()) {
    bench_.fail("m_axis beat " + describe(beat) + " with no frame started");
    return;
  }
  FrameRecord &frame = frames_[output_frame_];
  const std::vector<Beat> &expected = frame.expected.output;
  size_t index = frame.received.size();
  int beats_per_line = static_cast<int>(frame.registers.width) / 4;
  int line = beats_per_line ? static_cast<int>(index) / beats_per_line : 0;
  int column = beats_per_line ? static_cast<int>(index) % beats_per_line : 0;

  if (index < expected.size() && !same_beat(expected[index], beat) && frame.mismatches++ < MISMATCHES_REPORTED) {
    char text[96];
    std::snprintf(text, sizeof text, ": m_axis beat %zu (line %d beat %d) differs", index, line, column);
    bench_.fail(where(frame) + text + ", expected " + describe(expected[index]) + ", seen " + describe(beat));
  }

  bool line_start = index == 0 || (index <= expected.size() && expected[index - 1].last);
  if (bench_.checks.release && frame.well_formed && line_start) {
    if (line >= static_cast<int>(frame.arrivals.size())) {
      bench_.fail(where(frame) + ": output line " + std::to_string(line) + " offered before its input line arrived");
    } else {
      uint64_t arrival = frame.arrivals[static_cast<size_t>(line)];
      uint64_t due = arrival + frame.registers.output_delay;
      int64_t delay = static_cast<int64_t>(offer_cycle) - static_cast<int64_t>(arrival);
      release_min_ = release_lines_ ? std::min(release_min_, delay) : delay;
      release_max_ = release_lines_ ? std::max(release_max_, delay) : delay;
      ++release_lines_;
      if (offer_cycle != due && frame.mismatches++ < MISMATCHES_REPORTED) {
        char text[192];
        std::snprintf(text, sizeof text,
                      ": output line %d offered in cycle %llu, %lld cycles after its input line arrived in cycle %llu, "
                      "OUTPUT_DELAY is %u",
                      line, static_cast<unsigned long long>(offer_cycle),
                      static_cast<long long>(offer_cycle) - static_cast<long long>(arrival),
                      static_cast<unsigned long long>(arrival), frame.registers.output_delay);
        bench_.fail(where(frame) + text);
      }
    }
  }

  frame.received.push_back(beat);
  if (frame.received.size() >= expected.size()) {
    frame.output_done = true;
    ++frames_done_;
    ++output_frame_;
    try_check(frame);
  }
}

void Scoreboard::on_read(const BusBurst &burst) {
  if (burst.drained) return;
  for (FrameRecord &frame : frames_) {
    if (frame.checked) continue;
    auto found = frame.pending_reads.find({burst.address, burst.beats});
    if (found == frame.pending_reads.end()) continue;
    frame.pending_reads.erase(found);
    const FrameRegisters &registers = frame.registers;
    for (int index = 0; index < burst.beats; ++index) {
      uint32_t address = burst.address + static_cast<uint32_t>(index) * BEAT_BYTES;
      for (int buffer = 0; buffer < 2; ++buffer) {
        uint32_t base = registers.ref_base[static_cast<size_t>(buffer)];
        if (registers.ref_pitch && address >= base && address - base < registers.height * registers.ref_pitch &&
            (address - base) % registers.ref_pitch < 4 * registers.width)
          ++frame.reference_reads[address];
      }
    }
    try_check(frame);
    return;
  }
  std::string text = "read of " + std::to_string(burst.beats) + " beats at " + hex(burst.address) +
                     " that no started frame makes in the model";
  if (!frames_.empty()) text += " (" + locate(frames_.back().registers, burst.address) + " of the newest frame)";
  bench_.fail(text);
}

void Scoreboard::on_write(const BusBurst &burst) {
  if (burst.drained) return;
  for (FrameRecord &frame : frames_) {
    if (frame.checked) continue;
    auto found = frame.pending_writes.find({burst.address, burst.beats});
    if (found == frame.pending_writes.end()) continue;
    frame.pending_writes.erase(found);
    try_check(frame);
    return;
  }
  std::string text = "write of " + std::to_string(burst.beats) + " beats at " + hex(burst.address) +
                     " that no started frame makes in the model";
  if (!frames_.empty()) text += " (" + locate(frames_.back().registers, burst.address) + " of the newest frame)";
  bench_.fail(text);
}

void Scoreboard::check_reads(FrameRecord &frame) {
  const FrameRegisters &registers = frame.registers;
  for (const auto &entry : frame.reference_reads) {
    if (entry.second != 1) {
      bench_.fail(where(frame) + ": " + locate(registers, entry.first) + " read " + std::to_string(entry.second) +
                  " times");
      return;
    }
  }
  bool reading = frame.expected.reference_valid && !frame.expected.config_error;
  if (!reading) {
    if (!frame.reference_reads.empty())
      bench_.fail(where(frame) + ": reference read in a frame without a valid reference");
    return;
  }

  // every line of one buffer exactly once
  int buffer = -1;
  for (int candidate = 0; candidate < 2; ++candidate)
    if (frame.reference_reads.count(registers.ref_base[static_cast<size_t>(candidate)])) buffer = candidate;
  if (buffer < 0) {
    bench_.fail(where(frame) + ": line 0 of the reference was not read");
    return;
  }
  uint32_t base = registers.ref_base[static_cast<size_t>(buffer)];
  for (uint32_t line = 0; line < registers.height; ++line) {
    int beats = 0;
    for (uint32_t beat = 0; beat < registers.width / 4; ++beat)
      beats += frame.reference_reads.count(base + line * registers.ref_pitch + beat * BEAT_BYTES) ? 1 : 0;
    if (beats != static_cast<int>(registers.width / 4)) {
      bench_.fail(where(frame) + ": reference line " + std::to_string(line) + " has " + std::to_string(beats) + " of " +
                  std::to_string(registers.width / 4) + " beats read");
      return;
    }
  }
  if (frame.reference_reads.size() != static_cast<size_t>(registers.height * registers.width / 4))
    bench_.fail(where(frame) + ": reference beats read outside the lines of one buffer");
}

void Scoreboard::collect_vectors(FrameRecord &frame) {
  const FrameRegisters &registers = frame.registers;
  uint32_t columns = registers.width / 8;
  uint32_t rows = registers.height / 4;
  frame.vectors.assign(static_cast<size_t>(columns * rows), 0);
  int buffer = -1;
  for (const Burst &burst : frame.expected.writes) {
    for (int candidate = 0; candidate < 2; ++candidate) {
      uint32_t base = registers.mv_base[static_cast<size_t>(candidate)];
      if (burst.address >= base && burst.address - base < rows * registers.mv_pitch) buffer = candidate;
    }
  }
  if (buffer < 0) return;
  uint32_t base = registers.mv_base[static_cast<size_t>(buffer)];
  for (uint32_t row = 0; row < rows; ++row) {
    for (uint32_t column = 0; column < columns; ++column) {
      uint32_t address = base + row * registers.mv_pitch + 2 * column;
      std::array<uint8_t, BEAT_BYTES> bytes = bench_.memory.read_beat(address & ~15u);
      size_t offset = address & 15u;
      frame.vectors[row * columns + column] = static_cast<uint16_t>(bytes[offset] | (bytes[offset + 1] << 8));
    }
  }
}

void Scoreboard::try_check(FrameRecord &frame) {
  if (frame.checked || frame.cut || !frame.output_done || !frame.pending_reads.empty() ||
      !frame.pending_writes.empty())
    return;
  frame.checked = true;

  int reported = 0;
  for (const auto &entry : frame.written) {
    std::array<uint8_t, BEAT_BYTES> seen = bench_.memory.read_beat(entry.first);
    if (seen == entry.second) continue;
    bench_.fail(where(frame) + ": memory at " + hex(entry.first) + " (" + locate(frame.registers, entry.first) +
                ") holds " + bytes_text(seen) + ", expected " + bytes_text(entry.second));
    if (++reported == MISMATCHES_REPORTED) break;
  }
  check_reads(frame);
  collect_vectors(frame);
}

bool Scoreboard::settled() const {
  if (!planned_.empty()) return false;
  for (const FrameRecord &frame : frames_)
    if (!frame.checked && !frame.cut) return false;
  return true;
}

bool Scoreboard::work_pending() const { return !settled(); }

void Scoreboard::clear_status(uint32_t bits) {
  uint32_t before = expected_status(false);
  cleared_status_ = bits & before;
  stray_status_ &= ~bits;
  frames_before_clear_ = frames_.size();
  done_before_clear_ = frames_done_;
}

uint32_t Scoreboard::expected_status(bool release_checked) const {
  uint32_t status = stray_status_;
  for (size_t index = status_from_; index < frames_.size(); ++index) {
    uint32_t bits = frames_[index].expected.status;
    status |= index < frames_before_clear_ ? bits & ~cleared_status_ : bits;
  }
  if (frames_done_ > done_before_clear_ || (frames_done_ > done_from_ && !(cleared_status_ & STATUS_FRAME_DONE)))
    status |= STATUS_FRAME_DONE;
  if (release_checked) status &= ~STATUS_LATE_LINE;
  return status;
}

bool Scoreboard::expected_reference_valid() const {
  return !frames_.empty() && frames_.back().expected.reference_valid;
}

void Scoreboard::report_unfinished() {
  if (!planned_.empty())
    bench_.fail(std::to_string(planned_.size()) + " queued frames never started");
  for (const FrameRecord &frame : frames_) {
    if (frame.checked || frame.cut) continue;
    std::string text = where(frame) + " incomplete: " + std::to_string(frame.received.size()) + " of " +
                       std::to_string(frame.expected.output.size()) + " output beats";
    if (!frame.pending_reads.empty())
      text += ", " + std::to_string(frame.pending_reads.size()) + " reads missing (first at " +
              hex(frame.pending_reads.begin()->first) + ", " + locate(frame.registers, frame.pending_reads.begin()->first) +
              ")";
    if (!frame.pending_writes.empty())
      text += ", " + std::to_string(frame.pending_writes.size()) + " writes missing (first at " +
              hex(frame.pending_writes.begin()->first) + ", " +
              locate(frame.registers, frame.pending_writes.begin()->first) + ")";
    bench_.fail(text);
  }
}

void Scoreboard::compare_memory() {
  int reported = 0;
  const FrameRegisters *registers = frames_.empty() ? nullptr : &frames_.back().registers;
  for (const auto &entry : model_memory_.beats()) {
    std::array<uint8_t, BEAT_BYTES> seen = bench_.memory.read_beat(entry.first);
    if (seen == entry.second) continue;
    bench_.fail("memory at " + hex(entry.first) + (registers ? " (" + locate(*registers, entry.first) + ")" : "") +
                " holds " + bytes_text(seen) + ", the model holds " + bytes_text(entry.second));
    if (++reported == MISMATCHES_REPORTED) return;
  }
  for (const auto &entry : bench_.memory.written()) {
    if (model_memory_.beats().count(entry.first)) continue;
    bench_.fail("memory at " + hex(entry.first) + (registers ? " (" + locate(*registers, entry.first) + ")" : "") +
                " was written by the design and never by the model");
    if (++reported == MISMATCHES_REPORTED) return;
  }
}

}  // namespace tb
}  // namespace tnr
}  // namespace fbd
