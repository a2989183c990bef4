#include "arbiter_model.h"

#include <algorithm>

namespace dmem {

void ArbiterModel::reset() {
  for (int r = 0; r < kRequesters; r++) {
    waiting_[r] = Waiting{};
    store_[r] = StorePhase{};
    table_valid_[r] = false;
    outstanding_[r] = false;
    response_[r] = Response{};
  }
  pointer_ = CORE;
}

PortState ArbiterModel::outputs(bool core_reset, bool dma_reset) const {
  PortState state;
  bool in_reset[kRequesters] = {core_reset, dma_reset, false};
  for (int r = 0; r < kRequesters; r++) {
    state.ready[r] = !outstanding_[r] && !in_reset[r];
    const Response& response = response_[r];
    if (response.valid && response.cycle == cycle_ && !in_reset[r]) {
      state.response_valid[r] = true;
      state.response_data[r] = response.data;
      state.response_known[r] = response.known;
      state.response_request[r] = response.request;
    }
  }
  state.core_idle = !outstanding_[CORE];
  return state;
}

bool ArbiterModel::held_by_table(const Request& request) const {
  for (int r = 0; r < kRequesters; r++)
    if (table_valid_[r] && overlaps_word(request, table_word_[r])) return true;
  return false;
}

bool ArbiterModel::held_by_age(int requester) const {
  const Waiting& self = waiting_[requester];
  for (int r = 0; r < kRequesters; r++) {
    if (r == requester || !waiting_[r].valid) continue;
    if (waiting_[r].transfer < self.transfer && overlaps_word(waiting_[r].request, base(self.request))) return true;
  }
  return false;
}

void ArbiterModel::log(const char* what, int requester, const Request& request) {
  char text[160];
  std::snprintf(text, sizeof text, "%llu %s %s %s", (unsigned long long)cycle_, requester_name(requester), what,
                describe(request).c_str());
  grant_log_.push_back(text);
  if (grant_log_.size() > 4000) grant_log_.erase(grant_log_.begin(), grant_log_.begin() + 2000);
}

void ArbiterModel::step(const std::optional<Request> (&transfer)[kRequesters]) {
  // responses leave in their cycle, dropped or not
  for (int r = 0; r < kRequesters; r++) {
    if (response_[r].valid && response_[r].cycle == cycle_) {
      response_[r].valid = false;
      outstanding_[r] = false;
    }
  }

  uint32_t taken = 0;
  bool table_clear[kRequesters] = {};
  bool table_set[kRequesters] = {};
  bool store_granted[kRequesters] = {};
  bool waiting_granted[kRequesters] = {};

  // store phases, older load phase first
  std::vector<int> store_order;
  for (int r : {int(CORE), int(HOST)})
    if (store_[r].valid) store_order.push_back(r);
  std::sort(store_order.begin(), store_order.end(),
            [this](int a, int b) { return store_[a].load_grant < store_[b].load_grant; });

  auto candidate = [this](int r) { return store_[r].valid && cycle_ >= store_[r].load_grant + 3; };

  auto grant_store = [&](int r) {
    StorePhase& phase = store_[r];
    Request request;
    request.op = WRITE;
    request.size = WORD;
    request.addr = phase.word_address;
    put_word(request.wdata, 0, phase.new_word);
    log(phase.promoted ? "store phase (promoted)" : "store phase", r, request);
    if (phase.new_known)
      memory.store_word(phase.word_address, phase.new_word);
    else
      memory.forget(phase.word_address, 4);
    taken |= 1u << ((phase.word_address >> 3) & 7);
    table_clear[r] = true;
    store_granted[r] = true;
    Response& response = response_[r];
    response.valid = true;
    response.cycle = cycle_ + 1;
    response.request = current_[r];
    response.data.fill(0);
    response.known.fill(0);
    put_word(response.data, 0, phase.old_word);
    for (int i = 0; i < 4; i++) response.known[i] = phase.old_known;
    phase.valid = false;
  };

  // promoted store phases
  for (int r : store_order) {
    if (!candidate(r) || !store_[r].promoted) continue;
    if (taken & (1u << ((store_[r].word_address >> 3) & 7))) {
      counts.promoted_waits++;
      continue;
    }
    counts.promoted_grants++;
    grant_store(r);
  }

  // waiting requests in round-robin order
  int last_granted = -1;
  for (int k = 0; k < kRequesters; k++) {
    int r = (pointer_ + k) % kRequesters;
    if (!waiting_[r].valid) continue;
    const Request& request = waiting_[r].request;
    if (held_by_table(request)) {
      counts.table_holds++;
      continue;
    }
    if (is_atomic(request) && held_by_age(r)) {
      counts.age_holds++;
      continue;
    }
    uint32_t banks = bank_mask(request);
    if (taken & banks) {
      counts.bank_conflicts++;
      continue;
    }
    taken |= banks;
    waiting_granted[r] = true;
    last_granted = r;

    uint32_t start = base(request);
    uint32_t count = length(request.size);
    if (is_atomic(request)) {
      log("load phase", r, request);
      StorePhase& phase = store_[r];
      phase.valid = true;
      phase.load_grant = cycle_;
      phase.word_address = start;
      phase.old_known = memory.word_known(start);
      phase.old_word = memory.word(start);
      phase.new_word = request.op == TAS ? 1u : phase.old_word + word_of(request.wdata);
      phase.new_known = request.op == TAS || phase.old_known;
      phase.promoted = false;
      table_set[r] = true;
      table_word_[r] = start;
    } else if (request.op == READ) {
      log("read", r, request);
      Response& response = response_[r];
      response.valid = true;
      response.cycle = cycle_ + 2;
      response.request = request;
      memory.read(request, response.data, response.known);
    } else {
      log("write", r, request);
      memory.store(start, request.wdata.data(), count);
      Response& response = response_[r];
      response.valid = true;
      response.cycle = cycle_ + 1;
      response.request = request;
      response.data.fill(0);
      response.known.fill(0);
    }
  }

  // store phases not yet promoted, passed ones promoted
  for (int r : store_order) {
    if (store_granted[r] || !candidate(r)) continue;
    if (!store_[r].promoted && !(taken & (1u << ((store_[r].word_address >> 3) & 7)))) {
      grant_store(r);
    } else {
      if (!store_[r].promoted) {
        log("store phase passed", r, Request{WRITE, WORD, store_[r].word_address, {}});
        counts.promotions++;
      }
      store_[r].promoted = true;
    }
  }

  // pointer
  if (last_granted >= 0) {
    int next = (last_granted + 1) % kRequesters;
    for (int j = 1; j <= kRequesters; j++) {
      int r = (last_granted + j) % kRequesters;
      if (waiting_[r].valid && !waiting_granted[r]) {
        next = r;
        break;
      }
    }
    pointer_ = next;
  }

  // end of cycle
  for (int r = 0; r < kRequesters; r++) {
    if (table_clear[r]) table_valid_[r] = false;
    if (table_set[r]) table_valid_[r] = true;
    if (waiting_granted[r]) waiting_[r].valid = false;
  }
  for (int r = 0; r < kRequesters; r++) {
    if (transfer[r]) {
      waiting_[r].valid = true;
      waiting_[r].request = *transfer[r];
      waiting_[r].transfer = cycle_;
      outstanding_[r] = true;
      current_[r] = *transfer[r];
    }
  }
  cycle_++;
}

}  // namespace dmem
