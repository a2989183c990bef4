#include "fbd_axi_memory.h"

#include <algorithm>
#include <cstdio>

#include "Vfbd_top.h"
#include "fbd_bench.h"

namespace fbd {
namespace tb {

namespace {

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

}  // namespace

std::vector<std::pair<uint32_t, int>> dma_bursts(uint32_t address, uint32_t beats) {
  std::vector<std::pair<uint32_t, int>> bursts;
  address &= ~15u;
  while (beats > 0) {
    uint32_t to_boundary = (0x1000u - (address & 0xfffu)) / AXI_BEAT_BYTES;
    uint32_t length = std::min({beats, static_cast<uint32_t>(DMA_MAX_BURST), to_boundary});
    bursts.push_back({address, static_cast<int>(length)});
    address += length * AXI_BEAT_BYTES;
    beats -= length;
  }
  return bursts;
}

// contents

uint8_t AxiMemory::fill(uint32_t address) {
  uint32_t mixed = address * 0x9e3779b1u;
  return static_cast<uint8_t>((mixed >> 24) ^ (address >> 4));
}

void AxiMemory::store(uint32_t address, const std::vector<uint8_t> &bytes) {
  for (size_t index = 0; index < bytes.size(); ++index) {
    uint32_t byte = address + static_cast<uint32_t>(index);
    auto found = beats_.find(byte >> 4);
    if (found == beats_.end()) {
      std::array<uint8_t, AXI_BEAT_BYTES> beat;
      for (int k = 0; k < AXI_BEAT_BYTES; ++k) beat[static_cast<size_t>(k)] = fill((byte & ~15u) + static_cast<uint32_t>(k));
      found = beats_.emplace(byte >> 4, beat).first;
    }
    found->second[byte & 15] = bytes[index];
  }
}

std::vector<uint8_t> AxiMemory::load(uint32_t address, size_t count) const {
  std::vector<uint8_t> bytes(count);
  for (size_t index = 0; index < count; ++index) {
    uint32_t byte = address + static_cast<uint32_t>(index);
    auto found = beats_.find(byte >> 4);
    bytes[index] = found == beats_.end() ? fill(byte) : found->second[byte & 15];
  }
  return bytes;
}

void AxiMemory::store_word(uint32_t address, uint32_t value) {
  store(address, {static_cast<uint8_t>(value), static_cast<uint8_t>(value >> 8), static_cast<uint8_t>(value >> 16),
                  static_cast<uint8_t>(value >> 24)});
}

uint32_t AxiMemory::load_word(uint32_t address) const {
  std::vector<uint8_t> bytes = load(address, 4);
  return uint32_t{bytes[0]} | (uint32_t{bytes[1]} << 8) | (uint32_t{bytes[2]} << 16) | (uint32_t{bytes[3]} << 24);
}

void AxiMemory::set_error_window(uint32_t first, uint32_t last, int response, bool reads, bool writes) {
  error_first_ = first;
  error_last_ = last;
  error_response_ = response;
  error_reads_ = reads;
  error_writes_ = writes;
}

int AxiMemory::response_for(uint32_t address, bool write) const {
  bool armed = write ? error_writes_ : error_reads_;
  if (armed && address >= error_first_ && address < error_last_) return error_response_;
  return AXI_RESP_OKAY;
}

void AxiMemory::clear_counters() {
  int reads = counters_.reads_outstanding;
  int writes = counters_.writes_outstanding;
  counters_ = AxiCounters();
  counters_.reads_outstanding = reads;
  counters_.writes_outstanding = writes;
  bursts_.clear();
  write_beats_.clear();
  read_beat_cycles_.clear();
  first_error_address_ = 0xffffffffu;
  first_error_cycle_ = 0;
}

bool AxiMemory::idle() const { return reads_.empty() && writes_.empty() && responses_.empty() && !r_valid_ && !b_valid_; }

void AxiMemory::fail(const std::string &message) { bench_.fail("system memory: " + message); }

uint64_t AxiMemory::delay(int bound) {
  return bound > 0 ? bench_.random(static_cast<uint32_t>(bound) + 1) : 0;
}

// Transfers in flight are dropped at rst_n, as the master forgets them too. Contents stay.
void AxiMemory::reset_state() {
  reads_.clear();
  writes_.clear();
  responses_.clear();
  counters_.reads_outstanding = 0;
  counters_.writes_outstanding = 0;
  r_valid_ = b_valid_ = false;
  aw_held_ = Request();
  ar_held_ = Request();
  w_held_ = DataBeat();
  out_of_reset_ = 0;
}

// master rules

bool AxiMemory::same(const Request &a, const Request &b) {
  return a.address == b.address && a.length == b.length && a.size == b.size && a.burst == b.burst && a.id == b.id;
}

void AxiMemory::check_request(const Request &request, bool write) {
  const char *channel = write ? "AW" : "AR";
  std::string where = std::string(channel) + " at " + hex(request.address);
  if (request.id != 0) fail(where + ": ID " + std::to_string(request.id) + ", 0 expected");
  if (request.burst != AXI_BURST_INCR) fail(where + ": burst type " + std::to_string(request.burst) + ", INCR expected");
  if (request.size != AXI_BEAT_SIZE) fail(where + ": size " + std::to_string(request.size) + ", 16-byte beats expected");
  if (request.address & (AXI_BEAT_BYTES - 1)) fail(where + ": not aligned to a beat");
  if (request.length + 1 > DMA_MAX_BURST)
    fail(where + ": " + std::to_string(request.length + 1) + " beats, at most " + std::to_string(DMA_MAX_BURST));
  uint32_t offset = request.address & 0xfffu;
  if (offset + static_cast<uint32_t>(request.length + 1) * AXI_BEAT_BYTES > 0x1000u)
    fail(where + ": " + std::to_string(request.length + 1) + " beats cross a 4 KB boundary");
}

void AxiMemory::check_held(const char *channel, bool was_waiting, bool unchanged, bool valid) {
  if (!was_waiting) return;
  if (!valid)
    fail(std::string(channel) + " valid dropped before its handshake");
  else if (!unchanged)
    fail(std::string(channel) + " payload changed while waiting for ready");
}

// Low in reset and in the synchronizer cycles after it, then high in every cycle, soft resets included.
void AxiMemory::check_ready(bool rready, bool bready) {
  if (in_reset_) {
    if (rready || bready) fail("rready or bready high while rst_n is asserted");
    return;
  }
  bool settled = out_of_reset_ >= AXI_READY_DELAY;
  if (settled && (!rready || !bready))
    fail(std::string(rready ? "bready" : "rready") + " low " + std::to_string(out_of_reset_) +
         " cycles after rst_n was released");
  if (!settled && (rready || bready))
    fail(std::string(rready ? "rready" : "bready") + " high " + std::to_string(out_of_reset_) +
         " cycles after rst_n was released, still inside the reset synchronizer");
}

void AxiMemory::attach_beat(const WriteBeat &beat) {
  WriteBurst *target = nullptr;
  for (WriteBurst &burst : writes_) {
    if (!burst.data_done) {
      target = &burst;
      break;
    }
  }
  if (!target) {
    fail("W beat with no accepted AW waiting for data");
    return;
  }
  int index = static_cast<int>(target->beats.size());
  if (beat.last != (index == target->length))
    fail(std::string(beat.last ? "wlast early" : "wlast missing") + " on beat " + std::to_string(index) +
         " of the burst at " + hex(target->address) + " of " + std::to_string(target->length + 1) + " beats");
  if (index > 0 && target->beats.back().strobe == 0 && beat.strobe != 0)
    fail("W beat " + std::to_string(index) + " of the burst at " + hex(target->address) +
         " has wstrb set after a beat with wstrb zero");
  target->beats.push_back(beat);
  if (beat.last || index >= target->length) target->data_done = true;
}

void AxiMemory::complete_writes() {
  while (!writes_.empty() && writes_.front().data_done) {
    WriteBurst &burst = writes_.front();
    int code = AXI_RESP_OKAY;
    for (size_t index = 0; index < burst.beats.size(); ++index) {
      uint32_t address = burst.address + static_cast<uint32_t>(index) * AXI_BEAT_BYTES;
      int beat_code = response_for(address, true);
      if (beat_code != AXI_RESP_OKAY) {
        if (code == AXI_RESP_OKAY && first_error_address_ == 0xffffffffu) first_error_address_ = burst.address;
        code = beat_code;
      }
    }
    // a burst answered with an error writes nothing
    for (size_t index = 0; index < burst.beats.size() && code == AXI_RESP_OKAY; ++index) {
      uint32_t address = burst.address + static_cast<uint32_t>(index) * AXI_BEAT_BYTES;
      const WriteBeat &beat = burst.beats[index];
      for (int byte = 0; byte < AXI_BEAT_BYTES; ++byte) {
        if (!((beat.strobe >> byte) & 1)) continue;
        store(address + static_cast<uint32_t>(byte), {beat.data[static_cast<size_t>(byte)]});
      }
    }
    if (code != AXI_RESP_OKAY) ++counters_.error_responses;
    bursts_[burst.record].response = code;
    responses_.push_back(Response{burst.record, burst.id, code, bench_.cycle() + delay(timing_.write_latency)});
    writes_.pop_front();
  }
}

// ports

void AxiMemory::drive() {
  Vfbd_top &top = bench_.top();
  // three draws every cycle, in this order, whatever the traffic, so the other agents see the same sequence
  bool aw_ready = bench_.chance(timing_.aw_ready_percent);
  bool w_ready = bench_.chance(timing_.w_ready_percent);
  bool ar_ready = bench_.chance(timing_.ar_ready_percent);

  bool was_in_reset = in_reset_;
  in_reset_ = bench_.in_reset();
  if (in_reset_) reset_state();
  else if (!was_in_reset) ++out_of_reset_;
  aw_ready_ = aw_ready && !in_reset_;
  w_ready_ = w_ready && !in_reset_;
  ar_ready_ = ar_ready && !in_reset_;

  if (!in_reset_ && !r_valid_ && !reads_.empty() && reads_.front().due <= bench_.cycle() &&
      bench_.cycle() >= read_hold_) {
    const ReadBurst &burst = reads_.front();
    uint32_t address = burst.address + static_cast<uint32_t>(burst.beat) * AXI_BEAT_BYTES;
    std::vector<uint8_t> bytes = load(address, AXI_BEAT_BYTES);
    for (int word = 0; word < 4; ++word) {
      size_t base = static_cast<size_t>(4 * word);
      r_data_[static_cast<size_t>(word)] = uint32_t{bytes[base]} | (uint32_t{bytes[base + 1]} << 8) |
                                           (uint32_t{bytes[base + 2]} << 16) | (uint32_t{bytes[base + 3]} << 24);
    }
    r_code_ = response_for(address, false);
    if (r_code_ != AXI_RESP_OKAY) {
      // the data of a failing beat is garbage, so a master that keeps it is caught by the contents
      for (uint32_t &word : r_data_) word = ~word;
      if (first_error_address_ == 0xffffffffu) first_error_address_ = address;
      ++counters_.error_responses;
      bursts_[burst.record].response = r_code_;
    }
    r_id_ = burst.id;
    r_last_ = burst.beat == burst.length;
    r_valid_ = true;
  }
  if (!in_reset_ && !b_valid_ && !responses_.empty() && responses_.front().due <= bench_.cycle()) {
    b_code_ = responses_.front().code;
    b_id_ = responses_.front().id;
    b_valid_ = true;
  }

  top.m_axi_awready = aw_ready_;
  top.m_axi_wready = w_ready_;
  top.m_axi_arready = ar_ready_;
  top.m_axi_rvalid = r_valid_;
  top.m_axi_rid = r_valid_ ? static_cast<uint8_t>(r_id_) : 0;
  top.m_axi_rresp = r_valid_ ? static_cast<uint8_t>(r_code_) : 0;
  top.m_axi_rlast = r_valid_ && r_last_;
  for (int word = 0; word < 4; ++word) top.m_axi_rdata[word] = r_valid_ ? r_data_[static_cast<size_t>(word)] : 0;
  top.m_axi_bvalid = b_valid_;
  top.m_axi_bid = b_valid_ ? static_cast<uint8_t>(b_id_) : 0;
  top.m_axi_bresp = b_valid_ ? static_cast<uint8_t>(b_code_) : 0;
}

void AxiMemory::sample() {
  Vfbd_top &top = bench_.top();
  Request aw;
  aw.valid = top.m_axi_awvalid;
  aw.address = top.m_axi_awaddr;
  aw.length = top.m_axi_awlen;
  aw.size = top.m_axi_awsize;
  aw.burst = top.m_axi_awburst;
  aw.id = top.m_axi_awid;
  Request ar;
  ar.valid = top.m_axi_arvalid;
  ar.address = top.m_axi_araddr;
  ar.length = top.m_axi_arlen;
  ar.size = top.m_axi_arsize;
  ar.burst = top.m_axi_arburst;
  ar.id = top.m_axi_arid;
  DataBeat w;
  w.valid = top.m_axi_wvalid;
  for (int word = 0; word < 4; ++word) w.words[static_cast<size_t>(word)] = top.m_axi_wdata[word];
  w.strobe = top.m_axi_wstrb;
  w.last = top.m_axi_wlast;

  aw_fire_ = ar_fire_ = w_fire_ = r_fire_ = b_fire_ = false;
  check_ready(top.m_axi_rready, top.m_axi_bready);
  if (in_reset_) {
    if (aw.valid || ar.valid || w.valid) fail("AR, AW or W valid while rst_n is asserted");
    return;
  }
  if (expect_idle_ && (aw.valid || w.valid || ar.valid)) fail("AR, AW or W valid with no transfer started");

  check_held("AW", aw_held_.valid, aw.valid && same(aw, aw_held_), aw.valid);
  check_held("AR", ar_held_.valid, ar.valid && same(ar, ar_held_), ar.valid);
  check_held("W", w_held_.valid,
             w.valid && w.words == w_held_.words && w.strobe == w_held_.strobe && w.last == w_held_.last, w.valid);

  // bursts count as outstanding from the cycle their valid rises
  uint64_t now = bench_.cycle();
  if (ar.valid && !ar_held_.valid) {
    ar_offer_ = now;
    if (counters_.reads_outstanding >= DMA_MAX_READS)
      fail("AR offered with " + std::to_string(counters_.reads_outstanding) + " read bursts outstanding");
  }
  if (aw.valid && !aw_held_.valid) {
    aw_offer_ = now;
    if (counters_.writes_outstanding >= DMA_MAX_WRITES)
      fail("AW offered with " + std::to_string(counters_.writes_outstanding) + " write bursts outstanding");
  }
  if (w.valid && !w_held_.valid) {
    w_offer_ = now;
    bool owed = std::any_of(writes_.begin(), writes_.end(), [](const WriteBurst &burst) { return !burst.data_done; });
    if (!owed) fail("W offered before its AW was accepted");
  }

  aw_fire_ = aw.valid && aw_ready_;
  ar_fire_ = ar.valid && ar_ready_;
  w_fire_ = w.valid && w_ready_;
  r_fire_ = r_valid_ && top.m_axi_rready;
  b_fire_ = b_valid_ && top.m_axi_bready;
  aw_ = aw;
  ar_ = ar;
  w_ = w;
  aw_held_ = aw;
  aw_held_.valid = aw.valid && !aw_ready_;
  ar_held_ = ar;
  ar_held_.valid = ar.valid && !ar_ready_;
  w_held_ = w;
  w_held_.valid = w.valid && !w_ready_;

  if (aw_fire_) check_request(aw, true);
  if (ar_fire_) check_request(ar, false);
  if (w_fire_ && w.strobe != 0xffff && (w.strobe != 0 || !drain_))
    fail("wstrb " + hex(w.strobe) + (drain_ ? " is neither full nor empty" : " is not full outside a DMA soft reset"));
}

void AxiMemory::update() {
  if (in_reset_) return;
  uint64_t now = bench_.cycle();
  uint64_t cycle = now - 1;

  if (ar_fire_) {
    bursts_.push_back(AxiBurst{false, ar_.address, ar_.length + 1, ar_.id, AXI_RESP_OKAY, ar_offer_, cycle, 0});
    reads_.push_back(ReadBurst{bursts_.size() - 1, ar_.address, ar_.length, ar_.id, 0,
                               now + delay(timing_.read_latency)});
    ++counters_.read_bursts;
    counters_.max_reads_outstanding = std::max(counters_.max_reads_outstanding, ++counters_.reads_outstanding);
  }
  if (r_fire_) {
    ReadBurst &burst = reads_.front();
    ++counters_.read_beats;
    read_beat_cycles_.push_back(cycle);
    if (r_code_ != AXI_RESP_OKAY && first_error_cycle_ == 0) first_error_cycle_ = cycle;
    r_valid_ = false;
    if (burst.beat == burst.length) {
      bursts_[burst.record].finish_cycle = cycle;
      reads_.pop_front();
      --counters_.reads_outstanding;
    } else {
      ++burst.beat;
      burst.due = now + delay(timing_.read_gap);
    }
  }

  if (aw_fire_) {
    bursts_.push_back(AxiBurst{true, aw_.address, aw_.length + 1, aw_.id, AXI_RESP_OKAY, aw_offer_, cycle, 0});
    WriteBurst burst;
    burst.record = bursts_.size() - 1;
    burst.address = aw_.address;
    burst.length = aw_.length;
    burst.id = aw_.id;
    writes_.push_back(burst);
    ++counters_.write_bursts;
    counters_.max_writes_outstanding = std::max(counters_.max_writes_outstanding, ++counters_.writes_outstanding);
  }
  if (w_fire_) {
    WriteBeat beat;
    for (int byte = 0; byte < AXI_BEAT_BYTES; ++byte)
      beat.data[static_cast<size_t>(byte)] = static_cast<uint8_t>(w_.words[static_cast<size_t>(byte / 4)] >> (8 * (byte % 4)));
    beat.strobe = w_.strobe;
    beat.last = w_.last;
    attach_beat(beat);
    write_beats_.push_back(AxiWriteBeat{w_.strobe, w_offer_, cycle});
    ++counters_.write_beats;
    if (w_.strobe == 0) ++counters_.zero_strobe_beats;
  }
  complete_writes();

  if (b_fire_) {
    if (b_code_ != AXI_RESP_OKAY && first_error_cycle_ == 0) first_error_cycle_ = cycle;
    bursts_[responses_.front().record].finish_cycle = cycle;
    responses_.pop_front();
    --counters_.writes_outstanding;
    b_valid_ = false;
  }
}

// dma traffic

DmaTraffic::DmaTraffic(Bench &bench, uint32_t system_base) : bench_(bench), system_base_(system_base) {}

void DmaTraffic::own(uint32_t first, uint32_t last) { ranges_.push_back({first & ~15u, last & ~15u}); }

void DmaTraffic::set_directions(bool into, bool out_of) {
  into_ = into;
  out_of_ = out_of;
}

void DmaTraffic::initialize() {
  bench_.memory.set_expect_idle(false);
  for (const auto &range : ranges_) {
    DmaCommand command;
    command.direction = DMA_TO_DMEM;
    command.source = system_base_ + range.first;
    command.destination = range.first;
    command.length = range.second - range.first;
    launch(command);
    bench_.host.wait(op_);
    uint32_t status = 0;
    bench_.tick_until(
        [&] {
          status = bench_.host.read(CSR_DMA_STATUS);
          return !(status & DMA_BUSY);
        },
        20 * command.length + 20000, "the DMA fill of the traffic range");
    finish(status);
  }
  transfers_ = 0;
  beats_ = 0;
  busy_cycles_ = 0;
}

void DmaTraffic::start(int percent) {
  percent_ = percent;
  running_ = true;
  previous_tick_ = bench_.on_tick;
  bench_.on_tick = [this] {
    if (previous_tick_) previous_tick_();
    tick();
  };
}

void DmaTraffic::stop() {
  running_ = false;
  bench_.tick_until([&] { return state_ == State::Idle; }, 100000, "the last DMA transfer of the traffic");
  bench_.on_tick = previous_tick_;
}

std::string DmaTraffic::summary() const {
  char text[128];
  std::snprintf(text, sizeof text, "%zu DMA transfers, %llu beats, busy %llu cycles", transfers_,
                static_cast<unsigned long long>(beats_), static_cast<unsigned long long>(busy_cycles_));
  return text;
}

DmaCommand DmaTraffic::pick() {
  const auto &range = ranges_[bench_.random(static_cast<uint32_t>(ranges_.size()))];
  uint32_t range_beats = (range.second - range.first) / AXI_BEAT_BYTES;
  uint32_t beats = 1 + bench_.random(std::min<uint32_t>(range_beats, static_cast<uint32_t>(max_beats_)));
  uint32_t internal = range.first + AXI_BEAT_BYTES * bench_.random(range_beats - beats + 1);
  // system addresses a few beats either side of a 4 KB boundary, in separate areas for each direction
  DmaCommand command;
  command.direction = into_ && (!out_of_ || bench_.chance(50)) ? DMA_TO_DMEM : DMA_FROM_DMEM;
  uint32_t page = 0x1000u * (1 + bench_.random(8));
  uint32_t system = system_base_ + (command.direction == DMA_TO_DMEM ? 0x100000u : 0x200000u) + page -
                    AXI_BEAT_BYTES * bench_.random(24);
  command.length = beats * AXI_BEAT_BYTES;
  command.source = command.direction == DMA_TO_DMEM ? system : internal;
  command.destination = command.direction == DMA_TO_DMEM ? internal : system;
  return command;
}

void DmaTraffic::launch(const DmaCommand &command) {
  command_ = command;
  bench_.host.post_write(CSR_DMA_SRC, command.source);
  bench_.host.post_write(CSR_DMA_DST, command.destination);
  bench_.host.post_write(CSR_DMA_LENGTH, command.length);
  op_ = bench_.host.post_write(CSR_DMA_CTRL, dma_ctrl(command.direction));
  started_ = bench_.cycle();
  state_ = State::Starting;
}

void DmaTraffic::tick() {
  switch (state_) {
    case State::Idle:
      if (running_ && bench_.chance(percent_)) launch(pick());
      break;
    case State::Starting:
      if (op_->done) {
        op_ = bench_.host.post_read(CSR_DMA_STATUS);
        state_ = State::Polling;
      }
      break;
    case State::Polling:
      if (!op_->done) break;
      if (op_->read_data & DMA_BUSY) {
        op_ = bench_.host.post_read(CSR_DMA_STATUS);
        break;
      }
      finish(op_->read_data);
      break;
  }
}

void DmaTraffic::finish(uint32_t status) {
  state_ = State::Idle;
  op_.reset();
  busy_cycles_ += bench_.cycle() - started_;
  ++transfers_;
  beats_ += command_.length / AXI_BEAT_BYTES;
  if (status != DMA_DONE) {
    bench_.fail("DMA traffic: DMA_STATUS " + hex(status) + " after the transfer from " + hex(command_.source) +
                " to " + hex(command_.destination) + " of " + std::to_string(command_.length) + " bytes, " +
                hex(DMA_DONE) + " expected");
    return;
  }
  if (!bench_.memory.idle()) bench_.fail("DMA traffic: system memory still busy after DONE");
  if (command_.direction == DMA_TO_DMEM) {
    std::vector<uint8_t> bytes = bench_.memory.load(command_.source, command_.length);
    for (uint32_t index = 0; index < command_.length; ++index) shadow_[command_.destination + index] = bytes[index];
    return;
  }
  std::vector<uint8_t> bytes = bench_.memory.load(command_.destination, command_.length);
  for (uint32_t index = 0; index < command_.length; ++index) {
    if (bytes[index] != shadow_[command_.source + index]) {
      bench_.fail("DMA traffic: system byte " + hex(command_.destination + index) + " is " + hex(bytes[index]) +
                  ", data-memory byte " + hex(command_.source + index) + " holds " +
                  hex(shadow_[command_.source + index]));
      return;
    }
  }
}

void DmaTraffic::verify() {
  for (const auto &range : ranges_) {
    for (uint32_t address = range.first; address < range.second; address += 4) {
      uint32_t expected = 0;
      for (uint32_t k = 0; k < 4; ++k) expected |= static_cast<uint32_t>(shadow_[address + k]) << (8 * k);
      uint32_t seen = bench_.host.read(enc::HOST_DMEM_BASE + address);
      if (seen != expected) {
        bench_.fail("DMA traffic: data-memory word " + hex(address) + " is " + hex(seen) + ", " + hex(expected) +
                    " expected");
        return;
      }
    }
  }
}

}  // namespace tb
}  // namespace fbd
