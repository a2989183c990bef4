#include <cstdlib>
#include <cstring>

#include "selftest.h"

namespace selftest {

fbd::Config config;
int passed = 0;
int failed = 0;

void check(bool ok, const std::string &name, const std::string &detail) {
  if (ok) {
    ++passed;
    return;
  }
  ++failed;
  std::printf("FAIL [lanes %d rows %d] %s %s\n", config.lanes, config.win_rows, name.c_str(), detail.c_str());
}

std::string join(const std::vector<uint32_t> &values) {
  std::ostringstream text;
  for (size_t i = 0; i < values.size(); ++i) text << (i ? " " : "") << values[i];
  return text.str();
}

void expect_pcs(const fbd::Model &model, const std::vector<uint32_t> &want, const std::string &name) {
  std::vector<uint32_t> got;
  for (const fbd::Issue &issue : model.issues()) got.push_back(issue.pc);
  check(got == want, name, "got [" + join(got) + "] want [" + join(want) + "]");
}

void expect_lanes(const std::vector<uint16_t> &got, const std::vector<uint16_t> &want, const std::string &name) {
  if (got == want) {
    check(true, name);
    return;
  }
  std::ostringstream text;
  for (size_t i = 0; i < got.size() && i < want.size(); ++i) {
    if (got[i] != want[i]) {
      text << "lane " << i << " got 0x" << std::hex << got[i] << " want 0x" << want[i] << std::dec;
      break;
    }
  }
  if (got.size() != want.size()) text << " size " << got.size() << " vs " << want.size();
  check(false, name, text.str());
}

std::vector<uint16_t> splat(uint16_t value) { return std::vector<uint16_t>(config.lanes, value); }

void Bench::coef(int set, std::array<int, 5> c, int shift, int32_t bias, int sat_lo, int sat_hi) {
  using namespace fbd::enc;
  csr(coef_offset(set, 0), coef_pair(c[0], c[1]));
  csr(coef_offset(set, 1), coef_pair(c[2], c[3]));
  csr(coef_offset(set, 2), coef_c4_shift(c[4], shift));
  csr(coef_offset(set, 3), static_cast<uint32_t>(bias));
  csr(coef_offset(set, 4), coef_saturation(sat_lo, sat_hi));
}

fbd::Model::State Bench::go(uint32_t start, uint64_t max_cycles) {
  csr(fbd::enc::CSR_START_PC, start);
  csr(fbd::enc::CSR_CTRL, 1u << fbd::enc::CTRL_RUN);
  return model.run_until(max_cycles);
}

void Bench::feed_containers(const std::vector<uint16_t> &containers, bool first_user, bool last) {
  size_t beats = (containers.size() + 7) / 8;
  for (size_t j = 0; j < beats; ++j) {
    fbd::Beat beat;
    for (size_t k = 0; k < 8; ++k) {
      size_t index = 8 * j + k;
      beat.data[k] = index < containers.size() ? containers[index] : 0;
    }
    beat.user = first_user && j == 0;
    beat.last = last && j == beats - 1;
    model.feed(beat);
  }
}

std::vector<uint32_t> Bench::pcs() const {
  std::vector<uint32_t> result;
  for (const fbd::Issue &issue : model.issues()) result.push_back(issue.pc);
  return result;
}

}  // namespace selftest

int main(int argc, char **argv) {
  using namespace selftest;
  for (int i = 1; i + 1 < argc; i += 2) {
    if (!std::strcmp(argv[i], "--lanes")) config.lanes = std::atoi(argv[i + 1]);
    if (!std::strcmp(argv[i], "--rows")) config.win_rows = std::atoi(argv[i + 1]);
    if (!std::strcmp(argv[i], "--max-line")) config.max_line = std::atoi(argv[i + 1]);
  }

  test_encode();
  test_scalar();
  test_loops();
  test_errors();
  test_memory();
  test_vector();
  test_dot();
  test_window();
  test_stream();
  test_pixel();
  test_dma();

  std::printf("config: lanes %d, rows %d, max line %d\n", config.lanes, config.win_rows, config.max_line);
  std::printf("model: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
