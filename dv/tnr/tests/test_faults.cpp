#include <algorithm>
#include <functional>
#include <set>

#include "Vfbd_tnr_top.h"
#include "tnr_tests.h"

namespace fbd {
namespace tnr {
namespace tests {

namespace {

constexpr uint64_t LIMIT = 4000000;

std::vector<Beat> scene(Bench &bench, const Texture &texture, int width, int height, int frame) {
  return tb::picture_beats(render(bench, texture, width, height, 40 + 2 * frame, 20 + frame, 5.0));
}

std::vector<Beat> scene(Bench &bench, const Texture &texture, int frame) {
  return scene(bench, texture, static_cast<int>(bench.shadow().width), static_cast<int>(bench.shadow().height), frame);
}

// latency, spread and ready rates drawn from the seed, so that response timing differs between seeds
void random_memory(Bench &bench) {
  int latency = bench.uniform(20, 400);
  int spread = bench.uniform(0, latency / 2);
  int ready = bench.uniform(30, 100);
  set_memory(bench, latency, spread, ready);
  bench.note("read latency " + std::to_string(latency) + " +/- " + std::to_string(spread) + ", ready " +
             std::to_string(ready) + "%");
}

// every queued frame completed and the block idle, so STATUS and the error addresses are final
void settle(Bench &bench) {
  bench.drain(LIMIT);
  bench.tick(64);
}

void wait_input_taken(Bench &bench) {
  bench.tick_until([&] { return bench.source.pending() == 0; }, LIMIT, "the queued frames to be taken");
}

const tb::FrameRecord &newest(Bench &bench) { return bench.board.frames().back(); }

// the rows the error rules pass through, counted from the first passed row
void expect_passed_from(Bench &bench, const tb::FrameRecord &frame, int first, const std::string &what) {
  const std::vector<bool> &passed = frame.expected.row_passed;
  for (int row = 0; row < static_cast<int>(passed.size()); ++row) {
    if (passed[static_cast<size_t>(row)] == (row >= first)) continue;
    bench.fail("model: frame " + std::to_string(frame.index) + " with " + what + " has block row " +
               std::to_string(row) + (passed[static_cast<size_t>(row)] ? " passed" : " blended") +
               ", rows from " + std::to_string(first) + " on are passed");
    return;
  }
}

void expect_bits(Bench &bench, uint32_t set, uint32_t clear, const std::string &what) {
  uint32_t status = bench.read_register(tb::REG_STATUS);
  if ((status & set) != set || (status & clear) != 0)
    bench.fail("STATUS " + tb::hex(status) + " after " + what + ", bits " + tb::hex(set) + " set and " + tb::hex(clear) +
               " clear expected");
}

void expect_error_address(Bench &bench, bool write, const std::string &what) {
  uint32_t first = 0;
  if (!bench.memory.first_error(write, first)) {
    bench.fail(what + ": no error response was seen on the bus");
    return;
  }
  uint32_t seen = bench.read_register(write ? tb::REG_WRITE_ERROR_ADDRESS : tb::REG_READ_ERROR_ADDRESS);
  if (seen != first)
    bench.fail(std::string(write ? "WRITE" : "READ") + "_ERROR_ADDRESS " + tb::hex(seen) + " after " + what +
               ", the first error response was at " + tb::hex(first));
}

struct ErrorSite {
  bool vector_row = false;
  int index = 0;
  int burst = 0;
  bool decode = false;
};

uint32_t site_address(const FrameRegisters &registers, int buffer, const ErrorSite &site) {
  size_t which = static_cast<size_t>(buffer);
  if (site.vector_row) return registers.mv_base[which] + static_cast<uint32_t>(site.index) * registers.mv_pitch;
  return registers.ref_base[which] + static_cast<uint32_t>(site.index) * registers.ref_pitch +
         static_cast<uint32_t>(site.burst) * 256;
}

std::string site_text(const ErrorSite &site) {
  return std::string(site.vector_row ? "motion field row " : "reference line ") + std::to_string(site.index) +
         (site.vector_row ? "" : " burst " + std::to_string(site.burst)) + (site.decode ? " DECERR" : " SLVERR");
}

// first row passed by an error on this line or motion field row
int first_passed_row(const ErrorSite &site, int range_y) {
  return site.vector_row ? std::max(0, site.index - 1) : std::max(0, site.index / 4 - range_y / 4);
}

void set_errors(Bench &bench, const std::vector<uint32_t> &addresses, const std::set<uint32_t> &decode, bool write) {
  bench.memory.set_error_rule([=](uint32_t address, bool is_write) {
    return is_write == write && std::find(addresses.begin(), addresses.end(), address) != addresses.end();
  });
  bench.memory.set_decode_error_rule([=](uint32_t address, bool) { return decode.count(address) != 0; });
}

void clear_errors(Bench &bench) { bench.memory.set_error_rule([](uint32_t, bool) { return false; }); }

// one failing burst in each of the first, a middle and the last tile row, and on the first, a middle and the last
// motion field row
std::vector<ErrorSite> error_sites(Bench &bench, int height) {
  int rows = height / 4;
  std::vector<ErrorSite> sites;
  for (int tile_row : {0, bench.uniform(2, rows - 3), rows - 1})
    sites.push_back(ErrorSite{false, 4 * tile_row + bench.uniform(0, 3), bench.uniform(0, 1), bench.chance(50)});
  for (int row : {0, bench.uniform(2, rows - 3), rows - 1}) sites.push_back(ErrorSite{true, row, 0, bench.chance(50)});
  sites[1].decode = true;
  sites[4].decode = false;
  return sites;
}

// a frame with every line of the well-formed size, tuser on its first beat and tlast on the last of each line
void check_frame_shapes(Bench &bench) {
  for (const tb::FrameRecord &frame : bench.board.frames()) {
    if (frame.cut) continue;
    size_t beats_per_line = frame.registers.width / 4;
    size_t beats = beats_per_line * frame.registers.height;
    if (frame.received.size() != beats) {
      bench.fail("frame " + std::to_string(frame.index) + " has " + std::to_string(frame.received.size()) +
                 " output beats, " + std::to_string(beats) + " expected");
      continue;
    }
    for (size_t index = 0; index < beats; ++index) {
      const Beat &beat = frame.received[index];
      if (beat.user != (index == 0) || beat.last != ((index + 1) % beats_per_line == 0)) {
        bench.fail("frame " + std::to_string(frame.index) + " output beat " + std::to_string(index) +
                   " has tuser " + std::to_string(beat.user) + " and tlast " + std::to_string(beat.last));
        break;
      }
    }
  }
}

}  // namespace

// read errors on the first, a middle and the last tile row and motion field row, one frame each with the block
// drained in between, then two errors in one frame, then errors at fixed addresses under overlapping frames
TNR_TEST(read_errors) {
  const int width = 128;
  const int height = 48;
  const int range_y = bench.config().range_y;
  Texture texture(bench, 4);
  FrameRegisters registers = frame_setup(width, height);
  random_memory(bench);
  bench.source.set_random(bench.uniform(70, 100));
  bench.sink.set_random(bench.uniform(70, 100));
  start(bench, registers);
  bench.send_frame(scene(bench, texture, 0));
  settle(bench);

  int frame = 1;
  for (const ErrorSite &site : error_sites(bench, height)) {
    uint32_t address = site_address(registers, (frame - 1) % 2, site);
    std::set<uint32_t> decode;
    if (site.decode) decode.insert(address);
    set_errors(bench, {address}, decode, false);
    bench.send_frame(scene(bench, texture, frame++));
    settle(bench);
    clear_errors(bench);
    expect_passed_from(bench, newest(bench), first_passed_row(site, range_y), site_text(site));
    expect_bits(bench, STATUS_READ_ERROR, STATUS_WRITE_ERROR, site_text(site));
    expect_error_address(bench, false, site_text(site));
    bench.clear_status(STATUS_READ_ERROR);

    // the next frame reads its reference normally
    bench.send_frame(scene(bench, texture, frame++));
    settle(bench);
    expect_passed_from(bench, newest(bench), height / 4, "no error after " + site_text(site));
    expect_bits(bench, 0, STATUS_READ_ERROR, "a clean frame");
  }

  // two failing bursts in one frame: the first response sets the address, and a later frame's error leaves it
  ErrorSite line{false, bench.uniform(8, height - 9), 1, true};
  ErrorSite row{true, bench.uniform(1, height / 4 - 2), 0, false};
  int buffer = (frame - 1) % 2;
  set_errors(bench, {site_address(registers, buffer, line), site_address(registers, buffer, row)},
             {site_address(registers, buffer, line)}, false);
  bench.send_frame(scene(bench, texture, frame++));
  settle(bench);
  expect_passed_from(bench, newest(bench),
                     std::min(first_passed_row(line, range_y), first_passed_row(row, range_y)), "two errors");
  expect_error_address(bench, false, "two errors in one frame");
  uint32_t first = bench.read_register(tb::REG_READ_ERROR_ADDRESS);
  ErrorSite later{false, height - 1, 0, false};
  set_errors(bench, {site_address(registers, frame % 2 == 1 ? 0 : 1, later)}, {}, false);
  bench.send_frame(scene(bench, texture, frame++));
  settle(bench);
  uint32_t kept = bench.read_register(tb::REG_READ_ERROR_ADDRESS);
  if (kept != first)
    bench.fail("READ_ERROR_ADDRESS changed from " + tb::hex(first) + " to " + tb::hex(kept) + " with READ_ERROR set");
  bench.clear_status(STATUS_READ_ERROR);

  // fixed failing addresses in both buffers while frames overlap
  std::vector<uint32_t> addresses = {site_address(registers, 0, ErrorSite{false, bench.uniform(0, height - 1), 0, false}),
                                     site_address(registers, 1, ErrorSite{true, bench.uniform(0, height / 4 - 1), 0, false})};
  set_errors(bench, addresses, {addresses[1]}, false);
  for (int repeat = 0; repeat < 4; ++repeat) bench.send_frame(scene(bench, texture, frame++));
}

// write errors on lines of the first, a middle and the last tile row and on motion field rows: the frame that
// reads them next passes its rows through as for a read error, without READ_ERROR
TNR_TEST(write_errors) {
  const int width = 128;
  const int height = 48;
  const int range_y = bench.config().range_y;
  Texture texture(bench, 4);
  FrameRegisters registers = frame_setup(width, height);
  random_memory(bench);
  bench.source.set_random(bench.uniform(70, 100));
  bench.sink.set_random(bench.uniform(70, 100));
  start(bench, registers);
  bench.send_frame(scene(bench, texture, 0));
  settle(bench);

  int frame = 1;
  for (const ErrorSite &site : error_sites(bench, height)) {
    uint32_t address = site_address(registers, frame % 2, site);
    std::set<uint32_t> decode;
    if (site.decode) decode.insert(address);
    set_errors(bench, {address}, decode, true);
    bench.send_frame(scene(bench, texture, frame++));
    settle(bench);
    clear_errors(bench);
    expect_passed_from(bench, newest(bench), height / 4, "a write error");
    expect_bits(bench, STATUS_WRITE_ERROR, STATUS_READ_ERROR, "a write error on " + site_text(site));
    expect_error_address(bench, true, "a write error on " + site_text(site));
    bench.clear_status(STATUS_WRITE_ERROR);

    bench.send_frame(scene(bench, texture, frame++));
    settle(bench);
    expect_passed_from(bench, newest(bench), first_passed_row(site, range_y), "a write error before on " + site_text(site));
    expect_bits(bench, 0, STATUS_READ_ERROR | STATUS_WRITE_ERROR, "the frame after a write error");

    bench.send_frame(scene(bench, texture, frame++));
    settle(bench);
    expect_passed_from(bench, newest(bench), height / 4, "two frames after a write error");
  }

  // two failing writes in one frame, then overlapping frames with a failing line in each buffer
  int buffer = frame % 2;
  std::vector<uint32_t> pair = {site_address(registers, buffer, ErrorSite{true, bench.uniform(0, height / 4 - 1), 0, false}),
                                site_address(registers, buffer, ErrorSite{false, bench.uniform(0, height - 1), 1, false})};
  set_errors(bench, pair, {pair[0]}, true);
  bench.send_frame(scene(bench, texture, frame++));
  settle(bench);
  expect_error_address(bench, true, "two write errors in one frame");
  bench.clear_status(STATUS_WRITE_ERROR);

  std::vector<uint32_t> addresses = {site_address(registers, 0, ErrorSite{false, bench.uniform(0, height - 1), 0, false}),
                                     site_address(registers, 1, ErrorSite{false, bench.uniform(0, height - 1), 1, false})};
  set_errors(bench, addresses, {}, true);
  for (int repeat = 0; repeat < 4; ++repeat) bench.send_frame(scene(bench, texture, frame++));
  settle(bench);
  clear_errors(bench);
  for (int repeat = 0; repeat < 2; ++repeat) bench.send_frame(scene(bench, texture, frame++));
}

// stray beats before the first frame, then frames each with a framing fault drawn from the seed: lines short and
// long (the first and last line among them), a frame start in mid-line or at a line boundary, a frame of one beat,
// lines past HEIGHT and stray beats after the last line
TNR_TEST(framing_faults) {
  const int widths[] = {64, 136, 200};
  const int width = widths[bench.random(3)];
  const int height = 4 * bench.uniform(4, 8);
  const int beats_per_line = width / 4;
  Texture texture(bench, 4);
  FrameRegisters registers = frame_setup(width, height);
  random_memory(bench);
  bench.source.set_random(bench.uniform(60, 100));
  bench.sink.set_random(bench.uniform(60, 100));
  start(bench, registers);

  auto line_of = [&](const std::vector<Beat> &beats, int line) {
    auto first = beats.begin() + static_cast<long>(line * beats_per_line);
    return std::vector<Beat>(first, first + beats_per_line);
  };
  auto join = [&](const std::vector<std::vector<Beat>> &lines) {
    std::vector<Beat> beats;
    for (const auto &line : lines) beats.insert(beats.end(), line.begin(), line.end());
    return beats;
  };
  auto split = [&](const std::vector<Beat> &beats) {
    std::vector<std::vector<Beat>> lines;
    for (int line = 0; line < height; ++line) lines.push_back(line_of(beats, line));
    return lines;
  };

  std::vector<Beat> stray = line_of(scene(bench, texture, 0), bench.uniform(0, height - 1));
  stray.resize(static_cast<size_t>(bench.uniform(1, beats_per_line + 3) % beats_per_line + 1));
  stray.front().user = false;
  stray.back().last = bench.chance(60);
  bench.send_stray(stray);

  int frame = 0;
  bench.send_frame(scene(bench, texture, frame++));

  // short lines, one of them the first line of its frame and one the last
  auto lines = split(scene(bench, texture, frame++));
  for (int line : {0, bench.uniform(1, height - 2), height - 1}) {
    auto &part = lines[static_cast<size_t>(line)];
    part.resize(static_cast<size_t>(bench.uniform(1, beats_per_line - 1)));
    part.back().last = true;
  }
  bench.send_frame(join(lines));

  // long lines, the last one of the frame among them
  lines = split(scene(bench, texture, frame++));
  for (int line : {bench.uniform(0, height - 2), height - 1}) {
    auto &part = lines[static_cast<size_t>(line)];
    part.back().last = false;
    int extra = bench.uniform(1, 2 * beats_per_line);
    for (int index = 0; index < extra; ++index) {
      part.push_back(part[static_cast<size_t>(index % beats_per_line)]);
      part.back().user = false;
    }
    part.back().last = true;
  }
  bench.send_frame(join(lines));

  // a frame start in mid-line, then one at a line boundary
  std::vector<Beat> beats = scene(bench, texture, frame++);
  beats.resize(static_cast<size_t>(bench.uniform(1, height - 1) * beats_per_line + bench.uniform(1, beats_per_line - 1)));
  bench.send_frame(beats);
  beats = scene(bench, texture, frame++);
  beats.resize(static_cast<size_t>(bench.uniform(1, height - 1) * beats_per_line));
  bench.send_frame(beats);

  // a frame of one beat, with tlast on it or not
  beats = scene(bench, texture, frame++);
  beats.resize(1);
  beats.back().last = bench.chance(50);
  bench.send_frame(beats);

  // lines past HEIGHT, the last of them cut short
  beats = scene(bench, texture, frame++);
  std::vector<Beat> extra = scene(bench, texture, frame);
  int extra_lines = bench.uniform(1, 3);
  for (int line = 0; line < extra_lines; ++line) {
    std::vector<Beat> part = line_of(extra, line);
    part.front().user = false;
    if (line + 1 == extra_lines && bench.chance(50)) {
      part.resize(static_cast<size_t>(bench.uniform(1, beats_per_line - 1)));
      part.back().last = true;
    }
    beats.insert(beats.end(), part.begin(), part.end());
  }
  bench.send_frame(beats);

  // stray beats after a complete frame, with no tlast on the last of them
  bench.send_frame(scene(bench, texture, frame++));
  stray = line_of(scene(bench, texture, frame), 1);
  stray.resize(static_cast<size_t>(bench.uniform(1, beats_per_line - 1)));
  bench.send_stray(stray);

  // clean frames rewrite both buffers
  for (int repeat = 0; repeat < 3; ++repeat) bench.send_frame(scene(bench, texture, frame++));
  settle(bench);
  check_frame_shapes(bench);
  expect_bits(bench, STATUS_LINE_ERROR | STATUS_FRAME_ERROR, 0, "the framing faults");
}

// every read-write register and field on both sides of its limits, with strobes merging into the old value;
// every register is read back after each write, so a refused write is seen to change nothing anywhere
TNR_TEST(register_limits) {
  bench.power_on_reset();
  bench.host.set_valid_delay(0);
  const uint32_t max_line = static_cast<uint32_t>(bench.config().max_line);

  std::vector<uint32_t> readable = {tb::REG_CTRL,      tb::REG_IRQ_ENABLE, tb::REG_WIDTH,     tb::REG_HEIGHT,
                                    tb::REG_OUTPUT_DELAY, tb::REG_PENALTY, tb::REG_BLEND_SHIFT, tb::REG_REF_BASE0,
                                    tb::REG_REF_BASE1, tb::REG_REF_PITCH,  tb::REG_MV_BASE0,  tb::REG_MV_BASE1,
                                    tb::REG_MV_PITCH};
  for (uint32_t entry = 0; entry < TABLE_ENTRIES; ++entry) {
    readable.push_back(tb::REG_LUMA_WEIGHT + 4 * entry);
    readable.push_back(tb::REG_CHROMA_WEIGHT + 4 * entry);
    readable.push_back(tb::REG_SAD_FACTOR + 4 * entry);
  }
  auto check_all = [&](const std::string &after) {
    std::vector<std::pair<uint32_t, tb::HostOpPtr>> reads;
    for (uint32_t address : readable) reads.push_back({address, bench.host.post_read(address)});
    for (const auto &read : reads) {
      bench.host.wait(read.second);
      uint32_t expected = 0;
      bench.register_value(read.first, expected);
      if (read.second->read_data != expected) {
        bench.fail("register " + tb::hex(read.first) + " reads " + tb::hex(read.second->read_data) + " after " + after +
                   ", " + tb::hex(expected) + " expected");
        return;
      }
    }
  };

  struct Case {
    uint32_t address;
    uint32_t data;
    uint8_t strobe;
    bool accepted;
  };
  const Case cases[] = {
      {tb::REG_CTRL, 0x4, 0xf, false},
      {tb::REG_CTRL, 0x80000000u, 0xf, false},
      {tb::REG_CTRL, 0x100, 0x2, false},
      {tb::REG_CTRL, 0x1, 0x1, true},
      {tb::REG_CTRL, 0xff00, 0x1, true},
      {tb::REG_CTRL, 0x0, 0xf, true},
      {tb::REG_IRQ_ENABLE, 0x7f, 0xf, true},
      {tb::REG_IRQ_ENABLE, 0x80, 0xf, false},
      {tb::REG_IRQ_ENABLE, 0x100, 0x2, false},
      {tb::REG_IRQ_ENABLE, 0x0, 0xf, true},
      {tb::REG_WIDTH, 64, 0xf, true},
      {tb::REG_WIDTH, 56, 0xf, false},
      {tb::REG_WIDTH, 0, 0xf, false},
      {tb::REG_WIDTH, 68, 0xf, false},
      {tb::REG_WIDTH, max_line, 0xf, true},
      {tb::REG_WIDTH, max_line + 8, 0xf, false},
      {tb::REG_WIDTH, 0x4000 | 128, 0xf, false},
      {tb::REG_WIDTH, 0x10000, 0x4, false},
      {tb::REG_WIDTH, 256, 0xf, true},
      {tb::REG_WIDTH, 0x00000048, 0x1, true},
      {tb::REG_WIDTH, 0x00000004, 0x1, false},
      {tb::REG_WIDTH, 0x00002000, 0x2, false},
      {tb::REG_WIDTH, 0xffffff00, 0x0, true},
      {tb::REG_HEIGHT, 16, 0xf, true},
      {tb::REG_HEIGHT, 12, 0xf, false},
      {tb::REG_HEIGHT, 18, 0xf, false},
      {tb::REG_HEIGHT, 8192, 0xf, true},
      {tb::REG_HEIGHT, 8196, 0xf, false},
      {tb::REG_HEIGHT, 0x4000, 0xf, false},
      {tb::REG_HEIGHT, 0x01000000, 0x8, false},
      {tb::REG_HEIGHT, 0x00000400, 0x2, true},
      {tb::REG_HEIGHT, 0x00000002, 0x1, false},
      {tb::REG_OUTPUT_DELAY, 0xffffff, 0xf, true},
      {tb::REG_OUTPUT_DELAY, 0x1000000, 0xf, false},
      {tb::REG_OUTPUT_DELAY, 0x01000000, 0x8, false},
      {tb::REG_OUTPUT_DELAY, 0x00000000, 0x8, true},
      {tb::REG_OUTPUT_DELAY, 0x00120000, 0x4, true},
      {tb::REG_PENALTY, 0xffffffffu, 0xf, true},
      {tb::REG_PENALTY, 0x00000000, 0x5, true},
      {tb::REG_BLEND_SHIFT, 0xf0f, 0xf, true},
      {tb::REG_BLEND_SHIFT, 0x10, 0xf, false},
      {tb::REG_BLEND_SHIFT, 0x1000, 0xf, false},
      {tb::REG_BLEND_SHIFT, 0x10000, 0x4, false},
      {tb::REG_BLEND_SHIFT, 0x00000300, 0x2, true},
      {tb::REG_BLEND_SHIFT, 0x00000030, 0x1, false},
      {tb::REG_REF_BASE0, 0xffffff00u, 0xf, true},
      {tb::REG_REF_BASE0, 0x00000080, 0xf, false},
      {tb::REG_REF_BASE0, 0x00000001, 0x1, false},
      {tb::REG_REF_BASE0, 0x12000000, 0x8, true},
      {tb::REG_REF_BASE1, 0x00000100, 0xf, true},
      {tb::REG_REF_BASE1, 0x00000010, 0xf, false},
      {tb::REG_REF_PITCH, 0x00001000, 0xf, true},
      {tb::REG_REF_PITCH, 0x00001040, 0xf, false},
      {tb::REG_REF_PITCH, 0x000000ff, 0x1, false},
      {tb::REG_REF_PITCH, 0x0000ff00, 0x2, true},
      {tb::REG_MV_BASE0, 0x40000000, 0xf, true},
      {tb::REG_MV_BASE0, 0x40000004, 0xf, false},
      {tb::REG_MV_BASE1, 0xffffff00u, 0xe, true},
      {tb::REG_MV_BASE1, 0x00000020, 0x1, false},
      {tb::REG_MV_PITCH, 0x00000100, 0xf, true},
      {tb::REG_MV_PITCH, 0x00000180, 0xf, false},
      {tb::REG_LUMA_WEIGHT, 64, 0xf, true},
      {tb::REG_LUMA_WEIGHT, 65, 0xf, false},
      {tb::REG_LUMA_WEIGHT + 124, 0x7f, 0xf, false},
      {tb::REG_LUMA_WEIGHT + 124, 0x80, 0xf, false},
      {tb::REG_LUMA_WEIGHT + 124, 0x100, 0x2, false},
      {tb::REG_LUMA_WEIGHT + 124, 0x100, 0x1, true},
      {tb::REG_CHROMA_WEIGHT + 4, 0, 0xf, true},
      {tb::REG_CHROMA_WEIGHT + 4, 0x41, 0x1, false},
      {tb::REG_CHROMA_WEIGHT + 64, 33, 0xf, true},
      {tb::REG_SAD_FACTOR, 0, 0xf, true},
      {tb::REG_SAD_FACTOR + 124, 64, 0xf, true},
      {tb::REG_SAD_FACTOR + 124, 0x40000000, 0xf, false},
      {tb::REG_SAD_FACTOR + 124, 0x00000040, 0x0, true},
      {tb::REG_STATUS, 0xffffffffu, 0xf, true},
      {tb::REG_STATUS, 0x00000700, 0x2, true},
      {tb::REG_FRAME_COUNT, 0, 0xf, false},
      {tb::REG_READ_ERROR_ADDRESS, 0, 0xf, false},
      {tb::REG_WRITE_ERROR_ADDRESS, 0, 0x0, false},
      {tb::REG_PARAMS, 0, 0xf, false},
      {0x01c, 0, 0xf, false},
      {0x034, 0, 0xf, false},
      {0x04c, 0, 0xf, false},
      {0x05c, 0, 0xf, false},
      {0x0fc, 0, 0xf, false},
      {0x280, 0, 0xf, false},
      {0x800, 0, 0xf, false},
      {0xffffc, 0, 0xf, false},
  };
  int refused = 0;
  for (const Case &entry : cases) {
    uint32_t merged = entry.data;
    uint32_t old_value = 0;
    if (bench.register_value(entry.address, old_value)) {
      uint32_t mask = 0;
      for (int byte = 0; byte < 4; ++byte)
        if ((entry.strobe >> byte) & 1) mask |= 0xffu << (8 * byte);
      merged = (old_value & ~mask) | (entry.data & mask);
    }
    bool predicted = bench.register_response(entry.address, merged, true) == tb::AXIL_OKAY;
    if (predicted != entry.accepted)
      bench.fail("harness: the register map rules give " + std::string(predicted ? "OKAY" : "SLVERR") + " for " +
                 tb::hex(entry.data) + " with strobes " + std::to_string(entry.strobe) + " to " + tb::hex(entry.address));
    refused += entry.accepted ? 0 : 1;
    bench.write_register(entry.address, entry.data, entry.strobe);
    check_all("writing " + tb::hex(entry.data) + " with strobes " + std::to_string(entry.strobe) + " to " +
              tb::hex(entry.address));
  }
  for (uint32_t address : {0x01cu, 0x034u, 0x05cu, 0x280u, 0x800u, 0xffffcu})
    bench.host.read(address, tb::AXIL_SLVERR);
  bench.note(std::to_string(refused) + " of " + std::to_string(sizeof cases / sizeof cases[0]) + " writes refused");

  // a frame under the registers left by the accepted writes, then the usual set
  Texture texture(bench, 4);
  FrameRegisters registers = frame_setup(128, 16);
  bench.write_frame_registers(registers);
  bench.set_enable(true);
  for (int frame = 0; frame < 3; ++frame) bench.send_frame(scene(bench, texture, frame));
}

// buffers that end exactly at the top of the 4 GB space run with memory traffic, one 256 bytes higher or with a
// sum that wraps at 32 bits is a configuration error: passed through with no traffic at all
TNR_TEST(buffer_top) {
  const int width = 128;
  const int height = 16;
  Texture texture(bench, 4);
  FrameRegisters base = frame_setup(width, height);
  random_memory(bench);
  start(bench, base);
  int frame = 0;

  const uint64_t top = 1ull << 32;
  const uint32_t ref_span = (height - 1) * base.ref_pitch + 4 * width;
  const uint32_t mv_span = (height / 4 - 1) * base.mv_pitch;
  struct Case {
    const char *name;
    uint32_t address;
    uint32_t value;
    bool error;
  };
  const Case cases[] = {
      {"REF_BASE1 ending at the top", tb::REG_REF_BASE1, static_cast<uint32_t>(top - ref_span), false},
      {"REF_BASE1 256 bytes past the top", tb::REG_REF_BASE1, static_cast<uint32_t>(top - ref_span + 256), true},
      {"REF_BASE0 ending at the top", tb::REG_REF_BASE0, static_cast<uint32_t>(top - ref_span), false},
      {"REF_BASE0 wrapping far", tb::REG_REF_BASE0, 0xffffff00u, true},
      {"MV_BASE0 with its last row at the top", tb::REG_MV_BASE0, static_cast<uint32_t>(top - 256 - mv_span), false},
      {"MV_BASE0 with its last row past the top", tb::REG_MV_BASE0, static_cast<uint32_t>(top - mv_span), true},
      {"MV_BASE1 with its last row at the top", tb::REG_MV_BASE1, static_cast<uint32_t>(top - 256 - mv_span), false},
      {"MV_BASE1 wrapping far", tb::REG_MV_BASE1, 0xffffff00u, true},
      {"REF_PITCH whose product wraps at 32 bits", tb::REG_REF_PITCH, 0x20000000u, true},
      {"REF_PITCH equal to the line", tb::REG_REF_PITCH, 4 * width, false},
      {"REF_PITCH below the line", tb::REG_REF_PITCH, 4 * width - 256, true},
      {"MV_PITCH zero", tb::REG_MV_PITCH, 0, true},
  };
  for (const Case &entry : cases) {
    bench.write_register(entry.address, entry.value);
    if (entry.value == 0x20000000u) {
      bench.write_register(tb::REG_REF_BASE0, 0);
      bench.write_register(tb::REG_REF_BASE1, 0);
    }
    size_t bursts = bench.memory.bursts_taken();
    int frames = entry.error ? 1 : 3;
    for (int repeat = 0; repeat < frames; ++repeat) bench.send_frame(scene(bench, texture, frame++));
    settle(bench);
    size_t taken = bench.memory.bursts_taken() - bursts;
    uint32_t status = bench.read_register(tb::REG_STATUS);
    if (entry.error) {
      if (taken) bench.fail(std::string(entry.name) + ": " + std::to_string(taken) + " bursts in a frame with a configuration error");
      if (!(status & STATUS_CONFIG_ERROR)) bench.fail(std::string(entry.name) + ": STATUS " + tb::hex(status) + " without CONFIG_ERROR");
      if (!newest(bench).expected.config_error) bench.fail(std::string("model: ") + entry.name + " is no configuration error");
      expect_passed_from(bench, newest(bench), 0, entry.name);
    } else {
      if (!taken) bench.fail(std::string(entry.name) + ": no memory traffic");
      if (status & STATUS_CONFIG_ERROR) bench.fail(std::string(entry.name) + ": STATUS " + tb::hex(status) + " with CONFIG_ERROR");
      expect_passed_from(bench, newest(bench), height / 4, entry.name);
    }
    bench.clear_status(STATUS_CONFIG_ERROR);
    bench.write_frame_registers(base);
  }
  for (int repeat = 0; repeat < 3; ++repeat) bench.send_frame(scene(bench, texture, frame++));
}

// each change that drops the reference, written while the previous frame is still in flight: the next frame is
// passed through and the one after blended. Changes outside the layout, or undone before the frame start, keep it.
TNR_TEST(reference_validity) {
  Texture texture(bench, 4);
  FrameRegisters registers = frame_setup(128, 32);
  random_memory(bench);
  bench.source.set_random(bench.uniform(70, 100));
  start(bench, registers);
  int frame = 0;

  auto send = [&](bool valid, const std::string &after) {
    bench.send_frame(scene(bench, texture, frame++));
    wait_input_taken(bench);
    const tb::FrameRecord &record = newest(bench);
    if (record.expected.reference_valid != valid)
      bench.fail("model: frame " + std::to_string(record.index) + " after " + after + " has reference_valid " +
                 std::to_string(record.expected.reference_valid));
    uint32_t status = bench.read_register(tb::REG_STATUS);
    if (((status & tb::STATUS_REFERENCE_VALID) != 0) != valid)
      bench.fail("STATUS " + tb::hex(status) + " during frame " + std::to_string(record.index) + " after " + after +
                 ", REFERENCE_VALID " + (valid ? "1" : "0") + " expected");
    expect_passed_from(bench, record, valid ? static_cast<int>(record.registers.height / 4) : 0, after);
  };

  send(false, "the first frame");
  send(true, "the second frame");

  bench.write_register(tb::REG_PENALTY, 0x10203040);
  bench.write_register(tb::REG_BLEND_SHIFT, 0x304);
  bench.write_register(tb::REG_OUTPUT_DELAY, 500);
  bench.write_register(tb::REG_LUMA_WEIGHT + 8, 20);
  send(true, "changes outside the layout");

  bench.write_register(tb::REG_REF_BASE0, registers.ref_base[0] + 0x100000);
  bench.write_register(tb::REG_REF_BASE0, registers.ref_base[0]);
  send(true, "a base changed and restored");

  const std::pair<uint32_t, uint32_t> changes[] = {
      {tb::REG_WIDTH, 192},
      {tb::REG_HEIGHT, 24},
      {tb::REG_REF_PITCH, registers.ref_pitch + 256},
      {tb::REG_MV_PITCH, registers.mv_pitch + 256},
      {tb::REG_REF_BASE0, registers.ref_base[0] + 0x200000},
      {tb::REG_REF_BASE1, registers.ref_base[1] + 0x200000},
      {tb::REG_MV_BASE0, registers.mv_base[0] + 0x100000},
      {tb::REG_MV_BASE1, registers.mv_base[1] + 0x100000},
  };
  for (const auto &change : changes) {
    std::string what = "a change of " + tb::hex(change.first);
    bench.write_register(change.first, change.second);
    send(false, what);
    send(true, "the frame after " + what);
  }

  // a configuration error, then the layout of the frame before it
  uint32_t pitch = bench.shadow().ref_pitch;
  bench.write_register(tb::REG_REF_PITCH, 256);
  send(false, "a configuration error");
  bench.write_register(tb::REG_REF_PITCH, pitch);
  send(false, "a frame with a configuration error");
  send(true, "the frame after a good frame");

  // a soft reset between frames
  settle(bench);
  bench.write_register(tb::REG_CTRL, tb::CTRL_ENABLE | tb::CTRL_SOFT_RESET);
  bench.tick(20);
  bench.write_register(tb::REG_CTRL, tb::CTRL_ENABLE);
  bench.tick_until([&] { return !bench.memory.in_soft_reset(); }, LIMIT, "the soft reset to end");
  send(false, "a soft reset");
  send(true, "the frame after a soft reset");

  // a fall and rise of CTRL.ENABLE between frames
  settle(bench);
  bench.set_enable(false);
  bench.set_enable(true);
  send(false, "a rise of CTRL.ENABLE");
  send(true, "the frame after a rise of CTRL.ENABLE");
  send(true, "two frames after a rise of CTRL.ENABLE");
}

// a soft reset with reads and writes in flight and a beat held on m_axis. The seed decides whether the bit is cleared
// at once, so that the drain ends the reset, or held past the drain, so that the write of 0 ends it. An AXI4-Lite
// write and the next frame's first beat are offered in the first cycle after the reset.
TNR_TEST(soft_reset_drain) {
  const int width = 256;
  const int height = 32;
  Texture texture(bench, 4);
  FrameRegisters registers = frame_setup(width, height);
  int latency = bench.uniform(150, 350);
  set_memory(bench, latency, bench.uniform(0, 60), bench.uniform(40, 80));
  bench.source.set_random(bench.uniform(80, 100));
  start(bench, registers);
  for (int frame = 0; frame < 3; ++frame) bench.send_frame(scene(bench, texture, frame));

  // frame 2 reads while frame 1 is sent and written
  const auto &frames = bench.board.frames();
  size_t cut_at = static_cast<size_t>(bench.uniform(40, width / 4 * height - 40));
  bench.tick_until([&] { return frames.size() >= 2 && frames[1].received.size() >= cut_at; }, LIMIT,
                   "frame 1 to be partly sent");
  bench.tick_until([&] { return bench.memory.reads_outstanding() > 0 && bench.memory.writes_outstanding() > 0; }, 100000,
                   "reads and writes in flight");
  bench.sink.hold(true);
  Beat held;
  bench.on_cycle = [&] {
    if (bench.sink.offered()) held = bench.sink.fired_beat();
  };
  bench.tick();
  bench.tick_until([&] { return bench.sink.offered(); }, LIMIT, "a beat on m_axis");
  if (bench.memory.reads_outstanding() + bench.memory.writes_outstanding() == 0)
    bench.fail("no read or write in flight at the soft reset");
  bench.note(std::to_string(bench.memory.reads_outstanding()) + " reads and " +
             std::to_string(bench.memory.writes_outstanding()) + " writes in flight at the soft reset, " +
             std::to_string(frames[1].received.size()) + " beats of frame 1 sent");
  size_t started = frames.size();

  // no input accepted while the block is in its soft reset
  bench.on_cycle = [&] {
    if (bench.memory.in_soft_reset() && bench.source.tready())
      bench.fail("s_axis_tready high during the soft reset");
  };
  bench.host.set_valid_delay(0);
  bench.write_register(tb::REG_CTRL, tb::CTRL_ENABLE | tb::CTRL_SOFT_RESET);
  bool hold_bit = bench.chance(50);
  if (hold_bit) {
    bench.tick_until([&] { return bench.memory.idle(); }, LIMIT, "the drain of the soft reset");
    bench.tick(bench.uniform(1, 50));
    uint32_t status = bench.read_register(tb::REG_STATUS);
    if (!(status & tb::STATUS_RESET_ACTIVE))
      bench.fail("STATUS " + tb::hex(status) + " with CTRL.SOFT_RESET set, RESET_ACTIVE expected");
  }
  tb::HostOpPtr clear = bench.post_register_write(tb::REG_CTRL, tb::CTRL_ENABLE);
  tb::HostOpPtr poll;
  bench.tick_until(
      [&] {
        if (poll && poll->done) {
          if (!(poll->read_data & tb::STATUS_RESET_ACTIVE) && bench.memory.in_soft_reset())
            bench.fail("STATUS.RESET_ACTIVE clear while read beats or write responses were outstanding");
          poll.reset();
        }
        if (!bench.memory.in_soft_reset() && clear->done) return true;
        if (!poll) poll = bench.host.post_read(tb::REG_STATUS);
        return false;
      },
      LIMIT, "the end of the soft reset");
  bench.note("soft reset ends " + std::to_string(bench.cycle() - bench.memory.soft_reset_exit_cycle()) +
             " cycles before the first access" + (hold_bit ? ", bit held past the drain" : ""));

  // a write and the first beat of the next frame offered at once
  uint32_t penalty = 0x01020304;
  uint64_t offered = bench.cycle();
  tb::HostOpPtr write = bench.post_register_write(tb::REG_PENALTY, penalty);
  bench.send_frame(scene(bench, texture, 3));
  uint64_t accepted = 0;
  int after_held = -1;
  bench.on_cycle = [&] {
    if (bench.source.fired() && !accepted) accepted = bench.cycle();
    if (!bench.sink.fired()) return;
    const Beat &beat = bench.sink.fired_beat();
    ++after_held;
    if (after_held == 0 && !(beat.data == held.data && beat.last == held.last && beat.user == held.user))
      bench.fail("the first m_axis beat after the soft reset is " + tb::describe(beat) + ", the beat on offer was " +
                 tb::describe(held));
    if (after_held == 1 && !beat.user) bench.fail("the second m_axis beat after the soft reset has no tuser");
  };
  bench.host.wait(write);
  if (bench.read_register(tb::REG_PENALTY) != penalty) bench.fail("PENALTY written in the first cycle after the soft reset reads back wrong");
  bench.tick_until([&] { return accepted != 0; }, LIMIT, "the first beat after the soft reset");
  bench.note("first s_axis beat taken " + std::to_string(accepted - offered) + " cycles after it was offered");
  bench.sink.hold(false);
  bench.tick_until([&] { return after_held >= 1; }, LIMIT, "the held beat and the next frame's first beat");
  bench.on_cycle = nullptr;

  size_t first_after = started;
  for (int frame = 4; frame < 7; ++frame) bench.send_frame(scene(bench, texture, frame));
  settle(bench);
  const auto &records = bench.board.frames();
  if (records.size() >= first_after + 4) {
    expect_passed_from(bench, records[first_after], 0, "the soft reset");
    expect_passed_from(bench, records[first_after + 1], height / 4, "the frame after the soft reset");
  } else {
    bench.fail(std::to_string(records.size() - first_after) + " frames after the soft reset, at least 4 expected");
  }
  check_frame_shapes(bench);
  bench.note(std::to_string(bench.memory.drained_beats()) + " W beats drained with wstrb zero");
}

// rst_n with reads, writes and m_axis in flight. A write of CTRL.ENABLE and the rest of the input wait at the ports
// from the cycle rst_n rises; no port is ready until the block has left reset.
TNR_TEST(reset_under_traffic) {
  const int width = 128;
  const int height = 32;
  Texture texture(bench, 4);
  FrameRegisters registers = frame_setup(width, height);
  set_memory(bench, bench.uniform(100, 300), bench.uniform(0, 50), bench.uniform(40, 90));
  start(bench, registers);
  for (int frame = 0; frame < 3; ++frame) bench.send_frame(scene(bench, texture, frame));
  const auto &frames = bench.board.frames();
  bench.tick_until(
      [&] {
        return frames.size() == 3 && bench.source.pending() > 0 && bench.memory.reads_outstanding() > 0 &&
               bench.memory.writes_outstanding() > 0;
      },
      LIMIT, "frame 2 in progress with reads and writes in flight");

  uint64_t rise = 0;
  uint64_t first_ready = 0;
  bench.on_cycle = [&] {
    auto &top = bench.top();
    bool ready = top.s_axis_tready || top.s_axil_awready || top.s_axil_wready || top.s_axil_arready;
    if (first_ready == 0 && ready) first_ready = bench.cycle();
  };
  bench.host.set_valid_delay(0);
  tb::HostOpPtr enable;
  tb::HostOpPtr status;
  bench.power_on_reset([&] {
    rise = bench.cycle();
    first_ready = 0;
    enable = bench.host.post_write(tb::REG_CTRL, tb::CTRL_ENABLE);
    status = bench.host.post_read(tb::REG_STATUS);
  });
  bench.host.wait(enable);
  bench.host.wait(status);
  bench.on_cycle = nullptr;
  if (first_ready != 0 && first_ready < rise + 3)
    bench.fail("a port was ready " + std::to_string(first_ready - rise) + " cycles after rst_n rose");
  bench.note("first ready " + std::to_string(first_ready - rise) + " cycles after rst_n rose");
  if (status->read_data & (tb::STATUS_RESET_ACTIVE | STATUS_READ_ERROR | STATUS_WRITE_ERROR | STATUS_CONFIG_ERROR))
    bench.fail("STATUS " + tb::hex(status->read_data) + " right after rst_n");

  // the rest of frame 2 is dropped as stray beats, then a frame under the reset values is a configuration error
  bench.send_frame(tb::picture_beats(render(bench, texture, 64, 16, 0, 0, 4.0)));
  settle(bench);
  bench.write_frame_registers(registers);
  for (int frame = 3; frame < 7; ++frame) bench.send_frame(scene(bench, texture, frame));
  settle(bench);
  const auto &records = bench.board.frames();
  size_t count = records.size();
  if (count >= 5) {
    expect_passed_from(bench, records[count - 4], 0, "a frame after a configuration error");
    expect_passed_from(bench, records[count - 3], height / 4, "the second good frame after rst_n");
  }
  check_frame_shapes(bench);
}

}  // namespace tests
}  // namespace tnr
}  // namespace fbd
