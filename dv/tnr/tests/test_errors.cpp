#include <algorithm>

#include "tnr_tests.h"

namespace fbd {
namespace tnr {
namespace tests {

namespace {

std::vector<Beat> frame_beats(Bench &bench, const Texture &texture, int width, int height, int frame) {
  return tb::picture_beats(render(bench, texture, width, height, 2 * frame, frame, 5.0));
}

// beats of one line, taken from a frame
std::vector<Beat> line_of(const std::vector<Beat> &beats, int width, int line) {
  auto first = beats.begin() + static_cast<long>(line * width / 4);
  return std::vector<Beat>(first, first + width / 4);
}

}  // namespace

// stray beats before the first frame, a short and a long line, a frame cut short by the next frame start, and
// lines past HEIGHT
TNR_TEST(framing_errors) {
  const int width = 128;
  const int height = 24;
  Texture texture(bench, 4);
  FrameRegisters registers = frame_setup(width, height);
  bench.source.set_random(90);
  set_memory(bench, 60, 30, 70);
  start(bench, registers);

  std::vector<Beat> stray = line_of(frame_beats(bench, texture, width, height, 0), width, 3);
  stray.resize(7);
  stray.back().last = true;
  bench.send_stray(stray);
  bench.send_frame(frame_beats(bench, texture, width, height, 0));

  // line 5 ends 9 beats early, line 11 runs 6 beats long
  std::vector<Beat> beats = frame_beats(bench, texture, width, height, 1);
  int beats_per_line = width / 4;
  std::vector<Beat> edited;
  for (int line = 0; line < height; ++line) {
    std::vector<Beat> part = line_of(beats, width, line);
    if (line == 5) {
      part.resize(static_cast<size_t>(beats_per_line - 9));
      part.back().last = true;
    }
    if (line == 11) {
      part.back().last = false;
      for (int extra = 0; extra < 6; ++extra) part.push_back(part[static_cast<size_t>(extra)]);
      part.back().last = true;
    }
    edited.insert(edited.end(), part.begin(), part.end());
  }
  bench.send_frame(edited);

  // nine lines and part of a tenth, then the next frame starts
  beats = frame_beats(bench, texture, width, height, 2);
  beats.resize(static_cast<size_t>(9 * beats_per_line + 5));
  bench.send_frame(beats);

  // three lines past HEIGHT before the next frame start
  beats = frame_beats(bench, texture, width, height, 3);
  std::vector<Beat> extra = frame_beats(bench, texture, width, height, 4);
  for (int line = 0; line < 3; ++line) {
    std::vector<Beat> part = line_of(extra, width, line);
    part.front().user = false;
    beats.insert(beats.end(), part.begin(), part.end());
  }
  bench.send_frame(beats);
  for (int frame = 4; frame < 6; ++frame) bench.send_frame(frame_beats(bench, texture, width, height, frame));
}

// a pitch below the line and a buffer that passes the top of the address space, each passed through with no
// memory traffic, then a good frame that still has no reference
TNR_TEST(config_error) {
  const int width = 128;
  const int height = 16;
  Texture texture(bench, 4);
  FrameRegisters registers = frame_setup(width, height);
  set_memory(bench, 60, 30, 70);
  start(bench, registers);
  bench.send_frame(frame_beats(bench, texture, width, height, 0));
  bench.send_frame(frame_beats(bench, texture, width, height, 1));
  bench.drain(1000000);

  bench.write_register(tb::REG_REF_PITCH, 256);
  bench.send_frame(frame_beats(bench, texture, width, height, 2));
  bench.drain(1000000);
  bench.write_register(tb::REG_REF_PITCH, registers.ref_pitch);
  bench.write_register(tb::REG_MV_BASE1, 0xffffff00u);
  bench.send_frame(frame_beats(bench, texture, width, height, 3));
  bench.drain(1000000);
  bench.write_register(tb::REG_MV_BASE1, registers.mv_base[1]);
  for (int frame = 4; frame < 7; ++frame) bench.send_frame(frame_beats(bench, texture, width, height, frame));
  bench.drain(1000000);

  const auto &frames = bench.board.frames();
  for (int frame : {2, 3})
    if (!frames[static_cast<size_t>(frame)].expected.config_error)
      bench.fail("model: frame " + std::to_string(frame) + " has no configuration error");
  for (int frame : {2, 3, 4})
    if (frames[static_cast<size_t>(frame)].expected.reference_valid)
      bench.fail("model: frame " + std::to_string(frame) + " has a valid reference");
}

// OUTPUT_DELAY well below the smallest safe value at the line rate: every output line is late and LATE_LINE is set
TNR_TEST(late_line) {
  const int width = 128;
  const int height = 16;
  Texture texture(bench, 4);
  FrameRegisters registers = frame_setup(width, height);
  uint64_t period = release_period(width, 0);
  registers.output_delay = static_cast<uint32_t>(period);
  bench.source.set_line_rate(period);
  set_memory(bench, 100, 30, 70);
  start(bench, registers);
  for (int frame = 0; frame < 3; ++frame)
    bench.send_frame(frame_beats(bench, texture, width, height, frame), frame ? 2 * period : 0);
  bench.drain(1000000);
  uint32_t status = bench.read_register(tb::REG_STATUS);
  if (!(status & STATUS_LATE_LINE)) bench.fail("STATUS.LATE_LINE clear " + tb::hex(status) + " with OUTPUT_DELAY of one line period");
}

}  // namespace tests
}  // namespace tnr
}  // namespace fbd
