#include "fbd_model.h"

namespace fbd {

using namespace enc;

namespace {

uint32_t byte_mask(uint32_t strobe) {
  uint32_t mask = 0;
  for (int k = 0; k < 4; ++k) {
    if (strobe & (1u << k)) mask |= 0xffu << (8 * k);
  }
  return mask;
}

void merge(uint32_t &reg, uint32_t value, uint32_t mask, uint32_t field) {
  reg = ((reg & ~mask) | (value & mask)) & field;
}

bool in_coef(uint32_t offset) {
  return offset >= CSR_COEF_BASE && offset < CSR_COEF_BASE + COEF_SETS * COEF_SET_STRIDE;
}

constexpr uint32_t CSR_GAMMA_CTRL = 0x0c0;
constexpr uint32_t CSR_GAMMA_STATUS = 0x0c4;
constexpr uint32_t CSR_GAMMA_ZERO = 0x0c8;
constexpr uint32_t CSR_CHROMA_DOWN = 0x0e0;
constexpr uint32_t CSR_CHROMA_UP = 0x0e4;
constexpr uint32_t CHROMA_UP_FIELD = 0xfffff;
constexpr uint32_t GAMMA_WINDOW_BYTES = 0x800;

bool in_gamma_zero(uint32_t offset) { return offset >= CSR_GAMMA_ZERO && offset < CSR_GAMMA_ZERO + 16; }

bool in_dma(uint32_t offset) { return offset >= dma::CSR_SRC && offset <= dma::CSR_ERROR_ADDR; }

constexpr uint32_t coef_field(int word) {
  return word <= 1 ? 0x0fff0fffu : word == 2 ? 0x001f0fffu : 0xffffffffu;
}

}  // namespace

bool Model::csr_mapped(uint32_t offset) const {
  if (offset & 3) return false;
  if (offset <= CSR_SCRATCH) return true;
  if (offset >= CSR_IN_FORMAT && offset <= CSR_STREAM_STATUS) return true;
  if (in_dma(offset)) return true;
  if (config_.has_data_memory && offset == CSR_HOST_FAA_ADDEND) return true;
  if (config_.has_pixel && (offset == CSR_GAMMA_CTRL || offset == CSR_GAMMA_STATUS || in_gamma_zero(offset) ||
                            offset == CSR_CHROMA_DOWN || offset == CSR_CHROMA_UP))
    return true;
  return in_coef(offset);
}

uint32_t Model::csr_read(uint32_t offset, bool host) const {
  if (in_coef(offset)) {
    int set = static_cast<int>((offset - CSR_COEF_BASE) / COEF_SET_STRIDE);
    int word = static_cast<int>((offset % COEF_SET_STRIDE) / 4);
    return word < 5 ? coef_words_[set][word] : 0;
  }
  if (in_dma(offset)) return dma_read(offset);
  switch (offset) {
    case CSR_ID: return FBD_ID_VALUE;
    case CSR_PARAMS:
      return static_cast<uint32_t>(lanes_) | (static_cast<uint32_t>(rows_) << 8) |
             (static_cast<uint32_t>(config_.max_line / 16) << 16);
    case CSR_CTRL: return (core_reset_ ? 1u << CTRL_CORE_RESET : 0) | (dma_reset_ ? 1u << CTRL_DMA_RESET : 0);
    case CSR_STATUS:
      return (!halted_ && !core_reset_ ? 1u << STATUS_RUNNING : 0) | (halted_ ? 1u << STATUS_HALTED : 0) |
             (core_reset_ ? 1u << STATUS_CORE_RESET : 0) |
             (dma_reset_ || dma_stopped_ ? 1u << STATUS_DMA_RESET : 0) |
             (waiting_ ? 1u << STATUS_WAITING : 0) | (cause_ ? 1u << STATUS_ERROR : 0);
    case CSR_START_PC: return start_pc_;
    case CSR_PC: return pc_;
    case CSR_CAUSE: return cause_;
    case CSR_ERROR_PC: return error_pc_;
    case CSR_CYCLE_LO: return static_cast<uint32_t>(cycle_);
    case CSR_CYCLE_HI: return host ? cycle_hi_latch_ : static_cast<uint32_t>(cycle_ >> 32);
    case CSR_LINE_CYCLES: return line_cycles_;
    case CSR_IRQ_STATUS: return irq_status_;
    case CSR_IRQ_ENABLE: return irq_enable_;
    case CSR_ERROR_STATUS: return error_status_;
    case CSR_SCRATCH: return scratch_;
    case CSR_IN_FORMAT: return in_format_;
    case CSR_LINE_WIDTH: return line_width_;
    case CSR_WFL_THRESHOLD: return wfl_threshold_;
    case CSR_OUT_WIDTH: return out_width_;
    case CSR_MOD_BASE: return mod_base_;
    case CSR_MOD_SIZE: return mod_size_;
    case CSR_STREAM_STATUS: return static_cast<uint32_t>(input_.held());
    case CSR_GAMMA_CTRL: return pixel_.armed() ? 1 : 0;
    case CSR_GAMMA_STATUS: return static_cast<uint32_t>(pixel_.active_bank());
    case CSR_CHROMA_DOWN: return chroma_down_;
    case CSR_CHROMA_UP: return chroma_up_;
    case CSR_HOST_FAA_ADDEND: return host_faa_addend_;
    default: return 0;
  }
}

// csrw reaches only the registers with a yes in the Core column
void Model::csr_write_core(uint32_t offset, uint32_t value) {
  if (in_coef(offset)) {
    int set = static_cast<int>((offset - CSR_COEF_BASE) / COEF_SET_STRIDE);
    int word = static_cast<int>((offset % COEF_SET_STRIDE) / 4);
    if (word < 5) coef_words_[set][word] = value & coef_field(word);
    return;
  }
  switch (offset) {
    case CSR_SCRATCH: scratch_ = value; break;
    case CSR_WFL_THRESHOLD: wfl_threshold_ = value & 0x7f; break;
    case CSR_OUT_WIDTH: out_width_ = value & 0xffff; break;
    case CSR_MOD_BASE: mod_base_ = value & 0x1ffff; break;
    case CSR_MOD_SIZE: mod_size_ = value & 0x3ffff; break;
    case CSR_GAMMA_CTRL:
      if (config_.has_pixel) pixel_.set_arm(value & 1);
      break;
    case CSR_CHROMA_DOWN:
      if (config_.has_pixel) chroma_down_ = value;
      break;
    case CSR_CHROMA_UP:
      if (config_.has_pixel) chroma_up_ = value & CHROMA_UP_FIELD;
      break;
    default: break;
  }
}

void Model::host_write(uint32_t offset, uint32_t value, uint32_t strobe) {
  host_error_ = false;
  uint32_t mask = byte_mask(strobe);

  if (offset >= HOST_IMEM_BASE && offset < HOST_IMEM_BASE + IMEM_DEPTH * 16) {
    if (!halted_ || core_reset_) {
      host_error_ = true;
      error_status_ |= 1u << ERROR_IMEM_WRITE;
      irq_status_ |= 1u << IRQ_IMEM_ERROR;
      return;
    }
    uint32_t word = (offset - HOST_IMEM_BASE) / 4;
    if (word % 4 < 3) {
      imem_stage_[word % 4] = value;
    } else {
      imem_[word / 4] = Bundle{{imem_stage_[0], imem_stage_[1], imem_stage_[2], value}};
    }
    return;
  }

  // the data memory takes whole words only, and the atomic aliases are read-only
  if (config_.has_data_memory && offset >= HOST_DMEM_BASE && offset < HOST_DMEM_BASE + DMEM_BYTES) {
    if ((strobe & 0xf) != 0xf) {
      host_error_ = true;
      return;
    }
    set_dmem_word(offset - HOST_DMEM_BASE, value);
    return;
  }
  if (config_.has_data_memory && offset >= HOST_TAS_BASE && offset < HOST_FAA_BASE + SYNC_BYTES) {
    host_error_ = true;
    return;
  }

  // the shadow window and GAMMA_ZERO ignore wstrb
  if (config_.has_pixel && offset >= HOST_GAMMA_BASE && offset < HOST_GAMMA_BASE + GAMMA_WINDOW_BYTES) {
    pixel_.write_shadow((offset - HOST_GAMMA_BASE) >> 2, value);
    return;
  }

  if (offset >= 0x1000 || !csr_mapped(offset)) {
    host_error_ = true;
    return;
  }

  if (in_gamma_zero(offset)) {
    pixel_.write_zero(static_cast<int>((offset - CSR_GAMMA_ZERO) >> 2), value);
    return;
  }

  if (in_coef(offset)) {
    int set = static_cast<int>((offset - CSR_COEF_BASE) / COEF_SET_STRIDE);
    int word = static_cast<int>((offset % COEF_SET_STRIDE) / 4);
    if (word < 5) merge(coef_words_[set][word], value, mask, coef_field(word));
    return;
  }

  if (in_dma(offset)) {
    dma_write(offset, value, mask);
    return;
  }

  switch (offset) {
    case CSR_CTRL: {
      uint32_t bits = value & mask;
      bool was_reset = core_reset_;
      bool reset = (mask & 0xff) ? (bits >> CTRL_CORE_RESET) & 1 : core_reset_;
      if (mask & 0xff) dma_set_reset((bits >> CTRL_DMA_RESET) & 1);
      if (reset && !core_reset_) core_reset();
      core_reset_ = reset;
      if (bits & (1u << CTRL_HALT)) {
        if (!halted_) halt_now();
      } else if ((bits & (1u << CTRL_RUN)) && !was_reset && !dma_holds_run()) {
        run();
      }
      break;
    }
    case CSR_START_PC: merge(start_pc_, value, mask, IMEM_DEPTH - 1); break;
    case CSR_IRQ_STATUS: irq_status_ &= ~(value & mask); break;
    case CSR_IRQ_ENABLE: merge(irq_enable_, value, mask, 0xff); break;
    case CSR_ERROR_STATUS: error_status_ &= ~(value & mask & 0xf); break;
    case CSR_SCRATCH: merge(scratch_, value, mask, 0xffffffffu); break;
    case CSR_IN_FORMAT: merge(in_format_, value, mask, 0x7); break;
    case CSR_LINE_WIDTH: merge(line_width_, value, mask, 0x3fff); break;
    case CSR_WFL_THRESHOLD: merge(wfl_threshold_, value, mask, 0x7f); break;
    case CSR_OUT_WIDTH: merge(out_width_, value, mask, 0xffff); break;
    case CSR_MOD_BASE: merge(mod_base_, value, mask, 0x1ffff); break;
    case CSR_MOD_SIZE: merge(mod_size_, value, mask, 0x3ffff); break;
    case CSR_GAMMA_CTRL:
      if (strobe & 1) pixel_.set_arm(value & 1);
      break;
    case CSR_CHROMA_DOWN: merge(chroma_down_, value, mask, 0xffffffffu); break;
    case CSR_CHROMA_UP: merge(chroma_up_, value, mask, CHROMA_UP_FIELD); break;
    case CSR_HOST_FAA_ADDEND: merge(host_faa_addend_, value, mask, 0xffffffffu); break;
    default: host_error_ = true; break;
  }
}

uint32_t Model::host_read(uint32_t offset) {
  host_error_ = false;

  if (offset >= HOST_IMEM_BASE && offset < HOST_IMEM_BASE + IMEM_DEPTH * 16) {
    if (!halted_ || core_reset_) {
      host_error_ = true;
      error_status_ |= 1u << ERROR_IMEM_WRITE;
      irq_status_ |= 1u << IRQ_IMEM_ERROR;
      return 0;
    }
    uint32_t word = (offset - HOST_IMEM_BASE) / 4;
    return imem_[word / 4].word[word % 4];
  }

  if (config_.has_data_memory && offset >= HOST_DMEM_BASE && offset < HOST_DMEM_BASE + DMEM_BYTES) {
    return dmem_word(offset - HOST_DMEM_BASE);
  }
  if (config_.has_data_memory && offset >= HOST_TAS_BASE && offset < HOST_FAA_BASE + SYNC_BYTES) {
    bool add = offset >= HOST_FAA_BASE;
    uint32_t address = SYNC_BASE + (offset - (add ? HOST_FAA_BASE : HOST_TAS_BASE));
    uint32_t old = dmem_word(address);
    set_dmem_word(address, add ? old + host_faa_addend_ : 1);
    return old;
  }

  if (config_.has_pixel && offset >= HOST_GAMMA_BASE && offset < HOST_GAMMA_BASE + GAMMA_WINDOW_BYTES) return 0;

  if (offset >= 0x1000 || !csr_mapped(offset)) {
    host_error_ = true;
    return 0;
  }
  uint32_t value = csr_read(offset, true);
  if (offset == CSR_CYCLE_LO) cycle_hi_latch_ = static_cast<uint32_t>(cycle_ >> 32);
  return value;
}

uint32_t Model::dmem_word(uint32_t address) const {
  address &= (DMEM_BYTES - 1) & ~3u;
  return static_cast<uint32_t>(dmem_[address]) | (static_cast<uint32_t>(dmem_[address + 1]) << 8) |
         (static_cast<uint32_t>(dmem_[address + 2]) << 16) | (static_cast<uint32_t>(dmem_[address + 3]) << 24);
}

void Model::set_dmem_word(uint32_t address, uint32_t value) {
  address &= (DMEM_BYTES - 1) & ~3u;
  for (int k = 0; k < 4; ++k) dmem_[address + k] = static_cast<uint8_t>(value >> (8 * k));
}

}  // namespace fbd
