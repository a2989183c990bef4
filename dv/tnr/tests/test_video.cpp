#include <algorithm>

#include "tnr_tests.h"

namespace fbd {
namespace tnr {
namespace tests {

namespace {

// cycles left to the fill on top of the specification's smallest safe OUTPUT_DELAY
constexpr uint32_t FILL_ALLOWANCE = 1000;
constexpr int BLANKING_LINES = 4;

// the 4K60 pattern scaled to a small frame: lines at a fixed period, exact release, no input stall
uint64_t line_rate_setup(Bench &bench, FrameRegisters &registers) {
  int width = static_cast<int>(registers.width);
  uint64_t period = release_period(width, FILL_ALLOWANCE);
  registers.output_delay = release_delay(width, period, FILL_ALLOWANCE);
  bench.source.set_line_rate(period);
  bench.checks.release = true;
  bench.checks.input_never_stalls = true;
  set_memory(bench, 300, 50, 70);
  bench.note("line period " + std::to_string(period) + " cycles, OUTPUT_DELAY " +
             std::to_string(registers.output_delay));
  return period;
}

int frame_height(Bench &bench) { return bench.config().range_y > 4 ? 48 : 32; }

}  // namespace

TNR_TEST(static_noise) {
  const int width = 256;
  const int height = frame_height(bench);
  Texture texture(bench, 4);
  FrameRegisters registers = frame_setup(width, height);
  uint64_t period = line_rate_setup(bench, registers);
  start(bench, registers);
  for (int frame = 0; frame < 6; ++frame)
    bench.send_frame(tb::picture_beats(render(bench, texture, width, height, 100, 40, 8.0)),
                     frame ? BLANKING_LINES * period : 0);
}

TNR_TEST(pan) {
  const int width = 256;
  const int height = frame_height(bench);
  Texture texture(bench, 4);
  FrameRegisters registers = frame_setup(width, height);
  uint64_t period = line_rate_setup(bench, registers);
  start(bench, registers);
  for (int frame = 0; frame < 6; ++frame)
    bench.send_frame(tb::picture_beats(render(bench, texture, width, height, 100 + 3 * frame, 40 + frame, 8.0)),
                     frame ? BLANKING_LINES * period : 0);
}

// no vertical blanking: the next frame's first lines arrive while the last block rows drain
TNR_TEST(line_rate_back_to_back) {
  const int width = 256;
  const int height = frame_height(bench);
  Texture texture(bench, 4);
  FrameRegisters registers = frame_setup(width, height);
  line_rate_setup(bench, registers);
  start(bench, registers);
  for (int frame = 0; frame < 5; ++frame)
    bench.send_frame(tb::picture_beats(render(bench, texture, width, height, 100 - 2 * frame, 40 + frame, 8.0)));
}

TNR_TEST(moving_object) {
  const int width = 192;
  const int height = 32;
  Texture background(bench, 3);
  Texture object(bench, 6);
  FrameRegisters registers = frame_setup(width, height);
  bench.source.set_random(70);
  bench.sink.set_random(80);
  set_memory(bench, 100, 50, 60);
  start(bench, registers);
  for (int frame = 0; frame < 6; ++frame) {
    Picture picture = render(bench, background, width, height, 0, 0, 3.0);
    paste(bench, picture, object, 20 + 6 * frame, 4 + 2 * frame, 40, 16, 3.0);
    bench.send_frame(tb::picture_beats(picture), 50);
  }
}

// pans of exactly RANGE_X and RANGE_Y in the four diagonal directions, two frames each, so the decided vectors
// sit at the range limits and their windows reach past every border
TNR_TEST(borders) {
  const int width = 192;
  const int height = frame_height(bench);
  const int range_y = bench.config().range_y;
  const int steps[4][2] = {{64, range_y}, {-64, -range_y}, {64, -range_y}, {-64, range_y}};
  Texture texture(bench, 5);
  FrameRegisters registers = frame_setup(width, height);
  set_memory(bench, 80, 40, 70);
  bench.source.set_random(90);
  start(bench, registers);
  int left = 300;
  int top = 100;
  for (int frame = 0; frame < 9; ++frame) {
    if (frame > 0) {
      left += steps[(frame - 1) / 2][0];
      top += steps[(frame - 1) / 2][1];
    }
    bench.send_frame(tb::picture_beats(render(bench, texture, width, height, left, top, 2.0)), 20);
  }
}

// whole lines of MAX_LINE pixels, the cache across its full width
TNR_TEST(wide) {
  const int width = bench.config().max_line;
  const int height = 16;
  Texture texture(bench, 4);
  FrameRegisters registers = frame_setup(width, height);
  set_memory(bench, 80, 40, 80);
  start(bench, registers);
  for (int frame = 0; frame < 3; ++frame)
    bench.send_frame(tb::picture_beats(render(bench, texture, width, height, 5 * frame, frame, 6.0)));
}

}  // namespace tests
}  // namespace tnr
}  // namespace fbd
