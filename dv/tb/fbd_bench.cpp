#include "fbd_bench.h"

#include <cstdio>
#include <cstring>
#include <sstream>

#include "Vfbd_top.h"
#ifdef FBD_PORTS_ONLY
#include "svdpi.h"
#else
#include "Vfbd_top__Dpi.h"
#endif
#include "verilated.h"
#include "../coverage/fbd_coverage.h"

#ifndef FBD_LANES
#define FBD_LANES 32
#endif
#ifndef FBD_WIN_ROWS
#define FBD_WIN_ROWS 5
#endif
#ifndef FBD_MAX_LINE
#define FBD_MAX_LINE 4096
#endif

namespace fbd {
namespace tb {

namespace {
Bench *active_bench = nullptr;
constexpr int MAX_REPORTED_FAILURES = 20;
}  // namespace

BuildConfig build_config() { return BuildConfig{FBD_LANES, FBD_WIN_ROWS, FBD_MAX_LINE}; }

Bench *current_bench() { return active_bench; }

bool operator==(const StreamBeat &a, const StreamBeat &b) {
  return std::memcmp(a.data, b.data, sizeof a.data) == 0 && a.last == b.last && a.user == b.user;
}

std::string describe(const StreamBeat &beat) {
  char text[96];
  std::snprintf(text, sizeof text, "%04x %04x %04x %04x %04x %04x %04x %04x last %d user %d", beat.data[0],
                beat.data[1], beat.data[2], beat.data[3], beat.data[4], beat.data[5], beat.data[6], beat.data[7],
                beat.last ? 1 : 0, beat.user ? 1 : 0);
  return text;
}

// host port

void HostPort::set_delays(int max_valid_delay, int ready_percent) {
  max_valid_delay_ = max_valid_delay;
  ready_percent_ = ready_percent;
}

HostOpPtr HostPort::post_write(uint32_t address, uint32_t data, Response expect, uint8_t strobe) {
  auto op = std::make_shared<HostOp>();
  op->write = true;
  op->address = address;
  op->data = data;
  op->strobe = strobe;
  op->expect = expect;
  op->start_cycle = bench_.cycle();
  write_queue_.push_back(op);
  return op;
}

HostOpPtr HostPort::post_read(uint32_t address, Response expect) {
  auto op = std::make_shared<HostOp>();
  op->address = address;
  op->expect = expect;
  op->start_cycle = bench_.cycle();
  read_queue_.push_back(op);
  return op;
}

void HostPort::wait(const HostOpPtr &op) {
  bench_.tick_until([&] { return op->done; }, 10000, op->write ? "host write" : "host read");
}

void HostPort::write(uint32_t address, uint32_t data, Response expect, uint8_t strobe) {
  wait(post_write(address, data, expect, strobe));
}

uint32_t HostPort::read(uint32_t address, Response expect) {
  HostOpPtr op = post_read(address, expect);
  wait(op);
  return op->read_data;
}

bool HostPort::idle() const { return !write_ && !read_ && write_queue_.empty() && read_queue_.empty(); }

int HostPort::pick_delay() {
  return max_valid_delay_ > 0 ? static_cast<int>(bench_.random(static_cast<uint32_t>(max_valid_delay_) + 1)) : 0;
}

bool HostPort::pick_ready() { return bench_.chance(ready_percent_); }

void HostPort::reset_state() {
  write_queue_.clear();
  read_queue_.clear();
  write_.reset();
  read_.reset();
  aw_sent_ = w_sent_ = ar_sent_ = false;
}

void HostPort::drive() {
  Vfbd_top &top = bench_.top();

  if (!write_ && !write_queue_.empty() && !bench_.in_reset() && bench_.cycle() >= write_queue_.front()->not_before) {
    write_ = write_queue_.front();
    write_queue_.pop_front();
    aw_wait_ = pick_delay();
    w_wait_ = pick_delay();
    aw_sent_ = w_sent_ = false;
  }
  if (!read_ && !read_queue_.empty() && !bench_.in_reset() && bench_.cycle() >= read_queue_.front()->not_before) {
    read_ = read_queue_.front();
    read_queue_.pop_front();
    ar_wait_ = pick_delay();
    ar_sent_ = false;
  }

  bool awvalid = write_ && !aw_sent_ && aw_wait_ == 0;
  bool wvalid = write_ && !w_sent_ && w_wait_ == 0;
  bool arvalid = read_ && !ar_sent_ && ar_wait_ == 0;
  top.s_axil_awvalid = awvalid;
  top.s_axil_awaddr = awvalid ? write_->address : 0;
  top.s_axil_awprot = 0;
  top.s_axil_wvalid = wvalid;
  top.s_axil_wdata = wvalid ? write_->data : 0;
  top.s_axil_wstrb = wvalid ? write_->strobe : 0;
  top.s_axil_arvalid = arvalid;
  top.s_axil_araddr = arvalid ? read_->address : 0;
  top.s_axil_arprot = 0;

  bready_ = bench_.in_reset() ? false : pick_ready();
  rready_ = bench_.in_reset() ? false : pick_ready();
  top.s_axil_bready = bready_;
  top.s_axil_rready = rready_;
}

void HostPort::sample() {
  Vfbd_top &top = bench_.top();
  aw_fire_ = top.s_axil_awvalid && top.s_axil_awready;
  w_fire_ = top.s_axil_wvalid && top.s_axil_wready;
  ar_fire_ = top.s_axil_arvalid && top.s_axil_arready;
  b_fire_ = top.s_axil_bvalid && bready_;
  r_fire_ = top.s_axil_rvalid && rready_;
  b_resp_ = top.s_axil_bresp;
  r_resp_ = top.s_axil_rresp;
  r_data_ = top.s_axil_rdata;

  if (bench_.in_reset()) {
    if (top.s_axil_awready || top.s_axil_wready || top.s_axil_arready)
      bench_.fail("host slave ready while rst_n is asserted");
    if (top.s_axil_bvalid || top.s_axil_rvalid) bench_.fail("host slave response while rst_n is asserted");
    return;
  }
  if (write_ && top.s_axil_bvalid && write_->response_cycle == 0) write_->response_cycle = bench_.cycle();
  if (read_ && top.s_axil_rvalid && read_->response_cycle == 0) read_->response_cycle = bench_.cycle();
  if (b_fire_ && (!write_ || !aw_sent_ || !w_sent_)) bench_.fail("host write response without a complete request");
  if (r_fire_ && (!read_ || !ar_sent_)) bench_.fail("host read response without a request");
}

void HostPort::finish(const HostOpPtr &op, int response, uint32_t data) {
  op->done = true;
  op->response = response;
  op->read_data = data;
  op->done_cycle = bench_.cycle();
  if (op->expect != Response::Any && response != static_cast<int>(op->expect)) {
    char text[160];
    std::snprintf(text, sizeof text, "host %s at 0x%05x: expected %s, seen response %d", op->write ? "write" : "read",
                  op->address, op->expect == Response::Okay ? "OKAY" : "SLVERR", response);
    bench_.fail(text);
  }
}

void HostPort::update() {
  if (write_) {
    if (aw_fire_) aw_sent_ = true;
    if (w_fire_) w_sent_ = true;
    if ((aw_fire_ || w_fire_) && aw_sent_ && w_sent_) write_->accept_cycle = bench_.cycle();
    if (!aw_sent_ && aw_wait_ > 0) --aw_wait_;
    if (!w_sent_ && w_wait_ > 0) --w_wait_;
    if (b_fire_ && aw_sent_ && w_sent_) {
      finish(write_, b_resp_, 0);
      write_.reset();
    }
  }
  if (read_) {
    if (ar_fire_) {
      ar_sent_ = true;
      read_->accept_cycle = bench_.cycle();
    }
    if (!ar_sent_ && ar_wait_ > 0) --ar_wait_;
    if (r_fire_ && ar_sent_) {
      finish(read_, r_resp_, r_data_);
      read_.reset();
    }
  }
}

// input stream

void StreamSource::set_random(int valid_percent) {
  mode_ = Mode::Random;
  valid_percent_ = valid_percent;
}

void StreamSource::set_rate(double period, double line_period) {
  mode_ = Mode::Rate;
  period_ = period;
  line_period_ = line_period;
  rate_started_ = false;
  line_index_ = 0;
  beat_in_line_ = 0;
}

void StreamSource::enqueue(const std::vector<StreamBeat> &beats) {
  for (const StreamBeat &beat : beats) queue_.push_back(beat);
}

void StreamSource::clear() {
  queue_.clear();
  offering_ = false;
}

bool StreamSource::available() {
  switch (mode_) {
    case Mode::Continuous:
      return true;
    case Mode::Random:
      return bench_.chance(valid_percent_);
    case Mode::Rate: {
      if (!rate_started_) {
        rate_started_ = true;
        rate_start_ = bench_.cycle();
      }
      double due = static_cast<double>(line_index_) * line_period_ + static_cast<double>(beat_in_line_) * period_;
      return static_cast<double>(bench_.cycle() - rate_start_) >= due;
    }
  }
  return true;
}

void StreamSource::drive() {
  Vfbd_top &top = bench_.top();
  if (!offering_ && !queue_.empty() && !bench_.in_reset() && available()) offering_ = true;
  top.s_axis_tvalid = offering_;
  const StreamBeat *beat = offering_ ? &queue_.front() : nullptr;
  for (int word = 0; word < 4; ++word) {
    top.s_axis_tdata[word] = beat ? (uint32_t{beat->data[2 * word]} | (uint32_t{beat->data[2 * word + 1]} << 16)) : 0;
  }
  top.s_axis_tlast = beat ? beat->last : 0;
  top.s_axis_tuser = beat ? beat->user : 0;
}

void StreamSource::sample() {
  Vfbd_top &top = bench_.top();
  fire_ = top.s_axis_tvalid && top.s_axis_tready;
  if (bench_.in_reset() && top.s_axis_tready) bench_.fail("s_axis_tready high while rst_n is asserted");
}

void StreamSource::update() {
  if (!fire_) return;
  bool last = queue_.front().last;
  queue_.pop_front();
  offering_ = false;
  ++sent_;
  ++beat_in_line_;
  if (last) {
    ++line_index_;
    beat_in_line_ = 0;
  }
}

// output stream

void StreamSink::drive() {
  ready_ = policy_ ? policy_(bench_.cycle(), beats_.size()) : bench_.chance(ready_percent_);
  bench_.top().m_axis_tready = ready_;
}

void StreamSink::sample() {
  Vfbd_top &top = bench_.top();
  valid_ = top.m_axis_tvalid;
  for (int word = 0; word < 4; ++word) {
    uint32_t value = top.m_axis_tdata[word];
    current_.data[2 * word] = static_cast<uint16_t>(value);
    current_.data[2 * word + 1] = static_cast<uint16_t>(value >> 16);
  }
  current_.last = top.m_axis_tlast;
  current_.user = top.m_axis_tuser;
  fire_ = valid_ && ready_;

  if (bench_.in_reset()) {
    if (valid_) bench_.fail("m_axis_tvalid high while rst_n is asserted");
    held_ = false;
    return;
  }
  if (held_) {
    if (!valid_)
      bench_.fail("m_axis_tvalid dropped before the beat was accepted");
    else if (!(current_ == held_beat_))
      bench_.fail("m_axis beat changed while not accepted: was " + describe(held_beat_) + ", now " +
                  describe(current_));
  }
  held_ = valid_ && !fire_;
  held_beat_ = current_;
}

void StreamSink::update() {
  if (fire_) beats_.push_back(ReceivedBeat{current_, bench_.cycle() - 1});
}

// trace

void Trace::clear() {
  issues.clear();
  writes.clear();
  errors.clear();
  stall_by_cycle.clear();
  kind_by_cycle.clear();
  port_stalls_ = stream_stalls_ = idle_cycles_ = 0;
  dmem_waits = DmemWaits();
}

void Trace::on_cycle(bool issue, uint32_t pc, int stall, bool error, int cause) {
  if (kind_by_cycle.empty()) first_cycle = cycle;
  stall_by_cycle.push_back(static_cast<uint8_t>(issue ? 0 : stall));
  kind_by_cycle.push_back(static_cast<uint8_t>(issue ? 0 : stall == 1 || stall == 2 ? stall : 3));
  if (issue) {
    if (stall != 0 && current_bench()) current_bench()->fail("trace_issue with a stall class other than none");
    IssueRecord record{pc, cycle, port_stalls_, stream_stalls_, idle_cycles_};
    issues.push_back(record);
    port_stalls_ = stream_stalls_ = idle_cycles_ = 0;
    if (on_issue) on_issue(record);
  } else if (stall == 1) {
    ++port_stalls_;
  } else if (stall == 2) {
    ++stream_stalls_;
  } else {
    ++idle_cycles_;
  }
  if (error) errors.push_back(ErrorRecord{cycle, cause});
}

void Trace::on_scalar_write(int port, int index, uint32_t data) {
  writes.push_back(WriteRecord{port, index, cycle, data, {}});
}

void Trace::on_vector_write(int port, int index, int lanes, const uint32_t *words) {
  WriteRecord record{port, index, cycle, 0, std::vector<uint16_t>(static_cast<size_t>(lanes))};
  for (int lane = 0; lane < lanes; ++lane)
    record.lanes[static_cast<size_t>(lane)] = static_cast<uint16_t>(words[lane / 2] >> (16 * (lane % 2)));
  writes.push_back(std::move(record));
}

void Trace::on_dmem_wait(int requester, int kind, int cycles) {
  if (requester < 0 || requester >= DMEM_REQUESTERS || kind < 0 || kind >= DMEM_KINDS) {
    if (current_bench()) current_bench()->fail("data-memory wait probe: unknown requester or class");
    return;
  }
  uint32_t &longest = dmem_waits.longest[requester][kind];
  if (static_cast<uint32_t>(cycles) > longest) longest = static_cast<uint32_t>(cycles);
  ++dmem_waits.count[requester][kind];
}

// bench

Bench::Bench(const std::string &test, uint64_t seed, int argc, char **argv)
    : host(*this),
      source(*this),
      sink(*this),
      memory(*this),
      test_(test),
      seed_(seed),
      config_(build_config()),
      context_(new VerilatedContext),
      rng_(seed * 0x9e3779b97f4a7c15ull + 1) {
  std::vector<std::string> arguments(argv, argv + argc);
  arguments.push_back("+verilator+rand+reset+2");
  arguments.push_back("+verilator+seed+" + std::to_string(seed % 2147483646u + 1));
  std::vector<const char *> pointers;
  for (const std::string &argument : arguments) pointers.push_back(argument.c_str());
  context_->commandArgs(static_cast<int>(pointers.size()), pointers.data());
  context_->fatalOnError(false);
#if VM_TRACE
  context_->traceEverOn(true);
#endif
  top_.reset(new Vfbd_top(context_.get(), "top"));
  active_bench = this;
  watchdog_ = 2000000;
  // Clock a few cycles with rst_n high and assertions off before rst_n falls. The synchronizers then hold
  // ones, so every asynchronous reset behind them sees a falling edge, whatever the random start state.
  context_->assertOn(false);
  top_->rst_n = 1;
  top_->test_mode = 0;
  for (int step = 0; step < 8; ++step) {
    top_->clk = step % 2;
    context_->timeInc(1);
    top_->eval();
  }
  top_->clk = 0;
  top_->rst_n = 0;
  context_->timeInc(1);
  top_->eval();
  context_->assertOn(true);
  trace.clear();
}

Bench::~Bench() {
  top_->final();
  write_coverage(context_.get());
  active_bench = nullptr;
}

uint32_t Bench::random(uint32_t below) {
  return below == 0 ? 0 : static_cast<uint32_t>(rng_() % below);
}

bool Bench::chance(int percent) { return percent >= 100 || static_cast<int>(rng_() % 100) < percent; }

void Bench::note(const std::string &message) {
  std::printf("  %s: %s\n", test_.c_str(), message.c_str());
}

void Bench::fail(const std::string &message) {
  ++failures_;
  if (failures_ <= MAX_REPORTED_FAILURES)
    std::printf("FAIL %s seed %llu cycle %llu: %s\n", test_.c_str(), static_cast<unsigned long long>(seed_),
                static_cast<unsigned long long>(cycle_), message.c_str());
  if (failures_ == MAX_REPORTED_FAILURES) throw TestAbort("too many failures");
}

void Bench::tick(uint64_t count) {
  for (uint64_t step = 0; step < count; ++step) {
    if (on_tick) on_tick();
    top_->rst_n = rst_n_;
    top_->test_mode = test_mode_;
    host.drive();
    source.drive();
    sink.drive();
    memory.drive();
    top_->clk = 0;
    context_->timeInc(1);
    top_->eval();
    if (on_eval) on_eval();

    host.sample();
    source.sample();
    sink.sample();
    memory.sample();

    trace.cycle = cycle_;
    top_->clk = 1;
    context_->timeInc(1);
    top_->eval();
    ++cycle_;
    if (on_eval) on_eval();

    host.update();
    source.update();
    sink.update();
    memory.update();

    if (context_->gotError()) {
      fail("simulator reported an error (assertion)");
      throw TestAbort("simulator error");
    }
    if (cycle_ >= watchdog_) {
      fail("watchdog expired");
      throw TestAbort("watchdog");
    }
  }
}

void Bench::tick_until(const std::function<bool()> &done, uint64_t limit, const char *what) {
  uint64_t end = cycle_ + limit;
  while (!done()) {
    if (cycle_ >= end) {
      fail(std::string("timed out waiting for ") + what);
      throw TestAbort("wait timed out");
    }
    tick();
  }
}

void Bench::power_on_reset(int cycles) {
  rst_n_ = false;
  host.reset_state();
  tick(static_cast<uint64_t>(cycles));
  rst_n_ = true;
}

void Bench::load_program(const std::vector<enc::Bundle> &program, uint32_t first) {
  for (size_t index = 0; index < program.size(); ++index) {
    uint32_t base = enc::HOST_IMEM_BASE + 16 * (first + static_cast<uint32_t>(index));
    for (int word = 0; word < 4; ++word) host.post_write(base + 4 * static_cast<uint32_t>(word), program[index].word[word]);
  }
  tick_until([&] { return host.idle(); }, 40 * program.size() + 1000, "program load");
}

void Bench::write_coef_set(int set, const int coef[5], int shift, int32_t bias, int sat_lo, int sat_hi) {
  host.post_write(enc::coef_offset(set, 0), enc::coef_pair(coef[0], coef[1]));
  host.post_write(enc::coef_offset(set, 1), enc::coef_pair(coef[2], coef[3]));
  host.post_write(enc::coef_offset(set, 2), enc::coef_c4_shift(coef[4], shift));
  host.post_write(enc::coef_offset(set, 3), static_cast<uint32_t>(bias));
  host.post_write(enc::coef_offset(set, 4), enc::coef_saturation(sat_lo, sat_hi));
  tick_until([&] { return host.idle(); }, 2000, "coefficient load");
}

void Bench::start(uint32_t start_pc) {
  host.write(enc::CSR_START_PC, start_pc);
  host.write(enc::CSR_IRQ_STATUS, 0xff);
  host.write(enc::CSR_CTRL, 1u << enc::CTRL_RUN);
}

bool Bench::poll_halted(uint64_t limit) {
  uint64_t end = cycle_ + limit;
  while (!(host.read(enc::CSR_IRQ_STATUS) & (1u << enc::IRQ_HALTED))) {
    if (cycle_ >= end) return false;
    tick(8);
  }
  return true;
}

void Bench::wait_halted(uint64_t limit) {
  uint64_t end = cycle_ + limit;
  while (!(host.read(enc::CSR_IRQ_STATUS) & (1u << enc::IRQ_HALTED))) {
    if (cycle_ >= end) {
      fail("core did not halt");
      throw TestAbort("no halt");
    }
    tick(8);
  }
}

}  // namespace tb
}  // namespace fbd

// called by the bound trace probe at every rising edge

using fbd::tb::current_bench;

void fbd_trace_cycle(svBit issue, int pc, int stall, svBit error, int cause) {
  if (current_bench())
    current_bench()->trace.on_cycle(issue != 0, static_cast<uint32_t>(pc), stall, error != 0, cause);
}

void fbd_trace_scalar_write(int port, int index, int data) {
  if (current_bench()) current_bench()->trace.on_scalar_write(port, index, static_cast<uint32_t>(data));
}

void fbd_dmem_probe_cycle(svBit core_reset, svBit core_idle, svBit host_ready) {
  fbd::tb::Bench *bench = current_bench();
  if (!bench) return;
  fbd::tb::Trace &trace = bench->trace;
  if (core_reset && !trace.core_reset_level)
    trace.core_resets.push_back(fbd::tb::CoreResetRecord{trace.cycle, core_idle == 0, host_ready == 0});
  trace.core_reset_level = core_reset != 0;
}

void fbd_dmem_wait(int requester, int kind, int cycles) {
  if (current_bench()) current_bench()->trace.on_dmem_wait(requester, kind, cycles);
}

void fbd_trace_vector_write(int port, int index, int lanes, const svBitVecVal *data) {
  if (current_bench()) current_bench()->trace.on_vector_write(port, index, lanes, data);
}
