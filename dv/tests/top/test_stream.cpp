#include "Vfbd_top.h"
#include "top_tests.h"

namespace fbd {
namespace top {

namespace {

// per line: wfl, then pop, subtract and push each word, the last push ending the line
Program copy_program(int words, int lines, uint32_t base = 0) {
  Program program;
  program.pad_to(base);
  program.add(s_wff());
  program.add(s_li(1, words - 1), v_bcasti(3, 0x0011));
  uint32_t line_loop = program.add(s_loop(static_cast<uint32_t>(lines), 0));
  program.add();
  program.add();
  program.add(s_wfl());
  uint32_t word_loop = program.add(s_loopr(1, 0));
  program.add();
  program.add();
  program.add(s_pop(1));
  program.add(0, v_sub(2, 1, 3));
  program.add();
  uint32_t word_end = program.add(s_push(2));
  program.add(s_pop(1));
  program.add(0, v_sub(2, 1, 3));
  program.add();
  uint32_t line_end = program.add(s_push(2, true));
  program.add(s_halt());
  program.set_scalar(line_loop, s_loop(static_cast<uint32_t>(lines), line_end));
  program.set_scalar(word_loop, s_loopr(1, word_end));
  return program;
}

std::vector<std::pair<uint32_t, uint32_t>> one_component(int width, int threshold = 0) {
  return {{CSR_IN_FORMAT, 1},
          {CSR_LINE_WIDTH, static_cast<uint32_t>(width)},
          {CSR_OUT_WIDTH, static_cast<uint32_t>(width)},
          {CSR_WFL_THRESHOLD, static_cast<uint32_t>(threshold)}};
}

tb::StreamBeat offered_beat(Bench &bench) {
  tb::StreamBeat beat{};
  for (int word = 0; word < 4; ++word) {
    uint32_t value = bench.top().m_axis_tdata[word];
    beat.data[2 * word] = static_cast<uint16_t>(value);
    beat.data[2 * word + 1] = static_cast<uint16_t>(value >> 16);
  }
  beat.last = bench.top().m_axis_tlast;
  beat.user = bench.top().m_axis_tuser;
  return beat;
}

}  // namespace

// tready dropped for long stretches in the middle of lines, input with gaps
TOP_TEST(output_backpressure) {
  int lanes = bench.config().lanes;
  int width = 5 * lanes + 3;
  int lines = 6;
  Scenario scenario = make_scenario("output_backpressure", copy_program(6, lines));
  scenario.setup = one_component(width);
  scenario.input = tb::make_lines(random_lines(bench, lines, width, 16), 1, true);
  bench.source.set_random(80);
  bench.sink.set_policy([&bench](uint64_t cycle, size_t) { return cycle % 97 >= 45 || bench.chance(20); });
  tb::run_and_compare(bench, scenario);
}

// stalls on pop and push right behind window advances whose line-buffer reads are in flight
TOP_TEST(stall_window_in_flight) {
  int lanes = bench.config().lanes;
  Scenario scenario = window_scenario(bench, "stall_window_in_flight", 3 * lanes + 5, 4, true);
  bench.source.set_random(20);
  bench.sink.set_ready_percent(35);
  tb::run_and_compare(bench, scenario);
}

// pop, push and adv inside the port interval of a store and of a load; the access then ends in BOUND
TOP_TEST(port_interval_streams) {
  int lanes = bench.config().lanes;
  int interval = 2 * (lanes / 16);
  for (bool load : {false, true}) {
    Program program;
    program.add(s_li(9, 0x100), v_bcasti(5, 7));
    program.add(s_li(3, 77));
    program.add(s_wff());
    program.add(s_wfl());
    program.add(s_li(6, 0));
    program.nops(11);
    program.add(s_pop(1));
    program.nops(3);
    program.add(s_adv(1, ADV_FIRST));
    program.nops(interval + 2);
    uint32_t access = program.add(load ? s_lw(8, 9, 0) : s_sw(3, 9, 0));
    program.add(s_pop(2));
    program.add(s_push(1));
    program.add();
    program.add(s_adv(2));
    program.add(s_pop(4));
    program.add(s_push(2));
    for (int index = 0; index < 16; ++index) program.add(s_addi(6, 6, 1));
    program.add(s_halt());

    Scenario scenario = make_scenario(load ? "port_interval_load" : "port_interval_store", program);
    scenario.setup = one_component(4 * lanes, lanes / 2);
    scenario.setup.push_back({HOST_DMEM_BASE + 0x100, 0x13579bdf});
    scenario.memory_reads = {0x100};
    scenario.check_access_latency = load;
    scenario.input = tb::make_lines(random_lines(bench, 1, 4 * lanes, 16), 1, true);
    bool same = false;
    tb::Observed observed = tb::run_and_compare_observed(bench, scenario, &same);
    for (const tb::IssueRecord &issue : observed.issues) {
      if (issue.pc <= access || issue.pc > access + 6) continue;
      if (issue.port_stalls || issue.stream_stalls)
        bench.fail(scenario.name + ": bundle " + std::to_string(issue.pc) + " stalled " +
                   std::to_string(issue.port_stalls) + " port and " + std::to_string(issue.stream_stalls) +
                   " stream cycles inside the access interval");
    }
  }
}

// core soft reset with a beat offered on m_axis and tready low, then a run in the first cycle after
TOP_TEST(core_reset_traffic) {
  int lanes = bench.config().lanes;
  int width = 4 * lanes;
  const uint32_t second = 512;

  Program program = copy_program(4, 100);
  Program follow = copy_program(4, 2, second);
  std::vector<Bundle> image = follow.bundles();
  for (size_t index = 0; index < program.bundles().size(); ++index) image[index] = program.bundles()[index];

  for (const auto &write : one_component(width)) bench.host.write(write.first, write.second);
  bench.load_program(image);
  bench.source.enqueue(tb::make_lines(random_lines(bench, 8, width, 16), 1, true));
  bench.sink.set_policy([](uint64_t, size_t) { return false; });
  bench.start(0);
  bench.tick_until([&] { return bench.sink.offered(); }, 20000, "an offered output beat");
  bench.tick(200);

  tb::StreamBeat held = offered_beat(bench);
  bench.host.write(CSR_CTRL, 1u << CTRL_CORE_RESET);
  size_t accepted = bench.source.sent();
  bench.tick(40);
  if (!bench.sink.offered()) bench.fail("output beat withdrawn by the core soft reset");
  if (bench.source.sent() != accepted) bench.fail("input beats accepted during core soft reset");
  bench.host.write(CSR_START_PC, second);
  bench.host.write(CSR_IRQ_STATUS, 0xff);

  // the held beat leaves, and nothing behind it
  bench.sink.set_ready_percent(100);
  bench.tick(40);
  const auto &beats = bench.sink.beats();
  if (beats.size() != 1)
    bench.fail("beats delivered during core soft reset: expected 1, seen " + std::to_string(beats.size()));
  else if (!(beats[0].beat == held))
    bench.fail("held beat changed: expected " + tb::describe(held) + ", seen " + tb::describe(beats[0].beat));
  bench.sink.clear();

  Scenario scenario = make_scenario("core_reset_traffic", Program());
  scenario.program = image;
  scenario.start_pc = second;
  scenario.setup = one_component(width);
  scenario.input = tb::make_lines(random_lines(bench, 2, width, 16), 1, true);
  scenario.preloaded = true;
  bench.source.enqueue(scenario.input);
  bench.host.set_delays(0, 100);
  scenario.launch = [](Bench &b) {
    b.host.write(CSR_CTRL, 0);
    while (b.host.read(CSR_STATUS) & (1u << STATUS_CORE_RESET)) {
    }
    b.host.write(CSR_CTRL, 1u << CTRL_RUN);
  };
  tb::run_and_compare(bench, scenario);
}

// a line ended early by a frame-start beat, mid-group and at a group boundary, with the core waiting at a pop;
// the k-th zero group must pop 3 + k cycles after that beat's handshake
TOP_TEST(stream_pad_after_user) {
  int lanes = bench.config().lanes;
  int width = 4 * lanes;
  int group_beats = lanes / 8;
  auto lines = random_lines(bench, 4, width, 16);

  for (bool mid_group : {true, false}) {
    Program program;
    program.add(s_wff());
    program.add(s_wfl());
    uint32_t first_pop = program.here();
    for (int vector = 1; vector <= 4; ++vector) program.add(s_pop(vector));
    for (int vector = 1; vector <= 4; ++vector) program.add(s_push(vector, vector == 4));
    program.add(s_wfl());
    for (int vector = 1; vector <= 4; ++vector) program.add(s_pop(vector));
    for (int vector = 1; vector <= 4; ++vector) program.add(s_push(vector, vector == 4));
    program.add(s_halt());

    // short line without tlast, then a full line that starts the next frame
    int kept = mid_group ? group_beats + group_beats / 2 : 2 * group_beats;
    std::vector<StreamBeat> short_line = tb::make_lines({lines[mid_group ? 0 : 2]}, 1, true);
    short_line.resize(static_cast<size_t>(kept));
    std::vector<StreamBeat> next_line = tb::make_lines({lines[mid_group ? 1 : 3]}, 1, true);

    Scenario scenario = make_scenario(mid_group ? "pad_after_user_mid_group" : "pad_after_user_at_group", program);
    scenario.setup = one_component(width, 1);
    scenario.input = short_line;
    scenario.input.insert(scenario.input.end(), next_line.begin(), next_line.end());
    scenario.preloaded = true;
    for (const auto &write : scenario.setup) bench.host.write(write.first, write.second);
    bench.host.write(CSR_ERROR_STATUS, 0xf);
    bench.load_program(program.bundles());
    bench.source.enqueue(short_line);

    // the frame-start beat is offered once the core has long been waiting at the pop
    uint64_t end_cycle = 0;
    scenario.launch = [&](Bench &b) {
      b.start(0);
      b.tick(80);
      size_t sent = b.source.sent();
      b.source.enqueue(next_line);
      b.tick_until([&] { return b.source.sent() != sent; }, 100, "the frame-start beat");
      end_cycle = b.cycle() - 1;
    };
    tb::Observed observed = tb::run_and_compare_observed(bench, scenario, nullptr);
    if (tb::model_only) continue;

    int full_groups = kept / group_beats;
    for (int group = full_groups; group < 4; ++group) {
      uint32_t pc = first_pop + static_cast<uint32_t>(group);
      uint64_t due = end_cycle + 3 + static_cast<uint64_t>(group - full_groups + (mid_group ? 0 : 1));
      const tb::IssueRecord *found = nullptr;
      for (const tb::IssueRecord &issue : observed.issues)
        if (issue.pc == pc && !found) found = &issue;
      if (!found) {
        bench.fail(scenario.name + ": pop of group " + std::to_string(group) + " never issued");
      } else if (found->cycle != due) {
        bench.fail(scenario.name + ": pop of group " + std::to_string(group) + " issued " +
                   std::to_string(static_cast<int64_t>(found->cycle - end_cycle)) +
                   " cycles after the frame-start beat, expected " + std::to_string(due - end_cycle));
      }
    }
    if (!(bench.host.read(CSR_ERROR_STATUS) & (1u << ERROR_LINE_SHORT)))
      bench.fail(scenario.name + ": ERROR_STATUS.LINE_SHORT not set");
  }
}

}  // namespace top
}  // namespace fbd

namespace fbd {
namespace top {

// rst_n in the middle of input, output and host traffic, then a read and a run right after
TOP_TEST(reset_mid_traffic) {
  int lanes = bench.config().lanes;
  int width = 4 * lanes;
  Program program = copy_program(4, 100);
  for (const auto &write : one_component(width)) bench.host.write(write.first, write.second);
  bench.load_program(program.bundles());
  bench.source.set_random(70);
  bench.source.enqueue(tb::make_lines(random_lines(bench, 6, width, 16), 1, true));
  bench.sink.set_ready_percent(30);
  bench.start(0);
  bench.tick(300);
  for (int index = 0; index < 4; ++index) bench.host.post_read(CSR_STATUS, Response::Any);
  bench.host.post_write(CSR_SCRATCH, 0x1234, Response::Any);
  bench.tick(bench.random(5));

  bench.set_rst_n(false);
  bench.host.reset_state();
  bench.source.clear();
  bench.tick(2);
  if (bench.top().irq) bench.fail("irq high in reset");
  bench.tick(5);

  bench.host.set_delays(0, 100);
  tb::HostOpPtr id = bench.host.post_read(CSR_ID);
  bench.set_rst_n(true);
  bench.host.wait(id);
  if (id->read_data != tb::model_reset_value(CSR_ID, bench.config())) bench.fail("ID wrong after rst_n in traffic");
  if (bench.host.read(CSR_SCRATCH) != 0) bench.fail("SCRATCH not reset by rst_n");

  bench.sink.clear();
  bench.source.set_continuous();
  bench.sink.set_ready_percent(100);
  bench.host.set_delays(3, 70);
  Scenario scenario = make_scenario("reset_mid_traffic", copy_program(4, 2));
  scenario.setup = one_component(width);
  scenario.input = tb::make_lines(random_lines(bench, 2, width, 16), 1, true);
  tb::run_and_compare(bench, scenario);
}

// irq follows the enabled IRQ_STATUS bits and clears with them
TOP_TEST(irq_line) {
  Program program;
  program.add(s_li(1, 5));
  program.add(s_halt());
  bench.load_program(program.bundles());
  bench.host.write(CSR_IRQ_ENABLE, 1u << IRQ_HALTED);
  bench.start(0);
  bench.wait_halted(1000);
  bench.tick(3);
  if (!bench.top().irq) bench.fail("irq low with IRQ_STATUS.HALTED set and enabled");
  bench.host.write(CSR_IRQ_STATUS, 1u << IRQ_HALTED);
  bench.tick(3);
  if (bench.top().irq) bench.fail("irq high after IRQ_STATUS.HALTED was cleared");

  bench.host.write(CSR_IRQ_ENABLE, 1u << IRQ_IMEM_ERROR);
  bench.host.write(CSR_IRQ_STATUS, 0xff);
  Program wait;
  wait.add(s_wff());
  wait.add(s_halt());
  bench.load_program(wait.bundles());
  bench.start(0);
  bench.tick(10);
  if (bench.top().irq) bench.fail("irq high with nothing enabled pending");
  bench.host.write(HOST_IMEM_BASE, 0, Response::SlvErr);
  bench.tick(3);
  if (!bench.top().irq) bench.fail("irq low after a refused instruction memory access");
  bench.host.write(CSR_CTRL, 1u << CTRL_HALT);
  bench.wait_halted(1000);
  bench.host.write(CSR_IRQ_ENABLE, 0);
  bench.tick(3);
  if (bench.top().irq) bench.fail("irq high with every enable cleared");
}

}  // namespace top
}  // namespace fbd
