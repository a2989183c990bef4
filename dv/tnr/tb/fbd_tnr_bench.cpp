#include "fbd_tnr_bench.h"

#include <cmath>
#include <cstdio>

#include "Vfbd_tnr_top.h"
#include "verilated.h"

#ifndef FBD_TNR_MAX_LINE
#define FBD_TNR_MAX_LINE 4096
#endif
#ifndef FBD_TNR_RANGE_Y
#define FBD_TNR_RANGE_Y 4
#endif

namespace fbd {
namespace tnr {
namespace tb {

namespace {
constexpr int FAILURES_REPORTED = 20;
constexpr uint64_t HOST_TIMEOUT = 20000;
constexpr int RESET_CYCLES = 5;
// the reset synchronizer holds the block two cycles after rst_n rises, and no channel is ready in the next one
constexpr int RESET_RELEASE_CYCLES = 4;
}  // namespace

BuildConfig build_config() { return BuildConfig{FBD_TNR_MAX_LINE, FBD_TNR_RANGE_Y}; }

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

uint32_t merge(uint32_t old_value, uint32_t data, uint8_t strobe) {
  uint32_t mask = 0;
  for (int byte = 0; byte < 4; ++byte)
    if ((strobe >> byte) & 1) mask |= 0xffu << (8 * byte);
  return (old_value & ~mask) | (data & mask);
}

std::string describe(const Beat &beat) {
  char text[96];
  std::snprintf(text, sizeof text, "[%03x %03x %03x %03x %03x %03x %03x %03x%s%s]", beat.data[0], beat.data[1],
                beat.data[2], beat.data[3], beat.data[4], beat.data[5], beat.data[6], beat.data[7],
                beat.last ? " last" : "", beat.user ? " user" : "");
  return text;
}

// host port

HostOpPtr HostPort::post_write(uint32_t address, uint32_t data, int expect, uint8_t strobe) {
  auto op = std::make_shared<HostOp>();
  op->write = true;
  op->address = address;
  op->data = data;
  op->strobe = strobe;
  op->expect = expect;
  write_queue_.push_back(op);
  return op;
}

HostOpPtr HostPort::post_read(uint32_t address, int expect) {
  auto op = std::make_shared<HostOp>();
  op->address = address;
  op->expect = expect;
  read_queue_.push_back(op);
  return op;
}

void HostPort::wait(const HostOpPtr &op) {
  bench_.tick_until([&] { return op->done; }, HOST_TIMEOUT, op->write ? "a host write" : "a host read");
}

void HostPort::write(uint32_t address, uint32_t data, int expect, uint8_t strobe) {
  wait(post_write(address, data, expect, strobe));
}

uint32_t HostPort::read(uint32_t address, int expect) {
  HostOpPtr op = post_read(address, expect);
  wait(op);
  return op->read_data;
}

int HostPort::pick_delay() {
  return max_valid_delay_ > 0 ? static_cast<int>(bench_.random(static_cast<uint32_t>(max_valid_delay_) + 1)) : 0;
}

void HostPort::reset_state() {
  write_queue_.clear();
  read_queue_.clear();
  write_.reset();
  read_.reset();
  aw_sent_ = w_sent_ = ar_sent_ = false;
}

void HostPort::drive() {
  Vfbd_tnr_top &top = bench_.top();
  if (!write_ && !write_queue_.empty() && !bench_.in_reset()) {
    write_ = write_queue_.front();
    write_queue_.pop_front();
    aw_wait_ = pick_delay();
    w_wait_ = pick_delay();
    aw_sent_ = w_sent_ = false;
  }
  if (!read_ && !read_queue_.empty() && !bench_.in_reset()) {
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
  bready_ = !bench_.in_reset() && bench_.chance(ready_percent_);
  rready_ = !bench_.in_reset() && bench_.chance(ready_percent_);
  top.s_axil_bready = bready_;
  top.s_axil_rready = rready_;
}

void HostPort::sample() {
  Vfbd_tnr_top &top = bench_.top();
  aw_fire_ = top.s_axil_awvalid && top.s_axil_awready;
  w_fire_ = top.s_axil_wvalid && top.s_axil_wready;
  ar_fire_ = top.s_axil_arvalid && top.s_axil_arready;
  b_fire_ = top.s_axil_bvalid && bready_;
  r_fire_ = top.s_axil_rvalid && rready_;
  b_resp_ = top.s_axil_bresp;
  r_resp_ = top.s_axil_rresp;
  r_data_ = top.s_axil_rdata;
  if (bench_.in_reset()) {
    if (top.s_axil_awready || top.s_axil_wready || top.s_axil_arready) bench_.fail("s_axil ready while rst_n is asserted");
    if (top.s_axil_bvalid || top.s_axil_rvalid) bench_.fail("s_axil response while rst_n is asserted");
    aw_fire_ = w_fire_ = ar_fire_ = b_fire_ = r_fire_ = false;
    return;
  }
  if (b_fire_ && (!write_ || !(aw_sent_ || aw_fire_) || !(w_sent_ || w_fire_)))
    bench_.fail("s_axil write response without a complete request");
  if (r_fire_ && (!read_ || !(ar_sent_ || ar_fire_))) bench_.fail("s_axil read response without a request");
}

void HostPort::update() {
  if (write_) {
    bool complete_before = aw_sent_ && w_sent_;
    if (aw_fire_) aw_sent_ = true;
    if (w_fire_) w_sent_ = true;
    if (!aw_sent_ && aw_wait_ > 0) --aw_wait_;
    if (!w_sent_ && w_wait_ > 0) --w_wait_;
    if (!complete_before && aw_sent_ && w_sent_ && on_write_accepted) on_write_accepted(*write_);
    if (b_fire_ && aw_sent_ && w_sent_) {
      HostOpPtr op = write_;
      write_.reset();
      op->done = true;
      op->response = b_resp_;
      if (op->response != op->expect)
        bench_.fail("s_axil write of " + hex(op->data) + " to " + hex(op->address) + " answered " +
                    std::to_string(op->response) + ", " + std::to_string(op->expect) + " expected");
      if (on_write_done) on_write_done(*op);
    }
  }
  if (read_) {
    if (ar_fire_) ar_sent_ = true;
    if (!ar_sent_ && ar_wait_ > 0) --ar_wait_;
    if (r_fire_ && ar_sent_) {
      HostOpPtr op = read_;
      read_.reset();
      op->done = true;
      op->response = r_resp_;
      op->read_data = r_data_;
      if (op->response != op->expect)
        bench_.fail("s_axil read of " + hex(op->address) + " answered " + std::to_string(op->response) + ", " +
                    std::to_string(op->expect) + " expected");
    }
  }
}

// input stream

void StreamSource::enqueue(const std::vector<Beat> &beats, uint64_t gap_before) {
  for (size_t index = 0; index < beats.size(); ++index) queue_.push_back(Entry{beats[index], index ? 0 : gap_before});
}

bool StreamSource::available(const Entry &entry) {
  uint64_t now = bench_.cycle();
  if (!gap_armed_) {
    bool paced = mode_ == Mode::LineRate && line_start_ && have_line_start_;
    gap_until_ = (paced ? last_line_start_ + line_period_ : now) + entry.gap;
    gap_armed_ = true;
  }
  if (now < gap_until_) return false;
  return mode_ != Mode::Random || bench_.chance(valid_percent_);
}

void StreamSource::drive() {
  Vfbd_tnr_top &top = bench_.top();
  if (bench_.in_reset()) offering_ = false;
  if (!offering_ && !queue_.empty() && !bench_.in_reset() && available(queue_.front())) {
    offering_ = true;
    if (line_start_) {
      last_line_start_ = bench_.cycle();
      have_line_start_ = true;
    }
  }
  const Beat *beat = offering_ ? &queue_.front().beat : nullptr;
  top.s_axis_tvalid = offering_;
  for (int word = 0; word < 4; ++word)
    top.s_axis_tdata[word] =
        beat ? (uint32_t{beat->data[static_cast<size_t>(2 * word)]} | (uint32_t{beat->data[static_cast<size_t>(2 * word + 1)]} << 16))
             : 0;
  top.s_axis_tlast = beat ? beat->last : 0;
  top.s_axis_tuser = beat ? beat->user : 0;
}

void StreamSource::sample() {
  Vfbd_tnr_top &top = bench_.top();
  tready_ = top.s_axis_tready;
  fire_ = top.s_axis_tvalid && top.s_axis_tready;
  if (bench_.in_reset() && top.s_axis_tready) bench_.fail("s_axis_tready high while rst_n is asserted");
  if (fire_) fired_beat_ = queue_.front().beat;
}

void StreamSource::update() {
  if (!fire_) return;
  line_start_ = queue_.front().beat.last;
  queue_.pop_front();
  offering_ = false;
  gap_armed_ = false;
}

// output stream

void StreamSink::drive() {
  switch (mode_) {
    case Mode::Always:
      ready_ = true;
      break;
    case Mode::Random:
      ready_ = bench_.chance(ready_percent_);
      break;
    case Mode::MidLineStall:
      ready_ = stall_left_ == 0;
      if (stall_left_ > 0) {
        --stall_left_;
        ++stalls_;
      }
      break;
  }
  if (hold_) ready_ = false;
  bench_.top().m_axis_tready = ready_;
}

void StreamSink::sample() {
  Vfbd_tnr_top &top = bench_.top();
  valid_ = top.m_axis_tvalid;
  for (int word = 0; word < 4; ++word) {
    uint32_t value = top.m_axis_tdata[word];
    current_.data[static_cast<size_t>(2 * word)] = static_cast<uint16_t>(value);
    current_.data[static_cast<size_t>(2 * word + 1)] = static_cast<uint16_t>(value >> 16);
  }
  current_.last = top.m_axis_tlast;
  current_.user = top.m_axis_tuser;
  fire_ = valid_ && ready_;

  if (bench_.in_reset()) {
    if (valid_) bench_.fail("m_axis_tvalid high while rst_n is asserted");
    held_ = false;
    fire_ = false;
    return;
  }
  if (held_) {
    if (!valid_)
      bench_.fail("m_axis_tvalid dropped before the beat was taken");
    else if (!(current_.data == held_beat_.data && current_.last == held_beat_.last && current_.user == held_beat_.user))
      bench_.fail("m_axis beat changed while waiting for tready: was " + describe(held_beat_) + ", now " +
                  describe(current_));
  } else if (valid_) {
    offer_cycle_ = bench_.cycle();
  }
  held_ = valid_ && !fire_;
  held_beat_ = current_;
}

void StreamSink::update() {
  if (!fire_ || mode_ != Mode::MidLineStall) return;
  ++beat_in_line_;
  if (beat_in_line_ == stall_beat_ && line_ % static_cast<uint64_t>(line_step_) == 0) stall_left_ = stall_cycles_;
  if (current_.last) {
    beat_in_line_ = 0;
    ++line_;
  }
}

// bench

Bench::Bench(const std::string &test, uint64_t seed, int argc, char **argv)
    : host(*this),
      source(*this),
      sink(*this),
      memory(*this),
      board(*this),
      test_(test),
      seed_(seed),
      config_(build_config()),
      context_(new VerilatedContext),
      rng_(seed * 0x9e3779b97f4a7c15ull + 7) {
  std::vector<std::string> arguments(argv, argv + argc);
  arguments.push_back("+verilator+rand+reset+2");
  arguments.push_back("+verilator+seed+" + std::to_string(seed % 2147483646u + 1));
  std::vector<const char *> pointers;
  for (const std::string &argument : arguments) pointers.push_back(argument.c_str());
  context_->commandArgs(static_cast<int>(pointers.size()), pointers.data());
  context_->fatalOnError(false);
  top_.reset(new Vfbd_tnr_top(context_.get(), "top"));

  ModelConfig model_config;
  model_config.max_line = config_.max_line;
  model_config.range_y = config_.range_y;
  board.configure(model_config, memory.fill());

  host.on_write_accepted = [this](const HostOp &op) {
    // the range rules apply to the value after the strobes are merged
    uint32_t merged = 0;
    if (!register_value(op.address, merged)) return;
    merged = merge(merged, op.data, op.strobe);
    if (register_response(op.address, merged, true) != AXIL_OKAY) return;
    registers_[op.address] = merged;
    apply_shadow(op.address, merged, shadow_, ctrl_);
  };
  host.on_write_done = [this](const HostOp &op) {
    // by the response the soft reset holds, so a request from here on was issued under it
    if (op.address == REG_CTRL && (ctrl_ & CTRL_SOFT_RESET)) memory.forbid_requests(true);
  };
  memory.on_read = [this](const BusBurst &burst) { board.on_read(burst); };
  memory.on_write = [this](const BusBurst &burst) { board.on_write(burst); };

  // clock with rst_n high and assertions off before rst_n falls, so the synchronizer holds ones and every
  // asynchronous reset behind it sees a falling edge from any random start state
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
}

Bench::~Bench() { top_->final(); }

bool Bench::irq() const { return top_->irq != 0; }

uint32_t Bench::random(uint32_t below) { return below == 0 ? 0 : static_cast<uint32_t>(rng_() % below); }

int Bench::uniform(int low, int high) { return low + static_cast<int>(random(static_cast<uint32_t>(high - low + 1))); }

bool Bench::chance(int percent) { return percent >= 100 || static_cast<int>(rng_() % 100) < percent; }

double Bench::gaussian(double sigma) {
  std::normal_distribution<double> distribution(0.0, sigma);
  return distribution(rng_);
}

void Bench::note(const std::string &message) { std::printf("  %s: %s\n", test_.c_str(), message.c_str()); }

void Bench::fail(const std::string &message) {
  ++failures_;
  if (failures_ <= FAILURES_REPORTED)
    std::printf("FAIL %s seed %llu cycle %llu: %s\n", test_.c_str(), static_cast<unsigned long long>(seed_),
                static_cast<unsigned long long>(cycle_), message.c_str());
  if (failures_ == FAILURES_REPORTED) throw TestAbort("too many failures");
}

void Bench::watch_progress() {
  if (host.fired() || source.fired() || sink.fired() || memory.fired()) last_progress_ = cycle_;
  bool pending = board.work_pending() || source.pending() || !memory.idle() || !host.idle();
  if (!pending || in_reset()) {
    last_progress_ = cycle_;
    return;
  }
  if (cycle_ - last_progress_ > watchdog_cycles) {
    char state[160];
    std::snprintf(state, sizeof state,
                  "s_axis valid %d ready %d, m_axis valid %d ready %d, %d reads outstanding, memory %s",
                  top_->s_axis_tvalid, top_->s_axis_tready, top_->m_axis_tvalid, top_->m_axis_tready,
                  memory.reads_outstanding(), memory.idle() ? "idle" : "busy");
    fail("no transfer on any port for " + std::to_string(watchdog_cycles) + " cycles with work pending, " +
         std::to_string(source.pending()) + " input beats queued, " + state);
    board.report_unfinished();
    throw TestAbort("watchdog");
  }
}

void Bench::tick(uint64_t count) {
  for (uint64_t step = 0; step < count; ++step) {
    top_->rst_n = rst_n_;
    top_->test_mode = 0;
    host.drive();
    source.drive();
    sink.drive();
    memory.drive();
    top_->clk = 0;
    context_->timeInc(1);
    top_->eval();

    host.sample();
    source.sample();
    sink.sample();
    memory.sample();
    if (!in_reset()) {
      if (source.fired()) board.on_input(source.fired_beat(), cycle_, shadow_);
      board.on_input_cycle(source.tready(), cycle_);
      if (sink.fired()) board.on_output(sink.fired_beat(), sink.fired_offer_cycle());
      if (on_cycle) on_cycle();
    }

    top_->clk = 1;
    context_->timeInc(1);
    top_->eval();
    ++cycle_;

    host.update();
    source.update();
    sink.update();
    memory.update();
    watch_progress();

    if (context_->gotError()) {
      fail("simulator reported an error (assertion)");
      throw TestAbort("simulator error");
    }
  }
}

void Bench::tick_until(const std::function<bool()> &done, uint64_t limit, const std::string &what) {
  uint64_t end = cycle_ + limit;
  while (!done()) {
    if (cycle_ >= end) {
      fail("timed out after " + std::to_string(limit) + " cycles waiting for " + what);
      board.report_unfinished();
      throw TestAbort("wait timed out");
    }
    tick();
  }
}

void Bench::power_on_reset(const std::function<void()> &at_release) {
  rst_n_ = false;
  host.reset_state();
  tick(RESET_CYCLES);
  if (at_release) at_release();
  rst_n_ = true;
  shadow_ = FrameRegisters();
  ctrl_ = 0;
  registers_.clear();
  for (uint32_t address : {REG_CTRL, REG_IRQ_ENABLE, REG_OUTPUT_DELAY, REG_PENALTY, REG_BLEND_SHIFT, REG_REF_BASE0,
                           REG_REF_BASE1, REG_REF_PITCH, REG_MV_BASE0, REG_MV_BASE1, REG_MV_PITCH})
    registers_[address] = 0;
  registers_[REG_WIDTH] = shadow_.width;
  registers_[REG_HEIGHT] = shadow_.height;
  for (uint32_t entry = 0; entry < TABLE_ENTRIES; ++entry) {
    registers_[REG_LUMA_WEIGHT + 4 * entry] = 0;
    registers_[REG_CHROMA_WEIGHT + 4 * entry] = 0;
    registers_[REG_SAD_FACTOR + 4 * entry] = 64;
  }
  board.power_on();
  tick(RESET_RELEASE_CYCLES);
}

// registers

void Bench::apply_shadow(uint32_t address, uint32_t value, FrameRegisters &registers, uint32_t &ctrl) {
  auto table_entry = [&](uint32_t base, std::array<uint8_t, TABLE_ENTRIES> &table) {
    if (address >= base && address < base + 4 * TABLE_ENTRIES) {
      table[(address - base) / 4] = static_cast<uint8_t>(value & 0x7f);
      return true;
    }
    return false;
  };
  switch (address) {
    case REG_CTRL: {
      bool rise = !(ctrl & CTRL_ENABLE) && (value & CTRL_ENABLE);
      if ((value & CTRL_SOFT_RESET) && !(ctrl & CTRL_SOFT_RESET)) {
        board.soft_reset();
        memory.open_drain();
      }
      if (!(value & CTRL_SOFT_RESET)) memory.forbid_requests(false);
      if (rise) board.enable_rise();
      ctrl = value & (CTRL_ENABLE | CTRL_SOFT_RESET);
      return;
    }
    case REG_WIDTH: registers.width = value & 0x3fff; return;
    case REG_HEIGHT: registers.height = value & 0x3fff; return;
    case REG_OUTPUT_DELAY: registers.output_delay = value & 0xffffff; return;
    case REG_PENALTY: registers.penalty = value; return;
    case REG_BLEND_SHIFT: registers.blend_shift = value & 0xf0f; return;
    case REG_REF_BASE0: registers.ref_base[0] = value; return;
    case REG_REF_BASE1: registers.ref_base[1] = value; return;
    case REG_REF_PITCH: registers.ref_pitch = value; return;
    case REG_MV_BASE0: registers.mv_base[0] = value; return;
    case REG_MV_BASE1: registers.mv_base[1] = value; return;
    case REG_MV_PITCH: registers.mv_pitch = value; return;
    default: break;
  }
  if (table_entry(REG_LUMA_WEIGHT, registers.luma_weight)) return;
  if (table_entry(REG_CHROMA_WEIGHT, registers.chroma_weight)) return;
  table_entry(REG_SAD_FACTOR, registers.sad_factor);
}

bool Bench::register_value(uint32_t address, uint32_t &value) const {
  auto found = registers_.find(address);
  if (found == registers_.end()) return false;
  value = found->second;
  return true;
}

int Bench::register_response(uint32_t address, uint32_t value, bool write) const {
  auto fits = [&](uint32_t mask) { return (value & ~mask) == 0; };
  bool table = address >= REG_LUMA_WEIGHT && address < REG_SAD_FACTOR + 4 * TABLE_ENTRIES && !(address & 3);
  bool read_only = address == REG_FRAME_COUNT || address == REG_READ_ERROR_ADDRESS ||
                   address == REG_WRITE_ERROR_ADDRESS || address == REG_PARAMS;
  if (!read_only && address != REG_STATUS && !table && !registers_.count(address)) return AXIL_SLVERR;
  if (!write) return AXIL_OKAY;
  if (read_only) return AXIL_SLVERR;
  bool ok = true;
  switch (address) {
    case REG_STATUS: break;
    case REG_CTRL: ok = fits(CTRL_ENABLE | CTRL_SOFT_RESET); break;
    case REG_IRQ_ENABLE: ok = fits(STATUS_STICKY_MASK); break;
    case REG_WIDTH:
      ok = fits(0x3fff) && value % 8 == 0 && value >= 64 && value <= static_cast<uint32_t>(config_.max_line);
      break;
    case REG_HEIGHT: ok = fits(0x3fff) && value % 4 == 0 && value >= 16 && value <= 8192; break;
    case REG_OUTPUT_DELAY: ok = fits(0xffffff); break;
    case REG_PENALTY: break;
    case REG_BLEND_SHIFT: ok = fits(0xf0f); break;
    default:
      ok = table ? fits(0x7f) && value <= 64 : (value & 0xff) == 0;
      break;
  }
  return ok ? AXIL_OKAY : AXIL_SLVERR;
}

HostOpPtr Bench::post_register_write(uint32_t address, uint32_t value, uint8_t strobe) {
  uint32_t merged = value;
  if (register_value(address, merged)) merged = merge(merged, value, strobe);
  return host.post_write(address, value, register_response(address, merged, true), strobe);
}

void Bench::write_register(uint32_t address, uint32_t value, uint8_t strobe) {
  host.wait(post_register_write(address, value, strobe));
}

uint32_t Bench::read_register(uint32_t address) { return host.read(address, register_response(address, 0, false)); }

void Bench::clear_status(uint32_t bits) {
  write_register(REG_STATUS, bits);
  board.clear_status(bits);
  memory.clear_first_error((bits & STATUS_READ_ERROR) != 0, (bits & STATUS_WRITE_ERROR) != 0);
}

void Bench::write_frame_registers(const FrameRegisters &registers) {
  post_register_write(REG_WIDTH, registers.width);
  post_register_write(REG_HEIGHT, registers.height);
  post_register_write(REG_OUTPUT_DELAY, registers.output_delay);
  post_register_write(REG_PENALTY, registers.penalty);
  post_register_write(REG_BLEND_SHIFT, registers.blend_shift);
  post_register_write(REG_REF_BASE0, registers.ref_base[0]);
  post_register_write(REG_REF_BASE1, registers.ref_base[1]);
  post_register_write(REG_REF_PITCH, registers.ref_pitch);
  post_register_write(REG_MV_BASE0, registers.mv_base[0]);
  post_register_write(REG_MV_BASE1, registers.mv_base[1]);
  post_register_write(REG_MV_PITCH, registers.mv_pitch);
  for (int entry = 0; entry < TABLE_ENTRIES; ++entry) {
    uint32_t offset = 4 * static_cast<uint32_t>(entry);
    post_register_write(REG_LUMA_WEIGHT + offset, registers.luma_weight[static_cast<size_t>(entry)]);
    post_register_write(REG_CHROMA_WEIGHT + offset, registers.chroma_weight[static_cast<size_t>(entry)]);
    post_register_write(REG_SAD_FACTOR + offset, registers.sad_factor[static_cast<size_t>(entry)]);
  }
  tick_until([&] { return host.idle(); }, 40 * HOST_TIMEOUT, "the frame registers to be written");
}

void Bench::set_enable(bool enable) {
  write_register(REG_CTRL, enable ? CTRL_ENABLE : 0);
}

// frames

void Bench::send_frame(const std::vector<Beat> &beats, uint64_t gap_before) {
  // a frame of HEIGHT lines of WIDTH / 4 beats under the registers now written
  size_t beats_per_line = shadow_.width / 4;
  bool well_formed = !beats.empty() && beats.size() == beats_per_line * shadow_.height && beats.front().user;
  for (size_t index = 0; index < beats.size() && well_formed; ++index) {
    bool last = (index + 1) % beats_per_line == 0;
    if (beats[index].last != last || (index > 0 && beats[index].user)) well_formed = false;
  }
  source.enqueue(beats, gap_before);
  board.plan_frame(beats, well_formed);
}

void Bench::send_stray(const std::vector<Beat> &beats, uint64_t gap_before) {
  source.enqueue(beats, gap_before);
  board.plan_stray(beats);
}

void Bench::drain(uint64_t limit) {
  tick_until([&] { return source.pending() == 0 && board.settled() && memory.idle() && host.idle(); }, limit,
             "every frame to complete");
}

void Bench::finish() {
  drain(4000000);
  // the block reports BUSY until its own counters settle after the last response
  tick(64);
  board.report_unfinished();

  uint32_t status = read_register(REG_STATUS);
  uint32_t expected = board.expected_status(checks.release);
  uint32_t mask = STATUS_STICKY_MASK & (checks.release ? ~0u : ~STATUS_LATE_LINE);
  if ((status & mask) != (expected & mask))
    fail("STATUS " + hex(status) + ", sticky bits " + hex(expected & mask) + " expected under mask " + hex(mask));
  if (status & STATUS_BUSY) fail("STATUS.BUSY set " + hex(status) + " after every frame completed");
  if (status & STATUS_RESET_ACTIVE) fail("STATUS.RESET_ACTIVE set " + hex(status));
  bool reference_valid = (status & STATUS_REFERENCE_VALID) != 0;
  if (reference_valid != board.expected_reference_valid())
    fail(std::string("STATUS.REFERENCE_VALID is ") + (reference_valid ? "1" : "0") + ", the model gives " +
         (board.expected_reference_valid() ? "1" : "0") + " for the newest frame");

  uint32_t frame_count = read_register(REG_FRAME_COUNT);
  if (frame_count != static_cast<uint32_t>(board.frames_done()))
    fail("FRAME_COUNT " + std::to_string(frame_count) + ", " + std::to_string(board.frames_done()) + " frames completed");
  // the bus order of responses decides which error is first, because the order of transfers is free
  for (bool write : {false, true}) {
    uint32_t address = 0;
    if (!memory.first_error(write, address)) continue;
    uint32_t seen = read_register(write ? REG_WRITE_ERROR_ADDRESS : REG_READ_ERROR_ADDRESS);
    if (seen != address)
      fail(std::string(write ? "WRITE" : "READ") + "_ERROR_ADDRESS " + hex(seen) + ", the first error response was at " +
           hex(address));
  }
  uint32_t params = read_register(REG_PARAMS);
  uint32_t expected_params = static_cast<uint32_t>(config_.max_line) | (static_cast<uint32_t>(config_.range_y) << 16) | (64u << 24);
  if (params != expected_params) fail("PARAMS " + hex(params) + ", " + hex(expected_params) + " expected");
  uint32_t irq_enable = 0;
  register_value(REG_IRQ_ENABLE, irq_enable);
  bool irq = (status & irq_enable & STATUS_STICKY_MASK) != 0;
  if (top_->irq != irq)
    fail(std::string("irq ") + (top_->irq ? "high" : "low") + " with STATUS " + hex(status) + " and IRQ_ENABLE " +
         hex(irq_enable));

  board.compare_memory();
  size_t rows = 0;
  size_t blended = 0;
  for (const FrameRecord &frame : board.frames()) {
    rows += frame.expected.row_passed.size();
    for (bool passed : frame.expected.row_passed) blended += passed ? 0 : 1;
  }
  char text[192];
  std::snprintf(text, sizeof text,
                "%zu frames, %zu of %zu block rows blended, %llu cycles, at most %d reads outstanding, "
                "%llu output stall cycles",
                board.frames().size(), blended, rows, static_cast<unsigned long long>(cycle_),
                memory.max_reads_outstanding(), static_cast<unsigned long long>(sink.stalls()));
  note(text);
}

}  // namespace tb
}  // namespace tnr
}  // namespace fbd
