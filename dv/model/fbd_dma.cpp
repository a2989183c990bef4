#include "fbd_dma.h"

#include <algorithm>
#include <stdexcept>

#include "fbd_model.h"

namespace fbd {

using namespace enc;

namespace dma {

std::vector<std::pair<uint32_t, uint32_t>> bursts(uint32_t address, uint32_t beats) {
  std::vector<std::pair<uint32_t, uint32_t>> result;
  address &= ~(BEAT_BYTES - 1);
  while (beats > 0) {
    uint32_t to_boundary = (0x1000u - (address & 0xfffu)) / BEAT_BYTES;
    uint32_t length = std::min({beats, MAX_BURST, to_boundary});
    result.push_back({address, length});
    address += length * BEAT_BYTES;
    beats -= length;
  }
  return result;
}

}  // namespace dma

// system memory image

uint8_t SystemImage::byte(uint32_t address) const {
  auto found = beats_.find(address & ~(dma::BEAT_BYTES - 1));
  if (found != beats_.end()) return found->second[address & (dma::BEAT_BYTES - 1)];
  return fill_ ? fill_(address) : 0;
}

dma::Beat SystemImage::read_beat(uint32_t address) const {
  address &= ~(dma::BEAT_BYTES - 1);
  dma::Beat beat;
  for (uint32_t k = 0; k < dma::BEAT_BYTES; ++k) beat[k] = byte(address + k);
  return beat;
}

void SystemImage::write_beat(uint32_t address, const dma::Beat &beat) {
  beats_[address & ~(dma::BEAT_BYTES - 1)] = beat;
}

void SystemImage::store(uint32_t address, const std::vector<uint8_t> &bytes) {
  for (size_t index = 0; index < bytes.size(); ++index) {
    uint32_t at = address + static_cast<uint32_t>(index);
    uint32_t base = at & ~(dma::BEAT_BYTES - 1);
    if (!beats_.count(base)) beats_[base] = read_beat(base);
    beats_[base][at & (dma::BEAT_BYTES - 1)] = bytes[index];
  }
}

std::vector<uint8_t> SystemImage::load(uint32_t address, size_t count) const {
  std::vector<uint8_t> bytes(count);
  for (size_t index = 0; index < count; ++index) bytes[index] = byte(address + static_cast<uint32_t>(index));
  return bytes;
}

// channel registers

uint32_t Model::dma_read(uint32_t offset) const {
  switch (offset) {
    case dma::CSR_SRC: return dma_source_;
    case dma::CSR_DST: return dma_destination_;
    case dma::CSR_LENGTH: return dma_length_;
    case dma::CSR_CTRL: return dma_control_;
    case dma::CSR_STATUS: return (dma_busy() ? dma::BUSY : 0) | dma_outcome_;
    case dma::CSR_ERROR_ADDR: return dma_error_address_;
    default: return 0;
  }
}

void Model::dma_write(uint32_t offset, uint32_t value, uint32_t mask) {
  auto merge = [&](uint32_t &reg, uint32_t field) { reg = ((reg & ~mask) | (value & mask)) & field; };
  switch (offset) {
    case dma::CSR_SRC: merge(dma_source_, 0xffffffffu); break;
    case dma::CSR_DST: merge(dma_destination_, 0xffffffffu); break;
    case dma::CSR_LENGTH: merge(dma_length_, dma::LENGTH_FIELD); break;
    case dma::CSR_CTRL: {
      bool start = (value & mask & dma::START) != 0;
      // a refused START drops the whole write, DIRECTION included
      if (start && (dma_busy() || dma_reset_)) break;
      merge(dma_control_, dma::DIRECTION_FIELD);
      if (start) dma_start();
      break;
    }
    default: host_error_ = true; break;
  }
}

void Model::dma_set_reset(bool reset) {
  if (reset && !dma_reset_ && dma_running_) {
    dma_running_ = false;
    dma_stopped_ = true;
    dma_outstanding_ = true;
  }
  dma_reset_ = reset;
  if (!dma_reset_ && !dma_outstanding_) dma_stopped_ = false;
}

void Model::dma_drain_end() {
  dma_outstanding_ = false;
  if (!dma_reset_) dma_stopped_ = false;
}

void Model::dma_start() {
  dma_command_.source = dma_source_ & ~(dma::BEAT_BYTES - 1);
  dma_command_.destination = dma_destination_ & ~(dma::BEAT_BYTES - 1);
  dma_command_.beats = dma_length_ >> 4;
  dma_command_.direction = static_cast<int>(dma_control_ >> 1) & 3;
  dma_outcome_ = 0;
  dma_error_address_ = 0;

  const DmaCommand &command = dma_command_;
  uint32_t internal = command.direction == dma::FROM_DMEM ? command.source : command.destination;
  uint64_t size = command.direction == dma::TO_IMEM ? dma::IMEM_BYTES
                  : command.direction == dma::TO_GAMMA ? dma::GAMMA_BYTES
                                                       : DMEM_BYTES;
  uint32_t system = command.direction == dma::FROM_DMEM ? command.destination : command.source;
  uint64_t span = static_cast<uint64_t>(dma::BEAT_BYTES) * command.beats;

  if (command.direction == dma::TO_IMEM && (!halted_ || core_reset_)) {
    dma_finish(dma::Kind::Halt, false, 0);
  } else if (internal + span > size) {
    dma_finish(dma::Kind::Range, false, internal);
  } else if (system + span > dma::SYSTEM_BYTES) {
    dma_finish(dma::Kind::Range, false, system);
  } else if (command.beats == 0) {
    dma_finish(dma::Kind::None, false, 0);
  } else {
    dma_running_ = true;
  }
}

void Model::dma_finish(dma::Kind kind, bool write, uint32_t address) {
  dma_running_ = false;
  if (kind == dma::Kind::None) {
    dma_outcome_ = dma::DONE;
    irq_status_ |= 1u << IRQ_DMA_DONE;
    return;
  }
  dma_outcome_ = dma::ERROR | (write ? dma::ERROR_WRITE : 0) | (static_cast<uint32_t>(kind) << dma::KIND_SHIFT);
  dma_error_address_ = address;
  irq_status_ |= 1u << IRQ_DMA_ERROR;
  if (kind == dma::Kind::Response) error_status_ |= 1u << ERROR_DMA_RESPONSE;
}

// transfer

dma::Beat Model::dma_read_internal(uint32_t address) const {
  if (dmem_.empty()) throw std::logic_error("DMA from the data memory in a model built without it");
  dma::Beat beat;
  std::copy_n(dmem_.begin() + address, dma::BEAT_BYTES, beat.begin());
  return beat;
}

void Model::dma_write_internal(int direction, uint32_t address, const dma::Beat &beat) {
  std::array<uint32_t, 4> words{};
  for (uint32_t k = 0; k < dma::BEAT_BYTES; ++k) words[k / 4] |= static_cast<uint32_t>(beat[k]) << (8 * (k % 4));

  if (direction == dma::TO_IMEM) {
    imem_.at(address / dma::BEAT_BYTES) = Bundle{{words[0], words[1], words[2], words[3]}};
  } else if (direction == dma::TO_DMEM) {
    if (dmem_.empty()) throw std::logic_error("DMA into the data memory in a model built without it");
    std::copy(beat.begin(), beat.end(), dmem_.begin() + address);
  } else {
    for (uint32_t k = 0; k < 4; ++k) pixel_.write_shadow(address / 4 + k, words[k]);
  }
}

bool Model::dma_transfer(SystemMemory &memory, std::optional<uint32_t> failing) {
  if (!dma_running_) return false;
  const DmaCommand command = dma_command_;
  std::optional<uint32_t> failing_beat;
  if (failing) failing_beat = *failing & ~(dma::BEAT_BYTES - 1);

  // Beats before a failing read beat are still written. A failing write burst and every burst after it are left
  // out, although bursts already accepted before the response arrives will reach system memory in full.
  if (command.direction != dma::FROM_DMEM) {
    for (uint32_t beat = 0; beat < command.beats; ++beat) {
      uint32_t system = command.source + dma::BEAT_BYTES * beat;
      if (failing_beat && system == *failing_beat) {
        dma_finish(dma::Kind::Response, false, system);
        return true;
      }
      dma_write_internal(command.direction, command.destination + dma::BEAT_BYTES * beat, memory.read_beat(system));
    }
    dma_finish(dma::Kind::None, false, 0);
    return true;
  }

  uint32_t internal = command.source;
  for (const auto &burst : dma::bursts(command.destination, command.beats)) {
    if (failing_beat && *failing_beat - burst.first < dma::BEAT_BYTES * burst.second) {
      dma_finish(dma::Kind::Response, true, burst.first);
      return true;
    }
    for (uint32_t beat = 0; beat < burst.second; ++beat) {
      memory.write_beat(burst.first + dma::BEAT_BYTES * beat, dma_read_internal(internal));
      internal += dma::BEAT_BYTES;
    }
  }
  dma_finish(dma::Kind::None, false, 0);
  return true;
}

}  // namespace fbd
