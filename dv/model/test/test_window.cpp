#include <algorithm>
#include <map>

#include "selftest.h"

namespace selftest {

using namespace fbd::enc;

namespace {

const int coefficients[5] = {1, 3, 5, 7, 9};

uint16_t pixel(int line, int x) { return static_cast<uint16_t>((line * 0x400 + x * 3 + 3) & 0x3fff); }

// Presented cell j after advance k (1 to N) of pass p, from the cell formula and both border rules.
// Rows above the first line repeat it and flush passes repeat the last.
struct Expected {
  int lanes;
  int rows;
  int halo;
  int width;
  int lines;

  uint16_t cell(int pass, int k, int row, int column) const {
    int line = std::min(std::max(pass - (rows - 1) + row, 0), lines - 1);
    int x = std::min(std::max(lanes * (k - 1) + column - halo, 0), width - 1);
    return pixel(line, x);
  }

  int64_t horizontal(int pass, int k, int row, int column, int terms, int lane) const {
    int m = (terms - 1) / 2;
    int64_t sum = 0;
    for (int t = 0; t < terms; ++t) sum += coefficients[t] * cell(pass, k, row, halo + lane + column + t - m);
    return sum;
  }

  int64_t vertical(int pass, int k, int row, int column, int terms, int lane) const {
    int m = (terms - 1) / 2;
    int64_t sum = 0;
    for (int t = 0; t < terms; ++t) sum += coefficients[t] * cell(pass, k, halo + row + t - m, halo + lane + column);
    return sum;
  }
};

struct Probe {
  enum Kind { Cells, Acc } kind;
  int pass;
  int k;
  int acc;
  bool vertical;
  int row;
  int column;
  int terms;
};

void window_passes(int width, uint32_t register_value) {
  const int lanes = config.lanes;
  const int rows = config.win_rows;
  const int halo = (rows - 1) / 2;
  const int rows_per_word = lanes / 16;
  const int interval = 2 * rows_per_word;
  const int lines = 3;
  const int words = (width + lanes - 1) / lanes;
  const std::string tag = "LINE_WIDTH " + std::to_string(register_value) + ": ";
  Expected expected{lanes, rows, halo, width, lines};

  Bench b;
  b.csr(CSR_LINE_WIDTH, register_value);
  b.coef(1, {coefficients[0], coefficients[1], coefficients[2], coefficients[3], coefficients[4]}, 0, 0, -32768,
         32767);
  for (int line = 0; line < lines; ++line) {
    std::vector<uint16_t> containers(width);
    for (int x = 0; x < width; ++x) containers[x] = pixel(line, x);
    b.feed_containers(containers, line == 0, true);
  }

  std::map<uint32_t, uint64_t> scalar;
  std::map<uint32_t, uint64_t> vector;
  std::map<uint32_t, std::vector<Probe>> probes;
  uint32_t pc = 0;
  int five = halo >= 2 ? 5 : 3;
  for (int pass = 0; pass < lines + halo; ++pass) {
    uint32_t mode = pass == 0 ? ADV_FIRST : pass < lines ? ADV_NORMAL : ADV_FLUSH;
    for (int k = 0; k <= words; ++k) {
      if (k < words && pass < lines) scalar[pc] = s_pop(1);
      uint32_t adv = pc + 1;
      scalar[adv] = s_adv(1, mode);
      uint32_t before = adv + rows_per_word - 1;
      uint32_t after = adv + rows_per_word;
      if (k >= 2) probes[before].push_back({Probe::Cells, pass, k - 1, 0, false, 0, 0, 0});
      if (k >= 1) probes[after].push_back({Probe::Cells, pass, k, 0, false, 0, 0, 0});

      // dot products just before and just after the advance becomes visible
      if (k >= 2 && pass == 1) {
        vector[after] = v_doth(0, 1, false, DOT_BASE_ZERO, 0, true, false, rows - 1, halo - 1);
        probes[after].push_back({Probe::Acc, pass, k - 1, 0, false, rows - 1, halo - 1, 3});
      }
      if (k >= 1 && pass == 1) {
        vector[after + 1] = v_dotv(0, 1, false, DOT_BASE_ZERO, 1, true, false, halo - 1, -halo);
        probes[after + 1].push_back({Probe::Acc, pass, k, 1, true, halo - 1, -halo, 3});
      }
      if (k >= 2 && pass == 2) {
        vector[after] = v_dotv(0, 1, five == 5, DOT_BASE_ZERO, 3, true, false, 0, halo);
        probes[after].push_back({Probe::Acc, pass, k - 1, 3, true, 0, halo, five});
      }
      if (k >= 1 && pass == 2) {
        vector[after + 1] = v_doth(0, 1, five == 5, DOT_BASE_ZERO, 2, true, false, 1, 0);
        probes[after + 1].push_back({Probe::Acc, pass, k, 2, false, 1, 0, five});
      }
      pc += static_cast<uint32_t>(interval + 1);
    }
  }
  scalar[pc + 4] = s_halt();
  for (uint32_t address = 0; address <= pc + 4; ++address) {
    b.put(address, scalar.count(address) ? scalar[address] : 0, vector.count(address) ? vector[address] : 0);
  }

  b.csr(CSR_START_PC, 0);
  b.csr(CSR_CTRL, 1);
  int cell_failures = 0;
  int acc_failures = 0;
  int checks = 0;
  size_t issued = 0;
  while (!b.model.halted()) {
    if (b.model.step() == fbd::Model::State::Blocked) break;
    if (b.model.issues().size() == issued) continue;
    issued = b.model.issues().size();
    uint32_t at = b.model.issues().back().pc;
    auto found = probes.find(at);
    if (found == probes.end()) continue;
    for (const Probe &probe : found->second) {
      ++checks;
      if (probe.kind == Probe::Cells) {
        for (int r = 0; r < rows; ++r) {
          for (int j = 0; j < lanes + 2 * halo; ++j) {
            uint16_t want = expected.cell(probe.pass, probe.k, r, j);
            if (b.model.window_cell(r, j) != want && cell_failures++ < 3) {
              check(false, tag + "window cell", "pass " + std::to_string(probe.pass) + " advance " +
                                                    std::to_string(probe.k) + " row " + std::to_string(r) +
                                                    " cell " + std::to_string(j));
            }
          }
        }
      } else {
        for (int i = 0; i < lanes; ++i) {
          int64_t want = probe.vertical
                             ? expected.vertical(probe.pass, probe.k, probe.row, probe.column, probe.terms, i)
                             : expected.horizontal(probe.pass, probe.k, probe.row, probe.column, probe.terms, i);
          if (b.model.acc(probe.acc, i) != want && acc_failures++ < 3) {
            check(false, tag + (probe.vertical ? "dotv" : "doth"),
                  "pass " + std::to_string(probe.pass) + " advance " + std::to_string(probe.k) + " lane " +
                      std::to_string(i) + " got " + std::to_string(b.model.acc(probe.acc, i)) + " want " +
                      std::to_string(want));
          }
        }
      }
    }
  }
  expect_eq(b.model.cause(), CAUSE_NONE, tag + "window program no error");
  check(cell_failures == 0, tag + "window cells at every advance");
  check(acc_failures == 0, tag + "dot products see the window after 1 + ROWS_PER_WORD");
  check(checks > 0, tag + "probes reached");
}

// One pass at a LINE_WIDTH of MAX_LINE or above: the input unit frames the line as MAX_LINE pixels and the pass
// takes MAX_LINE / LANES + 1 advances.
void window_longest(uint32_t register_value) {
  const int lanes = config.lanes;
  const int halo = (config.win_rows - 1) / 2;
  const int interval = 2 * (lanes / 16);
  const int width = config.max_line;
  const int words = width / lanes;
  const std::string tag = "LINE_WIDTH " + std::to_string(register_value) + ": ";

  Bench b;
  b.csr(CSR_LINE_WIDTH, register_value);
  for (int line = 0; line < 2; ++line) {
    std::vector<uint16_t> containers(width);
    for (int x = 0; x < width; ++x) containers[x] = pixel(line, x);
    b.feed_containers(containers, line == 0, true);
  }
  uint32_t body = 3;
  uint32_t body_end = body + static_cast<uint32_t>(interval) - 1;
  b.put(0, s_loop(static_cast<uint32_t>(words), body_end));
  b.put(body, s_pop(1));
  b.put(body + 1, s_adv(1, ADV_FIRST));
  b.put(body_end + 2, s_adv(1, ADV_NORMAL));
  b.put(body_end + 3, s_pop(2));
  b.put(body_end + 12, s_halt());
  b.go();

  expect_eq(b.model.cause(), CAUSE_NONE, tag + "no error");
  expect_eq(b.model.window().advance_index(), 0, tag + "pass ends after MAX_LINE / LANES + 1 advances");
  std::vector<uint16_t> next(lanes);
  for (int i = 0; i < lanes; ++i) next[i] = pixel(1, i);
  expect_lanes(b.model.vreg(2), next, tag + "next pop takes the second line");
  int mismatches = 0;
  for (int row = 0; row < config.win_rows; ++row) {
    for (int column = 0; column < lanes + 2 * halo; ++column) {
      int x = std::min(lanes * (words - 1) + column - halo, width - 1);
      mismatches += b.model.window_cell(row, column) != pixel(0, x) ? 1 : 0;
    }
  }
  check(mismatches == 0, tag + "last pixel replicated at the right end");
}

// LINE_WIDTH written in the middle of a pass counts from the next pass. In the input unit it counts from the next
// line to arrive, so line 1, already held, keeps the old width.
void window_width_change() {
  const int lanes = config.lanes;
  const int rows = config.win_rows;
  const int halo = (rows - 1) / 2;
  const int settle = 1 + lanes / 16;
  const int interval = 2 * (lanes / 16);
  const int lines = 3;
  const int wide = 3 * lanes + 5;
  const int narrow = lanes + 3;
  auto line_width = [&](int pass) { return pass < 2 ? wide : narrow; };

  Bench b;
  auto feed_line = [&](int line) {
    std::vector<uint16_t> containers(line_width(line));
    for (size_t x = 0; x < containers.size(); ++x) containers[x] = pixel(line, static_cast<int>(x));
    b.feed_containers(containers, line == 0, true);
  };
  b.csr(CSR_LINE_WIDTH, static_cast<uint32_t>(wide));
  feed_line(0);
  feed_line(1);

  // one pop and advance per word, the write after advance 1 of pass 1
  uint32_t pc = 0;
  uint32_t write_at = 0;
  std::map<uint32_t, std::pair<int, int>> probes;
  for (int pass = 0; pass < lines + halo; ++pass) {
    uint32_t mode = pass == 0 ? ADV_FIRST : pass < lines ? ADV_NORMAL : ADV_FLUSH;
    int words = (line_width(pass) + lanes - 1) / lanes;
    for (int k = 0; k <= words; ++k) {
      if (k < words && pass < lines) b.put(pc, s_pop(1));
      b.put(pc + 1, s_adv(1, mode));
      if (k >= 1) probes[pc + 1 + static_cast<uint32_t>(settle)] = {pass, k};
      if (pass == 1 && k == 1) write_at = pc + 1;
      pc += static_cast<uint32_t>(std::max(interval, settle) + 1);
    }
  }
  b.put(pc + 4, s_halt());

  b.csr(CSR_START_PC, 0);
  b.csr(CSR_CTRL, 1);
  int mismatches = 0;
  int checks = 0;
  size_t issued = 0;
  while (!b.model.halted()) {
    if (b.model.step() == fbd::Model::State::Blocked) break;
    if (b.model.issues().size() == issued) continue;
    issued = b.model.issues().size();
    uint32_t at = b.model.issues().back().pc;
    if (at == write_at) {
      b.csr(CSR_LINE_WIDTH, static_cast<uint32_t>(narrow));
      feed_line(2);
    }
    auto found = probes.find(at);
    if (found == probes.end()) continue;
    int pass = found->second.first;
    int k = found->second.second;
    ++checks;
    for (int row = 0; row < rows; ++row) {
      int line = std::min(std::max(pass - (rows - 1) + row, 0), lines - 1);
      for (int column = 0; column < lanes + 2 * halo; ++column) {
        int x = std::min(std::max(lanes * (k - 1) + column - halo, 0), line_width(pass) - 1);
        if (b.model.window_cell(row, column) != pixel(line, x) && mismatches++ < 3)
          check(false, "width change: window cell",
                "pass " + std::to_string(pass) + " advance " + std::to_string(k) + " row " + std::to_string(row) +
                    " cell " + std::to_string(column));
      }
    }
  }
  expect_eq(b.model.cause(), CAUSE_NONE, "width change: no error");
  check(b.model.halted(), "width change: program halts");
  check(mismatches == 0 && checks > 0, "width change: old width to the end of the pass, new width from the next");
}

}  // namespace

void test_window() {
  const int lanes = config.lanes;
  for (int width : {2 * lanes + 5, lanes, 3 * lanes, lanes + 1, lanes - 1, 1})
    window_passes(width, static_cast<uint32_t>(width));
  window_passes(1, 0);
  window_longest(static_cast<uint32_t>(config.max_line));
  window_longest(static_cast<uint32_t>(config.max_line) + 1);
  window_longest(0x3fff);
  window_longest(0xffffffffu);
  window_width_change();
}

}  // namespace selftest
