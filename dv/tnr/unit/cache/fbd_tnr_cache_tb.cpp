#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "Vfbd_tnr_cache.h"
#include "verilated.h"
#include "../../../coverage/fbd_coverage.h"

namespace {

constexpr int kMaxLine = TB_MAX_LINE;
constexpr int kRangeY = TB_RANGE_Y;
constexpr int kRangeX = 64;
constexpr int kK = kRangeY / 4;
constexpr int kSlots = kRangeY / 2 + 2;
constexpr int kLatency = 3;
constexpr int kBlockWidth = 8;
constexpr int kBlockHeight = 4;
constexpr int kSampleBits = 10;
constexpr int kTileBits = kBlockWidth * kBlockHeight * kSampleBits;
constexpr int kTileWords = kTileBits / 32;
constexpr int kWidthMin = 64;
constexpr int kHeightMin = 16;
constexpr int kHeightMax = 8192;
constexpr int kBlocksPerRow = 48;
constexpr int kMaxReported = 10;

// packed struct fields, from the least significant bit
constexpr int kFrameBits = 2;
constexpr int kRowBits = 11;
constexpr int kColumnBits = 10;
constexpr int kSlotBits = 3;
constexpr int kCoordBits = 15;
constexpr int kWriteChroma = 0;
constexpr int kWriteLuma = kWriteChroma + kTileBits;
constexpr int kWriteFrame = kWriteLuma + kTileBits;
constexpr int kWriteRow = kWriteFrame + kFrameBits;
constexpr int kWriteColumn = kWriteRow + kRowBits;
constexpr int kWriteSlot = kWriteColumn + kColumnBits;
constexpr int kWriteWords = (kWriteSlot + kSlotBits + 31) / 32;
constexpr int kReadFrame = 0;
constexpr int kReadRowSlot = kReadFrame + kFrameBits;
constexpr int kReadRow = kReadRowSlot + kSlotBits;
constexpr int kReadChromaX = kReadRow + kRowBits;
constexpr int kReadY = kReadChromaX + kCoordBits;
constexpr int kReadX = kReadY + kCoordBits;

using Tile = std::array<uint32_t, kTileWords>;

void put_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit++) {
    const int position = lsb + bit;
    const uint32_t mask = 1u << (position % 32);
    if ((value >> bit) & 1) {
      words[position / 32] |= mask;
    } else {
      words[position / 32] &= ~mask;
    }
  }
}

uint64_t field(int64_t value, int width) { return static_cast<uint64_t>(value) & ((1ull << width) - 1); }

int floor_div(int value, int divisor) {
  int quotient = value / divisor;
  if ((value % divisor != 0) && ((value < 0) != (divisor < 0))) quotient--;
  return quotient;
}

int floor_mod(int value, int divisor) { return value - divisor * floor_div(value, divisor); }

struct Frame {
  int width = 0;
  int height = 0;
  int number = 0;
  bool gaps = false;
  int64_t base = -1;
  std::vector<uint16_t> luma;
  std::vector<uint16_t> chroma;

  int tile_rows() const { return height / kBlockHeight; }
  int tile_columns() const { return width / kBlockWidth; }
  uint16_t y(int line, int column) const { return luma[static_cast<size_t>(line) * width + column]; }
  uint16_t c(int line, int column) const { return chroma[static_cast<size_t>(line) * width + column]; }
};

enum class Cut { kClear, kReset };

struct Read {
  int x = 0;
  int y = 0;
  int chroma_x = 0;
  int row = 0;
};

struct Window {
  Tile luma{};
  Tile chroma{};
  std::string where;
};

// clamped windows, chroma clamped by pairs
Window reference_window(const Frame& frame, const Read& read) {
  Window window;
  for (int i = 0; i < kBlockHeight; i++) {
    const int line = std::clamp(read.y + i, 0, frame.height - 1);
    for (int j = 0; j < kBlockWidth; j++) {
      const int bit = kSampleBits * (kBlockWidth * i + j);
      const int luma_column = std::clamp(read.x + j, 0, frame.width - 1);
      const int chroma_column = read.chroma_x + j;
      const int pair = std::clamp(floor_div(chroma_column, 2), 0, frame.width / 2 - 1);
      put_bits(window.luma.data(), bit, kSampleBits, frame.y(line, luma_column));
      put_bits(window.chroma.data(), bit, kSampleBits, frame.c(line, 2 * pair + floor_mod(chroma_column, 2)));
    }
  }
  return window;
}

Tile make_tile(const Frame& frame, int tile_row, int tile_column, bool chroma) {
  Tile tile{};
  for (int i = 0; i < kBlockHeight; i++) {
    for (int j = 0; j < kBlockWidth; j++) {
      const int line = kBlockHeight * tile_row + i;
      const int column = kBlockWidth * tile_column + j;
      const uint16_t sample = chroma ? frame.c(line, column) : frame.y(line, column);
      put_bits(tile.data(), kSampleBits * (kBlockWidth * i + j), kSampleBits, sample);
    }
  }
  return tile;
}

class Bench {
 public:
  Bench(VerilatedContext* context, uint32_t seed) : top_(new Vfbd_tnr_cache(context)), random_(seed) {}

  ~Bench() {
    top_->final();
    fbd::write_coverage(top_->contextp());
  }

  int run() {
    build_frames();
    reset();

    while (!finished() && failures_ < kMaxReported) {
      step();
      if (cycle_ > 20'000'000) {
        std::printf("FAIL time-out at cycle %llu\n", static_cast<unsigned long long>(cycle_));
        failures_++;
        break;
      }
    }

    // drain the pipeline
    for (int extra = 0; extra < kLatency + 2; extra++) step_idle();
    if (!expected_.empty()) {
      std::printf("FAIL %zu windows never returned\n", expected_.size());
      failures_++;
    }
    if (!cuts_.empty()) {
      std::printf("FAIL %zu mid-frame cuts never reached\n", cuts_.size());
      failures_++;
    }

    std::printf(
        "tnr_cache MAX_LINE=%d RANGE_Y=%d: %llu reads, %llu fills, %d frames, %d cuts, %llu cycles, %d failures\n",
        kMaxLine, kRangeY, static_cast<unsigned long long>(reads_), static_cast<unsigned long long>(fills_),
        frames_done_, cuts_done_, static_cast<unsigned long long>(cycle_), failures_);
    return failures_;
  }

 private:
  int random_int(int low, int high) { return std::uniform_int_distribution<int>(low, high)(random_); }
  bool chance(double probability) { return std::bernoulli_distribution(probability)(random_); }

  // frame list
  void add_frame(int width, int height, bool gaps) {
    Frame frame;
    frame.width = width;
    frame.height = height;
    frame.number = static_cast<int>(frames_.size()) % 4;
    frame.gaps = gaps;
    frame.luma.resize(static_cast<size_t>(width) * height);
    frame.chroma.resize(static_cast<size_t>(width) * height);
    for (auto& sample : frame.luma) sample = static_cast<uint16_t>(random_int(0, 1023));
    for (auto& sample : frame.chroma) sample = static_cast<uint16_t>(random_int(0, 1023));
    frames_.push_back(std::move(frame));
  }

  int random_width() { return kBlockWidth * random_int(kWidthMin / kBlockWidth, kMaxLine / kBlockWidth); }
  int random_height(int most) { return kBlockHeight * random_int(kHeightMin / kBlockHeight, most / kBlockHeight); }

  void build_frames() {
    add_frame(kWidthMin, kHeightMin, false);
    add_frame(kMaxLine, kHeightMin + 4, false);
    add_frame(random_width(), random_height(64), true);
    add_frame(kWidthMin, kHeightMax, false);
    add_frame(random_width(), random_height(48), false);
    add_frame(kMaxLine - kBlockWidth, random_height(40), true);
    // a unit clear and a reset each cut a frame in its middle block row
    cuts_[static_cast<int>(frames_.size())] = Cut::kClear;
    add_frame(random_width(), random_height(48), false);
    add_frame(random_width(), random_height(32), false);
    cuts_[static_cast<int>(frames_.size())] = Cut::kReset;
    add_frame(kWidthMin + kBlockWidth, random_height(64), true);
    add_frame(random_width(), kHeightMin, false);
    add_frame(random_width(), random_height(32), true);
  }

  // stimulus
  void reset() {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->test_mode = 0;
    top_->units_clear = 0;
    drive_idle();
    top_->eval();
    for (int count = 0; count < 3; count++) {
      top_->clk = 1;
      top_->eval();
      top_->clk = 0;
      top_->eval();
    }
    top_->rst_n = 1;
    top_->eval();
  }

  void drive_idle() {
    top_->fetch_cache_write_valid = 0;
    top_->motion_cache_read_valid = 0;
    for (int word = 0; word < kWriteWords; word++) top_->fetch_cache_write[word] = static_cast<uint32_t>(random_());
    top_->motion_cache_read = (static_cast<uint64_t>(random_()) << 32) | random_();
  }

  void drive_write(const Frame& frame, int tile_row, int tile_column, int slot) {
    uint32_t* words = &top_->fetch_cache_write[0];
    const Tile luma = make_tile(frame, tile_row, tile_column, false);
    const Tile chroma = make_tile(frame, tile_row, tile_column, true);
    for (int word = 0; word < kTileWords; word++) {
      put_bits(words, kWriteLuma + 32 * word, 32, luma[word]);
      put_bits(words, kWriteChroma + 32 * word, 32, chroma[word]);
    }
    put_bits(words, kWriteFrame, kFrameBits, static_cast<uint64_t>(frame.number));
    put_bits(words, kWriteRow, kRowBits, static_cast<uint64_t>(tile_row));
    put_bits(words, kWriteColumn, kColumnBits, static_cast<uint64_t>(tile_column));
    put_bits(words, kWriteSlot, kSlotBits, static_cast<uint64_t>(slot));
    top_->fetch_cache_write_valid = 1;
    fills_++;
  }

  void drive_read(const Frame& frame, const Read& read, int row_slot) {
    uint64_t packed = 0;
    packed |= field(frame.number, kFrameBits) << kReadFrame;
    packed |= field(row_slot, kSlotBits) << kReadRowSlot;
    packed |= field(read.row, kRowBits) << kReadRow;
    packed |= field(read.chroma_x, kCoordBits) << kReadChromaX;
    packed |= field(read.y, kCoordBits) << kReadY;
    packed |= field(read.x, kCoordBits) << kReadX;
    top_->motion_cache_read = packed;
    top_->motion_cache_read_valid = 1;
    top_->motion_cache_width = static_cast<uint16_t>(frame.width);
    top_->motion_cache_height = static_cast<uint16_t>(frame.height);

    Window window = reference_window(frame, read);
    char where[128];
    std::snprintf(where, sizeof(where), "frame %dx%d row %d x %d y %d chroma_x %d", frame.width, frame.height,
                  read.row, read.x, read.y, read.chroma_x);
    window.where = where;
    expected_[cycle_ + kLatency] = window;
    reads_++;
  }

  // Every block row reads both edge blocks and random ones at the range limits and at random vectors. The
  // chroma window sits at the blend's even offset or at a random even one.
  std::vector<Read> block_row_reads(const Frame& frame, int row) {
    const int blocks = frame.tile_columns();
    std::vector<int> chosen = {0, blocks - 1};
    const int extra = std::min(blocks, kBlocksPerRow) - 2;
    for (int count = 0; count < extra; count++) chosen.push_back(random_int(0, blocks - 1));
    std::shuffle(chosen.begin(), chosen.end(), random_);

    const std::array<std::pair<int, int>, 5> limits = {
        {{-kRangeX, -kRangeY}, {kRangeX, kRangeY}, {-kRangeX, kRangeY}, {kRangeX, -kRangeY}, {0, 0}}};
    std::vector<Read> reads;
    for (int block : chosen) {
      std::vector<std::pair<int, int>> vectors(limits.begin(), limits.end());
      for (int count = 0; count < 3; count++) {
        vectors.emplace_back(random_int(-kRangeX, kRangeX), random_int(-kRangeY, kRangeY));
      }
      std::shuffle(vectors.begin(), vectors.end(), random_);
      for (const auto& [vx, vy] : vectors) {
        Read read;
        read.row = row;
        read.x = kBlockWidth * block + vx;
        read.y = kBlockHeight * row + vy;
        const int chroma_offset = chance(0.5) ? 2 * floor_div(vx, 2) : 2 * random_int(-kRangeX / 2, kRangeX / 2);
        read.chroma_x = kBlockWidth * block + chroma_offset;
        reads.push_back(read);
      }
    }
    return reads;
  }

  bool finished() const { return motion_frame_ >= static_cast<int>(frames_.size()); }

  void step() {
    // releases become visible to the fill
    while (!releases_.empty() && releases_.front().first <= cycle_) {
      release_count_ = releases_.front().second;
      releases_.pop_front();
    }

    drive_idle();
    top_->units_clear = 0;

    if (cut_cycles_ > 0) {
      if (cut_kind_ == Cut::kClear) {
        top_->units_clear = 1;
      } else {
        top_->rst_n = 0;
      }
      cut_cycles_--;
      if (cut_cycles_ == 0) restart_after_cut();
    } else {
      top_->rst_n = 1;
      fill();
      estimate();
    }
    tick();
  }

  void step_idle() {
    drive_idle();
    top_->units_clear = 0;
    tick();
  }

  void fill() {
    if (fill_frame_ >= static_cast<int>(frames_.size())) return;
    Frame& frame = frames_[fill_frame_];
    if (fill_global_ - release_count_ >= kSlots) return;
    if (frame.gaps && chance(0.25)) return;

    if (fill_row_ == 0 && fill_column_ == 0) frame.base = fill_global_;
    drive_write(frame, fill_row_, fill_column_, static_cast<int>(fill_global_ % kSlots));

    fill_column_++;
    if (fill_column_ == frame.tile_columns()) {
      fill_column_ = 0;
      fill_global_++;
      filled_count_ = fill_global_;
      fill_row_++;
      if (fill_row_ == frame.tile_rows()) {
        fill_row_ = 0;
        fill_frame_++;
      }
    }
  }

  void estimate() {
    if (finished()) return;
    Frame& frame = frames_[motion_frame_];

    if (row_reads_.empty()) {
      const int needed = std::min(frame.tile_rows() - 1, motion_row_ + kK);
      if (frame.base < 0 || filled_count_ <= frame.base + needed) return;
      row_reads_ = block_row_reads(frame, motion_row_);
      read_index_ = 0;
      top_->test_mode = chance(0.2) ? 1 : 0;
    }

    if (frame.gaps && chance(0.2)) return;

    const int row_slot = static_cast<int>((frame.base + motion_row_) % kSlots);
    drive_read(frame, row_reads_[read_index_], row_slot);
    read_index_++;

    const auto cut = cuts_.find(motion_frame_);
    if (cut != cuts_.end() && motion_row_ == frame.tile_rows() / 2 && read_index_ == 4) {
      cut_kind_ = cut->second;
      cut_frame_ = motion_frame_;
      cut_cycles_ = 2;
      cuts_done_++;
      cuts_.erase(cut);
      drop_in_flight(cycle_ + 1);
      return;
    }

    if (read_index_ < static_cast<int>(row_reads_.size())) return;

    // The last read of a row hits its banks one cycle after the request, so the
    // freed slot may be written from the second cycle on.
    row_reads_.clear();
    int64_t released = -1;
    if (motion_row_ == frame.tile_rows() - 1) {
      released = frame.base + frame.tile_rows();
    } else if (motion_row_ >= kK) {
      released = frame.base + motion_row_ - kK + 1;
    }
    if (released >= 0) releases_.emplace_back(cycle_ + 2, released);

    motion_row_++;
    if (motion_row_ == frame.tile_rows()) {
      motion_row_ = 0;
      motion_frame_++;
      frames_done_++;
    }
  }

  // a cut starting in cycle start keeps only the window already on the outputs
  void drop_in_flight(uint64_t start) {
    for (auto entry = expected_.begin(); entry != expected_.end();) {
      entry = (entry->first > start) ? expected_.erase(entry) : std::next(entry);
    }
  }

  // the fill starts again from slot 0 with the frame after the cut one
  void restart_after_cut() {
    releases_.clear();
    release_count_ = 0;
    filled_count_ = 0;
    fill_global_ = 0;
    fill_frame_ = cut_frame_ + 1;
    fill_row_ = 0;
    fill_column_ = 0;
    motion_frame_ = cut_frame_ + 1;
    motion_row_ = 0;
    row_reads_.clear();
    frames_done_++;
    for (size_t index = static_cast<size_t>(fill_frame_); index < frames_.size(); index++) frames_[index].base = -1;
  }

  // inputs settle while the clock is low, so the clock gate latches see them
  void tick() {
    top_->eval();
    top_->contextp()->timeInc(1);
    top_->clk = 1;
    top_->eval();
    top_->contextp()->timeInc(1);
    top_->clk = 0;
    top_->eval();
    cycle_++;
    check();
  }

  // outputs of the cycle that starts now
  void check() {
    const auto entry = expected_.find(cycle_);
    const bool valid = top_->cache_read_valid;
    if (entry == expected_.end()) {
      if (valid) report("cache_read_valid without a read 3 cycles before");
      return;
    }
    const Window& window = entry->second;
    if (!valid) {
      report("cache_read_valid low 3 cycles after a read (" + window.where + ")");
    } else {
      for (int word = 0; word < kTileWords; word++) {
        if (top_->cache_read_luma[word] != window.luma[word] || top_->cache_read_chroma[word] != window.chroma[word]) {
          report("window mismatch at " + window.where + " word " + std::to_string(word));
          break;
        }
      }
    }
    expected_.erase(entry);
  }

  void report(const std::string& message) {
    std::printf("FAIL cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), message.c_str());
    failures_++;
  }

  std::unique_ptr<Vfbd_tnr_cache> top_;
  std::mt19937_64 random_;
  std::vector<Frame> frames_;
  std::map<uint64_t, Window> expected_;
  std::deque<std::pair<uint64_t, int64_t>> releases_;
  uint64_t cycle_ = 0;
  uint64_t reads_ = 0;
  uint64_t fills_ = 0;
  int failures_ = 0;
  int frames_done_ = 0;

  // fill position and row counters
  int fill_frame_ = 0;
  int fill_row_ = 0;
  int fill_column_ = 0;
  int64_t fill_global_ = 0;
  int64_t filled_count_ = 0;
  int64_t release_count_ = 0;

  // estimation position
  int motion_frame_ = 0;
  int motion_row_ = 0;
  std::vector<Read> row_reads_;
  int read_index_ = 0;

  // unit clear or reset in mid-frame
  std::map<int, Cut> cuts_;
  int cuts_done_ = 0;
  Cut cut_kind_ = Cut::kClear;
  int cut_frame_ = -1;
  int cut_cycles_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint32_t seed = 1;
  for (int index = 1; index < argc; index++) {
    const std::string argument = argv[index];
    if (argument.rfind("+seed=", 0) == 0) seed = static_cast<uint32_t>(std::stoul(argument.substr(6)));
  }

  int failures = 0;
  {
    Bench bench(context.get(), seed);
    failures = bench.run();
  }
  if (context->gotError()) {
    std::printf("FAIL simulation error\n");
    failures++;
  }
  std::printf("%s\n", failures == 0 ? "PASS" : "FAIL");
  return failures == 0 ? 0 : 1;
}
