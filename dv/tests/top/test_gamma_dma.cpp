#include <algorithm>
#include <cstdio>
#include <set>
#include <sstream>

#include "top_tests.h"

namespace fbd {
namespace top {

namespace {

constexpr uint32_t GAMMA_CTRL = 0x0c0;
constexpr uint32_t GAMMA_ZERO = 0x0c8;

// two beats of table 1 from segment 64, where x = 256 + 32 j + f / 128 falls in segment 64 + j
constexpr uint32_t TABLE = 1;
constexpr uint32_t FIRST_SEGMENT = 64;
constexpr int WORDS = 8;
constexpr uint32_t SHADOW_OFFSET = 512 * TABLE + 4 * FIRST_SEGMENT;

// cycles from an R handshake to the tables taking word 0 of its beat, from the interface chapter
constexpr uint64_t R_TO_TABLES = 5;

struct Segments {
  uint32_t words[WORDS];
  uint32_t zero;
};

Segments random_segments(Bench &bench) {
  Segments result{};
  for (uint32_t &word : result.words) {
    uint32_t base = 1024 + bench.random(59000);
    uint32_t slope = static_cast<uint32_t>(static_cast<int>(bench.random(4096)) - 2048);
    word = (base & 0xffff) | ((slope & 0xffff) << 16);
  }
  result.zero = bench.random(65536);
  return result;
}

// every word of one set differs from the other two in its base, so each gamma result names its source
bool distinct(const Segments &a, const Segments &b) {
  for (int index = 0; index < WORDS; ++index)
    if ((a.words[index] & 0xffff) == (b.words[index] & 0xffff)) return false;
  return a.zero != b.zero;
}

std::vector<std::pair<uint32_t, uint32_t>> shadow_writes(const Segments &segments) {
  std::vector<std::pair<uint32_t, uint32_t>> writes;
  for (int index = 0; index < WORDS; ++index)
    writes.push_back({HOST_GAMMA_BASE + SHADOW_OFFSET + 4 * static_cast<uint32_t>(index), segments.words[index]});
  writes.push_back({GAMMA_ZERO + 4 * TABLE, segments.zero});
  return writes;
}

// the shadow holds old with the first count words of the transfer (before) or the rest (after)
Segments merged(const Segments &old, const Segments &transfer, int count, bool before) {
  Segments result = old;
  for (int index = 0; index < WORDS; ++index)
    if ((index < count) == before) result.words[index] = transfer.words[index];
  return result;
}

bool same_results(const tb::Expected &a, const tb::Expected &b) {
  if (a.writes.size() != b.writes.size()) return false;
  for (size_t index = 0; index < a.writes.size(); ++index)
    if (a.writes[index].index != b.writes[index].index || a.writes[index].lanes != b.writes[index].lanes) return false;
  return true;
}

bool same_writes(const tb::Expected &expected, const tb::Observed &observed) {
  if (expected.writes.size() != observed.writes.size()) return false;
  for (size_t index = 0; index < expected.writes.size(); ++index) {
    const tb::WriteRecord &want = expected.writes[index];
    const tb::WriteRecord &seen = observed.writes[index];
    if (want.port != seen.port || want.index != seen.index || want.scalar != seen.scalar || want.lanes != seen.lanes)
      return false;
  }
  return true;
}

void wait_in_wff(Bench &bench, uint32_t waiting_pc) {
  uint64_t end = bench.cycle() + 50000;
  while (true) {
    bool drained = bench.source.pending() == 0 && !bench.source.offering();
    uint32_t status = bench.host.read(CSR_STATUS);
    uint32_t pc = bench.host.read(CSR_PC);
    if (drained && ((status >> STATUS_WAITING) & 1) && pc == waiting_pc) return;
    if (bench.cycle() > end) {
      bench.fail("core never waited after pc " + std::to_string(waiting_pc) + " (pc " + std::to_string(pc) +
                 ", status " + std::to_string(status) + ")");
      throw tb::TestAbort("stage");
    }
    bench.tick(4);
  }
}

uint64_t issue_cycle(const std::vector<tb::IssueRecord> &issues, uint32_t pc) {
  for (const tb::IssueRecord &issue : issues)
    if (issue.pc == pc) return issue.cycle;
  return 0;
}

}  // namespace

// A DMA transfer of two beats into the shadow bank, with the swap of a start-of-frame pop placed from before the
// first R beat to after the last word reaches the tables. The cycle each word is taken follows the interface
// chapter (Shadow write timing), and gammas after this swap and after the next show which bank every word reached.
TOP_TEST(pixel_gamma_dma_swap) {
  const int lanes = bench.config().lanes;
  bench.host.set_delays(0, 100);
  bench.source.set_continuous();
  bench.sink.set_ready_percent(100);
  tb::AxiMemory::Timing timing;
  timing.ar_ready_percent = 100;
  timing.read_latency = 0;
  timing.read_gap = 0;
  bench.memory.set_timing(timing);
  bench.memory.set_expect_idle(false);

  // inputs: zero, the start and the middle of every segment of the transfer, then random ones in those segments
  std::vector<uint16_t> inputs{0};
  for (uint32_t segment = 0; segment < WORDS; ++segment) {
    inputs.push_back(static_cast<uint16_t>(256 + 32 * segment));
    inputs.push_back(static_cast<uint16_t>(256 + 32 * segment + 16));
  }
  while (inputs.size() < static_cast<size_t>(2 * lanes)) inputs.push_back(static_cast<uint16_t>(256 + bench.random(256)));
  std::vector<StreamBeat> frame = tb::make_lines({inputs}, 1, true);

  Program program;
  program.add(s_li(1, 1));
  uint32_t first_wait = 0;
  program.add(s_wff());
  uint32_t calibration_pop = program.add(s_pop(1));
  program.add(s_pop(2));
  uint32_t second_wait = program.add();
  program.add(s_wff());
  uint32_t swap_pop = program.add(s_pop(1));
  program.add(s_pop(2));
  program.add(0, 0, p_raw(POP_GAMMA, 10, 1, 0, TABLE));
  program.add();
  program.add(0, 0, p_raw(POP_GAMMA, 11, 2, 0, TABLE));
  program.nops(5);
  uint32_t third_wait = program.add();
  program.add(s_wff());
  program.add(s_pop(1));
  program.add(s_pop(2));
  program.add(0, 0, p_raw(POP_GAMMA, 12, 1, 0, TABLE));
  program.add();
  program.add(0, 0, p_raw(POP_GAMMA, 13, 2, 0, TABLE));
  program.nops(6);
  program.add(s_halt());

  std::set<int> counts_seen;
  std::ostringstream summary;
  for (int lead = 0; lead <= 16; ++lead) {
    Segments active = random_segments(bench);
    Segments shadow = random_segments(bench);
    Segments transfer = random_segments(bench);
    while (!distinct(active, shadow)) shadow = random_segments(bench);
    while (!distinct(transfer, active) || !distinct(transfer, shadow)) transfer = random_segments(bench);
    const uint32_t system = 0x61000000u + 0x1000u * static_cast<uint32_t>(lead);
    std::vector<uint8_t> bytes;
    for (uint32_t word : transfer.words)
      for (int k = 0; k < 4; ++k) bytes.push_back(static_cast<uint8_t>(word >> (8 * k)));
    bench.memory.store(system, bytes);

    Scenario scenario = make_scenario("gamma_dma_swap_lead_" + std::to_string(lead), program);
    scenario.setup = {{CSR_IN_FORMAT, 1}, {CSR_LINE_WIDTH, static_cast<uint32_t>(2 * lanes)}};
    for (const auto &write : shadow_writes(active)) scenario.setup.push_back(write);
    scenario.setup.push_back({GAMMA_CTRL, 1});
    scenario.cycle_limit = 100000;

    // the swap pop issues lead cycles after the first R beat
    uint64_t planned_beat = 0;
    scenario.launch = [&](Bench &target) {
      target.start(0);
      wait_in_wff(target, first_wait);
      const uint64_t enqueued = target.cycle();
      target.source.enqueue(frame);
      wait_in_wff(target, second_wait);
      const uint64_t pop_delay = issue_cycle(target.trace.issues, calibration_pop) - enqueued;

      for (const auto &write : shadow_writes(shadow)) target.host.write(write.first, write.second);
      target.host.write(GAMMA_CTRL, 1);
      target.memory.clear_counters();
      target.memory.hold_reads_until(UINT64_MAX);
      target.host.write(tb::CSR_DMA_SRC, system);
      target.host.write(tb::CSR_DMA_DST, SHADOW_OFFSET);
      target.host.write(tb::CSR_DMA_LENGTH, 16 * WORDS / 4);
      target.host.write(tb::CSR_DMA_CTRL, tb::dma_ctrl(tb::DMA_TO_GAMMA));
      target.tick_until([&] { return target.memory.counters().read_bursts == 1; }, 2000, "the AR of the table beats");

      // nothing else on the host port or the bus until the transfer is over
      const uint64_t enqueue = target.cycle() + 40;
      planned_beat = enqueue + pop_delay - static_cast<uint64_t>(lead);
      target.memory.hold_reads_until(planned_beat);
      target.tick(enqueue - target.cycle());
      target.source.enqueue(frame);
      target.tick(200);

      wait_in_wff(target, third_wait);
      uint32_t status = target.host.read(tb::CSR_DMA_STATUS);
      if (status != tb::DMA_DONE) target.fail(scenario.name + ": DMA_STATUS " + std::to_string(status) + ", DONE expected");
      target.host.write(GAMMA_CTRL, 1);
      target.source.enqueue(frame);
    };
    int failures = bench.failures();
    tb::Observed observed = tb::run_rtl(bench, scenario);
    if (bench.failures() != failures) break;

    // the cycle each word is taken, with no host write and no gamma wait
    const std::vector<uint64_t> &beats = bench.memory.read_beat_cycles();
    const uint64_t swap = issue_cycle(observed.issues, swap_pop);
    if (beats.size() != 2 || swap == 0) {
      bench.fail(scenario.name + ": " + std::to_string(beats.size()) + " R beats and swap pop cycle " +
                 std::to_string(swap));
      break;
    }
    int count = 0;
    uint64_t taken = 0;
    for (int index = 0; index < WORDS; ++index) {
      taken = std::max(beats[static_cast<size_t>(index / 4)] + R_TO_TABLES + static_cast<uint64_t>(index % 4), taken + 1);
      if (taken <= swap) ++count;
    }
    counts_seen.insert(count);
    summary << " " << static_cast<int64_t>(swap - beats[0]) << ":" << count;

    // the model takes the bank contents the rule gives, as host writes in the two waits
    auto expected_for = [&](int before) {
      std::vector<tb::Stage> stages(3);
      stages[0].waiting_pc = first_wait;
      stages[0].input = frame;
      stages[1].waiting_pc = second_wait;
      stages[1].host = shadow_writes(merged(shadow, transfer, before, true));
      stages[1].host.push_back({GAMMA_CTRL, 1});
      stages[1].input = frame;
      stages[2].waiting_pc = third_wait;
      stages[2].host = shadow_writes(merged(active, transfer, before, false));
      stages[2].host.push_back({GAMMA_CTRL, 1});
      stages[2].input = frame;
      return tb::run_model_staged(scenario, bench.config(), stages);
    };
    tb::Expected expected = expected_for(count);
    if (expected.stage_pcs != std::vector<uint32_t>{first_wait, second_wait, third_wait})
      bench.fail(scenario.name + ": the model did not wait where the test expects");
    for (int other : {count - 1, count + 1})
      if (other >= 0 && other <= WORDS && same_results(expected_for(other), expected))
        bench.fail(scenario.name + ": the gammas give the same results with " + std::to_string(other) + " and " +
                   std::to_string(count) + " words before the swap, so the check cannot see a one-cycle shift");
    if (!tb::compare(bench, scenario, expected, observed)) {
      std::string matching;
      for (int before = 0; before <= WORDS; ++before)
        if (same_writes(expected_for(before), observed)) matching += " " + std::to_string(before);
      bench.note(scenario.name + ": R beats in cycles " + std::to_string(beats[0]) + " and " + std::to_string(beats[1]) +
                 " (planned " + std::to_string(planned_beat) + "), swap pop in cycle " + std::to_string(swap) + ", " +
                 std::to_string(count) + " words expected before the swap; results match" +
                 (matching.empty() ? std::string(" no split") : " " + matching + " words before"));
    }
  }
  bench.note("swap cycle after the first R beat : words taken before the swap," + summary.str());
  for (int count = 0; count <= WORDS; ++count)
    if (!counts_seen.count(count))
      bench.fail("no placement left " + std::to_string(count) + " words before the swap");
}

}  // namespace top
}  // namespace fbd
