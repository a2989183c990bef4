#include "fbd_scenario.h"

#include <cstdio>
#include <map>
#include <sstream>

#include "Vfbd_top.h"

namespace fbd {
namespace tb {

namespace {

bool is_wfl(const enc::Bundle &bundle) { return enc::field(enc::scalar_slot(bundle), 42, 6) == enc::SOP_WFL; }

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

std::string describe_write(const WriteRecord &write) {
  static const char *const port_names[] = {"srf.A", "srf.B", "vrf.L", "vrf.V", "vrf.P"};
  std::ostringstream text;
  text << port_names[write.port] << " index " << write.index << " ";
  if (write.port <= PORT_SRF_B) {
    text << hex(write.scalar);
  } else {
    text << "lanes";
    char lane[8];
    for (uint16_t value : write.lanes) {
      std::snprintf(lane, sizeof lane, " %04x", value);
      text << lane;
    }
  }
  return text.str();
}

bool same_value(const WriteRecord &a, const WriteRecord &b) {
  if (a.port <= PORT_SRF_B) return a.scalar == b.scalar;
  return a.lanes == b.lanes;
}

void report(Bench &bench, const Scenario &scenario, const std::string &item, const std::string &expected,
            const std::string &seen) {
  bench.fail("program " + scenario.name + " seed " + std::to_string(bench.seed()) + ": first difference in " + item +
             "\n    expected " + expected + "\n    seen     " + seen);
}

int load_latency(uint32_t op) {
  switch (op) {
    case enc::SOP_LW:
    case enc::SOP_VLD: return enc::L_LD;
    case enc::SOP_LWS: return enc::L_LDS;
    case enc::SOP_TAS:
    case enc::SOP_FAA: return enc::L_AT;
    default: return 0;
  }
}

// The latency counter runs in issue and port-stall cycles and freezes in stream stalls. An access whose
// interval meets an idle cycle (after a halt) is left out, because the trace no longer shows its counter.
void check_latency(Bench &bench, const Scenario &scenario, const Observed &observed, uint32_t cause) {
  size_t checked = 0;
  for (const IssueRecord &issue : observed.issues) {
    if (issue.pc >= scenario.program.size()) continue;
    uint64_t slot = enc::scalar_slot(scenario.program[issue.pc]);
    uint32_t op = static_cast<uint32_t>(enc::field(slot, 42, 6));
    int latency = load_latency(op);
    if (!latency) continue;
    int port = op == enc::SOP_VLD ? PORT_VRF_L : PORT_SRF_B;
    int index = static_cast<int>(enc::field(slot, 37, 5)) & (op == enc::SOP_VLD ? 0x1f : 0xf);

    uint64_t due = issue.cycle;
    int counted = 0;
    bool traced = true;
    for (uint64_t cycle = issue.cycle;; ++cycle) {
      uint64_t position = cycle - observed.first_cycle;
      if (position >= observed.kind_by_cycle.size() || observed.kind_by_cycle[position] == 3) {
        traced = false;
        break;
      }
      if (observed.kind_by_cycle[position] != 2 && ++counted == latency) {
        due = cycle;
        break;
      }
    }
    if (!traced) continue;
    const WriteRecord *found = nullptr;
    for (const WriteRecord &write : observed.writes) {
      if (write.port == port && write.index == index && write.cycle > issue.cycle) {
        found = &write;
        break;
      }
    }
    // a faulting access writes nothing, which the register comparison already covers
    if (!found && cause != 0) continue;
    ++checked;
    if (!found || found->cycle != due) {
      report(bench, scenario, "latency of the access at pc " + std::to_string(issue.pc) + " issued in cycle " +
                                  std::to_string(issue.cycle),
             "write in cycle " + std::to_string(due),
             found ? "write in cycle " + std::to_string(found->cycle) : std::string("no write"));
      return;
    }
  }
  if (checked == 0) report(bench, scenario, "latency check", "at least one load checked", "none");
}

using RegisterKey = std::pair<int, int>;

std::map<RegisterKey, std::vector<const WriteRecord *>> by_register(const std::vector<WriteRecord> &writes) {
  std::map<RegisterKey, std::vector<const WriteRecord *>> result;
  for (const WriteRecord &write : writes) {
    int file = write.port <= PORT_SRF_B ? 0 : 1;
    result[RegisterKey(file, write.index)].push_back(&write);
  }
  return result;
}


}  // namespace

std::vector<StreamBeat> make_lines(const std::vector<std::vector<uint16_t>> &lines, int components,
                                   bool start_of_frame) {
  std::vector<StreamBeat> beats;
  for (size_t line = 0; line < lines.size(); ++line) {
    const std::vector<uint16_t> &containers = lines[line];
    size_t count = (containers.size() + 7) / 8;
    for (size_t beat = 0; beat < count; ++beat) {
      StreamBeat out{};
      for (size_t k = 0; k < 8; ++k) {
        size_t index = 8 * beat + k;
        out.data[k] = index < containers.size() ? containers[index] : 0;
      }
      out.last = beat + 1 == count;
      out.user = start_of_frame && line == 0 && beat == 0;
      beats.push_back(out);
    }
  }
  (void)components;
  return beats;
}

Observed run_rtl(Bench &bench, const Scenario &scenario) {
  Observed observed;
  if (!scenario.preloaded) {
    for (const auto &write : scenario.setup) bench.host.write(write.first, write.second);
    bench.load_program(scenario.program);
    bench.source.enqueue(scenario.input);
  }
  bench.sink.clear();

  std::vector<bool> wfl_pc(enc::IMEM_DEPTH, false);
  for (size_t pc = 0; pc < scenario.program.size(); ++pc) wfl_pc[pc] = is_wfl(scenario.program[pc]);
  std::vector<HostOpPtr> line_reads;
  std::vector<size_t> wfl_issue_index;

  bench.trace.clear();
  bench.trace.on_issue = [&](const IssueRecord &issue) {
    if (!scenario.check_line_cycles || issue.pc >= wfl_pc.size() || !wfl_pc[issue.pc]) return;
    wfl_issue_index.push_back(bench.trace.issues.size() - 1);
    if (wfl_issue_index.size() > 1) line_reads.push_back(bench.host.post_read(enc::CSR_LINE_CYCLES));
  };

  if (scenario.launch)
    scenario.launch(bench);
  else
    bench.start(scenario.start_pc);
  bool halted = bench.poll_halted(scenario.cycle_limit);
  bench.trace.on_issue = nullptr;
  if (!halted) {
    bench.fail("program " + scenario.name + ": core did not halt within " + std::to_string(scenario.cycle_limit) +
               " cycles, status " + std::to_string(bench.host.read(enc::CSR_STATUS)) + ", pc " +
               std::to_string(bench.host.read(enc::CSR_PC)));
    observed.issues = bench.trace.issues;
    observed.writes = bench.trace.writes;
    for (const ReceivedBeat &beat : bench.sink.beats()) observed.output.push_back(beat.beat);
    return observed;
  }
  for (const HostOpPtr &read : line_reads) bench.host.wait(read);
  observed.line_cycles_after_halt = bench.host.read(enc::CSR_LINE_CYCLES);
  observed.cause = bench.host.read(enc::CSR_CAUSE);
  observed.error_pc = bench.host.read(enc::CSR_ERROR_PC);
  for (uint32_t address : scenario.memory_reads) observed.memory.push_back(bench.host.read(enc::HOST_DMEM_BASE + address));

  // drain the output FIFO into the sink
  bench.tick_until(
      [&] {
        if (bench.sink.offered()) return false;
        return ((bench.host.read(enc::CSR_STREAM_STATUS) >> 8) & 0x1f) == 0 && !bench.sink.offered();
      },
      200000, "output drain");

  observed.issues = bench.trace.issues;
  observed.writes = bench.trace.writes;
  observed.first_cycle = bench.trace.first_cycle;
  observed.kind_by_cycle = bench.trace.kind_by_cycle;
  for (const ReceivedBeat &beat : bench.sink.beats()) observed.output.push_back(beat.beat);
  for (const HostOpPtr &read : line_reads) observed.line_cycles.push_back(read->read_data);

  // a line closed by the next wfl keeps the real-time contract when only that wfl waited
  for (size_t line = 0; line + 1 < wfl_issue_index.size(); ++line) {
    size_t first = wfl_issue_index[line] + 1;
    size_t last = wfl_issue_index[line + 1];
    bool contract = observed.issues[last].idle_cycles == 0;
    for (size_t index = first; index < last; ++index) {
      const IssueRecord &issue = observed.issues[index];
      if (issue.stream_stalls != 0 || issue.idle_cycles != 0) contract = false;
    }
    observed.line_contract.push_back(contract);
  }
  return observed;
}

bool compare(Bench &bench, const Scenario &scenario, const Expected &expected, const Observed &observed) {
  int before = bench.failures();

  if (!expected.halted) report(bench, scenario, "model run", "a halt within the cycle limit", "no halt");

  // trace_pc has PC_BITS bits, so a fetch past the end shows as its address modulo the memory size
  size_t issues = ports_only ? 0 : std::min(expected.pcs.size(), observed.issues.size());
  for (size_t index = 0; index < issues; ++index) {
    if ((expected.pcs[index] & (enc::IMEM_DEPTH - 1)) != observed.issues[index].pc) {
      report(bench, scenario, "issued PC #" + std::to_string(index), std::to_string(expected.pcs[index]),
             std::to_string(observed.issues[index].pc) + " at cycle " + std::to_string(observed.issues[index].cycle));
      break;
    }
    if (expected.port_stalls[index] != observed.issues[index].port_stalls) {
      report(bench, scenario, "port-stall cycles before issue #" + std::to_string(index) + " (pc " +
                                  std::to_string(expected.pcs[index]) + ")",
             std::to_string(expected.port_stalls[index]), std::to_string(observed.issues[index].port_stalls));
      break;
    }
  }
  if (!ports_only && expected.pcs.size() != observed.issues.size())
    report(bench, scenario, "number of issued bundles", std::to_string(expected.pcs.size()),
           std::to_string(observed.issues.size()));

  auto expected_writes = by_register(expected.writes);
  if (ports_only) expected_writes.clear();
  auto observed_writes = by_register(observed.writes);
  for (const auto &entry : expected_writes) {
    const char *file = entry.first.first == 0 ? "r" : "v";
    std::string name = std::string(file) + std::to_string(entry.first.second);
    const auto &want = entry.second;
    auto found = observed_writes.find(entry.first);
    size_t seen_count = found == observed_writes.end() ? 0 : found->second.size();
    size_t common = std::min(want.size(), seen_count);
    bool differ = false;
    for (size_t index = 0; index < common; ++index) {
      const WriteRecord &seen = *found->second[index];
      if (!same_value(*want[index], seen)) {
        report(bench, scenario, "write #" + std::to_string(index) + " to " + name, describe_write(*want[index]),
               describe_write(seen) + " at cycle " + std::to_string(seen.cycle));
        differ = true;
        break;
      }
    }
    if (!differ && want.size() != seen_count)
      report(bench, scenario, "number of writes to " + name, std::to_string(want.size()), std::to_string(seen_count));
  }
  for (const auto &entry : observed_writes) {
    if (expected_writes.count(entry.first)) continue;
    std::string name = std::string(entry.first.first == 0 ? "r" : "v") + std::to_string(entry.first.second);
    report(bench, scenario, "writes to " + name, "none", describe_write(*entry.second.front()));
  }

  size_t beats = std::min(expected.output.size(), observed.output.size());
  for (size_t index = 0; index < beats; ++index) {
    if (!(expected.output[index] == observed.output[index])) {
      report(bench, scenario, "output beat #" + std::to_string(index), describe(expected.output[index]),
             describe(observed.output[index]));
      break;
    }
  }
  if (expected.output.size() != observed.output.size())
    report(bench, scenario, "number of output beats", std::to_string(expected.output.size()),
           std::to_string(observed.output.size()));

  if (expected.memory.size() != observed.memory.size()) {
    report(bench, scenario, "number of memory words", std::to_string(expected.memory.size()),
           std::to_string(observed.memory.size()));
  } else {
    for (size_t index = 0; index < expected.memory.size(); ++index) {
      if (expected.memory[index] != observed.memory[index]) {
        report(bench, scenario, "data-memory word " + hex(scenario.memory_reads[index]) + " after the halt",
               hex(expected.memory[index]), hex(observed.memory[index]));
        break;
      }
    }
  }
  if (scenario.check_access_latency && !ports_only) check_latency(bench, scenario, observed, expected.cause);

  if (expected.cause != observed.cause)
    report(bench, scenario, "CAUSE", std::to_string(expected.cause), std::to_string(observed.cause));
  if (expected.error_pc != observed.error_pc)
    report(bench, scenario, "ERROR_PC", std::to_string(expected.error_pc), std::to_string(observed.error_pc));

  if (scenario.check_line_cycles) {
    if (!ports_only && expected.line_cycles.size() != observed.line_cycles.size())
      report(bench, scenario, "number of lines", std::to_string(expected.line_cycles.size()),
             std::to_string(observed.line_cycles.size()));
    size_t lines = std::min(expected.line_cycles.size(), observed.line_cycles.size());
    for (size_t line = 0; line < lines; ++line) {
      if (!observed.line_contract[line]) continue;
      if (expected.line_cycles[line] != observed.line_cycles[line]) {
        report(bench, scenario, "LINE_CYCLES of line " + std::to_string(line),
               std::to_string(expected.line_cycles[line]), std::to_string(observed.line_cycles[line]));
        break;
      }
    }
    if (expected.line_cycles_after_halt != observed.line_cycles_after_halt)
      report(bench, scenario, "LINE_CYCLES after the halt", std::to_string(expected.line_cycles_after_halt),
             std::to_string(observed.line_cycles_after_halt));
  }
  return bench.failures() == before;
}

bool model_only = false;

Observed run_and_compare_observed(Bench &bench, const Scenario &scenario, bool *same) {
  Expected expected = run_model(scenario, bench.config());
  if (model_only) {
    std::printf("  model %s: %s, cause %u at pc %u, %zu issues, %zu writes, %zu output beats, lines", scenario.name.c_str(),
                expected.halted ? "halted" : "not halted", expected.cause, expected.error_pc, expected.pcs.size(),
                expected.writes.size(), expected.output.size());
    for (uint32_t cycles : expected.line_cycles) std::printf(" %u", cycles);
    std::printf("\n");
    if (!expected.halted) bench.fail("model did not halt");
    if (same) *same = expected.halted;
    return Observed();
  }
  Observed observed = run_rtl(bench, scenario);
  bool result = compare(bench, scenario, expected, observed);
  if (same) *same = result;
  return observed;
}

bool run_and_compare(Bench &bench, const Scenario &scenario) {
  bool same = false;
  run_and_compare_observed(bench, scenario, &same);
  return same;
}

}  // namespace tb
}  // namespace fbd
