#include <algorithm>
#include <array>
#include <cmath>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vfbd_tnr_motion.h"
#include "motion_reference.h"
#include "verilated.h"

namespace {

constexpr int kMaxReported = 12;
constexpr uint64_t kWatchdogCycles = 200000;
constexpr int kCacheLatency = 3;
constexpr int kFrames = 9;
constexpr int kCutFrames = 4;

// packed struct fields as (name, width), most significant first
struct Field {
  const char* name;
  int width;
};

class Layout {
 public:
  Layout(std::initializer_list<Field> fields) {
    int offset = 0;
    for (auto field = fields.end(); field != fields.begin();) {
      --field;
      names_.push_back(field->name);
      offsets_.push_back(offset);
      offset += field->width;
    }
  }
  int offset(const std::string& name) const { return offsets_[find(name)]; }

 private:
  size_t find(const std::string& name) const {
    for (size_t i = 0; i < names_.size(); i++) {
      if (names_[i] == name) return i;
    }
    std::fprintf(stderr, "no field %s\n", name.c_str());
    std::exit(2);
  }
  std::vector<std::string> names_;
  std::vector<int> offsets_;
};

const Layout kFrameSet = {{"width", 14},         {"height", 14},        {"output_delay", 24}, {"penalty", 32},
                          {"sad_shift", 4},      {"activity_shift", 4}, {"ref_read_base", 32},
                          {"ref_write_base", 32}, {"ref_pitch", 32},    {"mv_read_base", 32}, {"mv_write_base", 32},
                          {"mv_pitch", 32},      {"reference_valid", 1}, {"config_error", 1}};
const Layout kRowInfo = {{"frame", 2}, {"row", 11}, {"first_row", 1}, {"last_row", 1}};
const Layout kCacheRead = {{"x", 15}, {"y", 15}, {"chroma_x", 15}, {"row", 11}, {"row_slot", 3}, {"frame", 2}};
const Layout kBlendBlock = {{"vector_y", 8}, {"vector_x", 8}, {"sad", 15},  {"pass", 1},    {"buffer", 1},
                            {"column", 10},  {"last_block", 1}, {"info", 15}, {"current", 640}};
const Layout kVectorOut = {{"vector_y", 8}, {"vector_x", 8}, {"last_in_row", 1}, {"write", 1},
                           {"row_address", 32}, {"row", 11}, {"frame", 2}};

// bit access to Verilator ports of any width
template <typename T>
uint64_t get_bits(const T& value, int offset, int width) {
  uint64_t result = 0;
  for (int bit = 0; bit < width; bit++) {
    int position = offset + bit;
    uint64_t word;
    if constexpr (std::is_integral<T>::value) {
      word = (static_cast<uint64_t>(value) >> position) & 1;
    } else {
      word = (value[position / 32] >> (position % 32)) & 1;
    }
    result |= word << bit;
  }
  return result;
}

template <typename T>
void set_bits(T& value, int offset, int width, uint64_t field) {
  for (int bit = 0; bit < width; bit++) {
    int position = offset + bit;
    uint64_t one = (field >> bit) & 1;
    if constexpr (std::is_integral<T>::value) {
      value = static_cast<T>((static_cast<uint64_t>(value) & ~(1ull << position)) | (one << position));
    } else {
      value[position / 32] = (value[position / 32] & ~(1u << (position % 32))) | (static_cast<uint32_t>(one) << (position % 32));
    }
  }
}

int sign_extend(uint64_t value, int width) {
  int64_t shifted = static_cast<int64_t>(value << (64 - width));
  return static_cast<int>(shifted >> (64 - width));
}

struct Options {
  int max_line = 4096;
  int range_y = 4;
  uint64_t seed = 1;
};

class Harness {
 public:
  explicit Harness(const Options& options)
      : options_(options), rng_(options.seed), lead_(options.range_y / 4), slots_(options.range_y / 2 + 2) {
    top_ = std::make_unique<Vfbd_tnr_motion>(&context_);
  }

  int run();

 private:
  // stimulus
  void make_frames(int count);
  void reset_models();
  bool run_session(bool cut);
  void clear_unit(bool by_reset);
  void count_decisions(size_t rows);
  void make_pictures(motion::Frame& frame);
  int random(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  bool chance(double probability) { return std::uniform_real_distribution<double>(0, 1)(rng_) < probability; }

  // cycle
  void step();
  void drive();
  void observe();
  void fail(const char* format, ...);

  // neighbour models
  void drive_input();
  void drive_host();
  void drive_fill();
  void drive_vectors();
  void drive_cache();
  void observe_input();
  void observe_cache();
  void observe_blend();
  void observe_vector();
  void observe_releases();
  void check_row_start(size_t index);

  Options options_;
  VerilatedContext context_;
  std::unique_ptr<Vfbd_tnr_motion> top_;
  std::mt19937_64 rng_;
  int lead_;
  int slots_;
  uint64_t cycle_ = 0;
  int failures_ = 0;
  uint64_t checks_ = 0;

  std::vector<motion::Frame> frames_;
  std::vector<motion::Row> rows_;  // every block row of every frame in order
  std::vector<int> row_global_;    // global tile row index of each row

  // input buffers
  std::array<bool, 2> buffer_full_{};
  std::array<int, 2> buffer_row_{};
  std::array<int, 2> buffer_reads_{};
  int input_write_buffer_ = 0;
  int input_read_buffer_ = 0;
  int input_next_row_ = 0;
  int input_countdown_ = 0;
  bool input_writing_ = false;
  bool read_pending_ = false;
  int read_line_ = 0;
  int read_beat_ = 0;
  int input_row_ = 0;

  // host
  int host_frame_ = -1;
  int host_countdown_ = 0;
  bool host_ready_ = false;

  // fill and vector rows
  int total_tile_rows_ = 0;
  int fill_count_ = 0;
  int fill_countdown_ = 0;
  std::vector<bool> slot_error_ = std::vector<bool>(6, false);
  int vector_fill_count_ = 0;
  int vector_beat_ = 0;
  int vector_countdown_ = 0;
  std::array<bool, 3> vector_slot_error_{};
  bool vector_write_valid_ = false;
  int vector_write_slot_ = 0;
  int vector_write_beat_ = 0;
  std::array<uint32_t, 4> vector_write_data_{};
  std::vector<int> global_frame_;  // frame of each global tile row
  std::vector<int> global_row_;    // tile row of each global tile row
  int release_count_ = 0;
  int vector_release_count_ = 0;

  // cache
  struct Answer {
    uint64_t cycle;
    std::array<uint32_t, 10> luma;
  };
  std::deque<Answer> answers_;

  // expected streams
  size_t read_row_ = 0, read_index_ = 0;
  uint64_t read_origin_ = 0;
  size_t blend_row_ = 0, blend_index_ = 0;
  uint64_t blend_origin_ = 0;
  size_t vector_row_ = 0, vector_index_ = 0;
  bool pass_row_open_ = false;

  // output buffers
  std::array<bool, 2> output_free_{true, true};
  std::array<bool, 2> output_held_{};
  std::array<uint64_t, 2> output_free_at_{};
  uint64_t last_progress_ = 0;

  // sessions, the first one possibly cut by a clear
  bool clearing_ = false;
  size_t cut_row_ = 0;
  size_t cut_block_ = 0;
  int total_frames_ = 0;
  int total_rows_ = 0;
  int passed_rows_ = 0;
  std::array<int, 7> winners_{};
  int ties_ = 0;
};

void Harness::fail(const char* format, ...) {
  failures_++;
  if (failures_ > kMaxReported) return;
  char text[512];
  va_list arguments;
  va_start(arguments, format);
  std::vsnprintf(text, sizeof text, format, arguments);
  va_end(arguments);
  std::printf("- fail cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), text);
}

// frames: sizes, errors, penalties and pictures
void Harness::make_frames(int count) {
  int wide_frame = count > 3 ? random(2, count - 2) : -1;
  int tile_base = 0;
  int row_counter = 0;
  for (int index = 0; index < count; index++) {
    motion::Frame frame;
    frame.index = index;
    int max_blocks = std::min(options_.max_line, 1024) / 8;
    if (index == wide_frame) {
      frame.width = options_.max_line;
      frame.height = 16;
    } else if (index == 1) {
      frame.width = 64;
      frame.height = 16;
    } else {
      frame.width = 8 * random(8, max_blocks);
      if (frame.width % 64 == 0 && frame.width < 8 * max_blocks) frame.width += 8;
      frame.height = chance(0.5) ? 16 : 4 * random(5, 12);
    }
    // the widest frame reads every vector beat, including those past the six-bit beat field
    frame.reference_valid = (index == wide_frame) || ((index != 0) && chance(0.9));
    frame.config_error = (index > 1) && (index != wide_frame) && chance(0.1);
    // a frame without reads from memory sees no read errors
    bool reads = frame.reference_valid && !frame.config_error && index != wide_frame;
    if (reads && chance(0.25)) frame.tile_error_row = random(chance(0.5) ? frame.rows() / 2 : 0, frame.rows() - 1);
    if (reads && chance(0.2)) frame.vector_error_row = random(chance(0.5) ? frame.rows() / 2 : 0, frame.rows() - 1);
    switch (random(0, 3)) {
      case 0: frame.penalty = 0; break;
      case 1: frame.penalty = static_cast<uint32_t>(rng_()); break;
      case 2: frame.penalty = static_cast<uint32_t>(rng_()) & 0x0f0f0f0f; break;
      default: frame.penalty = 0xff000000u | (static_cast<uint32_t>(rng_()) & 0x00ffffff); break;
    }
    frame.vector_base = static_cast<uint32_t>(rng_()) & ~0xffu;
    frame.vector_pitch = static_cast<uint32_t>(random(1, 64)) << 8;
    frame.tile_base = tile_base;
    make_pictures(frame);
    auto rows = motion::estimate(frame, options_.range_y, row_counter);
    for (auto& row : rows) {
      rows_.push_back(row);
      row_global_.push_back(tile_base + row.row);
      global_frame_.push_back(index);
      global_row_.push_back(row.row);
    }
    tile_base += frame.rows();
    frames_.push_back(std::move(frame));
  }
  total_tile_rows_ = tile_base;
}

// textured reference with a flat patch, and the current picture shifted from it with noise
void Harness::make_pictures(motion::Frame& frame) {
  const int width = frame.width;
  const int height = frame.height;
  const int grid = 8;
  int grid_width = width / grid + 2;
  int grid_height = height / grid + 2;
  std::vector<int> lattice(grid_width * grid_height);
  for (int& value : lattice) value = random(100, 900);
  bool still = chance(0.25);
  int shift_x = still ? 0 : random(-12, 12);
  int shift_y = still ? 0 : random(-options_.range_y, options_.range_y);
  int flat_x = random(0, width / 2);
  int flat_y = random(0, height / 2);
  int flat_width = chance(0.3) ? width : random(8, 64);
  int flat_height = chance(0.3) ? height / 2 : random(4, 12);
  int noise_level = random(0, 8);
  int field_mode = random(0, 2);
  auto texture = [&](int x, int y) {
    x = std::min(std::max(x, 0), width - 1);
    y = std::min(std::max(y, 0), height - 1);
    if (x >= flat_x && x < flat_x + flat_width && y >= flat_y && y < flat_y + flat_height) return 300;
    int gx = x / grid, gy = y / grid;
    int fx = x % grid, fy = y % grid;
    int a = lattice[gy * grid_width + gx], b = lattice[gy * grid_width + gx + 1];
    int c = lattice[(gy + 1) * grid_width + gx], d = lattice[(gy + 1) * grid_width + gx + 1];
    int top = a * (grid - fx) + b * fx;
    int bottom = c * (grid - fx) + d * fx;
    return (top * (grid - fy) + bottom * fy) / (grid * grid);
  };
  frame.reference.resize(width * height);
  frame.luma.resize(width * height);
  frame.chroma.resize(width * height);
  for (int y = 0; y < height; y++) {
    for (int x = 0; x < width; x++) {
      int detail = static_cast<int>((x * 7 + y * 13) % 5) * 4;
      frame.reference[y * width + x] = static_cast<uint16_t>(std::min(1023, texture(x, y) + detail));
      int moved = texture(x - shift_x, y - shift_y) + static_cast<int>(((x - shift_x) * 7 + (y - shift_y) * 13) % 5) * 4;
      int noise = chance(0.6) ? 0 : random(-noise_level, noise_level);
      frame.luma[y * width + x] = static_cast<uint16_t>(std::min(1023, std::max(0, moved + noise)));
      frame.chroma[y * width + x] = static_cast<uint16_t>(random(0, 1023));
    }
  }
  frame.previous.resize(frame.blocks() * frame.rows());
  // field modes: mostly the true motion, mostly noise, or mostly still
  for (auto& vector : frame.previous) {
    int choice = field_mode == 0 ? random(0, 9) : (field_mode == 1 ? random(5, 9) : random(7, 12));
    if (choice < 5) {
      vector = {-shift_x, -shift_y};
    } else if (choice < 7) {
      vector = {random(-128, 127), random(-128, 127)};
    } else if (choice < 8) {
      vector = {random(-70, 70), random(-options_.range_y - 3, options_.range_y + 3)};
    } else {
      vector = {0, 0};
    }
  }
}

// input buffers: rows written in order into alternate buffers, read a beat a cycle
void Harness::drive_input() {
  if (!input_writing_ && input_next_row_ < static_cast<int>(rows_.size()) && !buffer_full_[input_write_buffer_]) {
    input_writing_ = true;
    input_countdown_ = input_next_row_ == 0 ? 0 : (chance(0.2) ? random(100, 600) : random(1, 40));
    const motion::Row& row = rows_[input_next_row_];
    if (row.first) {
      host_frame_ = row.frame;
      host_ready_ = false;
      host_countdown_ = random(1, 8);
    }
  }
  if (input_writing_ && input_countdown_-- <= 0) {
    buffer_full_[input_write_buffer_] = true;
    buffer_row_[input_write_buffer_] = input_next_row_;
    buffer_reads_[input_write_buffer_] = 0;
    input_write_buffer_ ^= 1;
    input_next_row_++;
    input_writing_ = false;
  }

  top_->input_motion_row_valid = buffer_full_[input_read_buffer_];
  top_->input_motion_row_buffer = input_read_buffer_;
  uint16_t info = 0;
  if (buffer_full_[input_read_buffer_]) {
    const motion::Row& row = rows_[buffer_row_[input_read_buffer_]];
    set_bits(info, kRowInfo.offset("frame"), 2, row.frame & 3);
    set_bits(info, kRowInfo.offset("row"), 11, row.row);
    set_bits(info, kRowInfo.offset("first_row"), 1, row.first);
    set_bits(info, kRowInfo.offset("last_row"), 1, row.last);
  } else {
    info = static_cast<uint16_t>(rng_() & 0x7fff);
  }
  top_->input_motion_row_info = info;

  for (int word = 0; word < 3; word++) top_->input_motion_read_data[word] = static_cast<uint32_t>(rng_());
  if (read_pending_) {
    const motion::Row& row = rows_[input_row_];
    const motion::Frame& frame = frames_[row.frame];
    for (int pixel = 0; pixel < 4; pixel++) {
      int x = 4 * read_beat_ + pixel;
      int y = 4 * row.row + read_line_;
      uint64_t value = frame.luma[y * frame.width + x] | (static_cast<uint64_t>(frame.chroma[y * frame.width + x]) << 10);
      set_bits(top_->input_motion_read_data, 20 * pixel, 20, value);
    }
    read_pending_ = false;
  }
}

void Harness::observe_input() {
  if (top_->motion_input_read_enable) {
    int buffer = top_->motion_input_read_buffer;
    if (buffer != input_read_buffer_ || !buffer_full_[buffer]) {
      fail("input read of buffer %d, which is not the oldest full buffer", buffer);
      return;
    }
    input_row_ = buffer_row_[buffer];
    read_line_ = top_->motion_input_read_line;
    read_beat_ = top_->motion_input_read_beat;
    if (read_beat_ >= frames_[rows_[input_row_].frame].width / 4) fail("input read of beat %d past the line", read_beat_);
    read_pending_ = true;
    buffer_reads_[buffer]++;
  }
  if (top_->motion_input_row_release) {
    int buffer = input_read_buffer_;
    if (!buffer_full_[buffer]) {
      fail("release of an empty input buffer");
      return;
    }
    const motion::Row& row = rows_[buffer_row_[buffer]];
    int expected = frames_[row.frame].width / 4 * 4;
    if (buffer_reads_[buffer] != expected)
      fail("input row released after %d of %d beat reads", buffer_reads_[buffer], expected);
    buffer_full_[buffer] = false;
    input_read_buffer_ ^= 1;
    checks_++;
  }
}

// host frame set, ready a few cycles after the frame start
void Harness::drive_host() {
  if (host_frame_ >= 0 && !host_ready_ && host_countdown_-- <= 0) host_ready_ = true;
  top_->host_frame_set_ready = host_ready_;
  for (int word = 0; word < 9; word++) top_->host_frame_set[word] = static_cast<uint32_t>(rng_());
  if (host_frame_ < 0) {
    top_->host_frame_number = 0;
    return;
  }
  const motion::Frame& frame = frames_[host_frame_];
  top_->host_frame_number = host_frame_ & 3;
  set_bits(top_->host_frame_set, kFrameSet.offset("width"), 14, frame.width);
  set_bits(top_->host_frame_set, kFrameSet.offset("height"), 14, frame.height);
  set_bits(top_->host_frame_set, kFrameSet.offset("penalty"), 32, frame.penalty);
  set_bits(top_->host_frame_set, kFrameSet.offset("mv_write_base"), 32, frame.vector_base);
  set_bits(top_->host_frame_set, kFrameSet.offset("mv_pitch"), 32, frame.vector_pitch);
  set_bits(top_->host_frame_set, kFrameSet.offset("reference_valid"), 1, frame.reference_valid);
  set_bits(top_->host_frame_set, kFrameSet.offset("config_error"), 1, frame.config_error);
}

// tile rows counted as filled after a delay, never more than the slots ahead of the releases
void Harness::drive_fill() {
  if (fill_count_ < total_tile_rows_ && fill_count_ - release_count_ < slots_) {
    if (fill_countdown_ <= 0) {
      const motion::Frame& frame = frames_[global_frame_[fill_count_]];
      bool reads = frame.reference_valid && !frame.config_error;
      fill_countdown_ = reads ? (chance(0.1) ? random(200, 900) : random(4, 80)) : random(1, 3);
    }
    if (--fill_countdown_ <= 0) {
      const motion::Frame& frame = frames_[global_frame_[fill_count_]];
      int tile_row = global_row_[fill_count_];
      slot_error_[fill_count_ % slots_] = frame.tile_error_row >= 0 && tile_row >= frame.tile_error_row;
      fill_count_++;
      fill_countdown_ = 0;
    }
  }
  top_->fetch_motion_fill_count = static_cast<uint16_t>(fill_count_);
  uint32_t errors = 0;
  for (int slot = 0; slot < 6; slot++) {
    if (slot < slots_) {
      errors |= static_cast<uint32_t>(slot_error_[slot]) << slot;
    } else {
      errors |= static_cast<uint32_t>(rng_() & 1) << slot;
    }
  }
  top_->fetch_motion_slot_error = errors;
}

// previous-frame vector rows written a beat at a time, then counted as filled
void Harness::drive_vectors() {
  vector_write_valid_ = false;
  if (vector_fill_count_ < total_tile_rows_ && vector_fill_count_ - vector_release_count_ < 3) {
    const motion::Frame& frame = frames_[global_frame_[vector_fill_count_]];
    int row = global_row_[vector_fill_count_];
    bool reads = frame.reference_valid && !frame.config_error;
    int beats = reads ? (frame.blocks() + 7) / 8 : 0;
    if (vector_countdown_ > 0) {
      vector_countdown_--;
    } else if (vector_beat_ < beats) {
      if (chance(0.8)) {
        vector_write_valid_ = true;
        vector_write_slot_ = vector_fill_count_ % 3;
        vector_write_beat_ = vector_beat_ & 127;
        vector_write_data_.fill(0);
        for (int lane = 0; lane < 8; lane++) {
          int block = 8 * vector_beat_ + lane;
          if (block >= frame.blocks()) continue;
          const motion::Vector& vector = frame.previous[row * frame.blocks() + block];
          uint32_t value = (static_cast<uint32_t>(vector.y & 0xff) << 8) | static_cast<uint32_t>(vector.x & 0xff);
          vector_write_data_[lane / 2] |= value << (16 * (lane % 2));
        }
        vector_beat_++;
      }
    } else {
      vector_slot_error_[vector_fill_count_ % 3] = frame.vector_error_row >= 0 && row >= frame.vector_error_row;
      vector_fill_count_++;
      vector_beat_ = 0;
      vector_countdown_ = chance(0.25) ? random(300, 1500) : random(0, 30);
    }
  }
  top_->fetch_motion_vector_write_valid = vector_write_valid_;
  top_->fetch_motion_vector_write_slot = vector_write_valid_ ? vector_write_slot_ : (rng_() % 3);
  top_->fetch_motion_vector_write_beat = vector_write_valid_ ? vector_write_beat_ : (rng_() & 127);
  for (int word = 0; word < 4; word++)
    top_->fetch_motion_vector_write_data[word] = vector_write_valid_ ? vector_write_data_[word] : static_cast<uint32_t>(rng_());
  top_->fetch_motion_vector_fill_count = static_cast<uint16_t>(vector_fill_count_);
  top_->fetch_motion_vector_slot_error = (vector_slot_error_[0] ? 1 : 0) | (vector_slot_error_[1] ? 2 : 0) |
                                         (vector_slot_error_[2] ? 4 : 0);
}

// cache answers three cycles after the request, other cycles carry noise
void Harness::drive_cache() {
  top_->cache_read_valid = 0;
  for (int word = 0; word < 10; word++) top_->cache_read_luma[word] = static_cast<uint32_t>(rng_());
  if (!answers_.empty() && answers_.front().cycle == cycle_) {
    top_->cache_read_valid = 1;
    for (int word = 0; word < 10; word++) top_->cache_read_luma[word] = answers_.front().luma[word];
    answers_.pop_front();
  }
  for (int buffer = 0; buffer < 2; buffer++) {
    if (!output_free_[buffer] && !output_held_[buffer] && cycle_ >= output_free_at_[buffer]) output_free_[buffer] = true;
  }
  top_->output_motion_buffer_free = (output_free_[0] ? 1 : 0) | (output_free_[1] ? 2 : 0);
}

void Harness::observe_cache() {
  if (!top_->motion_cache_read_valid) return;
  uint64_t request = top_->motion_cache_read;
  motion::Read read;
  read.x = sign_extend(get_bits(request, kCacheRead.offset("x"), 15), 15);
  read.y = sign_extend(get_bits(request, kCacheRead.offset("y"), 15), 15);
  read.chroma_x = sign_extend(get_bits(request, kCacheRead.offset("chroma_x"), 15), 15);
  read.row = static_cast<int>(get_bits(request, kCacheRead.offset("row"), 11));
  read.slot = static_cast<int>(get_bits(request, kCacheRead.offset("row_slot"), 3));
  read.frame = static_cast<int>(get_bits(request, kCacheRead.offset("frame"), 2));

  while (read_row_ < rows_.size() && read_index_ >= rows_[read_row_].reads.size()) {
    read_row_++;
    read_index_ = 0;
  }
  if (read_row_ >= rows_.size()) {
    fail("cache read after the last expected read");
    return;
  }
  if (pass_row_open_) fail("cache read during a row passed through");
  const motion::Row& row = rows_[read_row_];
  const motion::Frame& frame = frames_[row.frame];
  const motion::Read& expected = row.reads[read_index_];
  if (read_index_ == 0) {
    read_origin_ = cycle_;
    check_row_start(read_row_);
  }
  checks_++;
  if (read.x != expected.x || read.y != expected.y || read.chroma_x != expected.chroma_x || read.row != expected.row ||
      read.slot != expected.slot || read.frame != expected.frame) {
    fail("frame %d row %d read %zu: got x %d y %d chroma_x %d row %d slot %d frame %d, expected x %d y %d chroma_x %d row %d slot %d frame %d",
         row.frame, row.row, read_index_, read.x, read.y, read.chroma_x, read.row, read.slot, read.frame, expected.x,
         expected.y, expected.chroma_x, expected.row, expected.slot, expected.frame);
  }
  if (cycle_ - read_origin_ != static_cast<uint64_t>(expected.offset)) {
    fail("frame %d row %d read %zu at offset %llu, expected %d", row.frame, row.row, read_index_,
         static_cast<unsigned long long>(cycle_ - read_origin_), expected.offset);
  }

  // every tile row the window touches is filled and not yet released
  for (int line = 0; line < 4; line++) {
    int y = std::min(std::max(read.y + line, 0), frame.height - 1);
    int global = frame.tile_base + y / 4;
    if (global >= fill_count_) fail("read of tile row %d before it was filled", y / 4);
    if (global < release_count_) fail("read of tile row %d after it was released", y / 4);
  }

  Answer answer{cycle_ + kCacheLatency, {}};
  for (int i = 0; i < 4; i++) {
    for (int j = 0; j < 8; j++) {
      int y = std::min(std::max(read.y + i, 0), frame.height - 1);
      int x = std::min(std::max(read.x + j, 0), frame.width - 1);
      set_bits(answer.luma, 10 * (8 * i + j), 10, frame.reference[y * frame.width + x]);
    }
  }
  answers_.push_back(answer);
  read_index_++;
}

void Harness::observe_blend() {
  if (!top_->motion_blend_valid) return;
  last_progress_ = cycle_;
  if (blend_row_ >= rows_.size()) {
    fail("blend block after the last expected block");
    return;
  }
  const motion::Row& row = rows_[blend_row_];
  const motion::Frame& frame = frames_[row.frame];
  const motion::Block& expected = row.blocks[blend_index_];
  const auto& block = top_->motion_blend_block;
  int vector_x = sign_extend(get_bits(block, kBlendBlock.offset("vector_x"), 8), 8);
  int vector_y = sign_extend(get_bits(block, kBlendBlock.offset("vector_y"), 8), 8);
  uint32_t sad = static_cast<uint32_t>(get_bits(block, kBlendBlock.offset("sad"), 15));
  bool pass = get_bits(block, kBlendBlock.offset("pass"), 1);
  int buffer = static_cast<int>(get_bits(block, kBlendBlock.offset("buffer"), 1));
  int column = static_cast<int>(get_bits(block, kBlendBlock.offset("column"), 10));
  bool last = get_bits(block, kBlendBlock.offset("last_block"), 1);
  uint64_t info = get_bits(block, kBlendBlock.offset("info"), 15);
  int wb = frame.blocks();
  int b = static_cast<int>(blend_index_);
  checks_++;

  if (b == 0) {
    blend_origin_ = cycle_;
    if (row.pass) check_row_start(blend_row_);
    if (!output_free_[row.buffer] || output_held_[row.buffer])
      fail("frame %d row %d blended into output buffer %d before it was free", row.frame, row.row, row.buffer);
    output_held_[row.buffer] = true;
    output_free_[row.buffer] = false;
    if (!row.pass && cycle_ - read_origin_ != 18)
      fail("frame %d row %d first blend block %llu cycles after the first read, expected 18", row.frame, row.row,
           static_cast<unsigned long long>(cycle_ - read_origin_));
  } else if (cycle_ - blend_origin_ != static_cast<uint64_t>(8 * b)) {
    fail("frame %d row %d block %d blended %llu cycles after block 0, expected %d", row.frame, row.row, b,
         static_cast<unsigned long long>(cycle_ - blend_origin_), 8 * b);
  }
  pass_row_open_ = row.pass && b != wb - 1;

  if (vector_x != expected.vector.x || vector_y != expected.vector.y || sad != expected.sad || pass != row.pass ||
      buffer != row.buffer || column != b || last != (b == wb - 1)) {
    fail("frame %d row %d block %d: got vector (%d, %d) sad %u pass %d buffer %d column %d last %d, expected (%d, %d) sad %u pass %d buffer %d column %d last %d",
         row.frame, row.row, b, vector_x, vector_y, sad, pass, buffer, column, last, expected.vector.x, expected.vector.y,
         expected.sad, row.pass, row.buffer, b, b == wb - 1);
  }
  uint64_t expected_info = 0;
  set_bits(expected_info, kRowInfo.offset("frame"), 2, row.frame & 3);
  set_bits(expected_info, kRowInfo.offset("row"), 11, row.row);
  set_bits(expected_info, kRowInfo.offset("first_row"), 1, row.first);
  set_bits(expected_info, kRowInfo.offset("last_row"), 1, row.last);
  if (info != expected_info) fail("frame %d row %d block %d: row info %llx, expected %llx", row.frame, row.row, b,
                                  static_cast<unsigned long long>(info), static_cast<unsigned long long>(expected_info));
  for (int i = 0; i < 4; i++) {
    for (int j = 0; j < 8; j++) {
      int index = (4 * row.row + i) * frame.width + 8 * b + j;
      uint64_t expected_pixel = frame.luma[index] | (static_cast<uint64_t>(frame.chroma[index]) << 10);
      uint64_t pixel = get_bits(block, kBlendBlock.offset("current") + 20 * (8 * i + j), 20);
      if (pixel != expected_pixel) {
        fail("frame %d row %d block %d: current pixel (%d, %d) is %llx, expected %llx", row.frame, row.row, b, i, j,
             static_cast<unsigned long long>(pixel), static_cast<unsigned long long>(expected_pixel));
        i = 4;
        break;
      }
    }
  }

  if (b == wb - 1) {
    output_held_[row.buffer] = false;
    output_free_at_[row.buffer] = cycle_ + (chance(0.3) ? random(200, 3000) : random(1, 60));
    blend_row_++;
    blend_index_ = 0;
  } else {
    blend_index_++;
  }
}

void Harness::observe_vector() {
  if (!top_->motion_output_vector_valid) return;
  if (vector_row_ >= rows_.size()) {
    fail("decided vector after the last expected block");
    return;
  }
  const motion::Row& row = rows_[vector_row_];
  const motion::Frame& frame = frames_[row.frame];
  const motion::Block& expected = row.blocks[vector_index_];
  uint64_t value = top_->motion_output_vector;
  int vector_x = sign_extend(get_bits(value, kVectorOut.offset("vector_x"), 8), 8);
  int vector_y = sign_extend(get_bits(value, kVectorOut.offset("vector_y"), 8), 8);
  bool last = get_bits(value, kVectorOut.offset("last_in_row"), 1);
  bool write = get_bits(value, kVectorOut.offset("write"), 1);
  uint32_t address = static_cast<uint32_t>(get_bits(value, kVectorOut.offset("row_address"), 32));
  int row_number = static_cast<int>(get_bits(value, kVectorOut.offset("row"), 11));
  int frame_number = static_cast<int>(get_bits(value, kVectorOut.offset("frame"), 2));
  uint32_t expected_address = frame.vector_base + static_cast<uint32_t>(row.row) * frame.vector_pitch;
  int b = static_cast<int>(vector_index_);
  int wb = frame.blocks();
  checks_++;
  if (vector_x != expected.vector.x || vector_y != expected.vector.y || last != (b == wb - 1) ||
      write != !frame.config_error || address != expected_address || row_number != row.row ||
      frame_number != (row.frame & 3)) {
    fail("frame %d row %d vector %d: got (%d, %d) last %d write %d address %08x row %d frame %d, expected (%d, %d) last %d write %d address %08x row %d frame %d",
         row.frame, row.row, b, vector_x, vector_y, last, write, address, row_number, frame_number, expected.vector.x,
         expected.vector.y, b == wb - 1, !frame.config_error, expected_address, row.row, row.frame & 3);
  }
  if (!row.pass && cycle_ - read_origin_ != static_cast<uint64_t>(8 * b + 12) && read_row_ == vector_row_) {
    fail("frame %d row %d vector %d decided %llu cycles after the first read, expected %d", row.frame, row.row, b,
         static_cast<unsigned long long>(cycle_ - read_origin_), 8 * b + 12);
  }
  if (b == wb - 1) {
    vector_row_++;
    vector_index_ = 0;
  } else {
    vector_index_++;
  }
}

// a row starts only on rows the fill has covered
void Harness::check_row_start(size_t index) {
  const motion::Row& row = rows_[index];
  const motion::Frame& frame = frames_[row.frame];
  int tile_needed = frame.tile_base + std::min(frame.rows() - 1, row.row + lead_);
  int vector_needed = frame.tile_base + std::min(frame.rows() - 1, row.row + 1);
  if (fill_count_ <= tile_needed) fail("frame %d row %d started before tile row %d was filled", row.frame, row.row,
                                       tile_needed - frame.tile_base);
  if (vector_fill_count_ <= vector_needed)
    fail("frame %d row %d started before vector row %d was filled", row.frame, row.row, vector_needed - frame.tile_base);
  checks_++;
}

// release counts follow the rows, tile rows K behind and the rest at a frame's last row
void Harness::observe_releases() {
  int release = static_cast<uint16_t>(top_->motion_fetch_release_count);
  int step = (release - release_count_) & 0xffff;
  if (step > slots_) fail("tile release count stepped by %d", step);
  release_count_ += step;
  int vector_release = static_cast<uint16_t>(top_->motion_fetch_vector_release_count);
  int vector_step = (vector_release - vector_release_count_) & 0xffff;
  if (vector_step > 1) fail("vector release count stepped by %d", vector_step);
  vector_release_count_ += vector_step;
  if (release_count_ > fill_count_) fail("tile release count %d passed the fill count %d", release_count_, fill_count_);
  if (vector_release_count_ > vector_fill_count_) fail("vector release count passed the fill count");

  if (vector_step == 1) {
    // the row that just ended is the last one whose vectors all left
    int done = vector_release_count_ - 1;
    if (done >= static_cast<int>(rows_.size())) {
      fail("vector row %d released, more than the rows sent", done);
      return;
    }
    const motion::Row& row = rows_[done];
    int expected = row.last ? row_global_[done] + 1 : row_global_[done] - row.row + std::max(0, row.row - lead_ + 1);
    if (release_count_ != expected)
      fail("after frame %d row %d the tile release count is %d, expected %d", row.frame, row.row, release_count_, expected);
    checks_++;
  }
}

void Harness::drive() {
  top_->units_clear = clearing_;
  drive_input();
  drive_host();
  drive_fill();
  drive_vectors();
  drive_cache();
}

void Harness::observe() {
  observe_input();
  observe_cache();
  observe_blend();
  observe_vector();
  observe_releases();
}

void Harness::step() {
  top_->clk = 1;
  top_->eval();
  cycle_++;
  drive();
  observe();
  top_->clk = 0;
  top_->eval();
}

// every neighbour back to its reset state, as a clear of the whole block would leave it
void Harness::reset_models() {
  frames_.clear();
  rows_.clear();
  row_global_.clear();
  global_frame_.clear();
  global_row_.clear();
  buffer_full_ = {};
  buffer_reads_ = {};
  input_write_buffer_ = 0;
  input_read_buffer_ = 0;
  input_next_row_ = 0;
  input_countdown_ = 0;
  input_writing_ = false;
  read_pending_ = false;
  host_frame_ = -1;
  host_ready_ = false;
  host_countdown_ = 0;
  total_tile_rows_ = 0;
  fill_count_ = 0;
  fill_countdown_ = 0;
  vector_fill_count_ = 0;
  vector_beat_ = 0;
  vector_countdown_ = 0;
  vector_slot_error_ = {};
  slot_error_.assign(6, false);
  release_count_ = 0;
  vector_release_count_ = 0;
  answers_.clear();
  read_row_ = read_index_ = 0;
  blend_row_ = blend_index_ = 0;
  vector_row_ = vector_index_ = 0;
  pass_row_open_ = false;
  output_free_ = {true, true};
  output_held_ = {};
  output_free_at_ = {};
  last_progress_ = cycle_;
}

// units_clear or rst_n for one to four cycles, the neighbours cleared with the unit
void Harness::clear_unit(bool by_reset) {
  int cycles = random(1, 4);
  for (int i = 0; i < cycles; i++) {
    top_->clk = 1;
    top_->eval();
    cycle_++;
    drive();
    top_->units_clear = !by_reset;
    top_->rst_n = !by_reset;
    if (i == 0) {
      reset_models();
      clearing_ = true;
    }
    top_->clk = 0;
    top_->eval();
  }
  // units_clear stays up to the next edge and drops with the next drive, rst_n
  // is released before that edge
  clearing_ = false;
  top_->rst_n = 1;
  top_->eval();
}

// statistics of the rows that ran
void Harness::count_decisions(size_t rows) {
  total_frames_ += rows_[rows - 1].frame + 1;
  total_rows_ += static_cast<int>(rows);
  for (size_t index = 0; index < rows; index++) {
    const motion::Row& row = rows_[index];
    passed_rows_ += row.pass;
    if (row.pass) continue;
    for (const auto& block : row.blocks) {
      winners_[block.winner]++;
      ties_ += block.tie;
    }
  }
}

// frames from a reset or clear, either to their end or cut by a clear in mid-row
bool Harness::run_session(bool cut) {
  make_frames(cut ? kCutFrames : kFrames);
  if (cut) {
    cut_row_ = static_cast<size_t>(random(1, static_cast<int>(rows_.size()) - 1));
    cut_block_ = static_cast<size_t>(random(0, frames_[rows_[cut_row_].frame].blocks() - 1));
  }
  while (blend_row_ < rows_.size() && !context_.gotFinish()) {
    step();
    if (cut && (blend_row_ > cut_row_ || (blend_row_ == cut_row_ && blend_index_ >= cut_block_))) {
      count_decisions(blend_row_ + 1);
      clear_unit(options_.seed % 4 == 3);
      return true;
    }
    if (cycle_ - last_progress_ > kWatchdogCycles) {
      fail("no blend block for %llu cycles, at frame %d row %d", static_cast<unsigned long long>(kWatchdogCycles),
           rows_[blend_row_].frame, rows_[blend_row_].row);
      return false;
    }
  }
  for (int i = 0; i < 64 && !context_.gotFinish(); i++) step();

  if (vector_row_ != rows_.size()) fail("%zu of %zu rows of vectors seen", vector_row_, rows_.size());
  if (release_count_ != total_tile_rows_) fail("tile release count %d, expected %d", release_count_, total_tile_rows_);
  if (vector_release_count_ != total_tile_rows_)
    fail("vector release count %d, expected %d", vector_release_count_, total_tile_rows_);
  if (top_->motion_host_busy) fail("unit busy after the last row");
  for (size_t row = read_row_; row < rows_.size(); row++) {
    if (row == read_row_ ? read_index_ < rows_[row].reads.size() : !rows_[row].reads.empty()) {
      fail("expected cache reads not issued");
      break;
    }
  }
  count_decisions(rows_.size());
  return true;
}

int Harness::run() {
  top_->test_mode = (options_.seed % 3) == 2;
  top_->units_clear = 0;
  top_->rst_n = 0;
  top_->clk = 0;
  drive();
  top_->eval();
  for (int i = 0; i < 4; i++) {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
  }
  top_->rst_n = 1;
  top_->eval();

  bool cut = (options_.seed % 4) != 0;
  if (!cut || run_session(true)) run_session(false);
  if (context_.gotFinish()) fail("simulation stopped by an assertion");
  top_->final();

  std::printf("tnr_motion: blocks decided by candidate 0..6: %d %d %d %d %d %d %d, %d decided on a tie\n", winners_[0],
              winners_[1], winners_[2], winners_[3], winners_[4], winners_[5], winners_[6], ties_);
  std::printf("tnr_motion: MAX_LINE %d RANGE_Y %d seed %llu test_mode %d: %d frames, %d rows (%d passed through), "
              "%s, %llu cycles, %llu checks\n",
              options_.max_line, options_.range_y, static_cast<unsigned long long>(options_.seed),
              static_cast<int>(top_->test_mode), total_frames_, total_rows_, passed_rows_,
              !cut ? "no clear" : (options_.seed % 4 == 3 ? "cut by rst_n once" : "cut by units_clear once"), static_cast<unsigned long long>(cycle_),
              static_cast<unsigned long long>(checks_));
  std::printf("tnr_motion: %s, %d failed checks\n", failures_ == 0 ? "PASS" : "FAIL", failures_);
  return failures_ == 0 ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; i++) {
    std::string argument = argv[i];
    if (argument.rfind("--max-line=", 0) == 0) options.max_line = std::atoi(argument.c_str() + 11);
    if (argument.rfind("--range-y=", 0) == 0) options.range_y = std::atoi(argument.c_str() + 10);
    if (argument.rfind("--seed=", 0) == 0) options.seed = std::strtoull(argument.c_str() + 7, nullptr, 10);
  }
  Verilated::commandArgs(argc, argv);
  Harness harness(options);
  return harness.run();
}
