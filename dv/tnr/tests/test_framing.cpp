#include <algorithm>

#include "tnr_tests.h"

namespace fbd {
namespace tnr {
namespace tests {

namespace {

constexpr uint64_t INPUT_LIMIT = 2000000;

// every queued beat taken, so a register write now belongs to the next frame
void wait_input_taken(Bench &bench) {
  bench.tick_until([&] { return bench.source.pending() == 0; }, INPUT_LIMIT, "the queued frames to be taken");
}

void change_size(Bench &bench, FrameRegisters &registers, int width, int height) {
  wait_input_taken(bench);
  set_size(registers, width, height);
  bench.write_register(tb::REG_WIDTH, registers.width);
  bench.write_register(tb::REG_HEIGHT, registers.height);
  bench.write_register(tb::REG_REF_PITCH, registers.ref_pitch);
  bench.write_register(tb::REG_MV_PITCH, registers.mv_pitch);
}

// the specification requires these of the model too, so a miss is reported against the model
void expect_reference(Bench &bench, int frame, bool valid) {
  const auto &frames = bench.board.frames();
  if (frame >= static_cast<int>(frames.size())) {
    bench.fail("frame " + std::to_string(frame) + " never started");
    return;
  }
  if (frames[static_cast<size_t>(frame)].expected.reference_valid != valid)
    bench.fail("model: frame " + std::to_string(frame) + " has reference_valid " +
               (valid ? "0, 1" : "1, 0") + " expected from the reference validity rules");
}

std::vector<Beat> panned_frame(Bench &bench, const Texture &texture, int width, int height, int frame, int dx, int dy) {
  return tb::picture_beats(render(bench, texture, width, height, 64 + dx * frame, 32 + dy * frame, 6.0));
}

}  // namespace

TNR_TEST(width_not_64) {
  Texture texture(bench, 4);
  FrameRegisters registers = frame_setup(200, 16);
  bench.source.set_random(85);
  set_memory(bench, 60, 30, 70);
  start(bench, registers);
  for (int frame = 0; frame < 3; ++frame) bench.send_frame(panned_frame(bench, texture, 200, 16, frame, 2, 0), 10);
  change_size(bench, registers, 328, 24);
  for (int frame = 0; frame < 3; ++frame) bench.send_frame(panned_frame(bench, texture, 328, 24, frame, -3, 1), 10);
  bench.drain(INPUT_LIMIT);
  expect_reference(bench, 3, false);
  expect_reference(bench, 4, true);
}

TNR_TEST(height_16) {
  Texture texture(bench, 4);
  FrameRegisters registers = frame_setup(128, 16);
  set_memory(bench, 60, 30, 70);
  start(bench, registers);
  for (int frame = 0; frame < 5; ++frame) bench.send_frame(panned_frame(bench, texture, 128, 16, frame, 1, 1));
}

// a frame in progress completes after ENABLE falls, no frame starts while it is low, and the first frame after
// the rise has no reference
TNR_TEST(first_frame_after_enable) {
  Texture texture(bench, 4);
  FrameRegisters registers = frame_setup(128, 24);
  set_memory(bench, 60, 30, 70);
  bench.source.set_random(90);
  start(bench, registers);
  for (int frame = 0; frame < 3; ++frame) bench.send_frame(panned_frame(bench, texture, 128, 24, frame, 2, 1));
  bench.tick_until([&] { return bench.board.frames().size() == 3; }, INPUT_LIMIT, "the third frame to start");
  bench.set_enable(false);
  for (int frame = 3; frame < 6; ++frame) bench.send_frame(panned_frame(bench, texture, 128, 24, frame, 2, 1));
  bench.tick_until([&] { return bench.board.frames_done() == 3 && bench.memory.idle(); }, INPUT_LIMIT,
                   "the frame in progress to complete");
  bench.tick(2000);
  if (bench.board.frames().size() != 3) bench.fail("a frame started while CTRL.ENABLE was 0");
  uint32_t status = bench.read_register(tb::REG_STATUS);
  if (status & tb::STATUS_BUSY) bench.fail("STATUS.BUSY set " + tb::hex(status) + " with no frame in flight");
  bench.set_enable(true);
  bench.drain(INPUT_LIMIT);
  expect_reference(bench, 0, false);
  expect_reference(bench, 2, true);
  expect_reference(bench, 3, false);
  expect_reference(bench, 4, true);
}

TNR_TEST(back_to_back) {
  Texture texture(bench, 4);
  FrameRegisters registers = frame_setup(128, 32);
  bench.sink.set_random(90);
  set_memory(bench, 60, 30, 70);
  start(bench, registers);
  for (int frame = 0; frame < 6; ++frame) bench.send_frame(panned_frame(bench, texture, 128, 32, frame, -2, 1));
}

TNR_TEST(backpressure_mid_line) {
  Texture texture(bench, 4);
  FrameRegisters registers = frame_setup(256, 16);
  registers.output_delay = 1500;
  bench.sink.set_mid_line_stall(32, 150, 1);
  set_memory(bench, 60, 30, 70);
  start(bench, registers);
  for (int frame = 0; frame < 4; ++frame) bench.send_frame(panned_frame(bench, texture, 256, 16, frame, 2, 1));
}

TNR_TEST(size_change) {
  Texture texture(bench, 4);
  FrameRegisters registers = frame_setup(128, 32);
  bench.source.set_random(90);
  set_memory(bench, 60, 30, 70);
  start(bench, registers);
  const int sizes[4][2] = {{128, 32}, {192, 16}, {128, 32}, {64, 20}};
  int frame = 0;
  for (int size = 0; size < 4; ++size) {
    int width = sizes[size][0];
    int height = sizes[size][1];
    if (size > 0) change_size(bench, registers, width, height);
    for (int repeat = 0; repeat < 2; ++repeat, ++frame)
      bench.send_frame(panned_frame(bench, texture, width, height, frame, 1, 0));
  }
  // a new buffer base alone also drops the reference
  wait_input_taken(bench);
  bench.write_register(tb::REG_REF_BASE0, registers.ref_base[0] + 0x100000u);
  for (int repeat = 0; repeat < 2; ++repeat, ++frame)
    bench.send_frame(panned_frame(bench, texture, 64, 20, frame, 1, 0));
  bench.drain(INPUT_LIMIT);
  for (int first : {2, 4, 6, 8}) expect_reference(bench, first, false);
  for (int second : {1, 3, 5, 7, 9}) expect_reference(bench, second, true);
}

TNR_TEST(random) {
  const int max_width = std::min(bench.config().max_line, 320);
  Texture texture(bench, bench.uniform(1, 8));
  int width = 8 * bench.uniform(8, max_width / 8);
  int height = 4 * bench.uniform(4, 10);
  FrameRegisters registers = frame_setup(width, height);
  registers.output_delay = bench.random(3000);
  bench.source.set_random(bench.uniform(50, 100));
  bench.sink.set_random(bench.uniform(50, 100));
  int latency = bench.uniform(20, 400);
  set_memory(bench, latency, bench.uniform(0, latency / 2), bench.uniform(30, 100));
  bench.note("first frame " + std::to_string(width) + "x" + std::to_string(height) + ", read latency " +
             std::to_string(latency));

  // now and then one failing read burst and one failing write burst, at fixed addresses whatever the frame size
  if (bench.chance(40)) {
    uint32_t read_address = registers.ref_base[bench.random(2)] + 0x100 * bench.random(64);
    uint32_t write_address = registers.ref_base[bench.random(2)] + 0x100 * bench.random(64);
    bench.memory.set_error_rule([=](uint32_t address, bool write) {
      return address == (write ? write_address : read_address);
    });
    bench.note("errors on reads at " + tb::hex(read_address) + " and writes at " + tb::hex(write_address));
  }
  start(bench, registers);

  int left = 0;
  int top = 0;
  int dx = bench.uniform(-8, 8);
  int dy = bench.uniform(-3, 3);
  for (int frame = 0; frame < 6; ++frame) {
    if (frame > 0 && bench.chance(30)) {
      wait_input_taken(bench);
      if (bench.chance(40)) {
        width = 8 * bench.uniform(8, max_width / 8);
        height = 4 * bench.uniform(4, 10);
        change_size(bench, registers, width, height);
      }
      bench.write_register(tb::REG_PENALTY, bench.random(1u << 30) & 0x3f3f3f3fu);
      bench.write_register(tb::REG_BLEND_SHIFT, bench.random(8) | (bench.random(5) << 8));
      int knee = bench.uniform(0, 20);
      for (int entry = 0; entry < TABLE_ENTRIES; ++entry) {
        int weight = entry <= knee ? 64 - knee : std::max(0, 64 - knee - 3 * (entry - knee));
        bench.write_register(tb::REG_LUMA_WEIGHT + 4 * static_cast<uint32_t>(entry), static_cast<uint32_t>(weight));
      }
      dx = bench.uniform(-8, 8);
      dy = bench.uniform(-3, 3);
    }
    left += dx;
    top += dy;
    Picture picture = bench.chance(15) ? random_picture(bench, width, height)
                                       : render(bench, texture, width, height, left, top, bench.uniform(0, 10));
    std::vector<Beat> beats = tb::picture_beats(picture);

    // a line cut short or run long now and then
    if (bench.chance(15)) {
      size_t line = bench.random(static_cast<uint32_t>(height));
      size_t beats_per_line = static_cast<size_t>(width / 4);
      auto end = beats.begin() + static_cast<long>((line + 1) * beats_per_line);
      if (bench.chance(50)) {
        size_t cut = 1 + bench.random(static_cast<uint32_t>(beats_per_line - 1));
        beats.erase(end - static_cast<long>(cut), end);
        beats[(line + 1) * beats_per_line - cut - 1].last = true;
      } else {
        Beat extra = *(end - 1);
        (end - 1)->last = false;
        beats.insert(end, 1 + bench.random(4), extra);
      }
    }
    bench.send_frame(beats, bench.random(400));
  }
}

// read errors on one reference line and one motion field row, and write errors on one line of the other buffer
TNR_TEST(memory_errors) {
  Texture texture(bench, 4);
  FrameRegisters registers = frame_setup(128, 32);
  set_memory(bench, 80, 40, 70);
  uint32_t read_line = registers.ref_base[0] + 13 * registers.ref_pitch;
  uint32_t read_row = registers.mv_base[1] + 5 * registers.mv_pitch;
  uint32_t write_line = registers.ref_base[1] + 22 * registers.ref_pitch + 256;
  bench.memory.set_error_rule([=](uint32_t address, bool write) {
    if (write) return address == write_line;
    return address == read_line || address == read_row;
  });
  start(bench, registers);
  for (int frame = 0; frame < 5; ++frame) bench.send_frame(panned_frame(bench, texture, 128, 32, frame, 1, 1));
}

// a soft reset while a frame is half sent on m_axis and its reads and writes are in flight. The next frame's first
// beat waits on s_axis through the reset, so it is taken in the first cycle the block is ready again.
TNR_TEST(soft_reset) {
  Texture texture(bench, 4);
  FrameRegisters registers = frame_setup(128, 32);
  set_memory(bench, 200, 60, 60);
  start(bench, registers);
  for (int frame = 0; frame < 2; ++frame) bench.send_frame(panned_frame(bench, texture, 128, 32, frame, 1, 1));
  wait_input_taken(bench);
  const auto &frames = bench.board.frames();
  bench.tick_until([&] { return frames.size() == 2 && frames[1].received.size() >= 400; }, INPUT_LIMIT,
                   "frame 1 to be half sent");

  bench.write_register(tb::REG_CTRL, tb::CTRL_ENABLE | tb::CTRL_SOFT_RESET);
  bench.send_frame(panned_frame(bench, texture, 128, 32, 2, 1, 1));
  uint32_t status = bench.read_register(tb::REG_STATUS);
  if (!(status & tb::STATUS_RESET_ACTIVE)) bench.fail("STATUS.RESET_ACTIVE clear " + tb::hex(status) + " during a soft reset");
  for (int cycle = 0; cycle < 200; ++cycle) {
    bench.tick();
    if (bench.source.tready()) bench.fail("s_axis_tready high while CTRL.SOFT_RESET is set");
  }
  bench.write_register(tb::REG_CTRL, tb::CTRL_ENABLE);
  bench.tick_until([&] { return frames.size() == 3; }, INPUT_LIMIT, "the first frame after the soft reset");
  status = bench.read_register(tb::REG_STATUS);
  if (status & tb::STATUS_RESET_ACTIVE) bench.fail("STATUS.RESET_ACTIVE set " + tb::hex(status) + " after a frame started");

  for (int frame = 3; frame < 6; ++frame) bench.send_frame(panned_frame(bench, texture, 128, 32, frame, 1, 1));
  bench.drain(INPUT_LIMIT);
  expect_reference(bench, 2, false);
  expect_reference(bench, 3, true);
  bench.note(std::to_string(bench.memory.drained_beats()) + " W beats drained with wstrb zero");
}

// rst_n while a frame is half sent and the next one arrives. The rest of the frame in progress waits on s_axis and
// is dropped as stray beats once the block is enabled again, and a register read is offered in the first cycle
// after rst_n rises.
TNR_TEST(reset_mid_traffic) {
  Texture texture(bench, 4);
  FrameRegisters registers = frame_setup(128, 32);
  set_memory(bench, 150, 50, 60);
  start(bench, registers);
  for (int frame = 0; frame < 3; ++frame) bench.send_frame(panned_frame(bench, texture, 128, 32, frame, 1, 1));
  const auto &frames = bench.board.frames();
  bench.tick_until([&] { return frames.size() == 3 && frames[1].received.size() >= 300; }, INPUT_LIMIT,
                   "frame 1 to be half sent");

  tb::HostOpPtr read;
  bench.power_on_reset([&] { read = bench.host.post_read(tb::REG_WIDTH); });
  bench.host.wait(read);
  if (read->read_data != 64) bench.fail("WIDTH reads " + tb::hex(read->read_data) + " after rst_n, 64 expected");
  if (bench.read_register(tb::REG_FRAME_COUNT) != 0) bench.fail("FRAME_COUNT not cleared by rst_n");

  bench.write_frame_registers(registers);
  bench.set_enable(true);
  for (int frame = 3; frame < 6; ++frame) bench.send_frame(panned_frame(bench, texture, 128, 32, frame, 1, 1));
  bench.drain(INPUT_LIMIT);
  expect_reference(bench, 3, false);
  expect_reference(bench, 4, true);
}

}  // namespace tests
}  // namespace tnr
}  // namespace fbd
