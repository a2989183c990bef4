#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <memory>
#include <optional>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vfbd_dmem.h"
#include "arbiter_model.h"
#include "dmem_types.h"
#include "transaction_checker.h"
#include "verilated.h"
#include "../../coverage/fbd_coverage.h"

using namespace dmem;

namespace {

constexpr int kMaxReported = 8;
constexpr uint64_t kWatchdogCycles = 400000;

constexpr uint32_t kW0 = 0x1f000;
constexpr uint32_t kW1 = 0x1f004;
constexpr uint32_t kWindowBeat = 0x1f000;
constexpr uint32_t kPlainHot = 0x00800;
constexpr uint32_t kPlainHotBytes = 512;
constexpr uint32_t kWindowHotBytes = 256;

// mem_req_t is {op, size, addr, wdata}, wdata in the low 512 bits
constexpr int kAddrLsb = 512;
constexpr int kSizeLsb = kAddrLsb + 17;
constexpr int kOpLsb = kSizeLsb + 2;

template <typename Wide>
void pack_request(Wide& wide, const Request& request) {
  uint32_t words[17] = {};
  for (int i = 0; i < kLineBytes; i++) words[i / 4] |= uint32_t(request.wdata[i]) << (8 * (i % 4));
  auto put = [&words](int lsb, int width, uint32_t value) {
    for (int i = 0; i < width; i++)
      if ((value >> i) & 1) words[(lsb + i) / 32] |= 1u << ((lsb + i) % 32);
  };
  put(kAddrLsb, 17, request.addr);
  put(kSizeLsb, 2, request.size);
  put(kOpLsb, 2, request.op);
  for (int i = 0; i < 17; i++) wide[i] = words[i];
}

template <typename Wide>
Line unpack_response(const Wide& wide) {
  Line line;
  for (int i = 0; i < kLineBytes; i++) line[i] = uint8_t(wide[i / 4] >> (8 * (i % 4)));
  return line;
}

Request make_request(Op op, Size size, uint32_t address, std::mt19937_64& rng, uint32_t word = 0) {
  Request request;
  request.op = op;
  request.size = size;
  request.addr = address;
  for (auto& byte : request.wdata) byte = uint8_t(rng());
  if (size == WORD && op != READ) put_word(request.wdata, 0, word);
  return request;
}

class Bench {
 public:
  std::mt19937_64 rng{1};
  std::vector<std::string> errors;
  LatencyStats total_stats;
  std::unique_ptr<TransactionChecker> checker;
  ArbiterModel model;
  bool model_active = true;
  std::optional<Request> pending[kRequesters];
  bool core_reset = false;
  bool dma_reset = false;
  uint64_t cycle = 0;
  uint64_t test_start = 0;
  long model_checked = 0;

  Bench(VerilatedContext* context) : context_(context), top_(new Vfbd_dmem{context}) {
    checker.reset(new TransactionChecker([this](const std::string& text) { error("[transaction] " + text); }));
  }

  ~Bench() {
    top_->final();
    fbd::write_coverage(top_->contextp());
  }

  void error(const std::string& text) {
    if (errors.size() < kMaxReported) std::printf("  %s\n", text.c_str());
    errors.push_back(text);
  }

  void begin_test(uint64_t seed) {
    errors.clear();
    rng.seed(seed);
    test_start = cycle;
    checker.reset(new TransactionChecker([this](const std::string& text) { error("[transaction] " + text); }));
    model_active = true;
    model.memory.forget_all();
  }

  bool end_test() {
    checker->flush();
    total_stats.add(checker->stats);
    return errors.empty();
  }

  // system reset, memory contents kept
  void system_reset(int cycles = 3) {
    for (auto& request : pending) request.reset();
    core_reset = false;
    dma_reset = false;
    clear_inputs();
    top_->TB_RESET = 0;
    top_->test_mode = 0;
    for (int i = 0; i < cycles; i++) {
      top_->clk = 0;
      top_->eval();
      advance();
      top_->clk = 1;
      top_->eval();
      advance();
      cycle++;
    }
    top_->TB_RESET = 1;
    model.reset();
    checker->system_reset();
  }

  Observation tick() {
    if (cycle > test_start + kWatchdogCycles) {
      error("watchdog: simulation ran past its cycle limit");
      throw std::runtime_error("watchdog");
    }
    Observation o;
    o.cycle = cycle;
    o.core_reset = core_reset;
    o.dma_reset = dma_reset;
    for (int r = 0; r < kRequesters; r++) {
      o.valid[r] = pending[r].has_value();
      if (o.valid[r]) o.request[r] = *pending[r];
    }

    top_->scalar_dmem_req_valid = o.valid[CORE];
    top_->dma_dmem_req_valid = o.valid[DMA];
    top_->host_dmem_req_valid = o.valid[HOST];
    pack_request(top_->scalar_dmem_req, o.request[CORE]);
    pack_request(top_->dma_dmem_req, o.request[DMA]);
    pack_request(top_->host_dmem_req, o.request[HOST]);
    top_->host_dmem_core_reset = core_reset;
    top_->host_dmem_dma_reset = dma_reset;
    top_->clk = 0;
    top_->eval();
    advance();

    o.ready[CORE] = top_->dmem_scalar_req_ready;
    o.ready[DMA] = top_->dmem_dma_req_ready;
    o.ready[HOST] = top_->dmem_host_req_ready;
    o.response_valid[CORE] = top_->dmem_scalar_rsp_valid;
    o.response_valid[DMA] = top_->dmem_dma_rsp_valid;
    o.response_valid[HOST] = top_->dmem_host_rsp_valid;
    o.response_data[CORE] = unpack_response(top_->dmem_scalar_rsp);
    o.response_data[DMA] = unpack_response(top_->dmem_dma_rsp);
    o.response_data[HOST] = unpack_response(top_->dmem_host_rsp);
    o.core_idle = top_->dmem_host_core_idle;

    if (model_active) compare_with_model(o);

    std::optional<Request> transfer[kRequesters];
    for (int r = 0; r < kRequesters; r++) {
      if (o.valid[r] && o.ready[r]) {
        transfer[r] = *pending[r];
        pending[r].reset();
      }
    }
    checker->observe(o);
    model.step(transfer);

    top_->clk = 1;
    top_->eval();
    advance();
    cycle++;
    return o;
  }

  void clear_inputs() {
    top_->scalar_dmem_req_valid = 0;
    top_->dma_dmem_req_valid = 0;
    top_->host_dmem_req_valid = 0;
    top_->host_dmem_core_reset = 0;
    top_->host_dmem_dma_reset = 0;
  }

  void start() {
    top_->clk = 0;
    top_->TB_RESET = 0;
    clear_inputs();
    top_->eval();
  }

  // run requests to completion, at most one inside per requester
  void run_requests(std::vector<Request> lists[kRequesters]) {
    size_t next[kRequesters] = {};
    bool inside[kRequesters] = {};
    for (int guard = 0; guard < 100000; guard++) {
      bool busy = false;
      for (int r = 0; r < kRequesters; r++) {
        if (!inside[r] && !pending[r] && next[r] < lists[r].size()) pending[r] = lists[r][next[r]++];
        busy |= inside[r] || pending[r] || next[r] < lists[r].size();
      }
      if (!busy) return;
      Observation o = tick();
      for (int r = 0; r < kRequesters; r++) {
        if (o.response_valid[r]) inside[r] = false;
        if (o.valid[r] && o.ready[r]) inside[r] = true;
      }
    }
    error("requests did not complete");
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; i++) tick();
  }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vfbd_dmem> top_;

  void advance() { context_->timeInc(1); }

  void model_mismatch(const Observation& o, const std::string& what) {
    error("[grant rules] cycle " + std::to_string(o.cycle) + ": " + what);
    const auto& log = model.grants();
    size_t first = log.size() > 8 ? log.size() - 8 : 0;
    std::string recent = "  model grants before it:";
    for (size_t i = first; i < log.size(); i++) recent += "\n      " + log[i];
    if (errors.size() <= kMaxReported) std::printf("%s\n", recent.c_str());
    model_active = false;
  }

  void compare_with_model(const Observation& o) {
    PortState expected = model.outputs(core_reset, dma_reset);
    model_checked++;
    for (int r = 0; r < kRequesters; r++) {
      char text[200];
      if (o.ready[r] != expected.ready[r]) {
        std::snprintf(text, sizeof text, "%s ready %d, the grant rules give %d", requester_name(r), o.ready[r],
                      expected.ready[r]);
        return model_mismatch(o, text);
      }
      if (o.response_valid[r] != expected.response_valid[r]) {
        std::snprintf(text, sizeof text, "%s response valid %d, the grant rules give %d%s%s", requester_name(r),
                      o.response_valid[r], expected.response_valid[r], expected.response_valid[r] ? " for " : "",
                      expected.response_valid[r] ? describe(expected.response_request[r]).c_str() : "");
        return model_mismatch(o, text);
      }
      if (!o.response_valid[r]) continue;
      const Request& request = expected.response_request[r];
      uint32_t count = is_atomic(request) ? 4 : request.op == READ ? length(request.size) : 0;
      for (uint32_t i = 0; i < count; i++) {
        if (expected.response_known[r][i] && o.response_data[r][i] != expected.response_data[r][i]) {
          std::snprintf(text, sizeof text, "%s %s data word %u is 0x%08x, the grant rules give 0x%08x",
                        requester_name(r), describe(request).c_str(), i / 4, word_of(o.response_data[r], i & ~3u),
                        word_of(expected.response_data[r], i & ~3u));
          return model_mismatch(o, text);
        }
      }
    }
    if (o.core_idle != expected.core_idle) {
      char text[120];
      std::snprintf(text, sizeof text, "dmem_host_core_idle %d, the grant rules give %d", o.core_idle,
                    expected.core_idle);
      return model_mismatch(o, text);
    }
  }
};

// directed cases record the ports from cycle 0 on
struct Trace {
  std::vector<Observation> cycles;

  std::vector<int> responses(int requester) const {
    std::vector<int> list;
    for (size_t c = 0; c < cycles.size(); c++)
      if (cycles[c].response_valid[requester]) list.push_back(int(c));
    return list;
  }

  uint32_t response_word(int requester, int cycle, int offset = 0) const {
    return word_of(cycles.at(cycle).response_data[requester], offset);
  }
};

std::string cycle_list(const std::vector<int>& list) {
  std::string text = "{";
  for (size_t i = 0; i < list.size(); i++) text += (i ? " " : "") + std::to_string(list[i]);
  return text + "}";
}

class DirectedCase {
 public:
  DirectedCase(Bench& bench) : bench_(bench) {}

  // requests named for a cycle are presented in it and must be transferred in it
  void at(int cycle, int requester, const Request& request) { script_.push_back({cycle, requester, request}); }

  std::function<void(int, const Observation&, Bench&)> react;
  std::function<void(int, Bench&)> before;

  Trace run(int cycles) {
    Trace trace;
    for (int c = 0; c < cycles; c++) {
      if (before) before(c, bench_);
      for (const auto& item : script_)
        if (item.cycle == c) bench_.pending[item.requester] = item.request;
      Observation o = bench_.tick();
      for (const auto& item : script_)
        if (item.cycle == c && !(o.valid[item.requester] && o.ready[item.requester]))
          expect(false, "%s request of cycle %d not transferred in that cycle", requester_name(item.requester), c);
      trace.cycles.push_back(o);
      if (react) react(c, o, bench_);
    }
    return trace;
  }

  void expect(bool condition, const char* format, ...) __attribute__((format(printf, 3, 4))) {
    if (condition) return;
    char text[300];
    va_list arguments;
    va_start(arguments, format);
    std::vsnprintf(text, sizeof text, format, arguments);
    va_end(arguments);
    bench_.error(std::string("[case] ") + text);
  }

  void expect_responses(const Trace& trace, int requester, const std::vector<int>& cycles) {
    std::vector<int> seen = trace.responses(requester);
    expect(seen == cycles, "%s responses in cycles %s, expected %s", requester_name(requester),
           cycle_list(seen).c_str(), cycle_list(cycles).c_str());
  }

  void expect_word(const Trace& trace, int requester, int cycle, uint32_t value, int offset = 0) {
    if (cycle >= int(trace.cycles.size()) || !trace.cycles[cycle].response_valid[requester]) return;
    uint32_t seen = trace.response_word(requester, cycle, offset);
    expect(seen == value, "%s response of cycle %d, word at byte %d: 0x%08x, expected 0x%08x",
           requester_name(requester), cycle, offset, seen, value);
  }

 private:
  struct Item {
    int cycle;
    int requester;
    Request request;
  };
  Bench& bench_;
  std::vector<Item> script_;
};

// known contents for the words and lines the cases use
void preload(Bench& bench, std::vector<std::pair<uint32_t, uint32_t>> words, bool hot_regions) {
  std::vector<Request> lists[kRequesters];
  if (hot_regions) {
    for (uint32_t a = kPlainHot; a < kPlainHot + kPlainHotBytes; a += vector_bytes)
      lists[CORE].push_back(make_request(WRITE, VECTOR, a, bench.rng));
    for (uint32_t a = kSyncBase; a < kSyncBase + kWindowHotBytes; a += 16)
      lists[DMA].push_back(make_request(WRITE, BEAT, a, bench.rng));
  }
  bench.run_requests(lists);
  std::vector<Request> word_lists[kRequesters];
  for (auto& [address, value] : words)
    word_lists[HOST].push_back(make_request(WRITE, WORD, address, bench.rng, value));
  bench.run_requests(word_lists);
  bench.idle(4);
}

void expect_memory_word(Bench& bench, DirectedCase& c, uint32_t address, uint32_t value) {
  std::vector<Request> lists[kRequesters];
  lists[HOST].push_back(make_request(READ, WORD, address, bench.rng));
  uint32_t seen = 0;
  bool got = false;
  for (int guard = 0; guard < 40 && !got; guard++) {
    if (guard == 0) bench.pending[HOST] = lists[HOST][0];
    Observation o = bench.tick();
    if (o.response_valid[HOST]) {
      seen = word_of(o.response_data[HOST]);
      got = true;
    }
  }
  c.expect(got && seen == value, "word 0x%05x reads 0x%08x, expected 0x%08x", address, seen, value);
}

// random requesters

struct Agent {
  int who = CORE;
  bool inside = false;
  int gap = 0;
  int spin_left = 0;
  uint32_t spin_word = 0;
  Op spin_op = TAS;
  bool release_lock = false;
  int burst_left = 0;
  uint32_t burst_address = 0;
  Op burst_op = READ;
  bool tight = false;
};

struct TrafficConfig {
  int cycles = 20000;
  int gap_max = 6;
  int far_percent = 6;
  int core_reset_per_mille = 0;
  int dma_reset_per_mille = 0;
  int system_reset_per_mille = 0;
  bool early_valid = true;
  bool narrow = false;
};

const uint32_t kLocks[] = {0x1f000, 0x1f044, 0x1f010, 0x1f0c0};
const uint32_t kCounters[] = {0x1f004, 0x1f0c8, 0x1f03c};

class Traffic {
 public:
  Traffic(Bench& bench, const TrafficConfig& config) : bench_(bench), config_(config) {
    for (int r = 0; r < kRequesters; r++) agents_[r].who = r;
  }

  void run() {
    for (int c = 0; c < config_.cycles; c++) {
      resets(c);
      for (int r = 0; r < kRequesters; r++) offer(agents_[r]);
      Observation o = bench_.tick();
      for (int r = 0; r < kRequesters; r++) {
        Agent& agent = agents_[r];
        if (o.valid[r] && o.ready[r]) agent.inside = true;
        if (o.response_valid[r]) respond(agent, o.response_data[r]);
      }
      last_idle_ = o.core_idle;
    }
    drain();
  }

  int core_resets = 0;
  int dma_resets = 0;
  int system_resets = 0;

 private:
  Bench& bench_;
  TrafficConfig config_;
  Agent agents_[kRequesters];
  int core_reset_cycles_ = 0;
  int dma_reset_cycles_ = 0;
  bool last_idle_ = true;

  uint32_t random(uint32_t limit) { return uint32_t(bench_.rng() % limit); }
  bool chance(int percent) { return int(random(100)) < percent; }

  uint32_t plain_address(Size size) {
    uint32_t bytes = length(size);
    if (chance(config_.far_percent)) return random(kSyncBase / bytes) * bytes;
    uint32_t span = config_.narrow ? std::max<uint32_t>(64, bytes) : kPlainHotBytes;
    return kPlainHot + random(span / bytes) * bytes;
  }

  uint32_t window_address(Size size) {
    uint32_t bytes = length(size);
    if (chance(config_.far_percent)) return kSyncBase + random(kSyncBytes / bytes) * bytes;
    uint32_t span = config_.narrow ? 64 : kWindowHotBytes;
    return kSyncBase + random(span / bytes) * bytes;
  }

  uint32_t sync_word() {
    if (config_.narrow) return kSyncBase + 4 * random(4);
    if (chance(50)) return kLocks[random(4)];
    if (chance(60)) return kCounters[random(3)];
    return window_address(WORD);
  }

  int next_gap() {
    int pick = int(random(10));
    if (pick < 5) return 0;
    if (pick < 8) return int(random(4));
    return int(random(uint32_t(config_.gap_max) * 4 + 1));
  }

  void resets(int c) {
    // core soft reset, released once the arbiter reports the core idle
    if (bench_.core_reset) {
      core_reset_cycles_++;
      if (core_reset_cycles_ >= 2 && last_idle_ && chance(60)) {
        bench_.core_reset = false;
        agents_[CORE] = Agent{};
        agents_[CORE].who = CORE;
        // first access right after the release
        bench_.pending[CORE] = core_request(agents_[CORE]);
      }
    } else if (config_.core_reset_per_mille && int(random(1000)) < config_.core_reset_per_mille) {
      bench_.core_reset = true;
      bench_.pending[CORE].reset();
      core_reset_cycles_ = 0;
      core_resets++;
    }

    // dma soft reset, held past the longest dma bound so that the request inside has finished
    if (bench_.dma_reset) {
      dma_reset_cycles_++;
      if (dma_reset_cycles_ >= 20 + int(random(4))) {
        bench_.dma_reset = false;
        agents_[DMA] = Agent{};
        agents_[DMA].who = DMA;
        bench_.pending[DMA] = dma_request(agents_[DMA]);
      }
    } else if (config_.dma_reset_per_mille && int(random(1000)) < config_.dma_reset_per_mille) {
      bench_.dma_reset = true;
      bench_.pending[DMA].reset();
      dma_reset_cycles_ = 0;
      dma_resets++;
    }

    if (config_.system_reset_per_mille && c > 0 && int(random(1000)) < config_.system_reset_per_mille) {
      bench_.system_reset(1 + int(random(3)));
      for (int r = 0; r < kRequesters; r++) {
        agents_[r] = Agent{};
        agents_[r].who = r;
      }
      system_resets++;
      // every requester presents in the first cycle after rst_n
      for (int r = 0; r < kRequesters; r++) offer(agents_[r], true);
    }
  }

  void offer(Agent& agent, bool now = false) {
    int r = agent.who;
    if ((r == CORE && bench_.core_reset) || (r == DMA && bench_.dma_reset)) return;
    if (bench_.pending[r]) return;
    bool early = config_.early_valid && r != CORE && agent.inside && agent.spin_left == 0 && chance(10);
    if (agent.inside && !early) return;
    if (!now && agent.gap > 0) {
      agent.gap--;
      return;
    }
    if (r == CORE)
      bench_.pending[r] = core_request(agent);
    else if (r == DMA)
      bench_.pending[r] = dma_request(agent);
    else
      bench_.pending[r] = host_request(agent);
  }

  void respond(Agent& agent, const Line& data) {
    agent.inside = false;
    agent.gap = agent.tight ? 0 : next_gap();
    if (agent.spin_left > 0) {
      uint32_t old_word = word_of(data);
      if (agent.spin_op == TAS && old_word == 0) {
        agent.spin_left = 0;
        agent.release_lock = true;
      } else {
        agent.spin_left--;
        agent.gap = agent.tight ? 0 : int(random(3));
      }
    }
  }

  Request spin_request(Agent& agent) {
    return make_request(agent.spin_op, WORD, agent.spin_word, bench_.rng, uint32_t(bench_.rng()));
  }

  Request core_request(Agent& agent) {
    std::mt19937_64& rng = bench_.rng;
    if (agent.spin_left > 0) return spin_request(agent);
    if (agent.release_lock) {
      agent.release_lock = false;
      return make_request(WRITE, WORD, agent.spin_word, rng, 0);
    }
    agent.tight = false;
    int pick = int(random(100));
    if (pick < 18) return make_request(READ, VECTOR, plain_address(VECTOR), rng);
    if (pick < 34) return make_request(WRITE, VECTOR, plain_address(VECTOR), rng);
    if (pick < 42) return make_request(READ, WORD, plain_address(WORD), rng);
    if (pick < 50) return make_request(WRITE, WORD, plain_address(WORD), rng, uint32_t(rng()));
    if (pick < 60) return make_request(READ, WORD, chance(50) ? sync_word() : window_address(WORD), rng);
    if (pick < 66) return make_request(WRITE, WORD, chance(50) ? sync_word() : window_address(WORD), rng,
                                       uint32_t(rng()));
    if (pick < 80) {
      agent.spin_op = chance(60) ? TAS : FAA;
      agent.spin_word = config_.narrow ? sync_word() : agent.spin_op == TAS ? kLocks[random(4)] : kCounters[random(3)];
      agent.spin_left = 1 + int(random(agent.spin_op == TAS ? 12 : 4));
      agent.tight = chance(50);
      return spin_request(agent);
    }
    return make_request(chance(50) ? TAS : FAA, WORD, sync_word(), rng, uint32_t(random(16)));
  }

  Request host_request(Agent& agent) {
    std::mt19937_64& rng = bench_.rng;
    if (agent.spin_left > 0) return spin_request(agent);
    if (agent.release_lock) {
      agent.release_lock = false;
      return make_request(WRITE, WORD, agent.spin_word, rng, 0);
    }
    agent.tight = false;
    int pick = int(random(100));
    if (pick < 15) return make_request(READ, WORD, plain_address(WORD), rng);
    if (pick < 28) return make_request(WRITE, WORD, plain_address(WORD), rng, uint32_t(rng()));
    if (pick < 42) return make_request(READ, WORD, chance(50) ? sync_word() : window_address(WORD), rng);
    if (pick < 52) return make_request(WRITE, WORD, chance(50) ? sync_word() : window_address(WORD), rng,
                                       uint32_t(chance(50) ? 0 : rng()));
    if (pick < 80) {
      agent.spin_op = chance(50) ? TAS : FAA;
      agent.spin_word = config_.narrow ? sync_word() : agent.spin_op == TAS ? kLocks[random(4)] : kCounters[random(3)];
      agent.spin_left = 1 + int(random(agent.spin_op == TAS ? 12 : 4));
      agent.tight = chance(60);
      return spin_request(agent);
    }
    return make_request(chance(50) ? TAS : FAA, WORD, sync_word(), rng, uint32_t(rng()));
  }

  Request dma_request(Agent& agent) {
    std::mt19937_64& rng = bench_.rng;
    if (agent.burst_left == 0) {
      agent.burst_op = chance(50) ? READ : WRITE;
      agent.burst_address = chance(45) ? window_address(BEAT) : plain_address(BEAT);
      agent.burst_left = chance(30) ? 1 : 1 + int(random(16));
      uint32_t page_left = (4096 - (agent.burst_address & 4095)) / 16;
      agent.burst_left = std::min<int>(agent.burst_left, int(page_left));
      agent.tight = chance(70);
    }
    Request request = make_request(agent.burst_op, BEAT, agent.burst_address, rng);
    agent.burst_address += 16;
    agent.burst_left--;
    if (agent.burst_left > 0 && agent.tight) agent.gap = 0;
    return request;
  }

  void drain() {
    bench_.core_reset = false;
    bench_.dma_reset = false;
    for (auto& request : bench_.pending) request.reset();
    bench_.idle(40);
  }
};

// directed cases

using Test = std::function<void(Bench&)>;

void case_atomic_against_atomic(Bench& bench) {
  const uint32_t initial = 0x100, core_addend = 0x23, host_addend = 0x4000;
  preload(bench, {{kW0, initial}, {kW1, 0x77}}, false);
  bench.system_reset();
  DirectedCase c(bench);
  c.at(0, CORE, make_request(FAA, WORD, kW0, bench.rng, core_addend));
  c.at(1, HOST, make_request(FAA, WORD, kW0, bench.rng, host_addend));
  Trace trace = c.run(14);
  c.expect_responses(trace, CORE, {5});
  c.expect_responses(trace, HOST, {9});
  c.expect_word(trace, CORE, 5, initial);
  c.expect_word(trace, HOST, 9, initial + core_addend);
  expect_memory_word(bench, c, kW0, initial + core_addend + host_addend);
}

void case_core_reset_early_release(Bench& bench) {
  preload(bench, {}, true);
  bench.system_reset();
  DirectedCase c(bench);
  c.at(0, CORE, make_request(READ, VECTOR, kPlainHot, bench.rng));
  c.before = [&](int cycle, Bench& b) {
    if (cycle == 2) b.core_reset = true;
    if (cycle == 4) {
      b.core_reset = false;
      b.pending[CORE] = make_request(READ, VECTOR, kPlainHot + 64, b.rng);
    }
  };
  Trace trace = c.run(12);
  for (int cycle = 0; cycle < 12; cycle++) {
    bool expected = cycle == 0 || cycle >= 4;
    if (cycle >= 5) break;
    c.expect(trace.cycles[cycle].core_idle == expected, "dmem_host_core_idle in cycle %d is %d, expected %d", cycle,
             trace.cycles[cycle].core_idle, expected);
  }
  c.expect(!trace.cycles[3].response_valid[CORE], "core response in cycle 3 while in reset");
  c.expect(trace.cycles[4].valid[CORE] && trace.cycles[4].ready[CORE],
           "core request in the first cycle after release not transferred");
  c.expect_responses(trace, CORE, {7});
}

void case_spin_two_words(Bench& bench) {
  preload(bench, {{kW0, 0}, {kW1, 0x55}}, false);
  bench.system_reset();
  DirectedCase c(bench);
  Request dma_write = make_request(WRITE, BEAT, kWindowBeat, bench.rng);
  uint32_t dma_w1 = word_of(dma_write.wdata, 4);
  Request tas = make_request(TAS, WORD, kW0, bench.rng);
  Request faa = make_request(FAA, WORD, kW1, bench.rng, 3);
  c.at(0, CORE, tas);
  c.at(0, DMA, dma_write);
  c.at(3, HOST, faa);
  c.react = [&](int, const Observation& o, Bench& b) {
    if (o.response_valid[CORE]) b.pending[CORE] = tas;
    if (o.response_valid[HOST]) b.pending[HOST] = faa;
  };
  Trace trace = c.run(40);
  std::vector<int> core = trace.responses(CORE);
  std::vector<int> host = trace.responses(HOST);
  c.expect(!core.empty() && core[0] == 5, "first core response in cycle %d, expected 5", core.empty() ? -1 : core[0]);
  c.expect_responses(trace, DMA, {6});
  // the host load phase granted in cycle 6 answers at 10 with the word the dma wrote
  c.expect(!host.empty() && host[0] == 10, "first host response in cycle %d, expected 10 (load phase in 6)",
           host.empty() ? -1 : host[0]);
  if (!host.empty()) c.expect_word(trace, HOST, host[0], dma_w1);
  for (int cycle : core)
    c.expect(cycle + 1 >= int(trace.cycles.size()) || trace.cycles[cycle + 1].valid[CORE], "core did not resend");
}

void case_two_store_phases(Bench& bench) {
  const uint32_t initial0 = 0x1234, initial1 = 0x5678;
  preload(bench, {{kW0, initial0}, {kW1, initial1}}, true);
  bench.system_reset();
  DirectedCase c(bench);
  c.at(0, CORE, make_request(FAA, WORD, kW0, bench.rng, 1));
  c.at(0, HOST, make_request(FAA, WORD, kW1, bench.rng, 2));
  c.at(3, DMA, make_request(READ, BEAT, kPlainHot, bench.rng));
  Trace trace = c.run(12);
  c.expect_responses(trace, DMA, {6});
  c.expect_responses(trace, CORE, {6});
  c.expect_responses(trace, HOST, {7});
  c.expect_word(trace, CORE, 6, initial0);
  c.expect_word(trace, HOST, 7, initial1);
}

void case_three_plain_reads(Bench& bench) {
  preload(bench, {{0x00800, 0xabcd}}, true);
  bench.system_reset();
  DirectedCase c(bench);
  c.at(0, CORE, make_request(READ, VECTOR, kPlainHot + 64, bench.rng));
  c.at(0, DMA, make_request(READ, BEAT, kWindowBeat, bench.rng));
  c.at(0, HOST, make_request(READ, WORD, 0x00800, bench.rng));
  Trace trace = c.run(10);
  c.expect_responses(trace, CORE, {3});
  c.expect_responses(trace, DMA, {4});
  c.expect_responses(trace, HOST, {5});
  c.expect_word(trace, HOST, 5, 0xabcd);
}

void case_window_read_behind_atomic(Bench& bench) {
  preload(bench, {{kW0, 0}}, true);
  bench.system_reset();
  DirectedCase c(bench);
  c.at(0, CORE, make_request(TAS, WORD, kW0, bench.rng));
  c.at(0, DMA, make_request(READ, BEAT, kWindowBeat, bench.rng));
  c.at(0, HOST, make_request(READ, WORD, kW0, bench.rng));
  Trace trace = c.run(12);
  c.expect_responses(trace, CORE, {5});
  c.expect_responses(trace, DMA, {7});
  c.expect_responses(trace, HOST, {8});
  c.expect_word(trace, CORE, 5, 0);
  c.expect_word(trace, HOST, 8, 1);
  c.expect_word(trace, DMA, 7, 1);
}

void case_first_access_after_reset(Bench& bench) {
  preload(bench, {{0x00808, 0x600df00d}, {kW1, 0x42}}, true);
  bench.system_reset();
  DirectedCase c(bench);
  c.at(0, CORE, make_request(READ, VECTOR, kPlainHot, bench.rng));
  c.at(0, DMA, make_request(WRITE, BEAT, kPlainHot + 0x40, bench.rng));
  c.at(0, HOST, make_request(FAA, WORD, kW1, bench.rng, 1));
  Trace trace = c.run(12);
  c.expect_responses(trace, CORE, {3});
  c.expect_responses(trace, DMA, {3});
  c.expect_responses(trace, HOST, {7});
  c.expect_word(trace, CORE, 3, 0x600df00d, 8);
  c.expect_word(trace, HOST, 7, 0x42);

  // an atomic as the very first request
  bench.system_reset();
  DirectedCase again(bench);
  again.at(0, CORE, make_request(TAS, WORD, kW1, bench.rng));
  Trace second = again.run(10);
  again.expect_responses(second, CORE, {5});
  again.expect_word(second, CORE, 5, 0x43);
}

// a host atomic against a core vector store in every bank, then plain writes on the atomic's word
void case_atomic_vector_store(Bench& bench) {
  const uint32_t word = 0x1f018, initial = 0x1000;
  preload(bench, {{word, initial}, {kW0, 0x9}}, true);
  bench.system_reset();
  DirectedCase c(bench);
  Request store = make_request(WRITE, VECTOR, kPlainHot + 0x80, bench.rng);
  c.at(0, HOST, make_request(FAA, WORD, word, bench.rng, 5));
  c.at(3, CORE, store);
  Trace trace = c.run(10);
  // load phase in 1, store phase passed by the vector in 4 and granted in 5
  c.expect_responses(trace, CORE, {5});
  c.expect_responses(trace, HOST, {6});
  c.expect_word(trace, HOST, 6, initial);
  expect_memory_word(bench, c, word, initial + 5);
  expect_memory_word(bench, c, kPlainHot + 0x80 + 0x14, word_of(store.wdata, 0x14));

  // vector and atomic transferred together, the core first in round-robin order
  bench.system_reset();
  DirectedCase same(bench);
  same.at(0, HOST, make_request(TAS, WORD, word, bench.rng));
  same.at(0, CORE, make_request(WRITE, VECTOR, kPlainHot, bench.rng));
  Trace second = same.run(10);
  same.expect_responses(second, CORE, {2});
  same.expect_responses(second, HOST, {6});
  same.expect_word(second, HOST, 6, initial + 5);

  // on the atomic's word: a dma beat and a core synchronisation store wait for the store phase
  bench.system_reset();
  DirectedCase word_case(bench);
  Request beat = make_request(WRITE, BEAT, kWindowBeat, bench.rng);
  word_case.at(0, HOST, make_request(TAS, WORD, kW0, bench.rng));
  word_case.at(1, DMA, beat);
  word_case.at(2, CORE, make_request(WRITE, WORD, kW0, bench.rng, 0xc0ffee));
  word_case.at(8, HOST, make_request(READ, WORD, kW0, bench.rng));
  Trace third = word_case.run(14);
  word_case.expect_responses(third, HOST, {5, 11});
  word_case.expect_responses(third, CORE, {6});
  word_case.expect_responses(third, DMA, {7});
  word_case.expect_word(third, HOST, 5, 0x9);
  word_case.expect_word(third, HOST, 11, word_of(beat.wdata));
}

// R3: a host spinning on one word while the dma streams; the core's vectors keep their bound
void case_spin_with_dma_stream(Bench& bench) {
  preload(bench, {{kW0, 0}, {kW1, 0}}, true);
  bench.system_reset();
  int core_kind_max[KINDS] = {};
  uint64_t transfer = 0;
  Request core_request;
  bool core_inside = false;
  int issued = 0;
  for (int c = 0; c < 1500; c++) {
    if (!bench.pending[HOST]) bench.pending[HOST] = make_request(c % 2 ? TAS : FAA, WORD, kW0, bench.rng, 1);
    if (!bench.pending[DMA])
      bench.pending[DMA] = make_request(c % 3 ? READ : WRITE, BEAT, (c * 16) % 64 + (c % 5 == 0 ? kSyncBase : kPlainHot),
                                        bench.rng);
    if (!bench.pending[CORE] && !core_inside) {
      int pick = issued++ % 4;
      if (pick == 0) bench.pending[CORE] = make_request(READ, VECTOR, kPlainHot, bench.rng);
      if (pick == 1) bench.pending[CORE] = make_request(WRITE, VECTOR, kPlainHot + 64, bench.rng);
      if (pick == 2) bench.pending[CORE] = make_request(READ, WORD, kW0, bench.rng);
      if (pick == 3) bench.pending[CORE] = make_request(TAS, WORD, kW1, bench.rng);
    }
    Observation o = bench.tick();
    if (o.valid[CORE] && o.ready[CORE]) {
      core_inside = true;
      transfer = o.cycle;
      core_request = o.request[CORE];
    }
    if (o.response_valid[CORE]) {
      core_inside = false;
      int latency = int(o.cycle - transfer + 1);
      int k = kind(core_request);
      core_kind_max[k] = std::max(core_kind_max[k], latency);
      if (core_request.op == TAS && word_of(o.response_data[CORE]) == 1)
        bench.pending[CORE] = make_request(WRITE, WORD, kW1, bench.rng, 0);
    }
  }
  for (auto& request : bench.pending) request.reset();
  bench.idle(30);
  std::printf("  core under spin and stream: vector read %d/7, vector write %d/6, window read %d/15, atomic %d/18, "
              "%d core requests\n",
              core_kind_max[PLAIN_READ], core_kind_max[PLAIN_WRITE], core_kind_max[WINDOW_READ], core_kind_max[ATOMIC],
              issued);
  if (issued < 100) bench.error("[case] the core was starved: " + std::to_string(issued) + " requests issued");
}

// R10: core soft reset with a core load waiting behind a host atomic on its word
void case_core_reset_behind_atomic(Bench& bench) {
  preload(bench, {{kW0, 0x11}}, true);
  for (Op op : {READ, TAS}) {
    bench.system_reset();
    DirectedCase c(bench);
    c.at(0, HOST, make_request(FAA, WORD, kW0, bench.rng, 0x100));
    c.at(1, CORE, make_request(op, WORD, kW0, bench.rng));
    int release = -1;
    c.before = [&](int cycle, Bench& b) {
      if (cycle == 2) b.core_reset = true;
    };
    c.react = [&](int cycle, const Observation& o, Bench& b) {
      if (b.core_reset && cycle > 2 && o.core_idle) {
        b.core_reset = false;
        release = cycle + 1;
        b.pending[CORE] = make_request(READ, VECTOR, kPlainHot, b.rng);
      }
    };
    Trace trace = c.run(24);
    // the host holds the word from cycle 1 to 4, so the core request is granted in 5 and ends in 7 or 9
    int last = op == READ ? 7 : 9;
    for (int cycle = 1; cycle <= last + 1 && cycle < 24; cycle++)
      c.expect(trace.cycles[cycle].core_idle == (cycle == 1 || cycle > last),
               "%s: dmem_host_core_idle in cycle %d is %d", op == READ ? "lws" : "tas", cycle,
               trace.cycles[cycle].core_idle);
    c.expect(trace.responses(CORE).size() == 1, "%s: %zu core responses, expected one after the release",
             op == READ ? "lws" : "tas", trace.responses(CORE).size());
    c.expect(release == last + 2, "%s: reset released in cycle %d, expected %d", op == READ ? "lws" : "tas", release,
             last + 2);
    if (release > 0 && release < 24)
      c.expect(trace.cycles[release].valid[CORE] && trace.cycles[release].ready[CORE],
               "first core request after the release not transferred in cycle %d", release);
    c.expect_responses(trace, HOST, {5});
    c.expect_word(trace, HOST, 5, 0x11);
    uint32_t expected = op == READ ? 0x111 : 1;
    expect_memory_word(bench, c, kW0, expected);
    std::vector<Request> lists[kRequesters];
    lists[HOST].push_back(make_request(WRITE, WORD, kW0, bench.rng, 0x11));
    bench.run_requests(lists);
  }
}

// dma soft reset with a beat waiting behind a core atomic
void case_dma_reset(Bench& bench) {
  preload(bench, {{kW0, 0x5}}, true);
  bench.system_reset();
  DirectedCase c(bench);
  c.at(0, CORE, make_request(FAA, WORD, kW0, bench.rng, 1));
  c.at(1, DMA, make_request(WRITE, BEAT, kWindowBeat, bench.rng));
  c.before = [&](int cycle, Bench& b) {
    if (cycle == 2) b.dma_reset = true;
    if (cycle == 25) {
      b.dma_reset = false;
      b.pending[DMA] = make_request(READ, BEAT, kWindowBeat, b.rng);
    }
  };
  Trace trace = c.run(34);
  c.expect_responses(trace, CORE, {5});
  c.expect_responses(trace, DMA, {28});
  for (int cycle = 2; cycle < 25; cycle++)
    c.expect(!trace.cycles[cycle].ready[DMA], "dma ready high in cycle %d of its reset", cycle);
}

void random_test(Bench& bench, const TrafficConfig& config) {
  preload(bench, {}, true);
  bench.system_reset();
  Traffic traffic(bench, config);
  traffic.run();
  std::printf("  %d cycles, %ld checked read bytes, %ld checked atomics, resets core %d dma %d system %d\n",
              config.cycles, bench.checker->checked_reads(), bench.checker->checked_atomics(), traffic.core_resets,
              traffic.dma_resets, traffic.system_resets);
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  vector_bytes = 2 * TB_LANES;
  Bench bench(context.get());
  bench.start();
  bench.system_reset();

  std::vector<std::pair<std::string, Test>> tests = {
      {"first access after rst_n", case_first_access_after_reset},
      {"atomic against atomic on one word", case_atomic_against_atomic},
      {"core reset with a request inside", case_core_reset_early_release},
      {"spin on two words of a row", case_spin_two_words},
      {"two store phases in one bank", case_two_store_phases},
      {"three plain reads in one bank", case_three_plain_reads},
      {"window read behind an atomic", case_window_read_behind_atomic},
      {"atomic against vector store", case_atomic_vector_store},
      {"spin with dma streaming", case_spin_with_dma_stream},
      {"core reset behind a host atomic", case_core_reset_behind_atomic},
      {"dma reset behind a core atomic", case_dma_reset},
  };

  struct Seed {
    uint64_t seed;
    TrafficConfig config;
  };
  std::vector<Seed> seeds;
  for (uint64_t s = 1; s <= 6; s++) {
    TrafficConfig config;
    config.cycles = 100000;
    config.gap_max = int(s) - 1;
    config.narrow = s >= 5;
    config.far_percent = s >= 5 ? 0 : 6;
    seeds.push_back({s, config});
  }
  for (uint64_t s = 7; s <= 10; s++) {
    TrafficConfig config;
    config.cycles = 100000;
    config.core_reset_per_mille = 4;
    config.dma_reset_per_mille = 2;
    config.system_reset_per_mille = s >= 9 ? 1 : 0;
    config.gap_max = int(s - 6);
    config.narrow = s == 10;
    seeds.push_back({s, config});
  }
  for (const Seed& seed : seeds) {
    tests.push_back({"random seed " + std::to_string(seed.seed),
                     [seed](Bench& b) { random_test(b, seed.config); }});
  }

  int passed = 0, failed = 0;
  uint64_t test_seed = 100;
  for (auto& [name, body] : tests) {
    std::printf("%s\n", name.c_str());
    bench.begin_test(test_seed++);
    bool aborted = false;
    try {
      bench.system_reset();
      body(bench);
    } catch (const std::exception& exception) {
      aborted = true;
      bench.error(std::string("aborted: ") + exception.what());
    }
    bool ok = bench.end_test() && !aborted && !context->gotError();
    if (context->gotError()) {
      bench.error("assertion failed in the design");
      context->gotError(false);
      context->gotFinish(false);
    }
    std::printf("- %s: %s (%zu errors)\n", ok ? "pass" : "FAIL", name.c_str(), bench.errors.size());
    (ok ? passed : failed)++;
  }

  std::printf("\nmaximum latency seen against the bound (transfer to response, both counted)\n");
  std::printf("%-10s %-14s %10s %8s %6s\n", "requester", "request", "responses", "maximum", "bound");
  for (int r = 0; r < kRequesters; r++)
    for (int k = 0; k < KINDS; k++) {
      int limit = bound(r, k);
      if (limit < 0) continue;
      std::printf("%-10s %-14s %10ld %8d %6d\n", requester_name(r), kind_name(k), bench.total_stats.count[r][k],
                  bench.total_stats.maximum[r][k], limit);
    }
  const ArbiterModel::Counts& counts = bench.model.counts;
  std::printf("cycles compared against the grant rules: %ld\n", bench.model_checked);
  std::printf("rule decisions in the model: %ld table holds, %ld age holds, %ld bank conflicts, %ld promotions, "
              "%ld promoted grants, %ld promoted store phases waiting for another\n",
              counts.table_holds, counts.age_holds, counts.bank_conflicts, counts.promotions, counts.promoted_grants,
              counts.promoted_waits);

  std::printf("dmem: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
