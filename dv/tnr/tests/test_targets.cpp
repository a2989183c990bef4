#include <algorithm>
#include <cstdio>
#include <map>

#include "tnr_tests.h"

namespace fbd {
namespace tnr {
namespace tests {

namespace {

constexpr int LINE_WIDTH_4K = 3840;
constexpr uint64_t LINE_PERIOD_4K60 = 2666;
constexpr uint32_t OUTPUT_DELAY_4K60 = 14600;
// the specification's value for a read latency of up to 300 cycles, which covers the first fill of a frame
constexpr uint32_t OUTPUT_DELAY_4K60_FIRST_FILL = 20000;
// memory read latency of 250 to 300 cycles, the upper end of the throughput target
constexpr int READ_LATENCY = 275;
constexpr int READ_SPREAD = 25;

// beats read and written at each address of the frame's buffers, counted from AR and write response
class TrafficCount {
 public:
  explicit TrafficCount(Bench &bench) : bench_(bench) {
    auto read = bench.memory.on_read;
    auto write = bench.memory.on_write;
    bench.memory.on_read = [this, read](const tb::BusBurst &burst) {
      if (!burst.drained) count(reads_, burst);
      read(burst);
    };
    bench.memory.on_write = [this, write](const tb::BusBurst &burst) {
      if (!burst.drained) count(writes_, burst);
      write(burst);
    };
  }

  // every frame started since rst_n with one layout and no soft reset: frame n writes buffer n mod 2 and reads the
  // buffer that frame n - 1 wrote, so each beat is read once for every frame after the first
  void report(const FrameRegisters &registers, int frames) {
    int columns = static_cast<int>(registers.width) / 8;
    int row_beats = (columns + 7) / 8;
    int lines = static_cast<int>(registers.height);
    int rows = lines / 4;
    Range reference_reads;
    Range reference_writes;
    Range field_reads;
    Range field_writes;
    for (int buffer = 0; buffer < 2; ++buffer) {
      int written = (frames + 1 - buffer) / 2;
      int read = std::max(0, frames - 1 - buffer + 1) / 2;
      for (int line = 0; line < lines; ++line) {
        for (int beat = 0; beat < static_cast<int>(registers.width) / 4; ++beat) {
          uint32_t address = registers.ref_base[static_cast<size_t>(buffer)] +
                             static_cast<uint32_t>(line) * registers.ref_pitch + 16u * static_cast<uint32_t>(beat);
          reference_reads.add(reads_[address], read);
          reference_writes.add(writes_[address], written);
        }
      }
      for (int row = 0; row < rows; ++row) {
        for (int beat = 0; beat < row_beats; ++beat) {
          uint32_t address = registers.mv_base[static_cast<size_t>(buffer)] +
                             static_cast<uint32_t>(row) * registers.mv_pitch + 16u * static_cast<uint32_t>(beat);
          field_reads.add(reads_[address], read);
          field_writes.add(writes_[address], written);
        }
      }
    }
    int beats = 0;
    for (const auto &entry : reads_) beats += entry.second;
    for (const auto &entry : writes_) beats += entry.second;
    int counted = reference_reads.total + reference_writes.total + field_reads.total + field_writes.total;
    char text[256];
    std::snprintf(text, sizeof text,
                  "line_reads=%s line_writes=%s row_reads=%s row_writes=%s other_beats=%d", reference_reads.text().c_str(),
                  reference_writes.text().c_str(), field_reads.text().c_str(), field_writes.text().c_str(),
                  beats - counted);
    figures = text;
    for (const Range *range : {&reference_reads, &reference_writes, &field_reads, &field_writes})
      if (!range->exact()) bench_.fail("memory traffic per frame: " + figures);
    if (beats != counted) bench_.fail("memory traffic outside the frame's buffers: " + figures);
  }

  std::string figures;

 private:
  // per-frame count of each beat, as a smallest and largest value over the beats
  struct Range {
    double low = 1e9;
    double high = -1;
    int total = 0;
    bool empty = true;
    void add(int count, int frames) {
      total += count;
      if (frames == 0) return;
      double value = static_cast<double>(count) / frames;
      low = std::min(low, value);
      high = std::max(high, value);
      empty = false;
    }
    bool exact() const { return !empty && low == 1.0 && high == 1.0; }
    std::string text() const {
      char text[32];
      std::snprintf(text, sizeof text, "%.2f..%.2f", empty ? 0.0 : low, empty ? 0.0 : high);
      return text;
    }
  };

  void count(std::map<uint32_t, int> &counts, const tb::BusBurst &burst) {
    for (int beat = 0; beat < burst.beats; ++beat) ++counts[burst.address + 16u * static_cast<uint32_t>(beat)];
  }

  Bench &bench_;
  std::map<uint32_t, int> reads_;
  std::map<uint32_t, int> writes_;
};

void print_figures(Bench &bench, const char *test, const TrafficCount &traffic, uint32_t status) {
  std::printf("tnr figures test=%s lines=%llu delay_min=%lld delay_max=%lld output_delay=%u stall_cycles=%llu "
              "late_line=%d reads_outstanding=%d %s\n",
              test, static_cast<unsigned long long>(bench.board.release_lines()),
              static_cast<long long>(bench.board.release_min()), static_cast<long long>(bench.board.release_max()),
              bench.shadow().output_delay, static_cast<unsigned long long>(bench.board.input_stall_cycles()),
              (status & STATUS_LATE_LINE) ? 1 : 0, bench.memory.max_reads_outstanding(), traffic.figures.c_str());
}

// full-width lines at the 4K60 line period with a reduced height, the output released at the specification's
// value, and the memory read latency at the top of the target's range
void run_4k60(Bench &bench, const char *test, int frames, uint64_t blanking_lines, uint32_t output_delay) {
  if (bench.config().max_line < LINE_WIDTH_4K) {
    bench.fail("a 4K line does not fit MAX_LINE " + std::to_string(bench.config().max_line));
    return;
  }
  const int height = 32;
  Texture texture(bench, 4);
  FrameRegisters registers = frame_setup(LINE_WIDTH_4K, height);
  registers.output_delay = output_delay;
  bench.source.set_line_rate(LINE_PERIOD_4K60);
  bench.checks.release = true;
  bench.checks.input_never_stalls = true;
  set_memory(bench, READ_LATENCY, READ_SPREAD, 70);
  TrafficCount traffic(bench);
  start(bench, registers);
  for (int frame = 0; frame < frames; ++frame) {
    Picture picture = bench.chance(20) ? random_picture(bench, LINE_WIDTH_4K, height)
                                       : render(bench, texture, LINE_WIDTH_4K, height, 100 + 3 * frame, 40 + frame, 8.0);
    bench.send_frame(tb::picture_beats(picture), frame ? blanking_lines * LINE_PERIOD_4K60 : 0);
  }
  bench.drain(4000000);
  bench.tick(64);
  traffic.report(registers, frames);
  uint32_t status = bench.read_register(tb::REG_STATUS);
  if (status & STATUS_LATE_LINE) bench.fail("STATUS.LATE_LINE set " + tb::hex(status) + " at the 4K60 rate");
  if (bench.board.release_lines() != static_cast<uint64_t>(frames * height))
    bench.fail("the release of " + std::to_string(bench.board.release_lines()) + " lines was measured, " +
               std::to_string(frames * height) + " sent");
  print_figures(bench, test, traffic, status);
}

}  // namespace

// throughput at the 4K60 rate with two lines of vertical blanking
TNR_TEST(throughput_4k60) { run_4k60(bench, "throughput_4k60", 3, 2, OUTPUT_DELAY_4K60); }

// the same with no vertical blanking, so the next frame's first fill overlaps the last block row
TNR_TEST(back_to_back_4k60) { run_4k60(bench, "back_to_back_4k60", 3, 0, OUTPUT_DELAY_4K60); }

// both again with the output delay that the specification derives from the first fill at this read latency
TNR_TEST(throughput_4k60_first_fill) {
  run_4k60(bench, "throughput_4k60_first_fill", 3, 2, OUTPUT_DELAY_4K60_FIRST_FILL);
}

TNR_TEST(back_to_back_4k60_first_fill) {
  run_4k60(bench, "back_to_back_4k60_first_fill", 3, 0, OUTPUT_DELAY_4K60_FIRST_FILL);
}

// reads and writes per line and motion field row under random stalls on every port
TNR_TEST(memory_traffic) {
  const int width = 8 * bench.uniform(8, 48);
  const int height = 4 * bench.uniform(4, 12);
  const int frames = 5;
  Texture texture(bench, 4);
  FrameRegisters registers = frame_setup(width, height);
  registers.output_delay = bench.random(2000);
  int latency = bench.uniform(20, 400);
  set_memory(bench, latency, bench.uniform(0, latency / 2), bench.uniform(30, 100));
  bench.source.set_random(bench.uniform(50, 100));
  bench.sink.set_random(bench.uniform(50, 100));
  TrafficCount traffic(bench);
  start(bench, registers);
  for (int frame = 0; frame < frames; ++frame)
    bench.send_frame(tb::picture_beats(render(bench, texture, width, height, 3 * frame, frame, 6.0)),
                     bench.random(300));
  bench.drain(4000000);
  bench.tick(64);
  traffic.report(registers, frames);
  bench.note(std::to_string(width) + "x" + std::to_string(height) + ", " + traffic.figures);
}

}  // namespace tests
}  // namespace tnr
}  // namespace fbd
