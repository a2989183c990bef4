#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <unordered_map>
#include <utility>
#include <vector>

namespace fbd {
namespace dma {

constexpr uint32_t CSR_SRC = 0x080;
constexpr uint32_t CSR_DST = 0x084;
constexpr uint32_t CSR_LENGTH = 0x088;
constexpr uint32_t CSR_CTRL = 0x08c;
constexpr uint32_t CSR_STATUS = 0x090;
constexpr uint32_t CSR_ERROR_ADDR = 0x094;

constexpr int TO_IMEM = 0;
constexpr int TO_DMEM = 1;
constexpr int TO_GAMMA = 2;
constexpr int FROM_DMEM = 3;

constexpr uint32_t LENGTH_FIELD = 0x1fffff;
constexpr uint32_t DIRECTION_FIELD = 0x6;
constexpr uint32_t START = 1u << 0;

constexpr uint32_t BUSY = 1u << 0;
constexpr uint32_t DONE = 1u << 1;
constexpr uint32_t ERROR = 1u << 2;
constexpr uint32_t ERROR_WRITE = 1u << 3;
constexpr int KIND_SHIFT = 4;

enum class Kind : uint32_t { None = 0, Response = 1, Halt = 2, Range = 3 };

constexpr uint32_t BEAT_BYTES = 16;
constexpr uint32_t MAX_BURST = 16;
constexpr uint32_t IMEM_BYTES = 0x8000;
constexpr uint32_t GAMMA_BYTES = 0x800;
constexpr uint64_t SYSTEM_BYTES = uint64_t{1} << 32;

using Beat = std::array<uint8_t, BEAT_BYTES>;

// address and beat count of every burst, split at 16 beats and at 4 KB boundaries of the system address
std::vector<std::pair<uint32_t, uint32_t>> bursts(uint32_t address, uint32_t beats);

}  // namespace dma

// system memory seen one beat-aligned beat at a time
class SystemMemory {
 public:
  virtual ~SystemMemory() = default;
  virtual dma::Beat read_beat(uint32_t address) const = 0;
  virtual void write_beat(uint32_t address, const dma::Beat &beat) = 0;
};

// sparse system memory whose unwritten bytes read as fill(address)
class SystemImage : public SystemMemory {
 public:
  explicit SystemImage(std::function<uint8_t(uint32_t)> fill = nullptr) : fill_(std::move(fill)) {}

  dma::Beat read_beat(uint32_t address) const override;
  void write_beat(uint32_t address, const dma::Beat &beat) override;

  void store(uint32_t address, const std::vector<uint8_t> &bytes);
  std::vector<uint8_t> load(uint32_t address, size_t count) const;
  bool written(uint32_t address) const { return beats_.count(address & ~(dma::BEAT_BYTES - 1)) != 0; }

 private:
  uint8_t byte(uint32_t address) const;

  std::function<uint8_t(uint32_t)> fill_;
  std::unordered_map<uint32_t, dma::Beat> beats_;
};

}  // namespace fbd
