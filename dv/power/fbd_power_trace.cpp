#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <string>

#include "Vfbd_top.h"
#include "Vfbd_top__Dpi.h"
#include "fbd_bench.h"
#include "verilated_vcd_c.h"

namespace {

const char *const window_names[] = {"active", "blanking"};

struct Recorder {
  std::unique_ptr<VerilatedVcdC> vcd;
  std::FILE *windows = nullptr;
  bool installed = false;
  bool dumping = false;
  bool first_sample = false;
  uint64_t first_time = 0;
  uint64_t last_time = 0;
  uint64_t samples = 0;
};

Recorder recorder;

std::string stem() {
  const char *path = std::getenv("FBD_POWER_STEM");
  return path ? path : "power";
}

// The model is sampled once a cycle, before the next falling edge is evaluated, so every register shows
// the value it took at the last rising edge.
void sample(fbd::tb::Bench &bench) {
  if (!recorder.dumping) return;
  if (!recorder.vcd) {
    bench.top().contextp()->traceEverOn(true);
    recorder.vcd.reset(new VerilatedVcdC);
    bench.top().trace(recorder.vcd.get(), 99);
    recorder.vcd->open((stem() + ".vcd").c_str());
    recorder.windows = std::fopen((stem() + ".windows").c_str(), "w");
  }
  uint64_t time = bench.top().contextp()->time();
  if (recorder.first_sample) {
    recorder.first_time = time;
    recorder.samples = 0;
    recorder.first_sample = false;
  }
  recorder.vcd->dump(time);
  recorder.last_time = time;
  ++recorder.samples;
}

}  // namespace

void fbd_power_window_open(int window) {
  fbd::tb::Bench *bench = fbd::tb::current_bench();
  if (!bench) return;
  if (!recorder.installed) {
    std::function<void()> previous = bench->on_tick;
    bench->on_tick = [bench, previous] {
      if (previous) previous();
      sample(*bench);
    };
    recorder.installed = true;
  }
  recorder.dumping = true;
  recorder.first_sample = true;
}

void fbd_power_window_close(int window) {
  recorder.dumping = false;
  if (!recorder.vcd || !recorder.windows || recorder.samples == 0) return;
  std::fprintf(recorder.windows, "%s %llu %llu %llu\n", window_names[window & 1],
               static_cast<unsigned long long>(recorder.first_time),
               static_cast<unsigned long long>(recorder.last_time),
               static_cast<unsigned long long>(recorder.samples));
  std::fflush(recorder.windows);
  recorder.vcd->flush();
  // The writer is destroyed here, while the model still exists, because destroying it after the model
  // crashes at exit.
  if (window == 1) {
    recorder.vcd->close();
    recorder.vcd.reset();
    std::fclose(recorder.windows);
    recorder.windows = nullptr;
  }
}
