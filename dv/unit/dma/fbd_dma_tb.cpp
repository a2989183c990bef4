#include <algorithm>
#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <stdexcept>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vfbd_dma.h"
#include "verilated.h"
#include "../../coverage/fbd_coverage.h"

namespace {

using Beat = std::array<uint8_t, 16>;

constexpr int kMaxReported = 8;
constexpr uint64_t kWatchdogCycles = 200000;
constexpr uint32_t kImemBeats = 2048;
constexpr uint32_t kDmemBeats = 8192;
constexpr uint32_t kGammaWords = 512;
constexpr uint32_t kMaxReads = 4;

enum Direction { TO_IMEM = 0, TO_DMEM = 1, TO_GAMMA = 2, FROM_DMEM = 3 };
enum Kind { KIND_NONE = 0, KIND_RESPONSE = 1, KIND_HALT = 2, KIND_RANGE = 3 };
enum Response { OKAY = 0, SLVERR = 2, DECERR = 3 };

const char* direction_name(int direction) {
  static const char* names[] = {"to imem", "to dmem", "to gamma", "from dmem"};
  return names[direction & 3];
}

struct Command {
  uint32_t source = 0;
  uint32_t destination = 0;
  uint32_t length = 0;
  int direction = 0;
};

struct Result {
  int kind = KIND_NONE;
  bool error_write = false;
  uint32_t address = 0;
  bool operator==(const Result& other) const {
    return kind == other.kind && error_write == other.error_write && address == other.address;
  }
};

struct Burst {
  uint32_t address = 0;
  uint32_t beats = 0;
  bool operator==(const Burst& other) const { return address == other.address && beats == other.beats; }
};

// percent of cycles in which each side is ready or offers the next beat
struct Pace {
  int ar = 100, r = 100, aw = 100, w = 100, b = 100;
  int imem = 100, gamma = 100, dmem = 100;
};

uint32_t beats_of(const Command& command) { return (command.length >> 4) & 0x1ffff; }
uint32_t aligned(uint32_t address) { return address & ~15u; }

// reference model of the transfer

std::vector<Burst> split_bursts(uint32_t address, uint32_t beats) {
  std::vector<Burst> bursts;
  address = aligned(address);
  while (beats) {
    uint32_t to_page = (4096 - (address & 4095)) / 16;
    uint32_t count = std::min({16u, beats, to_page});
    bursts.push_back({address, count});
    address += 16 * count;
    beats -= count;
  }
  return bursts;
}

uint64_t internal_limit(int direction) {
  switch (direction) {
    case TO_IMEM: return 32768;
    case TO_GAMMA: return 2048;
    default: return 131072;
  }
}

// outcome of the start checks, and whether the transfer moves data
bool start_checks(const Command& command, bool halted, Result& result) {
  result = Result();
  uint32_t internal = aligned(command.direction == FROM_DMEM ? command.source : command.destination);
  if (command.direction == TO_IMEM && !halted) {
    result.kind = KIND_HALT;
    return false;
  }
  if (uint64_t(internal) + 16ull * beats_of(command) > internal_limit(command.direction)) {
    result.kind = KIND_RANGE;
    result.address = internal;
    return false;
  }
  uint32_t system = aligned(command.direction == FROM_DMEM ? command.destination : command.source);
  if (uint64_t(system) + 16ull * beats_of(command) > (1ull << 32)) {
    result.kind = KIND_RANGE;
    result.address = system;
    return false;
  }
  return beats_of(command) != 0;
}

uint64_t mix(uint64_t value) {
  value ^= value >> 33;
  value *= 0xff51afd7ed558ccdull;
  value ^= value >> 33;
  value *= 0xc4ceb9fe1a85ec53ull;
  return value ^ (value >> 33);
}

void set_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    uint32_t& word = words[(lsb + i) / 32];
    uint32_t bit = 1u << ((lsb + i) % 32);
    if ((value >> i) & 1) {
      word |= bit;
    } else {
      word &= ~bit;
    }
  }
}

uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++)
    if ((words[(lsb + i) / 32] >> ((lsb + i) % 32)) & 1) value |= 1ull << i;
  return value;
}

Beat beat_from_words(const uint32_t* words) {
  Beat beat;
  for (int i = 0; i < 16; i++) beat[i] = uint8_t(words[i / 4] >> (8 * (i % 4)));
  return beat;
}

void beat_to_words(const Beat& beat, uint32_t* words) {
  for (int i = 0; i < 4; i++) words[i] = 0;
  for (int i = 0; i < 16; i++) words[i / 4] |= uint32_t(beat[i]) << (8 * (i % 4));
}

// dma_command_t {source, destination, length, direction}
constexpr int kCommandDirection = 0;
constexpr int kCommandLength = 2;
constexpr int kCommandDestination = 23;
constexpr int kCommandSource = 55;

// mem_req_t {op, size, addr, wdata}
constexpr int kRequestAddr = 512;
constexpr int kRequestSize = 529;
constexpr int kRequestOp = 531;

class Bench {
 public:
  std::mt19937_64 rng{1};
  std::vector<std::string> errors;
  uint64_t cycle = 0;
  uint64_t watchdog_start = 0;
  uint64_t salt = 1;
  Pace pace;

  // memories
  std::unordered_map<uint32_t, Beat> system_written;
  std::vector<Beat> imem = std::vector<Beat>(kImemBeats);
  std::vector<Beat> dmem = std::vector<Beat>(kDmemBeats);
  std::vector<uint32_t> gamma = std::vector<uint32_t>(kGammaWords);

  // error injection, by R beat and by write burst of the current transfer
  std::map<uint32_t, int> read_errors;
  std::map<uint32_t, int> write_errors;

  // host side
  bool start = false;
  Command command;
  bool dma_reset = false;
  bool halted = true;
  bool busy = false;
  bool draining = false;
  int finishes = 0;
  Result result;

  // observed traffic of the current transfer
  std::vector<Burst> reads_seen;
  std::vector<Burst> writes_seen;
  uint32_t internal_writes = 0;
  int64_t read_error_cycle = -1;
  int64_t write_error_cycle = -1;
  int64_t reset_cycle = -1;
  uint32_t max_reads = 0;
  uint32_t max_reads_total = 0;
  uint64_t zero_strobe_beats = 0;
  uint64_t beats_moved = 0;
  uint32_t w_beats_taken = 0;
  std::vector<uint64_t> r_cycles;
  std::vector<uint64_t> gamma_cycles;

  explicit Bench(VerilatedContext* context) : context_(context), top_(new Vfbd_dma{context}) {}
  ~Bench() {
    top_->final();
    fbd::write_coverage(top_->contextp());
  }

  void error(const char* format, ...) {
    char text[512];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    if (errors.size() < kMaxReported) std::printf("  cycle %llu: %s\n", (unsigned long long)cycle, text);
    errors.push_back(text);
  }

  void expect(bool condition, const char* format, ...) {
    if (condition) return;
    char text[512];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    error("%s", text);
  }

  Beat system_beat(uint32_t address) const {
    auto found = system_written.find(aligned(address));
    if (found != system_written.end()) return found->second;
    Beat beat;
    for (int i = 0; i < 16; i++) beat[i] = uint8_t(mix(salt * 0x10000000000ull + aligned(address) + i));
    return beat;
  }

  void fill_internal() {
    for (auto& beat : imem)
      for (auto& byte : beat) byte = uint8_t(rng());
    for (auto& beat : dmem)
      for (auto& byte : beat) byte = uint8_t(rng());
    for (auto& word : gamma) word = uint32_t(rng());
  }

  void system_reset() {
    clear_models();
    dma_reset = false;
    start = false;
    top_->rst_n = 1;
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
    for (int i = 0; i < 3; i++) {
      top_->clk = 0;
      drive();
      top_->eval();
      top_->clk = 1;
      top_->eval();
      cycle++;
    }
    top_->rst_n = 1;
    busy = top_->dma_host_busy;
    draining = top_->dma_host_draining;
  }

  void clear_models() {
    read_queue_.clear();
    write_queue_.clear();
    response_queue_.clear();
    r_valid_ = false;
    b_valid_ = false;
    r_beat_ = 0;
    dmem_pending_ = false;
    dmem_response_cycle_ = 0;
    outstanding_reads_ = 0;
  }

  void begin_transfer_observation() {
    reads_seen.clear();
    writes_seen.clear();
    internal_writes = 0;
    read_error_cycle = -1;
    write_error_cycle = -1;
    reset_cycle = -1;
    max_reads = 0;
    w_beats_taken = 0;
    r_cycles.clear();
    gamma_cycles.clear();
    r_index_ = 0;
    b_index_ = 0;
    aw_index_ = 0;
  }

  bool chance(int percent) { return int(rng() % 100) < percent; }

  // one clock cycle: inputs, handshakes seen before the edge, then the edge
  void tick() {
    if (cycle > watchdog_start + kWatchdogCycles) {
      error("watchdog: no progress within %llu cycles", (unsigned long long)kWatchdogCycles);
      throw std::runtime_error("watchdog");
    }
    top_->clk = 0;
    drive();
    top_->eval();
    observe();
    top_->clk = 1;
    top_->eval();
    busy = top_->dma_host_busy;
    draining = top_->dma_host_draining;
    cycle++;
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; i++) tick();
  }

  template <typename Condition>
  bool run_until(Condition condition, uint64_t limit = kWatchdogCycles) {
    for (uint64_t i = 0; i < limit; i++) {
      if (condition()) return true;
      tick();
    }
    return condition();
  }

  bool slave_idle() const {
    return read_queue_.empty() && !r_valid_ && write_queue_.empty() && response_queue_.empty() && !b_valid_;
  }

  uint32_t outstanding_reads() const { return outstanding_reads_; }
  bool read_burst_open() const { return r_beat_ > 0; }
  bool write_burst_open() const { return !write_queue_.empty() && !write_queue_.front().beats.empty(); }
  bool dmem_pending() const { return dmem_pending_; }
  Vfbd_dma* top() { return top_.get(); }

 private:
  struct WriteBurst {
    Burst burst;
    uint32_t index = 0;
    std::vector<std::pair<Beat, bool>> beats;
    int delay = 0;
  };

  VerilatedContext* context_;
  std::unique_ptr<Vfbd_dma> top_;

  std::deque<Burst> read_queue_;
  uint32_t r_beat_ = 0;
  uint32_t r_index_ = 0;
  bool r_valid_ = false;
  Beat r_data_{};
  int r_resp_ = 0;
  bool r_last_ = false;
  uint32_t outstanding_reads_ = 0;

  std::deque<WriteBurst> write_queue_;
  std::deque<WriteBurst> response_queue_;
  uint32_t aw_index_ = 0;
  uint32_t b_index_ = 0;
  bool b_valid_ = false;
  int b_resp_ = 0;

  bool dmem_pending_ = false;
  bool dmem_read_ = false;
  uint64_t dmem_response_cycle_ = 0;
  Beat dmem_data_{};

  bool ar_waiting_ = false;
  bool aw_waiting_ = false;
  bool w_waiting_ = false;
  bool imem_waiting_ = false;
  bool gamma_waiting_ = false;
  bool dmem_waiting_ = false;

  void drive() {
    Vfbd_dma& top = *top_;

    // host
    top.host_dma_start = start;
    uint32_t words[3] = {};
    set_bits(words, kCommandDirection, 2, command.direction);
    set_bits(words, kCommandLength, 21, command.length);
    set_bits(words, kCommandDestination, 32, command.destination);
    set_bits(words, kCommandSource, 32, command.source);
    for (int i = 0; i < 3; i++) top.host_dma_command[i] = words[i];
    top.host_dma_reset = dma_reset;
    top.host_dma_core_halted = halted;

    // read channels
    top.m_axi_arready = chance(pace.ar);
    if (!r_valid_ && !read_queue_.empty() && chance(pace.r)) {
      const Burst& burst = read_queue_.front();
      uint32_t address = burst.address + 16 * r_beat_;
      r_data_ = system_beat(address);
      auto injected = read_errors.find(r_index_);
      r_resp_ = injected == read_errors.end() ? OKAY : injected->second;
      r_last_ = r_beat_ + 1 == burst.beats;
      r_valid_ = true;
    }
    top.m_axi_rvalid = r_valid_;
    top.m_axi_rresp = r_resp_;
    top.m_axi_rlast = r_last_;
    top.m_axi_rid = 0;
    beat_to_words(r_data_, top.m_axi_rdata.data());

    // write channels
    top.m_axi_awready = chance(pace.aw);
    top.m_axi_wready = chance(pace.w);
    for (auto& pending : response_queue_)
      if (pending.delay > 0) pending.delay--;
    if (!b_valid_ && !response_queue_.empty() && response_queue_.front().delay == 0 && chance(pace.b)) {
      auto injected = write_errors.find(response_queue_.front().index);
      b_resp_ = injected == write_errors.end() ? OKAY : injected->second;
      b_valid_ = true;
    }
    top.m_axi_bvalid = b_valid_;
    top.m_axi_bresp = b_resp_;
    top.m_axi_bid = 0;

    // internal ports
    top.host_dma_imem_ready = chance(pace.imem);
    top.host_dma_gamma_ready = chance(pace.gamma);
    bool dmem_free = !dmem_pending_ || cycle > dmem_response_cycle_;
    if (dmem_pending_ && cycle > dmem_response_cycle_) dmem_pending_ = false;
    top.dmem_dma_req_ready = dmem_free && !dma_reset && chance(pace.dmem);
    top.dmem_dma_rsp_valid = dmem_pending_ && cycle == dmem_response_cycle_ && !dma_reset;
    uint32_t response[16] = {};
    if (dmem_read_) beat_to_words(dmem_data_, response);
    for (int i = 0; i < 16; i++) top.dmem_dma_rsp[i] = response[i];
  }

  bool after_reset() const { return reset_cycle >= 0 && int64_t(cycle) > reset_cycle; }

  // burst rules of one accepted AR or AW
  Burst accept_request(const char* channel, uint32_t address, uint32_t length, int size, int type, int id) {
    Burst burst{address, length + 1};
    expect(size == 4 && type == 1 && id == 0, "%s size %d burst %d id %d", channel, size, type, id);
    expect(burst.beats <= 16 && (burst.address & 15) == 0 && (burst.address & 4095) + 16 * burst.beats <= 4096,
           "%s 0x%08x length %u breaks the burst rules", channel, burst.address, burst.beats);
    return burst;
  }

  void observe() {
    Vfbd_dma& top = *top_;
    if (dma_reset && reset_cycle < 0) reset_cycle = int64_t(cycle);

    // read address
    bool ar_new = top.m_axi_arvalid && !ar_waiting_;
    if (ar_new && read_error_cycle >= 0 && int64_t(cycle) > read_error_cycle)
      error("AR offered after the read error response");
    if (ar_new && after_reset()) error("AR offered after the soft reset");
    ar_waiting_ = top.m_axi_arvalid && !top.m_axi_arready;
    if (top.m_axi_arvalid && top.m_axi_arready) {
      Burst burst = accept_request("AR", top.m_axi_araddr, top.m_axi_arlen, top.m_axi_arsize, top.m_axi_arburst,
                                   top.m_axi_arid);
      read_queue_.push_back(burst);
      reads_seen.push_back(burst);
      outstanding_reads_++;
      max_reads = std::max(max_reads, outstanding_reads_);
      max_reads_total = std::max(max_reads_total, outstanding_reads_);
      expect(outstanding_reads_ <= kMaxReads, "%u reads outstanding", outstanding_reads_);
    }

    // read data
    if (r_valid_ && top.m_axi_rready) {
      if (r_resp_ != OKAY && read_error_cycle < 0) read_error_cycle = int64_t(cycle);
      r_cycles.push_back(cycle);
      r_valid_ = false;
      r_index_++;
      r_beat_++;
      if (r_last_) {
        read_queue_.pop_front();
        r_beat_ = 0;
        outstanding_reads_--;
      }
    }

    // write address
    bool aw_new = top.m_axi_awvalid && !aw_waiting_;
    if (aw_new && write_error_cycle >= 0 && int64_t(cycle) > write_error_cycle)
      error("AW offered after the write error response");
    if (aw_new && after_reset()) error("AW offered after the soft reset");
    aw_waiting_ = top.m_axi_awvalid && !top.m_axi_awready;
    if (top.m_axi_awvalid && top.m_axi_awready) {
      Burst burst = accept_request("AW", top.m_axi_awaddr, top.m_axi_awlen, top.m_axi_awsize, top.m_axi_awburst,
                                   top.m_axi_awid);
      WriteBurst pending;
      pending.burst = burst;
      pending.index = aw_index_++;
      write_queue_.push_back(pending);
      writes_seen.push_back(burst);
    }

    // write data
    bool w_new = top.m_axi_wvalid && !w_waiting_;
    uint32_t strobe = top.m_axi_wstrb;
    if (w_new && after_reset() && strobe != 0) error("W beat offered after the soft reset with wstrb 0x%04x", strobe);
    w_waiting_ = top.m_axi_wvalid && !top.m_axi_wready;
    if (top.m_axi_wvalid && top.m_axi_wready) {
      w_beats_taken++;
      if (write_queue_.empty()) {
        error("W beat without an accepted AW");
      } else {
        WriteBurst& pending = write_queue_.front();
        expect(strobe == 0xffff || strobe == 0, "wstrb 0x%04x", strobe);
        if (strobe == 0) zero_strobe_beats++;
        pending.beats.push_back({beat_from_words(top.m_axi_wdata.data()), strobe == 0xffff});
        bool last = pending.beats.size() == pending.burst.beats;
        expect(bool(top.m_axi_wlast) == last, "wlast %d on beat %zu of %u", top.m_axi_wlast, pending.beats.size(),
               pending.burst.beats);
        if (last) {
          pending.delay = int(rng() % 6);
          response_queue_.push_back(pending);
          write_queue_.pop_front();
        }
      }
    }

    // write response (a failing burst is not written)
    if (b_valid_ && top.m_axi_bready) {
      WriteBurst& done = response_queue_.front();
      if (b_resp_ != OKAY && write_error_cycle < 0) write_error_cycle = int64_t(cycle);
      if (b_resp_ == OKAY) {
        for (size_t i = 0; i < done.beats.size(); i++)
          if (done.beats[i].second) {
            system_written[done.burst.address + 16 * uint32_t(i)] = done.beats[i].first;
            beats_moved++;
          }
      }
      response_queue_.pop_front();
      b_valid_ = false;
      b_index_++;
    }

    // instruction memory
    bool imem_new = top.dma_host_imem_write && !imem_waiting_;
    if (imem_new && after_reset()) error("instruction-memory write offered after the soft reset");
    imem_waiting_ = top.dma_host_imem_write && !top.host_dma_imem_ready;
    if (top.dma_host_imem_write && top.host_dma_imem_ready) {
      uint32_t index = top.dma_host_imem_address;
      expect(index < kImemBeats, "instruction-memory address %u", index);
      imem[index % kImemBeats] = beat_from_words(top.dma_host_imem_wdata.data());
      internal_writes++;
      beats_moved++;
    }

    // gamma shadow bank
    bool gamma_new = top.dma_host_gamma_write && !gamma_waiting_;
    if (gamma_new && after_reset()) error("shadow write offered after the soft reset");
    gamma_waiting_ = top.dma_host_gamma_write && !top.host_dma_gamma_ready;
    if (top.dma_host_gamma_write && top.host_dma_gamma_ready) {
      gamma[top.dma_host_gamma_address % kGammaWords] = top.dma_host_gamma_wdata;
      gamma_cycles.push_back(cycle);
      internal_writes++;
    }

    // data memory, with the arbiter's latencies (write 3, read 4 cycles) and dropped
    // responses while the requester is in reset
    bool dmem_new = top.dma_dmem_req_valid && !dmem_waiting_;
    if (dmem_new && after_reset()) error("data-memory request offered after the soft reset");
    dmem_waiting_ = top.dma_dmem_req_valid && !top.dmem_dma_req_ready;
    if (top.dma_dmem_req_valid && top.dmem_dma_req_ready) {
      const uint32_t* words = top.dma_dmem_req.data();
      int op = int(get_bits(words, kRequestOp, 2));
      int size = int(get_bits(words, kRequestSize, 2));
      uint32_t address = uint32_t(get_bits(words, kRequestAddr, 17));
      expect(size == 1 && (address & 15) == 0 && (op == 0 || op == 1), "data-memory request op %d size %d 0x%05x",
             op, size, address);
      dmem_read_ = op == 0;
      if (dmem_read_) {
        dmem_data_ = dmem[address / 16];
      } else {
        dmem[address / 16] = beat_from_words(words);
        internal_writes++;
        beats_moved++;
      }
      dmem_pending_ = true;
      dmem_response_cycle_ = cycle + (dmem_read_ ? 3 : 2);
    }

    // host view
    if (top.dma_host_finish) {
      finishes++;
      uint64_t value = top.dma_host_result;
      result.address = uint32_t(value);
      result.kind = int((value >> 32) & 3);
      result.error_write = (value >> 34) & 1;
    }
  }
};

// expected state after a transfer, from the command, the memories at its start and the injected errors
struct Snapshot {
  std::vector<Beat> imem;
  std::vector<Beat> dmem;
  std::vector<uint32_t> gamma;
  std::unordered_map<uint32_t, Beat> system_written;
};

Snapshot take_snapshot(const Bench& bench) {
  return {bench.imem, bench.dmem, bench.gamma, bench.system_written};
}

struct Expectation {
  Result result;
  bool moves = false;
  std::vector<Burst> bursts;
  uint32_t good_beats = 0;
  uint32_t failing_burst = 0;
};

Expectation expect_transfer(const Bench& bench, const Command& command) {
  Expectation expectation;
  expectation.moves = start_checks(command, bench.halted, expectation.result);
  if (!expectation.moves) return expectation;
  uint32_t beats = beats_of(command);
  uint32_t system = command.direction == FROM_DMEM ? command.destination : command.source;
  expectation.bursts = split_bursts(system, beats);
  expectation.good_beats = beats;
  if (command.direction != FROM_DMEM) {
    for (auto& [index, response] : bench.read_errors)
      if (index < beats && response != OKAY) {
        expectation.good_beats = index;
        expectation.result = {KIND_RESPONSE, false, aligned(command.source) + 16 * index};
        break;
      }
  } else {
    expectation.failing_burst = uint32_t(expectation.bursts.size());
    for (auto& [index, response] : bench.write_errors)
      if (index < expectation.bursts.size() && response != OKAY) {
        expectation.failing_burst = index;
        expectation.result = {KIND_RESPONSE, true, expectation.bursts[index].address};
        break;
      }
  }
  return expectation;
}

void check_memories(Bench& bench, const Command& command, const Snapshot& before, const Expectation& expectation) {
  uint32_t source = aligned(command.source) / 16;
  uint32_t destination = aligned(command.destination) / 16;
  std::vector<Beat> imem = before.imem;
  std::vector<Beat> dmem = before.dmem;
  std::vector<uint32_t> gamma = before.gamma;
  if (expectation.moves && command.direction != FROM_DMEM) {
    for (uint32_t i = 0; i < expectation.good_beats; i++) {
      Beat beat = bench.system_beat(aligned(command.source) + 16 * i);
      if (command.direction == TO_IMEM) imem[destination + i] = beat;
      if (command.direction == TO_DMEM) dmem[destination + i] = beat;
      if (command.direction == TO_GAMMA)
        for (int word = 0; word < 4; word++)
          gamma[4 * (destination + i) + word] = uint32_t(beat[4 * word]) | uint32_t(beat[4 * word + 1]) << 8 |
                                                uint32_t(beat[4 * word + 2]) << 16 |
                                                uint32_t(beat[4 * word + 3]) << 24;
    }
  }
  int reported = 0;
  for (uint32_t i = 0; i < kImemBeats && reported < 4; i++)
    if (imem[i] != bench.imem[i]) {
      bench.error("instruction memory bundle %u differs from the model", i);
      reported++;
    }
  for (uint32_t i = 0; i < kDmemBeats && reported < 4; i++)
    if (dmem[i] != bench.dmem[i]) {
      bench.error("data memory beat 0x%05x differs from the model", 16 * i);
      reported++;
    }
  for (uint32_t i = 0; i < kGammaWords && reported < 4; i++)
    if (gamma[i] != bench.gamma[i]) {
      bench.error("shadow word %u is 0x%08x, expected 0x%08x", i, bench.gamma[i], gamma[i]);
      reported++;
    }

  // system memory: whole bursts before the failing one, none of it, any whole later burst
  std::set<uint32_t> allowed;
  if (expectation.moves && command.direction == FROM_DMEM) {
    for (uint32_t index = 0; index < expectation.bursts.size(); index++) {
      const Burst& burst = expectation.bursts[index];
      int written = 0;
      for (uint32_t beat = 0; beat < burst.beats; beat++) {
        uint32_t address = burst.address + 16 * beat;
        bool changed = bench.system_written.count(address) &&
                       (!before.system_written.count(address) ||
                        before.system_written.at(address) != bench.system_written.at(address));
        bool correct = bench.system_written.count(address) &&
                       bench.system_written.at(address) == before.dmem[source + (address - aligned(command.destination)) / 16];
        allowed.insert(address);
        if (index < expectation.failing_burst) {
          bench.expect(correct, "system beat 0x%08x not written with data-memory beat", address);
        } else if (index == expectation.failing_burst) {
          bench.expect(!changed, "system beat 0x%08x of the failing burst was written", address);
        } else if (changed) {
          bench.expect(correct, "system beat 0x%08x after the failing burst holds wrong data", address);
          written++;
        }
      }
      if (index > expectation.failing_burst)
        bench.expect(written == 0 || uint32_t(written) == burst.beats, "burst 0x%08x after the error part written",
                     burst.address);
    }
  }
  for (auto& [address, beat] : bench.system_written) {
    auto found = before.system_written.find(address);
    bool changed = found == before.system_written.end() || found->second != beat;
    if (changed && !allowed.count(address)) {
      bench.error("system beat 0x%08x written outside the transfer", address);
      break;
    }
  }
}

// starts a transfer in this cycle and runs it to its end
struct TransferOptions {
  bool expect_bursts_exact = true;
};

bool run_transfer(Bench& bench, const Command& command, const TransferOptions& options = TransferOptions()) {
  Snapshot before = take_snapshot(bench);
  Expectation expectation = expect_transfer(bench, command);
  bench.begin_transfer_observation();
  bench.watchdog_start = bench.cycle;
  int finishes = bench.finishes;
  bench.command = command;
  bench.start = true;
  bench.tick();
  bench.start = false;
  bench.expect(bench.busy, "BUSY not set in the cycle after START");
  bench.run_until([&] { return !bench.busy; });
  bench.expect(bench.finishes == finishes + 1, "%d finish pulses, expected one", bench.finishes - finishes);
  bench.expect(bench.result == expectation.result, "%s result kind %d write %d address 0x%08x, expected %d %d 0x%08x",
               direction_name(command.direction), bench.result.kind, bench.result.error_write, bench.result.address,
               expectation.result.kind, expectation.result.error_write, expectation.result.address);
  bench.expect(bench.slave_idle(), "system memory traffic left at the end of the transfer");
  const std::vector<Burst>& seen = command.direction == FROM_DMEM ? bench.writes_seen : bench.reads_seen;
  const std::vector<Burst>& other = command.direction == FROM_DMEM ? bench.reads_seen : bench.writes_seen;
  bench.expect(other.empty(), "%zu bursts on the wrong channel", other.size());
  if (!expectation.moves) {
    bench.expect(seen.empty() && bench.internal_writes == 0, "traffic on a transfer that ends at start");
  } else if (expectation.result.kind == KIND_NONE && options.expect_bursts_exact) {
    bench.expect(seen == expectation.bursts, "%zu bursts, the model splits the transfer into %zu", seen.size(),
                 expectation.bursts.size());
  } else {
    bool prefix = seen.size() <= expectation.bursts.size() &&
                  std::equal(seen.begin(), seen.end(), expectation.bursts.begin());
    bench.expect(prefix, "bursts after an error are not a prefix of the model's split");
  }
  check_memories(bench, command, before, expectation);
  return bench.errors.empty();
}

Command make_command(int direction, uint32_t system, uint32_t internal, uint32_t beats) {
  Command command;
  command.direction = direction;
  command.length = beats * 16;
  if (direction == FROM_DMEM) {
    command.source = internal;
    command.destination = system;
  } else {
    command.source = system;
    command.destination = internal;
  }
  return command;
}

uint32_t internal_beats(int direction) {
  return direction == TO_IMEM ? kImemBeats : direction == TO_GAMMA ? kGammaWords / 4 : kDmemBeats;
}

Pace random_pace(Bench& bench) {
  Pace pace;
  auto pick = [&bench] { return 25 + int(bench.rng() % 76); };
  pace.ar = pick();
  pace.r = pick();
  pace.aw = pick();
  pace.w = pick();
  pace.b = pick();
  pace.imem = pick();
  pace.gamma = pick();
  pace.dmem = pick();
  return pace;
}

// tests

void test_lengths(Bench& bench) {
  const uint32_t lengths[] = {0, 1, 15, 16, 17, 100};
  for (int direction = 0; direction < 4; direction++)
    for (uint32_t beats : lengths) {
      bench.pace = beats % 2 ? random_pace(bench) : Pace();
      uint32_t limit = internal_beats(direction);
      uint32_t internal = 16 * uint32_t(bench.rng() % (limit - std::min(beats, limit - 1)));
      uint32_t system = 0x40000000u + 16 * uint32_t(bench.rng() % 4096);
      run_transfer(bench, make_command(direction, system, internal, beats));
    }
}

void test_long(Bench& bench) {
  bench.pace = Pace();
  run_transfer(bench, make_command(TO_IMEM, 0x80000000u, 0, kImemBeats));
  run_transfer(bench, make_command(TO_DMEM, 0x80100000u, 0, kDmemBeats));
  run_transfer(bench, make_command(TO_GAMMA, 0x80200000u, 0, 128));
  run_transfer(bench, make_command(FROM_DMEM, 0x80300000u, 0, kDmemBeats));
  bench.pace = random_pace(bench);
  run_transfer(bench, make_command(FROM_DMEM, 0x80400010u, 0x100, 700));
  run_transfer(bench, make_command(TO_DMEM, 0x80500ff0u, 0x2000, 700));
}

void test_page_crossing(Bench& bench) {
  const uint32_t starts[] = {0x00000ff0, 0x00000f10, 0x00000f00, 0x12345fe0, 0xffffefc0, 0xffffffc0};
  for (int direction = 0; direction < 4; direction++)
    for (uint32_t start : starts) {
      bench.pace = random_pace(bench);
      run_transfer(bench, make_command(direction, start, 0, direction == TO_GAMMA ? 40 : 70));
    }
}

void test_four_reads(Bench& bench) {
  bench.pace = Pace();
  bench.pace.r = 10;
  run_transfer(bench, make_command(TO_DMEM, 0x10000000u, 0x400, 200));
  bench.expect(bench.max_reads == kMaxReads, "at most %u reads outstanding seen, expected %u", bench.max_reads,
               kMaxReads);
  bench.pace.dmem = 100;
  bench.pace.r = 100;
  bench.pace.imem = 100;
  run_transfer(bench, make_command(TO_IMEM, 0x10000000u, 0, 256));
  bench.expect(bench.max_reads >= 2, "imem transfer kept only %u reads outstanding", bench.max_reads);
  std::printf("  maximum reads outstanding: %u\n", bench.max_reads_total);
}

void test_read_errors(Bench& bench) {
  const uint32_t positions[] = {0, 5, 15, 16, 47, 99};
  int response = SLVERR;
  for (int direction = 0; direction < 3; direction++)
    for (uint32_t position : positions) {
      bench.pace = random_pace(bench);
      bench.read_errors = {{position, response}};
      if (position == 5) bench.read_errors[9] = SLVERR;
      response = response == SLVERR ? DECERR : SLVERR;
      run_transfer(bench, make_command(direction, 0x20000f80u, 0x20, direction == TO_GAMMA ? 100 : 100));
      bench.read_errors.clear();
    }
}

void test_write_errors(Bench& bench) {
  const uint32_t bursts[] = {0, 1, 3, 6};
  int response = DECERR;
  for (uint32_t burst : bursts) {
    bench.pace = random_pace(bench);
    bench.write_errors = {{burst, response}};
    response = response == SLVERR ? DECERR : SLVERR;
    run_transfer(bench, make_command(FROM_DMEM, 0x30000f40u, 0x1000, 100));
    bench.write_errors.clear();
  }
}

void test_start_while_busy(Bench& bench) {
  bench.pace = Pace();
  bench.pace.r = 50;
  Command first = make_command(TO_DMEM, 0x50000000u, 0x800, 40);
  Command second = make_command(FROM_DMEM, 0x60000000u, 0x800, 40);
  Snapshot before = take_snapshot(bench);
  Expectation expectation = expect_transfer(bench, first);
  bench.begin_transfer_observation();
  bench.watchdog_start = bench.cycle;
  int finishes = bench.finishes;
  bench.command = first;
  bench.start = true;
  bench.tick();
  bench.start = false;
  bench.run(30);
  bench.command = second;
  bench.start = true;
  bench.tick();
  bench.start = false;
  bench.run_until([&] { return !bench.busy; });
  bench.expect(bench.finishes == finishes + 1, "%d finish pulses", bench.finishes - finishes);
  bench.expect(bench.result == expectation.result, "result kind %d", bench.result.kind);
  bench.run(200);
  bench.expect(bench.writes_seen.empty() && bench.finishes == finishes + 1, "START while BUSY was not ignored");
  check_memories(bench, first, before, expectation);
}

// Shadow writes follow their R beat with a fixed delay when every port is ready.
// Word k of a beat is taken in the fourth cycle after the beat's R handshake, or in
// the cycle after the previous word, whichever is later.
void test_shadow_timing(Bench& bench) {
  const uint32_t lengths[] = {1, 3, 20};
  for (uint32_t beats : lengths) {
    bench.pace = Pace();
    run_transfer(bench, make_command(TO_GAMMA, 0x0000ffc0u, 0x40, beats));
    bench.expect(bench.r_cycles.size() == beats && bench.gamma_cycles.size() == 4 * beats,
                 "%zu R beats and %zu shadow writes for %u beats", bench.r_cycles.size(),
                 bench.gamma_cycles.size(), beats);
    if (bench.r_cycles.size() != beats || bench.gamma_cycles.size() != 4 * beats) continue;
    uint64_t previous = 0;
    for (uint32_t word = 0; word < 4 * beats; word++) {
      uint64_t expected = bench.r_cycles[word / 4] + 4;
      if (word > 0) expected = std::max(expected, previous + 1);
      bench.expect(bench.gamma_cycles[word] == expected, "%u beats: word %u taken %lld cycles after its R beat",
                   beats, word, (long long)(bench.gamma_cycles[word] - bench.r_cycles[word / 4]));
      previous = bench.gamma_cycles[word];
    }
  }
}

// the system range ends at 2^32 at most, and the internal range is checked first
void test_system_range(Bench& bench) {
  bench.pace = Pace();
  for (int direction = 0; direction < 4; direction++) {
    run_transfer(bench, make_command(direction, 0xffffffc0u, 0x40, 4));
    run_transfer(bench, make_command(direction, 0xffffffd0u, 0x40, 4));
    run_transfer(bench, make_command(direction, 0xffffffcfu, 0x40, 4));
    run_transfer(bench, make_command(direction, 0xfffffff0u, 0x40, 1));
    run_transfer(bench, make_command(direction, 0xfffffff0u, 0x40, 2));
    run_transfer(bench, make_command(direction, 0xfffffff0u, 0x40, 0));
    run_transfer(bench, make_command(direction, 0xfffffff0u, 0x00100000, 2));
  }
  run_transfer(bench, make_command(TO_DMEM, 0xfffe0000u, 0, kDmemBeats));
  run_transfer(bench, make_command(TO_DMEM, 0xfffe0010u, 0, kDmemBeats));
  run_transfer(bench, make_command(FROM_DMEM, 0xfffe0000u, 0, kDmemBeats));
  run_transfer(bench, make_command(FROM_DMEM, 0xfffe0010u, 0, kDmemBeats));
  run_transfer(bench, make_command(TO_DMEM, 0xfffdfff0u, 0, kDmemBeats));
  run_transfer(bench, make_command(TO_IMEM, 0xffff8000u, 0, kImemBeats));
  run_transfer(bench, make_command(TO_IMEM, 0xffff8010u, 0, kImemBeats));
  run_transfer(bench, make_command(TO_DMEM, 0xfffe0010u, 0x10, 0x1ffff));
  run_transfer(bench, make_command(FROM_DMEM, 0x00001000u, 0x10, 0x1ffff));
  run_transfer(bench, make_command(FROM_DMEM, 0xfffc0000u, 0x10, 0x1ffff));
}

void test_start_checks(Bench& bench) {
  bench.pace = Pace();
  bench.halted = false;
  run_transfer(bench, make_command(TO_IMEM, 0x1000, 0, 4));
  run_transfer(bench, make_command(TO_IMEM, 0x1000, 0, 0));
  run_transfer(bench, make_command(TO_DMEM, 0x1000, 0, 4));
  bench.halted = true;
  run_transfer(bench, make_command(TO_IMEM, 0x1000, 32768 - 64, 4));
  run_transfer(bench, make_command(TO_IMEM, 0x1000, 32768 - 64, 5));
  run_transfer(bench, make_command(TO_IMEM, 0x1000, 0x00100000, 0));
  run_transfer(bench, make_command(TO_DMEM, 0x1000, 131072 - 256, 16));
  run_transfer(bench, make_command(TO_DMEM, 0x1000, 131072 - 256, 17));
  run_transfer(bench, make_command(TO_GAMMA, 0x1000, 2048 - 32, 2));
  run_transfer(bench, make_command(TO_GAMMA, 0x1000, 2048 - 32, 3));
  run_transfer(bench, make_command(FROM_DMEM, 0x1000, 131072 - 16, 1));
  run_transfer(bench, make_command(FROM_DMEM, 0x1000, 0xfffffff0u, 2));
  Command unaligned = make_command(TO_DMEM, 0x100f, 0x20f, 0);
  unaligned.length = 3 * 16 + 15;
  run_transfer(bench, unaligned);
}

// soft reset in the middle of a burst, then a transfer in the first cycle after it ends
void reset_in_burst(Bench& bench, int direction, int hold_cycles) {
  bench.pace = Pace();
  bench.pace.r = 60;
  bench.pace.w = 40;
  bench.pace.b = 50;
  Command command = make_command(direction, 0x70000f00u, 0x100, direction == TO_GAMMA ? 100 : 120);
  bench.begin_transfer_observation();
  bench.watchdog_start = bench.cycle;
  int finishes = bench.finishes;
  bench.command = command;
  bench.start = true;
  bench.tick();
  bench.start = false;
  bool reached = bench.run_until([&] {
    if (direction == FROM_DMEM) return bench.write_burst_open() && bench.dmem_pending();
    return bench.read_burst_open() && bench.outstanding_reads() >= 2;
  });
  bench.expect(reached, "%s: no open burst to reset in", direction_name(direction));
  bench.dma_reset = true;
  bench.run(hold_cycles);
  bench.dma_reset = false;
  bool drained = bench.run_until([&] { return !bench.draining && !bench.busy; });
  bench.expect(drained, "drain did not finish");
  bench.expect(bench.finishes == finishes, "finish pulse for a transfer ended by the soft reset");
  bench.expect(bench.slave_idle(), "system memory traffic left after the drain");
  if (direction == FROM_DMEM)
    bench.expect(bench.zero_strobe_beats > 0, "no W beat was sent with wstrb zero");

  bench.pace = random_pace(bench);
  Command next = make_command(direction == FROM_DMEM ? TO_DMEM : FROM_DMEM, 0x71000000u, 0x3000, 33);
  run_transfer(bench, next);
}

void test_reset_mid_burst(Bench& bench) {
  for (int direction = 0; direction < 4; direction++) reset_in_burst(bench, direction, 1);
  for (int direction = 0; direction < 4; direction++) reset_in_burst(bench, direction, 12);
}

// soft reset at four phases after W beat 17 to 30 of a slow write
void test_reset_slow_write(Bench& bench) {
  const uint32_t internal = 0x9000;
  const uint32_t system = 0x71000000u;
  const uint32_t beats = 128;
  int with_zero_strobes = 0;
  for (uint32_t taken = 17; taken <= 30; taken++)
    for (int delay = 0; delay < 4; delay++) {
      bench.pace = Pace();
      bench.pace.w = 25;
      Snapshot before = take_snapshot(bench);
      uint64_t zero_before = bench.zero_strobe_beats;
      bench.begin_transfer_observation();
      bench.watchdog_start = bench.cycle;
      int finishes = bench.finishes;
      bench.command = make_command(FROM_DMEM, system, internal, beats);
      bench.start = true;
      bench.tick();
      bench.start = false;
      bool reached = bench.run_until([&] { return bench.w_beats_taken == taken; });
      bench.expect(reached, "W beat %u never taken", taken);
      bench.run(delay);
      bench.dma_reset = true;
      bench.run(2);
      bench.dma_reset = false;
      bench.expect(bench.run_until([&] { return !bench.draining && !bench.busy; }), "drain did not finish");
      bench.expect(bench.finishes == finishes, "finish pulse for a transfer ended by the soft reset");
      bench.expect(bench.slave_idle(), "system memory traffic left after the drain");
      if (bench.zero_strobe_beats > zero_before) with_zero_strobes++;

      // every beat written before the reset holds its own data-memory beat
      for (uint32_t beat = 0; beat < beats; beat++) {
        uint32_t address = system + 16 * beat;
        auto written = bench.system_written.find(address);
        if (written == bench.system_written.end()) continue;
        auto old = before.system_written.find(address);
        if (old != before.system_written.end() && old->second == written->second) continue;
        if (written->second != before.dmem[internal / 16 + beat]) {
          bench.error("reset after W beat %u: system beat 0x%08x holds wrong data", taken, address);
          break;
        }
      }

      // a stale beat left in the buffer would show up in the next transfer
      bench.pace = random_pace(bench);
      run_transfer(bench, make_command(FROM_DMEM, 0x72000ff0u, 0xa000, 17));
    }
  bench.expect(with_zero_strobes > 0, "no placement left W beats owed to send with wstrb zero");
  std::printf("  placements with W beats sent with wstrb zero: %d of 56\n", with_zero_strobes);
}

void test_reset_at_start(Bench& bench) {
  // soft reset while idle, and in the check cycle of a transfer
  bench.pace = Pace();
  bench.dma_reset = true;
  bench.run(3);
  bench.dma_reset = false;
  bench.run_until([&] { return !bench.draining; });
  run_transfer(bench, make_command(TO_GAMMA, 0x1000, 0, 8));
  bench.begin_transfer_observation();
  int finishes = bench.finishes;
  bench.command = make_command(TO_DMEM, 0x2000, 0, 8);
  bench.start = true;
  bench.tick();
  bench.start = false;
  bench.dma_reset = true;
  bench.tick();
  bench.dma_reset = false;
  bench.run_until([&] { return !bench.draining && !bench.busy; });
  bench.expect(bench.finishes == finishes, "finish pulse after a reset in the check cycle");
  bench.expect(bench.reads_seen.empty(), "AR after a reset in the check cycle");
  run_transfer(bench, make_command(TO_DMEM, 0x2000, 0, 8));
}

void test_random(Bench& bench, int transfers, bool resets) {
  for (int n = 0; n < transfers; n++) {
    bench.pace = random_pace(bench);
    int direction = int(bench.rng() % 4);
    uint32_t beats = bench.rng() % 8 == 0 ? uint32_t(bench.rng() % 400) : uint32_t(bench.rng() % 40);
    uint32_t limit = internal_beats(direction);
    beats = std::min(beats, limit);
    uint32_t internal = 16 * uint32_t(bench.rng() % (limit - beats + 1));
    if (bench.rng() % 20 == 0) internal += 16 * limit / 2;
    uint32_t system = uint32_t(bench.rng()) & ~15u;
    if (bench.rng() % 2) system = (system & ~4095u) | (4096 - 16 * uint32_t(1 + bench.rng() % 20));
    Command command = make_command(direction, system, internal | uint32_t(bench.rng() % 16), beats);
    command.length |= uint32_t(bench.rng() % 16);
    bench.halted = bench.rng() % 10 != 0;
    if (bench.rng() % 6 == 0) {
      if (direction == FROM_DMEM) {
        bench.write_errors[uint32_t(bench.rng() % 8)] = bench.rng() % 2 ? SLVERR : DECERR;
      } else {
        bench.read_errors[uint32_t(bench.rng() % (beats + 1))] = bench.rng() % 2 ? SLVERR : DECERR;
      }
    }
    if (resets && bench.rng() % 5 == 0) {
      bench.begin_transfer_observation();
      bench.watchdog_start = bench.cycle;
      int finishes = bench.finishes;
      bench.command = command;
      bench.start = true;
      bench.tick();
      bench.start = false;
      int delay = int(bench.rng() % (20 + 4 * beats));
      for (int i = 0; i < delay && bench.busy; i++) bench.tick();
      // a finish in the first cycle of the reset was decided before it
      bench.dma_reset = true;
      bench.tick();
      int finished_early = bench.finishes - finishes;
      bench.run(int(bench.rng() % 8));
      bench.dma_reset = false;
      bench.expect(bench.run_until([&] { return !bench.draining && !bench.busy; }), "drain did not finish");
      bench.expect(bench.finishes <= finishes + finished_early, "finish pulse after the soft reset");
      bench.expect(bench.slave_idle(), "system memory traffic left after the drain");
    } else {
      run_transfer(bench, command);
    }
    bench.read_errors.clear();
    bench.write_errors.clear();
    bench.halted = true;
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  Bench bench(context.get());

  using Test = std::function<void(Bench&)>;
  std::vector<std::pair<std::string, Test>> tests = {
      {"lengths in every direction", test_lengths},
      {"long transfers", test_long},
      {"4 KB crossings", test_page_crossing},
      {"four reads outstanding", test_four_reads},
      {"read error responses", test_read_errors},
      {"write error responses", test_write_errors},
      {"start while busy", test_start_while_busy},
      {"halt and range checks", test_start_checks},
      {"system range checks", test_system_range},
      {"shadow write timing", test_shadow_timing},
      {"soft reset in mid-burst", test_reset_mid_burst},
      {"soft reset idle and at start", test_reset_at_start},
  };
  for (int seed = 1; seed <= 4; seed++)
    tests.push_back({"random seed " + std::to_string(seed), [](Bench& b) { test_random(b, 150, false); }});
  for (int seed = 5; seed <= 8; seed++)
    tests.push_back({"random with resets seed " + std::to_string(seed), [](Bench& b) { test_random(b, 150, true); }});
  tests.push_back({"soft reset in a slow write", test_reset_slow_write});

  int passed = 0, failed = 0;
  uint64_t seed = 1;
  for (auto& [name, body] : tests) {
    std::printf("%s\n", name.c_str());
    bench.errors.clear();
    bench.rng.seed(seed);
    bench.salt = seed++;
    bench.system_written.clear();
    bench.fill_internal();
    bench.read_errors.clear();
    bench.write_errors.clear();
    bench.halted = true;
    bool aborted = false;
    try {
      bench.system_reset();
      bench.watchdog_start = bench.cycle;
      body(bench);
    } catch (const std::exception& exception) {
      aborted = true;
      bench.error("aborted: %s", exception.what());
    }
    if (context->gotError()) {
      bench.error("assertion failed in the design");
      context->gotError(false);
      context->gotFinish(false);
    }
    bool ok = bench.errors.empty() && !aborted;
    std::printf("- %s: %s (%zu errors)\n", ok ? "pass" : "FAIL", name.c_str(), bench.errors.size());
    (ok ? passed : failed)++;
  }

  std::printf("\nmaximum reads outstanding seen: %u (limit %u)\n", bench.max_reads_total, kMaxReads);
  std::printf("beats written: %llu, W beats with wstrb zero: %llu\n", (unsigned long long)bench.beats_moved,
              (unsigned long long)bench.zero_strobe_beats);
  std::printf("dma: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
