#include <array>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vfbd_dmem.h"
#include "verilated.h"
#include "../../coverage/fbd_coverage.h"

namespace {

constexpr int kLanes = TB_LANES;
constexpr int kVectorWords = kLanes / 2;
constexpr uint32_t kVectorBytes = 2 * kLanes;
constexpr uint32_t kSyncBase = 0x1f000;
constexpr uint32_t kDmemWords = 0x20000 / 4;
constexpr int kRequesters = 3;
constexpr int kScalar = 0;
constexpr int kDma = 1;
constexpr int kHost = 2;
constexpr int kMaxReported = 12;

// fields of mem_req_t, wdata in the low bits
constexpr int kAddrLsb = 512;
constexpr int kSizeLsb = 529;
constexpr int kOpLsb = 531;

enum Op { kRead = 0, kWrite = 1, kTas = 2, kFaa = 3 };
enum Size { kWord = 0, kBeat = 1, kVector = 2 };
enum Phase { kIdle, kWait, kAccess, kLoaded, kModify, kStore, kRespond };

const char* const kNames[kRequesters] = {"scalar", "dma", "host"};

struct Request {
  int op = kRead;
  int size = kWord;
  uint32_t addr = 0;
  std::array<uint32_t, 16> wdata{};
};

bool is_atomic(const Request& request) { return request.op == kTas || request.op == kFaa; }

// words of data memory that an access covers
std::vector<uint32_t> footprint(const Request& request) {
  std::vector<uint32_t> words;
  const uint32_t word = request.addr >> 2;
  int count = 1;
  if (request.size == kBeat) count = 4;
  if (request.size == kVector) count = kVectorWords;
  const uint32_t first = word & ~static_cast<uint32_t>(count - 1);
  for (int i = 0; i < count; i++) words.push_back(first + i);
  return words;
}

uint32_t banks_of(const Request& request) {
  uint32_t banks = 0;
  for (uint32_t word : footprint(request)) banks |= 1u << ((word >> 1) & 7);
  return banks;
}

int bound_of(int requester, const Request& request) {
  const bool window = request.addr >= kSyncBase;
  const bool read = request.op == kRead;
  if (is_atomic(request)) return 18;
  if (window && requester == kDma) return read ? 19 : 18;
  if (window) return read ? 15 : 14;
  return read ? 7 : 6;
}

struct Slot {
  Phase phase = kIdle;
  Request request;
  uint64_t transfer = 0;
  bool promoted = false;
  uint32_t old_word = 0;
  uint32_t new_word = 0;
  bool old_known = false;
  std::array<uint32_t, 16> rdata{};
  std::array<bool, 16> rdata_known{};
};

struct Outputs {
  std::array<bool, kRequesters> ready{};
  std::array<bool, kRequesters> rsp_valid{};
  bool core_idle = false;
};

// The arbiter as the data memory chapter describes it, one call of step() per cycle.
class ArbiterModel {
 public:
  std::vector<uint32_t> memory = std::vector<uint32_t>(kDmemWords, 0);
  std::vector<bool> known = std::vector<bool>(kDmemWords, false);
  std::array<Slot, kRequesters> slot;
  std::array<bool, kRequesters> entry_valid{};
  std::array<uint32_t, kRequesters> entry_word{};
  int pointer = kScalar;
  int first_load = kScalar;
  uint64_t cycle = 0;

  void reset() {
    for (auto& s : slot) s = Slot{};
    entry_valid.fill(false);
    pointer = kScalar;
    first_load = kScalar;
  }

  Outputs outputs(bool core_reset, bool dma_reset) const {
    Outputs out;
    const bool in_reset[kRequesters] = {core_reset, dma_reset, false};
    for (int r = 0; r < kRequesters; r++) {
      out.ready[r] = slot[r].phase == kIdle && !in_reset[r];
      out.rsp_valid[r] = slot[r].phase == kRespond && !in_reset[r];
    }
    out.core_idle = slot[kScalar].phase == kIdle;
    return out;
  }

  void step(const std::array<bool, kRequesters>& transfer, const std::array<Request, kRequesters>& request) {
    Phase start[kRequesters];
    for (int r = 0; r < kRequesters; r++) start[r] = slot[r].phase;
    const auto held_entry = entry_valid;
    const auto held_word = entry_word;
    std::array<bool, kRequesters> granted{};
    std::array<bool, kRequesters> clear_entry{};
    uint32_t taken = 0;
    const int store_order[2] = {first_load, first_load == kScalar ? kHost : kScalar};

    auto grant_store = [&](int r) {
      const uint32_t word = slot[r].request.addr >> 2;
      memory[word] = slot[r].new_word;
      known[word] = slot[r].old_known || slot[r].request.op == kTas;
      taken |= banks_of(slot[r].request);
      clear_entry[r] = true;
      slot[r].phase = kRespond;
    };

    for (int r : store_order) {
      if (start[r] == kStore && slot[r].promoted && !(banks_of(slot[r].request) & taken)) grant_store(r);
    }

    for (int k = 0; k < kRequesters; k++) {
      const int r = (pointer + k) % kRequesters;
      if (start[r] != kWait) continue;
      const Request& req = slot[r].request;
      bool blocked = (banks_of(req) & taken) != 0;
      for (uint32_t word : footprint(req)) {
        for (int e = 0; e < kRequesters; e++) {
          if (held_entry[e] && held_word[e] == word) blocked = true;
        }
      }
      if (is_atomic(req)) {
        for (int i = 0; i < kRequesters; i++) {
          if (i == r || start[i] != kWait || slot[i].transfer >= slot[r].transfer) continue;
          for (uint32_t word : footprint(slot[i].request)) {
            if (word == req.addr >> 2) blocked = true;
          }
        }
      }
      if (blocked) continue;

      granted[r] = true;
      taken |= banks_of(req);
      const auto words = footprint(req);
      if (req.op == kRead) {
        const uint32_t first_lane = (req.addr >> 2) - words.front();
        for (size_t i = 0; i < words.size(); i++) {
          const size_t lane = req.size == kWord ? (i == first_lane ? 0 : 16) : i;
          if (lane >= 16) continue;
          slot[r].rdata[lane] = memory[words[i]];
          slot[r].rdata_known[lane] = known[words[i]];
        }
        slot[r].phase = kAccess;
      } else if (req.op == kWrite) {
        for (size_t i = 0; i < words.size(); i++) {
          memory[words[i]] = req.size == kWord ? req.wdata[0] : req.wdata[i];
          known[words[i]] = true;
        }
        slot[r].phase = kRespond;
      } else {
        const uint32_t word = req.addr >> 2;
        slot[r].old_word = memory[word];
        slot[r].old_known = known[word];
        slot[r].new_word = req.op == kTas ? 1u : memory[word] + req.wdata[0];
        entry_valid[r] = true;
        entry_word[r] = word;
        const int other = r == kScalar ? kHost : kScalar;
        const Phase other_phase = slot[other].phase;
        first_load = (other_phase == kLoaded || other_phase == kModify || other_phase == kStore) ? other : r;
        slot[r].phase = kLoaded;
      }
    }

    for (int r : store_order) {
      if (start[r] != kStore || slot[r].promoted) continue;
      if (!(banks_of(slot[r].request) & taken)) {
        grant_store(r);
      } else {
        slot[r].promoted = true;
      }
    }

    int last = -1;
    for (int k = 0; k < kRequesters; k++) {
      const int r = (pointer + k) % kRequesters;
      if (granted[r]) last = r;
    }
    if (last >= 0) {
      int next = (last + 1) % kRequesters;
      for (int k = 2; k >= 1; k--) {
        const int r = (last + k) % kRequesters;
        if (start[r] == kWait && !granted[r]) next = r;
      }
      pointer = next;
    }

    for (int r = 0; r < kRequesters; r++) {
      if (clear_entry[r]) entry_valid[r] = false;
      switch (start[r]) {
        case kRespond: slot[r].phase = kIdle; break;
        case kAccess: slot[r].phase = kRespond; break;
        case kLoaded: slot[r].phase = kModify; break;
        case kModify:
          slot[r].phase = kStore;
          slot[r].promoted = false;
          break;
        default: break;
      }
      if (transfer[r]) {
        slot[r] = Slot{};
        slot[r].phase = kWait;
        slot[r].request = request[r];
        slot[r].transfer = cycle;
      }
    }
    cycle++;
  }
};

struct Event {
  int requester;
  uint64_t cycle;
  uint32_t word;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : top_(new Vfbd_dmem{context}) {}
  ~Bench() {
    top_->final();
    fbd::write_coverage(top_->contextp());
  }

  std::unique_ptr<Vfbd_dmem> top_;
  ArbiterModel model;
  std::array<bool, kRequesters> valid{};
  std::array<Request, kRequesters> request{};
  bool core_reset = false;
  bool dma_reset = false;
  int passed = 0;
  int failed = 0;
  int reported = 0;
  uint64_t cycle = 0;
  std::vector<Event> responses;
  std::array<int, kRequesters> worst{};

  void fail(const std::string& what) {
    failed++;
    if (reported++ < kMaxReported) std::printf("FAIL cycle %llu: %s\n", (unsigned long long)cycle, what.c_str());
  }

  void check(bool ok, const std::string& what) {
    if (ok) passed++;
    else fail(what);
  }

  static void put(VlWide<17>& bus, int lsb, int width, uint32_t value) {
    for (int i = 0; i < width; i++) {
      const int bit = lsb + i;
      const uint32_t mask = 1u << (bit % 32);
      if ((value >> i) & 1) bus[bit / 32] |= mask;
      else bus[bit / 32] &= ~mask;
    }
  }

  static void drive(VlWide<17>& bus, const Request& req) {
    for (int i = 0; i < 17; i++) bus[i] = 0;
    for (int i = 0; i < 16; i++) bus[i] = req.wdata[i];
    put(bus, kAddrLsb, 17, req.addr);
    put(bus, kSizeLsb, 2, req.size);
    put(bus, kOpLsb, 2, req.op);
  }

  void hard_reset() {
    top_->rst_n = 0;
    top_->test_mode = 0;
    top_->clk = 0;
    valid.fill(false);
    core_reset = false;
    dma_reset = false;
    apply();
    top_->eval();
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    top_->rst_n = 1;
    top_->eval();
    model.reset();
    cycle = 0;
    model.cycle = 0;
    responses.clear();
  }

  void apply() {
    top_->scalar_dmem_req_valid = valid[kScalar];
    top_->dma_dmem_req_valid = valid[kDma];
    top_->host_dmem_req_valid = valid[kHost];
    drive(top_->scalar_dmem_req, request[kScalar]);
    drive(top_->dma_dmem_req, request[kDma]);
    drive(top_->host_dmem_req, request[kHost]);
    top_->host_dmem_core_reset = core_reset;
    top_->host_dmem_dma_reset = dma_reset;
  }

  const VlWide<16>& rsp_of(int r) const {
    if (r == kScalar) return top_->dmem_scalar_rsp;
    if (r == kDma) return top_->dmem_dma_rsp;
    return top_->dmem_host_rsp;
  }

  // one clock: drive, compare the outputs of the cycle, then step both
  std::array<bool, kRequesters> tick() {
    apply();
    top_->eval();
    const Outputs expected = model.outputs(core_reset, dma_reset);
    const bool ready[kRequesters] = {top_->dmem_scalar_req_ready != 0, top_->dmem_dma_req_ready != 0,
                                     top_->dmem_host_req_ready != 0};
    const bool rsp_valid[kRequesters] = {top_->dmem_scalar_rsp_valid != 0, top_->dmem_dma_rsp_valid != 0,
                                         top_->dmem_host_rsp_valid != 0};
    std::array<bool, kRequesters> transfer{};
    for (int r = 0; r < kRequesters; r++) {
      check(ready[r] == expected.ready[r], std::string(kNames[r]) + " ready");
      check(rsp_valid[r] == expected.rsp_valid[r], std::string(kNames[r]) + " response valid");
      transfer[r] = valid[r] && expected.ready[r];
      const Slot& s = model.slot[r];
      if (s.phase == kRespond) {
        const int latency = static_cast<int>(cycle - s.transfer) + 1;
        worst[r] = std::max(worst[r], latency);
        check(latency <= bound_of(r, s.request), std::string(kNames[r]) + " within bound");
      }
      if (!(rsp_valid[r] && expected.rsp_valid[r])) continue;
      const VlWide<16>& rsp = rsp_of(r);
      responses.push_back(Event{r, cycle, rsp[0]});
      if (is_atomic(s.request)) {
        if (s.old_known) check(rsp[0] == s.old_word, std::string(kNames[r]) + " atomic old word");
      } else if (s.request.op == kRead) {
        const int lanes = s.request.size == kWord ? 1 : s.request.size == kBeat ? 4 : kVectorWords;
        for (int lane = 0; lane < lanes; lane++) {
          if (!s.rdata_known[lane]) continue;
          char text[96];
          std::snprintf(text, sizeof text, "%s read data word %d: got %08x expected %08x", kNames[r], lane,
                        rsp[lane], s.rdata[lane]);
          check(rsp[lane] == s.rdata[lane], text);
        }
      }
    }
    check((top_->dmem_host_core_idle != 0) == expected.core_idle, "core idle");

    model.step(transfer, request);
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    cycle++;
    return transfer;
  }

  // a request presented for exactly one cycle, which must be its transfer cycle
  void present(int r, const Request& req) {
    valid[r] = true;
    request[r] = req;
  }

  void settle(int cycles) {
    for (int i = 0; i < cycles; i++) {
      const auto transfer = tick();
      for (int r = 0; r < kRequesters; r++) {
        if (valid[r] && !transfer[r]) fail(std::string(kNames[r]) + " request not transferred when presented");
        valid[r] = false;
      }
    }
  }

  bool response_at(int r, uint64_t at, uint32_t word, bool check_word = true) {
    for (const Event& event : responses) {
      if (event.requester == r && event.cycle == at) return !check_word || event.word == word;
    }
    return false;
  }

  bool response_before(int r, uint64_t at) {
    for (const Event& event : responses) {
      if (event.requester == r && event.cycle < at) return true;
    }
    return false;
  }
};

Request word_request(int op, uint32_t addr, uint32_t data = 0) {
  Request req;
  req.op = op;
  req.size = kWord;
  req.addr = addr;
  req.wdata.fill(data);
  return req;
}

Request beat_request(int op, uint32_t addr, uint32_t seed = 0) {
  Request req;
  req.op = op;
  req.size = kBeat;
  req.addr = addr;
  for (int i = 0; i < 16; i++) req.wdata[i] = i < 4 ? seed + 0x101u * i : 0;
  return req;
}

Request vector_request(int op, uint32_t addr, uint32_t seed = 0) {
  Request req;
  req.op = op;
  req.size = kVector;
  req.addr = addr;
  for (int i = 0; i < 16; i++) req.wdata[i] = i < kVectorWords ? seed ^ (0x01010101u * i) : 0;
  return req;
}

constexpr uint32_t kW0 = kSyncBase;
constexpr uint32_t kW1 = kSyncBase + 4;
constexpr uint32_t kW0Initial = 0x10;
constexpr uint32_t kW1Initial = 0x20;

// write both window words through the host, then start the case from rst_n
void prepare(Bench& bench) {
  bench.hard_reset();
  bench.present(kHost, word_request(kWrite, kW0, kW0Initial));
  bench.settle(4);
  bench.present(kHost, word_request(kWrite, kW1, kW1Initial));
  bench.settle(4);
  bench.hard_reset();
}

void case_atomic_pair(Bench& b) {
  prepare(b);
  b.present(kScalar, word_request(kFaa, kW0, 3));
  b.settle(1);
  b.present(kHost, word_request(kFaa, kW0, 5));
  b.settle(12);
  b.check(b.response_at(kScalar, 5, kW0Initial), "atomic pair: scalar response in cycle 5 with the initial value");
  b.check(b.response_at(kHost, 9, kW0Initial + 3), "atomic pair: host response in cycle 9 with the scalar's new value");
  b.present(kHost, word_request(kRead, kW0));
  const uint64_t at = b.cycle + 3;
  b.settle(6);
  b.check(b.response_at(kHost, at, kW0Initial + 8), "atomic pair: W0 ends as the initial value plus both addends");
}

void case_core_reset(Bench& b) {
  prepare(b);
  b.present(kScalar, vector_request(kRead, 0x100));
  std::array<bool, 8> idle{};
  for (uint64_t c = 0; c < 8; c++) {
    b.core_reset = c >= 2 && c < 4;
    if (c == 4) b.present(kScalar, vector_request(kRead, 0x200));
    b.top_->host_dmem_core_reset = b.core_reset;
    b.apply();
    b.top_->eval();
    idle[c] = b.top_->dmem_host_core_idle;
    b.settle(1);
  }
  b.check(!b.response_at(kScalar, 3, 0, false), "core reset: no scalar response in cycle 3");
  b.check(idle[0] && !idle[1] && !idle[2] && !idle[3] && idle[4], "core reset: idle low in cycles 1 to 3 and high in 4");
  b.check(b.response_at(kScalar, 7, 0, false), "core reset: request in the first cycle after release answered in 7");
}

void case_spin(Bench& b) {
  prepare(b);
  b.present(kScalar, word_request(kTas, kW0));
  b.present(kDma, beat_request(kWrite, kSyncBase, 0x7700));
  b.settle(3);
  b.present(kHost, word_request(kFaa, kW1, 1));
  int scalar_sent = 1;
  int host_sent = 1;
  for (int c = 3; c < 40; c++) {
    b.settle(1);
    for (int r : {kScalar, kHost}) {
      if (b.response_at(r, b.cycle - 1, 0, false) && (r == kScalar ? scalar_sent : host_sent) < 4) {
        b.present(r, r == kScalar ? word_request(kTas, kW0) : word_request(kFaa, kW1, 1));
        (r == kScalar ? scalar_sent : host_sent)++;
      }
    }
  }
  b.settle(20);
  b.check(b.response_at(kScalar, 5, kW0Initial), "spin: scalar response in cycle 5 with the initial value");
  b.check(b.response_at(kDma, 6, 0, false), "spin: dma write granted in 5, response in 6");
  b.check(b.response_at(kHost, 10, 0x7700 + 0x101), "spin: host load phase in 6 returns the dma value of W1");
}

void case_two_stores(Bench& b) {
  prepare(b);
  b.present(kScalar, word_request(kFaa, kW0, 1));
  b.present(kHost, word_request(kFaa, kW1, 1));
  b.settle(3);
  b.present(kDma, beat_request(kRead, 0x000));
  b.settle(10);
  b.check(b.response_at(kDma, 6, 0, false), "two stores: dma response in cycle 6");
  b.check(b.response_at(kScalar, 6, kW0Initial), "two stores: scalar response in cycle 6 with the initial value");
  b.check(b.response_at(kHost, 7, kW1Initial), "two stores: host response in cycle 7 with the initial value");
}

void case_three_reads(Bench& b) {
  prepare(b);
  b.present(kScalar, vector_request(kRead, 0x400));
  b.present(kDma, beat_request(kRead, kSyncBase));
  b.present(kHost, word_request(kRead, 0x404));
  b.settle(8);
  b.check(b.response_at(kScalar, 3, 0, false), "three reads: scalar response in cycle 3");
  b.check(b.response_at(kDma, 4, kW0Initial), "three reads: dma response in cycle 4");
  b.check(b.response_at(kHost, 5, 0, false), "three reads: host response in cycle 5 (six cycles)");
}

void case_window_read(Bench& b) {
  prepare(b);
  b.present(kScalar, word_request(kTas, kW0));
  b.present(kDma, beat_request(kRead, kSyncBase));
  b.present(kHost, word_request(kRead, kW0));
  b.settle(10);
  b.check(b.response_at(kScalar, 5, kW0Initial), "window read: scalar response in cycle 5");
  b.check(b.response_at(kDma, 7, 1), "window read: dma granted in 5, returns 1 in W0");
  b.check(b.response_at(kHost, 8, 1), "window read: host response in cycle 8 with 1");
}

// random legal traffic on a few rows so that requests collide often
Request random_request(std::mt19937& rng, int r) {
  auto pick = [&](uint32_t n) { return static_cast<uint32_t>(rng() % n); };
  const uint32_t plain_row = pick(3) * 64;
  const uint32_t sync_word = kSyncBase + pick(2) * 64 + pick(16) * 4;
  Request req;
  for (auto& w : req.wdata) w = rng();
  if (r == kScalar) {
    switch (pick(7)) {
      case 0: req = word_request(kRead, plain_row + pick(16) * 4); break;
      case 1: req = word_request(kWrite, plain_row + pick(16) * 4, rng()); break;
      case 2: req = vector_request(kRead, plain_row + pick(64 / kVectorBytes) * kVectorBytes); break;
      case 3: req = vector_request(kWrite, plain_row + pick(64 / kVectorBytes) * kVectorBytes, rng()); break;
      case 4: req = word_request(pick(2) ? kRead : kWrite, sync_word, rng()); break;
      case 5: req = word_request(kTas, sync_word); break;
      default: req = word_request(kFaa, sync_word, rng() % 7); break;
    }
  } else if (r == kDma) {
    const uint32_t base = pick(2) ? sync_word : plain_row + pick(16) * 4;
    req = beat_request(pick(2) ? kRead : kWrite, base & ~15u, rng());
  } else {
    switch (pick(4)) {
      case 0: req = word_request(kRead, pick(2) ? sync_word : plain_row + pick(16) * 4); break;
      case 1: req = word_request(kWrite, pick(2) ? sync_word : plain_row + pick(16) * 4, rng()); break;
      case 2: req = word_request(kTas, sync_word); break;
      default: req = word_request(kFaa, sync_word, rng() % 5); break;
    }
  }
  return req;
}

void random_traffic(Bench& b, uint32_t seed, int cycles) {
  std::mt19937 rng(seed);
  b.hard_reset();
  std::array<int, kRequesters> rate = {70, 50, 60};
  for (int c = 0; c < cycles; c++) {
    if (c % 2000 == 0) rate = {static_cast<int>(rng() % 100), static_cast<int>(rng() % 100),
                               static_cast<int>(rng() % 100)};
    // the core leaves its reset only while the arbiter holds nothing of it
    if (!b.core_reset && rng() % 400 == 0) b.core_reset = true;
    else if (b.core_reset && b.model.slot[kScalar].phase == kIdle && rng() % 4 == 0) b.core_reset = false;
    if (!b.dma_reset && rng() % 500 == 0) b.dma_reset = true;
    else if (b.dma_reset && rng() % 8 == 0) b.dma_reset = false;
    for (int r = 0; r < kRequesters; r++) {
      if (!b.valid[r] && static_cast<int>(rng() % 100) < rate[r]) {
        b.valid[r] = true;
        b.request[r] = random_request(rng, r);
      }
    }
    const auto transfer = b.tick();
    for (int r = 0; r < kRequesters; r++) {
      if (transfer[r]) b.valid[r] = false;
    }
  }
  b.valid.fill(false);
  b.core_reset = false;
  b.dma_reset = false;
  for (int c = 0; c < 40; c++) b.tick();
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Bench bench(context.get());

  case_atomic_pair(bench);
  case_core_reset(bench);
  case_spin(bench);
  case_two_stores(bench);
  case_three_reads(bench);
  case_window_read(bench);
  const int directed_failed = bench.failed;
  std::printf("dmem_smoke L%d directed: %s\n", kLanes, directed_failed ? "failed" : "passed");

  for (uint32_t seed : {1u, 2u, 3u}) random_traffic(bench, seed, 60000);
  std::printf("dmem_smoke L%d worst latency: scalar %d, dma %d, host %d\n", kLanes, bench.worst[kScalar],
              bench.worst[kDma], bench.worst[kHost]);

  std::printf("dmem_smoke L%d: %d passed, %d failed\n", kLanes, bench.passed, bench.failed);
  return bench.failed == 0 ? 0 : 1;
}
