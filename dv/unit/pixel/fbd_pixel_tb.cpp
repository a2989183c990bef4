#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vfbd_pixel.h"
#include "verilated.h"
#include "../../coverage/fbd_coverage.h"

#ifndef TB_LANES
#define TB_LANES 32
#endif

namespace {

constexpr int kLanes = TB_LANES;
constexpr int kMaxLine = 4096;

// line width as every unit samples it
int clamp_width(int width) { return std::min(std::max(width, 1), kMaxLine); }
constexpr int kHalf = kLanes / 2;
constexpr int kWords = kLanes * 16 / 32;
constexpr int kSegments = 128;
constexpr int kTables = 4;
constexpr int kGammaLatency = 6;
constexpr int kChromaLatency = 3;
constexpr int kPackLatency = 2;
constexpr int kWriteWaitLimit = 2;

enum Op { kNop = 0, kGamma = 1, kDown = 2, kUp = 3, kPackLo = 4, kPackHi = 5, kUnpackY = 6, kUnpackC = 7 };

using Vec = std::vector<int32_t>;

struct Instr {
  int op = kNop;
  int vd = 0;
  int va = 0;
  int vb = 0;
  int table = 0;
  bool line_start = false;
  int component = 0;

  uint32_t encode() const {
    return (uint32_t(op) << 27) | (uint32_t(vd) << 22) | (uint32_t(va) << 17) | (uint32_t(vb) << 12) |
           (uint32_t(table) << 10) | (uint32_t(line_start) << 9) | (uint32_t(component) << 8);
  }
};

struct Inputs {
  bool stall = false;
  Instr instr;
  bool frame_start = false;
  bool host_write = false;
  uint32_t host_address = 0;
  uint32_t host_data = 0;
  bool arm_write = false;
  bool arm_value = false;
};

struct Table {
  uint16_t base[kSegments] = {};
  int16_t slope[kSegments] = {};
  uint16_t zero = 0;
};

struct Expect {
  uint64_t due;
  int vd;
  Vec data;
  int tag;
};

int64_t floor_shift(int64_t value, int shift) {
  if (shift == 0) return value;
  int64_t divisor = int64_t(1) << shift;
  int64_t quotient = value / divisor;
  if ((value % divisor) != 0 && value < 0) quotient -= 1;
  return quotient;
}

int64_t round_shift_saturate(int64_t total, int shift) {
  if (shift > 0) total += int64_t(1) << (shift - 1);
  int64_t value = floor_shift(total, shift);
  return std::min<int64_t>(std::max<int64_t>(value, -32768), 32767);
}

// gamma written from the segment rule: index from the leading one and the three bits below it,
// fraction from the bits below those, interpolation over the segment width
uint16_t gamma_reference(const Table& table, uint16_t x) {
  if (x == 0) return table.zero;
  int position = 0;
  for (int bit = 0; bit < 16; bit++)
    if (x & (1u << bit)) position = bit;
  int below = position >= 3 ? (x >> (position - 3)) & 7 : (x << (3 - position)) & 7;
  int fraction_bits = std::max(position - 3, 0);
  int fraction = x & ((1 << fraction_bits) - 1);
  int segment = 8 * position + below;
  int64_t term = 0;
  if (fraction_bits > 0) {
    term = floor_shift(int64_t(table.slope[segment]) * fraction + (int64_t(1) << (fraction_bits - 1)),
                       fraction_bits);
  }
  int64_t total = int64_t(table.base[segment]) + term;
  return uint16_t(std::min<int64_t>(std::max<int64_t>(total, 0), 65535));
}

int16_t lane_signed(int32_t value) { return int16_t(uint16_t(value)); }

struct DownCoefficients {
  int c0, c1, c2, c3, shift;
  uint32_t encode() const {
    return (uint32_t(c0) & 0xff) | ((uint32_t(c1) & 0x7f) << 8) | ((uint32_t(c2) & 0x7f) << 15) |
           ((uint32_t(c3) & 0x7f) << 22) | (uint32_t(shift) << 29);
  }
};

struct UpCoefficients {
  int u0, u1, shift;
  uint32_t encode() const { return (uint32_t(u0) & 0xff) | ((uint32_t(u1) & 0xff) << 8) | (uint32_t(shift) << 16); }
};

// a line as received since its line start, read with edge replication
struct LineHistory {
  int width = 1;
  std::vector<Vec> words;

  int64_t pixel(int64_t position, int lane_stride, int lane_offset) const {
    int64_t last = width - 1;
    position = std::min(std::max<int64_t>(position, 0), last);
    int64_t flat = position * lane_stride + lane_offset;
    return lane_signed(words[flat / kLanes][flat % kLanes]);
  }
};

class Bench {
 public:
  Bench(int seed) : random_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vfbd_pixel>(context_.get());
    for (auto& vector : vrf_) vector.assign(kLanes, 0);
    for (auto& reg : vrf_)
      for (auto& lane : reg) lane = int32_t(random_() & 0xffff);
  }

  ~Bench() {
    top_->final();
    fbd::write_coverage(top_->contextp());
  }

  int passed = 0;
  int failed = 0;

  void result(const char* name, int errors_before) {
    bool ok = errors_ == errors_before;
    if (ok)
      passed++;
    else
      failed++;
    std::printf("%s %s\n", ok ? "PASS" : "FAIL", name);
  }

  int errors() const { return errors_; }

  void error(const std::string& text) {
    errors_++;
    if (errors_ <= 30) std::printf("  error at cycle %llu: %s\n", (unsigned long long)cycle_, text.c_str());
  }

  // resets
  void system_reset() {
    top_->rst_n = 0;
    top_->system_rst_n = 0;
    top_->test_mode = 0;
    idle_inputs();
    top_->clk = 0;
    top_->eval();
    for (int i = 0; i < 3; i++) tick_raw();
    top_->rst_n = 1;
    top_->system_rst_n = 1;
    top_->eval();
    expected_.clear();
    active_ = 0;
    armed_ = false;
    busy_ = false;
    first_cycle_after_system_reset_ = true;
    down_valid_ = false;
    up_valid_[0] = up_valid_[1] = false;
  }

  void core_reset() {
    top_->rst_n = 0;
    top_->eval();
    tick_raw();
    top_->rst_n = 1;
    top_->eval();
    expected_.clear();
    busy_ = false;
    down_valid_ = false;
    up_valid_[0] = up_valid_[1] = false;
  }

  void set_chroma(const DownCoefficients& down, const UpCoefficients& up) {
    down_ = down;
    up_ = up;
  }

  void set_line_width(int width) { line_width_ = width; }

  // one clock cycle
  void step(Inputs in) {
    top_->scalar_core_stall = in.stall;
    bool issue = in.instr.op != kNop && !in.stall;
    top_->scalar_pixel_issue_e = issue;
    top_->scalar_pixel_instr_e = in.instr.encode();
    top_->scalar_pixel_pop_frame_start_e = in.frame_start && !in.stall;
    top_->host_pixel_gamma_write = in.host_write;
    top_->host_pixel_gamma_address = in.host_address;
    top_->host_pixel_gamma_wdata = in.host_data;
    top_->host_pixel_gamma_zero_wdata = in.host_data & 0xffff;
    top_->host_pixel_gamma_arm_write = in.arm_write;
    top_->host_pixel_gamma_arm = in.arm_value;
    top_->host_pixel_chroma_down = down_.encode();
    top_->host_pixel_chroma_up = up_.encode();
    top_->host_pixel_line_width = line_width_;
    drive_vector(top_->vector_pixel_rdata_a, vrf_[in.instr.va]);
    drive_vector(top_->vector_pixel_rdata_b, vrf_[in.instr.vb]);
    top_->eval();

    if (top_->pixel_vector_raddr_a != uint32_t(in.instr.va) || top_->pixel_vector_raddr_b != uint32_t(in.instr.vb))
      error("read addresses do not follow the instruction");

    bool rtl_write = top_->pixel_vector_write;
    int rtl_vd = top_->pixel_vector_waddr;
    Vec rtl_data = read_vector(top_->pixel_vector_wdata);
    bool ready = top_->pixel_host_gamma_ready;
    if (bool(top_->pixel_scalar_busy) != busy_) error("busy differs from the issue rule");
    if (first_cycle_after_system_reset_ && ready) error("shadow write accepted in the first cycle after reset");
    first_cycle_after_system_reset_ = false;

    // writes due in this issue cycle
    std::vector<Expect> due;
    if (!in.stall) {
      for (auto it = expected_.begin(); it != expected_.end();) {
        if (it->due == issue_count_) {
          due.push_back(*it);
          it = expected_.erase(it);
        } else {
          ++it;
        }
      }
    }
    if (due.size() > 1) error("testbench scheduled two results into one cycle");
    if (in.stall && rtl_write) error("port P written in a stalled cycle");
    if (!due.empty()) {
      const Expect& want = due.front();
      if (!rtl_write) {
        error("missing port P write for v" + std::to_string(want.vd));
      } else if (rtl_vd != want.vd) {
        error("port P writes v" + std::to_string(rtl_vd) + ", expected v" + std::to_string(want.vd));
      } else {
        for (int lane = 0; lane < kLanes; lane++) {
          if (uint16_t(rtl_data[lane]) != uint16_t(want.data[lane])) {
            char text[160];
            std::snprintf(text, sizeof text, "v%d lane %d is %04x, expected %04x (tag %d)", want.vd, lane,
                          unsigned(uint16_t(rtl_data[lane])), unsigned(uint16_t(want.data[lane])), want.tag);
            error(text);
            break;
          }
        }
      }
      if (want.tag >= 0) captured_.push_back({want.tag, rtl_data});
    } else if (rtl_write && !in.stall) {
      error("unexpected port P write to v" + std::to_string(rtl_vd));
    }

    // issue: reads happen before this cycle's writes
    if (issue) {
      if (busy_) error("testbench issued a pixel instruction in the busy cycle");
      Expect expect = evaluate(in.instr);
      expect.tag = next_tag_;
      expected_.push_back(expect);
    }

    // shadow write
    if (in.host_write) {
      if (ready) {
        host_wait_ = 0;
        apply_host_write(in.host_address, in.host_data);
        host_writes_accepted_++;
      } else {
        host_wait_++;
        max_host_wait_ = std::max(max_host_wait_, host_wait_);
        if (host_wait_ > kWriteWaitLimit) error("shadow write waits longer than two cycles");
      }
    }

    // swap and arm
    bool swap = in.frame_start && !in.stall && armed_;
    if (swap) {
      active_ ^= 1;
      swaps_++;
    }
    if (in.arm_write)
      armed_ = in.arm_value;
    else if (swap)
      armed_ = false;

    // end of cycle
    for (const Expect& write : due) vrf_[write.vd] = write.data;
    if (!in.stall) {
      busy_ = issue && in.instr.op == kGamma;
      issue_count_++;
    }
    tick_raw();

    if (bool(top_->pixel_host_gamma_bank) != bool(active_)) error("active bank differs from the swap rule");
    if (bool(top_->pixel_host_gamma_armed) != armed_) error("arm bit differs");
    if (bool(top_->pixel_host_gamma_swap) != swap) error("swap pulse differs");
  }

  void idle(int cycles, bool stall = false) {
    Inputs in;
    in.stall = stall;
    for (int i = 0; i < cycles; i++) step(in);
  }

  void drain() {
    int guard = 0;
    while (!expected_.empty() && guard++ < 100) idle(1);
    if (!expected_.empty()) error("results never written");
  }

  // host writes one word, waiting on ready
  void host_write(uint32_t address, uint32_t data) {
    Inputs in;
    in.host_write = true;
    in.host_address = address;
    in.host_data = data;
    uint64_t accepted = host_writes_accepted_;
    int guard = 0;
    while (host_writes_accepted_ == accepted && guard++ < 10) step(in);
    if (host_writes_accepted_ == accepted) error("shadow write never accepted");
  }

  void load_table(int table_index, const Table& table) {
    for (int segment = 0; segment < kSegments; segment++)
      host_write(uint32_t(table_index * kSegments + segment), row_word(table, segment));
    host_write(0x200u | uint32_t(table_index), table.zero);
  }

  static uint32_t row_word(const Table& table, int segment) {
    return uint32_t(table.base[segment]) | (uint32_t(uint16_t(table.slope[segment])) << 16);
  }

  void swap_now() {
    Inputs in;
    in.arm_write = true;
    in.arm_value = true;
    step(in);
    Inputs pop;
    pop.frame_start = true;
    step(pop);
  }

  int active() const { return active_; }
  bool armed() const { return armed_; }
  bool busy() const { return busy_; }
  int max_host_wait() const { return max_host_wait_; }
  bool host_waiting() const { return host_wait_ > 0; }
  void clear_max_host_wait() { max_host_wait_ = 0; }
  int swaps() const { return swaps_; }
  Vec& vrf(int index) { return vrf_[index]; }
  void set_tag(int tag) { next_tag_ = tag; }
  std::vector<std::pair<int, Vec>>& captured() { return captured_; }
  std::mt19937& random() { return random_; }
  const Table& table(int bank, int index) const { return banks_[bank][index]; }
  bool down_valid() const { return down_valid_; }
  bool up_valid(int component) const { return up_valid_[component]; }

  // the issue cycle at which a new instruction of this kind would write
  bool write_slot_free(int op) const {
    uint64_t due = issue_count_ + latency(op) - 1;
    for (const Expect& write : expected_)
      if (write.due == due) return false;
    return true;
  }

  static int latency(int op) {
    if (op == kGamma) return kGammaLatency;
    if (op == kDown || op == kUp) return kChromaLatency;
    return kPackLatency;
  }

 private:
  void idle_inputs() {
    top_->scalar_core_stall = 0;
    top_->scalar_pixel_issue_e = 0;
    top_->scalar_pixel_instr_e = 0;
    top_->scalar_pixel_pop_frame_start_e = 0;
    top_->host_pixel_gamma_write = 0;
    top_->host_pixel_gamma_arm_write = 0;
  }

  void tick_raw() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    cycle_++;
  }

  template <typename Wide>
  void drive_vector(Wide& port, const Vec& value) {
    for (int word = 0; word < kWords; word++)
      port[word] = (uint32_t(uint16_t(value[2 * word + 1])) << 16) | uint16_t(value[2 * word]);
  }

  template <typename Wide>
  Vec read_vector(const Wide& port) {
    Vec value(kLanes);
    for (int lane = 0; lane < kLanes; lane++) value[lane] = int32_t((port[lane / 2] >> (16 * (lane % 2))) & 0xffff);
    return value;
  }

  void apply_host_write(uint32_t address, uint32_t data) {
    int shadow = active_ ^ 1;
    if (address & 0x200u) {
      banks_[shadow][address & 3].zero = uint16_t(data);
    } else {
      Table& table = banks_[shadow][(address >> 7) & 3];
      table.base[address & 127] = uint16_t(data);
      table.slope[address & 127] = int16_t(uint16_t(data >> 16));
    }
  }

  Expect evaluate(const Instr& instr) {
    Expect expect;
    expect.due = issue_count_ + latency(instr.op) - 1;
    expect.vd = instr.vd;
    expect.data.assign(kLanes, 0);
    const Vec& a = vrf_[instr.va];
    const Vec& b = vrf_[instr.vb];
    switch (instr.op) {
      case kGamma:
        for (int lane = 0; lane < kLanes; lane++)
          expect.data[lane] = gamma_reference(banks_[active_][instr.table], uint16_t(a[lane]));
        break;
      case kPackLo:
      case kPackHi: {
        int first = instr.op == kPackLo ? 0 : kHalf;
        for (int pixel = 0; pixel < kHalf; pixel++) {
          expect.data[2 * pixel] = a[first + pixel];
          expect.data[2 * pixel + 1] = b[first + pixel];
        }
        break;
      }
      case kUnpackY:
      case kUnpackC: {
        int offset = instr.op == kUnpackY ? 0 : 1;
        for (int pixel = 0; pixel < kHalf; pixel++) {
          expect.data[pixel] = a[2 * pixel + offset];
          expect.data[kHalf + pixel] = b[2 * pixel + offset];
        }
        break;
      }
      case kDown:
        expect.data = evaluate_down(instr, a, b);
        break;
      case kUp:
        expect.data = evaluate_up(instr, a);
        break;
      default:
        break;
    }
    return expect;
  }

  // output word k - 1 of the extended line after receiving word k
  Vec evaluate_down(const Instr& instr, const Vec& blue, const Vec& red) {
    if (instr.line_start) {
      down_lines_[0] = LineHistory();
      down_lines_[1] = LineHistory();
      down_lines_[0].width = down_lines_[1].width = clamp_width(line_width_);
      down_valid_ = true;
    }
    if (!down_valid_) error("down issued before any line start");
    down_lines_[0].words.push_back(blue);
    down_lines_[1].words.push_back(red);
    int64_t word = int64_t(down_lines_[0].words.size()) - 2;
    int taps[4] = {down_.c0, down_.c1, down_.c2, down_.c3};
    Vec out(kLanes);
    for (int pixel = 0; pixel < kHalf; pixel++) {
      int64_t centre = word * kLanes + 2 * pixel;
      for (int component = 0; component < 2; component++) {
        const LineHistory& line = down_lines_[component];
        int64_t total = int64_t(taps[0]) * line.pixel(centre, 1, 0);
        for (int tap = 1; tap <= 3; tap++)
          total += int64_t(taps[tap]) * (line.pixel(centre - tap, 1, 0) + line.pixel(centre + tap, 1, 0));
        out[2 * pixel + component] = int32_t(round_shift_saturate(total, down_.shift));
      }
    }
    return out;
  }

  Vec evaluate_up(const Instr& instr, const Vec& interleaved) {
    int component = instr.component;
    LineHistory& line = up_lines_[component];
    if (instr.line_start) {
      line = LineHistory();
      line.width = clamp_width(line_width_);
      up_valid_[component] = true;
    }
    if (!up_valid_[component]) error("up issued before any line start");
    line.words.push_back(interleaved);
    int64_t word = int64_t(line.words.size()) - 2;
    int64_t samples = (line.width + 1) / 2;
    auto sample = [&](int64_t index) {
      index = std::min(std::max<int64_t>(index, 0), samples - 1);
      int64_t flat = 2 * index + component;
      return int64_t(lane_signed(line.words[flat / kLanes][flat % kLanes]));
    };
    Vec out(kLanes);
    for (int lane = 0; lane < kLanes; lane++) {
      int64_t position = word * kLanes + lane;
      if (lane % 2 == 0) {
        out[lane] = int32_t(sample(floor_shift(position, 1)));
      } else {
        int64_t left = floor_shift(position - 1, 1);
        int64_t total = int64_t(up_.u0) * (sample(left) + sample(left + 1)) +
                        int64_t(up_.u1) * (sample(left - 1) + sample(left + 2));
        out[lane] = int32_t(round_shift_saturate(total, up_.shift));
      }
    }
    return out;
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vfbd_pixel> top_;
  std::mt19937 random_;
  uint64_t cycle_ = 0;
  uint64_t issue_count_ = 0;
  int errors_ = 0;
  std::vector<Vec> vrf_ = std::vector<Vec>(32);
  std::deque<Expect> expected_;
  Table banks_[2][kTables];
  int active_ = 0;
  bool armed_ = false;
  bool busy_ = false;
  bool first_cycle_after_system_reset_ = false;
  int host_wait_ = 0;
  int max_host_wait_ = 0;
  uint64_t host_writes_accepted_ = 0;
  int swaps_ = 0;
  int next_tag_ = -1;
  std::vector<std::pair<int, Vec>> captured_;
  DownCoefficients down_ = {68, 44, 0, -14, 7};
  UpCoefficients up_ = {9, -1, 4};
  int line_width_ = 100;
  LineHistory down_lines_[2];
  LineHistory up_lines_[2];
  bool down_valid_ = false;
  bool up_valid_[2] = {false, false};
};

// reference tables written by the table builder
bool read_tables(const std::string& path, Table tables[kTables]) {
  std::ifstream file(path);
  if (!file) return false;
  for (int index = 0; index < kTables; index++) {
    std::string word, name;
    int number = 0;
    if (!(file >> word >> number >> name >> word >> tables[index].zero) || number != index) return false;
    for (int segment = 0; segment < kSegments; segment++) {
      int check = 0, base = 0, slope = 0;
      if (!(file >> check >> base >> slope) || check != segment) return false;
      tables[index].base[segment] = uint16_t(base);
      tables[index].slope[segment] = int16_t(slope);
    }
  }
  return true;
}

bool read_expected(const std::string& path, std::vector<std::vector<int>>& expected) {
  std::ifstream file(path);
  if (!file) return false;
  expected.assign(kTables, std::vector<int>(4096));
  for (int index = 0; index < kTables; index++) {
    std::string word;
    int number = 0;
    if (!(file >> word >> number) || number != index) return false;
    for (int code = 0; code < 4096; code++)
      if (!(file >> expected[index][code])) return false;
  }
  return true;
}

Table random_table(std::mt19937& random) {
  Table table;
  for (int segment = 0; segment < kSegments; segment++) {
    table.base[segment] = uint16_t(random());
    table.slope[segment] = int16_t(uint16_t(random()));
  }
  table.zero = uint16_t(random());
  return table;
}

// issue one instruction, with stalls in front of it when asked
void issue(Bench& bench, const Instr& instr, bool frame_start = false) {
  Inputs in;
  in.instr = instr;
  in.frame_start = frame_start;
  bench.step(in);
}

void gamma_vector(Bench& bench, int vd, int table, const std::vector<uint16_t>& values) {
  Vec& source = bench.vrf(1);
  for (int lane = 0; lane < kLanes; lane++) source[lane] = values[lane % values.size()];
  Instr gamma{kGamma, vd, 1, 0, table, false, 0};
  issue(bench, gamma);
  bench.idle(1);
}

std::vector<uint16_t> edge_inputs() {
  std::vector<uint16_t> values = {0, 1, 2, 3, 0xffff, 0xfffe, 0x8000, 0x7fff};
  for (int position = 0; position < 16; position++) {
    for (int leading = 0; leading < 8; leading++) {
      uint32_t start = position >= 3 ? uint32_t(8 + leading) << (position - 3) : uint32_t(8 + leading) >> (3 - position);
      uint32_t span = position >= 3 ? 1u << (position - 3) : 1;
      for (int64_t value : {int64_t(start) - 1, int64_t(start), int64_t(start) + 1, int64_t(start + span) - 1}) {
        if (value >= 0 && value <= 0xffff) values.push_back(uint16_t(value));
      }
    }
  }
  return values;
}

// gamma at every segment edge, zero and full scale, all tables, and every 12-bit code of the
// reference tables against the NumPy evaluation
void test_gamma_tables(Bench& bench, Table reference[kTables], const std::vector<std::vector<int>>& numpy) {
  int before = bench.errors();
  std::vector<uint16_t> edges = edge_inputs();
  for (int table = 0; table < kTables; table++) {
    for (size_t start = 0; start < edges.size(); start += kLanes) {
      std::vector<uint16_t> chunk;
      for (int lane = 0; lane < kLanes; lane++) chunk.push_back(edges[(start + lane) % edges.size()]);
      gamma_vector(bench, 2 + table, table, chunk);
    }
  }
  bench.drain();
  bench.result("gamma_segment_edges", before);

  before = bench.errors();
  for (int table = 0; table < kTables; table++) {
    for (int code = 0; code < 4096; code += kLanes) {
      std::vector<uint16_t> chunk;
      for (int lane = 0; lane < kLanes; lane++) chunk.push_back(uint16_t((code + lane) << 4));
      gamma_vector(bench, 10, table, chunk);
      bench.drain();
      const Vec& result = bench.vrf(10);
      for (int lane = 0; lane < kLanes; lane++) {
        int code_lane = code + lane;
        if (gamma_reference(reference[table], uint16_t(code_lane << 4)) != numpy[table][code_lane]) {
          bench.error("C++ and NumPy gamma references disagree at code " + std::to_string(code_lane));
        }
        if (uint16_t(result[lane]) != numpy[table][code_lane]) {
          bench.error("gamma of table " + std::to_string(table) + " code " + std::to_string(code_lane) +
                      " differs from NumPy");
          break;
        }
      }
    }
  }
  bench.result("gamma_every_12bit_code", before);
}

// case 6: a gamma issued just before the pop that swaps, then a long stall while the host
// rewrites the rows the gamma still reads
void test_swap_in_flight(Bench& bench) {
  int before = bench.errors();
  std::mt19937& random = bench.random();
  for (int round = 0; round < 12; round++) {
    int old_bank = bench.active();
    std::vector<uint16_t> values;
    for (int lane = 0; lane < kLanes; lane++) values.push_back(uint16_t(random()));
    Vec& source = bench.vrf(3);
    for (int lane = 0; lane < kLanes; lane++) source[lane] = values[lane];

    Inputs arm;
    arm.arm_write = true;
    arm.arm_value = true;
    bench.step(arm);

    Instr gamma{kGamma, 20 + round % 4, 3, 0, round % kTables, false, 0};
    bool same_bundle = round % 3 == 2;
    if (same_bundle) {
      issue(bench, gamma, true);
    } else {
      issue(bench, gamma);
      Inputs pop;
      pop.frame_start = true;
      bench.step(pop);
    }
    if (bench.active() == old_bank) bench.error("swap did not happen");

    // stall with shadow writes to the rows of the old bank that the gamma reads
    int stall_cycles = 4 + int(random() % 20);
    int written = 0;
    Inputs in;
    for (int cycle = 0; cycle < stall_cycles; cycle++) {
      in.stall = true;
      in.host_write = true;
      if (bench.host_waiting()) {
        bench.step(in);
        continue;
      }
      uint16_t x = values[written % kLanes];
      int position = 0;
      for (int bit = 0; bit < 16; bit++)
        if (x & (1u << bit)) position = bit;
      int segment = 8 * position + ((uint32_t(x) << (15 - position)) >> 12 & 7);
      in.host_address = uint32_t((round % kTables) * kSegments + segment);
      in.host_data = random();
      if (x == 0) in.host_address = 0x200u | uint32_t(round % kTables);
      bench.step(in);
      written++;
    }
    bench.drain();
  }
  bench.result("gamma_swap_in_flight_with_stall", before);
}

// arm writes in the cycle of a frame-start pop: the swap reads the arm bit from before the
// cycle, and the write sets it for the frames after
void test_arm_meets_swap(Bench& bench) {
  int before = bench.errors();
  Inputs arm;
  arm.arm_write = true;
  arm.arm_value = true;
  Inputs pop;
  pop.frame_start = true;
  Inputs both = pop;
  both.arm_write = true;
  both.arm_value = true;
  Inputs cancel = pop;
  cancel.arm_write = true;
  cancel.arm_value = false;

  int bank = bench.active();
  bench.step(arm);
  bench.step(both);
  if (bench.active() == bank || !bench.armed()) bench.error("armed swap with a new arm lost the arm");
  bench.step(pop);
  if (bench.active() != bank) bench.error("re-armed swap missing");
  bench.step(both);
  if (bench.active() != bank || !bench.armed()) bench.error("arm written with the pop swapped at once");
  bench.step(cancel);
  if (bench.active() == bank || bench.armed()) bench.error("swap with a cancelling write");
  bench.step(pop);
  bench.step(arm);
  bench.step(pop);
  if (bench.active() != bank) bench.error("bank not restored");
  bench.result("gamma_arm_meets_swap", before);
}

// shadow writes during back-to-back gammas, with swaps now and then
void test_writes_during_gammas(Bench& bench) {
  int before = bench.errors();
  std::mt19937& random = bench.random();
  bench.clear_max_host_wait();
  for (int lane = 0; lane < kLanes; lane++) bench.vrf(4)[lane] = int32_t(random() & 0xffff);
  Inputs in;
  in.host_write = true;
  in.host_address = random() % 512;
  in.host_data = random();
  int swaps = 0;
  bool pop_pending = false;
  for (int cycle = 0; cycle < 600; cycle++) {
    in.instr = Instr();
    in.frame_start = false;
    in.arm_write = false;
    in.stall = (random() % 8) == 0;
    pop_pending = pop_pending || cycle % 97 == 40;
    if (!in.stall && pop_pending) {
      in.frame_start = true;
      pop_pending = false;
    }
    if (!bench.busy() && !in.stall)
      in.instr = Instr{kGamma, 5 + int(random() % 4), 4, 0, int(random() % kTables), false, 0};
    if (cycle % 97 == 20) {
      in.arm_write = true;
      in.arm_value = true;
    }
    bool was_armed = bench.armed();
    int bank_before = bench.active();
    bench.step(in);
    if (in.frame_start && !in.stall && was_armed && bench.active() != bank_before) swaps++;
    // a new word once the previous one went in
    if (!bench.host_waiting()) {
      in.host_address = random() % 520;
      if (in.host_address >= 512) in.host_address = 0x200u | (in.host_address & 3);
      in.host_data = random();
    }
  }
  bench.drain();
  std::printf("  shadow writes: longest wait %d cycles over %d swaps\n", bench.max_host_wait(), swaps);
  if (swaps == 0) bench.error("no swap happened during the write test");
  bench.result("gamma_shadow_writes_back_to_back", before);
}

struct ChromaCase {
  std::string kind;
  int width = 0;
  std::vector<int> parameters;
  std::vector<std::vector<int>> rows;
};

bool read_chroma_cases(const std::string& path, std::vector<ChromaCase>& cases) {
  std::ifstream file(path);
  if (!file) return false;
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty()) continue;
    std::istringstream header(line);
    ChromaCase item;
    header >> item.kind >> item.width;
    int value;
    while (header >> value) item.parameters.push_back(value);
    for (int row = 0; row < 4; row++) {
      if (!std::getline(file, line)) return false;
      std::istringstream numbers(line);
      std::vector<int> values;
      while (numbers >> value) values.push_back(value);
      item.rows.push_back(values);
    }
    cases.push_back(item);
  }
  return !cases.empty();
}

// random stalls between the instructions of a line
void issue_with_stalls(Bench& bench, const Instr& instr, int stall_percent) {
  std::mt19937& random = bench.random();
  while (int(random() % 100) < stall_percent) bench.idle(1, true);
  while (!bench.write_slot_free(instr.op)) bench.idle(1);
  issue(bench, instr);
}

void test_chroma_scipy(Bench& bench, const std::vector<ChromaCase>& cases) {
  int before = bench.errors();
  std::mt19937& random = bench.random();
  int tag = 1000;
  std::vector<std::pair<const ChromaCase*, int>> runs;
  for (const ChromaCase& item : cases) {
    runs.push_back({&item, item.width});
    // a register value above MAX_LINE acts as MAX_LINE
    if (item.width == kMaxLine) runs.push_back({&item, 16383});
  }
  for (auto& [item_pointer, register_width] : runs) {
    const ChromaCase& item = *item_pointer;
    bench.set_line_width(register_width);
    int words = (item.width + kLanes - 1) / kLanes;
    bench.captured().clear();
    if (item.kind == "down") {
      const auto& p = item.parameters;
      bench.set_chroma({p[0], p[1], p[2], p[3], p[4]}, {9, -1, 4});
      for (int word = 0; word <= words; word++) {
        for (int lane = 0; lane < kLanes; lane++) {
          int position = word * kLanes + lane;
          bool inside = position < item.width;
          bench.vrf(6)[lane] = inside ? item.rows[0][position] & 0xffff : int32_t(random() & 0xffff);
          bench.vrf(7)[lane] = inside ? item.rows[1][position] & 0xffff : int32_t(random() & 0xffff);
        }
        bench.set_tag(tag + word);
        issue_with_stalls(bench, Instr{kDown, 8 + word % 4, 6, 7, 0, word == 0, 0}, 20);
      }
      bench.set_tag(-1);
      bench.drain();
      for (auto& [captured_tag, data] : bench.captured()) {
        int word = captured_tag - tag - 1;
        if (word < 0) continue;
        for (int pixel = 0; pixel < kHalf; pixel++) {
          int position = word * kLanes + 2 * pixel;
          if (position >= item.width) continue;
          for (int component = 0; component < 2; component++) {
            int want = item.rows[2 + component][position / 2];
            if (lane_signed(data[2 * pixel + component]) != want) {
              bench.error("down width " + std::to_string(item.width) + " pixel " + std::to_string(position) +
                          " differs from SciPy");
            }
          }
        }
      }
    } else {
      const auto& p = item.parameters;
      bench.set_chroma({68, 44, 0, -14, 7}, {p[0], p[1], p[2]});
      for (int component = 0; component < 2; component++) {
        bench.captured().clear();
        for (int word = 0; word <= words; word++) {
          for (int pixel = 0; pixel < kHalf; pixel++) {
            int sample = word * kHalf + pixel;
            bool inside = 2 * sample < item.width;
            bench.vrf(12)[2 * pixel] = inside ? item.rows[0][sample] & 0xffff : int32_t(random() & 0xffff);
            bench.vrf(12)[2 * pixel + 1] = inside ? item.rows[1][sample] & 0xffff : int32_t(random() & 0xffff);
          }
          bench.set_tag(tag + word);
          issue_with_stalls(bench, Instr{kUp, 13 + word % 3, 12, 0, 0, word == 0, component}, 20);
        }
        bench.set_tag(-1);
        bench.drain();
        for (auto& [captured_tag, data] : bench.captured()) {
          int word = captured_tag - tag - 1;
          if (word < 0) continue;
          for (int lane = 0; lane < kLanes; lane++) {
            int position = word * kLanes + lane;
            if (position >= item.width) continue;
            if (lane_signed(data[lane]) != item.rows[2 + component][position]) {
              bench.error("up width " + std::to_string(item.width) + " component " + std::to_string(component) +
                          " pixel " + std::to_string(position) + " differs from SciPy");
            }
          }
        }
      }
    }
    tag += 1000;
  }
  bench.result("chroma_against_scipy", before);
}

void test_pack_round_trip(Bench& bench) {
  int before = bench.errors();
  std::mt19937& random = bench.random();
  for (int round = 0; round < 20; round++) {
    for (int lane = 0; lane < kLanes; lane++) {
      bench.vrf(16)[lane] = int32_t(random() & 0xffff);
      bench.vrf(17)[lane] = int32_t(random() & 0xffff);
    }
    Vec luma = bench.vrf(16);
    Vec chroma = bench.vrf(17);
    issue(bench, Instr{kPackLo, 18, 16, 17, 0, false, 0});
    issue(bench, Instr{kPackHi, 19, 16, 17, 0, false, 0});
    if (round % 2) bench.idle(1 + int(random() % 3), true);
    bench.idle(1);
    issue(bench, Instr{kUnpackY, 24, 18, 19, 0, false, 0});
    issue(bench, Instr{kUnpackC, 25, 18, 19, 0, false, 0});
    bench.drain();
    if (bench.vrf(24) != luma) bench.error("unpacky does not return the Y vector");
    if (bench.vrf(25) != chroma) bench.error("unpackc does not return the CbCr vector");
    // Y0 Cb0 Y1 Cr0 order in the packed low half
    const Vec& packed = bench.vrf(18);
    if (packed[0] != luma[0] || packed[1] != chroma[0] || packed[2] != luma[1] || packed[3] != chroma[1])
      bench.error("packlo order is not Y0 Cb0 Y1 Cr0");
  }
  bench.result("pack_unpack_round_trip", before);
}

// every instruction kind with random stalls, shadow writes and swaps
void test_random(Bench& bench, int cycles, const char* name) {
  int before = bench.errors();
  std::mt19937& random = bench.random();
  bench.set_line_width(37 + int(random() % 200));
  bench.set_chroma({int(random() % 256) - 128, int(random() % 128) - 64, int(random() % 128) - 64,
                    int(random() % 128) - 64, int(random() % 8)},
                   {int(random() % 256) - 128, int(random() % 256) - 128, int(random() % 16)});
  Inputs held;
  for (int cycle = 0; cycle < cycles; cycle++) {
    Inputs in;
    in.stall = (random() % 6) == 0;
    if (random() % 3 == 0) {
      in.host_write = true;
      in.host_address = random() % 512;
      in.host_data = random();
    }
    if (random() % 150 == 0) {
      in.arm_write = true;
      in.arm_value = random() % 4 != 0;
    }
    if (!in.stall && random() % 40 == 0) in.frame_start = true;
    if (!in.stall && !bench.busy() && random() % 4 != 0) {
      Instr instr;
      instr.op = 1 + int(random() % 7);
      instr.vd = int(random() % 32);
      instr.va = int(random() % 32);
      instr.vb = int(random() % 32);
      instr.table = int(random() % kTables);
      instr.component = int(random() % 2);
      instr.line_start = random() % 12 == 0;
      if (instr.op == kDown && !bench.down_valid()) instr.line_start = true;
      if (instr.op == kUp && !bench.up_valid(instr.component)) instr.line_start = true;
      if (bench.write_slot_free(instr.op)) in.instr = instr;
    }
    if (bench.host_waiting()) {
      in.host_write = true;
      in.host_address = held.host_address;
      in.host_data = held.host_data;
    }
    held = in;
    bench.step(in);
  }
  bench.drain();
  bench.result(name, before);
}

// core reset in the middle of traffic, then an instruction in the first cycle after it
void test_core_reset(Bench& bench) {
  int before = bench.errors();
  std::mt19937& random = bench.random();
  for (int round = 0; round < 4; round++) {
    for (int cycle = 0; cycle < 7 + round; cycle++) {
      Inputs in;
      if (!bench.busy() && bench.write_slot_free(kGamma)) in.instr = Instr{kGamma, 9, 2, 0, round, false, 0};
      bench.step(in);
    }
    int bank = bench.active();
    bench.core_reset();
    if (bench.active() != bank) bench.error("core reset changed the active bank");
    issue(bench, Instr{kGamma, 9, 2, 0, int(random() % kTables), false, 0});
    bench.idle(1);
    issue_with_stalls(bench, Instr{kDown, 10, 2, 3, 0, true, 0}, 0);
    issue_with_stalls(bench, Instr{kPackLo, 11, 2, 3, 0, false, 0}, 0);
    bench.drain();
  }
  bench.result("core_reset_mid_traffic", before);
}

// system reset returns bank 0, and the shadow port opens in the second cycle
void test_system_reset(Bench& bench, Table reference[kTables]) {
  int before = bench.errors();
  bench.idle(2);
  bench.system_reset();
  if (bench.active() != 0) bench.error("bank after reset is not 0");
  bench.host_write(0, 0x00010002);
  bench.drain();
  bench.result("system_reset_first_write", before);
  // restore the reference tables in both banks
  for (int table = 0; table < kTables; table++) bench.load_table(table, reference[table]);
  bench.swap_now();
  for (int table = 0; table < kTables; table++) bench.load_table(table, reference[table]);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string tables_path, expected_path, chroma_path;
  for (int i = 1; i < argc; i++) {
    std::string argument = argv[i];
    if (argument.rfind("--tables=", 0) == 0) tables_path = argument.substr(9);
    if (argument.rfind("--expected=", 0) == 0) expected_path = argument.substr(11);
    if (argument.rfind("--chroma=", 0) == 0) chroma_path = argument.substr(9);
  }

  Table reference[kTables];
  std::vector<std::vector<int>> numpy;
  std::vector<ChromaCase> chroma_cases;
  Bench bench(1234 + kLanes);
  if (!read_tables(tables_path, reference) || !read_expected(expected_path, numpy) ||
      !read_chroma_cases(chroma_path, chroma_cases)) {
    std::printf("cannot read the reference files\n");
    std::printf("pixel LANES=%d: 0 passed, 1 failed\n", kLanes);
    return 1;
  }

  bench.system_reset();
  bench.idle(2);

  // reference tables into bank 1, swap, then into bank 0 as well
  int before = bench.errors();
  for (int table = 0; table < kTables; table++) bench.load_table(table, reference[table]);
  bench.swap_now();
  if (bench.active() != 1) bench.error("first swap did not select bank 1");
  for (int table = 0; table < kTables; table++) bench.load_table(table, reference[table]);
  bench.idle(2);
  bench.result("gamma_table_load_and_swap", before);

  test_gamma_tables(bench, reference, numpy);
  test_pack_round_trip(bench);
  test_chroma_scipy(bench, chroma_cases);

  // random tables in the shadow bank from here on
  for (int table = 0; table < kTables; table++) bench.load_table(table, random_table(bench.random()));
  test_arm_meets_swap(bench);
  test_swap_in_flight(bench);
  test_writes_during_gammas(bench);
  test_random(bench, 4000, "random_mixed_with_stalls");
  test_random(bench, 4000, "random_mixed_with_stalls_2");
  test_core_reset(bench);
  test_system_reset(bench, reference);
  test_gamma_tables(bench, reference, numpy);

  std::printf("pixel LANES=%d: %d passed, %d failed\n", kLanes, bench.passed, bench.failed);
  return bench.failed == 0 ? 0 : 1;
}
