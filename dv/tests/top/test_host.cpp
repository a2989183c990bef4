#include <cstdio>

#include "fbd_model.h"
#include "Vfbd_top.h"
#include "top_tests.h"

namespace fbd {
namespace top {

namespace {

Config model_config(const tb::BuildConfig &config) {
  Config result;
  result.lanes = config.lanes;
  result.win_rows = config.win_rows;
  result.max_line = config.max_line;
  result.has_data_memory = true;
  return result;
}

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

void expect_value(Bench &bench, const std::string &what, uint32_t expected, uint32_t seen) {
  if (expected != seen) bench.fail(what + ": expected " + hex(expected) + ", seen " + hex(seen));
}

// one line of LANES pixels in one component, the frame's first line
std::vector<StreamBeat> one_line(Bench &bench) {
  return tb::make_lines(random_lines(bench, 1, bench.config().lanes, 16), 1, true);
}

Program small_stream_program() {
  Program program;
  program.add(s_li(1, 7));
  program.add(s_addi(2, 1, -100));
  program.add(s_wff());
  program.add(s_pop(1));
  program.add(s_csrr(3, CSR_SCRATCH));
  program.add(0, v_add(2, 1, 1));
  program.add();
  program.add(s_push(2, true, true));
  program.add(s_halt());
  return program;
}

std::vector<std::pair<uint32_t, uint32_t>> small_stream_setup(Bench &bench) {
  uint32_t lanes = static_cast<uint32_t>(bench.config().lanes);
  return {{CSR_IN_FORMAT, 1}, {CSR_LINE_WIDTH, lanes}, {CSR_OUT_WIDTH, lanes}, {CSR_WFL_THRESHOLD, 0}};
}

}  // namespace

// rst_n released with host reads and a stream beat already waiting
TOP_TEST(reset_first_access) {
  const tb::BuildConfig &config = bench.config();
  bench.host.set_delays(0, 100);

  bench.set_rst_n(false);
  bench.tick(6);
  tb::HostOpPtr id = bench.host.post_read(CSR_ID);
  tb::HostOpPtr params = bench.host.post_read(CSR_PARAMS);
  tb::HostOpPtr scratch = bench.host.post_write(CSR_SCRATCH, 0x5a5a1234);
  uint64_t release = bench.cycle();
  bench.set_rst_n(true);
  bench.host.wait(id);
  bench.host.wait(params);
  bench.host.wait(scratch);
  bench.note("ID accepted " + std::to_string(id->accept_cycle - release) + " cycles after rst_n release");

  expect_value(bench, "ID", tb::model_reset_value(CSR_ID, config), id->read_data);
  expect_value(bench, "PARAMS", tb::model_reset_value(CSR_PARAMS, config), params->read_data);
  expect_value(bench, "SCRATCH after a write in the first cycle", 0x5a5a1234, bench.host.read(CSR_SCRATCH));
  expect_value(bench, "STATUS", tb::model_reset_value(CSR_STATUS, config), bench.host.read(CSR_STATUS));

  // program and input right after reset
  Program program = small_stream_program();
  Scenario scenario = make_scenario("reset_first_access", program);
  scenario.setup = small_stream_setup(bench);
  scenario.setup.push_back({CSR_SCRATCH, 0x5a5a1234});
  scenario.input = one_line(bench);
  tb::run_and_compare(bench, scenario);
}

// core soft reset: run ignored and no input accepted while held, run taken in the first cycle after
TOP_TEST(core_reset_first_access) {
  const tb::BuildConfig &config = bench.config();
  bench.host.set_delays(0, 100);

  Program program = small_stream_program();
  Scenario scenario = make_scenario("core_reset_first_access", program);
  scenario.setup = small_stream_setup(bench);
  scenario.input = one_line(bench);
  for (const auto &write : scenario.setup) bench.host.write(write.first, write.second);
  bench.load_program(scenario.program);
  bench.host.write(CSR_START_PC, 0);
  bench.host.write(CSR_IRQ_STATUS, 0xff);

  bench.host.write(CSR_CTRL, 1u << CTRL_CORE_RESET);
  uint32_t status = bench.host.read(CSR_STATUS);
  if (!(status & (1u << STATUS_CORE_RESET)) || !(status & (1u << STATUS_HALTED)))
    bench.fail("STATUS during core reset is " + hex(status) + ", core reset and halted bits expected");

  bench.source.enqueue(scenario.input);
  bench.trace.clear();
  bench.host.write(CSR_CTRL, (1u << CTRL_CORE_RESET) | (1u << CTRL_RUN));
  bench.host.write(HOST_IMEM_BASE, 0, Response::SlvErr);
  bench.tick(40);
  if (bench.source.sent() != 0) bench.fail("input beat accepted during core reset");
  if (!bench.trace.issues.empty()) bench.fail("bundle issued after a run command during core reset");
  expect_value(bench, "ID during core reset", tb::model_reset_value(CSR_ID, config), bench.host.read(CSR_ID));
  expect_value(bench, "PARAMS during core reset", tb::model_reset_value(CSR_PARAMS, config),
               bench.host.read(CSR_PARAMS));
  bench.host.write(CSR_ERROR_STATUS, 0xf);
  bench.host.write(CSR_IRQ_STATUS, 0xff);

  scenario.preloaded = true;
  scenario.launch = [](Bench &b) {
    b.host.write(CSR_CTRL, 0);
    while (b.host.read(CSR_STATUS) & (1u << STATUS_CORE_RESET)) {
    }
    b.host.write(CSR_CTRL, 1u << CTRL_RUN);
  };
  tb::run_and_compare(bench, scenario);
}

// reset values, read-only and unmapped offsets, byte strobes, against the model
TOP_TEST(register_access) {
  const tb::BuildConfig &config = bench.config();
  Model model(model_config(config));

  auto check_read = [&](uint32_t offset) {
    uint32_t expected = model.host_read(offset);
    Response response = model.host_error() ? Response::SlvErr : Response::Okay;
    uint32_t seen = bench.host.read(offset, response);
    if (offset == CSR_CYCLE_LO || offset == CSR_STREAM_STATUS) return;
    expect_value(bench, "read of " + hex(offset), expected, seen);
  };
  auto check_write = [&](uint32_t offset, uint32_t value, uint8_t strobe) {
    model.host_write(offset, value, strobe);
    Response response = model.host_error() ? Response::SlvErr : Response::Okay;
    bench.host.write(offset, value, response, strobe);
  };

  for (uint32_t offset = 0; offset < 0x100; offset += 4) check_read(offset);
  for (uint32_t offset = 0x400; offset < 0x600; offset += 4) check_read(offset);
  for (uint32_t offset : {0x3fcu, 0x600u, 0x604u, 0x800u, 0xffcu, 0x1000u, 0x8000u, 0x18000u, 0x42000u, 0x4fffcu,
                          0x60000u, 0xffffcu})
    bench.host.read(offset, Response::SlvErr);

  // data memory and its aliases, written before they are read because the memory is not reset
  for (uint32_t offset : {0x20000u, 0x3effcu, 0x3f000u, 0x3f004u, 0x3fffcu}) {
    check_write(offset, static_cast<uint32_t>(bench.rng()()), 0xf);
    check_read(offset);
  }
  check_write(0x20000, 0xffffffff, static_cast<uint8_t>(1 + bench.random(14)));
  check_read(0x20000);
  check_write(CSR_HOST_FAA_ADDEND, 0x01020304, 0x5);
  for (uint32_t offset : {0x40000u, 0x41000u, 0x41004u, 0x40004u, 0x41ffcu, 0x40ffcu}) check_read(offset);
  for (uint32_t offset : {0x3f000u, 0x3f004u, 0x3fffcu}) check_read(offset);
  for (uint32_t offset : {0x50000u, 0x507fcu}) check_read(offset);

  const uint32_t writable[] = {CSR_START_PC,   CSR_IRQ_ENABLE, CSR_SCRATCH,  CSR_IN_FORMAT,
                               CSR_LINE_WIDTH, CSR_WFL_THRESHOLD, CSR_OUT_WIDTH, CSR_MOD_BASE,
                               CSR_MOD_SIZE,   CSR_ERROR_STATUS, CSR_IRQ_STATUS, CSR_HOST_FAA_ADDEND};
  for (int round = 0; round < 4; ++round) {
    for (uint32_t offset : writable) {
      uint8_t strobe = round == 0 ? 0xf : static_cast<uint8_t>(bench.random(16));
      check_write(offset, static_cast<uint32_t>(bench.rng()()), strobe);
      check_read(offset);
    }
    for (int index = 0; index < 24; ++index) {
      uint32_t offset = 0x400 + 4 * bench.random(128);
      check_write(offset, static_cast<uint32_t>(bench.rng()()), static_cast<uint8_t>(bench.random(16)));
      check_read(offset);
    }
  }

  // read-only and unmapped writes leave everything unchanged
  for (uint32_t offset : {CSR_ID, CSR_PARAMS, CSR_STATUS, CSR_PC, CSR_CAUSE, CSR_ERROR_PC, CSR_CYCLE_LO,
                          CSR_CYCLE_HI, CSR_LINE_CYCLES, CSR_STREAM_STATUS, 0x03cu, 0x080u, 0x0c0u, 0x0e0u,
                          0x0f4u, 0x600u, 0x40000u, 0x41ffcu, 0x50000u})
    check_write(offset, 0xffffffff, 0xf);
  check_read(0x3f000);
  check_read(0x3fffc);
  for (uint32_t offset = 0; offset < 0x60; offset += 4) check_read(offset);

  // CYCLE_HI holds what the last CYCLE_LO read latched
  bench.host.read(CSR_CYCLE_LO);
  expect_value(bench, "CYCLE_HI", 0, bench.host.read(CSR_CYCLE_HI));
  uint32_t first = bench.host.read(CSR_CYCLE_LO);
  bench.tick(50);
  uint32_t second = bench.host.read(CSR_CYCLE_LO);
  if (second - first < 50) bench.fail("CYCLE_LO advanced by " + std::to_string(second - first) + " in 50 cycles");
}

// instruction memory window: staging, read back, and refusal while running
TOP_TEST(imem_window) {
  const tb::BuildConfig &config = bench.config();
  bench.host.set_delays(2, 80);
  std::vector<Bundle> image(96);
  for (Bundle &b : image)
    for (uint32_t &word : b.word) word = static_cast<uint32_t>(bench.rng()());
  uint32_t first = 2048 - 48;
  bench.load_program(std::vector<Bundle>(image.begin(), image.begin() + 48), 0);
  bench.load_program(std::vector<Bundle>(image.begin() + 48, image.end()), first);
  for (uint32_t index = 0; index < 96; ++index) {
    uint32_t address = index < 48 ? index : first + index - 48;
    for (uint32_t word = 0; word < 4; ++word)
      expect_value(bench, "bundle " + std::to_string(address) + " word " + std::to_string(word),
                   image[index].word[word], bench.host.read(HOST_IMEM_BASE + 16 * address + 4 * word));
  }

  // words 0 to 2 are staged until word 3 arrives
  bench.host.write(HOST_IMEM_BASE + 16 * 5 + 0, 0x11111111);
  bench.host.write(HOST_IMEM_BASE + 16 * 5 + 4, 0x22222222);
  bench.host.write(HOST_IMEM_BASE + 16 * 5 + 8, 0x33333333);
  expect_value(bench, "staged word 0", image[5].word[0], bench.host.read(HOST_IMEM_BASE + 16 * 5));
  bench.host.write(HOST_IMEM_BASE + 16 * 5 + 12, 0x44444444);
  expect_value(bench, "word 0 after word 3", 0x11111111, bench.host.read(HOST_IMEM_BASE + 16 * 5));
  expect_value(bench, "word 2 after word 3", 0x33333333, bench.host.read(HOST_IMEM_BASE + 16 * 5 + 8));

  // a program that waits in wff for a frame that never comes
  Program program;
  program.add(s_li(1, 3));
  program.add(s_wff());
  program.add(s_halt());
  bench.load_program(program.bundles(), 0);
  bench.host.write(CSR_ERROR_STATUS, 0xf);
  bench.start(0);
  bench.tick(30);
  bench.host.write(HOST_IMEM_BASE + 16 * 1 + 12, 0xdeadbeef, Response::SlvErr);
  bench.host.read(HOST_IMEM_BASE + 16 * 1, Response::SlvErr);
  uint32_t error_status = bench.host.read(CSR_ERROR_STATUS);
  if (!(error_status & (1u << ERROR_IMEM_WRITE))) bench.fail("ERROR_STATUS.IMEM_ACCESS not set: " + hex(error_status));
  uint32_t irq_status = bench.host.read(CSR_IRQ_STATUS);
  if (!(irq_status & (1u << IRQ_IMEM_ERROR))) bench.fail("IRQ_STATUS imem bit not set: " + hex(irq_status));
  uint32_t status = bench.host.read(CSR_STATUS);
  if (!(status & (1u << STATUS_RUNNING)) || !(status & (1u << STATUS_WAITING)))
    bench.fail("STATUS while waiting in wff is " + hex(status));

  // host halt, then the window works again and holds the program unchanged
  bench.host.write(CSR_CTRL, 1u << CTRL_HALT);
  bench.wait_halted(1000);
  expect_value(bench, "PC after host halt", 0, bench.host.read(CSR_PC));
  Bundle wff = program.bundles()[1];
  expect_value(bench, "bundle 1 word 3 after refused write", wff.word[3], bench.host.read(HOST_IMEM_BASE + 16 + 12));
  bench.host.write(HOST_IMEM_BASE + 16 * 2 + 12, 0);
  bench.host.write(CSR_ERROR_STATUS, 0xf);
  expect_value(bench, "ERROR_STATUS after clear", 0, bench.host.read(CSR_ERROR_STATUS));
  (void)config;
}

}  // namespace top
}  // namespace fbd
