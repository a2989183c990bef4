#pragma once

#include <array>
#include <cstdio>
#include <sstream>
#include <string>
#include <vector>

#include "fbd_encode.h"
#include "fbd_model.h"

namespace selftest {

extern fbd::Config config;
extern int passed;
extern int failed;

void check(bool ok, const std::string &name, const std::string &detail = "");

template <class Got, class Want>
void expect_eq(const Got &got, const Want &want, const std::string &name) {
  if (got == static_cast<Got>(want)) {
    check(true, name);
    return;
  }
  std::ostringstream text;
  text << "got 0x" << std::hex << static_cast<unsigned long long>(got) << " want 0x"
       << static_cast<unsigned long long>(want);
  check(false, name, text.str());
}

std::string join(const std::vector<uint32_t> &values);
void expect_pcs(const fbd::Model &model, const std::vector<uint32_t> &want, const std::string &name);
void expect_lanes(const std::vector<uint16_t> &got, const std::vector<uint16_t> &want, const std::string &name);
std::vector<uint16_t> splat(uint16_t value);

class Bench {
 public:
  explicit Bench(const fbd::Config &bench_config = config) : model(bench_config) {}

  void put(uint32_t pc, uint64_t scalar, uint64_t vector = 0, uint32_t pixel = 0) {
    model.write_bundle(pc, fbd::enc::bundle(scalar, vector, pixel));
  }
  void csr(uint32_t offset, uint32_t value) { model.host_write(offset, value); }
  void coef(int set, std::array<int, 5> c, int shift, int32_t bias, int sat_lo, int sat_hi);
  fbd::Model::State go(uint32_t start = 0, uint64_t max_cycles = 200000);
  void feed_containers(const std::vector<uint16_t> &containers, bool first_user, bool last);
  std::vector<uint32_t> pcs() const;

  fbd::Model model;
};

void test_encode();
void test_scalar();
void test_loops();
void test_errors();
void test_memory();
void test_vector();
void test_dot();
void test_window();
void test_stream();
void test_pixel();
void test_dma();

}  // namespace selftest
