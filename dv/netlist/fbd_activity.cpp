#include "fbd_activity.h"

#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>

#include "Vfbd_top.h"
#include "verilated_saif_c.h"

namespace fbd {
namespace netlist {

namespace {

// the trace is written in ps at the clock of the SDC, so that rates come out per second
constexpr uint64_t half_period_ps = 1389;

}  // namespace

ActivityWindows::ActivityWindows(tb::Bench &bench) : bench_(bench) {
  const char *stem = std::getenv("FBD_ACTIVITY_STEM");
  const char *windows = std::getenv("FBD_ACTIVITY_WINDOWS");
  if (!stem || !windows) return;
  std::istringstream fields(windows);
  fields >> line_ >> active_.offset >> active_.cycles >> blanking_.offset >> blanking_.cycles;
  if (!fields || line_ == 0 || active_.cycles == 0 || blanking_.cycles == 0) {
    bench.fail("FBD_ACTIVITY_WINDOWS needs LINE ACTIVE_OFFSET ACTIVE_CYCLES BLANKING_OFFSET BLANKING_CYCLES");
    return;
  }
  stem_ = stem;
  enabled_ = true;
  bench.on_eval = [this] { on_eval(); };
}

ActivityWindows::~ActivityWindows() {
  if (!enabled_) return;
  bench_.on_eval = nullptr;
  std::ofstream summary(stem_ + ".windows");
  for (const Window *window : {&active_, &blanking_}) {
    if (!window->done) {
      std::printf("FAIL the %s window did not close\n", window->name);
      continue;
    }
    summary << window->name << " line " << line_ << " first " << window->first << " cycles " << window->cycles
            << " output_beats " << window->beats << "\n";
  }
}

// output line numbers count from 1 in the order of the beats
void ActivityWindows::on_eval() {
  const auto &beats = bench_.sink.beats();
  for (; beats_seen_ < beats.size(); ++beats_seen_) {
    if (lines_seen_ + 1 == line_ && !line_started_) {
      line_started_ = true;
      line_first_cycle_ = beats[beats_seen_].cycle;
    }
    if (beats[beats_seen_].beat.last) {
      ++lines_seen_;
      if (lines_seen_ == line_) {
        line_finished_ = true;
        line_last_cycle_ = beats[beats_seen_].cycle;
      }
    }
  }
  if (line_started_) step(active_, line_first_cycle_);
  if (line_finished_) step(blanking_, line_last_cycle_);
}

void ActivityWindows::step(Window &window, uint64_t anchor_cycle) {
  if (window.done) return;
  if (!window.placed) {
    window.first = anchor_cycle + window.offset;
    window.placed = true;
  }
  const uint64_t cycle = bench_.cycle();
  const bool rising = bench_.top().clk;

  // The writer takes the first dump as the start of its duration, so each window gets a writer of its own
  // with the time counted from its opening edge. Both windows open and close just after a rising edge.
  if (!window.open && cycle >= window.first && rising) {
    // A writer also counts every bit that is high at its first dump as one toggle. A second file, closed
    // at the opening edge, holds exactly those counts, so that they can be taken off.
    window.start.reset(new VerilatedSaifC);
    bench_.top().trace(window.start.get(), 99);
    window.start->open((stem_ + "_" + window.name + "_start.saif").c_str());
    window.start->dump(0);
    window.start->close();

    window.saif.reset(new VerilatedSaifC);
    bench_.top().trace(window.saif.get(), 99);
    window.saif->open((stem_ + "_" + window.name + ".saif").c_str());
    window.open = true;
    window.beats = bench_.sink.beats().size();
  }
  if (!window.open) return;

  window.saif->dump((2 * (cycle - window.first) + (rising ? 0 : 1)) * half_period_ps);
  if (cycle >= window.first + window.cycles && rising) {
    window.saif->close();
    window.open = false;
    window.done = true;
    window.beats = bench_.sink.beats().size() - window.beats;
  }
}

}  // namespace netlist
}  // namespace fbd
