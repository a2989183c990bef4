#include <algorithm>
#include <cstdio>

#include "fbd_model.h"
#include "Vfbd_top.h"
#include "top_tests.h"

namespace fbd {
namespace top {

namespace {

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

// one frame line of MAX_LINE pixels through pop, subtract and push, under the reset values of the stream registers
Program full_line_program(int words) {
  Program program;
  program.add(s_wff());
  program.add(s_li(1, words - 1), v_bcasti(3, 0x0011));
  program.nops(2);
  program.add(s_wfl());
  uint32_t word_loop = program.add();
  program.nops(2);
  program.add(s_pop(1));
  program.add(0, v_sub(2, 1, 3));
  program.add();
  uint32_t word_end = program.add(s_push(2));
  program.add(s_pop(1));
  program.add(0, v_sub(2, 1, 3));
  program.add();
  program.add(s_push(2, true));
  program.add(s_halt());
  program.set_scalar(word_loop, s_loopr(1, word_end));
  return program;
}

// cycles from the handshake of a host op to the first cycle of its response
uint64_t response_latency(const tb::HostOpPtr &op) { return op->response_cycle - (op->accept_cycle - 1); }

// ticks until every op is answered and the cycle is reached; returns the cycle of the first input handshake
uint64_t tick_watching_input(Bench &bench, const std::vector<tb::HostOpPtr> &ops, uint64_t until) {
  uint64_t first_input = 0;
  size_t sent = bench.source.sent();
  auto finished = [&] {
    for (const tb::HostOpPtr &op : ops)
      if (!op->done) return false;
    return bench.cycle() >= until;
  };
  uint64_t end = bench.cycle() + 2000;
  while (!finished()) {
    if (bench.cycle() > end) {
      bench.fail("host ops around the core reset release never finished");
      throw tb::TestAbort("core reset release");
    }
    bench.tick();
    if (first_input == 0 && bench.source.sent() != sent) first_input = bench.cycle() - 1;
  }
  return first_input;
}

}  // namespace

// rst_n released with a stream beat, a host read and a host write offered in its first cycle
TOP_TEST(reset_stream_first_cycle) {
  const tb::BuildConfig &config = bench.config();
  Scenario scenario = make_scenario("reset_stream_first_cycle", full_line_program(config.max_line / config.lanes));
  scenario.input = tb::make_lines(random_lines(bench, 1, config.max_line, 16), 1, true);
  scenario.preloaded = true;
  bench.host.set_delays(0, 100);

  bench.set_rst_n(false);
  bench.tick(6);
  bench.source.enqueue(scenario.input);
  tb::HostOpPtr status = bench.host.post_read(CSR_STATUS);
  tb::HostOpPtr scratch = bench.host.post_write(CSR_SCRATCH, 0x600dcafe);
  uint64_t release = bench.cycle();
  bench.set_rst_n(true);
  bench.tick_until([&] { return bench.source.sent() != 0; }, 1000, "the first input beat after rst_n");
  bench.note("first input beat taken " + std::to_string(bench.cycle() - 1 - release) + " cycles after the release");
  bench.host.wait(status);
  bench.host.wait(scratch);
  expect_value(bench, "STATUS read from the first cycle", tb::model_reset_value(CSR_STATUS, config), status->read_data);
  expect_value(bench, "SCRATCH written from the first cycle", 0x600dcafe, bench.host.read(CSR_SCRATCH));
  if (bench.top().irq) bench.fail("irq high after rst_n");

  // the beats taken before the program was there are the start of its line
  bench.load_program(scenario.program);
  tb::run_and_compare(bench, scenario);
}

// Core soft reset released with a stream beat offered throughout, and a run command and an instruction memory
// read placed at the last cycle of the reset and at the first cycle after it.
TOP_TEST(core_reset_first_cycle) {
  bench.host.set_delays(0, 100);
  Program program = small_stream_program();
  Scenario scenario = make_scenario("core_reset_first_cycle", program);
  scenario.setup = small_stream_setup(bench);
  scenario.input = one_line(bench);
  scenario.preloaded = true;
  for (const auto &write : scenario.setup) bench.host.write(write.first, write.second);
  bench.load_program(scenario.program);
  bench.host.write(CSR_START_PC, 0);

  // response latencies of a register write and of an answered and a refused instruction memory read
  const uint32_t probe_address = HOST_IMEM_BASE + 16 * 3 + 4;
  const uint32_t probe_word = scenario.program[3].word[1];
  tb::HostOpPtr write_probe = bench.host.post_write(CSR_SCRATCH, 0);
  bench.host.wait(write_probe);
  tb::HostOpPtr read_probe = bench.host.post_read(probe_address);
  bench.host.wait(read_probe);
  bench.host.write(CSR_CTRL, 1u << CTRL_CORE_RESET);
  tb::HostOpPtr refused_probe = bench.host.post_read(probe_address, Response::SlvErr);
  bench.host.wait(refused_probe);
  bench.host.write(CSR_CTRL, 0);
  bench.tick(20);
  const uint64_t write_latency = response_latency(write_probe);
  const uint64_t read_latency = response_latency(read_probe);
  const uint64_t refused_latency = response_latency(refused_probe);
  bench.note("response latency: register write " + std::to_string(write_latency) + ", instruction memory read " +
             std::to_string(read_latency) + ", refused " + std::to_string(refused_latency));

  // A run command is accepted from the third cycle after bvalid of the clearing write rises (the data memory is
  // idle), which is where the core and the input stream start. Round 0 aims a run command and a read at the cycle
  // before. The run there needs a write answered one cycle after its handshake, because it follows the clearing
  // write on the one write channel. A read is refused where even its answered form would take effect before the
  // first cycle, and answered where even its refused form would take effect in it. An answered read takes effect
  // two cycles before rvalid rises, and a refused one is taken to act in the cycle before, as a register read.
  // Round 1 has the read in the first cycle and round 2 the run, because a read and a run taking effect together
  // may be ordered either way.
  for (int round = 0; round < 3; ++round) {
    const bool early = round == 0;
    const bool place_run = round == 2 || (early && write_latency <= 1);
    const bool place_read = round != 2;
    if (early && !place_run)
      bench.note("round 0 runs without a run command: with a write latency of " + std::to_string(write_latency) +
                 " none can reach the core in the last reset cycle");
    bench.host.write(CSR_CTRL, 1u << CTRL_CORE_RESET);
    bench.host.write(CSR_IRQ_STATUS, 0xff);
    bench.host.write(CSR_ERROR_STATUS, 0xf);
    bench.source.clear();
    bench.source.enqueue(scenario.input);
    size_t sent_before = bench.source.sent();
    bench.tick(20);
    if (bench.source.sent() != sent_before) bench.fail("input beat taken during the core soft reset");

    auto release = [&, early, place_run, place_read, round](Bench &target) {
      uint64_t handshake = target.cycle() + 4;
      uint64_t clear_response = handshake + write_latency;
      uint64_t first = clear_response + 3;
      // a run behind the clearing write on the one write channel cannot be answered before this
      uint64_t run_response = std::max(early ? first - 1 : first, clear_response + 1 + write_latency);
      uint64_t read_handshake =
          early ? first + 1 - read_latency : std::max(first + 1 - refused_latency, first + 2 - read_latency);
      std::vector<tb::HostOpPtr> ops;
      tb::HostOpPtr clear = target.host.post_write(CSR_CTRL, 0);
      clear->not_before = handshake;
      ops.push_back(clear);
      tb::HostOpPtr run;
      if (place_run) {
        run = target.host.post_write(CSR_CTRL, 1u << CTRL_RUN);
        run->not_before = run_response - write_latency;
        ops.push_back(run);
      }
      tb::HostOpPtr imem;
      if (place_read) {
        imem = target.host.post_read(probe_address, Response::Any);
        imem->not_before = read_handshake;
        ops.push_back(imem);
      }
      uint64_t first_input = tick_watching_input(target, ops, first + 2);

      std::string name = "round " + std::to_string(round) + ": ";
      if (run && run_response > first)
        target.note(name + "the run command reaches the core " + std::to_string(run_response - first) +
                    " cycles after the first cycle that takes it, the earliest the write channel allows");
      if (clear->response_cycle != clear_response || (run && run->response_cycle != run_response) ||
          (imem && imem->accept_cycle - 1 != read_handshake))
        target.fail(name + "host ops not placed at the planned cycles");
      int read_expected = static_cast<int>(early ? Response::SlvErr : Response::Okay);
      if (imem && imem->response != read_expected)
        target.fail(name + "instruction memory read taking effect in cycle " + std::to_string(imem->response_cycle - 1) +
                    " answered " + std::to_string(imem->response) + ", the first cycle after the reset is " +
                    std::to_string(first));
      else if (imem && !early && imem->read_data != probe_word)
        target.fail(name + "instruction memory read after the reset: expected " + hex(probe_word) + ", seen " +
                    hex(imem->read_data));
      if (first_input != first)
        target.fail(name + "first input beat taken in cycle " + std::to_string(first_input) + ", expected " +
                    std::to_string(first));
    };

    if (round != 2) {
      bench.trace.clear();
      release(bench);
      bench.tick(40);
      if (!bench.trace.issues.empty()) bench.fail("round " + std::to_string(round) + ": bundle issued with no run command after the reset");
      uint32_t status = bench.host.read(CSR_STATUS);
      if (!(status & (1u << STATUS_HALTED)) || (status & (1u << STATUS_CORE_RESET)))
        bench.fail("STATUS after the ignored run is " + hex(status));
      continue;
    }
    scenario.launch = release;
    tb::run_and_compare(bench, scenario);
    if (bench.source.sent() - sent_before != scenario.input.size())
      bench.fail("input beats taken: " + std::to_string(bench.source.sent() - sent_before) + " of " +
                 std::to_string(scenario.input.size()));
  }
}

// rst_n released with host reads and a write already waiting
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

// reset values, read-only and unmapped offsets and byte strobes against the model
TOP_TEST(register_access) {
  const tb::BuildConfig &config = bench.config();
  Model model(tb::model_config(config));

  auto check_read = [&](uint32_t offset) {
    uint32_t expected = model.host_read(offset);
    Response response = model.host_error() ? Response::SlvErr : Response::Okay;
    uint32_t seen = bench.host.read(offset, response);
    if (offset == CSR_CYCLE_LO || offset == CSR_STREAM_STATUS) return;
    expect_value(bench, "read of " + hex(offset), expected, seen);
  };
  auto check_write = [&](uint32_t offset, uint32_t value, uint8_t strobe) {
    model.host_write(offset, value, strobe);
    bench.host.write(offset, value, model.host_error() ? Response::SlvErr : Response::Okay, strobe);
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

  // START stays clear in DMA_CTRL, so no transfer runs on the random channel registers
  const uint32_t writable[] = {CSR_START_PC,      CSR_IRQ_ENABLE,   CSR_SCRATCH,    CSR_IN_FORMAT,
                               CSR_LINE_WIDTH,    CSR_WFL_THRESHOLD, CSR_OUT_WIDTH,  CSR_MOD_BASE,
                               CSR_MOD_SIZE,      CSR_ERROR_STATUS, CSR_IRQ_STATUS, CSR_HOST_FAA_ADDEND,
                               tb::CSR_DMA_SRC,   tb::CSR_DMA_DST,  tb::CSR_DMA_LENGTH, tb::CSR_DMA_CTRL};
  for (int round = 0; round < 4; ++round) {
    for (uint32_t offset : writable) {
      uint8_t strobe = round == 0 ? 0xf : static_cast<uint8_t>(bench.random(16));
      uint32_t value = static_cast<uint32_t>(bench.rng()());
      if (offset == tb::CSR_DMA_CTRL) value &= ~tb::DMA_START;
      check_write(offset, value, strobe);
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
                          CSR_CYCLE_HI, CSR_LINE_CYCLES, CSR_STREAM_STATUS, 0x03cu, tb::CSR_DMA_STATUS,
                          tb::CSR_DMA_ERROR_ADDR, 0x098u, 0x0c0u, 0x0e0u, 0x0f4u, 0x600u, 0x40000u, 0x41ffcu, 0x50000u})
    check_write(offset, 0xffffffff, 0xf);
  check_read(0x3f000);
  check_read(0x3fffc);
  for (uint32_t offset = 0; offset < 0x60; offset += 4) check_read(offset);
  for (uint32_t offset = 0x080; offset < 0x0a0; offset += 4) check_read(offset);

  // A START of zero beats inside the data memory ends as done with no traffic and keeps the channel registers.
  // The model ends it at once, and the host reads it 10 cycles later.
  check_write(tb::CSR_DMA_DST, 0x0001fff0, 0xf);
  check_write(tb::CSR_DMA_LENGTH, 0x0000000f, 0xf);
  check_write(CSR_IRQ_STATUS, 0xff, 0xf);
  check_write(tb::CSR_DMA_CTRL, tb::dma_ctrl(tb::DMA_TO_DMEM), 0xf);
  bench.tick(10);
  expect_value(bench, "DMA_STATUS after a START of zero beats", model.host_read(tb::CSR_DMA_STATUS),
               bench.host.read(tb::CSR_DMA_STATUS));
  if (model.host_read(tb::CSR_DMA_STATUS) != tb::DMA_DONE)
    bench.fail("the model ends a START of zero beats with DMA_STATUS " + hex(model.host_read(tb::CSR_DMA_STATUS)) +
               ", DONE alone expected");
  uint32_t irq = bench.host.read(CSR_IRQ_STATUS);
  uint32_t model_irq = model.host_read(CSR_IRQ_STATUS);
  if ((irq & (3u << IRQ_DMA_DONE)) != (model_irq & (3u << IRQ_DMA_DONE)) ||
      (model_irq & (3u << IRQ_DMA_DONE)) != (1u << IRQ_DMA_DONE))
    bench.fail("IRQ_STATUS after a START of zero beats is " + hex(irq) + ", the model gives " + hex(model_irq) +
               " and DMA_DONE alone is expected");
  for (uint32_t offset = 0x080; offset < 0x090; offset += 4) check_read(offset);
  check_read(tb::CSR_DMA_ERROR_ADDR);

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
