#pragma once

#include <array>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

namespace dmem {

constexpr uint32_t kBytes = 131072;
constexpr uint32_t kSyncBytes = 4096;
constexpr uint32_t kSyncBase = kBytes - kSyncBytes;
constexpr int kBanks = 8;
constexpr int kRequesters = 3;
constexpr int kLineBytes = 64;

enum Requester { CORE = 0, DMA = 1, HOST = 2 };
enum Op { READ = 0, WRITE = 1, TAS = 2, FAA = 3 };
enum Size { WORD = 0, BEAT = 1, VECTOR = 2 };

// latency classes of the bound derivation
enum Kind { PLAIN_READ = 0, PLAIN_WRITE, WINDOW_READ, WINDOW_WRITE, ATOMIC, KINDS };

using Line = std::array<uint8_t, kLineBytes>;

struct Request {
  Op op = READ;
  Size size = WORD;
  uint32_t addr = 0;
  Line wdata{};
};

inline const char* requester_name(int requester) {
  static const char* names[] = {"core", "dma", "host"};
  return names[requester];
}

inline const char* kind_name(int kind) {
  static const char* names[] = {"plain read", "plain write", "window read", "window write", "atomic"};
  return names[kind];
}

// VBYTES of the build, 64 at 32 lanes
inline uint32_t vector_bytes = 64;

inline uint32_t length(Size size) { return size == WORD ? 4 : size == BEAT ? 16 : vector_bytes; }

inline uint32_t base(const Request& request) {
  return request.addr & (kBytes - 1) & ~(length(request.size) - 1);
}

inline bool is_atomic(const Request& request) { return request.op == TAS || request.op == FAA; }

inline bool writes(const Request& request) { return request.op != READ; }

inline bool in_window(const Request& request) { return base(request) + length(request.size) > kSyncBase; }

inline uint32_t bank_mask(const Request& request) {
  uint32_t address = base(request);
  if (request.size == WORD) return 1u << ((address >> 3) & 7);
  if (request.size == BEAT) return 3u << (2 * ((address >> 4) & 3));
  uint32_t banks = (1u << (vector_bytes / 8)) - 1;
  return (banks << ((address >> 3) & 7)) & 0xffu;
}

inline bool overlaps_word(const Request& request, uint32_t word_address) {
  uint32_t start = base(request);
  return word_address >= start && word_address < start + length(request.size);
}

inline bool overlaps(const Request& first, const Request& second) {
  uint32_t first_start = base(first);
  uint32_t second_start = base(second);
  return first_start < second_start + length(second.size) && second_start < first_start + length(first.size);
}

inline Kind kind(const Request& request) {
  if (is_atomic(request)) return ATOMIC;
  bool window = in_window(request);
  if (request.op == READ) return window ? WINDOW_READ : PLAIN_READ;
  return window ? WINDOW_WRITE : PLAIN_WRITE;
}

// derivation table, transfer to response with both cycles counted
inline int bound(int requester, int kind) {
  switch (kind) {
    case PLAIN_READ:
      return 7;
    case PLAIN_WRITE:
      return 6;
    case WINDOW_READ:
      return requester == DMA ? 19 : 15;
    case WINDOW_WRITE:
      return requester == DMA ? 18 : 14;
    case ATOMIC:
      return requester == DMA ? -1 : 18;
  }
  return -1;
}

inline uint32_t word_of(const Line& data, int offset = 0) {
  return uint32_t(data[offset]) | uint32_t(data[offset + 1]) << 8 | uint32_t(data[offset + 2]) << 16 |
         uint32_t(data[offset + 3]) << 24;
}

inline void put_word(Line& data, int offset, uint32_t value) {
  for (int i = 0; i < 4; i++) data[offset + i] = uint8_t(value >> (8 * i));
}

inline std::string describe(const Request& request) {
  static const char* ops[] = {"read", "write", "tas", "faa"};
  static const char* sizes[] = {"word", "beat", "vector"};
  char text[96];
  if (request.size == WORD && request.op != READ)
    std::snprintf(text, sizeof text, "%s %s 0x%05x data 0x%08x", ops[request.op], sizes[request.size], base(request),
                  word_of(request.wdata));
  else
    std::snprintf(text, sizeof text, "%s %s 0x%05x", ops[request.op], sizes[request.size], base(request));
  return text;
}

// byte a of the memory is bits [8a+7:8a] of the bus word that covers it
struct Memory {
  std::vector<uint8_t> data = std::vector<uint8_t>(kBytes, 0);
  std::vector<uint8_t> known = std::vector<uint8_t>(kBytes, 0);

  void forget_all() { std::fill(known.begin(), known.end(), 0); }

  void forget(uint32_t start, uint32_t count) {
    for (uint32_t i = 0; i < count; i++) known[start + i] = 0;
  }

  void store(uint32_t start, const uint8_t* source, uint32_t count) {
    for (uint32_t i = 0; i < count; i++) {
      data[start + i] = source[i];
      known[start + i] = 1;
    }
  }

  void store_word(uint32_t address, uint32_t value) {
    for (int i = 0; i < 4; i++) {
      data[address + i] = uint8_t(value >> (8 * i));
      known[address + i] = 1;
    }
  }

  uint32_t word(uint32_t address) const {
    return uint32_t(data[address]) | uint32_t(data[address + 1]) << 8 | uint32_t(data[address + 2]) << 16 |
           uint32_t(data[address + 3]) << 24;
  }

  bool word_known(uint32_t address) const {
    return known[address] && known[address + 1] && known[address + 2] && known[address + 3];
  }

  // bytes a request reads or writes, as a line with the request's bit positions
  void read(const Request& request, Line& line, Line& line_known) const {
    line.fill(0);
    line_known.fill(0);
    uint32_t start = base(request);
    for (uint32_t i = 0; i < length(request.size); i++) {
      line[i] = data[start + i];
      line_known[i] = known[start + i];
    }
  }
};

}  // namespace dmem
