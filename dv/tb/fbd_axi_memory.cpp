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
  first_error_address_ = 0xffffffffu;
}

bool AxiMemory::idle() const { return reads_.empty() && writes_.empty() && responses_.empty(); }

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
}

// master rules

bool AxiMemory::same(const Request &a, const Request &b) {
  return a.address == b.address && a.length == b.length && a.size == b.size && a.burst == b.burst && a.id == b.id;
}

void AxiMemory::check_request(const Request &request, bool write) {
  const char *channel = write ? "AW" : "AR";
  std::string where = std::string(channel) + " at " + hex(request.address);
  if (request.burst != AXI_BURST_INCR) fail(where + ": burst type " + std::to_string(request.burst) + ", INCR expected");
  if (request.size != AXI_BEAT_SIZE) fail(where + ": size " + std::to_string(request.size) + ", 16-byte beats expected");
  if (request.address & (AXI_BEAT_BYTES - 1)) fail(where + ": not aligned to a beat");
  if (request.length + 1 > max_burst_)
    fail(where + ": " + std::to_string(request.length + 1) + " beats, at most " + std::to_string(max_burst_));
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

void AxiMemory::check_beats(WriteBurst &burst) {
  for (size_t index = 0; index < burst.beats.size(); ++index) {
    bool final_beat = static_cast<int>(index) == burst.length;
    if (static_cast<int>(index) > burst.length) {
      fail("W beat " + std::to_string(index) + " past the end of the burst at " + hex(burst.address));
      break;
    }
    if (burst.beats[index].last != final_beat) {
      fail(std::string(burst.beats[index].last ? "wlast early" : "wlast missing") + " on beat " +
           std::to_string(index) + " of the burst at " + hex(burst.address) + " of " +
           std::to_string(burst.length + 1) + " beats");
      break;
    }
  }
  if (!burst.data_done && static_cast<int>(burst.beats.size()) > burst.length) burst.data_done = true;
}

void AxiMemory::attach_address(size_t record, const Request &request) {
  WriteBurst *target = nullptr;
  for (WriteBurst &burst : writes_) {
    if (!burst.has_address) {
      target = &burst;
      break;
    }
  }
  if (!target) {
    writes_.emplace_back();
    target = &writes_.back();
  }
  target->has_address = true;
  target->record = record;
  target->address = request.address;
  target->length = request.length;
  target->id = request.id;
  check_beats(*target);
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
    writes_.emplace_back();
    target = &writes_.back();
  }
  size_t before = target->beats.size();
  target->beats.push_back(beat);
  if (beat.last) target->data_done = true;
  if (target->has_address) {
    // only the new beat needs a look
    int index = static_cast<int>(before);
    if (index > target->length) {
      fail("W beat " + std::to_string(index) + " past the end of the burst at " + hex(target->address));
    } else if (beat.last != (index == target->length)) {
      fail(std::string(beat.last ? "wlast early" : "wlast missing") + " on beat " + std::to_string(index) +
           " of the burst at " + hex(target->address) + " of " + std::to_string(target->length + 1) + " beats");
    }
    if (index >= target->length) target->data_done = true;
  }
}

void AxiMemory::complete_writes() {
  while (!writes_.empty() && writes_.front().has_address && writes_.front().data_done) {
    WriteBurst &burst = writes_.front();
    int code = AXI_RESP_OKAY;
    for (size_t index = 0; index < burst.beats.size(); ++index) {
      uint32_t address = burst.address + static_cast<uint32_t>(index) * AXI_BEAT_BYTES;
      int beat_code = response_for(address, true);
      if (beat_code != AXI_RESP_OKAY) {
        if (code == AXI_RESP_OKAY && first_error_address_ == 0xffffffffu) first_error_address_ = burst.address;
        code = beat_code;
        continue;
      }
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

  in_reset_ = bench_.in_reset();
  if (in_reset_) reset_state();
  aw_ready_ = aw_ready && !in_reset_;
  w_ready_ = w_ready && !in_reset_;
  ar_ready_ = ar_ready && !in_reset_;

  if (!in_reset_ && !r_valid_ && !reads_.empty() && reads_.front().due <= bench_.cycle()) {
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
  bool rready = top.m_axi_rready;
  bool bready = top.m_axi_bready;

  aw_fire_ = ar_fire_ = w_fire_ = r_fire_ = b_fire_ = false;
  if (in_reset_) {
    if (aw.valid || ar.valid || w.valid) fail("AR, AW or W valid while rst_n is asserted");
    return;
  }
  if (expect_idle_) {
    if (aw.valid || w.valid || ar.valid) fail("master left idle");
    if (!bready || !rready) fail("bready or rready low on an idle master");
  }

  check_held("AW", aw_held_.valid,
             aw.valid && same(aw, aw_held_),
             aw.valid);
  check_held("AR", ar_held_.valid,
             ar.valid && same(ar, ar_held_),
             ar.valid);
  check_held("W", w_held_.valid,
             w.valid && w.words == w_held_.words && w.strobe == w_held_.strobe && w.last == w_held_.last, w.valid);

  aw_fire_ = aw.valid && aw_ready_;
  ar_fire_ = ar.valid && ar_ready_;
  w_fire_ = w.valid && w_ready_;
  r_fire_ = r_valid_ && rready;
  b_fire_ = b_valid_ && bready;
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
  if (w_fire_ && w.strobe != 0xffff && w.strobe != 0)
    fail("wstrb " + hex(w.strobe) + " is neither full nor empty");
}

void AxiMemory::update() {
  if (in_reset_) return;
  uint64_t now = bench_.cycle();
  uint64_t cycle = now - 1;

  if (ar_fire_) {
    bursts_.push_back(AxiBurst{false, ar_.address, ar_.length + 1, ar_.id, AXI_RESP_OKAY, cycle, 0});
    reads_.push_back(ReadBurst{bursts_.size() - 1, ar_.address, ar_.length, ar_.id, 0,
                               now + delay(timing_.read_latency)});
    ++counters_.read_bursts;
    counters_.max_reads_outstanding = std::max(counters_.max_reads_outstanding, ++counters_.reads_outstanding);
  }
  if (r_fire_) {
    ReadBurst &burst = reads_.front();
    ++counters_.read_beats;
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
    bursts_.push_back(AxiBurst{true, aw_.address, aw_.length + 1, aw_.id, AXI_RESP_OKAY, cycle, 0});
    attach_address(bursts_.size() - 1, aw_);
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
    ++counters_.write_beats;
    if (w_.strobe == 0) ++counters_.zero_strobe_beats;
  }
  complete_writes();

  if (b_fire_) {
    bursts_[responses_.front().record].finish_cycle = cycle;
    responses_.pop_front();
    --counters_.writes_outstanding;
    b_valid_ = false;
  }
}

}  // namespace tb
}  // namespace fbd
