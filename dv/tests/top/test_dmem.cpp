#include <cstdio>
#include <set>
#include <sstream>

#include "fbd_model.h"
#include "fbd_traffic.h"
#include "top_tests.h"

namespace fbd {
namespace top {

namespace {

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

uint32_t vector_bytes(Bench &bench) { return 2 * static_cast<uint32_t>(bench.config().lanes); }

// The core owns macro 0 of each bank in two rows and the host owns macro 1 beside it, so the two
// requesters meet in every bank without sharing a word.
const uint32_t core_plain_base = 0x1000;
const uint32_t core_sync_base = SYNC_BASE + 0x100;
const uint32_t vector_base = 0x2000;
const int vector_slots = 4;

std::vector<uint32_t> core_plain_words() {
  std::vector<uint32_t> words;
  for (uint32_t k = 0; k < 16; ++k) words.push_back(core_plain_base + 8 * k);
  return words;
}

std::vector<uint32_t> core_sync_words() {
  std::vector<uint32_t> words;
  for (uint32_t k = 0; k < 8; ++k) words.push_back(core_sync_base + 8 * k);
  return words;
}

void own_neighbours(tb::HostTraffic &traffic, Bench &bench) {
  std::vector<uint32_t> plain;
  for (uint32_t address : core_plain_words()) plain.push_back(address + 4);
  uint32_t after_vectors = vector_base + vector_slots * vector_bytes(bench);
  for (uint32_t k = 0; k < 16; ++k) plain.push_back(after_vectors + 4 * k);
  std::vector<uint32_t> sync;
  for (uint32_t address : core_sync_words()) sync.push_back(address + 4);
  traffic.own(plain, sync);
}

// random contents for every core word, written by the host before the run
void initialise_core_words(Bench &bench, Scenario &scenario) {
  std::vector<uint32_t> words = core_plain_words();
  for (uint32_t address : core_sync_words()) words.push_back(address);
  for (uint32_t offset = 0; offset < vector_slots * vector_bytes(bench); offset += 4)
    words.push_back(vector_base + offset);
  for (uint32_t address : words) {
    scenario.setup.push_back({HOST_DMEM_BASE + address, static_cast<uint32_t>(bench.rng()())});
    scenario.memory_reads.push_back(address);
  }
}

void run_with_traffic(Bench &bench, Scenario &scenario, int percent) {
  tb::HostTraffic traffic(bench);
  own_neighbours(traffic, bench);
  traffic.initialize();
  uint32_t start_pc = scenario.start_pc;
  scenario.launch = [&traffic, percent, start_pc](Bench &b) {
    traffic.start(percent);
    b.start(start_pc);
  };
  tb::run_and_compare(bench, scenario);
  traffic.stop();
  bench.note(scenario.name + ": " + traffic.summary());
  if (traffic.atomics() == 0 && !tb::model_only) bench.fail(scenario.name + ": no host atomic was sent");
}

// straight-line program of random accesses with random gaps, generated with the register values known
class AccessProgram {
 public:
  explicit AccessProgram(Bench &bench) : bench_(bench), vbytes_(vector_bytes(bench)) {}

  Program build(int accesses) {
    load_constant(program_, 1, core_plain_base);
    load_constant(program_, 2, vector_base);
    load_constant(program_, 3, core_sync_base);
    vector_pointer_ = vector_base;
    for (int reg = 5; reg <= 12; ++reg) load_constant(program_, reg, static_cast<uint32_t>(bench_.rng()()));
    for (int reg = 1; reg <= 8; ++reg) program_.add(0, v_bcasti(reg, bench_.random(0x10000)));
    program_.nops(2);

    for (int index = 0; index < accesses; ++index) {
      program_.add(access());
      int gap = static_cast<int>(bench_.random(L_AT + 3));
      if (bench_.chance(30)) gap = 0;
      for (int filler = 0; filler < gap; ++filler) add_filler();
    }
    program_.nops(L_AT + 4);
    program_.add(s_halt());
    return program_;
  }

 private:
  int data_register() { return 5 + static_cast<int>(bench_.random(8)); }
  int load_register() { return 5 + static_cast<int>(bench_.random(4)); }
  int32_t plain_offset() { return static_cast<int32_t>(8 * bench_.random(16)); }
  int32_t sync_offset() { return static_cast<int32_t>(8 * bench_.random(8)); }

  // scalar ALU results go to r9 to r12 and vector ALU results to v5 to v8, so they never meet a load return
  void add_filler() {
    uint64_t scalar = 0;
    uint64_t vector = 0;
    if (bench_.chance(50)) scalar = s_addi(9 + static_cast<int>(bench_.random(4)), data_register(),
                                           static_cast<int32_t>(bench_.random(0x8000)) - 0x4000);
    if (bench_.chance(30)) vector = v_add(5 + static_cast<int>(bench_.random(4)), 1 + static_cast<int>(bench_.random(8)),
                                          1 + static_cast<int>(bench_.random(8)));
    program_.add(scalar, vector);
  }

  uint64_t vector_access(bool store) {
    int reg = store ? 1 + static_cast<int>(bench_.random(8)) : 1 + static_cast<int>(bench_.random(4));
    uint32_t end = vector_base + vector_slots * vbytes_;
    uint32_t mode = bench_.random(3);
    if (mode == AMODE_OFFSET) {
      uint32_t target = vector_base + vbytes_ * bench_.random(vector_slots);
      int32_t offset = static_cast<int32_t>(target) - static_cast<int32_t>(vector_pointer_);
      return store ? s_vst(reg, 2, offset) : s_vld(reg, 2, offset);
    }
    int32_t step = bench_.chance(50) ? static_cast<int32_t>(vbytes_) : -static_cast<int32_t>(vbytes_);
    int64_t next = static_cast<int64_t>(vector_pointer_) + step;
    if (mode == AMODE_POSTINC) {
      if (next < vector_base || next >= end) step = -step;
      vector_pointer_ += static_cast<uint32_t>(step);
    } else {
      if (next >= end) next -= vector_slots * vbytes_;
      if (next < vector_base) next += vector_slots * vbytes_;
      vector_pointer_ = static_cast<uint32_t>(next);
    }
    return store ? s_vst(reg, 2, step, mode) : s_vld(reg, 2, step, mode);
  }

  uint64_t access() {
    switch (bench_.random(8)) {
      case 0: return s_lw(load_register(), 1, plain_offset());
      case 1: return s_sw(data_register(), 1, plain_offset());
      case 2: return vector_access(false);
      case 3: return vector_access(true);
      case 4: return s_lws(load_register(), 3, sync_offset());
      case 5: return s_sws(data_register(), 3, sync_offset());
      case 6: return s_tas(load_register(), 3, sync_offset());
      default: return s_faa(load_register(), 3, data_register(), sync_offset());
    }
  }

  Bench &bench_;
  uint32_t vbytes_;
  Program program_;
  uint32_t vector_pointer_ = 0;
};

void modulo_setup(Bench &bench, Scenario &scenario) {
  scenario.setup.push_back({CSR_MOD_BASE, vector_base});
  scenario.setup.push_back({CSR_MOD_SIZE, vector_slots * vector_bytes(bench)});
}

}  // namespace

// loads, stores, vector accesses, lws, sws, tas and faa against the model under host traffic
TOP_TEST(dmem_access_random) {
  bench.host.set_delays(2, 80);
  for (int round = 0; round < 3; ++round) {
    AccessProgram generator(bench);
    Scenario scenario = make_scenario("dmem_access_random_" + std::to_string(round), generator.build(60));
    modulo_setup(bench, scenario);
    initialise_core_words(bench, scenario);
    scenario.check_access_latency = true;
    run_with_traffic(bench, scenario, round == 2 ? 100 : 60);
  }
}

// each access one bundle after the previous one, so it stalls on the port and sees the previous result
TOP_TEST(dmem_back_to_back) {
  bench.host.set_delays(0, 100);
  uint32_t vbytes = vector_bytes(bench);
  uint32_t pointer = core_plain_base + 8 * 3;
  uint32_t target = core_plain_base + 8 * 9;

  Program program;
  load_constant(program, 1, core_plain_base);
  load_constant(program, 2, vector_base);
  load_constant(program, 3, core_sync_base);
  program.add(s_li(4, 3));
  program.nops(2);
  program.add(s_lw(5, 1, 8 * 3));
  program.add(s_lw(6, 5, 0));
  program.add(s_sw(6, 1, 8 * 4));
  program.add(s_lw(7, 1, 8 * 4));
  program.add(s_vld(1, 2, 0));
  program.add(s_vst(1, 2, static_cast<int32_t>(vbytes)));
  program.add(s_vld(2, 2, static_cast<int32_t>(vbytes)));
  program.add(s_lws(8, 3, 0));
  program.add(s_sws(8, 3, 8));
  program.add(s_tas(5, 3, 8));
  program.add(s_faa(6, 3, 5, 8));
  program.add(s_lws(7, 3, 8));
  program.add(s_lw(8, 1, 8 * 4), v_add(3, 2, 2));
  program.nops(L_AT + 2);
  program.add(s_halt());

  Scenario scenario = make_scenario("dmem_back_to_back", program);
  initialise_core_words(bench, scenario);
  for (auto &write : scenario.setup)
    if (write.first == HOST_DMEM_BASE + pointer) write.second = target;
  scenario.check_access_latency = true;
  run_with_traffic(bench, scenario, 100);
}

// a two-line chroma delay through a modulo ring: each word is stored and read back two lines later
TOP_TEST(dmem_chroma_ring) {
  int lanes = bench.config().lanes;
  uint32_t vbytes = vector_bytes(bench);
  const int words = 8;
  const int lines = 6;
  const uint32_t ring_base = 0x4000;
  uint32_t ring_bytes = 2 * words * vbytes;
  int width = words * lanes;

  Program program;
  program.add(s_li(5, words - 1));
  program.add(s_li(6, lines));
  load_constant(program, 9, ring_base);
  program.add(s_wff());
  uint32_t line_loop = program.add();
  program.nops(2);
  program.add(s_wfl());
  uint32_t word_loop = program.add();
  program.nops(2);
  program.add(s_pop(1), v_bcasti(4, 0));
  program.add(s_vld(2, 9, 0));
  program.add(s_vst(1, 9, static_cast<int32_t>(vbytes), AMODE_MODULO));
  uint32_t word_end = program.add(s_push(2), v_add(4, 4, 2));
  program.add(s_pop(1));
  program.add(s_vld(2, 9, 0));
  program.add(s_vst(1, 9, static_cast<int32_t>(vbytes), AMODE_MODULO));
  uint32_t line_end = program.add(s_push(2, true));
  program.add(s_halt());
  program.set_scalar(line_loop, s_loopr(6, line_end));
  program.set_scalar(word_loop, s_loopr(5, word_end));

  Scenario scenario = make_scenario("dmem_chroma_ring", program);
  scenario.setup = {{CSR_IN_FORMAT, 1},
                    {CSR_LINE_WIDTH, static_cast<uint32_t>(width)},
                    {CSR_OUT_WIDTH, static_cast<uint32_t>(width)},
                    {CSR_WFL_THRESHOLD, static_cast<uint32_t>(width / 8)},
                    {CSR_MOD_BASE, ring_base},
                    {CSR_MOD_SIZE, ring_bytes}};
  for (uint32_t offset = 0; offset < ring_bytes; offset += 4) {
    scenario.setup.push_back({HOST_DMEM_BASE + ring_base + offset, static_cast<uint32_t>(bench.rng()())});
    scenario.memory_reads.push_back(ring_base + offset);
  }
  scenario.input = tb::make_lines(random_lines(bench, lines, width, 10), 1, true);
  scenario.check_line_cycles = true;
  scenario.check_access_latency = true;
  bench.source.set_continuous();
  bench.sink.set_ready_percent(100);
  bench.host.set_delays(1, 90);

  tb::HostTraffic traffic(bench);
  own_neighbours(traffic, bench);
  traffic.initialize();
  scenario.launch = [&traffic](Bench &b) {
    traffic.start(100);
    b.start(0);
  };
  bool same = false;
  tb::Observed observed = tb::run_and_compare_observed(bench, scenario, &same);
  traffic.stop();
  if (tb::model_only) return;
  bench.note(traffic.summary());

  std::ostringstream figures;
  std::set<uint32_t> kept;
  for (size_t line = 0; line < observed.line_cycles.size(); ++line) {
    figures << " " << observed.line_cycles[line] << (observed.line_contract[line] ? "" : "*");
    if (observed.line_contract[line]) kept.insert(observed.line_cycles[line]);
  }
  bench.note("LINE_CYCLES per line (* where a stream stall broke the real-time contract):" + figures.str());
  if (kept.empty()) bench.fail("no line kept the real-time contract, so LINE_CYCLES was never compared");
  if (kept.size() > 1) bench.fail("LINE_CYCLES differs between lines:" + figures.str());
  if (traffic.atomics() == 0) bench.fail("no host atomic was sent during the line program");
}

namespace {

Model memory_model(Bench &bench) {
  Config config;
  config.lanes = bench.config().lanes;
  config.win_rows = bench.config().win_rows;
  config.max_line = bench.config().max_line;
  config.has_data_memory = true;
  return Model(config);
}

}  // namespace

// core soft reset while a core lws waits behind host atomics on its word, then a new run whose first
// access is a load
TOP_TEST(dmem_core_reset_atomic) {
  bench.host.set_delays(0, 100);
  const uint32_t word = core_sync_base;
  const uint32_t plain = core_plain_base;
  const uint32_t alias = HOST_FAA_BASE + (word - SYNC_BASE);
  const uint32_t second = 64;

  Program program;
  load_constant(program, 3, word);
  uint32_t spin = program.add(s_lws(5, 3, 0));
  program.add(s_j(spin));
  program.nops(2);
  program.pad_to(second);
  program.add(s_li(1, static_cast<int32_t>(plain)));
  program.add(s_lw(6, 1, 0));
  load_constant(program, 3, word);
  program.add(s_lws(7, 3, 0));
  program.add(s_faa(8, 3, 6, 0));
  program.nops(L_AT + 2);
  program.add(s_halt());
  bench.load_program(program.bundles());

  Model memory = memory_model(bench);
  for (uint32_t address : {word, plain}) {
    uint32_t value = bench.random(0x10000);
    memory.host_write(HOST_DMEM_BASE + address, value);
    bench.host.write(HOST_DMEM_BASE + address, value);
  }

  int core_inside = 0;
  int both_inside = 0;
  uint64_t write_delay = 4;
  const int rounds = 16;
  for (int round = 0; round < rounds; ++round) {
    uint32_t addend = 1 + bench.random(100);
    memory.host_write(CSR_HOST_FAA_ADDEND, addend);
    bench.host.write(CSR_HOST_FAA_ADDEND, addend);
    bench.start(0);
    bench.tick(10 + bench.random(20));

    // back-to-back host fetch-and-add on the spinning word, the core reset written among them
    int count = 3 + static_cast<int>(bench.random(6));
    size_t reset_after = bench.random(static_cast<uint32_t>(count));
    std::vector<tb::HostOpPtr> atomics;
    std::vector<uint32_t> expected;
    for (int index = 0; index < count; ++index) {
      atomics.push_back(bench.host.post_read(alias));
      expected.push_back(memory.host_read(alias));
    }
    bench.tick_until([&] { return atomics[reset_after]->accept_cycle != 0; }, 5000, "host fetch-and-add accepted");

    // aim the reset a few cycles after an lws issues, using the write delay seen in the round before
    uint64_t spin_issue = 0;
    bench.trace.on_issue = [&](const tb::IssueRecord &issue) {
      if (issue.pc == spin) spin_issue = issue.cycle;
    };
    bench.tick_until([&] { return spin_issue != 0; }, 5000, "an lws of the spinning core");
    bench.trace.on_issue = nullptr;
    uint64_t target = spin_issue + L_LDS + 2 + bench.random(5);
    if (target > bench.cycle() + write_delay) bench.tick(target - bench.cycle() - write_delay);
    uint64_t posted = bench.cycle();
    bench.host.write(CSR_CTRL, 1u << CTRL_CORE_RESET);
    if (!bench.trace.core_resets.empty() && bench.trace.core_resets.back().cycle > posted)
      write_delay = bench.trace.core_resets.back().cycle - posted;
    if (round % 2) bench.host.write(CSR_CTRL, 0);
    if (bench.trace.core_resets.empty()) {
      bench.fail("the data memory never saw the core reset");
    } else {
      const tb::CoreResetRecord &record = bench.trace.core_resets.back();
      core_inside += record.core_inside ? 1 : 0;
      both_inside += record.core_inside && record.host_inside ? 1 : 0;
    }
    for (size_t index = 0; index < atomics.size(); ++index) {
      bench.host.wait(atomics[index]);
      if (atomics[index]->read_data != expected[index])
        bench.fail("round " + std::to_string(round) + " host fetch-and-add " + std::to_string(index) + ": expected " +
                   hex(expected[index]) + ", seen " + hex(atomics[index]->read_data));
    }
    uint32_t status = bench.host.read(CSR_STATUS);
    if (!(status & (1u << STATUS_HALTED))) bench.fail("core not halted during core reset, STATUS " + hex(status));

    // release, then run as soon as the core takes a run command
    Scenario scenario = make_scenario("dmem_core_reset_atomic_" + std::to_string(round), program);
    scenario.start_pc = second;
    scenario.preloaded = true;
    uint32_t word_value = memory.host_read(HOST_DMEM_BASE + word);
    uint32_t plain_value = memory.host_read(HOST_DMEM_BASE + plain);
    scenario.model_memory = {{word, word_value}, {plain, plain_value}};
    scenario.memory_reads = {word, plain};
    scenario.check_access_latency = true;
    scenario.launch = [second](Bench &b) {
      b.host.write(CSR_START_PC, second);
      b.host.write(CSR_IRQ_STATUS, 0xff);
      b.host.write(CSR_CTRL, 0);
      while (b.host.read(CSR_STATUS) & (1u << STATUS_CORE_RESET)) {
      }
      b.host.write(CSR_CTRL, 1u << CTRL_RUN);
    };
    tb::run_and_compare(bench, scenario);
    if (tb::model_only) return;
    memory.host_write(HOST_DMEM_BASE + word, word_value + plain_value);
  }
  bench.note("core reset with a core request inside the arbiter in " + std::to_string(core_inside) + " of " +
             std::to_string(rounds) + " rounds, together with a host request in " + std::to_string(both_inside));
  if (core_inside == 0) bench.fail("no core reset met a core request inside the arbiter");
}

// the host reads the data memory and its aliases in the first cycle after rst_n, and contents survive
TOP_TEST(dmem_reset_first_access) {
  bench.host.set_delays(0, 100);
  const uint32_t plain = 0x0a40;
  const uint32_t sync = SYNC_BASE + 0x7f8;
  uint32_t plain_value = static_cast<uint32_t>(bench.rng()());
  uint32_t sync_value = static_cast<uint32_t>(bench.rng()());
  bench.host.write(HOST_DMEM_BASE + plain, plain_value);
  bench.host.write(HOST_DMEM_BASE + sync, sync_value);
  bench.host.write(CSR_HOST_FAA_ADDEND, 0x1234);

  Model model = memory_model(bench);
  model.host_write(HOST_DMEM_BASE + plain, plain_value);
  model.host_write(HOST_DMEM_BASE + sync, sync_value);

  bench.set_rst_n(false);
  bench.tick(6);
  tb::HostOpPtr first = bench.host.post_read(HOST_DMEM_BASE + plain);
  tb::HostOpPtr write = bench.host.post_write(HOST_DMEM_BASE + plain + 4, 0x600dcafe);
  uint64_t release = bench.cycle();
  bench.set_rst_n(true);
  bench.host.wait(first);
  bench.host.wait(write);
  if (first->accept_cycle < release) bench.fail("data-memory read accepted during rst_n");
  bench.note("first data-memory read accepted " + std::to_string(first->accept_cycle - release) +
             " cycles after rst_n release, answered after " + std::to_string(first->done_cycle - first->accept_cycle));
  uint32_t expected = model.host_read(HOST_DMEM_BASE + plain);
  if (first->read_data != expected)
    bench.fail("data-memory read after rst_n: expected " + hex(expected) + ", seen " + hex(first->read_data));
  model.host_write(HOST_DMEM_BASE + plain + 4, 0x600dcafe);

  // the addend register is reset, the memory is not
  bench.set_rst_n(false);
  bench.tick(3);
  tb::HostOpPtr atomic = bench.host.post_read(HOST_FAA_BASE + (sync - SYNC_BASE));
  tb::HostOpPtr test_and_set = bench.host.post_read(HOST_TAS_BASE + (sync - SYNC_BASE));
  release = bench.cycle();
  bench.set_rst_n(true);
  bench.host.wait(atomic);
  bench.host.wait(test_and_set);
  if (atomic->accept_cycle < release) bench.fail("alias read accepted during rst_n");
  struct Check {
    const char *what;
    uint32_t expected;
    uint32_t seen;
  } checks[] = {
      {"fetch-and-add after rst_n", model.host_read(HOST_FAA_BASE + (sync - SYNC_BASE)), atomic->read_data},
      {"test-and-set after it", model.host_read(HOST_TAS_BASE + (sync - SYNC_BASE)), test_and_set->read_data},
      {"HOST_FAA_ADDEND after rst_n", model.host_read(CSR_HOST_FAA_ADDEND), bench.host.read(CSR_HOST_FAA_ADDEND)},
      {"word written in the first cycle", model.host_read(HOST_DMEM_BASE + plain + 4),
       bench.host.read(HOST_DMEM_BASE + plain + 4)},
      {"synchronisation word", model.host_read(HOST_DMEM_BASE + sync), bench.host.read(HOST_DMEM_BASE + sync)},
  };
  for (const Check &check : checks)
    if (check.expected != check.seen)
      bench.fail(std::string(check.what) + ": expected " + hex(check.expected) + ", seen " + hex(check.seen));
}

}  // namespace top
}  // namespace fbd
