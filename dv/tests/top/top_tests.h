#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "fbd_bench.h"
#include "fbd_encode.h"
#include "fbd_scenario.h"

namespace fbd {
namespace top {

using namespace fbd::enc;
using tb::Bench;
using tb::Response;
using tb::Scenario;
using tb::StreamBeat;

using TestFunction = void (*)(Bench &);

struct TestEntry {
  const char *name;
  TestFunction function;
};

std::vector<TestEntry> &registry();

struct Registration {
  Registration(const char *name, TestFunction function) { registry().push_back(TestEntry{name, function}); }
};

#define TOP_TEST(name)                                                  \
  static void test_##name(::fbd::top::Bench &bench);                    \
  static ::fbd::top::Registration registration_##name(#name, test_##name); \
  static void test_##name(::fbd::top::Bench &bench)

// bundle list with the address of the next bundle at hand
class Program {
 public:
  uint32_t here() const { return static_cast<uint32_t>(bundles_.size()); }
  uint32_t add(uint64_t scalar = 0, uint64_t vector = 0, uint32_t pixel = 0) {
    bundles_.push_back(bundle(scalar, vector, pixel));
    return here() - 1;
  }
  void nops(int count) {
    for (int index = 0; index < count; ++index) add();
  }
  void pad_to(uint32_t address) {
    while (here() < address) add();
  }
  void set(uint32_t address, uint64_t scalar, uint64_t vector = 0, uint32_t pixel = 0) {
    bundles_.at(address) = bundle(scalar, vector, pixel);
  }
  void set_scalar(uint32_t address, uint64_t scalar) {
    Bundle &b = bundles_.at(address);
    b = bundle(scalar, vector_slot(b), pixel_slot(b));
  }
  void set_vector(uint32_t address, uint64_t vector) {
    Bundle &b = bundles_.at(address);
    b = bundle(scalar_slot(b), vector, pixel_slot(b));
  }
  const std::vector<Bundle> &bundles() const { return bundles_; }

 private:
  std::vector<Bundle> bundles_;
};

// load a 32-bit constant with lui and ori
void load_constant(Program &program, int rd, uint32_t value);

// random pixel lines, values below 1 << bits
std::vector<std::vector<uint16_t>> random_lines(Bench &bench, int lines, int containers, int bits);

// words of a control register set as the host writes them
void add_coef_set(Scenario &scenario, int set, const int coef[5], int shift, int32_t bias, int sat_lo, int sat_hi);

Scenario make_scenario(const std::string &name, const Program &program);

// unrolled window program over one frame with 1x1, 3x3, 5x5 and 7x7 products, one push per word; LINE_WIDTH is
// written as line_width when it is given, else as width
Scenario window_scenario(Bench &bench, const std::string &name, int width, int lines, bool pop_after_adv,
                         int64_t line_width = -1);

}  // namespace top
}  // namespace fbd
