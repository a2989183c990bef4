#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "fbd_tnr_bench.h"
#include "fbd_tnr_sequence.h"

namespace fbd {
namespace tnr {
namespace tests {

using tb::Bench;
using tb::Picture;

struct Options {
  std::string sequence;
  std::string output;
  std::string vectors;
  std::string registers;
};

using TestFunction = void (*)(Bench &, const Options &);

struct TestEntry {
  const char *name;
  TestFunction run;
};

std::vector<TestEntry> &registry();

struct Registrar {
  Registrar(const char *name, TestFunction run) { registry().push_back(TestEntry{name, run}); }
};

#define TNR_TEST(name)                                                              \
  static void test_##name(Bench &bench, const Options &options);                    \
  static const Registrar registrar_##name(#name, test_##name);                      \
  static void test_##name(Bench &bench, [[maybe_unused]] const Options &options)

// a textured canvas that wraps at its edges, sampled at integer positions
class Texture {
 public:
  Texture(Bench &bench, int detail);
  int luma(int x, int y) const;
  int chroma(int x, int y) const;

 private:
  static constexpr int WIDTH = 1024;
  static constexpr int HEIGHT = 256;
  std::vector<uint16_t> luma_;
  std::vector<uint16_t> blue_;
  std::vector<uint16_t> red_;
};

// the canvas seen through a window whose top left corner is at (left, top), with Gaussian noise
Picture render(Bench &bench, const Texture &texture, int width, int height, int left, int top, double sigma);
// another texture pasted over a rectangle of the picture
void paste(Bench &bench, Picture &picture, const Texture &texture, int x, int y, int width, int height, double sigma);
Picture random_picture(Bench &bench, int width, int height);

// buffers, pitches, penalties and weight tables of a realistic setup for this frame size
FrameRegisters frame_setup(int width, int height);
void set_size(FrameRegisters &registers, int width, int height);
// the specification's smallest safe delay for line period P, plus an allowance for the fill
uint32_t release_delay(int width, uint64_t period, uint32_t allowance);
// line period that keeps release_delay below the value that would stall the input
uint64_t release_period(int width, uint32_t allowance);

// rst_n, registers, and CTRL.ENABLE
void start(Bench &bench, const FrameRegisters &registers);
void set_memory(Bench &bench, int latency, int spread, int ready_percent);

}  // namespace tests
}  // namespace tnr
}  // namespace fbd
