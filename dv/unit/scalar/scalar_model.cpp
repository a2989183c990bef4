#include "scalar_model.h"

#include <algorithm>
#include <cstdlib>
#include <string>

namespace scalar_model {

namespace {

int signed4(uint32_t v) { return (v & 8) ? int(v) - 16 : int(v); }

bool scalar_defined(int op) {
  return (op >= 0x00 && op <= 0x0c) || (op >= 0x10 && op <= 0x19) || op == 0x1c || op == 0x1d ||
         (op >= 0x20 && op <= 0x26) || (op >= 0x28 && op <= 0x37);
}

bool writes_scalar_rd(int op) {
  return (op >= 0x01 && op <= 0x0c) || (op >= 0x10 && op <= 0x19) || op == 0x1c || op == 0x30 ||
         op == 0x34 || op == 0x36 || op == 0x37;
}

bool is_alu(int op) { return (op >= 0x01 && op <= 0x0c) || (op >= 0x10 && op <= 0x19); }
bool is_access(int op) { return op >= 0x30 && op <= 0x37; }
bool is_atomic(int op) { return op == 0x36 || op == 0x37; }
bool is_sync(int op) { return op >= 0x34; }
bool is_vector_access(int op) { return op == 0x32 || op == 0x33; }
bool is_load(int op) { return op == 0x30 || op == 0x32 || op == 0x34 || op == 0x36 || op == 0x37; }

int access_latency(int op) {
  switch (op) {
    case 0x30:
    case 0x32:
      return kLatencyLoad;
    case 0x31:
    case 0x33:
      return kLatencyStore;
    case 0x34:
      return kLatencyLoadSync;
    case 0x35:
      return kLatencyStoreSync;
    default:
      return kLatencyAtomic;
  }
}

uint32_t alu(int op, uint32_t a, uint32_t b, uint32_t imm) {
  uint32_t s = sext16(imm);
  switch (op) {
    case 0x01: return a + b;
    case 0x02: return a - b;
    case 0x03: return a & b;
    case 0x04: return a | b;
    case 0x05: return a ^ b;
    case 0x06: return a << (b & 31);
    case 0x07: return a >> (b & 31);
    case 0x08: return uint32_t(int32_t(a) >> (b & 31));
    case 0x09: return int32_t(a) < int32_t(b) ? 1 : 0;
    case 0x0a: return a < b ? 1 : 0;
    case 0x0b: return int32_t(a) < int32_t(b) ? a : b;
    case 0x0c: return int32_t(a) < int32_t(b) ? b : a;
    case 0x10: return a + s;
    case 0x11: return a & imm;
    case 0x12: return a | imm;
    case 0x13: return a ^ imm;
    case 0x14: return a << (imm & 31);
    case 0x15: return a >> (imm & 31);
    case 0x16: return uint32_t(int32_t(a) >> (imm & 31));
    case 0x17: return int32_t(a) < int32_t(s) ? 1 : 0;
    case 0x18: return s;
    default: return imm << 16;
  }
}

bool alu_reads_rb(int op) { return op >= 0x01 && op <= 0x0c; }
bool alu_reads_ra(int op) { return op != 0x18 && op != 0x19; }

bool branch_taken(int op, uint32_t a, uint32_t b) {
  switch (op) {
    case 0x20: return a == b;
    case 0x21: return a != b;
    case 0x22: return int32_t(a) < int32_t(b);
    case 0x23: return int32_t(a) >= int32_t(b);
    case 0x24: return a < b;
    case 0x25: return a >= b;
    default: return true;
  }
}

}  // namespace

Outputs Model::step(const Inputs& in) {
  Outputs out;
  cycle_++;

  // registered outputs
  out.halted = halted_out_;
  out.running = !halted_out_;
  out.halt_event = halt_event_out_;
  out.fetch_stop = stop_out_;
  out.host_error = error_out_;
  out.host_cause = cause_out_;
  out.host_error_pc = error_pc_out_;
  out.host_pc = host_pc_;
  out.req_valid = access_.request;
  out.req_op = pending_request_.req_op;
  out.req_size = pending_request_.req_size;
  out.req_addr = pending_request_.req_addr;
  out.req_wdata = pending_request_.req_wdata;
  out.csr_wdata_known = pending_request_.csr_wdata_known;

  const uint64_t s = in.range_fault ? 0 : in.bundle.scalar;
  const uint64_t v = in.range_fault ? 0 : in.bundle.vector;
  const uint32_t p = in.range_fault ? 0 : in.bundle.pixel;
  const int op = scalar_op(s);
  const int rd = scalar_rd(s);
  const int ra = scalar_ra(s);
  const int rb = scalar_rb(s);
  const int amode = scalar_amode(s);
  const uint32_t imm = scalar_imm(s);
  const uint32_t a = srf[ra];
  const uint32_t b = srf[rb];

  // stall and issue
  const bool eligible = in.valid && state_ == kRunning && !in.host_halt;
  const bool port_stall = eligible && is_access(op) && access_.active;
  const bool stream_stall = eligible && ((op == 0x2d && !in.pop_ready) ||
                                         (op == 0x2e && !in.push_ready) ||
                                         (op == 0x2b && !in.wfl_ready) ||
                                         (op == 0x2c && !in.wff_ready));
  const bool counting = !stream_stall;
  const bool access_ends = access_.active && access_.count == 1 && counting;
  const bool response_now = access_.response || (access_.active && in.rsp_valid);
  const bool bound = access_ends && !response_now;
  const bool issue = eligible && !port_stall && !stream_stall && !bound;
  out.core_stall = port_stall || stream_stall;
  out.issue = issue;
  out.pc = in.pc;
  out.stall = issue ? kStallNone : port_stall ? kStallPort : stream_stall ? kStallStream : kStallIdle;
  out.waiting = eligible && ((op == 0x2b && !in.wfl_ready) || (op == 0x2c && !in.wff_ready));
  out.wff_wait = eligible && op == 0x2c && !in.wff_ready;

  // scalar slot checks
  bool scalar_illegal = !scalar_defined(op) || (writes_scalar_rd(op) && (rd & 16)) ||
                        (is_access(op) && !is_atomic(op) && amode == 3) ||
                        (op == 0x2f && (imm & 3) == 3);
  bool misaligned = false, range = false, region = false;
  uint32_t address = 0, update = 0;
  const bool update_ra = is_access(op) && !is_atomic(op) && (amode == 1 || amode == 2);
  if (is_access(op) && !scalar_illegal) {
    if (!srf_known[ra] && issue) {
      problem = "access base r" + std::to_string(ra) + " unknown at pc " + std::to_string(in.pc);
    }
    const uint32_t sum = a + sext16(imm);
    address = (is_atomic(op) || amode == 0) ? sum : a;
    update = sum;
    if (amode == 2) {
      const int32_t n = int32_t(sum);
      const int32_t base = int32_t(in.mod_base);
      const int32_t size = int32_t(in.mod_size);
      if (n >= base + size) update = uint32_t(n - size);
      else if (n < base) update = uint32_t(n + size);
    }
    const uint32_t align = is_vector_access(op) ? uint32_t(2 * lanes_) : 4;
    misaligned = (address % align) != 0;
    range = address >= kDmemBytes;
    const bool in_sync = (address % kDmemBytes) >= kSyncBase;
    region = is_sync(op) ? !in_sync : in_sync;
  }
  const bool adv_fault = op == 0x2f && !scalar_illegal && !in.adv_ready;

  // loop count and push
  const bool loop_op = op == 0x28 || op == 0x29;
  uint32_t loop_count = op == 0x29 ? (a & 0xffff) : imm;
  const bool loop_push = issue && loop_op && loop_count != 0;
  int loop_cause = 0;
  if (loop_push) loop_cause = in.loop_fault(in.pc);

  // vector slot checks
  const int vop = vector_op(v);
  const uint32_t fields = vector_fields(v);
  bool vector_illegal = vop > 0x14;
  bool vector_writes = false;
  int vector_distance = kLatencyVectorAlu - 1;
  if (vop >= 1 && vop <= 3) {
    const int terms5 = (fields >> 18) & 1;
    const int base = (fields >> 16) & 3;
    const int row = (fields >> 8) & 15;
    const int column = signed4((fields >> 4) & 15);
    const int halo = (win_rows_ - 1) / 2;
    const int reach = terms5 ? 2 : 1;
    if (base == 3) vector_illegal = true;
    if (vop == 3 && terms5) vector_illegal = true;
    if (vop == 1 && (row >= win_rows_ || std::abs(column) + reach > halo)) vector_illegal = true;
    if (vop == 2) {
      const int offset = signed4(row);
      if (std::abs(column) > halo || halo + offset - reach < 0 || halo + offset + reach > win_rows_ - 1)
        vector_illegal = true;
    }
    vector_writes = (fields >> 12) & 1;
    vector_distance = kLatencyDot - 1;
  } else if (vop >= 4 && vop <= 0x14) {
    vector_writes = true;
    if (vop == 0x12 && int(fields & 63) > lanes_) vector_illegal = true;
  }

  // pixel slot checks; reserved fields are ignored, and a gamma keeps the slot for the next bundle
  const int pop = pixel_op(p);
  const bool pixel_active = pop >= 0x01 && pop <= 0x07;
  const bool pixel_illegal = pop > 0x07 || (pixel_active && in.pixel_busy);
  int pixel_distance = kLatencyPack - 1;
  if (pop == 0x01) pixel_distance = kLatencyGamma - 1;
  else if (pop == 0x02 || pop == 0x03) pixel_distance = kLatencyChroma - 1;

  // write conflicts against writes already scheduled
  std::vector<PendingWrite> scheduled = vector_writes_;
  if (access_.active && access_.load)
    scheduled.push_back({access_.vector, access_.vector ? 2 : 1, access_.index, access_.count - 1});
  auto conflicts = [&](const PendingWrite& w) {
    for (const auto& e : scheduled) {
      if (e.distance != w.distance) continue;
      if (e.port == w.port) return true;
      if (e.vector_file == w.vector_file && e.index == w.index) return true;
    }
    return false;
  };
  bool scalar_conflict = false;
  const bool alu_write = is_alu(op) || op == 0x1c;
  if (alu_write) scalar_conflict |= conflicts({false, 0, rd & 15, 0});
  if (update_ra) scalar_conflict |= conflicts({false, 0, ra, 0});
  if (op == 0x2d) scalar_conflict |= conflicts({true, 2, rd, 0});
  const int vd = vector_vd(v);
  const bool vector_conflict = vector_writes && conflicts({true, 3, vd, vector_distance});

  // in one bundle the vector slot's write is kept over the pixel slot's
  if (vector_writes && !vector_illegal && !vector_conflict) scheduled.push_back({true, 3, vd, vector_distance});
  const bool pixel_conflict = pixel_active && conflicts({true, 4, pixel_vd(p), pixel_distance});

  // error priority
  const bool scalar_fault = scalar_illegal || misaligned || range || region || adv_fault || scalar_conflict;
  const bool vector_fault = vector_illegal || vector_conflict;
  const bool pixel_fault = pixel_illegal || pixel_conflict;
  int cause = kNone;
  if (scalar_illegal || vector_illegal || pixel_illegal) cause = kIllegal;
  else if (loop_cause) cause = loop_cause;
  else if (misaligned) cause = kMisaligned;
  else if (range) cause = kAddrRange;
  else if (region) cause = kAddrRegion;
  else if (adv_fault) cause = kAdvInterval;
  else if (scalar_conflict || vector_conflict || pixel_conflict) cause = kWriteConflict;
  else if (in.range_fault) cause = kFetchRange;
  const bool bundle_error = issue && cause != kNone;
  const bool error_now = bundle_error || bound;
  out.error = error_now && !recorded_;
  out.cause = bound ? kBound : cause;
  const int error_pc = bound ? access_.pc : in.pc;
  const bool scalar_go = issue && !scalar_fault;
  const bool vector_go = issue && vop != 0 && !vector_fault;
  const bool pixel_go = issue && pixel_active && !pixel_fault;

  // port a
  if (scalar_go && (alu_write || update_ra)) {
    out.write_a = true;
    if (update_ra) {
      out.index_a = ra;
      out.data_a = update;
    } else if (op == 0x1c) {
      out.index_a = rd & 15;
      out.data_a = in.csr_read((imm & 0x3ff) * 4);
    } else {
      out.index_a = rd & 15;
      out.data_a = alu(op, a, b, imm);
      out.known_a = (!alu_reads_ra(op) || srf_known[ra]) && (!alu_reads_rb(op) || srf_known[rb]);
    }
  }

  // access completion
  if (access_ends && response_now && access_.load) {
    const Vector& data = access_.response ? access_.data : in.rsp_data;
    if (access_.vector) {
      out.write_l = true;
      out.index_l = access_.index;
      out.data_l = data;
    } else {
      out.write_b = true;
      out.index_b = access_.index & 15;
      out.data_b = data[0];
    }
  }

  // streams, window, control registers
  if (scalar_go && op == 0x2d) {
    out.pop = true;
    out.pop_frame_start = in.pop_frame_start;
    out.write_l = true;
    out.index_l = rd;
    out.data_l = in.pop_data;
  }
  out.push = scalar_go && op == 0x2e;
  out.push_flags = imm & 3;
  out.adv = scalar_go && op == 0x2f;
  out.adv_mode = imm & 3;
  out.csr_write = scalar_go && op == 0x1d;
  out.csr_waddr = (imm & 0x3ff) * 4;
  out.csr_wdata = a;
  out.csr_wdata_known = srf_known[ra];
  out.line_start = scalar_go && op == 0x2b;
  out.line_stop = eligible && op == 0x2b && !wfl_waiting_;

  // vector slot
  out.vector_issue = vector_go;
  out.vector_instr = v;

  // pixel slot
  out.pixel_issue = pixel_go;
  out.pixel_instr = p;

  // branches and loops
  out.loop_push = loop_push;
  out.loop_end = scalar_target(s);
  out.loop_count = loop_count;
  if (scalar_go && ((op >= 0x20 && op <= 0x26 && branch_taken(op, a, b)) || (loop_op && loop_count == 0))) {
    out.redirect = true;
    out.target = loop_op ? ((scalar_target(s) + 1) & kPcMask) : scalar_target(s);
  }

  // run and halt
  const bool start = state_ == kHalted && in.host_run && !in.host_halt;
  out.fetch_start = start;
  out.fetch_start_pc = in.start_pc;
  const bool halt_begin =
      state_ == kRunning && (in.host_halt || (issue && (op == 0x2a || cause != kNone)) || bound);
  const bool drained = state_ == kDraining && cycle_ >= drain_from_ + kLatencyDot - 1 && !access_.active;

  // state update
  if (out.write_a) {
    srf[out.index_a] = out.data_a;
    srf_known[out.index_a] = out.known_a;
  }
  if (out.write_b) {
    srf[out.index_b] = out.data_b;
    srf_known[out.index_b] = true;
  }
  if (issue) host_pc_ = in.pc;
  if (out.error) {
    cause_out_ = out.cause;
    error_pc_out_ = error_pc;
  }
  error_out_ = out.error;
  if (start) recorded_ = false;
  else if (out.error) recorded_ = true;
  stop_out_ = halt_begin || error_now;
  halt_event_out_ = drained;
  halted_out_ = (halted_out_ && !start) || drained;
  if (start) state_ = kRunning;
  else if (halt_begin) {
    state_ = kDraining;
    drain_from_ = cycle_;
  } else if (drained) state_ = kHalted;
  wfl_waiting_ = eligible && op == 0x2b && !issue;

  // vector port schedule moves with the core
  if (!out.core_stall) {
    std::vector<PendingWrite> next;
    for (auto w : vector_writes_) {
      if (w.distance > 0) {
        w.distance--;
        next.push_back(w);
      }
    }
    if (vector_go && vector_writes) next.push_back({true, 3, vd, vector_distance - 1});
    if (pixel_go) next.push_back({true, 4, pixel_vd(p), pixel_distance - 1});
    vector_writes_ = next;
  }

  // load-store port
  if (access_.active) {
    if (access_.request && in.req_ready) access_.request = false;
    if (in.rsp_valid && !access_.response) {
      access_.response = true;
      access_.data = in.rsp_data;
    }
    if (counting) {
      access_.count--;
      if (access_.count == 0) {
        access_.active = false;
        access_.request = false;
      }
    }
  }
  if (scalar_go && is_access(op)) {
    access_ = Access();
    access_.active = true;
    access_.count = access_latency(op) - 1;
    access_.load = is_load(op);
    access_.vector = is_vector_access(op);
    access_.index = rd;
    access_.pc = in.pc;
    access_.request = true;
    pending_request_ = Outputs();
    pending_request_.req_op = op == 0x36 ? kMemTas : op == 0x37 ? kMemFaa : (op == 0x31 || op == 0x33 || op == 0x35) ? kMemWrite : kMemRead;
    pending_request_.req_size = is_vector_access(op) ? 2 : 0;
    pending_request_.req_addr = address % kDmemBytes;
    if (is_vector_access(op)) {
      pending_request_.req_wdata = in.vector_read(rd);
    } else {
      pending_request_.req_wdata[0] = b;
      pending_request_.csr_wdata_known = srf_known[rb];
    }
  }
  return out;
}

}  // namespace scalar_model
