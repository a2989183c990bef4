#include "tnr_tests.h"

namespace fbd {
namespace tnr {
namespace tests {

namespace {

void check_read(Bench &bench, uint32_t address) {
  uint32_t expected = 0;
  uint32_t seen = bench.read_register(address);
  if (bench.register_value(address, expected) && seen != expected)
    bench.fail("register " + tb::hex(address) + " reads " + tb::hex(seen) + ", " + tb::hex(expected) + " expected");
}

}  // namespace

// reset values, range refusals, merged strobes, read-only and unmapped addresses, then the frame-done interrupt
TNR_TEST(registers) {
  bench.power_on_reset();
  const uint32_t max_line = static_cast<uint32_t>(bench.config().max_line);

  for (uint32_t address : {tb::REG_CTRL, tb::REG_IRQ_ENABLE, tb::REG_WIDTH, tb::REG_HEIGHT, tb::REG_OUTPUT_DELAY,
                           tb::REG_PENALTY, tb::REG_BLEND_SHIFT, tb::REG_REF_BASE0, tb::REG_REF_BASE1,
                           tb::REG_REF_PITCH, tb::REG_MV_BASE0, tb::REG_MV_BASE1, tb::REG_MV_PITCH,
                           tb::REG_LUMA_WEIGHT, tb::REG_CHROMA_WEIGHT + 124, tb::REG_SAD_FACTOR + 60})
    check_read(bench, address);
  for (uint32_t address : {tb::REG_STATUS, tb::REG_FRAME_COUNT, tb::REG_READ_ERROR_ADDRESS, tb::REG_WRITE_ERROR_ADDRESS}) {
    uint32_t value = bench.read_register(address);
    if (value != 0) bench.fail("register " + tb::hex(address) + " reads " + tb::hex(value) + " after reset, 0 expected");
  }

  // values on both sides of every field limit, each read back
  const std::pair<uint32_t, uint32_t> writes[] = {
      {tb::REG_CTRL, 4},
      {tb::REG_IRQ_ENABLE, 0x80},
      {tb::REG_WIDTH, 60},
      {tb::REG_WIDTH, 132},
      {tb::REG_WIDTH, max_line + 8},
      {tb::REG_WIDTH, 0x10000 | 128},
      {tb::REG_WIDTH, 128},
      {tb::REG_WIDTH, max_line},
      {tb::REG_HEIGHT, 12},
      {tb::REG_HEIGHT, 18},
      {tb::REG_HEIGHT, 8196},
      {tb::REG_HEIGHT, 8192},
      {tb::REG_OUTPUT_DELAY, 0x1000000},
      {tb::REG_OUTPUT_DELAY, 0xffffff},
      {tb::REG_PENALTY, 0xffffffff},
      {tb::REG_BLEND_SHIFT, 0x10},
      {tb::REG_BLEND_SHIFT, 0x1000},
      {tb::REG_BLEND_SHIFT, 0xf0f},
      {tb::REG_REF_BASE0, 0x12345680},
      {tb::REG_REF_BASE0, 0x12345600},
      {tb::REG_MV_PITCH, 0x110},
      {tb::REG_MV_PITCH, 0x100},
      {tb::REG_LUMA_WEIGHT + 8, 65},
      {tb::REG_LUMA_WEIGHT + 8, 64},
      {tb::REG_SAD_FACTOR + 124, 0x80},
      {tb::REG_SAD_FACTOR + 124, 0},
      {tb::REG_FRAME_COUNT, 1},
      {tb::REG_PARAMS, 0},
      {tb::REG_READ_ERROR_ADDRESS, 0},
      {0x01c, 0},
      {0x05c, 0},
      {0x280, 0},
      {0xffffc, 0},
  };
  for (const auto &write : writes) {
    bench.write_register(write.first, write.second);
    check_read(bench, write.first);
  }
  for (uint32_t address : {0x01cu, 0x034u, 0x280u, 0x400u}) bench.read_register(address);

  // the strobes merge before the range check
  bench.write_register(tb::REG_WIDTH, 256);
  bench.write_register(tb::REG_WIDTH, 0x48, 0x1);
  check_read(bench, tb::REG_WIDTH);
  bench.write_register(tb::REG_WIDTH, 0x01, 0x1);
  check_read(bench, tb::REG_WIDTH);
  bench.write_register(tb::REG_OUTPUT_DELAY, 0x00ab0000, 0x4);
  check_read(bench, tb::REG_OUTPUT_DELAY);
  bench.write_register(tb::REG_OUTPUT_DELAY, 0x01000000, 0x8);
  check_read(bench, tb::REG_OUTPUT_DELAY);
  uint32_t params = bench.read_register(tb::REG_PARAMS);
  bench.note("PARAMS " + tb::hex(params));

  // a frame-done interrupt raised, cleared by the host, and raised again
  Texture texture(bench, 4);
  FrameRegisters registers = frame_setup(128, 16);
  bench.write_frame_registers(registers);
  bench.write_register(tb::REG_IRQ_ENABLE, STATUS_FRAME_DONE);
  bench.set_enable(true);
  if (bench.irq()) bench.fail("irq high before any frame");
  bench.send_frame(tb::picture_beats(render(bench, texture, 128, 16, 0, 0, 4.0)));
  bench.drain(1000000);
  bench.tick(4);
  if (!bench.irq()) bench.fail("irq low after a frame completed with FRAME_DONE enabled");
  bench.clear_status(tb::STATUS_STICKY_MASK);
  bench.tick(4);
  if (bench.irq()) bench.fail("irq high after STATUS.FRAME_DONE was cleared");
  bench.send_frame(tb::picture_beats(render(bench, texture, 128, 16, 1, 0, 4.0)));
}

}  // namespace tests
}  // namespace tnr
}  // namespace fbd
