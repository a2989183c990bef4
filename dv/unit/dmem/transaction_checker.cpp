#include "transaction_checker.h"

#include <algorithm>
#include <cstdarg>

namespace dmem {

void TransactionChecker::fail(uint64_t cycle, const char* format, ...) {
  char text[400];
  int used = std::snprintf(text, sizeof text, "cycle %llu: ", (unsigned long long)cycle);
  va_list arguments;
  va_start(arguments, format);
  std::vsnprintf(text + used, sizeof text - used, format, arguments);
  va_end(arguments);
  report_(text);
}

void TransactionChecker::system_reset() {
  flush();

  // a write caught by rst_n may or may not have reached its macros
  for (int r = 0; r < kRequesters; r++) {
    Outstanding& entry = outstanding_[r];
    if (entry.valid && writes(entry.request)) memory.forget(base(entry.request), length(entry.request.size));
    entry = Outstanding{};
  }
  uncertain_.clear();
  touches_.clear();
}

void TransactionChecker::resolve_dropped(int requester, uint64_t done_by) {
  Outstanding& entry = outstanding_[requester];
  if (writes(entry.request) && done_by >= entry.transfer + 2)
    uncertain_.push_back(
        Uncertain{base(entry.request), length(entry.request.size), entry.transfer + 1, done_by - 1});
  entry = Outstanding{};
}

void TransactionChecker::observe(const Observation& o) {
  const uint64_t t = o.cycle;
  bool in_reset[kRequesters] = {o.core_reset, o.dma_reset, false};

  for (int r = 0; r < kRequesters; r++) {
    Outstanding& entry = outstanding_[r];
    if (entry.valid && in_reset[r]) entry.reset_seen = true;
  }

  // requests whose response may have been dropped
  for (int r = 0; r < kRequesters; r++) {
    Outstanding& entry = outstanding_[r];
    if (!entry.valid) continue;
    int limit = bound(r, kind(entry.request));
    uint64_t deadline = entry.transfer + limit;
    if (entry.reset_seen) {
      if (r == CORE && o.core_idle) {
        resolve_dropped(r, t);
        continue;
      }
      if (t >= deadline) {
        if (r == CORE)
          fail(t, "core %s from cycle %llu: dmem_host_core_idle still low past the bound", describe(entry.request).c_str(),
               (unsigned long long)entry.transfer);
        resolve_dropped(r, deadline);
      }
      continue;
    }
    if (t >= deadline && !entry.late) {
      fail(t, "%s %s from cycle %llu: no response within the bound of %d", requester_name(r),
           describe(entry.request).c_str(), (unsigned long long)entry.transfer, limit);
      entry.late = true;
    }
  }

  // ready and idle
  for (int r = 0; r < kRequesters; r++) {
    const Outstanding& entry = outstanding_[r];
    if (in_reset[r]) {
      if (o.ready[r]) fail(t, "%s ready high while the requester is in reset", requester_name(r));
    } else if (entry.valid && !entry.reset_seen) {
      if (o.ready[r]) fail(t, "%s ready high with %s inside", requester_name(r), describe(entry.request).c_str());
    } else if (!entry.valid) {
      if (!o.ready[r]) fail(t, "%s ready low with nothing inside", requester_name(r));
    }
  }
  if (outstanding_[CORE].valid && !outstanding_[CORE].reset_seen && o.core_idle)
    fail(t, "dmem_host_core_idle high with core %s inside", describe(outstanding_[CORE].request).c_str());
  if (!outstanding_[CORE].valid && !o.core_idle) fail(t, "dmem_host_core_idle low with no core request inside");

  // responses
  for (int r = 0; r < kRequesters; r++) {
    if (!o.response_valid[r]) continue;
    Outstanding& entry = outstanding_[r];
    if (in_reset[r]) {
      fail(t, "%s response valid while the requester is in reset", requester_name(r));
      continue;
    }
    if (!entry.valid) {
      fail(t, "%s response with no request inside", requester_name(r));
      continue;
    }
    int latency = int(t - entry.transfer + 1);
    Kind k = kind(entry.request);
    int limit = bound(r, k);
    int minimum = entry.request.op == READ ? 4 : is_atomic(entry.request) ? 6 : 3;
    if (latency < minimum)
      fail(t, "%s %s answered after %d cycles, below the pipeline minimum of %d", requester_name(r),
           describe(entry.request).c_str(), latency, minimum);
    if (latency > limit)
      fail(t, "%s %s answered after %d cycles, bound %d", requester_name(r), describe(entry.request).c_str(),
           latency, limit);
    stats.maximum[r][k] = std::max(stats.maximum[r][k], latency);
    stats.count[r][k]++;

    Event event;
    event.grant = entry.request.op == READ ? t - 2 : t - 1;
    event.transfer = entry.transfer;
    event.requester = r;
    event.request = entry.request;
    event.data = o.response_data[r];
    events_.emplace(event.grant, event);
    entry = Outstanding{};
  }

  // transfers
  for (int r = 0; r < kRequesters; r++) {
    if (!o.valid[r] || !o.ready[r]) continue;
    Outstanding& entry = outstanding_[r];
    if (entry.valid) {
      if (entry.reset_seen)
        resolve_dropped(r, t);
      else
        continue;
    }
    entry.valid = true;
    entry.request = o.request[r];
    entry.transfer = t;
    entry.reset_seen = in_reset[r];
    entry.late = false;
  }

  if (t >= kDelay) process_until(t - kDelay);
}

void TransactionChecker::flush() { process_until(UINT64_MAX - 1); }

void TransactionChecker::process_until(uint64_t last_grant) {
  while (!events_.empty() && events_.begin()->first <= last_grant) {
    uint64_t grant = events_.begin()->first;
    std::vector<Event> events;
    auto range = events_.equal_range(grant);
    for (auto it = range.first; it != range.second; ++it) events.push_back(it->second);
    events_.erase(range.first, range.second);
    process_cycle(grant, events);
  }
}

// a region also applies when no grant of its own interval carried an event
void TransactionChecker::apply_uncertain(uint64_t grant) {
  for (const Uncertain& region : uncertain_)
    if (grant >= region.from) memory.forget(region.start, region.count);
}

void TransactionChecker::check_order(const Event& event, uint32_t word_address) {
  std::deque<Touch>& history = touches_[word_address];
  bool atomic = is_atomic(event.request);

  for (const Touch& earlier : history) {
    if (earlier.requester == event.requester) continue;

    // nothing between the phases of an atomic
    if (atomic && earlier.grant + 3 >= event.grant)
      fail(event.grant, "%s %s store phase, but %s accessed the word in cycle %llu, inside the atomic's phases",
           requester_name(event.requester), describe(event.request).c_str(), requester_name(earlier.requester),
           (unsigned long long)earlier.grant);

    // an atomic does not take the word ahead of an older waiting request
    if (atomic && !earlier.atomic && earlier.transfer < event.transfer && earlier.grant >= event.transfer + 1 &&
        earlier.grant + 4 > event.grant)
      fail(event.grant, "%s atomic %s (transfer %llu) loaded the word before the older %s request (transfer %llu)",
           requester_name(event.requester), describe(event.request).c_str(), (unsigned long long)event.transfer,
           requester_name(earlier.requester), (unsigned long long)earlier.transfer);
    if (earlier.atomic && event.transfer < earlier.transfer)
      fail(event.grant, "%s atomic (transfer %llu) loaded word 0x%05x before the older %s request (transfer %llu)",
           requester_name(earlier.requester), (unsigned long long)earlier.transfer, word_address,
           requester_name(event.requester), (unsigned long long)event.transfer);
  }

  history.push_back(Touch{event.grant, event.transfer, event.requester, atomic});
  while (!history.empty() && history.front().grant + 40 < event.grant) history.pop_front();
}

void TransactionChecker::process_cycle(uint64_t grant, std::vector<Event>& events) {
  // one access per bank and cycle
  uint32_t banks = 0;
  for (const Event& event : events) {
    uint32_t mask = is_atomic(event.request) ? 1u << ((base(event.request) >> 3) & 7) : bank_mask(event.request);
    if (banks & mask) fail(grant, "two accesses granted in one bank (inferred from response cycles)");
    banks |= mask;
  }

  apply_uncertain(grant);

  for (const Event& event : events) {
    uint32_t start = base(event.request);
    uint32_t count = length(event.request.size);
    for (uint32_t word = start; word < start + count; word += 4) check_order(event, word);

    if (is_atomic(event.request)) {
      if (grant < event.transfer + 4)
        fail(grant, "%s %s store phase granted %llu cycles after its transfer, too early for a load phase",
             requester_name(event.requester), describe(event.request).c_str(),
             (unsigned long long)(grant - event.transfer));
      uint32_t returned = word_of(event.data);
      bool known = memory.word_known(start);
      uint32_t old_word = memory.word(start);
      if (known) {
        checked_atomics_++;
        if (returned != old_word)
          fail(grant + 1, "%s %s returned 0x%08x, expected the old word 0x%08x", requester_name(event.requester),
               describe(event.request).c_str(), returned, old_word);
      }
      if (event.request.op == TAS)
        memory.store_word(start, 1);
      else if (known)
        memory.store_word(start, old_word + word_of(event.request.wdata));
      else
        memory.forget(start, 4);
    } else if (event.request.op == READ) {
      Line expected, expected_known;
      memory.read(event.request, expected, expected_known);
      for (uint32_t i = 0; i < count; i++) {
        if (!expected_known[i]) continue;
        checked_reads_++;
        if (event.data[i] != expected[i]) {
          uint32_t word = i & ~3u;
          uint32_t seen = word_of(event.data, int(word));
          uint32_t want = word_of(expected, int(word));
          fail(grant + 2, "%s %s byte 0x%05x: read 0x%02x, expected 0x%02x (word 0x%08x, expected 0x%08x)",
               requester_name(event.requester), describe(event.request).c_str(), start + i, event.data[i],
               expected[i], seen, want);
          break;
        }
      }
    } else {
      memory.store(start, event.request.wdata.data(), count);
    }
  }

  apply_uncertain(grant);
  uncertain_.erase(std::remove_if(uncertain_.begin(), uncertain_.end(),
                                  [grant](const Uncertain& region) { return region.until < grant; }),
                   uncertain_.end());
}

}  // namespace dmem
