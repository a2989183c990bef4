#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <random>
#include <vector>

#include "Vfbd_vector.h"
#include "verilated.h"
#include "../../coverage/fbd_coverage.h"

#ifndef TB_LANES
#error "TB_LANES must match the LANES parameter of the build"
#endif
#ifndef TB_WIN_ROWS
#error "TB_WIN_ROWS must match the WIN_ROWS parameter of the build"
#endif

namespace {

constexpr int kLanes = TB_LANES;
constexpr int kWinRows = TB_WIN_ROWS;
constexpr int kHalo = (kWinRows - 1) / 2;
constexpr int kWinCols = kLanes + 2 * kHalo;
constexpr int kRegisters = 32;
constexpr int kAccumulators = 4;
constexpr int kCoefSets = 16;
constexpr int kCoefSetBits = 129;
constexpr int kAluLatency = 2;
constexpr int kDotLatency = 5;

enum Op {
  kNop = 0x00,
  kDoth = 0x01,
  kDotv = 0x02,
  kDotr = 0x03,
  kVadd = 0x04,
  kVsub = 0x05,
  kVmin = 0x06,
  kVmax = 0x07,
  kVand = 0x08,
  kVor = 0x09,
  kVxor = 0x0a,
  kVshl = 0x0b,
  kVsra = 0x0c,
  kVsrl = 0x0d,
  kVsel = 0x0e,
  kVmov = 0x0f,
  kVbcast = 0x10,
  kVbcasti = 0x11,
  kVslide = 0x12,
  kVadds = 0x13,
  kVsubs = 0x14,
};

using Vector = std::vector<uint16_t>;

struct CoefSet {
  int c[5];
  int64_t bias;
  int shift;
  int sat_lo;
  int sat_hi;
};

struct DotFields {
  int set = 0;
  int terms5 = 0;
  int base = 0;
  int acc = 0;
  int acc_write = 0;
  int write_back = 0;
  int row = 0;
  int column = 0;
  int reserved = 0;

  uint32_t pack() const {
    return (uint32_t(set) << 19) | (uint32_t(terms5) << 18) | (uint32_t(base) << 16) |
           (uint32_t(acc) << 14) | (uint32_t(acc_write) << 13) | (uint32_t(write_back) << 12) |
           (uint32_t(row & 15) << 8) | (uint32_t(column & 15) << 4) | uint32_t(reserved & 15);
  }
};

struct Instr {
  int op = kNop;
  int vd = 0;
  int va = 0;
  int vb = 0;
  int vc = 0;
  uint32_t fields = 0;

  uint64_t pack() const {
    return (uint64_t(op) << 43) | (uint64_t(vd) << 38) | (uint64_t(va) << 33) |
           (uint64_t(vb) << 28) | (uint64_t(vc) << 23) | uint64_t(fields & 0x7fffff);
  }
};

struct Write {
  int reg;
  Vector data;
};

int sign_extend(uint64_t value, int bits) {
  uint64_t mask = (uint64_t(1) << bits) - 1;
  value &= mask;
  if (value >> (bits - 1)) return int(int64_t(value) - int64_t(mask) - 1);
  return int(value);
}

// two's complement wrap to 40 bits
int64_t wrap40(int64_t value) {
  const int64_t modulus = int64_t(1) << 40;
  int64_t low = value & (modulus - 1);
  return (low >= modulus / 2) ? low - modulus : low;
}

// arithmetic right shift as floor division
int64_t shift_right_floor(int64_t value, int amount) {
  if (amount == 0) return value;
  int64_t divisor = int64_t(1) << amount;
  int64_t quotient = value / divisor;
  if ((value % divisor != 0) && (value < 0)) quotient -= 1;
  return quotient;
}

int round_shift_clamp(int64_t sum, int shift, int sat_lo, int sat_hi) {
  int64_t rounding = (shift > 0) ? (int64_t(1) << (shift - 1)) : 0;
  int64_t value = shift_right_floor(sum + rounding, shift);
  if (value < sat_lo) value = sat_lo;
  if (value > sat_hi) value = sat_hi;
  return int(value);
}

uint16_t saturate16(int value) {
  if (value > 32767) return 0x7fff;
  if (value < -32768) return 0x8000;
  return uint16_t(value);
}

void put_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit++) {
    int index = lsb + bit;
    uint32_t mask = uint32_t(1) << (index % 32);
    if ((value >> bit) & 1)
      words[index / 32] |= mask;
    else
      words[index / 32] &= ~mask;
  }
}

uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; bit++) {
    int index = lsb + bit;
    value |= uint64_t((words[index / 32] >> (index % 32)) & 1) << bit;
  }
  return value;
}

class Bench {
 public:
  Bench(uint64_t seed) : random_(seed), top_(new Vfbd_vector) {
    vreg_.assign(kRegisters, Vector(kLanes, 0));
    vreg_known_.assign(kRegisters, false);
    acc_.assign(kAccumulators, std::vector<int64_t>(kLanes, 0));
    acc_known_.assign(kAccumulators, false);
    window_.assign(kWinRows, Vector(kWinCols, 0));
    coef_.resize(kCoefSets);
    for (auto& set : coef_) set = random_coef_set();
  }

  void run();
  int passed() const { return passed_; }
  int failed() const { return failed_; }

 private:
  // stimulus
  uint32_t draw(uint32_t range) { return uint32_t(random_() % range); }
  bool chance(double probability) { return std::uniform_real_distribution<double>(0, 1)(random_) < probability; }
  uint16_t random_lane();
  int random_coefficient();
  CoefSet random_coef_set();
  Instr random_instr(bool allow_alu);
  Instr random_dot();
  Instr random_alu();
  int known_register();

  // reference model
  Vector read_operand(int reg) const { return vreg_[reg]; }
  bool reads_known(const Instr& instr) const;
  void issue(const Instr& instr, uint16_t bcast);
  Vector execute_alu(const Instr& instr, uint16_t bcast) const;
  void execute_dot(const Instr& instr);
  void self_test();

  // cycle
  struct Drive {
    bool reset = false;
    bool stall = false;
    bool issue = false;
    Instr instr;
    uint16_t bcast = 0;
    bool lsu_write = false;
    int lsu_waddr = 0;
    Vector lsu_wdata;
    bool pixel_write = false;
    int pixel_waddr = 0;
    Vector pixel_wdata;
  };
  void cycle(Drive drive);
  void apply_inputs(const Drive& drive);
  void check(bool condition, const char* what, int detail);
  void drive_window();
  void drive_coef();

  // phases
  void reset_phase();
  void fill_registers();
  void random_phase(int cycles, double stall_rate, double issue_rate);
  void accumulate_phase(int cycles, double stall_rate);
  void edge_phase();
  void drain_and_sweep();

  std::mt19937_64 random_;
  std::unique_ptr<Vfbd_vector> top_;
  int passed_ = 0;
  int failed_ = 0;
  int messages_ = 0;
  uint64_t cycle_count_ = 0;

  std::vector<Vector> vreg_;
  std::vector<bool> vreg_known_;
  std::vector<std::vector<int64_t>> acc_;
  std::vector<bool> acc_known_;
  std::vector<Vector> window_;
  std::vector<CoefSet> coef_;

  // port V writes keyed by the issue slot at whose end they land
  uint64_t slot_ = 0;
  std::map<uint64_t, Write> pending_;
  bool stall_next_ = false;
  int stall_burst_ = 0;
};

uint16_t Bench::random_lane() {
  static const uint16_t kEdges[] = {0x8000, 0x7fff, 0x0000, 0x0001, 0xffff, 0x8001, 0x7ffe};
  if (chance(0.15)) return kEdges[draw(7)];
  return uint16_t(random_());
}

int Bench::random_coefficient() {
  static const int kEdges[] = {-2048, 2047, 0, 1, -1};
  if (chance(0.15)) return kEdges[draw(5)];
  return sign_extend(random_(), 12);
}

CoefSet Bench::random_coef_set() {
  CoefSet set;
  for (int t = 0; t < 5; t++) set.c[t] = random_coefficient();
  set.bias = chance(0.2) ? (chance(0.5) ? INT32_MIN : INT32_MAX) : int32_t(random_());
  set.shift = chance(0.3) ? int(draw(3)) : int(draw(32));
  uint32_t kind = draw(10);
  if (kind < 4) {
    set.sat_lo = -32768;
    set.sat_hi = 32767;
  } else if (kind < 7) {
    int a = sign_extend(random_(), 16);
    int b = sign_extend(random_(), 16);
    set.sat_lo = std::min(a, b);
    set.sat_hi = std::max(a, b);
  } else if (kind < 9) {
    // crossed bounds, so the order of max and min shows
    int a = sign_extend(random_(), 16);
    int b = sign_extend(random_(), 16);
    set.sat_lo = std::max(a, b);
    set.sat_hi = std::min(a, b);
  } else {
    set.sat_lo = set.sat_hi = sign_extend(random_(), 16);
  }
  return set;
}

int Bench::known_register() {
  for (int attempt = 0; attempt < 64; attempt++) {
    int reg = int(draw(kRegisters));
    if (vreg_known_[reg]) return reg;
  }
  for (int reg = 0; reg < kRegisters; reg++)
    if (vreg_known_[reg]) return reg;
  return 0;
}

Instr Bench::random_dot() {
  Instr instr;
  DotFields fields;
  uint32_t kind = draw(3);
  instr.op = (kind == 0) ? kDoth : (kind == 1) ? kDotv : kDotr;
  instr.vd = int(draw(kRegisters));
  instr.va = known_register();
  instr.vb = known_register();
  instr.vc = known_register();
  fields.set = int(draw(kCoefSets));
  fields.terms5 = (instr.op != kDotr && kHalo >= 2) ? int(draw(2)) : 0;
  int margin = kHalo - (fields.terms5 ? 2 : 1);
  if (instr.op == kDoth) {
    fields.row = int(draw(kWinRows));
    fields.column = int(draw(2 * margin + 1)) - margin;
  } else if (instr.op == kDotv) {
    fields.row = int(draw(2 * margin + 1)) - margin;
    fields.column = int(draw(2 * kHalo + 1)) - kHalo;
  } else {
    fields.row = int(draw(16));
    fields.column = int(draw(16));
  }
  std::vector<int> bases = {0, 1};
  int acc = int(draw(kAccumulators));
  if (acc_known_[acc]) bases.push_back(2);
  fields.base = bases[draw(uint32_t(bases.size()))];
  fields.acc = acc;
  uint32_t effect = draw(16);
  fields.acc_write = (effect < 6 || effect >= 11) ? 1 : 0;
  fields.write_back = (effect >= 6) ? 1 : 0;
  if (effect == 15) fields.acc_write = fields.write_back = 0;
  fields.reserved = int(draw(16));
  instr.fields = fields.pack();
  return instr;
}

Instr Bench::random_alu() {
  static const int kAluOps[] = {kVadd, kVsub, kVmin, kVmax,   kVand,    kVor,    kVxor,  kVshl, kVsra,
                                kVsrl, kVsel, kVmov, kVbcast, kVbcasti, kVslide, kVadds, kVsubs};
  Instr instr;
  instr.op = kAluOps[draw(17)];
  instr.vd = int(draw(kRegisters));
  instr.va = known_register();
  instr.vb = known_register();
  instr.vc = known_register();
  instr.fields = uint32_t(random_()) & 0x7fffff;
  if (instr.op == kVslide) {
    uint32_t amount = chance(0.3) ? (chance(0.5) ? 0u : uint32_t(kLanes)) : draw(kLanes + 1);
    instr.fields = (instr.fields & ~0x3fu) | amount;
  }
  return instr;
}

Instr Bench::random_instr(bool allow_alu) {
  if (allow_alu && chance(0.5)) return random_alu();
  return random_dot();
}

bool Bench::reads_known(const Instr& instr) const {
  return vreg_known_[instr.va] && vreg_known_[instr.vb] && vreg_known_[instr.vc];
}

Vector Bench::execute_alu(const Instr& instr, uint16_t bcast) const {
  const Vector& a = vreg_[instr.va];
  const Vector& b = vreg_[instr.vb];
  const Vector& c = vreg_[instr.vc];
  int amount = int(instr.fields & 15);
  int slide = int(instr.fields & 63);
  Vector result(kLanes);
  for (int i = 0; i < kLanes; i++) {
    int sa = int16_t(a[i]);
    int sb = int16_t(b[i]);
    uint16_t value = 0;
    switch (instr.op) {
      case kVadd: value = uint16_t(a[i] + b[i]); break;
      case kVsub: value = uint16_t(a[i] - b[i]); break;
      case kVmin: value = uint16_t(std::min(sa, sb)); break;
      case kVmax: value = uint16_t(std::max(sa, sb)); break;
      case kVand: value = a[i] & b[i]; break;
      case kVor: value = a[i] | b[i]; break;
      case kVxor: value = a[i] ^ b[i]; break;
      case kVshl: value = uint16_t(uint32_t(a[i]) << amount); break;
      case kVsra: value = uint16_t(int(shift_right_floor(sa, amount))); break;
      case kVsrl: value = uint16_t(a[i] >> amount); break;
      case kVsel: value = (c[i] != 0) ? a[i] : b[i]; break;
      case kVmov: value = a[i]; break;
      case kVbcast: value = bcast; break;
      case kVbcasti: value = uint16_t(instr.fields & 0xffff); break;
      case kVslide: {
        int index = i + slide;
        value = (index < kLanes) ? a[index] : b[index - kLanes];
        break;
      }
      case kVadds: value = saturate16(sa + sb); break;
      case kVsubs: value = saturate16(sa - sb); break;
      default: break;
    }
    result[i] = value;
  }
  return result;
}

void Bench::execute_dot(const Instr& instr) {
  int set_index = int((instr.fields >> 19) & 15);
  int terms5 = int((instr.fields >> 18) & 1);
  int base = int((instr.fields >> 16) & 3);
  int acc = int((instr.fields >> 14) & 3);
  int acc_write = int((instr.fields >> 13) & 1);
  int write_back = int((instr.fields >> 12) & 1);
  int row_field = int((instr.fields >> 8) & 15);
  int column = sign_extend((instr.fields >> 4) & 15, 4);
  const CoefSet& set = coef_[set_index];
  int terms = terms5 ? 5 : 3;
  int middle = (terms - 1) / 2;

  Vector result(kLanes);
  for (int i = 0; i < kLanes; i++) {
    int64_t sum = 0;
    for (int t = 0; t < terms; t++) {
      int x = 0;
      if (instr.op == kDoth) {
        x = int16_t(window_[row_field][kHalo + i + column + t - middle]);
      } else if (instr.op == kDotv) {
        int row = kHalo + sign_extend(uint64_t(row_field), 4) + t - middle;
        x = int16_t(window_[row][kHalo + i + column]);
      } else {
        int reg = (t == 0) ? instr.va : (t == 1) ? instr.vb : instr.vc;
        x = int16_t(vreg_[reg][i]);
      }
      sum += int64_t(set.c[t]) * x;
    }
    int64_t base_value = (base == 1) ? set.bias : (base == 2) ? acc_[acc][i] : 0;
    int64_t total = wrap40(base_value + sum);
    if (acc_write) acc_[acc][i] = total;
    result[i] = uint16_t(round_shift_clamp(total, set.shift, set.sat_lo, set.sat_hi));
  }
  if (acc_write) acc_known_[acc] = true;
  if (write_back) pending_[slot_ + kDotLatency - 1] = Write{instr.vd, result};
}

void Bench::issue(const Instr& instr, uint16_t bcast) {
  if (instr.op >= kDoth && instr.op <= kDotr) {
    execute_dot(instr);
  } else {
    pending_[slot_ + kAluLatency - 1] = Write{instr.vd, execute_alu(instr, bcast)};
  }
}

void Bench::check(bool condition, const char* what, int detail) {
  if (condition) {
    passed_++;
    return;
  }
  failed_++;
  if (messages_++ < 20) {
    std::printf("FAIL cycle %llu slot %llu: %s (%d)\n", (unsigned long long)cycle_count_,
                (unsigned long long)slot_, what, detail);
  }
}

void Bench::drive_window() {
  uint32_t* words = &top_->window_vector_cells[0];
  for (int r = 0; r < kWinRows; r++)
    for (int j = 0; j < kWinCols; j++) put_bits(words, 16 * (r * kWinCols + j), 16, window_[r][j]);
}

void Bench::drive_coef() {
  uint32_t* words = &top_->host_vector_coef[0];
  for (int s = 0; s < kCoefSets; s++) {
    const CoefSet& set = coef_[s];
    int lsb = s * kCoefSetBits;
    for (int t = 0; t < 5; t++) put_bits(words, lsb + 12 * t, 12, uint64_t(set.c[t]));
    put_bits(words, lsb + 60, 32, uint64_t(set.bias));
    put_bits(words, lsb + 92, 5, uint64_t(set.shift));
    put_bits(words, lsb + 97, 16, uint64_t(set.sat_lo));
    put_bits(words, lsb + 113, 16, uint64_t(set.sat_hi));
  }
}

void Bench::apply_inputs(const Drive& drive) {
  top_->rst_n = drive.reset ? 0 : 1;
  top_->test_mode = 0;
  top_->scalar_core_stall = drive.stall;
  top_->scalar_vector_issue_e = drive.issue;
  top_->scalar_vector_instr_e = drive.instr.pack();
  top_->scalar_vector_bcast_e = drive.bcast;
  top_->scalar_vector_lsu_write = drive.lsu_write;
  top_->scalar_vector_lsu_waddr = drive.lsu_waddr;
  top_->pixel_vector_write = drive.pixel_write;
  top_->pixel_vector_waddr = drive.pixel_waddr;
  for (int i = 0; i < kLanes; i++) {
    put_bits(&top_->scalar_vector_lsu_wdata[0], 16 * i, 16, drive.lsu_write ? drive.lsu_wdata[i] : 0);
    put_bits(&top_->pixel_vector_wdata[0], 16 * i, 16, drive.pixel_write ? drive.pixel_wdata[i] : 0);
  }
  top_->scalar_vector_lsu_raddr_e = draw(kRegisters);
  top_->pixel_vector_raddr_a = draw(kRegisters);
  top_->pixel_vector_raddr_b = draw(kRegisters);
  drive_window();
  drive_coef();
}

// One clock: drive, compare the combinational outputs against the model,
// update the model, then clock the design.
void Bench::cycle(Drive drive) {
  bool write_expected = !drive.reset && !drive.stall && pending_.count(slot_);
  const Write* expected = write_expected ? &pending_[slot_] : nullptr;

  // port L and P must not meet port V or each other on one register
  if (drive.lsu_write && expected && drive.lsu_waddr == expected->reg) drive.lsu_write = false;
  if (drive.pixel_write && ((expected && drive.pixel_waddr == expected->reg) ||
                            (drive.lsu_write && drive.pixel_waddr == drive.lsu_waddr)))
    drive.pixel_write = false;

  apply_inputs(drive);
  top_->clk = 0;
  top_->eval();

  if (drive.reset) {
    check(!top_->vector_trace_write, "port V write in reset", 1);
  } else {
    check(bool(top_->vector_trace_write) == write_expected, "port V write strobe", int(top_->vector_trace_write));
    if (expected && top_->vector_trace_write) {
      check(int(top_->vector_trace_waddr) == expected->reg, "port V register", int(top_->vector_trace_waddr));
      bool same = true;
      int first_lane = -1;
      for (int i = 0; i < kLanes; i++) {
        if (get_bits(&top_->vector_trace_wdata[0], 16 * i, 16) != expected->data[i]) {
          if (same) first_lane = i;
          same = false;
        }
      }
      check(same, "port V data, first wrong lane", first_lane);
    }

    struct ReadPort {
      int address;
      const uint32_t* data;
      const char* name;
    };
    ReadPort ports[] = {
        {int(top_->scalar_vector_lsu_raddr_e), &top_->vector_lsu_rdata_e[0], "load-store read"},
        {int(top_->pixel_vector_raddr_a), &top_->vector_pixel_rdata_a[0], "pixel read a"},
        {int(top_->pixel_vector_raddr_b), &top_->vector_pixel_rdata_b[0], "pixel read b"},
    };
    for (const ReadPort& port : ports) {
      if (!vreg_known_[port.address]) continue;
      bool same = true;
      for (int i = 0; i < kLanes; i++)
        if (get_bits(port.data, 16 * i, 16) != vreg_[port.address][i]) same = false;
      check(same, port.name, port.address);
    }
  }

  // model: reads of the issue cycle, then the writes at its end
  if (drive.reset) {
    pending_.clear();
    vreg_known_.assign(kRegisters, false);
    acc_known_.assign(kAccumulators, false);
  } else {
    if (drive.issue && !drive.stall) issue(drive.instr, drive.bcast);
    if (expected) {
      vreg_[expected->reg] = expected->data;
      vreg_known_[expected->reg] = true;
    }
    if (drive.lsu_write) {
      vreg_[drive.lsu_waddr] = drive.lsu_wdata;
      vreg_known_[drive.lsu_waddr] = true;
    }
    if (drive.pixel_write) {
      vreg_[drive.pixel_waddr] = drive.pixel_wdata;
      vreg_known_[drive.pixel_waddr] = true;
    }
    if (!drive.stall) {
      pending_.erase(slot_);
      slot_++;
    }
  }

  top_->clk = 1;
  top_->eval();
  top_->clk = 0;
  top_->eval();
  cycle_count_++;
}

void Bench::self_test() {
  // hand-worked values of the rounding and clamp rules
  check(round_shift_clamp(-3, 1, -32768, 32767) == -1, "model: -1.5 rounds to -1", 0);
  check(round_shift_clamp(3, 1, -32768, 32767) == 2, "model: 1.5 rounds to 2", 0);
  check(round_shift_clamp(-1, 1, -32768, 32767) == 0, "model: -0.5 rounds to 0", 0);
  check(round_shift_clamp(-5, 2, -32768, 32767) == -1, "model: -1.25 rounds to -1", 0);
  check(round_shift_clamp(5, 0, -32768, 32767) == 5, "model: shift 0", 0);
  check(round_shift_clamp(100, 0, 10, -5) == -5, "model: crossed bounds give sat_hi", 0);
  check(round_shift_clamp(0, 0, 10, -5) == -5, "model: crossed bounds below give sat_hi", 0);
  check(round_shift_clamp(-(int64_t(1) << 39), 31, -32768, 32767) == -256, "model: shift 31", 0);
  check(wrap40((int64_t(1) << 39) - 1 + 1) == -(int64_t(1) << 39), "model: 40-bit wrap", 0);
  check(saturate16(32767 + 1) == 0x7fff && saturate16(-32768 - 1) == 0x8000, "model: saturation", 0);
}

void Bench::reset_phase() {
  // a falling edge, so the asynchronous reset acts before the first clock
  top_->rst_n = 1;
  top_->eval();
  for (int k = 0; k < 3; k++) {
    Drive drive;
    drive.reset = true;
    cycle(drive);
  }
}

void Bench::fill_registers() {
  for (int reg = 0; reg < kRegisters; reg++) {
    Drive drive;
    drive.lsu_write = true;
    drive.lsu_waddr = reg;
    drive.lsu_wdata.resize(kLanes);
    for (auto& lane : drive.lsu_wdata) lane = random_lane();
    cycle(drive);
  }
}

void Bench::random_phase(int cycles, double stall_rate, double issue_rate) {
  for (int k = 0; k < cycles; k++) {
    Drive drive;

    // stalls come in bursts of one to six cycles
    if (stall_burst_ == 0 && chance(stall_rate)) stall_burst_ = 1 + int(draw(6));
    drive.stall = stall_burst_ > 0;
    if (stall_burst_ > 0) stall_burst_--;

    if (!drive.stall && chance(issue_rate)) {
      // an alu write would land on a dot product write of the same slot
      bool allow_alu = pending_.count(slot_ + kAluLatency - 1) == 0;
      drive.instr = random_instr(allow_alu);
      drive.issue = reads_known(drive.instr);
    } else if (drive.stall && chance(0.3)) {
      // issue is qualified by the stall inside the unit
      drive.instr = random_instr(true);
      drive.issue = true;
    }
    drive.bcast = uint16_t(random_());

    if (chance(0.3)) {
      drive.lsu_write = true;
      drive.lsu_waddr = int(draw(kRegisters));
      drive.lsu_wdata.resize(kLanes);
      for (auto& lane : drive.lsu_wdata) lane = random_lane();
    }
    if (chance(0.05)) {
      drive.pixel_write = true;
      drive.pixel_waddr = int(draw(kRegisters));
      drive.pixel_wdata.resize(kLanes);
      for (auto& lane : drive.pixel_wdata) lane = random_lane();
    }

    if (chance(0.2))
      for (auto& row : window_)
        for (auto& cell : row) cell = random_lane();
    if (chance(0.05)) coef_[draw(kCoefSets)] = random_coef_set();

    cycle(drive);
  }
}

// Long back-to-back chains into one accumulator with the largest products,
// enough to wrap the 40-bit sum, mixed with products into other accumulators.
void Bench::accumulate_phase(int cycles, double stall_rate) {
  const int kChainSet = 0;
  const int kReadSet = 1;
  CoefSet chain;
  for (int t = 0; t < 5; t++) chain.c[t] = -2048;
  chain.bias = INT32_MIN;
  chain.shift = 31;
  chain.sat_lo = -32768;
  chain.sat_hi = 32767;
  coef_[kChainSet] = chain;
  CoefSet read = chain;
  read.shift = 24;
  coef_[kReadSet] = read;
  for (auto& row : window_)
    for (auto& cell : row) cell = 0x8000;

  int chain_acc = int(draw(kAccumulators));
  bool first = true;
  for (int k = 0; k < cycles; k++) {
    Drive drive;
    if (stall_burst_ == 0 && chance(stall_rate)) stall_burst_ = 1 + int(draw(4));
    drive.stall = stall_burst_ > 0;
    if (stall_burst_ > 0) stall_burst_--;

    if (!drive.stall) {
      Instr instr;
      DotFields fields;
      instr.op = chance(0.5) ? kDoth : kDotv;
      instr.vd = int(draw(kRegisters));
      fields.terms5 = (kHalo >= 2) ? 1 : 0;
      fields.row = (instr.op == kDoth) ? int(draw(kWinRows)) : 0;
      fields.column = 0;
      if (chance(0.85)) {
        fields.set = (k % 23 == 22) ? kReadSet : kChainSet;
        fields.acc = chain_acc;
        fields.base = first ? 1 : 2;
        fields.acc_write = 1;
        fields.write_back = (k % 7 == 0) ? 1 : 0;
        first = false;
      } else {
        fields.set = int(draw(kCoefSets));
        fields.acc = (chain_acc + 1 + int(draw(kAccumulators - 1))) % kAccumulators;
        fields.base = acc_known_[fields.acc] ? int(draw(3)) : int(draw(2));
        fields.acc_write = int(draw(2));
        fields.write_back = 1;
      }
      instr.fields = fields.pack();
      bool allow = !(fields.write_back == 0 && fields.acc_write == 0);
      drive.instr = instr;
      drive.issue = allow;
    }
    if (chance(0.1)) {
      drive.lsu_write = true;
      drive.lsu_waddr = int(draw(kRegisters));
      drive.lsu_wdata.resize(kLanes);
      for (auto& lane : drive.lsu_wdata) lane = random_lane();
    }
    cycle(drive);
  }
}

// vector alu operands at their edges and slides over every amount
void Bench::edge_phase() {
  static const uint16_t kEdges[] = {0x8000, 0x7fff, 0x0000, 0x0001, 0xffff, 0x8001, 0x7ffe, 0x4000};
  for (int reg = 0; reg < 8; reg++) {
    Drive drive;
    drive.lsu_write = true;
    drive.lsu_waddr = reg;
    drive.lsu_wdata.resize(kLanes);
    for (int i = 0; i < kLanes; i++) drive.lsu_wdata[i] = kEdges[(i + reg * 3) % 8];
    cycle(drive);
  }
  static const int kOps[] = {kVadd, kVsub, kVmin, kVmax, kVadds, kVsubs, kVshl, kVsra, kVsrl};
  for (int op : kOps) {
    for (int a = 0; a < 8; a++) {
      for (int b = 0; b < 8; b += 3) {
        Drive drive;
        drive.issue = true;
        drive.instr.op = op;
        drive.instr.vd = 8 + int(draw(24));
        drive.instr.va = a;
        drive.instr.vb = b;
        drive.instr.fields = uint32_t(a * 2 + b) & 15;
        cycle(drive);
      }
    }
  }
  for (int amount = 0; amount <= kLanes; amount++) {
    Drive drive;
    drive.issue = true;
    drive.instr.op = kVslide;
    drive.instr.vd = 8 + int(draw(24));
    drive.instr.va = known_register();
    drive.instr.vb = known_register();
    drive.instr.fields = uint32_t(amount);
    cycle(drive);
  }

  // every window term position for each kind of product
  for (int terms5 = 0; terms5 <= (kHalo >= 2 ? 1 : 0); terms5++) {
    int margin = kHalo - (terms5 ? 2 : 1);
    for (int vertical = 0; vertical <= 1; vertical++) {
      for (int row = 0; row < kWinRows; row++) {
        for (int column = -kHalo; column <= kHalo; column++) {
          DotFields fields;
          fields.terms5 = terms5;
          fields.set = int(draw(kCoefSets));
          fields.write_back = 1;
          if (vertical) {
            if (std::abs(column) > kHalo || std::abs(row - kHalo) > margin) continue;
            fields.row = row - kHalo;
          } else {
            if (std::abs(column) > margin) continue;
            fields.row = row;
          }
          fields.column = column;
          for (auto& window_row : window_)
            for (auto& cell : window_row) cell = random_lane();
          Drive drive;
          drive.issue = true;
          drive.instr.op = vertical ? kDotv : kDoth;
          drive.instr.vd = int(draw(kRegisters));
          drive.instr.fields = fields.pack();
          cycle(drive);
        }
      }
    }
  }
}

void Bench::drain_and_sweep() {
  for (int k = 0; k < kDotLatency + 2; k++) cycle(Drive());
  for (int reg = 0; reg < kRegisters; reg++) {
    Drive drive;
    apply_inputs(drive);
    top_->scalar_vector_lsu_raddr_e = reg;
    top_->clk = 0;
    top_->eval();
    if (vreg_known_[reg]) {
      bool same = true;
      for (int i = 0; i < kLanes; i++)
        if (get_bits(&top_->vector_lsu_rdata_e[0], 16 * i, 16) != vreg_[reg][i]) same = false;
      check(same, "final register contents", reg);
    }
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    cycle_count_++;
  }
}

void Bench::run() {
  self_test();
  reset_phase();
  fill_registers();

  edge_phase();
  // three-term chains need more steps to wrap
  const int chain = (kHalo >= 2) ? 2500 : 4000;
  accumulate_phase(chain, 0.0);
  accumulate_phase(chain, 0.15);
  random_phase(6000, 0.0, 1.0);
  random_phase(20000, 0.12, 0.8);

  // reset with products in flight, then start again from unknown state
  random_phase(200, 0.0, 1.0);
  reset_phase();
  fill_registers();
  random_phase(10000, 0.2, 0.7);
  accumulate_phase(1000, 0.3);

  drain_and_sweep();
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 0x5eed0000u + uint64_t(kLanes) * 16 + uint64_t(kWinRows);
  Bench bench(seed);
  bench.run();
  fbd::write_coverage(Verilated::threadContextp());
  std::printf("vector LANES=%d WIN_ROWS=%d: %d passed, %d failed\n", kLanes, kWinRows, bench.passed(),
              bench.failed());
  return bench.failed() == 0 ? 0 : 1;
}
