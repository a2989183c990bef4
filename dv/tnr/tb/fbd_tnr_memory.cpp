#include "fbd_tnr_memory.h"

#include <algorithm>

#include "Vfbd_tnr_top.h"
#include "fbd_tnr_bench.h"

namespace fbd {
namespace tnr {
namespace tb {

AxiMemory::AxiMemory(Bench &bench) : bench_(bench) {
  for (int byte = 0; byte < BEAT_BYTES; ++byte) fill_[static_cast<size_t>(byte)] = static_cast<uint8_t>(0xa5 ^ (byte * 17));
  error_rule_ = [](uint32_t, bool) { return false; };
  decode_error_rule_ = [](uint32_t, bool) { return false; };
}

bool AxiMemory::first_error(bool write, uint32_t &address) const {
  address = write ? write_error_address_ : read_error_address_;
  return write ? write_error_seen_ : read_error_seen_;
}

void AxiMemory::clear_first_error(bool read, bool write) {
  if (read) read_error_seen_ = false;
  if (write) write_error_seen_ = false;
}

void AxiMemory::forbid_requests(bool forbid) {
  if (forbid) {
    if (!forbid_requests_) forbid_cycle_ = bench_.cycle();
    forbid_requests_ = true;
    release_pending_ = false;
  } else if (forbid_requests_) {
    release_pending_ = true;
  }
}

std::array<uint8_t, BEAT_BYTES> AxiMemory::read_beat(uint32_t address) const {
  auto found = beats_.find(address & ~15u);
  return found == beats_.end() ? fill_ : found->second;
}

bool AxiMemory::idle() const {
  return reads_.empty() && writes_.empty() && responses_.empty() && !r_valid_ && !b_valid_;
}

void AxiMemory::open_drain() {
  draining_ = true;
  for (WriteBurst &burst : writes_) {
    burst.drainable = true;
    bursts_[burst.record].drained = true;
  }
  for (const Response &response : responses_) bursts_[response.record].drained = true;
  for (const ReadBurst &burst : reads_) bursts_[burst.record].drained = true;
}

void AxiMemory::fail(const std::string &message) { bench_.fail("m_axi: " + message); }

bool AxiMemory::same(const Request &a, const Request &b) {
  return a.address == b.address && a.length == b.length && a.size == b.size && a.burst == b.burst && a.id == b.id;
}

// rst_n drops every transfer in flight, the contents stay
void AxiMemory::reset_state() {
  reads_.clear();
  writes_.clear();
  responses_.clear();
  reads_outstanding_ = 0;
  r_valid_ = b_valid_ = false;
  ar_held_ = Request();
  aw_held_ = Request();
  w_held_ = DataBeat();
  forbid_requests_ = release_pending_ = draining_ = false;
  read_error_seen_ = write_error_seen_ = false;
}

void AxiMemory::check_request(const Request &request, const char *channel) {
  std::string where = std::string(channel) + " at " + hex(request.address);
  int beats = request.length + 1;
  if (request.id != 0) fail(where + ": ID " + std::to_string(request.id) + ", 0 expected");
  if (request.burst != AXI_BURST_INCR) fail(where + ": burst type " + std::to_string(request.burst) + ", INCR expected");
  if (request.size != AXI_SIZE_16_BYTES) fail(where + ": size " + std::to_string(request.size) + ", 4 expected");
  if (request.address & 15u) fail(where + ": not aligned to a beat");
  if (beats > AXI_BURST_BEATS_MAX) fail(where + ": " + std::to_string(beats) + " beats, at most 16");
  if ((request.address & 0xfffu) + static_cast<uint32_t>(beats) * BEAT_BYTES > 0x1000u)
    fail(where + ": " + std::to_string(beats) + " beats cross a 4 KB boundary");
}

void AxiMemory::check_held(const char *channel, bool was_waiting, bool valid, bool unchanged) {
  if (!was_waiting) return;
  if (!valid)
    fail(std::string(channel) + " valid dropped before its handshake");
  else if (!unchanged)
    fail(std::string(channel) + " payload changed while waiting for ready");
}

void AxiMemory::drive() {
  Vfbd_tnr_top &top = bench_.top();
  uint64_t now = bench_.cycle();

  // the same draws every cycle, so the traffic does not shift the other agents' random sequences
  bool ar_ready = bench_.chance(timing_.ar_ready_percent);
  bool aw_ready = bench_.chance(timing_.aw_ready_percent);
  bool w_ready = bench_.chance(timing_.w_ready_percent);
  bool r_gap = bench_.chance(timing_.r_gap_percent);
  int gap_length = 1 + static_cast<int>(bench_.random(4));

  in_reset_ = bench_.in_reset();
  if (in_reset_) reset_state();

  bool data_owed = !writes_.empty();
  ar_ready_ = ar_ready && !in_reset_;
  aw_ready_ = aw_ready && !in_reset_;
  w_ready_ = w_ready && !in_reset_ && data_owed;

  // random gaps between the beats of a burst
  if (r_gap && !r_valid_ && !reads_.empty() && reads_.front().beat > 0 && reads_.front().due <= now)
    reads_.front().due = now + static_cast<uint64_t>(gap_length);
  if (!in_reset_ && !r_valid_ && !reads_.empty() && reads_.front().due <= now) {
    ReadBurst &burst = reads_.front();
    const BusBurst &record = bursts_[burst.record];
    uint32_t address = record.address + static_cast<uint32_t>(burst.beat) * BEAT_BYTES;
    if (record.error) {
      for (int container = 0; container < CONTAINERS; ++container) {
        r_bytes_[static_cast<size_t>(2 * container)] = static_cast<uint8_t>(ERROR_READ_PATTERN);
        r_bytes_[static_cast<size_t>(2 * container + 1)] = static_cast<uint8_t>(ERROR_READ_PATTERN >> 8);
      }
      r_code_ = record.decode ? AXI_DECERR : AXI_SLVERR;
    } else {
      r_bytes_ = read_beat(address);
      r_code_ = AXI_OKAY;
    }
    r_last_ = burst.beat + 1 == record.beats;
    r_valid_ = true;
  }
  if (!in_reset_ && !b_valid_ && !responses_.empty() && responses_.front().due <= now) {
    const BusBurst &record = bursts_[responses_.front().record];
    b_code_ = record.error ? (record.decode ? AXI_DECERR : AXI_SLVERR) : AXI_OKAY;
    b_valid_ = true;
  }

  top.m_axi_arready = ar_ready_;
  top.m_axi_awready = aw_ready_;
  top.m_axi_wready = w_ready_;
  top.m_axi_rvalid = r_valid_;
  top.m_axi_rid = 0;
  top.m_axi_rresp = r_valid_ ? static_cast<uint8_t>(r_code_) : 0;
  top.m_axi_rlast = r_valid_ && r_last_;
  for (int word = 0; word < 4; ++word) {
    uint32_t value = 0;
    for (int byte = 0; byte < 4; ++byte)
      value |= static_cast<uint32_t>(r_bytes_[static_cast<size_t>(4 * word + byte)]) << (8 * byte);
    top.m_axi_rdata[word] = r_valid_ ? value : 0;
  }
  top.m_axi_bvalid = b_valid_;
  top.m_axi_bid = 0;
  top.m_axi_bresp = b_valid_ ? static_cast<uint8_t>(b_code_) : 0;
}

void AxiMemory::sample() {
  Vfbd_tnr_top &top = bench_.top();
  Request ar;
  ar.valid = top.m_axi_arvalid;
  ar.address = top.m_axi_araddr;
  ar.length = top.m_axi_arlen;
  ar.size = top.m_axi_arsize;
  ar.burst = top.m_axi_arburst;
  ar.id = top.m_axi_arid;
  Request aw;
  aw.valid = top.m_axi_awvalid;
  aw.address = top.m_axi_awaddr;
  aw.length = top.m_axi_awlen;
  aw.size = top.m_axi_awsize;
  aw.burst = top.m_axi_awburst;
  aw.id = top.m_axi_awid;
  DataBeat w;
  w.valid = top.m_axi_wvalid;
  for (int word = 0; word < 4; ++word) {
    uint32_t value = top.m_axi_wdata[word];
    for (int byte = 0; byte < 4; ++byte)
      w.bytes[static_cast<size_t>(4 * word + byte)] = static_cast<uint8_t>(value >> (8 * byte));
  }
  w.strobe = top.m_axi_wstrb;
  w.last = top.m_axi_wlast;

  ar_fire_ = aw_fire_ = w_fire_ = r_fire_ = b_fire_ = false;
  if (in_reset_) {
    if (ar.valid || aw.valid || w.valid) fail("AR, AW or W valid while rst_n is asserted");
    return;
  }

  uint64_t now = bench_.cycle();
  if (ar.valid && !ar_held_.valid) ar_offer_cycle_ = now;
  if (aw.valid && !aw_held_.valid) aw_offer_cycle_ = now;
  if (w.valid && !w_held_.valid) w_offer_cycle_ = now;
  check_held("AR", ar_held_.valid, ar.valid, same(ar, ar_held_));
  check_held("AW", aw_held_.valid, aw.valid, same(aw, aw_held_));
  check_held("W", w_held_.valid, w.valid,
             w.bytes == w_held_.bytes && w.strobe == w_held_.strobe && w.last == w_held_.last);
  if (r_valid_ && !top.m_axi_rready) fail("rready low with a read beat on offer");

  ar_fire_ = ar.valid && ar_ready_;
  aw_fire_ = aw.valid && aw_ready_;
  w_fire_ = w.valid && w_ready_;
  r_fire_ = r_valid_ && top.m_axi_rready;
  b_fire_ = b_valid_ && top.m_axi_bready;
  ar_ = ar;
  aw_ = aw;
  w_ = w;
  ar_held_ = ar;
  ar_held_.valid = ar.valid && !ar_ready_;
  aw_held_ = aw;
  aw_held_.valid = aw.valid && !aw_ready_;
  w_held_ = w;
  w_held_.valid = w.valid && !w_ready_;

  if (ar_fire_) check_request(ar, "AR");
  if (aw_fire_) check_request(aw, "AW");
  // a request or W beat already on offer when the soft reset began must be held, so only a new one is wrong
  if (forbid_requests_) {
    if (ar_fire_ && ar_offer_cycle_ >= forbid_cycle_)
      fail("AR at " + hex(ar.address) + " first offered during a soft reset");
    if (aw_fire_ && aw_offer_cycle_ >= forbid_cycle_)
      fail("AW at " + hex(aw.address) + " first offered during a soft reset");
    if (w_fire_ && w.strobe != 0 && w_offer_cycle_ >= forbid_cycle_)
      fail("W beat with wstrb " + hex(w.strobe) + " first offered during a soft reset");
  }
  if (w_fire_ && w.strobe != 0xffff) {
    bool drained = !writes_.empty() && writes_.front().drainable && w.strobe == 0;
    if (drained)
      ++drained_beats_;
    else
      fail("wstrb " + hex(w.strobe) + ", all strobes expected");
  }
}

void AxiMemory::update() {
  if (in_reset_) return;
  uint64_t now = bench_.cycle();
  uint64_t cycle = now - 1;

  if (ar_fire_) {
    BusBurst record;
    record.address = ar_.address;
    record.beats = ar_.length + 1;
    record.error = error_rule_(ar_.address, false);
    record.decode = record.error && decode_error_rule_(ar_.address, false);
    record.drained = draining_;
    record.accept_cycle = cycle;
    bursts_.push_back(record);
    int spread = timing_.read_spread;
    int latency = timing_.read_latency + (spread > 0 ? bench_.uniform(-spread, spread) : 0);
    uint64_t due = std::max(now + static_cast<uint64_t>(std::max(1, latency)), last_read_due_);
    last_read_due_ = due;
    reads_.push_back(ReadBurst{bursts_.size() - 1, 0, due});
    ++reads_outstanding_;
    max_reads_outstanding_ = std::max(max_reads_outstanding_, reads_outstanding_);
    if (reads_outstanding_ > AXI_READS_OUTSTANDING_MAX)
      fail("AR at " + hex(ar_.address) + " makes " + std::to_string(reads_outstanding_) +
           " reads outstanding, at most 12");
    if (on_read) on_read(record);
  }
  if (r_fire_) {
    ReadBurst &burst = reads_.front();
    const BusBurst &fired = bursts_[burst.record];
    if (fired.error && !fired.drained && !read_error_seen_) {
      read_error_seen_ = true;
      read_error_address_ = fired.address;
    }
    r_valid_ = false;
    if (++burst.beat == bursts_[burst.record].beats) {
      bursts_[burst.record].done_cycle = cycle;
      reads_.pop_front();
      --reads_outstanding_;
    }
  }

  if (aw_fire_) {
    BusBurst record;
    record.write = true;
    record.address = aw_.address;
    record.beats = aw_.length + 1;
    record.error = error_rule_(aw_.address, true);
    record.decode = record.error && decode_error_rule_(aw_.address, true);
    record.drained = draining_;
    record.accept_cycle = cycle;
    bursts_.push_back(record);
    writes_.push_back(WriteBurst{bursts_.size() - 1, {}, draining_});
  }
  if (w_fire_) {
    if (writes_.empty()) {
      fail("W beat with no AW waiting for data");
    } else {
      WriteBurst &burst = writes_.front();
      const BusBurst &record = bursts_[burst.record];
      int index = static_cast<int>(burst.beats.size());
      bool last = index + 1 == record.beats;
      if (w_.last != last)
        fail(std::string(w_.last ? "wlast early" : "wlast missing") + " on beat " + std::to_string(index) +
             " of the write at " + hex(record.address) + " of " + std::to_string(record.beats) + " beats");
      if (!burst.beats.empty() && burst.beats.back().strobe == 0 && w_.strobe != 0)
        fail("W beat " + std::to_string(index) + " of the write at " + hex(record.address) +
             " has strobes after a drained beat");
      burst.beats.push_back(w_);
      if (last) {
        uint64_t latency = static_cast<uint64_t>(timing_.write_latency > 0 ? bench_.uniform(1, timing_.write_latency) : 1);
        responses_.push_back(Response{burst.record, std::move(burst.beats), now + latency});
        writes_.pop_front();
      }
    }
  }

  // a write lands when its response is taken, so a read that overtakes its own line's write sees old data
  if (b_fire_) {
    Response &response = responses_.front();
    BusBurst &record = bursts_[response.record];
    record.done_cycle = cycle;
    if (record.error && !record.drained && !write_error_seen_) {
      write_error_seen_ = true;
      write_error_address_ = record.address;
    }
    if (!record.error) {
      for (size_t index = 0; index < response.beats.size(); ++index)
        if (response.beats[index].strobe != 0)
          beats_[record.address + static_cast<uint32_t>(index) * BEAT_BYTES] = response.beats[index].bytes;
    }
    b_valid_ = false;
    BusBurst done = record;
    responses_.pop_front();
    if (on_write) on_write(done);
  }

  if (release_pending_ && idle()) {
    release_pending_ = false;
    forbid_requests_ = false;
    draining_ = false;
    soft_reset_exit_cycle_ = now;
  }
}

}  // namespace tb
}  // namespace tnr
}  // namespace fbd
