#include "fbd_model.h"

#include <algorithm>
#include <cstdlib>
#include <stdexcept>

#include "fbd_vector.h"

namespace fbd {

using namespace enc;

namespace {

struct ScalarFields {
  uint32_t op;
  int rd;
  int ra;
  int rb;
  uint32_t amode;
  uint32_t target;
  uint32_t imm;
};

ScalarFields scalar_fields(uint64_t slot) {
  return {static_cast<uint32_t>(field(slot, 42, 6)), static_cast<int>(field(slot, 37, 5)),
          static_cast<int>(field(slot, 33, 4)),      static_cast<int>(field(slot, 29, 4)),
          static_cast<uint32_t>(field(slot, 27, 2)), static_cast<uint32_t>(field(slot, 16, 11)),
          static_cast<uint32_t>(field(slot, 0, 16))};
}

struct VectorFields {
  uint32_t op;
  int vd;
  int va;
  int vb;
  int vc;
  uint32_t fields;
  int set;
  bool terms5;
  uint32_t base;
  int acc;
  bool acc_write;
  bool write_back;
  uint32_t row;
  uint32_t column;
};

VectorFields vector_fields(uint64_t slot) {
  VectorFields v;
  v.op = static_cast<uint32_t>(field(slot, 43, 5));
  v.vd = static_cast<int>(field(slot, 38, 5));
  v.va = static_cast<int>(field(slot, 33, 5));
  v.vb = static_cast<int>(field(slot, 28, 5));
  v.vc = static_cast<int>(field(slot, 23, 5));
  v.fields = static_cast<uint32_t>(field(slot, 0, 23));
  v.set = static_cast<int>(field(v.fields, 19, 4));
  v.terms5 = field(v.fields, 18, 1) != 0;
  v.base = static_cast<uint32_t>(field(v.fields, 16, 2));
  v.acc = static_cast<int>(field(v.fields, 14, 2));
  v.acc_write = field(v.fields, 13, 1) != 0;
  v.write_back = field(v.fields, 12, 1) != 0;
  v.row = static_cast<uint32_t>(field(v.fields, 8, 4));
  v.column = static_cast<uint32_t>(field(v.fields, 4, 4));
  return v;
}

bool legal_scalar(uint32_t op) {
  return (op <= SOP_MAX) || (op >= SOP_ADDI && op <= SOP_LUI) || op == SOP_CSRR || op == SOP_CSRW ||
         (op >= SOP_BEQ && op <= SOP_J) || (op >= SOP_LOOP && op <= SOP_FAA);
}

bool scalar_destination(uint32_t op) {
  return (op >= SOP_ADD && op <= SOP_MAX) || (op >= SOP_ADDI && op <= SOP_LUI) || op == SOP_CSRR ||
         op == SOP_LW || op == SOP_LWS || op == SOP_TAS || op == SOP_FAA;
}

bool is_access(uint32_t op) { return op >= SOP_LW && op <= SOP_FAA; }
bool uses_amode(uint32_t op) { return is_access(op) && op != SOP_TAS && op != SOP_FAA; }
bool is_sync_access(uint32_t op) { return op >= SOP_LWS; }
bool is_vector_access(uint32_t op) { return op == SOP_VLD || op == SOP_VST; }
bool is_dot(uint32_t op) { return op >= VOP_DOTH && op <= VOP_DOTR; }

int access_latency(uint32_t op) {
  switch (op) {
    case SOP_LW:
    case SOP_VLD: return L_LD;
    case SOP_SW:
    case SOP_VST: return L_ST;
    case SOP_LWS: return L_LDS;
    case SOP_SWS: return L_STS;
    default: return L_AT;
  }
}

bool scalar_file(Port port) { return port == Port::SrfA || port == Port::SrfB; }

}  // namespace

Model::Model(const Config &config)
    : config_(config),
      lanes_(config.lanes),
      rows_(config.win_rows),
      halo_((config.win_rows - 1) / 2),
      rows_per_word_(config.lanes / 16),
      adv_interval_(2 * (config.lanes / 16)),
      vbytes_(2 * static_cast<uint32_t>(config.lanes)),
      window_(config.lanes, config.win_rows, config.max_line),
      pixel_(config.lanes),
      line_width_(static_cast<uint32_t>(config.max_line)),
      out_width_(static_cast<uint32_t>(config.max_line)) {
  if ((lanes_ != 16 && lanes_ != 32) || (rows_ != 3 && rows_ != 5 && rows_ != 7) || config.max_line % lanes_ != 0) {
    throw std::invalid_argument("unsupported model configuration");
  }
  imem_.assign(IMEM_DEPTH, Bundle{{0, 0, 0, 0}});
  vreg_.assign(32, std::vector<uint16_t>(lanes_, 0));
  acc_.assign(4, std::vector<int64_t>(lanes_, 0));
  if (config_.has_data_memory) dmem_.assign(DMEM_BYTES, 0);
}

void Model::write_bundle(uint32_t index, const Bundle &bundle) { imem_.at(index) = bundle; }

void Model::feed(const Beat &beat) {
  Beat sampled = beat;
  sampled.width = line_width();
  input_.feed(sampled);
}

int Model::line_width() const {
  return std::max(1, std::min(static_cast<int>(line_width_ & 0x3fff), config_.max_line));
}

int Model::components() const {
  int format = static_cast<int>(in_format_ & 7);
  return format >= 1 && format <= 4 ? format : 1;
}

Model::Coef Model::coef(int set) const {
  const auto &words = coef_words_[set];
  Coef c;
  c.c[0] = sign_extend(words[0], 12);
  c.c[1] = sign_extend(words[0] >> 16, 12);
  c.c[2] = sign_extend(words[1], 12);
  c.c[3] = sign_extend(words[1] >> 16, 12);
  c.c[4] = sign_extend(words[2], 12);
  c.shift = static_cast<int>((words[2] >> 16) & 0x1f);
  c.bias = static_cast<int32_t>(words[3]);
  c.sat_lo = sign_extend(words[4], 16);
  c.sat_hi = sign_extend(words[4] >> 16, 16);
  return c;
}

// run control

void Model::run() {
  if (!halted_ || core_reset_) return;
  cause_ = CAUSE_NONE;
  error_pc_ = 0;
  loops_.clear();
  fetch_.clear();
  pending_.clear();
  csr_pending_.clear();
  window_due_.reset();
  access_.reset();
  redirect_.reset();
  have_adv_ = false;
  head_seen_ = false;
  stall_run_ = 0;
  pixel_busy_ = false;
  frame_pop_ = false;
  halted_ = false;
  next_fetch_ = start_pc_;
  for (int i = 0; i < 3; ++i) present();
}

void Model::core_reset() {
  // a request already sent is finished by the data memory, only its response is dropped
  if (access_ && config_.has_data_memory) complete_access(access_->end_cycle, false);
  halted_ = true;
  halting_ = false;
  waiting_ = false;
  head_seen_ = false;
  pending_.clear();
  csr_pending_.clear();
  window_due_.reset();
  access_.reset();
  redirect_.reset();
  fetch_.clear();
  loops_.clear();
  window_.reset();
  input_.clear();
  pixel_.core_reset();
  pixel_busy_ = false;
  frame_pop_ = false;
  have_adv_ = false;
  line_running_ = false;
  stall_run_ = 0;
}

Model::State Model::run_until(uint64_t max_cycles) {
  uint64_t limit = cycle_ + max_cycles;
  while (!halted_ && cycle_ < limit) {
    State state = step();
    if (state != State::Running) return state;
  }
  return halted_ ? State::Halted : State::Running;
}

Model::State Model::step() {
  if (halted_) return State::Halted;

  // a missing response ends the access in this cycle, and the bundle in issue does not issue
  if (access_ && access_->end_cycle == cycle_ && !config_.has_data_memory) {
    end_cycle(false);
    return halted_ ? State::Halted : State::Running;
  }

  uint32_t pc = fetch_.front();
  bool first_look = !head_seen_;
  head_seen_ = true;

  if (pc >= IMEM_DEPTH) {
    issues_.push_back({pc, cycle_, stall_run_});
    stall_run_ = 0;
    head_seen_ = false;
    last_issued_pc_ = pc;
    raise(CAUSE_FETCH_RANGE, pc);
    end_cycle(true);
    return State::Halted;
  }

  const Bundle &bundle = imem_[pc];
  uint32_t op = static_cast<uint32_t>(field(scalar_slot(bundle), 42, 6));

  // port stall, the interval counter keeps running
  if (is_access(op) && access_) {
    ++stall_run_;
    end_cycle(false);
    return halted_ ? State::Halted : State::Running;
  }

  // stream stalls cost no model time
  if (op == SOP_WFL && first_look && line_running_) {
    line_cycles_ = static_cast<uint32_t>(cycle_ - line_start_);
    line_running_ = false;
  }
  if (op == SOP_WFL && !input_.wfl_ready(wfl_threshold_ & 0x7f)) {
    waiting_ = true;
    return State::Blocked;
  }
  if (op == SOP_WFF && !input_.wff()) {
    waiting_ = true;
    return State::Blocked;
  }
  if (op == SOP_POP) {
    bool ready = input_.assemble(lanes_, components(), line_width());
    uint32_t errors = input_.take_errors();
    if (errors) {
      if (errors & StreamIn::LINE_SHORT) error_status_ |= 1u << ERROR_LINE_SHORT;
      if (errors & StreamIn::LINE_LONG) error_status_ |= 1u << ERROR_LINE_LONG;
      irq_status_ |= 1u << IRQ_STREAM_ERROR;
    }
    if (!ready) return State::Blocked;
  }
  waiting_ = false;

  issue(pc, bundle);
  end_cycle(true);
  return halted_ ? State::Halted : State::Running;
}

// issue

void Model::issue(uint32_t pc, const Bundle &bundle) {
  issues_.push_back({pc, cycle_, stall_run_});
  stall_run_ = 0;
  head_seen_ = false;
  last_issued_pc_ = pc;

  uint64_t scalar = scalar_slot(bundle);
  uint64_t vector = vector_slot(bundle);
  uint32_t pixel = pixel_slot(bundle);

  uint32_t scalar_error = check_scalar(scalar, pc);
  uint32_t vector_error = check_vector(vector);
  uint32_t pixel_error = check_pixel(pixel);

  // write conflicts, the pixel slot faults first, then the vector slot
  std::vector<Planned> kept;
  if (!scalar_error) {
    std::vector<Planned> planned = scalar_writes(scalar);
    if (conflicts(planned, {})) {
      scalar_error = CAUSE_WRITE_CONFLICT;
    } else {
      kept = planned;
    }
  }
  if (!vector_error) {
    std::vector<Planned> planned = vector_writes(vector);
    if (conflicts(planned, kept)) {
      vector_error = CAUSE_WRITE_CONFLICT;
    } else {
      kept.insert(kept.end(), planned.begin(), planned.end());
    }
  }
  if (!pixel_error && conflicts(pixel_writes(pixel), kept)) pixel_error = CAUSE_WRITE_CONFLICT;

  if (!scalar_error) execute_scalar(scalar, pc);
  if (!vector_error) execute_vector(vector);
  if (!pixel_error) execute_pixel(pixel);
  pixel_busy_ = !pixel_error && field(pixel, 27, 5) == POP_GAMMA;

  uint32_t worst = CAUSE_NONE;
  for (uint32_t error : {scalar_error, vector_error, pixel_error}) {
    if (error && (!worst || error < worst)) worst = error;
  }
  if (worst) raise(worst, pc);

  // fetch moves on behind the issued bundle
  if (!halting_) {
    fetch_.pop_front();
    if (redirect_) {
      uint32_t target = *redirect_;
      redirect_.reset();
      next_fetch_ = target;
      while (!loops_.empty() && (target < loops_.back().start || target > loops_.back().end)) loops_.pop_back();
    }
    present();
  }
}

uint32_t Model::access_address(uint64_t slot) const {
  ScalarFields s = scalar_fields(slot);
  uint32_t base = sreg_[s.ra];
  uint32_t offset = static_cast<uint32_t>(sign_extend(s.imm, 16));
  if (!uses_amode(s.op) || s.amode == AMODE_OFFSET) return base + offset;
  return base;
}

uint32_t Model::check_scalar(uint64_t slot, uint32_t pc) const {
  ScalarFields s = scalar_fields(slot);
  if (s.op == SOP_NOP) return CAUSE_NONE;
  if (!legal_scalar(s.op)) return CAUSE_ILLEGAL;
  if (scalar_destination(s.op) && (s.rd & 0x10)) return CAUSE_ILLEGAL;
  if (uses_amode(s.op) && s.amode == AMODE_RSVD) return CAUSE_ILLEGAL;
  if (s.op == SOP_ADV && (s.imm & 3) == ADV_RSVD) return CAUSE_ILLEGAL;

  if (s.op == SOP_LOOP || s.op == SOP_LOOPR) {
    uint32_t count = s.op == SOP_LOOP ? s.imm : (sreg_[s.ra] & 0xffff);
    if (count != 0) {
      if (loops_.size() >= static_cast<size_t>(LOOP_LEVELS)) return CAUSE_LOOP_OVERFLOW;
      if (s.target < pc + 3) return CAUSE_LOOP_NEST;
      if (!loops_.empty() && s.target >= loops_.back().end) return CAUSE_LOOP_NEST;
    }
  }

  if (is_access(s.op)) {
    uint32_t address = access_address(slot);
    uint32_t alignment = is_vector_access(s.op) ? vbytes_ : 4;
    if (address % alignment) return CAUSE_MISALIGNED;
    if (address >= DMEM_BYTES) return CAUSE_ADDR_RANGE;
    if (is_sync_access(s.op) != (address >= SYNC_BASE)) return CAUSE_ADDR_REGION;
  }

  if (s.op == SOP_ADV && have_adv_ && issue_index_ - last_adv_ < adv_interval_) return CAUSE_ADV_INTERVAL;
  return CAUSE_NONE;
}

uint32_t Model::check_vector(uint64_t slot) const {
  VectorFields v = vector_fields(slot);
  if (v.op == VOP_NOP) return CAUSE_NONE;
  if (v.op > VOP_VSUBS) return CAUSE_ILLEGAL;
  if (is_dot(v.op)) {
    if (v.base == DOT_BASE_RSVD) return CAUSE_ILLEGAL;
    int m = v.terms5 ? 2 : 1;
    int column = sign_extend(v.column, 4);
    if (v.op == VOP_DOTH) {
      if (static_cast<int>(v.row) >= rows_) return CAUSE_ILLEGAL;
      if (std::abs(column) + m > halo_) return CAUSE_ILLEGAL;
    } else if (v.op == VOP_DOTV) {
      int row = sign_extend(v.row, 4);
      if (std::abs(column) > halo_) return CAUSE_ILLEGAL;
      if (halo_ + row - m < 0 || halo_ + row + m > rows_ - 1) return CAUSE_ILLEGAL;
    } else if (v.terms5) {
      return CAUSE_ILLEGAL;
    }
  }
  if (v.op == VOP_VSLIDE && static_cast<int>(v.fields & 0x3f) > lanes_) return CAUSE_ILLEGAL;
  return CAUSE_NONE;
}

// the bundle issued directly after a gamma may hold no pixel-slot instruction, however long it stalled
uint32_t Model::check_pixel(uint32_t slot) const {
  uint32_t op = static_cast<uint32_t>(field(slot, 27, 5));
  if (op == POP_NOP) return CAUSE_NONE;
  if (!config_.has_pixel || op > POP_UNPACKC || pixel_busy_) return CAUSE_ILLEGAL;
  return CAUSE_NONE;
}

std::vector<Model::Planned> Model::scalar_writes(uint64_t slot) const {
  ScalarFields s = scalar_fields(slot);
  std::vector<Planned> planned;
  int64_t now = issue_index_;
  bool post = uses_amode(s.op) && (s.amode == AMODE_POSTINC || s.amode == AMODE_MODULO);
  if ((s.op >= SOP_ADD && s.op <= SOP_MAX) || (s.op >= SOP_ADDI && s.op <= SOP_LUI) || s.op == SOP_CSRR) {
    planned.push_back({Port::SrfA, s.rd & 0xf, now});
  }
  if (s.op == SOP_POP) planned.push_back({Port::VrfL, s.rd, now});
  if (is_access(s.op)) {
    int64_t due = now + access_latency(s.op) - 1;
    if (post) planned.push_back({Port::SrfA, s.ra, now});
    if (s.op == SOP_LW || s.op == SOP_LWS || s.op == SOP_TAS || s.op == SOP_FAA) {
      planned.push_back({Port::SrfB, s.rd & 0xf, due});
    }
    if (s.op == SOP_VLD) planned.push_back({Port::VrfL, s.rd, due});
  }
  return planned;
}

std::vector<Model::Planned> Model::vector_writes(uint64_t slot) const {
  VectorFields v = vector_fields(slot);
  std::vector<Planned> planned;
  if (v.op == VOP_NOP) return planned;
  if (is_dot(v.op)) {
    if (v.write_back) planned.push_back({Port::VrfV, v.vd, issue_index_ + L_DOT - 1});
  } else {
    planned.push_back({Port::VrfV, v.vd, issue_index_ + L_VALU - 1});
  }
  return planned;
}

std::vector<Model::Planned> Model::pixel_writes(uint32_t slot) const {
  uint32_t op = static_cast<uint32_t>(field(slot, 27, 5));
  int vd = static_cast<int>(field(slot, 22, 5));
  if (op == POP_NOP) return {};
  int latency = op == POP_GAMMA ? L_GAMMA : op == POP_DOWN || op == POP_UP ? L_CHROMA : L_PACK;
  return {{Port::VrfP, vd, issue_index_ + latency - 1}};
}

bool Model::conflicts(const std::vector<Planned> &planned, const std::vector<Planned> &same_bundle) const {
  auto clash = [](const Planned &a, Port port, int index, int64_t due) {
    if (a.due != due) return false;
    if (a.port == port) return true;
    return scalar_file(a.port) == scalar_file(port) && a.index == index;
  };
  for (const Planned &write : planned) {
    for (const Pending &other : pending_) {
      if (clash(write, other.port, other.index, other.due)) return true;
    }
    for (const Planned &other : same_bundle) {
      if (clash(write, other.port, other.index, other.due)) return true;
    }
  }
  return false;
}

void Model::execute_scalar(uint64_t slot, uint32_t pc) {
  ScalarFields s = scalar_fields(slot);
  uint32_t a = sreg_[s.ra];
  uint32_t b = sreg_[s.rb];
  uint32_t sext = static_cast<uint32_t>(sign_extend(s.imm, 16));
  uint32_t zext = s.imm;
  int64_t now = issue_index_;
  auto result = [&](uint32_t value) { schedule(Port::SrfA, s.rd & 0xf, value, {}, now, false); };

  switch (s.op) {
    case SOP_NOP: break;
    case SOP_ADD: result(a + b); break;
    case SOP_SUB: result(a - b); break;
    case SOP_AND: result(a & b); break;
    case SOP_OR: result(a | b); break;
    case SOP_XOR: result(a ^ b); break;
    case SOP_SLL: result(a << (b & 31)); break;
    case SOP_SRL: result(a >> (b & 31)); break;
    case SOP_SRA: result(static_cast<uint32_t>(static_cast<int32_t>(a) >> (b & 31))); break;
    case SOP_SLT: result(static_cast<int32_t>(a) < static_cast<int32_t>(b) ? 1 : 0); break;
    case SOP_SLTU: result(a < b ? 1 : 0); break;
    case SOP_MIN: result(static_cast<uint32_t>(std::min(static_cast<int32_t>(a), static_cast<int32_t>(b)))); break;
    case SOP_MAX: result(static_cast<uint32_t>(std::max(static_cast<int32_t>(a), static_cast<int32_t>(b)))); break;
    case SOP_ADDI: result(a + sext); break;
    case SOP_ANDI: result(a & zext); break;
    case SOP_ORI: result(a | zext); break;
    case SOP_XORI: result(a ^ zext); break;
    case SOP_SLLI: result(a << (s.imm & 31)); break;
    case SOP_SRLI: result(a >> (s.imm & 31)); break;
    case SOP_SRAI: result(static_cast<uint32_t>(static_cast<int32_t>(a) >> (s.imm & 31))); break;
    case SOP_SLTI: result(static_cast<int32_t>(a) < static_cast<int32_t>(sext) ? 1 : 0); break;
    case SOP_LI: result(sext); break;
    case SOP_LUI: result(s.imm << 16); break;
    case SOP_CSRR: result(csr_read((s.imm & 0x3ff) * 4, false)); break;
    case SOP_CSRW: csr_pending_.push_back({(s.imm & 0x3ff) * 4, a}); break;

    case SOP_BEQ: if (a == b) redirect_ = s.target; break;
    case SOP_BNE: if (a != b) redirect_ = s.target; break;
    case SOP_BLT: if (static_cast<int32_t>(a) < static_cast<int32_t>(b)) redirect_ = s.target; break;
    case SOP_BGE: if (static_cast<int32_t>(a) >= static_cast<int32_t>(b)) redirect_ = s.target; break;
    case SOP_BLTU: if (a < b) redirect_ = s.target; break;
    case SOP_BGEU: if (a >= b) redirect_ = s.target; break;
    case SOP_J: redirect_ = s.target; break;

    case SOP_LOOP:
    case SOP_LOOPR: {
      uint32_t count = s.op == SOP_LOOP ? s.imm : (a & 0xffff);
      if (count == 0) {
        redirect_ = s.target + 1;
      } else {
        loops_.push_back({pc + 3, s.target, count});
      }
      break;
    }

    case SOP_HALT: halting_ = true; break;

    case SOP_WFL:
      line_running_ = true;
      line_start_ = cycle_;
      irq_status_ |= 1u << IRQ_LINE;
      break;

    case SOP_WFF: break;

    case SOP_POP:
      frame_pop_ = input_.frame_start();
      schedule(Port::VrfL, s.rd, 0, input_.take(), now, false);
      break;

    case SOP_PUSH: {
      const std::vector<uint16_t> &source = vreg_[s.rd];
      bool end_of_line = s.imm & 1;
      bool start_of_frame = (s.imm >> 1) & 1;
      int beats = lanes_ / 8;
      if (end_of_line) {
        int remainder = static_cast<int>(((out_width_ + 0xffff) & 0xffff) % lanes_) + 1;
        beats = (remainder + 7) / 8;
      }
      for (int j = 0; j < beats; ++j) {
        Beat beat;
        for (int k = 0; k < 8; ++k) beat.data[k] = source[8 * j + k];
        beat.last = end_of_line && j == beats - 1;
        beat.user = start_of_frame && j == 0;
        output_.push_back(beat);
      }
      break;
    }

    case SOP_ADV:
      window_.advance(s.imm & 3, vreg_[s.rd], line_width());
      window_due_ = now + rows_per_word_;
      have_adv_ = true;
      last_adv_ = now;
      break;

    default: {
      // data-memory access
      uint32_t address = access_address(slot);
      if (s.amode == AMODE_POSTINC && uses_amode(s.op)) {
        schedule(Port::SrfA, s.ra, a + sext, {}, now, false);
      } else if (s.amode == AMODE_MODULO && uses_amode(s.op)) {
        int64_t next = static_cast<int64_t>(a) + static_cast<int32_t>(sext);
        int64_t base = mod_base_;
        int64_t size = mod_size_;
        if (next >= base + size) {
          next -= size;
        } else if (next < base) {
          next += size;
        }
        schedule(Port::SrfA, s.ra, static_cast<uint32_t>(next), {}, now, false);
      }
      int latency = access_latency(s.op);
      Access access{pc, s.op, address, s.rd & (s.op == SOP_VLD ? 0x1f : 0xf), b, {}, cycle_ + latency - 1};
      if (s.op == SOP_VST) access.vector = vreg_[s.rd];
      int64_t due = now + latency - 1;
      if (s.op == SOP_LW || s.op == SOP_LWS || s.op == SOP_TAS || s.op == SOP_FAA) {
        schedule(Port::SrfB, access.rd, 0, {}, due, true);
      }
      if (s.op == SOP_VLD) schedule(Port::VrfL, access.rd, 0, {}, due, true);
      access_ = access;
      break;
    }
  }
}

void Model::execute_vector(uint64_t slot) {
  VectorFields v = vector_fields(slot);
  if (v.op == VOP_NOP) return;
  int64_t now = issue_index_;

  if (!is_dot(v.op)) {
    uint32_t scalar = sreg_[v.fields & 0xf];
    schedule(Port::VrfV, v.vd, 0, vector_alu(v.op, vreg_[v.va], vreg_[v.vb], vreg_[v.vc], v.fields, scalar),
             now + L_VALU - 1, false);
    return;
  }

  if (!v.acc_write && !v.write_back) return;
  Coef c = coef(v.set);
  int terms = v.terms5 && v.op != VOP_DOTR ? 5 : 3;
  int m = (terms - 1) / 2;
  int column = sign_extend(v.column, 4);
  std::vector<int64_t> sums(lanes_);
  std::vector<uint16_t> result(lanes_);

  for (int i = 0; i < lanes_; ++i) {
    int64_t sum = 0;
    for (int t = 0; t < terms; ++t) {
      uint16_t x = 0;
      if (v.op == VOP_DOTH) {
        x = window_.cell(static_cast<int>(v.row), halo_ + i + column + t - m);
      } else if (v.op == VOP_DOTV) {
        x = window_.cell(halo_ + sign_extend(v.row, 4) + t - m, halo_ + i + column);
      } else {
        x = t == 0 ? vreg_[v.va][i] : t == 1 ? vreg_[v.vb][i] : vreg_[v.vc][i];
      }
      sum += static_cast<int64_t>(c.c[t]) * static_cast<int16_t>(x);
    }
    if (v.base == DOT_BASE_BIAS) sum += c.bias;
    if (v.base == DOT_BASE_ACC) sum += acc_[v.acc][i];
    sums[i] = wrap40(sum);
    result[i] = static_cast<uint16_t>(round_shift_clamp(sums[i], c.shift, c.sat_lo, c.sat_hi));
  }

  if (v.acc_write) acc_[v.acc] = sums;
  if (v.write_back) schedule(Port::VrfV, v.vd, 0, result, now + L_DOT - 1, false);
}

void Model::execute_pixel(uint32_t slot) {
  uint32_t op = static_cast<uint32_t>(field(slot, 27, 5));
  if (op == POP_NOP) return;
  int vd = static_cast<int>(field(slot, 22, 5));
  const std::vector<uint16_t> &va = vreg_[field(slot, 17, 5)];
  const std::vector<uint16_t> &vb = vreg_[field(slot, 12, 5)];
  int table = static_cast<int>(field(slot, 10, 2));
  bool line_start = field(slot, 9, 1) != 0;
  int component = static_cast<int>(field(slot, 8, 1));

  std::vector<uint16_t> result;
  switch (op) {
    case POP_GAMMA: result = pixel_.gamma(table, va); break;
    case POP_DOWN: result = pixel_.down(line_start, va, vb, chroma_down_, static_cast<uint32_t>(line_width())); break;
    case POP_UP: result = pixel_.up(line_start, component, va, chroma_up_, static_cast<uint32_t>(line_width())); break;
    case POP_PACKLO:
    case POP_PACKHI: result = pixel_.pack(op == POP_PACKHI, va, vb); break;
    default: result = pixel_.unpack(op == POP_UNPACKC, va, vb); break;
  }
  for (const Planned &write : pixel_writes(slot)) schedule(write.port, vd, 0, result, write.due, false);
}

// cycle bookkeeping

void Model::schedule(Port port, int index, uint32_t scalar, std::vector<uint16_t> vector, int64_t due,
                     bool memory) {
  pending_.push_back({port, index, scalar, std::move(vector), due, memory});
}

void Model::apply(const Pending &write, uint64_t cycle) {
  if (scalar_file(write.port)) {
    sreg_[write.index] = write.scalar;
  } else {
    vreg_[write.index] = write.vector;
  }
  writes_.push_back({write.port, write.index, write.scalar, write.vector, cycle});
}

void Model::raise(uint32_t cause, uint32_t pc) {
  if (cause_ == CAUSE_NONE) {
    cause_ = cause;
    error_pc_ = pc & (IMEM_DEPTH - 1);
    irq_status_ |= 1u << IRQ_PROGRAM_ERROR;
  }
  halting_ = true;
}

void Model::end_cycle(bool issued) {
  if (issued) {
    // the swap takes ARM as it was at the start of the cycle, before a csrw of this bundle lands
    if (frame_pop_ && pixel_.armed()) {
      pixel_.swap();
      irq_status_ |= 1u << IRQ_GAMMA_SWAP;
    }
    frame_pop_ = false;
    for (auto it = pending_.begin(); it != pending_.end();) {
      if (!it->memory && it->due == issue_index_) {
        apply(*it, cycle_);
        it = pending_.erase(it);
      } else {
        ++it;
      }
    }
    for (const auto &write : csr_pending_) csr_write_core(write.first, write.second);
    csr_pending_.clear();
    if (window_due_ && *window_due_ == issue_index_) {
      window_.publish();
      window_due_.reset();
    }
    pc_ = last_issued_pc_ & (IMEM_DEPTH - 1);
  }

  if (access_ && access_->end_cycle == cycle_) complete_access(cycle_);

  ++cycle_;
  if (issued) ++issue_index_;
  if (halting_) halt_now();
}

void Model::complete_access(uint64_t cycle, bool deliver) {
  Access access = *access_;
  access_.reset();
  pending_.erase(std::remove_if(pending_.begin(), pending_.end(), [](const Pending &p) { return p.memory; }),
                 pending_.end());

  if (!config_.has_data_memory) {
    raise(CAUSE_BOUND, access.pc);
    return;
  }

  auto deliver_scalar = [&](uint32_t value) {
    if (deliver) apply({Port::SrfB, access.rd, value, {}, 0, true}, cycle);
  };

  switch (access.op) {
    case SOP_LW:
    case SOP_LWS: deliver_scalar(dmem_word(access.address)); break;
    case SOP_SW:
    case SOP_SWS: set_dmem_word(access.address, access.data); break;
    case SOP_TAS: {
      uint32_t old = dmem_word(access.address);
      set_dmem_word(access.address, 1);
      deliver_scalar(old);
      break;
    }
    case SOP_FAA: {
      uint32_t old = dmem_word(access.address);
      set_dmem_word(access.address, old + access.data);
      deliver_scalar(old);
      break;
    }
    case SOP_VLD: {
      std::vector<uint16_t> value(lanes_);
      for (int i = 0; i < lanes_; ++i) {
        value[i] = static_cast<uint16_t>(dmem_[access.address + 2 * i] | (dmem_[access.address + 2 * i + 1] << 8));
      }
      if (deliver) apply({Port::VrfL, access.rd, 0, value, 0, true}, cycle);
      break;
    }
    case SOP_VST:
      for (int i = 0; i < lanes_; ++i) {
        dmem_[access.address + 2 * i] = static_cast<uint8_t>(access.vector[i]);
        dmem_[access.address + 2 * i + 1] = static_cast<uint8_t>(access.vector[i] >> 8);
      }
      break;
    default: break;
  }
}

void Model::halt_now() {
  halting_ = false;
  drain();
  halted_ = true;
  waiting_ = false;
  head_seen_ = false;
  fetch_.clear();
  redirect_.reset();
  stall_run_ = 0;
  irq_status_ |= 1u << IRQ_HALTED;
  line_running_ = false;
}

// Issued instructions finish after the halt. Their writes are logged on the cycles they would have taken.
void Model::drain() {
  for (const auto &write : csr_pending_) csr_write_core(write.first, write.second);
  csr_pending_.clear();
  if (window_due_) {
    window_.publish();
    window_due_.reset();
  }

  std::vector<Pending> remaining;
  for (const Pending &write : pending_) {
    if (!write.memory) remaining.push_back(write);
  }
  std::stable_sort(remaining.begin(), remaining.end(),
                   [](const Pending &x, const Pending &y) { return x.due < y.due; });
  uint64_t access_cycle = access_ ? access_->end_cycle : 0;
  bool access_done = !access_;
  for (const Pending &write : remaining) {
    uint64_t cycle = cycle_ + static_cast<uint64_t>(write.due - issue_index_);
    if (!access_done && access_cycle < cycle) {
      complete_access(access_cycle);
      access_done = true;
    }
    apply(write, cycle);
  }
  if (!access_done) complete_access(access_cycle);
  pending_.clear();
  halting_ = false;
}

// fetch

void Model::present() {
  uint32_t address = next_fetch_;
  fetch_.push_back(address);
  if (!loops_.empty() && address == loops_.back().end) {
    if (loops_.back().count > 1) {
      --loops_.back().count;
      next_fetch_ = loops_.back().start;
      return;
    }
    loops_.pop_back();
  }
  next_fetch_ = address + 1;
}

}  // namespace fbd
