#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "Vfbd_scalar.h"
#include "scalar_model.h"
#include "verilated.h"
#include "../../coverage/fbd_coverage.h"

using namespace scalar_model;

#ifndef TB_LANES
#define TB_LANES 32
#endif
#ifndef TB_WIN_ROWS
#define TB_WIN_ROWS 5
#endif

namespace {

constexpr int kLanes = TB_LANES;
constexpr int kWinRows = TB_WIN_ROWS;
constexpr int kVectorWords = kLanes / 2;
constexpr int kAdvSpacing = 2 * (kLanes / 16);
constexpr int kNever = 1 << 30;

// encoding helpers
uint64_t sc(int op, int rd = 0, int ra = 0, int rb = 0, int amode = 0, int target = 0, uint32_t imm = 0) {
  return (uint64_t(op & 0x3f) << 42) | (uint64_t(rd & 0x1f) << 37) | (uint64_t(ra & 0xf) << 33) |
         (uint64_t(rb & 0xf) << 29) | (uint64_t(amode & 3) << 27) | (uint64_t(target & 0x7ff) << 16) |
         uint64_t(imm & 0xffff);
}
uint64_t vc(int op, int vd = 0, int va = 0, int vb = 0, int vcc = 0, uint32_t fields = 0) {
  return (uint64_t(op & 0x1f) << 43) | (uint64_t(vd & 0x1f) << 38) | (uint64_t(va & 0x1f) << 33) |
         (uint64_t(vb & 0x1f) << 28) | (uint64_t(vcc & 0x1f) << 23) | uint64_t(fields & 0x7fffff);
}
uint32_t dot_fields(int set, int terms5, int base, int acc, int acc_write, int write_back, int row, int column) {
  return (uint32_t(set & 15) << 19) | (uint32_t(terms5 & 1) << 18) | (uint32_t(base & 3) << 16) |
         (uint32_t(acc & 3) << 14) | (uint32_t(acc_write & 1) << 13) | (uint32_t(write_back & 1) << 12) |
         (uint32_t(row & 15) << 8) | (uint32_t(column & 15) << 4);
}
Bundle bundle(uint64_t s, uint64_t v = 0, uint32_t p = 0) {
  Bundle b;
  b.scalar = s;
  b.vector = v;
  b.pixel = p;
  return b;
}

// scalar opcodes
enum {
  NOP = 0x00, ADD = 0x01, SUB, AND_, OR_, XOR_, SLL, SRL, SRA, SLT, SLTU, MIN_, MAX_,
  ADDI = 0x10, ANDI, ORI, XORI, SLLI, SRLI, SRAI, SLTI, LI, LUI,
  CSRR = 0x1c, CSRW = 0x1d,
  BEQ = 0x20, BNE, BLT, BGE, BLTU, BGEU, J,
  LOOP = 0x28, LOOPR, HALT, WFL, WFF, POP, PUSH, ADV,
  LW = 0x30, SW, VLD, VST, LWS, SWS, TAS, FAA
};
enum { VADD = 0x04, VMOV = 0x0f, VSLIDE = 0x12, DOTH = 0x01, DOTV = 0x02, DOTR = 0x03 };
enum { GAMMA = 0x01, DOWN, UP, PACKLO, PACKHI, UNPACKY, UNPACKC };

uint32_t px(int op, int vd = 0, int va = 0, int vb = 0, uint32_t low = 0) {
  return (uint32_t(op & 0x1f) << 27) | (uint32_t(vd & 0x1f) << 22) | (uint32_t(va & 0x1f) << 17) |
         (uint32_t(vb & 0x1f) << 12) | (low & 0xfff);
}

uint64_t li(int rd, uint32_t value) { return sc(LI, rd, 0, 0, 0, 0, value); }

uint32_t hash32(uint32_t x) {
  x ^= x >> 16;
  x *= 0x7feb352d;
  x ^= x >> 15;
  x *= 0x846ca68b;
  x ^= x >> 16;
  return x;
}

Vector vector_of(uint32_t seed) {
  Vector v{};
  for (int i = 0; i < kVectorWords; i++) v[i] = hash32(seed * 31 + i);
  return v;
}

// test environment: fetch, streams, window, data memory and host stand-ins
struct Config {
  std::map<int, Bundle> program;
  int range_from = 2048;
  std::map<int, int> loop_faults;
  int start_pc = 0;
  uint32_t mod_base = 0;
  uint32_t mod_size = 0;
  std::function<bool(long)> pop_ready = [](long) { return true; };
  std::function<bool(long)> push_ready = [](long) { return true; };
  std::function<bool(long)> wfl_ready = [](long) { return true; };
  std::function<bool(long)> wff_ready = [](long) { return true; };
  std::function<bool(long)> adv_force_low = [](long) { return false; };
  std::function<bool(long)> pop_frame_start = [](long) { return false; };
  std::function<bool(long)> host_halt = [](long) { return false; };
  int accept_delay = 0;
  int response_delay = 1;
  std::map<uint32_t, uint32_t> memory_init;
  std::vector<long> run_cycles = {2};
  long reset_cycle = -1;
  int restart_pc = 0;
  long max_cycles = 400;
};

struct Fetch {
  bool active = false;
  bool valid = false;
  int pc = 0;
  int next_pc = 0;
  bool redirect_pending = false;
  int redirect_count = 0;
  int redirect_target = 0;
};

struct Memory {
  std::map<uint32_t, uint32_t> words;
  uint32_t read(uint32_t address) {
    auto it = words.find(address & ~3u);
    return it == words.end() ? hash32(address & ~3u) : it->second;
  }
  void write(uint32_t address, uint32_t value) { words[address & ~3u] = value; }
};

struct Responder {
  bool waiting = false;
  int waited = 0;
  long response_cycle = -1;
  Vector response{};
};

template <typename W>
void set_vector(W& wide, const Vector& v, int words) {
  for (int i = 0; i < words; i++) wide[i] = v[i];
}

template <typename W>
Vector get_vector(const W& wide, int words) {
  Vector v{};
  for (int i = 0; i < words; i++) v[i] = wide[i];
  return v;
}

struct Result {
  bool ok = true;
  std::string message;
  std::vector<Outputs> trace;
  std::array<uint32_t, 16> srf{};
  std::array<bool, 16> srf_known{};
  std::map<uint32_t, uint32_t> csr;
  Memory memory;
  long halted_cycle = -1;
};

long g_seed = 1;

Result run(Config config) {
  Result result;
  auto context = std::make_unique<VerilatedContext>();
  context->randReset(2);
  context->randSeed(int(g_seed++));
  auto top = std::make_unique<Vfbd_scalar>(context.get());
  auto model = std::make_unique<Model>(kLanes, kWinRows);
  Fetch fetch;
  Responder responder;
  Memory& memory = result.memory;
  memory.words = config.memory_init;
  std::map<uint32_t, uint32_t>& csr = result.csr;
  long pop_count = 0;
  int adv_elapsed = kAdvSpacing;
  bool pixel_busy = false;

  auto csr_read = [&](uint32_t offset) {
    auto it = csr.find(offset);
    return it == csr.end() ? hash32(offset + 0x5000) : it->second;
  };
  auto vector_read = [&](int index) { return vector_of(0x100 + index); };
  auto loop_fault = [&](int pc) {
    auto it = config.loop_faults.find(pc);
    return it == config.loop_faults.end() ? 0 : it->second;
  };

  // reset
  top->clk = 0;
  top->rst_n = 0;
  top->test_mode = 0;
  top->eval();
  top->clk = 1;
  top->eval();
  top->clk = 0;
  top->rst_n = 1;
  top->eval();

  auto fail = [&](long cycle, const std::string& what) {
    if (result.ok) {
      result.ok = false;
      result.message = "cycle " + std::to_string(cycle) + ": " + what;
    }
  };

  for (long cycle = 0; cycle < config.max_cycles; cycle++) {
    // reset in mid-traffic, the unit starts over from a halted state
    if (cycle == config.reset_cycle) {
      top->rst_n = 0;
      top->eval();
      top->clk = 1;
      top->eval();
      top->clk = 0;
      top->rst_n = 1;
      top->eval();
      model = std::make_unique<Model>(kLanes, kWinRows);
      fetch = Fetch();
      responder = Responder();
      adv_elapsed = kAdvSpacing;
      pixel_busy = false;
    }

    Inputs in;
    in.valid = fetch.valid;
    in.pc = fetch.pc;
    auto it = config.program.find(fetch.pc);
    in.bundle = it == config.program.end() ? Bundle() : it->second;
    in.range_fault = fetch.valid && fetch.pc >= config.range_from;
    in.host_run = false;
    for (long run_at : config.run_cycles) in.host_run |= cycle == run_at;
    in.host_halt = config.host_halt(cycle);
    in.start_pc = config.reset_cycle >= 0 && cycle >= config.reset_cycle ? config.restart_pc : config.start_pc;
    in.mod_base = config.mod_base;
    in.mod_size = config.mod_size;
    in.pop_ready = config.pop_ready(cycle);
    in.pop_data = vector_of(0x9000 + uint32_t(pop_count));
    in.push_ready = config.push_ready(cycle);
    in.wfl_ready = config.wfl_ready(cycle);
    in.wff_ready = config.wff_ready(cycle);
    in.adv_ready = adv_elapsed >= kAdvSpacing && !config.adv_force_low(cycle);
    in.pixel_busy = pixel_busy;
    in.pop_frame_start = config.pop_frame_start(cycle);
    if (!top->scalar_dmem_req_valid) responder.waiting = false;
    else if (!responder.waiting) {
      responder.waiting = true;
      responder.waited = 0;
    }
    in.req_ready = responder.waiting && responder.waited >= config.accept_delay;
    in.rsp_valid = responder.response_cycle == cycle;
    in.rsp_data = responder.response;
    in.csr_read = csr_read;
    in.vector_read = vector_read;
    in.loop_fault = loop_fault;

    // drive the unit
    top->fetch_scalar_valid_e = in.valid;
    top->fetch_scalar_pc_e = in.pc & kPcMask;
    top->fetch_scalar_bundle_e[0] = in.bundle.pixel;
    top->fetch_scalar_bundle_e[1] = uint32_t(in.bundle.vector);
    top->fetch_scalar_bundle_e[2] = uint32_t(in.bundle.vector >> 32) | uint32_t((in.bundle.scalar & 0xffff) << 16);
    top->fetch_scalar_bundle_e[3] = uint32_t(in.bundle.scalar >> 16);
    top->fetch_scalar_range_fault_e = in.range_fault;
    top->host_scalar_run = in.host_run;
    top->host_scalar_halt = in.host_halt;
    top->host_scalar_start_pc = in.start_pc;
    top->host_scalar_mod_base = in.mod_base;
    top->host_scalar_mod_size = in.mod_size;
    top->stream_in_scalar_pop_ready = in.pop_ready;
    set_vector(top->stream_in_scalar_pop_data, in.pop_data, kVectorWords);
    top->stream_out_scalar_push_ready = in.push_ready;
    top->stream_in_scalar_wfl_ready = in.wfl_ready;
    top->stream_in_scalar_wff_ready = in.wff_ready;
    top->window_scalar_adv_ready = in.adv_ready;
    top->pixel_scalar_busy = in.pixel_busy;
    top->stream_in_scalar_pop_frame_start = in.pop_frame_start;
    top->dmem_scalar_req_ready = in.req_ready;
    top->dmem_scalar_rsp_valid = in.rsp_valid;
    set_vector(top->dmem_scalar_rsp, in.rsp_data, 16);
    top->fetch_scalar_loop_fault_e = 0;
    top->fetch_scalar_loop_cause_e = 0;
    top->eval();

    // combinational answers
    top->host_scalar_csr_rdata = csr_read(top->scalar_host_csr_raddr);
    set_vector(top->vector_lsu_rdata_e, vector_read(top->scalar_vector_lsu_raddr_e), kVectorWords);
    top->eval();
    if (top->scalar_fetch_loop_push_e) {
      const int cause = loop_fault(in.pc);
      top->fetch_scalar_loop_fault_e = cause != 0;
      top->fetch_scalar_loop_cause_e = cause;
      top->eval();
    }

    Outputs expect = model->step(in);
    if (!model->problem.empty()) fail(cycle, "model: " + model->problem);
    result.trace.push_back(expect);

    // compare
    auto check = [&](const char* name, uint64_t got, uint64_t want) {
      if (got != want) {
        char text[160];
        snprintf(text, sizeof text, "%s is 0x%llx, expected 0x%llx (pc %d)", name, (unsigned long long)got,
                 (unsigned long long)want, in.pc);
        fail(cycle, text);
      }
    };
    check("trace_issue", top->scalar_trace_issue, expect.issue);
    if (expect.issue) check("trace_pc", top->scalar_trace_pc, expect.pc & kPcMask);
    check("trace_stall", top->scalar_trace_stall, expect.stall);
    check("core_stall", top->scalar_core_stall, expect.core_stall);
    check("fetch_stall", top->scalar_fetch_stall, expect.core_stall);
    check("srf_write_a", top->scalar_trace_srf_write_a, expect.write_a);
    if (expect.write_a) {
      check("srf_index_a", top->scalar_trace_srf_index_a, expect.index_a);
      if (expect.known_a) check("srf_data_a", top->scalar_trace_srf_data_a, expect.data_a);
    }
    check("srf_write_b", top->scalar_trace_srf_write_b, expect.write_b);
    if (expect.write_b) {
      check("srf_index_b", top->scalar_trace_srf_index_b, expect.index_b);
      check("srf_data_b", top->scalar_trace_srf_data_b, expect.data_b);
    }
    check("vrf_write_l", top->scalar_vector_lsu_write, expect.write_l);
    check("trace_vrf_write_l", top->scalar_trace_vrf_write_l, expect.write_l);
    if (expect.write_l) {
      check("vrf_index_l", top->scalar_vector_lsu_waddr, expect.index_l);
      if (get_vector(top->scalar_vector_lsu_wdata, kVectorWords) != expect.data_l) fail(cycle, "port l data");
    }
    check("trace_error", top->scalar_trace_error, expect.error);
    if (expect.error) check("trace_cause", top->scalar_trace_cause, expect.cause);
    check("vector_issue", top->scalar_vector_issue_e, expect.vector_issue);
    if (expect.vector_issue) check("vector_instr", top->scalar_vector_instr_e, expect.vector_instr);
    check("pixel_issue", top->scalar_pixel_issue_e, expect.pixel_issue);
    if (expect.pixel_issue) check("pixel_instr", top->scalar_pixel_instr_e, expect.pixel_instr);
    check("pop_frame_start", top->scalar_pixel_pop_frame_start_e, expect.pop_frame_start);
    check("pop", top->scalar_stream_in_pop_e, expect.pop);
    check("push", top->scalar_stream_out_push_e, expect.push);
    if (expect.push) check("push_flags", top->scalar_stream_out_flags_e, expect.push_flags);
    check("adv", top->scalar_window_adv_e, expect.adv);
    if (expect.adv) check("adv_mode", top->scalar_window_adv_mode_e, expect.adv_mode);
    check("csr_write", top->scalar_host_csr_write, expect.csr_write);
    if (expect.csr_write) {
      check("csr_waddr", top->scalar_host_csr_waddr, expect.csr_waddr);
      if (expect.csr_wdata_known) check("csr_wdata", top->scalar_host_csr_wdata, expect.csr_wdata);
    }
    check("req_valid", top->scalar_dmem_req_valid, expect.req_valid);
    if (expect.req_valid) {
      const uint32_t top_word = top->scalar_dmem_req[16];
      check("req_op", (top_word >> 19) & 3, expect.req_op);
      check("req_size", (top_word >> 17) & 3, expect.req_size);
      check("req_addr", top_word & 0x1ffff, expect.req_addr);
      if (expect.req_op == kMemWrite && expect.req_size == 2) {
        if (get_vector(top->scalar_dmem_req, kVectorWords) != expect.req_wdata) fail(cycle, "request vector data");
      } else if ((expect.req_op == kMemWrite || expect.req_op == kMemFaa) && expect.csr_wdata_known) {
        check("req_wdata", top->scalar_dmem_req[0], expect.req_wdata[0]);
      }
    }
    check("redirect", top->scalar_fetch_redirect_e, expect.redirect);
    if (expect.redirect) check("target", top->scalar_fetch_target_e, expect.target);
    check("loop_push", top->scalar_fetch_loop_push_e, expect.loop_push);
    if (expect.loop_push) {
      check("loop_end", top->scalar_fetch_loop_end_e, expect.loop_end);
      check("loop_count", top->scalar_fetch_loop_count_e, expect.loop_count);
    }
    check("fetch_start", top->scalar_fetch_start, expect.fetch_start);
    if (expect.fetch_start) check("fetch_start_pc", top->scalar_fetch_start_pc, expect.fetch_start_pc);
    check("fetch_stop", top->scalar_fetch_stop, expect.fetch_stop);
    check("halted", top->scalar_host_halted, expect.halted);
    check("running", top->scalar_host_running, expect.running);
    check("halt_event", top->scalar_host_halt_event, expect.halt_event);
    check("host_pc", top->scalar_host_pc, expect.host_pc & kPcMask);
    check("host_error", top->scalar_host_error, expect.host_error);
    if (expect.host_error) {
      check("host_cause", top->scalar_host_cause, expect.host_cause);
      check("host_error_pc", top->scalar_host_error_pc, expect.host_error_pc & kPcMask);
    }
    check("waiting", top->scalar_host_waiting, expect.waiting);
    check("wff_wait", top->scalar_stream_in_wff_wait, expect.wff_wait);
    check("line_start", top->scalar_host_line_start, expect.line_start);
    check("line_stop", top->scalar_host_line_stop, expect.line_stop);

    // environment reacts to what the unit drove
    const bool stall = top->scalar_core_stall;
    const bool stop = top->scalar_fetch_stop;
    const bool start = top->scalar_fetch_start;
    const bool redirect = top->scalar_fetch_redirect_e;
    const int target = top->scalar_fetch_target_e;
    if (top->scalar_stream_in_pop_e) pop_count++;
    if (top->scalar_host_csr_write) csr[top->scalar_host_csr_waddr] = top->scalar_host_csr_wdata;
    if (top->scalar_window_adv_e) adv_elapsed = 0;
    else if (!stall && adv_elapsed < kAdvSpacing) adv_elapsed++;

    // pixel slot stand-in, busy in the cycles after a gamma until the next unstalled cycle
    if (!expect.core_stall) pixel_busy = expect.pixel_issue && pixel_op(expect.pixel_instr) == GAMMA;

    // data memory responder
    if (responder.waiting) {
      if (in.req_ready) {
        responder.waiting = false;
        const uint32_t top_word = top->scalar_dmem_req[16];
        const int op = (top_word >> 19) & 3;
        const int size = (top_word >> 17) & 3;
        const uint32_t address = top_word & 0x1ffff;
        Vector data{};
        if (size == 2) {
          for (int i = 0; i < kVectorWords; i++) {
            data[i] = memory.read(address + 4 * i);
            if (op == kMemWrite) memory.write(address + 4 * i, top->scalar_dmem_req[i]);
          }
        } else {
          data[0] = memory.read(address);
          if (op == kMemWrite) memory.write(address, top->scalar_dmem_req[0]);
          if (op == kMemTas) memory.write(address, 1);
          if (op == kMemFaa) memory.write(address, data[0] + top->scalar_dmem_req[0]);
        }
        responder.response = data;
        responder.response_cycle = config.response_delay >= kNever ? -1 : cycle + config.response_delay;
      } else {
        responder.waited++;
      }
    }

    // fetch stand-in
    if (start) {
      fetch.active = true;
      fetch.valid = false;
      fetch.next_pc = top->scalar_fetch_start_pc;
      fetch.redirect_pending = false;
    } else if (stop) {
      fetch.active = false;
      fetch.valid = false;
    }
    if (fetch.active && !start && !stop && !stall) {
      if (redirect) {
        fetch.redirect_pending = true;
        fetch.redirect_count = 2;
        fetch.redirect_target = target;
      }
      fetch.valid = true;
      fetch.pc = fetch.next_pc;
      if (fetch.redirect_pending && --fetch.redirect_count == 0) {
        fetch.next_pc = fetch.redirect_target;
        fetch.redirect_pending = false;
      } else {
        fetch.next_pc = fetch.pc + 1;
      }
    }

    // the failing cycle is still clocked so that the bound checker sees it
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
    if (!result.ok) break;

    if (expect.halt_event && result.halted_cycle < 0) result.halted_cycle = cycle;
    if (cycle > config.run_cycles.back() + 2 && model->halted() && expect.halted && top->scalar_host_halted) break;
  }
  if (result.ok && !model->halted()) fail(config.max_cycles, "run did not halt");
  result.srf = model->srf;
  result.srf_known = model->srf_known;
  top->final();
  fbd::write_coverage(context.get());
  return result;
}

// bookkeeping
int g_passed = 0;
int g_failed = 0;

void report(const std::string& name, bool ok, const std::string& message = "") {
  if (ok) {
    g_passed++;
  } else {
    g_failed++;
    printf("FAIL %s: %s\n", name.c_str(), message.c_str());
  }
}

void expect_true(const std::string& name, bool condition, const std::string& message) {
  report(name, condition, message);
}

// the program is loaded from pc 0 with a halt at the end
Config program(const std::vector<Bundle>& bundles) {
  Config config;
  for (size_t i = 0; i < bundles.size(); i++) config.program[int(i)] = bundles[i];
  config.program[int(bundles.size())] = bundle(sc(HALT));
  return config;
}

long issue_cycle(const Result& result, int pc, int occurrence = 0) {
  for (size_t i = 0; i < result.trace.size(); i++) {
    if (result.trace[i].issue && result.trace[i].pc == pc && occurrence-- == 0) return long(i);
  }
  return -1;
}

int first_error(const Result& result, int* pc = nullptr) {
  for (const auto& out : result.trace) {
    if (out.host_error) {
      if (pc) *pc = out.host_error_pc;
      return out.host_cause;
    }
  }
  return 0;
}

void test_alu() {
  const uint32_t values[] = {0, 1, 5, 0x7fffffff, 0x80000000, 0xfffffff3, 0x1234abcd, 31, 33};
  std::vector<Bundle> bundles;
  for (int i = 0; i < 9; i++) {
    bundles.push_back(bundle(sc(LUI, i, 0, 0, 0, 0, values[i] >> 16)));
    bundles.push_back(bundle(sc(ORI, i, i, 0, 0, 0, values[i] & 0xffff)));
  }
  int rd = 9;
  for (int op : {ADD, SUB, AND_, OR_, XOR_, SLL, SRL, SRA, SLT, SLTU, MIN_, MAX_}) {
    for (int pair = 0; pair < 4; pair++) {
      bundles.push_back(bundle(sc(op, rd, (pair * 3 + op) % 9, (pair * 5 + 2 * op) % 9)));
      rd = rd == 15 ? 9 : rd + 1;
    }
  }
  for (int op : {ADDI, ANDI, ORI, XORI, SLLI, SRLI, SRAI, SLTI}) {
    for (uint32_t imm : {0x0000u, 0x7fffu, 0x8001u, 0x0021u}) {
      bundles.push_back(bundle(sc(op, rd, (op + imm) % 9, 0, 0, 0, imm)));
      rd = rd == 15 ? 9 : rd + 1;
    }
  }
  bundles.push_back(bundle(li(10, 0x8000)));
  bundles.push_back(bundle(sc(LUI, 11, 0, 0, 0, 0, 0xbeef)));
  bundles.push_back(bundle(sc(ADD, 12, 10, 11)));
  Result r = run(program(bundles));
  report("alu_lockstep", r.ok, r.message);
  // direct spot checks of the last three results
  expect_true("alu_li_sext", r.srf[10] == 0xffff8000u, "li did not sign-extend");
  expect_true("alu_lui", r.srf[11] == 0xbeef0000u, "lui");
  expect_true("alu_back_to_back", r.srf[12] == 0xbeee8000u, "add read stale registers");
  expect_true("alu_clean_halt", first_error(r) == 0, "unexpected error");
}

void test_branches() {
  Config config = program({});
  config.program.clear();
  config.program[0] = bundle(li(1, 3));
  config.program[1] = bundle(li(2, 3));
  config.program[2] = bundle(sc(BEQ, 0, 1, 2, 0, 10));
  config.program[3] = bundle(sc(ADDI, 3, 1, 0, 0, 0, 1));
  config.program[4] = bundle(sc(ADDI, 4, 1, 0, 0, 0, 2));
  config.program[5] = bundle(li(5, 99));
  config.program[10] = bundle(sc(BNE, 0, 1, 2, 0, 20));
  config.program[11] = bundle(sc(BLT, 0, 3, 4, 0, 30));
  config.program[12] = bundle(li(6, 7));
  config.program[13] = bundle(li(7, 8));
  config.program[14] = bundle(li(8, 9));
  config.program[30] = bundle(sc(LOOP, 0, 0, 0, 0, 40, 0));
  config.program[31] = bundle(sc(NOP));
  config.program[32] = bundle(sc(NOP));
  config.program[41] = bundle(sc(J, 0, 0, 0, 0, 50));
  config.program[42] = bundle(sc(BGEU, 0, 4, 3, 0, 60));
  config.program[43] = bundle(sc(NOP));
  config.program[60] = bundle(sc(HALT));
  Result r = run(config);
  report("branch_lockstep", r.ok, r.message);
  expect_true("branch_delay_slots", r.srf_known[3] && r.srf_known[4] && !r.srf_known[5],
              "delay slots not executed or target not taken");
  expect_true("branch_loop_zero", issue_cycle(r, 41) > 0 && issue_cycle(r, 50) < 0 && issue_cycle(r, 60) > 0,
              "zero-count loop did not skip to target + 1");
}

void test_loop_push() {
  Config config = program({bundle(li(1, 5)), bundle(sc(LOOP, 0, 0, 0, 0, 6, 4)), bundle(sc(NOP)),
                           bundle(sc(NOP)), bundle(sc(LOOPR, 0, 1, 0, 0, 5)), bundle(sc(NOP))});
  Result r = run(config);
  report("loop_push_lockstep", r.ok, r.message);
  config.loop_faults[4] = kLoopOverflow;
  r = run(config);
  report("loop_overflow_lockstep", r.ok, r.message);
  int pc = -1;
  expect_true("loop_overflow_cause", first_error(r, &pc) == kLoopOverflow && pc == 4, "loop overflow not raised");
  config.loop_faults[4] = kLoopNest;
  r = run(config);
  expect_true("loop_nest_cause", r.ok && first_error(r) == kLoopNest, "loop nest not raised " + r.message);
}

uint64_t load_address(int rd, uint32_t address) {
  if (address >= 0x8000) {
    fprintf(stderr, "load_address 0x%x needs two bundles\n", address);
    std::abort();
  }
  return sc(LI, rd, 0, 0, 0, 0, address);
}

std::vector<Bundle> set_register(int rd, uint32_t value) {
  return {bundle(sc(LUI, rd, 0, 0, 0, 0, value >> 16)), bundle(sc(ORI, rd, rd, 0, 0, 0, value & 0xffff))};
}

std::vector<Bundle> join(std::vector<std::vector<Bundle>> parts) {
  std::vector<Bundle> all;
  for (auto& part : parts) all.insert(all.end(), part.begin(), part.end());
  return all;
}

long write_cycle(const Result& result, bool port_b, int index) {
  for (size_t i = 0; i < result.trace.size(); i++) {
    const Outputs& out = result.trace[i];
    if (port_b && out.write_b && out.index_b == index) return long(i);
    if (!port_b && out.write_l && out.index_l == index) return long(i);
  }
  return -1;
}

void test_load_latency() {
  Config config = program({bundle(load_address(1, 0x100)), bundle(sc(LW, 2, 1, 0, 0, 0, 0)), bundle(sc(NOP)),
                           bundle(sc(ADDI, 3, 2, 0, 0, 0, 0)), bundle(sc(NOP)), bundle(sc(NOP)),
                           bundle(sc(NOP)), bundle(sc(NOP)), bundle(sc(NOP)), bundle(sc(ADDI, 4, 2, 0, 0, 0, 0))});
  config.memory_init[0x100] = 0xcafe0001;
  Result r = run(config);
  report("load_latency_lockstep", r.ok, r.message);
  const long issued = issue_cycle(r, 1);
  expect_true("load_latency_write", write_cycle(r, true, 2) == issued + kLatencyLoad - 1,
              "lw data not written at issue + L_LD - 1");
  expect_true("load_latency_early_data_held", r.srf[4] == 0xcafe0001u, "early response not held in the port");
  expect_true("load_latency_old_value", issue_cycle(r, 3) < issued + kLatencyLoad, "addi issued late");
}

void test_back_to_back_loads() {
  std::vector<Bundle> bundles{bundle(load_address(1, 0x100)), bundle(sc(LW, 2, 1, 0, 0, 0, 0)),
                              bundle(sc(LW, 3, 2, 0, 0, 0, 4))};
  for (int i = 1; i < kLatencyLoad; i++) bundles.push_back(bundle(sc(NOP)));
  bundles.push_back(bundle(sc(ADDI, 4, 3, 0, 0, 0, 1)));
  Config config = program(bundles);
  config.memory_init[0x100] = 0x200;
  config.memory_init[0x204] = 0x1234;
  Result r = run(config);
  report("back_to_back_loads_lockstep", r.ok, r.message);
  const long first = issue_cycle(r, 1);
  const long second = issue_cycle(r, 2);
  int port_stalls = 0;
  for (long c = first + 1; c < second; c++) port_stalls += r.trace[c].stall == kStallPort;
  expect_true("back_to_back_loads_issue", second == first + kLatencyLoad, "second load did not issue at first + L_LD");
  expect_true("back_to_back_loads_stall", port_stalls == kLatencyLoad - 1, "port stall count");
  expect_true("back_to_back_loads_data", r.srf[3] == 0x1234 && r.srf[4] == 0x1235,
              "second load did not see the first load's result");
}

void test_bound() {
  for (int delay : {kLatencyLoad - 2, kLatencyLoad - 1, kNever}) {
    Config config = program({bundle(load_address(1, 0x100)), bundle(sc(LW, 2, 1, 0, 0, 0, 0)),
                             bundle(sc(NOP)), bundle(sc(NOP))});
    config.response_delay = delay;
    Result r = run(config);
    const std::string name = "bound_response_delay_" + std::to_string(delay == kNever ? -1 : delay);
    report(name + "_lockstep", r.ok, r.message);
    int pc = -1;
    const int cause = first_error(r, &pc);
    if (delay <= kLatencyLoad - 2) expect_true(name, cause == 0, "response in the last cycle is in time");
    else expect_true(name, cause == kBound && pc == 1, "late response is not a bound violation");
  }
  Config config = program({bundle(load_address(1, 0x100)), bundle(sc(SW, 0, 1, 1, 0, 0, 0)),
                           bundle(sc(NOP))});
  config.accept_delay = kNever;
  Result r = run(config);
  int pc = -1;
  expect_true("bound_not_accepted", r.ok && first_error(r, &pc) == kBound && pc == 1,
              "request never accepted " + r.message);
}

void test_vector_access() {
  Config config = program({bundle(load_address(1, 0x400)), bundle(sc(VST, 5, 1, 0, 0, 0, 0)),
                           bundle(sc(VLD, 6, 1, 0, 0, 0, 0)), bundle(sc(VLD, 7, 1, 0, 0, 0, 2 * kLanes))});
  Result r = run(config);
  report("vector_access_lockstep", r.ok, r.message);
  Vector stored = vector_of(0x100 + 5);
  bool round_trip = false;
  for (const auto& out : r.trace) {
    if (out.write_l && out.index_l == 6) round_trip = out.data_l == stored;
  }
  expect_true("vector_access_round_trip", round_trip, "vld did not return the vst data");
}

void test_address_modes() {
  Config config = program(join({{bundle(load_address(1, 0x10f8)), bundle(load_address(2, 0x1000)),
                                  bundle(load_address(3, 0x200)), bundle(sc(SW, 0, 1, 3, 2, 0, 8)),
                                  bundle(sc(SW, 0, 2, 3, 2, 0, 0xfffc)), bundle(sc(LW, 4, 3, 0, 1, 0, 4)),
                                  bundle(sc(SW, 0, 3, 3, 0, 0, 0xfffc))},
                                 set_register(6, 0x1f010),
                                 {bundle(sc(TAS, 5, 6, 0, 1, 0, 4)), bundle(sc(FAA, 7, 6, 3, 2, 0, 4)),
                                  bundle(sc(LWS, 8, 6, 0, 0, 0, 4)), bundle(sc(SWS, 0, 6, 3, 1, 0, 8))}}));
  config.mod_base = 0x1000;
  config.mod_size = 0x100;
  config.max_cycles = 800;
  Result r = run(config);
  report("address_modes_lockstep", r.ok, r.message);
  expect_true("address_modulo_down", r.srf[1] == 0x1000, "modulo wrap at the top");
  expect_true("address_modulo_up", r.srf[2] == 0x10fc, "modulo wrap at the bottom");
  expect_true("address_postinc", r.srf[3] == 0x204, "post-increment");
  expect_true("address_atomic_offset", r.srf[6] == 0x1f018, "atomics must not update ra; sws post-increments");
  expect_true("address_faa_tas", r.srf[7] == 1 && r.srf[8] == 0x205, "tas or faa result");

  config = program({bundle(load_address(1, 0)), bundle(sc(LW, 2, 1, 0, 2, 0, 0xfffc))});
  config.mod_base = 0;
  config.mod_size = 0x40;
  r = run(config);
  expect_true("address_modulo_base_zero", r.ok && r.srf[1] == 0x3c, "modulo below a region at zero " + r.message);
}

void expect_cause(const std::string& name, Config config, int cause, int pc) {
  Result r = run(config);
  int got_pc = -1;
  const int got = first_error(r, &got_pc);
  report(name, r.ok && got == cause && got_pc == pc,
         r.ok ? "cause " + std::to_string(got) + " at pc " + std::to_string(got_pc) : r.message);
}

void test_address_faults() {
  auto access = [](uint64_t setup, uint64_t instr) { return program({bundle(setup), bundle(instr)}); };
  auto access_high = [](uint32_t base, uint64_t instr) {
    return program(join({set_register(1, base), {bundle(instr)}}));
  };
  expect_cause("fault_misaligned_word", access(load_address(1, 0x102), sc(LW, 2, 1)), kMisaligned, 1);
  expect_cause("fault_misaligned_vector", access(load_address(1, 0x410), sc(VLD, 2, 1)), kMisaligned, 1);
  expect_cause("fault_range", access(sc(LUI, 1, 0, 0, 0, 0, 2), sc(SW, 0, 1, 1)), kAddrRange, 1);
  expect_cause("fault_region_plain", access_high(0x1f000, sc(LW, 2, 1)), kAddrRegion, 2);
  expect_cause("fault_region_plain_offset", access_high(0x1e000, sc(VST, 2, 1, 0, 0, 0, 0x1000)), kAddrRegion, 2);
  expect_cause("fault_region_sync_below", access_high(0x1f000, sc(SWS, 0, 1, 1, 0, 0, 0xfffc)), kAddrRegion, 2);
  expect_cause("sync_window_top", access_high(0x1fffc, sc(TAS, 2, 1)), 0, -1);
  expect_cause("fault_region_sync", access(load_address(1, 0x100), sc(LWS, 2, 1)), kAddrRegion, 1);
  expect_cause("fault_region_atomic", access(load_address(1, 0x100), sc(FAA, 2, 1)), kAddrRegion, 1);
  expect_cause("fault_misaligned_over_range", access(sc(LUI, 1, 0, 0, 0, 0, 2), sc(LW, 2, 1, 0, 0, 0, 2)),
               kMisaligned, 1);
  expect_cause("fault_range_over_region", access(sc(LUI, 1, 0, 0, 0, 0, 2), sc(LWS, 2, 1)), kAddrRange, 1);
  Config config = program({bundle(load_address(1, 0x102)), bundle(sc(LW, 2, 1, 0, 1, 0, 4))});
  Result r = run(config);
  expect_true("fault_no_update", r.ok && r.srf[1] == 0x102, "a faulting access updated ra");
}

void test_illegal() {
  const int halo = (kWinRows - 1) / 2;
  auto single = [](Bundle b) { return program({bundle(li(7, 42)), b}); };
  expect_cause("illegal_scalar_opcode", single(bundle(sc(0x1a))), kIllegal, 1);
  expect_cause("illegal_scalar_rd4", single(bundle(sc(ADD, 17, 1, 2))), kIllegal, 1);
  expect_cause("illegal_amode", single(bundle(sc(LW, 1, 7, 0, 3))), kIllegal, 1);
  expect_cause("illegal_adv_mode", single(bundle(sc(ADV, 1, 0, 0, 0, 0, 3))), kIllegal, 1);
  expect_cause("illegal_vector_opcode", single(bundle(0, vc(0x15))), kIllegal, 1);
  expect_cause("illegal_dotr_terms5", single(bundle(0, vc(DOTR, 1, 2, 3, 4, dot_fields(0, 1, 0, 0, 1, 1, 0, 0)))),
               kIllegal, 1);
  expect_cause("illegal_dot_base", single(bundle(0, vc(DOTR, 1, 2, 3, 4, dot_fields(0, 0, 3, 0, 1, 1, 0, 0)))),
               kIllegal, 1);
  expect_cause("illegal_slide", single(bundle(0, vc(VSLIDE, 1, 2, 3, 0, kLanes + 1))), kIllegal, 1);
  expect_cause("illegal_doth_row", single(bundle(0, vc(DOTH, 1, 0, 0, 0, dot_fields(0, 0, 0, 0, 0, 1, kWinRows, 0)))),
               kIllegal, 1);
  expect_cause("illegal_doth_column",
               single(bundle(0, vc(DOTH, 1, 0, 0, 0, dot_fields(0, 0, 0, 0, 0, 1, 0, halo)))), kIllegal, 1);
  expect_cause("illegal_dotv_row", single(bundle(0, vc(DOTV, 1, 0, 0, 0, dot_fields(0, 0, 0, 0, 0, 1, halo, 0)))),
               kIllegal, 1);
  expect_cause("illegal_pixel_opcode_08", single(bundle(0, 0, 0x08u << 27)), kIllegal, 1);
  expect_cause("illegal_pixel_opcode_1f", single(bundle(0, 0, 0x1fu << 27)), kIllegal, 1);
  expect_cause("legal_edges",
               program({bundle(0, vc(VSLIDE, 1, 2, 3, 0, kLanes)),
                        bundle(0, vc(DOTH, 1, 0, 0, 0, dot_fields(0, 0, 0, 0, 0, 1, kWinRows - 1, halo - 1))),
                        bundle(0, vc(DOTV, 1, 0, 0, 0, dot_fields(0, 0, 0, 0, 1, 0, (halo - 1) & 15, (16 - halo) & 15)))}),
               0, -1);
  Result r = run(program({bundle(li(7, 1)), bundle(li(7, 42), vc(0x15))}));
  expect_true("illegal_other_slot_completes", r.ok && r.srf[7] == 42, "scalar slot of a faulting bundle");
}

// every scalar-destination opcode with rd[4] set, where rd[3:0] names r1
void test_destination_rd4() {
  const std::pair<int, const char*> opcodes[] = {
      {ADD, "add"},   {SUB, "sub"},     {AND_, "and"},  {OR_, "or"},     {XOR_, "xor"},   {SLL, "sll"},
      {SRL, "srl"},   {SRA, "sra"},     {SLT, "slt"},   {SLTU, "sltu"},  {MIN_, "min"},   {MAX_, "max"},
      {ADDI, "addi"}, {ANDI, "andi"},   {ORI, "ori"},   {XORI, "xori"},  {SLLI, "slli"},  {SRLI, "srli"},
      {SRAI, "srai"}, {SLTI, "slti"},   {LI, "li"},     {LUI, "lui"},    {CSRR, "csrr"},  {LW, "lw"},
      {LWS, "lws"},   {TAS, "tas"},     {FAA, "faa"}};
  for (const auto& [op, name] : opcodes) {
    Config config = program({bundle(li(1, 0x1111)), bundle(li(7, 0x40)), bundle(sc(op, 17, 7, 7, 0, 0, 3))});
    expect_cause(std::string("illegal_rd4_") + name, config, kIllegal, 2);
    Result r = run(config);
    expect_true(std::string("illegal_rd4_") + name + "_no_write", r.ok && r.srf[1] == 0x1111,
                "r1 written by a faulting bundle " + r.message);
  }
}

void test_priority() {
  Config config = program({bundle(load_address(1, 0x102)), bundle(sc(LW, 2, 1), vc(0x16))});
  expect_cause("priority_illegal_over_address", config, kIllegal, 1);
  config = program({bundle(sc(NOP), vc(DOTR, 4, 1, 2, 3, dot_fields(0, 0, 0, 0, 0, 1, 0, 0))), bundle(sc(NOP)),
                    bundle(sc(NOP)), bundle(sc(ADV, 1), vc(VADD, 5, 1, 2))});
  config.adv_force_low = [](long) { return true; };
  expect_cause("priority_adv_over_conflict", config, kAdvInterval, 3);
  config = program({bundle(sc(NOP)), bundle(sc(NOP)), bundle(sc(NOP)), bundle(sc(0x3f), vc(0x1f), 0xffffffffu)});
  config.range_from = 3;
  expect_cause("fetch_range_masks_bundle", config, kFetchRange, 3);
  config = program({bundle(sc(ADV, 1)), bundle(sc(ADV, 1))});
  expect_cause("adv_interval", config, kAdvInterval, 1);
}

void test_write_conflicts() {
  const uint32_t dot_wb = dot_fields(0, 0, 0, 0, 0, 1, 0, 0);
  auto dot_then = [&](int gap, Bundle later) {
    std::vector<Bundle> bundles{bundle(sc(NOP), vc(DOTR, 4, 1, 2, 3, dot_wb))};
    for (int i = 1; i < gap; i++) bundles.push_back(bundle(sc(NOP)));
    bundles.push_back(later);
    return program(bundles);
  };
  expect_cause("conflict_dot_valu_t3", dot_then(3, bundle(li(9, 5), vc(VADD, 5, 1, 2))), kWriteConflict, 3);
  expect_cause("conflict_dot_valu_t2", dot_then(2, bundle(sc(NOP), vc(VADD, 5, 1, 2))), 0, -1);
  expect_cause("conflict_dot_valu_t4", dot_then(4, bundle(sc(NOP), vc(VADD, 4, 1, 2))), 0, -1);
  expect_cause("conflict_dot_pop_same_register", dot_then(4, bundle(sc(POP, 4))), kWriteConflict, 4);
  expect_cause("conflict_dot_pop_other_register", dot_then(4, bundle(sc(POP, 6))), 0, -1);
  Result r = run(dot_then(3, bundle(li(9, 5), vc(VADD, 5, 1, 2))));
  expect_true("conflict_scalar_completes", r.ok && r.srf[9] == 5, "scalar slot of the faulting bundle");

  auto load_then = [&](uint64_t load, int gap, Bundle later) {
    std::vector<Bundle> bundles{bundle(load_address(1, 0x400)), bundle(load)};
    for (int i = 1; i < gap; i++) bundles.push_back(bundle(sc(NOP)));
    bundles.push_back(later);
    return program(bundles);
  };
  const int end = kLatencyLoad - 1;
  expect_cause("conflict_pop_at_vld_end", load_then(sc(VLD, 6, 1), end, bundle(sc(POP, 7))), kWriteConflict, 1 + end);
  expect_cause("conflict_pop_before_vld_end", load_then(sc(VLD, 6, 1), end - 1, bundle(sc(POP, 7))), 0, -1);
  expect_cause("conflict_valu_at_vld_end_same",
               load_then(sc(VLD, 6, 1), end - 1, bundle(sc(NOP), vc(VADD, 6, 1, 2))), kWriteConflict, end);
  expect_cause("conflict_valu_at_vld_end_other",
               load_then(sc(VLD, 6, 1), end - 1, bundle(sc(NOP), vc(VADD, 8, 1, 2))), 0, -1);
  expect_cause("conflict_dot_at_vld_end_same",
               load_then(sc(VLD, 6, 1), end - 4, bundle(sc(NOP), vc(DOTR, 6, 1, 2, 3, dot_wb))), kWriteConflict,
               end - 3);
  expect_cause("conflict_alu_at_lw_end_same", load_then(sc(LW, 5, 1), end, bundle(sc(ADDI, 5, 1))),
               kWriteConflict, 1 + end);
  expect_cause("conflict_alu_at_lw_end_other", load_then(sc(LW, 5, 1), end, bundle(sc(ADDI, 6, 1))), 0, -1);
  expect_cause("conflict_postinc_same_register", load_then(sc(LW, 1, 1, 0, 1, 0, 4), 1, bundle(sc(NOP))), 0, -1);
}

long pixel_issues(const Result& result) {
  long count = 0;
  for (const auto& out : result.trace) count += out.pixel_issue;
  return count;
}

void test_pixel() {
  // every opcode is legal with its reserved and unused fields set, spaced so no two results meet
  std::vector<Bundle> bundles{bundle(sc(NOP), 0, px(GAMMA, 1, 2, 3, 0xfff))};
  for (int i = 0; i < 5; i++) bundles.push_back(bundle(sc(NOP)));
  for (int op : {DOWN, UP, PACKLO, PACKHI, UNPACKY, UNPACKC}) {
    bundles.push_back(bundle(sc(NOP), 0, px(op, op + 8, 2, 3, 0xfff)));
    bundles.push_back(bundle(sc(NOP)));
    bundles.push_back(bundle(sc(NOP)));
  }
  Result r = run(program(bundles));
  report("pixel_opcodes_lockstep", r.ok, r.message);
  expect_true("pixel_opcodes_legal", r.ok && first_error(r) == 0 && pixel_issues(r) == 7,
              "a pixel opcode was refused or not issued");

  // a gamma keeps the slot for the next bundle, stalled or not
  auto busy_case = [](Bundle second) {
    return program({bundle(li(7, 1)), bundle(sc(NOP), 0, px(GAMMA, 1, 2)), second, bundle(sc(NOP))});
  };
  expect_cause("pixel_busy_pack", busy_case(bundle(sc(NOP), 0, px(PACKLO, 4, 2, 3))), kIllegal, 2);
  expect_cause("pixel_busy_gamma", busy_case(bundle(sc(NOP), 0, px(GAMMA, 4, 2))), kIllegal, 2);
  expect_cause("pixel_busy_nop_slot", busy_case(bundle(sc(NOP))), 0, -1);
  Config config = busy_case(bundle(sc(POP, 5), 0, px(UP, 4, 2)));
  config.pop_ready = [](long cycle) { return cycle >= 12; };
  expect_cause("pixel_busy_across_stall", config, kIllegal, 2);
  r = run(config);
  expect_true("pixel_busy_other_slot_completes", r.ok && write_cycle(r, false, 5) >= 0, "pop of the faulting bundle");
  expect_cause("pixel_busy_after_gap",
               program({bundle(sc(NOP), 0, px(GAMMA, 1, 2)), bundle(sc(NOP)), bundle(sc(NOP), 0, px(PACKLO, 4, 2, 3))}),
               0, -1);

  // port p against itself, results due in one cycle
  auto after = [](uint32_t first, int gap, Bundle later) {
    std::vector<Bundle> bundles{bundle(sc(NOP), 0, first)};
    for (int i = 1; i < gap; i++) bundles.push_back(bundle(sc(NOP)));
    bundles.push_back(later);
    bundles.push_back(bundle(sc(NOP)));
    return program(bundles);
  };
  expect_cause("pixel_port_gamma_pack", after(px(GAMMA, 1), 4, bundle(sc(NOP), 0, px(PACKLO, 9))), kWriteConflict, 4);
  expect_cause("pixel_port_gamma_down", after(px(GAMMA, 1), 3, bundle(sc(NOP), 0, px(DOWN, 9))), kWriteConflict, 3);
  expect_cause("pixel_port_gamma_up_apart", after(px(GAMMA, 1), 2, bundle(sc(NOP), 0, px(UP, 9))), 0, -1);
  expect_cause("pixel_port_down_pack", after(px(DOWN, 1), 1, bundle(sc(NOP), 0, px(PACKHI, 9))), kWriteConflict, 1);
  expect_cause("pixel_port_pack_pack", after(px(PACKLO, 1), 1, bundle(sc(NOP), 0, px(PACKHI, 1))), 0, -1);
  config = program({bundle(sc(NOP), 0, px(GAMMA, 1)), bundle(sc(POP, 5)), bundle(sc(NOP)), bundle(sc(NOP)),
                    bundle(sc(NOP), 0, px(UNPACKY, 9)), bundle(sc(NOP))});
  config.pop_ready = [](long cycle) { return cycle >= 12; };
  expect_cause("pixel_port_counts_issue_cycles", config, kWriteConflict, 4);

  // port p against port v, the later instruction faults
  const uint32_t dot_wb = dot_fields(0, 0, 0, 0, 0, 1, 0, 0);
  expect_cause("pixel_gamma_then_dot_same", after(px(GAMMA, 9), 1, bundle(sc(NOP), vc(DOTR, 9, 1, 2, 3, dot_wb))),
               kWriteConflict, 1);
  expect_cause("pixel_gamma_then_dot_other", after(px(GAMMA, 9), 1, bundle(sc(NOP), vc(DOTR, 8, 1, 2, 3, dot_wb))),
               0, -1);
  expect_cause("pixel_down_then_valu_same", after(px(DOWN, 9), 1, bundle(sc(NOP), vc(VADD, 9, 1, 2))),
               kWriteConflict, 1);
  auto dot_then = [&](int gap, uint32_t later) {
    std::vector<Bundle> bundles{bundle(sc(NOP), vc(DOTR, 9, 1, 2, 3, dot_wb))};
    for (int i = 1; i < gap; i++) bundles.push_back(bundle(sc(NOP)));
    bundles.push_back(bundle(sc(NOP), 0, later));
    bundles.push_back(bundle(sc(NOP)));
    return program(bundles);
  };
  expect_cause("pixel_dot_then_down_same", dot_then(2, px(DOWN, 9)), kWriteConflict, 2);
  expect_cause("pixel_dot_then_pack_same", dot_then(3, px(PACKLO, 9)), kWriteConflict, 3);
  expect_cause("pixel_dot_then_pack_other", dot_then(3, px(PACKLO, 10)), 0, -1);
  r = run(dot_then(3, px(PACKLO, 9)));
  expect_true("pixel_conflict_drops_pixel", r.ok && pixel_issues(r) == 0, "faulting pixel instruction issued");

  // one bundle: the vector slot's write is kept over the pixel slot's
  config = program({bundle(li(7, 1)), bundle(li(7, 42), vc(VADD, 9, 1, 2), px(PACKLO, 9)), bundle(sc(NOP))});
  expect_cause("pixel_bundle_vector_kept", config, kWriteConflict, 1);
  r = run(config);
  bool vector_issued = false;
  for (const auto& out : r.trace) vector_issued |= out.vector_issue;
  expect_true("pixel_bundle_vector_writes", r.ok && vector_issued && pixel_issues(r) == 0 && r.srf[7] == 42,
              "vector or scalar slot of the bundle dropped, or pixel issued");
  expect_cause("pixel_bundle_other_register",
               program({bundle(sc(NOP), vc(VADD, 9, 1, 2), px(PACKLO, 10)), bundle(sc(NOP))}), 0, -1);
  expect_cause("pixel_bundle_dot_and_pack", program({bundle(sc(NOP), vc(DOTR, 9, 1, 2, 3, dot_wb), px(PACKLO, 9)),
                                                    bundle(sc(NOP))}),
               0, -1);
  config = program({bundle(sc(NOP), vc(VSLIDE, 9, 1, 2, 0, kLanes + 1), px(PACKLO, 9)), bundle(sc(NOP))});
  expect_cause("pixel_bundle_illegal_vector", config, kIllegal, 0);
  r = run(config);
  expect_true("pixel_bundle_illegal_vector_pixel_issues", r.ok && pixel_issues(r) == 1,
              "pixel slot dropped with a faulting vector slot");

  // port p against port l
  expect_cause("pixel_pack_then_pop_same", after(px(PACKLO, 9), 1, bundle(sc(POP, 9))), kWriteConflict, 1);
  expect_cause("pixel_pack_then_pop_other", after(px(PACKLO, 9), 1, bundle(sc(POP, 8))), 0, -1);
  expect_cause("pixel_gamma_then_pop_same", after(px(GAMMA, 9), 5, bundle(sc(POP, 9))), kWriteConflict, 5);
  auto load_then = [&](int gap, uint32_t later) {
    std::vector<Bundle> bundles{bundle(load_address(1, 0x400)), bundle(sc(VLD, 6, 1))};
    for (int i = 1; i < gap; i++) bundles.push_back(bundle(sc(NOP)));
    bundles.push_back(bundle(sc(NOP), 0, later));
    return program(bundles);
  };
  const int end = kLatencyLoad - 1;
  expect_cause("pixel_gamma_at_vld_end_same", load_then(end - 5, px(GAMMA, 6)), kWriteConflict, 1 + end - 5);
  expect_cause("pixel_gamma_at_vld_end_other", load_then(end - 5, px(GAMMA, 7)), 0, -1);
  expect_cause("pixel_down_at_vld_end_same", load_then(end - 2, px(DOWN, 6)), kWriteConflict, 1 + end - 2);
  expect_cause("pixel_pack_at_vld_end_same", load_then(end - 1, px(UNPACKC, 6)), kWriteConflict, 1 + end - 1);
  expect_cause("pixel_pack_before_vld_end", load_then(end - 2, px(UNPACKC, 6)), 0, -1);

  // the frame-start mark follows an issuing pop only
  config = program({bundle(sc(POP, 1)), bundle(sc(POP, 2)), bundle(sc(NOP))});
  config.pop_ready = [](long cycle) { return cycle != 6; };
  config.pop_frame_start = [](long) { return true; };
  r = run(config);
  long marks = 0;
  for (const auto& out : r.trace) marks += out.pop_frame_start;
  report("pixel_frame_start_lockstep", r.ok, r.message);
  expect_true("pixel_frame_start_marks", r.ok && marks == 2, "frame-start mark count");
}

void test_streams() {
  // pops, pushes and advances inside the port interval do not stall
  Config config = program({bundle(load_address(1, 0x400)), bundle(sc(LW, 2, 1)), bundle(sc(POP, 3)),
                           bundle(sc(PUSH, 4, 0, 0, 0, 0, 3)), bundle(sc(ADV, 5, 0, 0, 0, 0, 1)), bundle(sc(NOP))});
  Result r = run(config);
  report("streams_in_port_interval_lockstep", r.ok, r.message);
  expect_true("streams_in_port_interval", issue_cycle(r, 5) == issue_cycle(r, 1) + 4, "stalled inside the interval");

  // a stream stall freezes the port counter
  config = program({bundle(load_address(1, 0x400)), bundle(sc(LW, 2, 1)), bundle(sc(POP, 3)), bundle(sc(LW, 4, 1))});
  config.pop_ready = [](long cycle) { return cycle >= 12; };
  r = run(config);
  report("stream_stall_freezes_port_lockstep", r.ok, r.message);
  const long pop_issue = issue_cycle(r, 2);
  expect_true("stream_stall_freezes_port",
              write_cycle(r, true, 2) == issue_cycle(r, 1) + kLatencyLoad - 1 + (pop_issue - issue_cycle(r, 1) - 1),
              "load latency counted stream-stall cycles");

  // push back-pressure, wait for line and frame
  config = program({bundle(sc(PUSH, 1)), bundle(sc(WFF)), bundle(sc(WFL)), bundle(sc(POP, 2)), bundle(sc(WFL)),
                    bundle(sc(NOP))});
  config.push_ready = [](long cycle) { return cycle % 5 == 4; };
  config.wff_ready = [](long cycle) { return cycle >= 20; };
  config.wfl_ready = [](long cycle) { return cycle >= 26 && cycle != 30 && cycle != 31; };
  config.pop_ready = [](long cycle) { return cycle % 3 == 0; };
  r = run(config);
  report("stream_waits_lockstep", r.ok, r.message);
  int starts = 0, stops = 0;
  for (const auto& out : r.trace) {
    starts += out.line_start;
    stops += out.line_stop;
  }
  expect_true("stream_line_marks", starts == 2 && stops == 2, "line start and stop count");
}

void test_host() {
  // host halt abandons a stalled bundle
  Config config = program({bundle(li(1, 1)), bundle(sc(POP, 3)), bundle(li(2, 2))});
  config.pop_ready = [](long) { return false; };
  config.host_halt = [](long cycle) { return cycle == 20; };
  Result r = run(config);
  report("host_halt_lockstep", r.ok, r.message);
  expect_true("host_halt_abandons", issue_cycle(r, 1) < 0 && r.halted_cycle > 20 && first_error(r) == 0,
              "stalled bundle issued or halt missing");

  // control registers
  config = program({bundle(li(1, 0x5a5a)), bundle(sc(CSRW, 0, 1, 0, 0, 0, 0x38 / 4)),
                    bundle(sc(CSRR, 2, 0, 0, 0, 0, 0x38 / 4)), bundle(sc(CSRR, 3, 0, 0, 0, 0, 0x100 + 1))});
  r = run(config);
  report("csr_lockstep", r.ok, r.message);
  expect_true("csr_round_trip", r.srf[2] == 0x5a5a && r.csr[0x38] == 0x5a5a, "csrw then csrr");
  expect_true("csr_offset", r.srf[3] == hash32(0x404 + 0x5000), "csrr offset is imm * 4");

  // a second run clears the recorded error, and the start pc is honoured
  config = program({bundle(sc(NOP)), bundle(sc(0x3e)), bundle(sc(NOP))});
  config.run_cycles = {2, 40};
  r = run(config);
  int errors = 0;
  for (const auto& out : r.trace) errors += out.host_error;
  report("rerun_lockstep", r.ok, r.message);
  expect_true("rerun_error_again", errors == 2, "second run did not record its error");
  config = program({bundle(li(1, 1)), bundle(li(2, 2)), bundle(li(3, 3))});
  config.start_pc = 2;
  r = run(config);
  expect_true("start_pc", r.ok && !r.srf_known[1] && r.srf[3] == 3, "run did not start at START_PC");

  // reset with a load and a dot product in flight, then a load in the first bundle of the next run
  config = program({bundle(load_address(1, 0x100)), bundle(sc(LW, 2, 1), vc(DOTR, 4, 1, 2, 3, dot_fields(0, 0, 0, 0, 0, 1, 0, 0))),
                    bundle(sc(NOP)), bundle(sc(NOP)), bundle(sc(NOP)), bundle(sc(NOP)), bundle(sc(NOP))});
  config.program[20] = bundle(load_address(5, 0x100));
  config.program[21] = bundle(sc(LW, 3, 5));
  config.program[22] = bundle(sc(HALT));
  config.memory_init[0x100] = 0x77;
  config.reset_cycle = 7;
  config.run_cycles = {2, 8};
  config.restart_pc = 20;
  config.response_delay = 3;
  r = run(config);
  report("reset_mid_traffic_lockstep", r.ok, r.message);
  bool late_write = false;
  for (long c = 7; c < long(r.trace.size()); c++) late_write |= r.trace[c].write_b && r.trace[c].index_b == 2;
  expect_true("reset_drops_access", !late_write && r.srf_known[3], "access survived the reset or rerun failed");
}

long g_random_events[7] = {};
std::map<int, int> g_random_causes;

// random bundles; r13 walks a modulo ring, r14 points at plain memory, r15 at the synchronisation window
void test_random(int seed, int length, bool with_pixel = false) {
  std::mt19937 random(seed);
  auto pick = [&](int n) { return int(random() % unsigned(n)); };
  std::vector<Bundle> bundles;
  for (int r = 0; r < 13; r++) bundles.push_back(bundle(li(r, random() & 0xffff)));
  bundles.push_back(bundle(load_address(13, 0x2000)));
  bundles.push_back(bundle(load_address(14, 0x800)));
  for (const Bundle& b : set_register(15, 0x1f100)) bundles.push_back(b);
  const bool with_errors = seed % 3 == 0;
  int last_adv = -kAdvSpacing;
  int last_gamma = -2;
  std::set<int> pixel_lands;
  for (int i = 0; i < length; i++) {
    uint64_t s = 0, v = 0;
    const int kind = pick(100);
    const int rd = pick(13);
    if (kind < 30) {
      const int ops[] = {ADD, SUB, AND_, OR_, XOR_, SLL, SRL, SRA, SLT, SLTU, MIN_, MAX_,
                         ADDI, ANDI, ORI, XORI, SLLI, SRLI, SRAI, SLTI, LI, LUI};
      s = sc(ops[pick(22)], rd, pick(13), pick(13), 0, 0, random() & 0xffff);
    } else if (kind < 38) {
      s = sc(LW + pick(2) * 2 + 0, rd, 14, rd, 0, 0, uint32_t(pick(16)) * uint32_t(2 * kLanes));
      if ((s >> 42 & 0x3f) == VLD) s = sc(VLD, pick(32), 14, 0, 0, 0, uint32_t(pick(16)) * uint32_t(2 * kLanes));
    } else if (kind < 42) {
      s = sc(pick(2) ? SW : VST, pick(13), 14, rd, 0, 0, uint32_t(pick(16)) * uint32_t(2 * kLanes));
    } else if (kind < 45) {
      s = sc(LWS + pick(4), rd, 15, rd, 0, 0, uint32_t(pick(32)) * 4);
    } else if (kind < 48) {
      s = sc(pick(2) ? LW : SW, rd, 13, rd, 2, 0, pick(2) ? 4 : 0xfffc);
    } else if (kind < 58) {
      s = sc(POP, pick(32));
    } else if (kind < 63) {
      s = sc(PUSH, pick(32), 0, 0, 0, 0, pick(4));
    } else if (kind < 68 && (with_errors || i - last_adv >= kAdvSpacing)) {
      s = sc(ADV, pick(32), 0, 0, 0, 0, pick(3));
      last_adv = i;
    } else if (kind < 71) {
      s = sc(CSRW, 0, rd, 0, 0, 0, 0x38 / 4);
    } else if (kind < 74) {
      s = sc(CSRR, rd, 0, 0, 0, 0, 0x38 / 4);
    } else if (kind < 76) {
      s = sc(WFL);
    }
    const int vkind = pick(100);
    if (vkind < 25) {
      v = vc(VADD + pick(16), pick(32), pick(32), pick(32), pick(32), random() & 0xf);
    } else if (vkind < 45) {
      v = vc(DOTR, pick(32), pick(32), pick(32), pick(32), dot_fields(pick(16), 0, pick(3), pick(4), pick(2), with_errors ? pick(2) : 0, 0, 0));
    }
    if (with_errors && pick(40) == 0) s = sc(0x3a + pick(2));
    // without errors a pixel op never follows a gamma or meets another port p result
    uint32_t p = 0;
    if (with_pixel && pick(100) < 45) {
      const int op = 1 + pick(with_errors && pick(20) == 0 ? 9 : 7);
      const int lands = i + (op == GAMMA ? 5 : op <= UP ? 2 : 1);
      const bool clash = i == last_gamma + 1 || pixel_lands.count(lands) != 0;
      if (with_errors || !clash) {
        p = px(op, pick(32), pick(32), pick(32), random());
        pixel_lands.insert(lands);
        if (op == GAMMA) last_gamma = i;
      }
    }
    bundles.push_back(bundle(s, v, p));
  }
  Config config = program(bundles);
  config.mod_base = 0x2000;
  config.mod_size = 0x80;
  config.accept_delay = pick(3);
  config.response_delay = 1 + pick(with_errors ? 9 : 4);
  const unsigned mask = unsigned(seed);
  config.pop_ready = [mask](long cycle) { return hash32(uint32_t(cycle) * 3 + mask) % 4 != 0; };
  config.push_ready = [mask](long cycle) { return hash32(uint32_t(cycle) * 5 + mask) % 5 != 0; };
  config.wfl_ready = [mask](long cycle) { return hash32(uint32_t(cycle) * 7 + mask) % 3 != 0; };
  config.max_cycles = 20L * length + 400;
  Result r = run(config);
  report(std::string(with_pixel ? "random_pixel_seed_" : "random_seed_") + std::to_string(seed), r.ok, r.message);
  for (const auto& out : r.trace) {
    g_random_events[0] += out.issue;
    g_random_events[1] += out.stall == kStallPort;
    g_random_events[2] += out.stall == kStallStream;
    g_random_events[3] += out.vector_issue;
    g_random_events[4] += out.write_b;
    g_random_events[5] += out.write_l;
    g_random_events[6] += out.pixel_issue;
    if (out.host_error) g_random_causes[out.host_cause]++;
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  test_alu();
  test_branches();
  test_loop_push();
  test_load_latency();
  test_back_to_back_loads();
  test_bound();
  test_vector_access();
  test_address_modes();
  test_address_faults();
  test_illegal();
  test_destination_rd4();
  test_priority();
  test_write_conflicts();
  test_pixel();
  test_streams();
  test_host();
  for (int seed = 1; seed <= 40; seed++) test_random(seed, 120);
  for (int seed = 41; seed <= 60; seed++) test_random(seed, 120, true);
  printf("random runs: %ld issues, %ld port stalls, %ld stream stalls, %ld vector issues, %ld port b writes, "
         "%ld port l writes, %ld pixel issues; errors by cause:",
         g_random_events[0], g_random_events[1], g_random_events[2], g_random_events[3], g_random_events[4],
         g_random_events[5], g_random_events[6]);
  for (const auto& [cause, count] : g_random_causes) printf(" %d:%d", cause, count);
  printf("\n");
  printf("scalar: %d passed, %d failed\n", g_passed, g_failed);
  return g_failed == 0 ? 0 : 1;
}
