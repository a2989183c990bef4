#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <sstream>

#include "fbd_traffic.h"
#include "line_pixel_program.h"
#include "top_tests.h"

namespace fbd {
namespace top {

namespace {

using line_pixel::join;
using line_pixel::run_python;
using line_pixel::write_raw;

constexpr uint32_t GAMMA_CTRL = 0x0c0;
constexpr uint32_t GAMMA_ZERO = 0x0c8;
constexpr uint32_t CHROMA_DOWN = 0x0e0;

// BT.709 rows from 12.3 gamma output to 10-bit studio-range Y'CbCr, 15 fractional bits
const int matrix[3][3] = {{186, 627, 63}, {-103, -345, 448}, {448, -407, -41}};
const int32_t matrix_bias[3] = {64 << 15, 512 << 15, 512 << 15};
const int matrix_shift = 15;

// codes 0 to 3 and 1020 to 1023 are reserved for timing references on a 10-bit link
const int code_low = 4;
const int code_high = 1019;

const int kernel5[5] = {-1, 4, 10, 4, -1};
const int kernel3[3] = {1, 2, 1};

// seven-tap co-sited low-pass, gain 128, no negative taps so the chroma stays inside the code range
const int chroma_taps[4] = {40, 30, 12, 2};
const int chroma_shift = 7;

const int gamma_table = 0;
const uint32_t ring_base = 0x4000;

// vector registers
const int v_red = 1;
const int v_red_gamma = 4;
const int v_luma = 7;
const int v_blue_diff = 8;
const int v_red_diff = 9;
const int v_chroma = 10;
const int v_filtered = 11;
const int v_delayed = 12;
const int v_packed_low = 13;
const int v_packed_high = 14;

// ring pointers
const int r_load = 9;
const int r_store = 10;

const int set_matrix = 0;
const int set_filter = 3;

// Each word runs over two 19-cycle iterations, so iteration j holds the first half of word j and the second
// half of word j - 1. The offsets count from the word's first pop. They keep vld (8) and vst (7) on the port
// back to back, keep the port-P writes of gamma, down and pack in different cycles, keep the vld return off
// the cycles of the pops' port-L writes, and leave the bundle after each gamma without a pixel instruction.
const int period = 19;
const int pop_at = 0;
const int gamma_at = 1;
const int load_at = 10;
const int matrix_at = 11;
const int advance_at = 16;
const int down_at = 18;
const int filter_at = 19;
const int store_at = 22;
const int pack_at = 29;
const int push_at = 31;

enum class Pass { First, Fill, Output, Flush };

struct Shape {
  int lanes;
  int rows;
  int taps;
  int words;
  int width;
  int delay;
  bool low_only;
};

struct Slots {
  uint64_t scalar = 0;
  uint64_t vector = 0;
  uint32_t pixel = 0;
  bool operator==(const Slots &other) const {
    return scalar == other.scalar && vector == other.vector && pixel == other.pixel;
  }
};

class Layout {
 public:
  explicit Layout(size_t size) : bundles_(size) {}

  void scalar(int at, uint64_t value) { place(at, &Slots::scalar, value); }
  void vector(int at, uint64_t value) { place(at, &Slots::vector, value); }
  void pixel(int at, uint32_t value) { place(at, &Slots::pixel, value); }
  const std::vector<Slots> &bundles() const { return bundles_; }

 private:
  template <typename Field, typename Value>
  void place(int at, Field Slots::*slot, Value value) {
    Field &target = bundles_.at(static_cast<size_t>(at)).*slot;
    if (target != 0) throw tb::TestAbort("two instructions scheduled in one slot at offset " + std::to_string(at));
    target = value;
  }

  std::vector<Slots> bundles_;
};

// one pass over a line without its wfl, the same length for every kind of pass
std::vector<Slots> pass_bundles(const Shape &shape, Pass pass) {
  const bool input = pass != Pass::Flush;
  const bool output = pass == Pass::Output || pass == Pass::Flush;
  const int n = shape.words;
  const int32_t step = 2 * shape.lanes;
  const int first_row = (shape.rows - 1) / 2 - shape.taps / 2;
  Layout layout(static_cast<size_t>(period * n + push_at + (shape.low_only ? 1 : 2)));

  for (int k = 0; k <= n; ++k) {
    const int base = period * k;
    if (input && k < n) {
      for (int component = 0; component < 3; ++component) {
        layout.scalar(base + pop_at + component, s_pop(v_red + component));
        layout.pixel(base + gamma_at + 2 * component,
                     p_raw(POP_GAMMA, v_red_gamma + component, v_red + component, 0, gamma_table));
        layout.vector(base + matrix_at + component, v_dotr(v_luma + component, v_red_gamma, v_red_gamma + 1,
                                                           v_red_gamma + 2, set_matrix + component, DOT_BASE_BIAS,
                                                           0, false, true));
      }
    }

    uint32_t mode = ADV_NORMAL;
    if (k == 0 && pass == Pass::First) mode = ADV_FIRST;
    if (k == 0 && pass == Pass::Flush) mode = ADV_FLUSH;
    layout.scalar(base + advance_at, s_adv(v_luma, mode));
    if (input) layout.pixel(base + down_at, p_raw(POP_DOWN, v_chroma, v_blue_diff, v_red_diff, 0, k == 0));
    if (k == 0) continue;

    if (input) layout.scalar(base + store_at, s_vst(v_chroma, r_store, step, AMODE_MODULO));
    if (!output) continue;

    layout.scalar(base + load_at, s_vld(v_delayed, r_load, step, AMODE_MODULO));
    for (int tap = 0; tap < shape.taps; ++tap) {
      bool last = tap == shape.taps - 1;
      layout.vector(base + filter_at + tap,
                    v_doth(v_filtered, set_filter + tap, shape.taps == 5, tap == 0 ? DOT_BASE_ZERO : DOT_BASE_ACC, 0,
                           true, last, first_row + tap, 0));
    }
    bool last_word = k == n;
    layout.pixel(base + pack_at, p_raw(POP_PACKLO, v_packed_low, v_filtered, v_delayed));
    layout.scalar(base + push_at, s_push(v_packed_low, last_word && shape.low_only));
    if (last_word && shape.low_only) continue;
    layout.pixel(base + pack_at + 1, p_raw(POP_PACKHI, v_packed_high, v_filtered, v_delayed));
    layout.scalar(base + push_at + 1, s_push(v_packed_high, last_word));
  }
  return layout.bundles();
}

struct Copy {
  Pass pass;
  uint32_t first;
  uint32_t last;
};

// The longest stretch that repeats every period is folded into a zero-overhead loop. Its instruction takes a
// free scalar slot three bundles ahead of the body.
void emit_folded(Program &program, const std::vector<Slots> &bundles) {
  const int size = static_cast<int>(bundles.size());
  int best_start = 0;
  int best_count = 0;
  for (int start = 3; start + 2 * period <= size; ++start) {
    if (bundles[static_cast<size_t>(start - 3)].scalar != 0) continue;
    int count = 1;
    while (start + period * (count + 1) <= size) {
      bool same = true;
      for (int offset = 0; offset < period && same; ++offset)
        same = bundles[static_cast<size_t>(start + period * count + offset)] ==
               bundles[static_cast<size_t>(start + offset)];
      if (!same) break;
      ++count;
    }
    if (count > best_count) {
      best_count = count;
      best_start = start;
    }
  }

  auto add = [&](int index) {
    const Slots &slots = bundles[static_cast<size_t>(index)];
    program.add(slots.scalar, slots.vector, slots.pixel);
  };
  if (best_count < 2) {
    for (int index = 0; index < size; ++index) add(index);
    return;
  }
  for (int index = 0; index < best_start; ++index) add(index);
  uint32_t body = program.here();
  for (int index = best_start; index < best_start + period; ++index) add(index);
  program.set_scalar(body - 3, s_loop(static_cast<uint32_t>(best_count), body + period - 1));
  for (int index = best_start + period * best_count; index < size; ++index) add(index);
}

Program refline_program(const Shape &shape, int lines, int frames, std::vector<Copy> &copies) {
  std::vector<std::pair<Pass, int>> groups = {{Pass::First, 1}};
  for (int pass = 1; pass < shape.delay; ++pass) groups.push_back({Pass::Fill, 1});
  groups.push_back({Pass::Output, lines - shape.delay});
  groups.push_back({Pass::Flush, shape.delay});

  Program program;
  uint32_t frame_loop = program.add();
  program.add(s_li(r_load, static_cast<int32_t>(ring_base)));
  program.add(s_li(r_store, static_cast<int32_t>(ring_base)));
  program.add(s_wff());

  bool previous_once = false;
  for (const auto &group : groups) {
    const Pass pass = group.first;
    const int count = group.second;
    uint32_t loop_at = 0;
    if (count > 1) {
      // a pass that runs once lends its tail to the loop instruction, so no bundle is added between lines
      uint32_t tail = program.here() - 3;
      if (previous_once && scalar_slot(program.bundles()[tail]) == 0) {
        loop_at = tail;
      } else {
        loop_at = program.add();
        program.nops(2);
      }
    }

    std::vector<Slots> bundles = pass_bundles(shape, pass);
    if (pass != Pass::Flush) bundles.insert(bundles.begin(), Slots{s_wfl(), 0, 0});
    Copy copy{pass, program.here(), 0};
    emit_folded(program, bundles);
    copy.last = program.here() - 1;
    copies.push_back(copy);
    if (count > 1) program.set_scalar(loop_at, s_loop(static_cast<uint32_t>(count), copy.last));
    previous_once = count == 1;
  }

  uint32_t frame_end = program.add();
  program.set_scalar(frame_loop, s_loop(static_cast<uint32_t>(frames), frame_end));
  program.add(s_halt());
  return program;
}

// 12-bit RGB codes of one line
std::vector<uint16_t> line_codes(Bench &bench, int width, int pattern, int line) {
  static const int edges[] = {0, 1, 2, 3, 4, 7, 8, 15, 16, 31, 32, 63, 64, 127, 128, 255, 256, 511, 512,
                              1023, 1024, 1152, 2047, 2048, 2304, 4094, 4095};
  const int edge_count = static_cast<int>(sizeof edges / sizeof edges[0]);
  std::vector<uint16_t> codes;
  for (int pixel = 0; pixel < width; ++pixel) {
    for (int component = 0; component < 3; ++component) {
      int value = 0;
      switch (pattern) {
        case 0: value = (pixel * (component + 1) + line * 97 + static_cast<int>(bench.random(512))) % 4096; break;
        case 1: value = static_cast<int>(bench.random(4096)); break;
        case 2: value = 0; break;
        case 3: value = 4095; break;
        case 4: value = edges[bench.random(static_cast<uint32_t>(edge_count))]; break;
        default: value = ((pixel + component) % 2) ? 4095 : 0; break;
      }
      if (bench.chance(1)) value = bench.chance(50) ? 0 : 4095;
      codes.push_back(static_cast<uint16_t>(value));
    }
  }
  return codes;
}


bool add_gamma_tables(Bench &bench, const std::string &root, const std::string &stem, Scenario &scenario) {
  std::string path = stem + "_tables.txt";
  if (run_python(root + "/dv/py/gamma_tables.py --tables " + path) != 0) {
    bench.fail("dv/py/gamma_tables.py failed");
    return false;
  }
  std::ifstream tables(path);
  for (uint32_t table = 0; table < 4; ++table) {
    std::string word;
    std::string name;
    int index = -1;
    long zero = 0;
    tables >> word >> index >> name >> word >> zero;
    if (static_cast<uint32_t>(index) != table) break;
    for (uint32_t segment = 0; segment < 128; ++segment) {
      long number = 0;
      long base = 0;
      long slope = 0;
      tables >> number >> base >> slope;
      scenario.setup.push_back({HOST_GAMMA_BASE + 512 * table + 4 * segment,
                                (static_cast<uint32_t>(base) & 0xffff) | ((static_cast<uint32_t>(slope) & 0xffff) << 16)});
    }
    scenario.setup.push_back({GAMMA_ZERO + 4 * table, static_cast<uint32_t>(zero)});
  }
  if (!tables) {
    bench.fail("cannot parse " + path);
    return false;
  }
  return true;
}

enum class Source { Continuous, CameraRate };

struct Run {
  int width;
  int lines;
  int frames;
  Source source;
  bool dma_traffic;
};

// 4K60: 4,400 pixel clocks of 594 MHz per line against the 360 MHz core clock
const double camera_pixels_per_cycle = 594.0 / 360.0;
const double camera_line_period = 4400.0 / camera_pixels_per_cycle;

// the smallest threshold at which no pop of a line waits for the source, plus four beats of margin
int camera_threshold(const Shape &shape) {
  const int beats_per_word = 3 * shape.lanes / 8;
  const double beat_period = 8.0 / (3.0 * camera_pixels_per_cycle);
  int needed = 0;
  for (int word = 0; word < shape.words; ++word) {
    int arrived = static_cast<int>((period * word + pop_at + 1) / beat_period);
    needed = std::max(needed, beats_per_word * (word + 1) - arrived);
  }
  return needed + 4;
}

// the arbiter bounds of the data-memory chapter, transfer and response cycles included
uint32_t wait_bound(int requester, int kind) {
  static const uint32_t core_host[tb::DMEM_KINDS] = {7, 6, 15, 14, 18};
  static const uint32_t dma[tb::DMEM_KINDS] = {7, 6, 19, 18, 0};
  return requester == tb::DMEM_DMA ? dma[kind] : core_host[kind];
}

const char *const kind_names[tb::DMEM_KINDS] = {"read", "write", "sync_read", "sync_write", "atomic"};
const char *const requester_names[tb::DMEM_REQUESTERS] = {"core", "dma", "host"};

struct PassCount {
  Pass pass;
  uint32_t cycles;
  // the next bundle is a wfl, so LINE_CYCLES holds the same count
  bool closed_by_wfl;
};

std::vector<PassCount> pass_counts(const tb::Observed &observed, const std::vector<Copy> &copies) {
  std::map<uint32_t, const Copy *> by_first;
  std::map<uint32_t, const Copy *> by_last;
  for (const Copy &copy : copies) {
    by_first[copy.first] = &copy;
    by_last[copy.last] = &copy;
  }
  std::vector<PassCount> counts;
  const Copy *open = nullptr;
  uint64_t start = 0;
  for (size_t index = 0; index < observed.issues.size(); ++index) {
    const tb::IssueRecord &issue = observed.issues[index];
    auto first = by_first.find(issue.pc);
    if (first != by_first.end()) {
      open = first->second;
      start = issue.cycle;
    }
    auto last = by_last.find(issue.pc);
    if (open && last != by_last.end() && last->second == open) {
      bool closed = index + 1 < observed.issues.size() && by_first.count(observed.issues[index + 1].pc) &&
                    by_first[observed.issues[index + 1].pc]->pass != Pass::Flush;
      counts.push_back({open->pass, static_cast<uint32_t>(issue.cycle + 1 - start), closed});
      open = nullptr;
    }
  }
  return counts;
}

void refline(Bench &bench, const Run &run, const std::string &name) {
  const tb::BuildConfig &config = bench.config();
  if (run.width > config.max_line) {
    bench.fail("line width " + std::to_string(run.width) + " exceeds MAX_LINE of this build");
    return;
  }
  const char *root = std::getenv("FBD_ROOT");
  const char *work = std::getenv("FBD_WORK");
  if (!root || !work) {
    bench.fail("FBD_ROOT and FBD_WORK must be set to run the pixel reference");
    return;
  }
  std::string stem = std::string(work) + "/" + name + "_s" + std::to_string(bench.seed());

  Shape shape;
  shape.lanes = config.lanes;
  shape.rows = config.win_rows;
  shape.taps = config.win_rows >= 5 ? 5 : 3;
  shape.words = (run.width + config.lanes - 1) / config.lanes;
  shape.width = run.width;
  shape.delay = (config.win_rows - 1) / 2;
  shape.low_only = run.width - config.lanes * (shape.words - 1) <= config.lanes / 2;
  if (run.lines <= shape.delay) {
    bench.fail("a frame needs more lines than the window delay");
    return;
  }
  const int *kernel = shape.taps == 5 ? kernel5 : kernel3;
  int kernel_sum = 0;
  for (int tap = 0; tap < shape.taps; ++tap) kernel_sum += kernel[tap];
  int filter_shift = 0;
  while ((1 << filter_shift) < kernel_sum * kernel_sum) ++filter_shift;

  std::vector<Copy> copies;
  Scenario scenario = make_scenario(name, refline_program(shape, run.lines, run.frames, copies));
  const uint32_t vbytes = 2 * static_cast<uint32_t>(config.lanes);
  const int beats_per_word = 3 * config.lanes / 8;
  const int threshold = run.source == Source::CameraRate ? camera_threshold(shape) : 3 * beats_per_word;
  if (threshold > IN_FIFO_DEPTH - beats_per_word) {
    bench.fail("the camera-rate threshold of " + std::to_string(threshold) + " beats leaves no room in the input FIFO");
    return;
  }
  uint32_t chroma = (static_cast<uint32_t>(chroma_taps[0]) & 0xff) | (static_cast<uint32_t>(chroma_taps[1]) << 8) |
                    (static_cast<uint32_t>(chroma_taps[2]) << 15) | (static_cast<uint32_t>(chroma_taps[3]) << 22) |
                    (static_cast<uint32_t>(chroma_shift) << 29);
  scenario.setup = {{CSR_IN_FORMAT, 3},
                    {CSR_LINE_WIDTH, static_cast<uint32_t>(run.width)},
                    {CSR_OUT_WIDTH, static_cast<uint32_t>(2 * run.width)},
                    {CSR_WFL_THRESHOLD, static_cast<uint32_t>(threshold)},
                    {CSR_MOD_BASE, ring_base},
                    {CSR_MOD_SIZE, static_cast<uint32_t>(shape.delay * shape.words) * vbytes},
                    {CHROMA_DOWN, chroma}};
  for (int row = 0; row < 3; ++row) {
    int coef[5] = {matrix[row][0], matrix[row][1], matrix[row][2], 0, 0};
    add_coef_set(scenario, set_matrix + row, coef, matrix_shift, matrix_bias[row], code_low, code_high);
  }
  for (int row = 0; row < shape.taps; ++row) {
    int coef[5] = {0, 0, 0, 0, 0};
    for (int tap = 0; tap < shape.taps; ++tap) coef[tap] = kernel[row] * kernel[tap];
    add_coef_set(scenario, set_filter + row, coef, filter_shift, 0, code_low, code_high);
  }
  if (!add_gamma_tables(bench, root, stem, scenario)) return;
  scenario.setup.push_back({GAMMA_CTRL, 1});

  std::vector<uint16_t> codes;
  for (int frame = 0; frame < run.frames; ++frame) {
    std::vector<std::vector<uint16_t>> frame_lines;
    for (int line = 0; line < run.lines; ++line) {
      int pattern = static_cast<int>((bench.seed() + static_cast<uint64_t>(7 * line + 3 * frame)) % 6);
      std::vector<uint16_t> line_in = line_codes(bench, run.width, pattern, line);
      codes.insert(codes.end(), line_in.begin(), line_in.end());
      for (uint16_t &value : line_in) value = static_cast<uint16_t>(value << 4);
      frame_lines.push_back(line_in);
    }
    auto beats = tb::make_lines(frame_lines, 3, true);
    scenario.input.insert(scenario.input.end(), beats.begin(), beats.end());
  }

  const uint64_t passes = static_cast<uint64_t>(run.frames) * static_cast<uint64_t>(run.lines + shape.delay + 2);
  const uint64_t pass_cycles = std::max<uint64_t>(static_cast<uint64_t>(camera_line_period) + 1,
                                                  static_cast<uint64_t>(period * (shape.words + 3)));
  scenario.check_line_cycles = true;
  scenario.check_access_latency = true;
  scenario.cycle_limit = 2 * passes * pass_cycles + 50000;
  bench.set_watchdog(scenario.cycle_limit * 4 + 200000);
  if (run.source == Source::CameraRate)
    bench.source.set_rate(8.0 / (3.0 * camera_pixels_per_cycle), camera_line_period);
  else
    bench.source.set_continuous();
  bench.sink.set_ready_percent(100);
  bench.host.set_delays(1, 90);

  // host words beside the ring in every bank and in the synchronisation window
  tb::HostTraffic traffic(bench);
  std::vector<uint32_t> plain;
  std::vector<uint32_t> sync;
  for (uint32_t k = 0; k < 16; ++k) plain.push_back(0x1000 + 4 * k);
  for (uint32_t k = 0; k < 8; ++k) sync.push_back(SYNC_BASE + 0x200 + 4 * k);
  traffic.own(plain, sync);
  traffic.initialize();
  // DMA beats into data memory above the largest ring, in plain rows and in the window
  tb::DmaTraffic dma(bench, 0x60000000u);
  dma.own(0x12000, 0x12800);
  dma.own(SYNC_BASE + 0x800, SYNC_BASE + 0xa00);
  dma.set_directions(true, false);
  if (run.dma_traffic && !tb::model_only) dma.initialize();
  scenario.launch = [&traffic, &dma, &run](Bench &b) {
    traffic.start(100);
    if (run.dma_traffic) dma.start(100);
    b.start(0);
  };

  bool same = false;
  tb::Observed observed = tb::run_and_compare_observed(bench, scenario, &same);
  if (run.dma_traffic && !tb::model_only) dma.stop();
  traffic.stop();
  if (tb::model_only) return;
  bench.note(traffic.summary());
  if (traffic.atomics() == 0) bench.fail("no host atomic was sent during the line program");
  if (run.dma_traffic) {
    dma.verify();
    bench.note(dma.summary());
    if (dma.transfers() == 0) bench.fail("no DMA transfer ran during the frame");
  }

  // pixel check against the NumPy and SciPy reference
  std::vector<uint16_t> output;
  for (const auto &beat : observed.output) output.insert(output.end(), beat.data, beat.data + 8);
  write_raw(stem + "_in.raw", codes);
  write_raw(stem + "_out.raw", output);
  int chroma_fields[5] = {chroma_taps[0], chroma_taps[1], chroma_taps[2], chroma_taps[3], chroma_shift};
  std::ostringstream command;
  command << root << "/dv/py/refline_reference.py --input " << stem << "_in.raw --observed " << stem
          << "_out.raw --width " << run.width << " --lines " << run.lines << " --frames " << run.frames
          << " --table " << gamma_table << " --matrix-shift " << matrix_shift << " --kernel=" << join(kernel, shape.taps)
          << " --filter-shift " << filter_shift << " --chroma=" << join(chroma_fields, 5) << " --clamp=" << code_low
          << "," << code_high;
  for (int row = 0; row < 3; ++row) command << " --matrix=" << join(matrix[row], 3) << "," << matrix_bias[row];
  int status = run_python(command.str());
  if (status != 0) bench.fail("pixel reference check failed (status " + std::to_string(status) + ")");

  // the probes that give the trace and the waits are absent from a netlist build
  if (tb::ports_only) return;

  // cycles from each wfl release to the end of its pass, and the register against them
  std::vector<PassCount> counts = pass_counts(observed, copies);
  uint32_t line_min = UINT32_MAX;
  uint32_t line_max = 0;
  uint32_t flush_min = UINT32_MAX;
  uint32_t flush_max = 0;
  size_t lines_seen = 0;
  size_t register_checked = 0;
  std::ostringstream figures;
  for (const PassCount &count : counts) {
    if (count.pass == Pass::Flush) {
      flush_min = std::min(flush_min, count.cycles);
      flush_max = std::max(flush_max, count.cycles);
      continue;
    }
    figures << " " << count.cycles;
    if (count.closed_by_wfl) {
      if (lines_seen >= observed.line_cycles.size()) {
        bench.fail("no LINE_CYCLES read for line " + std::to_string(lines_seen));
      } else {
        if (!observed.line_contract[lines_seen])
          bench.fail("a stream stall fell inside line " + std::to_string(lines_seen));
        if (observed.line_cycles[lines_seen] != count.cycles)
          bench.fail("LINE_CYCLES of line " + std::to_string(lines_seen) + " is " +
                     std::to_string(observed.line_cycles[lines_seen]) + ", the trace gives " +
                     std::to_string(count.cycles));
        ++register_checked;
      }
    }
    line_min = std::min(line_min, count.cycles);
    line_max = std::max(line_max, count.cycles);
    ++lines_seen;
  }
  bench.note("cycles from the wfl release to the end of each line:" + figures.str());
  const size_t expected_lines = static_cast<size_t>(run.frames) * static_cast<size_t>(run.lines);
  if (lines_seen != expected_lines)
    bench.fail("measured " + std::to_string(lines_seen) + " lines, expected " + std::to_string(expected_lines));
  if (register_checked == 0 && run.lines > 1) bench.fail("LINE_CYCLES was never compared with the trace");
  if (line_min != line_max) bench.fail("the line cycle count differs between lines");
  if (run.width == 3840 && config.lanes == 32 && line_max > 2400)
    bench.fail("a 3,840-pixel line took " + std::to_string(line_max) + " cycles, the target is 2,400");

  // longest data-memory waits against their bounds
  const tb::DmemWaits &waits = bench.trace.dmem_waits;
  std::ostringstream wait_figures;
  for (int requester = 0; requester < tb::DMEM_REQUESTERS; ++requester) {
    for (int kind = 0; kind < tb::DMEM_KINDS; ++kind) {
      if (waits.count[requester][kind] == 0) continue;
      uint32_t bound = wait_bound(requester, kind);
      wait_figures << " " << requester_names[requester] << "_" << kind_names[kind] << "="
                   << waits.longest[requester][kind] << "/" << bound;
      if (waits.longest[requester][kind] > bound)
        bench.fail(std::string(requester_names[requester]) + " " + kind_names[kind] + " waited " +
                   std::to_string(waits.longest[requester][kind]) + " cycles, the bound is " + std::to_string(bound));
    }
  }
  if (waits.count[tb::DMEM_CORE][tb::DMEM_READ] == 0 || waits.count[tb::DMEM_CORE][tb::DMEM_WRITE] == 0)
    bench.fail("the wait probe saw no load or no store of the core");
  if (waits.count[tb::DMEM_HOST][tb::DMEM_ATOMIC] == 0) bench.fail("the wait probe saw no host atomic");
  if (run.dma_traffic && waits.count[tb::DMEM_DMA][tb::DMEM_WRITE] == 0)
    bench.fail("the wait probe saw no DMA write");

  char label[32];
  std::snprintf(label, sizeof label, "l%dr%dm%d", config.lanes, config.win_rows, config.max_line);
  std::printf("refline figures config=%s test=%s seed=%llu width=%d threshold=%d lines=%zu line_min=%u line_max=%u "
              "flush_min=%u flush_max=%u host_atomics=%zu%s\n",
              label, bench.test().c_str(), static_cast<unsigned long long>(bench.seed()), run.width, threshold,
              lines_seen, line_min, line_max, flush_min, flush_max, traffic.atomics(), wait_figures.str().c_str());
}

}  // namespace

TOP_TEST(refline_3840) { refline(bench, Run{3840, 6, 2, Source::Continuous, false}, "refline_3840"); }

TOP_TEST(refline_camera_rate) { refline(bench, Run{3840, 6, 1, Source::CameraRate, false}, "refline_camera_rate"); }

// a last word of at most half a vector, then one of more than half
TOP_TEST(refline_small) {
  const int lanes = bench.config().lanes;
  refline(bench, Run{lanes + 7, 11, 2, Source::Continuous, false}, "refline_small_a");
  if (!bench.failed()) refline(bench, Run{5 * lanes - 3, 11, 2, Source::Continuous, false}, "refline_small_b");
}

TOP_TEST(refline_max_width) {
  refline(bench, Run{bench.config().max_line, 4, 1, Source::Continuous, false}, "refline_max_width");
}

// random DMA traffic beside the host traffic
TOP_TEST(refline_dma_traffic) { refline(bench, Run{3840, 6, 1, Source::Continuous, true}, "refline_dma_traffic"); }

// test_mode high from power-on, so every gated clock runs in every cycle while the flops keep their enables
TOP_TEST(refline_test_mode) {
  bench.set_test_mode(true);
  refline(bench, Run{5 * bench.config().lanes - 3, 11, 2, Source::Continuous, false}, "refline_test_mode");
}

}  // namespace top
}  // namespace fbd
