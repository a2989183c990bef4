#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <optional>
#include <random>
#include <string>
#include <vector>

#include "Vfbd_host.h"
#include "Vfbd_host___024root.h"
#include "verilated.h"
#include "../../coverage/fbd_coverage.h"

namespace {

constexpr int kLanes = TB_LANES;
constexpr int kWinRows = TB_WIN_ROWS;
constexpr int kMaxLine = TB_MAX_LINE;
constexpr int kCoefSets = 16;
constexpr int kCoefSetBits = 129;
constexpr int kMaxReported = 10;
constexpr int kOkay = 0;
constexpr int kSlvErr = 2;

// control page offsets, from the interface register table
enum Offset : uint32_t {
  ID = 0x000,
  PARAMS = 0x004,
  CTRL = 0x008,
  STATUS = 0x00c,
  START_PC = 0x010,
  PC = 0x014,
  CAUSE = 0x018,
  ERROR_PC = 0x01c,
  CYCLE_LO = 0x020,
  CYCLE_HI = 0x024,
  LINE_CYCLES = 0x028,
  IRQ_STATUS = 0x02c,
  IRQ_ENABLE = 0x030,
  ERROR_STATUS = 0x034,
  SCRATCH = 0x038,
  IN_FORMAT = 0x040,
  LINE_WIDTH = 0x044,
  WFL_THRESHOLD = 0x048,
  OUT_WIDTH = 0x04c,
  MOD_BASE = 0x050,
  MOD_SIZE = 0x054,
  STREAM_STATUS = 0x058,
  DMA_SRC = 0x080,
  DMA_DST = 0x084,
  DMA_LENGTH = 0x088,
  DMA_CTRL = 0x08c,
  DMA_STATUS = 0x090,
  DMA_ERROR_ADDR = 0x094,
  GAMMA_CTRL = 0x0c0,
  GAMMA_STATUS = 0x0c4,
  GAMMA_ZERO0 = 0x0c8,
  CHROMA_DOWN = 0x0e0,
  CHROMA_UP = 0x0e4,
  FAA_ADDEND = 0x0f0,
  COEF_BASE = 0x400,
};

constexpr uint32_t kGammaBase = 0x50000;
constexpr uint32_t kGammaLimit = 0x507ff;

// data memory window and the atomic aliases of the synchronisation window
constexpr uint32_t kDmemBase = 0x20000;
constexpr uint32_t kDmemLimit = 0x3ffff;
constexpr uint32_t kTasBase = 0x40000;
constexpr uint32_t kFaaBase = 0x41000;
constexpr uint32_t kAliasLimit = 0x41fff;
constexpr uint32_t kSyncBase = 0x1f000;
constexpr uint32_t kSyncBytes = 0x1000;

// request operations and sizes of the data memory port
constexpr int kMemRead = 0;
constexpr int kMemWrite = 1;
constexpr int kMemTas = 2;
constexpr int kMemFaa = 3;
constexpr int kMemWord = 0;

const std::vector<uint32_t> kNamedOffsets = {
    ID,          PARAMS,     CTRL,         STATUS,     START_PC,  PC,        CAUSE,
    ERROR_PC,    CYCLE_LO,   CYCLE_HI,     LINE_CYCLES, IRQ_STATUS, IRQ_ENABLE, ERROR_STATUS,
    SCRATCH,     IN_FORMAT,  LINE_WIDTH,   WFL_THRESHOLD, OUT_WIDTH, MOD_BASE, MOD_SIZE,
    STREAM_STATUS, DMA_SRC, DMA_DST, DMA_LENGTH, DMA_CTRL, DMA_STATUS, DMA_ERROR_ADDR, FAA_ADDEND};

// dma directions with writes through the host, and error kinds, from the DMA_CTRL and DMA_STATUS rows
constexpr uint32_t kToImem = 0;
constexpr uint32_t kToGamma = 2;
constexpr uint32_t kKindNone = 0;
constexpr uint32_t kKindResponse = 1;

const std::vector<uint32_t> kCoreWritable = {SCRATCH, OUT_WIDTH, MOD_BASE, MOD_SIZE, WFL_THRESHOLD};

// pixel slot registers, from the pixel chapter's register table
const std::vector<uint32_t> kPixelOffsets = {GAMMA_CTRL,      GAMMA_STATUS,    GAMMA_ZERO0,  GAMMA_ZERO0 + 4,
                                             GAMMA_ZERO0 + 8, GAMMA_ZERO0 + 12, CHROMA_DOWN, CHROMA_UP};
const std::vector<uint32_t> kPixelCoreWritable = {GAMMA_CTRL, CHROMA_DOWN, CHROMA_UP};

bool is_coef(uint32_t offset) { return offset >= 0x400 && offset < 0x400 + 32 * kCoefSets; }
bool is_gamma_zero(uint32_t offset) { return offset >= GAMMA_ZERO0 && offset <= GAMMA_ZERO0 + 12; }
bool is_gamma_window(uint32_t address) { return address >= kGammaBase && address <= kGammaLimit; }
bool is_dmem_window(uint32_t address) { return address >= kDmemBase && address <= kDmemLimit; }
bool is_alias_window(uint32_t address) { return address >= kTasBase && address <= kAliasLimit; }

// data memory byte address of a host access in the window or an alias, bits [1:0] cleared
uint32_t dmem_address_of(uint32_t address) {
  if (is_alias_window(address)) return kSyncBase + (address & (kSyncBytes - 4));
  return (address - kDmemBase) & ~3u;
}

// contents of a word never written, the same in the memory stand-in and the model
uint32_t initial_word(uint32_t word) { return word * 0x9e3779b1u ^ 0x5bd1e995u; }

// expected data memory request of one host access
struct MemRequest {
  int op = kMemRead;
  uint32_t address = 0;
  uint32_t wdata = 0;
};

uint32_t strobe_mask(uint8_t strobe) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; b++) {
    if (strobe & (1u << b)) mask |= 0xffu << (8 * b);
  }
  return mask;
}

// inputs of one cycle seen by the host unit
struct CycleInputs {
  bool core_rst_n = true;
  bool running = false;
  bool halted = true;
  bool waiting = false;
  uint32_t pc = 0;
  bool error = false;
  uint32_t cause = 0;
  uint32_t error_pc = 0;
  bool halt_event = false;
  bool line_start = false;
  bool line_stop = false;
  bool line_short = false;
  bool line_long = false;
  uint32_t in_count = 0;
  uint32_t out_count = 0;
  uint32_t csr_raddr = 0;
  bool csr_write = false;
  uint32_t csr_waddr = 0;
  uint32_t csr_wdata = 0;
  bool gamma_armed = false;
  bool gamma_bank = false;
  bool gamma_swap = false;
  bool dma_busy = false;
  bool dma_draining = false;
  bool dma_finish = false;
  uint32_t dma_kind = 0;
  bool dma_error_write = false;
  uint32_t dma_error_address = 0;
};

struct Access {
  bool write = false;
  uint32_t address = 0;
  uint32_t data = 0;
  uint8_t strobe = 0xf;
  int dmem_requests = 0;
};

struct PortWrite {
  bool valid = false;
  uint32_t address = 0;
  std::array<uint32_t, 4> data{};
};

// gamma shadow write or GAMMA_CTRL write seen at the pixel slot
struct GammaWrite {
  bool valid = false;
  uint32_t address = 0;
  uint32_t data = 0;
};

// register model, written from the interface tables and the meeting-request rules
class Model {
 public:
  void reset() {
    core_reset = dma_reset = false;
    start_pc = cause = error_pc = 0;
    cycle = 0;
    cycle_high_latch = 0;
    line_active = false;
    line_start_cycle = 0;
    line_cycles = 0;
    irq_status = irq_enable = error_status = 0;
    scratch = 0;
    in_format = 1;
    line_width = kMaxLine;
    wfl_threshold = 0;
    out_width = kMaxLine;
    mod_base = mod_size = 0;
    chroma_down = chroma_up = 0;
    for (auto& set : coef) set.fill(0);
    faa_addend = 0;
    run_pulse = halt_pulse = irq = false;
    read_started = false;
    dma_source = dma_destination = dma_length = dma_direction = 0;
    dma_start_pulse = dma_to_imem = false;
    dma_done = dma_error = dma_error_write = false;
    dma_kind = dma_error_address = 0;
  }

  bool dma_busy(const CycleInputs& in) const { return dma_start_pulse || in.dma_busy || in.dma_finish; }
  bool dma_imem_busy(const CycleInputs& in) const { return dma_to_imem && (dma_start_pulse || in.dma_busy); }

  // read as the host (or, with core_view, as csrr) would; returns -1 when unmapped
  int64_t value_of(uint32_t offset, bool core_view, const CycleInputs& in) const {
    offset &= 0xffc;
    if (is_coef(offset)) {
      const int set = (offset - 0x400) / 32;
      const int word = ((offset - 0x400) % 32) / 4;
      return word < 5 ? coef[set][word] : 0;
    }
    switch (offset) {
      case ID:
        return 0xfbd00100u;
      case PARAMS:
        return (static_cast<uint32_t>(kMaxLine / 16) << 16) | (kWinRows << 8) | kLanes;
      case CTRL:
        return (core_reset ? 4u : 0u) | (dma_reset ? 8u : 0u);
      case STATUS:
        return (in.running ? 1u : 0u) | (in.halted ? 2u : 0u) |
               ((!in.core_rst_n || core_reset) ? 4u : 0u) | ((dma_reset || in.dma_draining) ? 8u : 0u) |
               (in.waiting ? 16u : 0u) | (cause != 0 ? 32u : 0u);
      case START_PC:
        return start_pc;
      case PC:
        return in.pc;
      case CAUSE:
        return cause;
      case ERROR_PC:
        return error_pc;
      case CYCLE_LO:
        return static_cast<uint32_t>(cycle);
      case CYCLE_HI:
        return core_view ? static_cast<uint32_t>(cycle >> 32) : cycle_high_latch;
      case LINE_CYCLES:
        return line_cycles;
      case IRQ_STATUS:
        return irq_status;
      case IRQ_ENABLE:
        return irq_enable;
      case ERROR_STATUS:
        return error_status;
      case SCRATCH:
        return scratch;
      case IN_FORMAT:
        return in_format;
      case LINE_WIDTH:
        return line_width;
      case WFL_THRESHOLD:
        return wfl_threshold;
      case OUT_WIDTH:
        return out_width;
      case MOD_BASE:
        return mod_base;
      case MOD_SIZE:
        return mod_size;
      case STREAM_STATUS:
        return (in.out_count << 8) | in.in_count;
      case DMA_SRC:
        return dma_source;
      case DMA_DST:
        return dma_destination;
      case DMA_LENGTH:
        return dma_length;
      case DMA_CTRL:
        return dma_direction << 1;
      case DMA_STATUS:
        return (dma_busy(in) ? 1u : 0u) | (dma_done ? 2u : 0u) | (dma_error ? 4u : 0u) |
               (dma_error_write ? 8u : 0u) | (dma_kind << 4);
      case DMA_ERROR_ADDR:
        return dma_error_address;
      case GAMMA_CTRL:
        return in.gamma_armed ? 1 : 0;
      case GAMMA_STATUS:
        return in.gamma_bank ? 1 : 0;
      case GAMMA_ZERO0:
      case GAMMA_ZERO0 + 4:
      case GAMMA_ZERO0 + 8:
      case GAMMA_ZERO0 + 12:
        return 0;
      case CHROMA_DOWN:
        return chroma_down;
      case CHROMA_UP:
        return chroma_up;
      case FAA_ADDEND:
        return faa_addend;
      default:
        return -1;
    }
  }

  static bool read_only(uint32_t offset) {
    switch (offset & 0xffc) {
      case ID:
      case PARAMS:
      case STATUS:
      case PC:
      case CAUSE:
      case ERROR_PC:
      case CYCLE_LO:
      case CYCLE_HI:
      case LINE_CYCLES:
      case STREAM_STATUS:
      case DMA_STATUS:
      case DMA_ERROR_ADDR:
      case GAMMA_STATUS:
        return true;
      default:
        return false;
    }
  }

  bool imem_allowed(const CycleInputs& in) const {
    return in.halted && in.core_rst_n && !core_reset && !run_pulse;
  }

  // one clock edge with the host access that took effect in this cycle, the
  // core's write and the events; the result holds the expected response
  struct StepResult {
    int response = kOkay;
    uint32_t rdata = 0;
    PortWrite port_write;
    bool imem_read_allowed = false;
    GammaWrite shadow_write;
    GammaWrite arm_write;
    bool dmem_request = false;
  };

  uint32_t dmem_word(uint32_t address) const {
    auto found = dmem.find(address >> 2);
    return found == dmem.end() ? initial_word(address >> 2) : found->second;
  }

  // the request a data memory access must send, with the addend as it stands now
  MemRequest request_of(const Access& access) const {
    MemRequest request;
    const uint32_t address = access.address & 0xfffff;
    request.address = dmem_address_of(address);
    if (access.write) {
      request.op = kMemWrite;
      request.wdata = access.data;
    } else if (is_alias_window(address)) {
      request.op = address >= kFaaBase ? kMemFaa : kMemTas;
      request.wdata = request.op == kMemFaa ? faa_addend : 0;
    }
    return request;
  }

  StepResult step(const CycleInputs& in, const Access* write, const Access* read,
                  const Access* imem_read_start) {
    StepResult result;
    Model next = *this;
    bool run_fire = false;
    bool halt_request = false;
    bool imem_error = false;
    bool dma_start = false;

    if (write) {
      const uint32_t address = write->address & 0xfffff;
      if (address < 0x1000) {
        const int64_t current = value_of(address, false, in);
        if (current < 0 || read_only(address)) {
          result.response = kSlvErr;
        } else {
          const uint32_t mask = strobe_mask(write->strobe);
          const uint32_t ones = write->data & mask;
          const uint32_t merged = (static_cast<uint32_t>(current) & ~mask) | ones;
          const uint32_t offset = address & 0xffc;
          if (offset == DMA_CTRL) {
            // a START that cannot be taken drops the whole write
            const bool start_request = ones & 1;
            if (!start_request || !(dma_busy(in) || dma_reset || in.dma_draining)) {
              next.dma_direction = (merged >> 1) & 3;
              dma_start = start_request;
            } else {
              next.dma_starts_ignored++;
            }
          }
          next.host_write(offset, merged, ones);
          if (offset == GAMMA_CTRL && (write->strobe & 1)) {
            result.arm_write.valid = true;
            result.arm_write.data = merged & 1;
          }
          if (is_gamma_zero(offset)) {
            result.shadow_write.valid = true;
            result.shadow_write.address = 0x200 | ((offset - GAMMA_ZERO0) >> 2);
            result.shadow_write.data = write->data;
          }
          if (offset == CTRL) {
            halt_request = ones & 2;
            const bool runnable = (ones & 1) && !halt_request && in.halted && in.core_rst_n && !core_reset &&
                                  !(merged & 4);
            run_fire = runnable && !dma_imem_busy(in);
            if (runnable && !run_fire) next.runs_blocked++;
          }
        }
      } else if (address >= 0x10000 && address < 0x18000) {
        if (!imem_allowed(in)) {
          result.response = kSlvErr;
          imem_error = true;
        } else {
          const uint32_t word = (address >> 2) & 3;
          if (word < 3) {
            next.staged[word] = write->data;
          } else {
            result.port_write.valid = true;
            result.port_write.address = (address - 0x10000) >> 4;
            result.port_write.data = {staged[0], staged[1], staged[2], write->data};
            next.imem[result.port_write.address] = result.port_write.data;
          }
        }
      } else if (is_gamma_window(address)) {
        result.shadow_write.valid = true;
        result.shadow_write.address = (address >> 2) & 0x1ff;
        result.shadow_write.data = write->data;
      } else if (is_dmem_window(address) && write->strobe == 0xf) {
        result.dmem_request = true;
        next.dmem[dmem_address_of(address) >> 2] = write->data;
      } else {
        // unmapped, an alias write, or a data memory write without every byte
        result.response = kSlvErr;
      }
    }

    if (read) {
      const uint32_t address = read->address & 0xfffff;
      if (address < 0x1000) {
        const int64_t value = value_of(address, false, in);
        if (value < 0) {
          result.response = kSlvErr;
        } else {
          result.rdata = static_cast<uint32_t>(value);
          if ((address & 0xffc) == CYCLE_LO) next.cycle_high_latch = static_cast<uint32_t>(cycle >> 32);
        }
      } else if (address >= 0x10000 && address < 0x18000) {
        if (read_started) {
          const uint32_t word = (address >> 2) & 3;
          result.rdata = read_snapshot[word];
          next.read_started = false;
        } else {
          // refused in its first cycle
          if (imem_allowed(in)) result.response = -1;
          else result.response = kSlvErr;
          imem_error = true;
        }
      } else if (is_gamma_window(address)) {
        result.rdata = 0;
      } else if (is_dmem_window(address) || is_alias_window(address)) {
        const MemRequest request = request_of(*read);
        const uint32_t old = dmem_word(request.address);
        result.dmem_request = true;
        result.rdata = old;
        if (request.op == kMemTas) next.dmem[request.address >> 2] = 1;
        if (request.op == kMemFaa) next.dmem[request.address >> 2] = old + faa_addend;
      } else {
        result.response = kSlvErr;
      }
    }

    // the bundle is read when the port carries the read, a later dma write does not change it
    if (imem_read_start) {
      result.imem_read_allowed = imem_allowed(in);
      next.read_started = true;
      auto found = imem.find((imem_read_start->address & 0x7fff) >> 4);
      next.read_snapshot = found == imem.end() ? std::array<uint32_t, 4>{} : found->second;
    }

    // dma start and end
    next.dma_start_pulse = dma_start;
    if (dma_start) {
      next.dma_to_imem = next.dma_direction == kToImem;
      next.dma_done = next.dma_error = next.dma_error_write = false;
      next.dma_kind = next.dma_error_address = 0;
    } else if (in.dma_finish) {
      next.dma_done = in.dma_kind == kKindNone;
      next.dma_error = in.dma_kind != kKindNone;
      if (in.dma_kind != kKindNone) {
        next.dma_error_write = in.dma_error_write;
        next.dma_kind = in.dma_kind;
        next.dma_error_address = in.dma_error_address;
      }
    }

    // core control register writes win over the host
    if (in.csr_write) next.core_write(in.csr_waddr & 0xffc, in.csr_wdata);
    if (in.csr_write && (in.csr_waddr & 0xffc) == GAMMA_CTRL) {
      result.arm_write.valid = true;
      result.arm_write.data = in.csr_wdata & 1;
    }

    // events win over a clear
    uint32_t irq_events = 0;
    if (in.halt_event) irq_events |= 1;
    if (in.error) irq_events |= 2;
    if (in.line_short || in.line_long) irq_events |= 4;
    if (imem_error) irq_events |= 8;
    if (in.dma_finish) irq_events |= in.dma_kind == kKindNone ? 16 : 32;
    if (in.line_start) irq_events |= 64;
    if (in.gamma_swap) irq_events |= 128;
    uint32_t error_events = 0;
    if (in.line_short) error_events |= 1;
    if (in.line_long) error_events |= 2;
    if (imem_error) error_events |= 4;
    if (in.dma_finish && in.dma_kind == kKindResponse) error_events |= 8;
    next.irq_status |= irq_events;
    next.error_status |= error_events;

    if (in.error) {
      next.cause = in.cause;
      next.error_pc = in.error_pc;
    } else if (run_fire) {
      next.cause = 0;
      next.error_pc = 0;
    }

    // line cycles, from the release cycle to the stop cycle; a halt drops an open count
    if (in.line_stop && line_active) next.line_cycles = static_cast<uint32_t>(cycle - line_start_cycle);
    if (in.line_start) {
      next.line_active = true;
      next.line_start_cycle = cycle;
    } else if (in.line_stop || in.halted) {
      next.line_active = false;
    }

    next.irq = (irq_status & irq_enable) != 0;
    next.run_pulse = run_fire;
    next.halt_pulse = halt_request;
    next.cycle = cycle + 1;
    *this = next;
    return result;
  }

  void host_write(uint32_t offset, uint32_t merged, uint32_t ones) {
    if (is_coef(offset)) {
      write_coef(offset, merged);
      return;
    }
    switch (offset) {
      case CTRL:
        core_reset = merged & 4;
        dma_reset = merged & 8;
        break;
      case START_PC:
        start_pc = merged & 0x7ff;
        break;
      case IRQ_STATUS:
        irq_status &= ~ones & 0xff;
        break;
      case IRQ_ENABLE:
        irq_enable = merged & 0xff;
        break;
      case ERROR_STATUS:
        error_status &= ~ones & 0xf;
        break;
      case SCRATCH:
        scratch = merged;
        break;
      case IN_FORMAT:
        in_format = merged & 7;
        break;
      case LINE_WIDTH:
        line_width = merged & 0x3fff;
        break;
      case WFL_THRESHOLD:
        wfl_threshold = merged & 0x7f;
        break;
      case OUT_WIDTH:
        out_width = merged & 0xffff;
        break;
      case MOD_BASE:
        mod_base = merged & 0x1ffff;
        break;
      case MOD_SIZE:
        mod_size = merged & 0x3ffff;
        break;
      case CHROMA_DOWN:
        chroma_down = merged;
        break;
      case CHROMA_UP:
        chroma_up = merged & 0xfffff;
        break;
      case FAA_ADDEND:
        faa_addend = merged;
        break;
      case DMA_SRC:
        dma_source = merged;
        break;
      case DMA_DST:
        dma_destination = merged;
        break;
      case DMA_LENGTH:
        dma_length = merged & 0x1fffff;
        break;
      default:
        break;
    }
  }

  void core_write(uint32_t offset, uint32_t data) {
    if (is_coef(offset)) {
      write_coef(offset, data);
      return;
    }
    switch (offset) {
      case SCRATCH:
        scratch = data;
        break;
      case WFL_THRESHOLD:
        wfl_threshold = data & 0x7f;
        break;
      case OUT_WIDTH:
        out_width = data & 0xffff;
        break;
      case MOD_BASE:
        mod_base = data & 0x1ffff;
        break;
      case MOD_SIZE:
        mod_size = data & 0x3ffff;
        break;
      case CHROMA_DOWN:
        chroma_down = data;
        break;
      case CHROMA_UP:
        chroma_up = data & 0xfffff;
        break;
      default:
        break;
    }
  }

  void write_coef(uint32_t offset, uint32_t data) {
    static const uint32_t kMasks[5] = {0x0fff0fff, 0x0fff0fff, 0x001f0fff, 0xffffffff, 0xffffffff};
    const int set = (offset - 0x400) / 32;
    const int word = ((offset - 0x400) % 32) / 4;
    if (word < 5) coef[set][word] = data & kMasks[word];
  }

  // packed coefficient sets as driven to the vector slot
  std::vector<bool> coef_bits() const {
    std::vector<bool> bits(kCoefSets * kCoefSetBits, false);
    for (int s = 0; s < kCoefSets; s++) {
      const int base = s * kCoefSetBits;
      auto put = [&](int offset, int width, uint64_t value) {
        for (int b = 0; b < width; b++) bits[base + offset + b] = (value >> b) & 1;
      };
      put(0, 12, coef[s][0] & 0xfff);
      put(12, 12, (coef[s][0] >> 16) & 0xfff);
      put(24, 12, coef[s][1] & 0xfff);
      put(36, 12, (coef[s][1] >> 16) & 0xfff);
      put(48, 12, coef[s][2] & 0xfff);
      put(60, 32, coef[s][3]);
      put(92, 5, (coef[s][2] >> 16) & 0x1f);
      put(97, 16, coef[s][4] & 0xffff);
      put(113, 16, coef[s][4] >> 16);
    }
    return bits;
  }

  bool core_reset = false;
  bool dma_reset = false;
  uint32_t start_pc = 0;
  uint32_t cause = 0;
  uint32_t error_pc = 0;
  uint64_t cycle = 0;
  uint32_t cycle_high_latch = 0;
  bool line_active = false;
  uint64_t line_start_cycle = 0;
  uint32_t line_cycles = 0;
  uint32_t irq_status = 0;
  uint32_t irq_enable = 0;
  uint32_t error_status = 0;
  uint32_t scratch = 0;
  uint32_t in_format = 1;
  uint32_t line_width = kMaxLine;
  uint32_t wfl_threshold = 0;
  uint32_t out_width = kMaxLine;
  uint32_t mod_base = 0;
  uint32_t mod_size = 0;
  uint32_t chroma_down = 0;
  uint32_t chroma_up = 0;
  uint32_t faa_addend = 0;
  std::array<std::array<uint32_t, 5>, kCoefSets> coef{};
  std::map<uint32_t, uint32_t> dmem;
  bool run_pulse = false;
  bool halt_pulse = false;
  bool irq = false;
  std::array<uint32_t, 3> staged{};
  std::map<uint32_t, std::array<uint32_t, 4>> imem;
  bool read_started = false;
  std::array<uint32_t, 4> read_snapshot{};
  uint32_t dma_source = 0;
  uint32_t dma_destination = 0;
  uint32_t dma_length = 0;
  uint32_t dma_direction = 0;
  bool dma_start_pulse = false;
  bool dma_to_imem = false;
  bool dma_done = false;
  bool dma_error = false;
  bool dma_error_write = false;
  uint32_t dma_kind = 0;
  uint32_t dma_error_address = 0;
  uint64_t dma_starts_ignored = 0;
  uint64_t runs_blocked = 0;
};

class Result {
 public:
  void begin(std::string name) {
    name_ = std::move(name);
    errors_ = 0;
  }

  template <typename... Args>
  void fail(const char* format, Args... args) {
    if (errors_ < kMaxReported) {
      std::printf("host %s: error: ", name_.c_str());
      std::printf(format, args...);
      std::printf("\n");
    }
    errors_++;
  }

  bool passed() const { return errors_ == 0; }

 private:
  std::string name_;
  int errors_ = 0;
};

// stimulus knobs of the behavioural core and the streams
struct Activity {
  double event_rate = 0.0;
  double csr_write_rate = 0.0;
  double halt_rate = 0.0;
  bool force_halted = false;
  bool force_running = false;
  std::function<bool(uint64_t)> core_write_now;
  uint32_t core_write_offset = 0;
  std::function<bool(uint64_t)> core_read_now;
  uint32_t core_read_offset = 0;
  double pixel_csr_write_rate = 0.0;
  double gamma_ready_rate = 1.0;
  double frame_start_rate = 0.0;

  // dma stand-in: writes per transfer, chance of an idle cycle between them,
  // cycles from the last write to the end, and the outcome
  int dma_writes_low = 0;
  int dma_writes_high = 8;
  double dma_gap_rate = 0.3;
  int dma_tail_high = 6;
  double dma_error_rate = 0.3;
  double dma_busy_through_finish_rate = 0.5;
  int dma_drain_high = 6;
};

// bits [lsb + width - 1 : lsb] of a wide Verilator signal
template <typename Words>
uint32_t field_of(const Words& words, int lsb, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; b++) {
    const int bit = lsb + b;
    value |= static_cast<uint64_t>((words[bit / 32] >> (bit % 32)) & 1u) << b;
  }
  return static_cast<uint32_t>(value);
}

struct DmaImemWrite {
  uint32_t address = 0;
  std::array<uint32_t, 4> data{};
};

struct DmaGammaWrite {
  uint32_t address = 0;
  uint32_t data = 0;
};

// the engine as the host sees it: busy after a start, some writes, then one finish
// pulse, or a drain after the soft reset
struct DmaStub {
  bool busy = false;
  bool finish = false;
  bool draining = false;
  int drain_left = 0;
  uint32_t direction = 0;
  uint32_t destination = 0;
  int writes_left = 0;
  int tail = 0;
  bool offer = false;
  DmaImemWrite imem;
  DmaGammaWrite gamma;
  uint32_t kind = 0;
  bool error_write = false;
  uint32_t error_address = 0;
  int wait = 0;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context)
      : context_(context), top_(std::make_unique<Vfbd_host>(context)), rng_(2024) {
    top_->clk = 0;
    top_->rst_n = 1;
    idle_bus();
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
  }

  ~Bench() {
    top_->final();
    fbd::write_coverage(top_->contextp());
  }

  Vfbd_host* top() { return top_.get(); }
  Result& result() { return result_; }
  Model& model() { return model_; }
  Activity& activity() { return activity_; }
  std::mt19937& rng() { return rng_; }
  uint64_t cycle() const { return cycle_; }

  void idle_bus() {
    top_->s_axil_awvalid = 0;
    top_->s_axil_wvalid = 0;
    top_->s_axil_arvalid = 0;
    top_->s_axil_bready = 0;
    top_->s_axil_rready = 0;
    top_->s_axil_awprot = 0;
    top_->s_axil_arprot = 0;
  }

  // system reset, with the bus master reset too
  void system_reset(int cycles) {
    top_->rst_n = 0;
    idle_bus();
    write_queue_.clear();
    read_queue_.clear();
    write_.reset();
    read_.reset();
    sync_ = 0;
    core_halted_ = true;
    core_running_ = false;
    fetch_rvalid_ = false;
    gamma_held_ = false;
    gamma_armed_ = gamma_bank_ = gamma_swap_ = false;
    gamma_open_ = false;
    dma_ = DmaStub();
    dma_imem_queue_.clear();
    dma_gamma_queue_.clear();
    dma_gamma_entered_ = false;
    for (int i = 0; i < cycles; i++) edge(false);
    top_->rst_n = 1;
    model_.reset();
    bvalid_prev_ = rvalid_prev_ = false;
    dmem_busy_ = dmem_respond_ = false;
    // a reset can cut a host access after the memory has taken it, so the model
    // takes the contents the memory stand-in holds
    model_.dmem = dmem_memory_;
  }

  void queue_write(uint32_t address, uint32_t data, uint8_t strobe = 0xf) {
    write_queue_.push_back({true, address, data, strobe});
  }
  void queue_read(uint32_t address) { read_queue_.push_back({false, address, 0, 0xf}); }
  bool bus_idle() const {
    return write_queue_.empty() && read_queue_.empty() && !write_ && !read_;
  }

  // runs until both queues are drained, then a few more cycles
  void run_until_idle(uint64_t limit = 200000) {
    const uint64_t end = cycle_ + limit;
    while (!bus_idle() && cycle_ < end) cycle();
    if (!bus_idle()) result_.fail("bus did not drain");
    for (int i = 0; i < 4; i++) cycle();
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; i++) cycle();
  }

  void set_no_delay(bool value) { no_delay_ = value; }

  // starts the cycle counter near a carry, in the design and in the model
  void preset_cycle(uint64_t value) {
    top_->rootp->fbd_host__DOT__u_regs__DOT__u_ctrl__DOT__cycle_low_q = static_cast<uint32_t>(value);
    top_->rootp->fbd_host__DOT__u_regs__DOT__u_ctrl__DOT__cycle_high_q = static_cast<uint32_t>(value >> 32);
    // the design counts line cycles on its own, so an open line moves with the preset
    model_.line_start_cycle += value - model_.cycle;
    model_.cycle = value;
  }

  uint64_t responses(int code) const { return code == kSlvErr ? slverr_count_ : okay_count_; }
  uint64_t accepted_together() const { return accepted_together_; }
  uint64_t writes_answered_first() const { return writes_answered_first_; }
  uint64_t dmem_requests() const { return dmem_requests_; }
  void set_dmem_latency(int low, int high) {
    dmem_latency_low_ = low;
    dmem_latency_high_ = high;
  }
  uint64_t shadow_writes() const { return shadow_writes_; }
  uint64_t dma_starts() const { return dma_starts_; }
  uint64_t dma_finishes() const { return dma_finishes_; }
  uint64_t dma_imem_writes() const { return dma_imem_writes_; }
  uint64_t dma_gamma_writes() const { return dma_gamma_writes_; }
  uint64_t dma_waits() const { return dma_waits_; }
  bool dma_busy() const { return dma_.busy || dma_.draining || dma_.finish; }
  bool dma_queues_empty() const { return dma_imem_queue_.empty() && dma_gamma_queue_.empty(); }

  // longest response of a write, from the cycle the slave holds address and data
  void clear_latency() { gamma_latency_ = imem_latency_ = 0; }
  int gamma_latency() const { return gamma_latency_; }
  int imem_latency() const { return imem_latency_; }

  // one clock cycle of the whole bench
  void cycle() {
    drive_core();
    drive_bus();
    top_->eval();
    check_outputs();
    sample_handshakes();
    edge(true);
  }

 private:
  struct Pending {
    Access access;
    int aw_delay = 0;
    int w_delay = 0;
    bool aw_done = false;
    bool w_done = false;
    uint64_t held_cycle = 0;
  };

  void drive_core() {
    CycleInputs& in = inputs_;
    in = CycleInputs();
    in.core_rst_n = core_rst_n();
    if (!in.core_rst_n) {
      core_halted_ = true;
      core_running_ = false;
    }
    const double r = activity_.event_rate;
    auto chance = [&](double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; };

    if (activity_.force_halted) {
      core_halted_ = true;
      core_running_ = false;
    }
    if (activity_.force_running && in.core_rst_n) {
      core_halted_ = false;
      core_running_ = true;
    }
    // a running core halts by itself now and then, sometimes with an error
    if (core_running_ && !activity_.force_running && (host_halt_seen_ || chance(activity_.halt_rate))) {
      core_running_ = false;
      core_halted_ = true;
      in.halt_event = true;
      if (!host_halt_seen_ && chance(0.5)) {
        in.error = true;
        in.cause = 1 + rng_() % 10;
        in.error_pc = rng_() & 0x7ff;
      }
    }
    host_halt_seen_ = false;
    if (run_seen_ && in.core_rst_n && !activity_.force_halted) {
      core_halted_ = false;
      core_running_ = true;
    }
    run_seen_ = false;

    in.running = core_running_;
    in.halted = core_halted_;
    in.waiting = core_running_ && chance(0.3);
    in.pc = rng_() & 0x7ff;
    if (chance(r)) in.halt_event = true;
    if (chance(r)) {
      in.error = true;
      in.cause = 1 + rng_() % 10;
      in.error_pc = rng_() & 0x7ff;
    }
    in.line_start = chance(r * 2);
    in.line_stop = chance(r * 2);
    in.line_short = chance(r);
    in.line_long = chance(r);
    in.in_count = rng_() % 65;
    in.out_count = rng_() % 17;

    // csrr address, mostly mapped
    if (chance(0.7)) {
      in.csr_raddr = kNamedOffsets[rng_() % kNamedOffsets.size()];
    } else if (chance(0.5)) {
      in.csr_raddr = 0x400 + (rng_() % (32 * kCoefSets)) / 4 * 4;
    } else {
      in.csr_raddr = (rng_() % 0x1000) & 0xffc;
    }
    if (activity_.core_read_now && activity_.core_read_now(cycle_)) in.csr_raddr = activity_.core_read_offset;

    // csrw, to writable and other offsets
    if (activity_.core_write_now && activity_.core_write_now(cycle_)) {
      in.csr_write = true;
      in.csr_waddr = activity_.core_write_offset;
      in.csr_wdata = rng_();
    } else if (chance(activity_.pixel_csr_write_rate)) {
      in.csr_write = true;
      in.csr_waddr = kPixelOffsets[rng_() % kPixelOffsets.size()];
      in.csr_wdata = rng_();
    } else if (chance(activity_.csr_write_rate)) {
      in.csr_write = true;
      if (chance(0.5)) {
        in.csr_waddr = kCoreWritable[rng_() % kCoreWritable.size()];
      } else if (chance(0.5)) {
        in.csr_waddr = 0x400 + (rng_() % (32 * kCoefSets)) / 4 * 4;
      } else {
        in.csr_waddr = kNamedOffsets[rng_() % kNamedOffsets.size()];
      }
      in.csr_wdata = rng_();
    }

    top_->core_rst_n = in.core_rst_n;
    top_->scalar_host_running = in.running;
    top_->scalar_host_halted = in.halted;
    top_->scalar_host_waiting = in.waiting;
    top_->scalar_host_pc = in.pc;
    top_->scalar_host_error = in.error;
    top_->scalar_host_cause = in.cause;
    top_->scalar_host_error_pc = in.error_pc;
    top_->scalar_host_halt_event = in.halt_event;
    top_->scalar_host_line_start = in.line_start;
    top_->scalar_host_line_stop = in.line_stop;
    top_->stream_in_host_line_short = in.line_short;
    top_->stream_in_host_line_long = in.line_long;
    top_->stream_in_host_fifo_count = in.in_count;
    top_->stream_out_host_fifo_count = in.out_count;
    top_->scalar_host_csr_raddr = in.csr_raddr;
    top_->scalar_host_csr_write = in.csr_write;
    top_->scalar_host_csr_waddr = in.csr_waddr;
    top_->scalar_host_csr_wdata = in.csr_wdata;

    // pixel slot stand-in: the shadow port refuses writes in its first cycle after reset and at random
    in.gamma_armed = gamma_armed_;
    in.gamma_bank = gamma_bank_;
    in.gamma_swap = gamma_swap_;
    gamma_ready_ = gamma_open_ && chance(activity_.gamma_ready_rate);
    frame_start_ = chance(activity_.frame_start_rate);
    top_->pixel_host_gamma_armed = in.gamma_armed;
    top_->pixel_host_gamma_bank = in.gamma_bank;
    top_->pixel_host_gamma_swap = in.gamma_swap;
    top_->pixel_host_gamma_ready = gamma_ready_;

    // data memory stand-in, ready while it holds no request and never in reset
    dmem_respond_ = dmem_busy_ && dmem_countdown_ == 0;
    top_->dmem_host_req_ready = !dmem_busy_;
    top_->dmem_host_rsp_valid = dmem_respond_;
    for (int w = 0; w < 16; w++) top_->dmem_host_rsp[w] = rng_();
    if (dmem_respond_) top_->dmem_host_rsp[0] = dmem_rdata_;

    // instruction memory read data, one cycle after the read
    top_->fetch_host_imem_rvalid = fetch_rvalid_;
    for (int w = 0; w < 4; w++) top_->fetch_host_imem_rdata[w] = fetch_rvalid_ ? fetch_rdata_[w] : rng_();

    // dma stand-in, whose offers hold their payload until taken
    in.dma_busy = dma_.busy;
    in.dma_draining = dma_.draining;
    in.dma_finish = dma_.finish;
    in.dma_kind = dma_.finish ? dma_.kind : rng_() % 4;
    in.dma_error_write = dma_.finish ? dma_.error_write : (rng_() & 1);
    in.dma_error_address = dma_.finish ? dma_.error_address : rng_();
    top_->dma_host_busy = in.dma_busy;
    top_->dma_host_draining = in.dma_draining;
    top_->dma_host_finish = in.dma_finish;
    top_->dma_host_result = (static_cast<uint64_t>(in.dma_error_write) << 34) |
                            (static_cast<uint64_t>(in.dma_kind) << 32) | in.dma_error_address;
    const bool imem_offer = dma_.offer && dma_.direction == kToImem;
    const bool gamma_offer = dma_.offer && dma_.direction == kToGamma;
    top_->dma_host_imem_write = imem_offer;
    top_->dma_host_imem_address = imem_offer ? dma_.imem.address : rng_() & 0x7ff;
    for (int w = 0; w < 4; w++) top_->dma_host_imem_wdata[w] = imem_offer ? dma_.imem.data[w] : rng_();
    top_->dma_host_gamma_write = gamma_offer;
    top_->dma_host_gamma_address = gamma_offer ? dma_.gamma.address : rng_() & 0x1ff;
    top_->dma_host_gamma_wdata = gamma_offer ? dma_.gamma.data : rng_();
  }

  // the stand-in's next state, after the clock edge of this cycle
  void step_dma() {
    auto* t = top_.get();
    auto chance = [&](double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; };
    auto pick = [&](int low, int high) { return low + static_cast<int>(rng_() % static_cast<uint32_t>(high - low + 1)); };
    const Activity& a = activity_;

    if (dma_imem_accept_ || dma_gamma_accept_) {
      dma_.offer = false;
      dma_.writes_left--;
    }
    if (dma_.finish) {
      dma_.finish = false;
      dma_.busy = false;
    }

    // the soft reset stops the transfer, an offered write stays until taken
    if (dma_reset_seen_ && dma_.busy && !dma_.draining) {
      dma_.draining = true;
      dma_.drain_left = pick(0, a.dma_drain_high);
      dma_.writes_left = 0;
    }
    if (dma_.draining) {
      if (dma_.drain_left > 0) {
        dma_.drain_left--;
      } else if (!dma_.offer) {
        dma_.draining = false;
        dma_.busy = false;
      }
      return;
    }

    if (dma_start_seen_) {
      if (dma_.busy) result_.fail("cycle %llu: dma start while the engine is busy", (unsigned long long)cycle_);
      dma_starts_++;
      dma_.busy = true;
      dma_.direction = field_of(t->host_dma_command, 0, 2);
      dma_.destination = field_of(t->host_dma_command, 23, 32);
      const bool writes = dma_.direction == kToImem || dma_.direction == kToGamma;
      dma_.writes_left = writes ? pick(a.dma_writes_low, a.dma_writes_high) : 0;
      dma_.tail = pick(0, a.dma_tail_high);
      return;
    }
    if (!dma_.busy) return;

    if (dma_.writes_left > 0) {
      if (!dma_.offer && !chance(a.dma_gap_rate)) {
        dma_.offer = true;
        dma_.imem.address = ((dma_.destination >> 4) + rng_() % 64) & 0x7ff;
        for (auto& word : dma_.imem.data) word = rng_();
        dma_.gamma.address = ((dma_.destination >> 2) + rng_() % 64) & 0x1ff;
        dma_.gamma.data = rng_();
      }
      return;
    }
    if (dma_.offer) return;
    if (dma_.tail > 0) {
      dma_.tail--;
      return;
    }
    dma_.finish = true;
    dma_.busy = chance(a.dma_busy_through_finish_rate);
    dma_.kind = chance(a.dma_error_rate) ? 1 + rng_() % 3 : kKindNone;
    dma_.error_write = dma_.kind != kKindNone && (rng_() & 1);
    dma_.error_address = dma_.kind != kKindNone ? rng_() : 0;
    dma_finishes_++;
  }

  void drive_bus() {
    auto chance = [&](double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; };
    if (!write_ && !write_queue_.empty()) {
      Pending pending;
      pending.access = write_queue_.front();
      pending.aw_delay = no_delay_ ? 0 : rng_() % 4;
      pending.w_delay = no_delay_ ? 0 : rng_() % 4;
      write_queue_.pop_front();
      write_ = pending;
    }
    if (!read_ && !read_queue_.empty()) {
      Pending pending;
      pending.access = read_queue_.front();
      pending.aw_delay = no_delay_ ? 0 : rng_() % 4;
      read_queue_.pop_front();
      read_ = pending;
    }

    top_->s_axil_awvalid = 0;
    top_->s_axil_wvalid = 0;
    top_->s_axil_arvalid = 0;
    top_->s_axil_awaddr = rng_() & 0xfffff;
    top_->s_axil_wdata = rng_();
    top_->s_axil_wstrb = rng_() & 0xf;
    top_->s_axil_araddr = rng_() & 0xfffff;
    if (write_) {
      if (!write_->aw_done) {
        if (write_->aw_delay > 0) {
          write_->aw_delay--;
        } else {
          top_->s_axil_awvalid = 1;
          top_->s_axil_awaddr = write_->access.address;
        }
      }
      if (!write_->w_done) {
        if (write_->w_delay > 0) {
          write_->w_delay--;
        } else {
          top_->s_axil_wvalid = 1;
          top_->s_axil_wdata = write_->access.data;
          top_->s_axil_wstrb = write_->access.strobe;
        }
      }
    }
    if (read_ && !read_->aw_done) {
      if (read_->aw_delay > 0) {
        read_->aw_delay--;
      } else {
        top_->s_axil_arvalid = 1;
        top_->s_axil_araddr = read_->access.address;
      }
    }
    top_->s_axil_bready = chance(0.7);
    top_->s_axil_rready = chance(0.7);
  }

  void check_outputs() {
    const Model& m = model_;
    auto* t = top_.get();
    if (!t->rst_n) return;
    auto expect = [&](const char* what, uint64_t got, uint64_t want) {
      if (got != want) {
        result_.fail("cycle %llu: %s 0x%llx, expected 0x%llx", (unsigned long long)cycle_, what,
                     (unsigned long long)got, (unsigned long long)want);
      }
    };
    expect("host_core_reset", t->host_core_reset, m.core_reset);
    expect("host_dma_reset", t->host_dma_reset, m.dma_reset);
    expect("host_scalar_run", t->host_scalar_run, m.run_pulse);
    expect("host_scalar_halt", t->host_scalar_halt, m.halt_pulse);
    expect("host_scalar_start_pc", t->host_scalar_start_pc, m.start_pc);
    expect("host_scalar_mod_base", t->host_scalar_mod_base, m.mod_base);
    expect("host_scalar_mod_size", t->host_scalar_mod_size, m.mod_size);
    expect("host_window_line_width", t->host_window_line_width, m.line_width);
    expect("host_stream_in_line_width", t->host_stream_in_line_width, m.line_width);
    expect("host_stream_in_components", t->host_stream_in_components, m.in_format);
    expect("host_stream_in_wfl_threshold", t->host_stream_in_wfl_threshold, m.wfl_threshold);
    expect("host_stream_out_width", t->host_stream_out_width, m.out_width);
    expect("irq", t->irq, m.irq);
    expect("host_pixel_chroma_down", t->host_pixel_chroma_down, m.chroma_down);
    expect("host_pixel_chroma_up", t->host_pixel_chroma_up, m.chroma_up);
    expect("host_pixel_line_width", t->host_pixel_line_width, m.line_width);
    expect("host_dma_start", t->host_dma_start, m.dma_start_pulse);
    expect("host_dma_core_halted", t->host_dma_core_halted, m.imem_allowed(inputs_));
    if (t->host_dma_start) {
      expect("host_dma_command.source", field_of(t->host_dma_command, 55, 32), m.dma_source);
      expect("host_dma_command.destination", field_of(t->host_dma_command, 23, 32), m.dma_destination);
      expect("host_dma_command.length", field_of(t->host_dma_command, 2, 21), m.dma_length);
      expect("host_dma_command.direction", field_of(t->host_dma_command, 0, 2), m.dma_direction);
    }
    if (t->host_dma_imem_ready && !t->dma_host_imem_write) result_.fail("host_dma_imem_ready without a write");
    if (t->host_dma_gamma_ready && !t->dma_host_gamma_write) result_.fail("host_dma_gamma_ready without a write");

    // a refused shadow write is held unchanged into the next cycle
    if (gamma_held_) {
      expect("held host_pixel_gamma_write", t->host_pixel_gamma_write, 1);
      expect("held host_pixel_gamma_address", t->host_pixel_gamma_address, held_address_);
      expect("held host_pixel_gamma_wdata", t->host_pixel_gamma_wdata, held_data_);
    }

    const int64_t csr = m.value_of(inputs_.csr_raddr, true, inputs_);
    expect("host_scalar_csr_rdata", t->host_scalar_csr_rdata, csr < 0 ? 0 : static_cast<uint32_t>(csr));

    const std::vector<bool> bits = m.coef_bits();
    for (size_t b = 0; b < bits.size(); b++) {
      const bool got = (t->host_vector_coef[b / 32] >> (b % 32)) & 1;
      if (got != bits[b]) {
        result_.fail("cycle %llu: host_vector_coef bit %zu is %d", (unsigned long long)cycle_, b, got);
        break;
      }
    }
  }

  void sample_handshakes() {
    auto* t = top_.get();
    bool write_held_now = false;
    if (write_) {
      const bool held = write_->aw_done && write_->w_done;
      if (t->s_axil_awvalid && t->s_axil_awready) write_->aw_done = true;
      if (t->s_axil_wvalid && t->s_axil_wready) write_->w_done = true;
      if (!held && write_->aw_done && write_->w_done) {
        write_->held_cycle = cycle_;
        write_held_now = true;
      }
    }
    const bool read_accepted = read_ && t->s_axil_arvalid && t->s_axil_arready;
    if (read_accepted) read_->aw_done = true;
    if (read_accepted && write_held_now) accepted_together_++;
    b_handshake_ = t->s_axil_bvalid && t->s_axil_bready;
    r_handshake_ = t->s_axil_rvalid && t->s_axil_rready;
    shadow_taken_ = t->host_pixel_gamma_write && gamma_ready_;
    gamma_held_ = t->host_pixel_gamma_write && !gamma_ready_;
    held_address_ = t->host_pixel_gamma_address;
    held_data_ = t->host_pixel_gamma_wdata;
    held_zero_ = t->host_pixel_gamma_zero_wdata;
    arm_write_ = t->host_pixel_gamma_arm_write;
    arm_value_ = t->host_pixel_gamma_arm;
    sample_dmem();
    sample_dma();
    port_valid_ = t->host_fetch_imem_valid;
    port_write_ = t->host_fetch_imem_write;
    port_address_ = t->host_fetch_imem_address;
    for (int w = 0; w < 4; w++) port_wdata_[w] = t->host_fetch_imem_wdata[w];
  }

  // request fields of the data memory port, from the packed request
  MemRequest dmem_request() const {
    const auto& req = top_->host_dmem_req;
    MemRequest request;
    request.wdata = req[0];
    request.address = req[16] & 0x1ffff;
    request.op = (req[16] >> 19) & 3;
    return request;
  }
  int dmem_size() const { return (top_->host_dmem_req[16] >> 17) & 3; }

  // a request is checked against the access it serves when the memory takes it,
  // and the memory stand-in performs it then
  void sample_dmem() {
    auto* t = top_.get();
    dmem_transfer_ = false;
    if (!t->rst_n) return;
    if (!t->host_dmem_req_valid || dmem_busy_) return;
    dmem_transfer_ = true;
    const MemRequest got = dmem_request();
    std::optional<Pending>& pending = got.op == kMemWrite ? write_ : read_;
    if (!pending) {
      result_.fail("cycle %llu: data memory request with no host access", (unsigned long long)cycle_);
      return;
    }
    pending->access.dmem_requests++;
    const MemRequest want = model_.request_of(pending->access);
    if (dmem_size() != kMemWord) result_.fail("data memory request of size %d", dmem_size());
    if (got.op != want.op || (got.address & ~3u) != want.address ||
        ((want.op == kMemWrite || want.op == kMemFaa) && got.wdata != want.wdata)) {
      result_.fail("host access 0x%05x: request op %d at 0x%05x data 0x%08x, expected op %d at 0x%05x data 0x%08x",
                   pending->access.address, got.op, got.address, got.wdata, want.op, want.address, want.wdata);
    }

    const uint32_t word = got.address >> 2;
    auto found = dmem_memory_.find(word);
    const uint32_t old = found == dmem_memory_.end() ? initial_word(word) : found->second;
    dmem_rdata_ = old;
    if (got.op == kMemWrite) dmem_memory_[word] = got.wdata;
    if (got.op == kMemTas) dmem_memory_[word] = 1;
    if (got.op == kMemFaa) dmem_memory_[word] = old + got.wdata;
    dmem_requests_++;
  }

  // dma writes the host took in this cycle, and how long an offer has waited
  void sample_dma() {
    auto* t = top_.get();

    // a dma shadow write taken by the host sits in the shadow write register in the next cycle
    if (dma_gamma_entered_ && t->rst_n &&
        (!t->host_pixel_gamma_write || t->host_pixel_gamma_address != dma_gamma_entered_write_.address ||
         t->host_pixel_gamma_wdata != dma_gamma_entered_write_.data)) {
      result_.fail("cycle %llu: dma shadow write 0x%03x missing from the shadow write register",
                   (unsigned long long)cycle_, dma_gamma_entered_write_.address);
    }

    dma_start_seen_ = t->rst_n && t->host_dma_start;
    dma_reset_seen_ = t->rst_n && t->host_dma_reset;
    dma_imem_accept_ = t->rst_n && t->dma_host_imem_write && t->host_dma_imem_ready;
    dma_gamma_accept_ = t->rst_n && t->dma_host_gamma_write && t->host_dma_gamma_ready;
    if (dma_imem_accept_) {
      dma_imem_queue_.push_back(dma_.imem);
      dma_imem_writes_++;
    }
    if (dma_gamma_accept_) {
      dma_gamma_queue_.push_back(dma_.gamma);
      dma_gamma_writes_++;
    }
    dma_gamma_entered_ = dma_gamma_accept_;
    dma_gamma_entered_write_ = dma_.gamma;
    if (!t->rst_n || !dma_.offer || dma_imem_accept_ || dma_gamma_accept_) {
      dma_.wait = 0;
      return;
    }
    dma_.wait++;
    dma_waits_++;
    // the host port never refuses twice running, and neither does the shadow
    // port while the table unit is always ready
    const bool bounded = dma_.direction == kToImem || activity_.gamma_ready_rate >= 1.0;
    if (bounded && dma_.wait > 1) {
      result_.fail("cycle %llu: dma %s write waited %d cycles", (unsigned long long)cycle_,
                   dma_.direction == kToImem ? "instruction memory" : "shadow", dma_.wait);
    }
  }

  bool core_rst_n() const { return (sync_ & 2) != 0; }

  void edge(bool step_model) {
    auto* t = top_.get();
    run_seen_ = t->host_scalar_run;
    host_halt_seen_ = t->host_scalar_halt;

    // instruction memory behind the port
    fetch_rvalid_ = false;
    if (t->rst_n && port_valid_) {
      if (port_write_) {
        fetch_memory_[port_address_] = port_wdata_;
      } else {
        fetch_rvalid_ = true;
        auto found = fetch_memory_.find(port_address_);
        fetch_rdata_ = found == fetch_memory_.end() ? std::array<uint32_t, 4>{} : found->second;
      }
    }

    // table unit stand-in, a swap at a start-of-frame pop while armed
    const bool swap = t->rst_n && frame_start_ && gamma_armed_;
    if (!t->rst_n) {
      gamma_armed_ = gamma_bank_ = gamma_swap_ = false;
    } else {
      if (arm_write_) gamma_armed_ = arm_value_;
      else if (swap) gamma_armed_ = false;
      if (swap) gamma_bank_ = !gamma_bank_;
      gamma_swap_ = swap;
    }
    const bool gamma_open_next = t->rst_n;

    // data memory stand-in: the response comes 3 to 18 cycles after the transfer,
    // both counted, and ready rises in the cycle after it
    if (!t->rst_n) {
      dmem_busy_ = false;
    } else if (dmem_respond_) {
      dmem_busy_ = false;
    } else if (dmem_busy_) {
      dmem_countdown_--;
    } else if (dmem_transfer_) {
      dmem_busy_ = true;
      dmem_countdown_ = dmem_latency_low_ - 2 +
                        static_cast<int>(rng_() % static_cast<uint32_t>(dmem_latency_high_ - dmem_latency_low_ + 1));
    }

    if (t->rst_n) {
      step_dma();
    } else {
      dma_ = DmaStub();
    }

    const bool request_before = t->rst_n && !t->host_core_reset;
    t->clk = 1;
    context_->timeInc(1);
    t->eval();
    t->clk = 0;
    context_->timeInc(1);
    t->eval();
    cycle_++;
    gamma_open_ = gamma_open_next;

    // core reset synchronizer of the top level, asserted at once, released over two edges
    const bool request_after = t->rst_n && !t->host_core_reset;
    sync_ = (request_before && request_after) ? (((sync_ << 1) | 1) & 3) : 0;

    if (!step_model) return;

    const bool b_rose = t->s_axil_bvalid && !bvalid_prev_;
    const bool r_rose = t->s_axil_rvalid && !rvalid_prev_;
    const bool port_read = t->host_fetch_imem_valid && !t->host_fetch_imem_write;
    const bool port_write = t->host_fetch_imem_valid && t->host_fetch_imem_write;

    const Access* write = (b_rose && write_) ? &write_->access : nullptr;
    const Access* read = (r_rose && read_) ? &read_->access : nullptr;
    const Access* read_start = (port_read && read_) ? &read_->access : nullptr;
    if (b_rose && !write_) result_.fail("write response with no write");
    if (b_rose && read_ && !rvalid_prev_ && !r_rose) writes_answered_first_++;
    if (r_rose && !read_) result_.fail("read response with no read");
    if (port_read && !read_) result_.fail("instruction memory read with no host read");

    const Model::StepResult step = model_.step(inputs_, write, read, read_start);

    // a port write that is not the host's must be the oldest dma write taken
    if (port_write && !step.port_write.valid) {
      if (dma_imem_queue_.empty()) {
        result_.fail("cycle %llu: instruction memory write with nothing pending", (unsigned long long)cycle_);
      } else {
        const DmaImemWrite want = dma_imem_queue_.front();
        dma_imem_queue_.pop_front();
        bool same = t->host_fetch_imem_address == want.address;
        for (int w = 0; w < 4; w++) same = same && t->host_fetch_imem_wdata[w] == want.data[w];
        if (!same) {
          result_.fail("dma instruction memory write at bundle %d, expected bundle %d", t->host_fetch_imem_address,
                       want.address);
        }
        model_.imem[want.address] = want.data;
      }
    }

    if (write && write->dmem_requests != (step.dmem_request ? 1 : 0)) {
      result_.fail("write 0x%05x: %d data memory requests, expected %d", write->address, write->dmem_requests,
                   step.dmem_request ? 1 : 0);
    }
    if (read && read->dmem_requests != (step.dmem_request ? 1 : 0)) {
      result_.fail("read 0x%05x: %d data memory requests, expected %d", read->address, read->dmem_requests,
                   step.dmem_request ? 1 : 0);
    }
    if (write) {
      const int latency = static_cast<int>(cycle_ - write_->held_cycle);
      if (step.shadow_write.valid) gamma_latency_ = std::max(gamma_latency_, latency);
      if (step.port_write.valid) imem_latency_ = std::max(imem_latency_, latency);
      if (t->s_axil_bresp != step.response) {
        result_.fail("write 0x%05x: bresp %d, expected %d", write->address, t->s_axil_bresp, step.response);
      }
      (step.response == kSlvErr ? slverr_count_ : okay_count_)++;
    }
    if (read) {
      if (step.response < 0) {
        result_.fail("read 0x%05x: refused although allowed", read->address);
      } else if (t->s_axil_rresp != step.response) {
        result_.fail("read 0x%05x: rresp %d, expected %d", read->address, t->s_axil_rresp, step.response);
      } else if (step.response == kOkay && t->s_axil_rdata != step.rdata) {
        result_.fail("read 0x%05x: rdata 0x%08x, expected 0x%08x", read->address, t->s_axil_rdata,
                     step.rdata);
      } else if (step.response == kSlvErr && t->s_axil_rdata != 0) {
        result_.fail("read 0x%05x: SLVERR with data 0x%08x", read->address, t->s_axil_rdata);
      }
      (step.response == kSlvErr ? slverr_count_ : okay_count_)++;
    }
    if (read_start) {
      if (!step.imem_read_allowed) result_.fail("instruction memory read while not halted");
      if (t->host_fetch_imem_address != ((read_start->address - 0x10000) >> 4)) {
        result_.fail("instruction memory read at bundle %d", t->host_fetch_imem_address);
      }
    }
    if (step.shadow_write.valid && !shadow_taken_) {
      result_.fail("cycle %llu: gamma shadow write missing", (unsigned long long)cycle_);
    } else if (step.shadow_write.valid) {
      if (held_address_ != step.shadow_write.address || held_data_ != step.shadow_write.data) {
        result_.fail("gamma shadow write 0x%03x 0x%08x, expected 0x%03x 0x%08x", held_address_, held_data_,
                     step.shadow_write.address, step.shadow_write.data);
      }
      if ((step.shadow_write.address & 0x200) && held_zero_ != (step.shadow_write.data & 0xffff)) {
        result_.fail("gamma zero value 0x%04x, expected 0x%04x", held_zero_, step.shadow_write.data & 0xffff);
      }
      shadow_writes_++;
    } else if (shadow_taken_) {
      // the host's own write is taken in the cycle before bvalid rises, any other is the dma's
      if (dma_gamma_queue_.empty()) {
        result_.fail("cycle %llu: gamma shadow write with nothing pending", (unsigned long long)cycle_);
      } else {
        const DmaGammaWrite want = dma_gamma_queue_.front();
        dma_gamma_queue_.pop_front();
        if (held_address_ != want.address || held_data_ != want.data) {
          result_.fail("dma shadow write 0x%03x 0x%08x, expected 0x%03x 0x%08x", held_address_, held_data_,
                       want.address, want.data);
        }
      }
    }
    if (step.arm_write.valid != arm_write_) {
      result_.fail("cycle %llu: GAMMA_CTRL write %d, expected %d", (unsigned long long)cycle_, arm_write_,
                   step.arm_write.valid);
    } else if (arm_write_ && arm_value_ != (step.arm_write.data != 0)) {
      result_.fail("cycle %llu: GAMMA_CTRL.ARM written %d, expected %d", (unsigned long long)cycle_, arm_value_,
                   step.arm_write.data);
    }
    if (step.port_write.valid && !port_write) {
      result_.fail("cycle %llu: instruction memory write missing", (unsigned long long)cycle_);
    } else if (step.port_write.valid) {
      if (t->host_fetch_imem_address != step.port_write.address) {
        result_.fail("instruction memory write at bundle %d, expected %d", t->host_fetch_imem_address,
                     step.port_write.address);
      }
      for (int w = 0; w < 4; w++) {
        if (t->host_fetch_imem_wdata[w] != step.port_write.data[w]) {
          result_.fail("instruction memory write word %d: 0x%08x, expected 0x%08x", w,
                       t->host_fetch_imem_wdata[w], step.port_write.data[w]);
        }
      }
    }

    // transactions end with their response handshake
    if (b_handshake_ && write_) write_.reset();
    if (r_handshake_ && read_) read_.reset();
    bvalid_prev_ = t->s_axil_bvalid;
    rvalid_prev_ = t->s_axil_rvalid;
  }

  VerilatedContext* context_;
  std::unique_ptr<Vfbd_host> top_;
  std::mt19937 rng_;
  Result result_;
  Model model_;
  Activity activity_;
  CycleInputs inputs_;
  uint64_t cycle_ = 0;

  std::deque<Access> write_queue_;
  std::deque<Access> read_queue_;
  std::optional<Pending> write_;
  std::optional<Pending> read_;
  bool no_delay_ = false;
  bool b_handshake_ = false;
  bool r_handshake_ = false;
  bool bvalid_prev_ = false;
  bool rvalid_prev_ = false;
  uint64_t okay_count_ = 0;
  uint64_t slverr_count_ = 0;
  uint64_t accepted_together_ = 0;
  uint64_t writes_answered_first_ = 0;

  bool dmem_busy_ = false;
  bool dmem_respond_ = false;
  bool dmem_transfer_ = false;
  int dmem_countdown_ = 0;
  int dmem_latency_low_ = 3;
  int dmem_latency_high_ = 18;
  uint32_t dmem_rdata_ = 0;
  uint64_t dmem_requests_ = 0;
  std::map<uint32_t, uint32_t> dmem_memory_;

  int sync_ = 0;
  bool core_halted_ = true;
  bool core_running_ = false;
  bool run_seen_ = false;
  bool host_halt_seen_ = false;

  bool gamma_armed_ = false;
  bool gamma_bank_ = false;
  bool gamma_swap_ = false;
  bool gamma_open_ = false;
  bool gamma_ready_ = false;
  bool frame_start_ = false;
  bool shadow_taken_ = false;
  bool gamma_held_ = false;
  uint32_t held_address_ = 0;
  uint32_t held_data_ = 0;
  uint32_t held_zero_ = 0;
  bool arm_write_ = false;
  bool arm_value_ = false;
  uint64_t shadow_writes_ = 0;

  DmaStub dma_;
  std::deque<DmaImemWrite> dma_imem_queue_;
  std::deque<DmaGammaWrite> dma_gamma_queue_;
  bool dma_start_seen_ = false;
  bool dma_reset_seen_ = false;
  bool dma_imem_accept_ = false;
  bool dma_gamma_accept_ = false;
  bool dma_gamma_entered_ = false;
  DmaGammaWrite dma_gamma_entered_write_;
  uint64_t dma_starts_ = 0;
  uint64_t dma_finishes_ = 0;
  uint64_t dma_imem_writes_ = 0;
  uint64_t dma_gamma_writes_ = 0;
  uint64_t dma_waits_ = 0;
  int gamma_latency_ = 0;
  int imem_latency_ = 0;

  bool port_valid_ = false;
  bool port_write_ = false;
  uint32_t port_address_ = 0;
  std::array<uint32_t, 4> port_wdata_{};
  bool fetch_rvalid_ = false;
  std::array<uint32_t, 4> fetch_rdata_{};
  std::map<uint32_t, std::array<uint32_t, 4>> fetch_memory_;
};


// test cases
void read_all(Bench& bench) {
  for (uint32_t offset : kNamedOffsets) bench.queue_read(offset);
  for (uint32_t offset = 0x400; offset < 0x400 + 32 * kCoefSets; offset += 4) bench.queue_read(offset);
}

uint32_t random_rw_offset(std::mt19937& rng) {
  static const std::vector<uint32_t> kRw = {CTRL,      START_PC,  IRQ_ENABLE, SCRATCH,    IN_FORMAT, LINE_WIDTH,
                                            WFL_THRESHOLD, OUT_WIDTH, MOD_BASE, MOD_SIZE, FAA_ADDEND, DMA_SRC,
                                            DMA_DST,   DMA_LENGTH, DMA_CTRL};
  if (rng() % 3 == 0) return 0x400 + (rng() % (32 * kCoefSets)) / 4 * 4;
  uint32_t offset = kRw[rng() % kRw.size()];
  return offset;
}

uint8_t random_strobe(std::mt19937& rng) { return (rng() % 3 == 0) ? (rng() & 0xf) : 0xf; }

void case_reset_values(Bench& bench) {
  bench.activity() = Activity();
  bench.activity().force_halted = true;
  bench.system_reset(4);
  read_all(bench);
  bench.run_until_idle();
}

void case_read_write(Bench& bench) {
  bench.activity() = Activity();
  bench.activity().force_halted = true;
  auto& rng = bench.rng();
  for (int i = 0; i < 600; i++) {
    uint32_t offset = random_rw_offset(rng);
    uint32_t data = rng();
    // keep the core out of reset here, the reset paths have their own case
    if (offset == CTRL) data &= ~0x7u;
    bench.queue_write(offset, data, random_strobe(rng));
    bench.queue_read(random_rw_offset(rng));
  }
  read_all(bench);
  bench.run_until_idle();
}

void case_read_only(Bench& bench) {
  bench.activity() = Activity();
  bench.activity().event_rate = 0.02;
  auto& rng = bench.rng();
  const uint64_t before = bench.responses(kSlvErr);
  for (uint32_t offset : std::vector<uint32_t>{ID, PARAMS, STATUS, PC, CAUSE, ERROR_PC, CYCLE_LO, CYCLE_HI,
                                              LINE_CYCLES, STREAM_STATUS, DMA_STATUS, DMA_ERROR_ADDR}) {
    bench.queue_write(offset, rng(), 0xf);
    bench.queue_write(offset, 0, random_strobe(rng));
  }
  read_all(bench);
  bench.run_until_idle();
  if (bench.responses(kSlvErr) - before != 24) bench.result().fail("read-only writes answered OKAY");
}

void case_unmapped(Bench& bench) {
  bench.activity() = Activity();
  auto& rng = bench.rng();
  const uint64_t before = bench.responses(kSlvErr);
  int expected = 0;
  for (uint32_t offset = 0; offset < 0x1000; offset += 4) {
    const bool named = std::find(kNamedOffsets.begin(), kNamedOffsets.end(), offset) != kNamedOffsets.end() ||
                       std::find(kPixelOffsets.begin(), kPixelOffsets.end(), offset) != kPixelOffsets.end();
    if (named || is_coef(offset)) continue;
    bench.queue_read(offset);
    bench.queue_write(offset, rng(), 0xf);
    expected += 2;
  }
  // holes of the map, next to every window
  for (uint32_t base : {0x01000u, 0x0fffcu, 0x18000u, 0x1fffcu, 0x42000u, 0x4fffcu, 0x50800u, 0xffffcu}) {
    bench.queue_read(base);
    bench.queue_write(base, rng(), 0xf);
    expected += 2;
  }
  read_all(bench);
  bench.run_until_idle();
  if (static_cast<int>(bench.responses(kSlvErr) - before) != expected) {
    bench.result().fail("%llu SLVERR responses, expected %d",
                        (unsigned long long)(bench.responses(kSlvErr) - before), expected);
  }
}

void case_events(Bench& bench) {
  bench.activity() = Activity();
  bench.activity().event_rate = 0.03;
  auto& rng = bench.rng();
  for (int i = 0; i < 300; i++) {
    bench.queue_write(rng() % 2 ? IRQ_STATUS : ERROR_STATUS, rng(), random_strobe(rng));
    bench.queue_write(IRQ_ENABLE, rng(), 0xf);
    bench.queue_read(rng() % 2 ? IRQ_STATUS : ERROR_STATUS);
    bench.queue_read(LINE_CYCLES);
  }
  bench.run_until_idle();

  // an event in every cycle of a clearing write keeps its bit
  bench.activity().event_rate = 1.0;
  bench.queue_write(IRQ_STATUS, 0xffffffff, 0xf);
  bench.queue_write(ERROR_STATUS, 0xffffffff, 0xf);
  bench.run_until_idle();
  bench.activity().event_rate = 0.0;
  bench.queue_read(IRQ_STATUS);
  bench.queue_read(ERROR_STATUS);
  bench.run_until_idle();
  if ((bench.model().irq_status & 0x47) != 0x47 || (bench.model().error_status & 3) != 3) {
    bench.result().fail("status bits lost against a clear");
  }
  bench.queue_write(IRQ_STATUS, 0xffffffff, 0xf);
  bench.queue_write(ERROR_STATUS, 0xffffffff, 0xf);
  bench.queue_read(IRQ_STATUS);
  bench.run_until_idle();
}

void case_irq(Bench& bench) {
  bench.activity() = Activity();
  bench.activity().event_rate = 0.01;
  auto& rng = bench.rng();
  for (int i = 0; i < 200; i++) {
    bench.queue_write(IRQ_ENABLE, rng() & 0xff, 0xf);
    bench.queue_write(IRQ_STATUS, 1u << (rng() % 8), 0xf);
  }
  bench.run_until_idle();
}

void case_control(Bench& bench) {
  bench.activity() = Activity();
  bench.activity().halt_rate = 0.02;
  bench.activity().event_rate = 0.002;
  auto& rng = bench.rng();
  const std::vector<uint32_t> commands = {0x1, 0x2, 0x3, 0x4, 0x5, 0x0, 0x1, 0x8, 0x9, 0x0, 0x1, 0x2};
  for (int round = 0; round < 40; round++) {
    for (uint32_t command : commands) {
      bench.queue_write(CTRL, command, rng() % 4 ? 0xf : (rng() & 0xf));
      bench.queue_read(STATUS);
      bench.queue_read(CAUSE);
      bench.queue_read(ERROR_PC);
      bench.queue_read(CTRL);
    }
  }
  bench.queue_write(CTRL, 0, 0xf);
  bench.run_until_idle();
}

void case_core_writes(Bench& bench) {
  bench.activity() = Activity();
  bench.activity().csr_write_rate = 0.3;
  auto& rng = bench.rng();
  for (int i = 0; i < 500; i++) {
    uint32_t offset = random_rw_offset(rng);
    uint32_t data = rng();
    if (offset == CTRL) data &= ~0x7u;
    bench.queue_write(offset, data, random_strobe(rng));
    bench.queue_read(offset);
  }
  bench.run_until_idle();

  // the core writes the same register in every cycle of the host write
  for (uint32_t offset : std::vector<uint32_t>{SCRATCH, WFL_THRESHOLD, OUT_WIDTH, MOD_BASE, MOD_SIZE, 0x400, 0x40c, 0x5f0}) {
    bench.activity().csr_write_rate = 0.0;
    bench.activity().core_write_offset = offset;
    bench.activity().core_write_now = [](uint64_t) { return true; };
    bench.queue_write(offset, 0x5a5a5a5a, 0xf);
    bench.run_until_idle();
    bench.activity().core_write_now = nullptr;
    bench.queue_read(offset);
    bench.run_until_idle();
  }
}

void case_cycle_counter(Bench& bench) {
  bench.activity() = Activity();
  bench.run(2);
  bench.preset_cycle(0x00000007fffffe80ull);
  for (int i = 0; i < 60; i++) {
    bench.queue_read(CYCLE_LO);
    bench.queue_read(CYCLE_HI);
    bench.queue_read(CYCLE_HI);
  }
  bench.run_until_idle();
  if ((bench.model().cycle >> 32) != 8) bench.result().fail("counter did not carry during the case");
}

// the host latches the upper word, the counter carries, and the core keeps
// reading CYCLE_HI; the per-cycle csrr check expects the live word
void case_cycle_core_view(Bench& bench) {
  bench.activity() = Activity();
  bench.activity().core_read_offset = CYCLE_HI;
  bench.activity().core_read_now = [](uint64_t) { return true; };
  bench.run(2);
  bench.preset_cycle(0x00000008ffffff00ull);
  bench.queue_read(CYCLE_LO);
  bench.run_until_idle();
  if (bench.model().cycle_high_latch != 8) bench.result().fail("CYCLE_LO read did not latch before the carry");

  while ((bench.model().cycle >> 32) != 9) bench.run(1);
  bench.run(8);
  bench.queue_read(CYCLE_HI);
  bench.queue_read(CYCLE_HI);
  bench.run_until_idle();
  if (bench.model().cycle_high_latch != 8) bench.result().fail("latched upper word changed without a CYCLE_LO read");

  bench.queue_read(CYCLE_LO);
  bench.queue_read(CYCLE_HI);
  bench.run_until_idle();
  if (bench.model().cycle_high_latch != 9) bench.result().fail("second CYCLE_LO read did not latch the new word");
  bench.activity() = Activity();
}

void case_line_cycles(Bench& bench) {
  bench.activity() = Activity();
  bench.activity().event_rate = 0.02;
  for (int i = 0; i < 300; i++) bench.queue_read(LINE_CYCLES);
  bench.run_until_idle();
}

void imem_bundle(Bench& bench, uint32_t bundle, bool read_back) {
  auto& rng = bench.rng();
  const uint32_t base = 0x10000 + bundle * 16;
  for (int word = 0; word < 4; word++) bench.queue_write(base + 4 * word, rng(), random_strobe(rng));
  if (read_back) {
    for (int word = 0; word < 4; word++) bench.queue_read(base + 4 * word);
  }
}

void case_imem_halted(Bench& bench) {
  bench.activity() = Activity();
  bench.activity().force_halted = true;
  auto& rng = bench.rng();
  for (uint32_t bundle : {0u, 1u, 2047u, 1024u}) imem_bundle(bench, bundle, true);
  for (int i = 0; i < 40; i++) imem_bundle(bench, rng() % 2048, rng() % 2);
  // staged words are used by the next word-3 write, whatever its bundle
  bench.queue_write(0x10000 + 16 * 5, 0x11111111, 0xf);
  bench.queue_write(0x10004 + 16 * 6, 0x22222222, 0xf);
  bench.queue_write(0x1000c + 16 * 9, 0x33333333, 0xf);
  for (int word = 0; word < 4; word++) bench.queue_read(0x10000 + 16 * 9 + 4 * word);
  for (int i = 0; i < 30; i++) bench.queue_read(0x10000 + (rng() % 0x8000) / 4 * 4);
  bench.run_until_idle();
}

void case_imem_running(Bench& bench) {
  bench.activity() = Activity();
  bench.activity().force_running = true;
  auto& rng = bench.rng();
  const uint64_t before = bench.responses(kSlvErr);
  for (int i = 0; i < 20; i++) {
    bench.queue_write(0x10000 + (rng() % 0x8000) / 4 * 4, rng(), 0xf);
    bench.queue_read(0x10000 + (rng() % 0x8000) / 4 * 4);
  }
  bench.queue_read(ERROR_STATUS);
  bench.queue_read(IRQ_STATUS);
  bench.run_until_idle();
  if (bench.responses(kSlvErr) - before != 40) bench.result().fail("instruction memory open while running");
}

void case_imem_core_reset(Bench& bench) {
  bench.activity() = Activity();
  bench.activity().force_halted = true;
  auto& rng = bench.rng();
  bench.queue_write(CTRL, 0x4, 0xf);
  bench.run_until_idle();
  for (int i = 0; i < 10; i++) {
    bench.queue_write(0x10000 + (rng() % 0x8000) / 4 * 4, rng(), 0xf);
    bench.queue_read(0x10000 + (rng() % 0x8000) / 4 * 4);
    bench.queue_read(STATUS);
  }
  bench.run_until_idle();
  bench.queue_write(CTRL, 0x0, 0xf);
  for (int i = 0; i < 6; i++) {
    bench.queue_read(STATUS);
    bench.queue_read(0x10000 + (rng() % 0x8000) / 4 * 4);
  }
  bench.run_until_idle();
}

void case_imem_with_runs(Bench& bench) {
  bench.activity() = Activity();
  bench.activity().halt_rate = 0.05;
  auto& rng = bench.rng();
  for (int i = 0; i < 200; i++) {
    if (rng() % 3 == 0) bench.queue_write(CTRL, 1, 0xf);
    bench.queue_write(0x10000 + (rng() % 0x8000) / 4 * 4, rng(), 0xf);
    bench.queue_read(0x10000 + (rng() % 0x8000) / 4 * 4);
  }
  bench.run_until_idle();
}

void case_reset_in_traffic(Bench& bench) {
  bench.activity() = Activity();
  bench.activity().event_rate = 0.02;
  bench.activity().csr_write_rate = 0.2;
  auto& rng = bench.rng();
  for (int round = 0; round < 5; round++) {
    for (int i = 0; i < 50; i++) {
      bench.queue_write(random_rw_offset(rng), rng() & ~0x7u, random_strobe(rng));
      bench.queue_read(random_rw_offset(rng));
    }
    bench.run(60 + rng() % 40);
    bench.system_reset(2 + rng() % 3);
    // an access in the first cycle after the reset
    bench.set_no_delay(true);
    bench.queue_write(SCRATCH, 0x1234abcd, 0xf);
    bench.queue_read(SCRATCH);
    bench.queue_read(ID);
    bench.run_until_idle();
    bench.set_no_delay(false);
  }
}

// gamma window, GAMMA_ZERO through the shadow port, GAMMA_CTRL arm merging and the chroma registers
void case_pixel(Bench& bench) {
  bench.activity() = Activity();
  bench.activity().force_halted = true;
  auto& rng = bench.rng();

  // reset values and the read side
  for (uint32_t offset : kPixelOffsets) bench.queue_read(offset);
  bench.run_until_idle();

  // shadow writes with the port always open, then refusing at random
  const uint64_t writes_before = bench.shadow_writes();
  const uint64_t errors_before = bench.responses(kSlvErr);
  int expected_writes = 0;
  for (double ready : {1.0, 0.4}) {
    bench.activity().gamma_ready_rate = ready;
    for (uint32_t address : {kGammaBase, kGammaBase + 4, kGammaBase + 0x1fc, kGammaBase + 0x200, kGammaBase + 0x7fc,
                             kGammaBase + 0x7ff}) {
      bench.queue_write(address, rng(), random_strobe(rng));
      bench.queue_read(address);
      expected_writes++;
    }
    for (int table = 0; table < 4; table++) {
      bench.queue_write(GAMMA_ZERO0 + 4 * table, rng(), random_strobe(rng));
      bench.queue_read(GAMMA_ZERO0 + 4 * table);
      expected_writes++;
    }
    for (int i = 0; i < 60; i++) {
      bench.queue_write(kGammaBase + (rng() % 0x800), rng(), random_strobe(rng));
      bench.queue_read(rng() % 2 ? kGammaBase + (rng() % 0x800) / 4 * 4 : GAMMA_ZERO0 + 4 * (rng() % 4));
      expected_writes++;
    }
    bench.run_until_idle();
  }
  if (bench.shadow_writes() - writes_before != static_cast<uint64_t>(expected_writes)) {
    bench.result().fail("%llu shadow writes, expected %d", (unsigned long long)(bench.shadow_writes() - writes_before),
                        expected_writes);
  }
  if (bench.responses(kSlvErr) != errors_before) bench.result().fail("gamma window or GAMMA_ZERO answered SLVERR");

  // GAMMA_STATUS is read-only
  bench.queue_write(GAMMA_STATUS, 0xffffffff, 0xf);
  bench.run_until_idle();
  if (bench.responses(kSlvErr) != errors_before + 1) bench.result().fail("GAMMA_STATUS write answered OKAY");

  // arm and chroma registers from the host, with swaps at random frame starts
  bench.activity().frame_start_rate = 0.05;
  bench.activity().gamma_ready_rate = 0.7;
  for (int i = 0; i < 300; i++) {
    const uint32_t offset = std::vector<uint32_t>{GAMMA_CTRL, CHROMA_DOWN, CHROMA_UP}[rng() % 3];
    bench.queue_write(offset, rng(), random_strobe(rng));
    bench.queue_read(kPixelOffsets[rng() % kPixelOffsets.size()]);
    if (rng() % 4 == 0) bench.queue_read(IRQ_STATUS);
    if (rng() % 8 == 0) bench.queue_write(IRQ_STATUS, 0x80, 0xf);
  }
  bench.run_until_idle();

  // core writes at random, and in every cycle of a host write to the same register
  bench.activity().pixel_csr_write_rate = 0.2;
  for (int i = 0; i < 200; i++) {
    const uint32_t offset = kPixelOffsets[rng() % kPixelOffsets.size()];
    bench.queue_write(offset, rng(), random_strobe(rng));
    bench.queue_read(offset);
  }
  bench.run_until_idle();
  bench.activity().pixel_csr_write_rate = 0.0;
  for (uint32_t offset : kPixelCoreWritable) {
    bench.activity().core_write_offset = offset;
    bench.activity().core_write_now = [](uint64_t) { return true; };
    bench.queue_write(offset, 0x5a5a5a5a, 0xf);
    bench.run_until_idle();
    bench.activity().core_write_now = nullptr;
    bench.queue_read(offset);
    bench.run_until_idle();
  }
  bench.queue_write(IRQ_STATUS, 0xff, 0xf);
  bench.run_until_idle();
}

uint32_t random_dmem_address(std::mt19937& rng) {
  switch (rng() % 4) {
    case 0:
      return kDmemBase + (rng() % 0x20000) / 4 * 4;
    case 1:
      return kDmemBase + kSyncBase + (rng() % 64) * 4;
    case 2:
      return kTasBase + (rng() % 64) * 4;
    default:
      return kFaaBase + (rng() % 64) * 4;
  }
}

// word reads and writes over the whole window, its edges and the synchronisation window
void case_dmem_window(Bench& bench) {
  bench.activity() = Activity();
  bench.activity().event_rate = 0.01;
  auto& rng = bench.rng();
  const uint64_t requests_before = bench.dmem_requests();
  int expected_requests = 0;
  for (uint32_t address : {kDmemBase, kDmemBase + 4, kDmemBase + 0x1effc, kDmemBase + kSyncBase, kDmemLimit - 3}) {
    bench.queue_read(address);
    bench.queue_write(address, rng(), 0xf);
    bench.queue_read(address);
    expected_requests += 3;
  }
  for (int i = 0; i < 300; i++) {
    const uint32_t address = kDmemBase + (rng() % 0x20000) / 4 * 4;
    bench.queue_write(address, rng(), 0xf);
    bench.queue_read(rng() % 2 ? address : kDmemBase + (rng() % 0x20000) / 4 * 4);
    expected_requests += 2;
  }
  // address bits [1:0] select nothing
  for (int i = 0; i < 20; i++) {
    const uint32_t address = kDmemBase + (rng() % 0x20000) / 4 * 4;
    bench.queue_write(address | (rng() & 3), rng(), 0xf);
    bench.queue_read(address | (rng() & 3));
    expected_requests += 2;
  }
  bench.run_until_idle();
  if (bench.dmem_requests() - requests_before != static_cast<uint64_t>(expected_requests)) {
    bench.result().fail("%llu data memory requests, expected %d",
                        (unsigned long long)(bench.dmem_requests() - requests_before), expected_requests);
  }

  // the fastest and the slowest answer the memory can give
  for (int latency : {3, 18}) {
    bench.set_dmem_latency(latency, latency);
    bench.set_no_delay(true);
    for (int i = 0; i < 20; i++) {
      const uint32_t address = kDmemBase + kSyncBase + (rng() % 16) * 4;
      bench.queue_write(address, rng(), 0xf);
      bench.queue_read(address);
    }
    bench.run_until_idle();
  }
  bench.set_dmem_latency(3, 18);
  bench.set_no_delay(false);
}

// a write without every byte strobe is refused and leaves the word alone
void case_dmem_strobe(Bench& bench) {
  bench.activity() = Activity();
  auto& rng = bench.rng();
  const uint64_t errors_before = bench.responses(kSlvErr);
  const uint64_t requests_before = bench.dmem_requests();
  int refused = 0;
  for (uint8_t strobe = 0; strobe < 0xf; strobe++) {
    const uint32_t address = kDmemBase + (rng() % 0x20000) / 4 * 4;
    bench.queue_write(address, 0, 0xf);
    bench.queue_write(address, rng(), strobe);
    bench.queue_read(address);
    refused++;
  }
  bench.run_until_idle();
  if (bench.responses(kSlvErr) - errors_before != static_cast<uint64_t>(refused)) {
    bench.result().fail("%llu SLVERR responses, expected %d",
                        (unsigned long long)(bench.responses(kSlvErr) - errors_before), refused);
  }
  if (bench.dmem_requests() - requests_before != 30) bench.result().fail("a refused write reached the memory");
}

// test-and-set and fetch-and-add through the aliases, with the addend changing between them
void case_dmem_atomics(Bench& bench) {
  bench.activity() = Activity();
  bench.activity().event_rate = 0.01;
  auto& rng = bench.rng();

  // addend register, reset value and byte strobes
  bench.queue_read(FAA_ADDEND);
  bench.queue_write(FAA_ADDEND, 0x12345678, 0xf);
  bench.queue_write(FAA_ADDEND, 0xffffffff, 0x5);
  bench.queue_read(FAA_ADDEND);
  bench.run_until_idle();

  // every word of both aliases at the edges
  for (uint32_t offset : {0u, 4u, 0xff8u, 0xffcu}) {
    bench.queue_write(kDmemBase + kSyncBase + offset, rng(), 0xf);
    bench.queue_read(kTasBase + offset);
    bench.queue_read(kTasBase + offset);
    bench.queue_read(kDmemBase + kSyncBase + offset);
    bench.queue_write(FAA_ADDEND, rng(), 0xf);
    bench.queue_read(kFaaBase + offset);
    bench.queue_read(kFaaBase + offset);
    bench.queue_read(kDmemBase + kSyncBase + offset);
  }
  bench.run_until_idle();

  // fetch-and-add wraps modulo 2^32
  bench.queue_write(kDmemBase + kSyncBase + 0x100, 0xfffffffe, 0xf);
  bench.queue_write(FAA_ADDEND, 5, 0xf);
  bench.queue_read(kFaaBase + 0x100);
  bench.queue_read(kDmemBase + kSyncBase + 0x100);
  bench.run_until_idle();

  // writes to the aliases are refused
  const uint64_t errors_before = bench.responses(kSlvErr);
  const uint64_t requests_before = bench.dmem_requests();
  for (int i = 0; i < 20; i++) {
    const uint32_t offset = (rng() % 0x1000) / 4 * 4;
    bench.queue_write((rng() % 2 ? kTasBase : kFaaBase) + offset, rng(), rng() % 2 ? 0xf : (rng() & 0xf));
    bench.queue_read(kDmemBase + kSyncBase + offset);
  }
  bench.run_until_idle();
  if (bench.responses(kSlvErr) - errors_before != 20) bench.result().fail("alias write answered OKAY");
  if (bench.dmem_requests() - requests_before != 20) bench.result().fail("an alias write reached the memory");

  // random mix over a few words
  for (int i = 0; i < 400; i++) {
    const uint32_t address = random_dmem_address(rng);
    if (rng() % 4 == 0) bench.queue_write(FAA_ADDEND, rng(), random_strobe(rng));
    if (rng() % 2) {
      bench.queue_write(address, rng(), rng() % 4 ? 0xf : random_strobe(rng));
    }
    bench.queue_read(random_dmem_address(rng));
  }
  bench.run_until_idle();
}

// the host port stays open while the core is in its soft reset, and across run commands
void case_dmem_core_reset(Bench& bench) {
  bench.activity() = Activity();
  bench.activity().halt_rate = 0.05;
  auto& rng = bench.rng();
  bench.queue_write(CTRL, 0x4, 0xf);
  for (int i = 0; i < 40; i++) {
    const uint32_t address = random_dmem_address(rng);
    bench.queue_write(address, rng(), 0xf);
    bench.queue_read(address);
  }
  bench.queue_read(STATUS);
  bench.queue_write(CTRL, 0x0, 0xf);
  for (int i = 0; i < 40; i++) {
    if (rng() % 4 == 0) bench.queue_write(CTRL, rng() % 2 ? 0x1 : 0x8, 0xf);
    const uint32_t address = random_dmem_address(rng);
    bench.queue_write(address, rng(), 0xf);
    bench.queue_read(address);
  }
  bench.queue_write(CTRL, 0x0, 0xf);
  bench.run_until_idle();
}

// system reset with data memory accesses in flight, then one in the first cycle after it
void case_dmem_reset_in_traffic(Bench& bench) {
  bench.activity() = Activity();
  auto& rng = bench.rng();
  for (int round = 0; round < 6; round++) {
    for (int i = 0; i < 30; i++) {
      bench.queue_write(random_dmem_address(rng), rng(), 0xf);
      bench.queue_read(random_dmem_address(rng));
    }
    bench.run(20 + rng() % 60);
    bench.system_reset(2 + rng() % 3);
    bench.set_no_delay(true);
    const uint32_t address = random_dmem_address(rng);
    bench.queue_read(address);
    bench.queue_write(kDmemBase + kSyncBase + 8, rng(), 0xf);
    bench.queue_read(kFaaBase + 8);
    bench.run_until_idle();
    bench.set_no_delay(false);
  }
}

// read and write accepted together, from an idle bus and right after a system reset
// Either access may take effect first. The model follows the order of the responses, so the read is checked
// against its own location as it stands before or after the write.
void case_read_write_together(Bench& bench) {
  bench.activity() = Activity();
  bench.activity().force_halted = true;
  auto& rng = bench.rng();
  constexpr int kReadKinds = 9;
  constexpr int kWriteKinds = 13;

  auto read_address = [&](int kind, uint32_t word) -> uint32_t {
    switch (kind) {
      case 0:
        return SCRATCH;
      case 1:
        return ID;
      case 2:
        return GAMMA_ZERO0 + 4 * (word % 4);
      case 3:
        return kGammaBase + 4 * word;
      case 4:
        return kDmemBase + kSyncBase + 4 * word;
      case 5:
        return kTasBase + 4 * word;
      case 6:
        return kFaaBase + 4 * word;
      case 7:
        return 0x10000 + 16 * word + 4 * (rng() % 4);
      default:
        return 0x01000;
    }
  };

  // writes reach the entry, bundle or word that the read uses
  auto queue_write = [&](int kind, uint32_t word) {
    const uint32_t data = rng();
    switch (kind) {
      case 0:
        bench.queue_write(kGammaBase + 512 * (rng() % 4) + 4 * word, data, random_strobe(rng));
        break;
      case 1:
        bench.queue_write(GAMMA_ZERO0 + 4 * (rng() % 4), data, random_strobe(rng));
        break;
      case 2:
        bench.queue_write(SCRATCH, data, random_strobe(rng));
        break;
      case 3:
        bench.queue_write(IRQ_ENABLE, data, 0xf);
        break;
      case 4:
        bench.queue_write(GAMMA_CTRL, data, 0xf);
        break;
      case 5:
        bench.queue_write(ID, data, 0xf);
        break;
      case 6:
        bench.queue_write(0x10000 + 16 * word + 4 * (rng() % 3), data, 0xf);
        break;
      case 7:
        bench.queue_write(0x10000 + 16 * word + 12, data, 0xf);
        break;
      case 8:
        bench.queue_write(kDmemBase + kSyncBase + 4 * word, data, 0xf);
        break;
      case 9:
        bench.queue_write(kDmemBase + kSyncBase + 4 * word, data, static_cast<uint8_t>(rng() % 15));
        break;
      case 10:
        bench.queue_write(kTasBase + 4 * word, data, 0xf);
        break;
      case 11:
        bench.queue_write(0x18000, data, 0xf);
        break;
      default:
        bench.queue_write(CTRL, 0x2, 0xf);
        break;
    }
  };

  const uint64_t together_before = bench.accepted_together();
  const uint64_t writes_first_before = bench.writes_answered_first();
  int pairs = 0;
  for (bool after_reset : {false, true}) {
    for (int read = 0; read < kReadKinds; read++) {
      for (int write = 0; write < kWriteKinds; write++) {
        const uint32_t word = rng() % 64;
        bench.activity().gamma_ready_rate = rng() % 2 ? 1.0 : 0.4;

        // SCRATCH starts from a random value or from its reset value
        if (after_reset) {
          bench.system_reset(2 + static_cast<int>(rng() % 5));
        } else {
          bench.queue_write(SCRATCH, rng(), 0xf);
          bench.run_until_idle();
        }

        bench.set_no_delay(true);
        bench.queue_read(read_address(read, word));
        queue_write(write, word);
        bench.run_until_idle();
        bench.set_no_delay(false);
        pairs++;
      }
    }
  }

  if (bench.accepted_together() - together_before != static_cast<uint64_t>(pairs)) {
    bench.result().fail("%llu of %d pairs accepted in the same cycle",
                        (unsigned long long)(bench.accepted_together() - together_before), pairs);
  }
  std::printf("host read and write together: %d pairs, write answered first in %llu\n", pairs,
              (unsigned long long)(bench.writes_answered_first() - writes_first_before));
}

// waits for the dma stand-in to go idle, with every write it offered delivered
void wait_dma_idle(Bench& bench) {
  for (int i = 0; i < 2000 && (bench.dma_busy() || !bench.dma_queues_empty()); i++) bench.run(1);
  bench.run(4);
  if (bench.dma_busy()) bench.result().fail("dma stand-in did not finish");
  if (!bench.dma_queues_empty()) bench.result().fail("a dma write taken by the host was not delivered");
}

// reset values, byte strobes and the read-only status registers
void case_dma_registers(Bench& bench) {
  bench.activity() = Activity();
  bench.activity().force_halted = true;
  auto& rng = bench.rng();
  const uint64_t starts = bench.dma_starts();
  for (uint32_t offset : {DMA_SRC, DMA_DST, DMA_LENGTH, DMA_CTRL, DMA_STATUS, DMA_ERROR_ADDR}) bench.queue_read(offset);
  bench.run_until_idle();
  const uint64_t errors = bench.responses(kSlvErr);
  for (int i = 0; i < 200; i++) {
    const uint32_t offset = std::vector<uint32_t>{DMA_SRC, DMA_DST, DMA_LENGTH, DMA_CTRL}[rng() % 4];
    const uint32_t data = offset == DMA_CTRL ? rng() & ~1u : rng();
    bench.queue_write(offset, data, random_strobe(rng));
    bench.queue_read(offset);
  }
  bench.queue_write(DMA_STATUS, rng(), 0xf);
  bench.queue_write(DMA_ERROR_ADDR, rng(), 0xf);
  bench.run_until_idle();
  if (bench.responses(kSlvErr) - errors != 2) bench.result().fail("DMA_STATUS or DMA_ERROR_ADDR write answered OKAY");
  if (bench.dma_starts() != starts) bench.result().fail("a DMA_CTRL write without START started a transfer");
}

// transfers in every direction ending done or with an error, START while busy
void case_dma_transfers(Bench& bench) {
  bench.activity() = Activity();
  bench.activity().force_halted = true;
  bench.activity().dma_writes_low = 1;
  bench.activity().dma_writes_high = 6;
  bench.activity().event_rate = 0.005;
  auto& rng = bench.rng();
  const uint64_t starts = bench.dma_starts();
  const uint64_t finishes = bench.dma_finishes();
  const uint64_t ignored = bench.model().dma_starts_ignored;
  for (int i = 0; i < 150; i++) {
    bench.queue_write(DMA_SRC, rng(), random_strobe(rng));
    bench.queue_write(DMA_DST, rng(), 0xf);
    bench.queue_write(DMA_LENGTH, rng(), random_strobe(rng));
    bench.queue_write(DMA_CTRL, (rng() % 4) << 1 | 1, rng() % 8 ? 0xf : random_strobe(rng));
    if (rng() % 2) bench.queue_write(DMA_CTRL, (rng() % 4) << 1 | 1, 0xf);
    for (int k = 0; k < 3; k++) bench.queue_read(DMA_STATUS);
    bench.queue_read(DMA_ERROR_ADDR);
    bench.queue_read(DMA_CTRL);
    bench.queue_read(rng() % 2 ? IRQ_STATUS : ERROR_STATUS);
    if (rng() % 3 == 0) bench.queue_write(IRQ_STATUS, 0x30, 0xf);
    if (rng() % 3 == 0) bench.queue_write(ERROR_STATUS, 0x8, 0xf);
    bench.run_until_idle();
    if (rng() % 2) wait_dma_idle(bench);
    bench.queue_read(DMA_STATUS);
    bench.queue_read(DMA_ERROR_ADDR);
    bench.queue_read(IRQ_STATUS);
    bench.queue_read(ERROR_STATUS);
  }
  bench.run_until_idle();
  wait_dma_idle(bench);
  if (bench.dma_starts() - starts < 100) bench.result().fail("only %llu transfers started",
                                                            (unsigned long long)(bench.dma_starts() - starts));
  if (bench.dma_finishes() - finishes != bench.dma_starts() - starts) bench.result().fail("a transfer did not end");
  if (bench.model().dma_starts_ignored == ignored) bench.result().fail("no START met a busy engine");
}

// the core stays halted while a transfer into instruction memory is busy
void case_dma_run_block(Bench& bench) {
  bench.activity() = Activity();
  bench.activity().halt_rate = 0.2;
  bench.activity().dma_writes_low = 4;
  bench.activity().dma_writes_high = 12;
  bench.activity().dma_gap_rate = 0.5;
  bench.activity().dma_tail_high = 10;
  auto& rng = bench.rng();
  const uint64_t blocked = bench.model().runs_blocked;
  for (int i = 0; i < 80; i++) {
    bench.queue_write(DMA_DST, rng() & 0x7ff0, 0xf);
    bench.queue_write(DMA_CTRL, (rng() % 3 ? kToImem : rng() % 4) << 1 | 1, 0xf);
    bench.queue_write(CTRL, 1, 0xf);
    bench.queue_read(STATUS);
    bench.queue_read(DMA_STATUS);
    bench.run_until_idle();
    wait_dma_idle(bench);
    bench.queue_write(CTRL, 1, 0xf);
    bench.queue_read(STATUS);
    bench.run_until_idle();
  }
  if (bench.model().runs_blocked == blocked) bench.result().fail("no run command met a busy transfer");
}

// dma and host writes on the instruction memory port, each waiting at most one access of the other
void case_dma_imem_merge(Bench& bench) {
  bench.activity() = Activity();
  bench.activity().force_halted = true;
  bench.activity().dma_writes_low = 30;
  bench.activity().dma_writes_high = 60;
  bench.activity().dma_gap_rate = 0.0;
  bench.activity().dma_tail_high = 2;
  bench.activity().dma_error_rate = 0.0;
  auto& rng = bench.rng();
  const uint64_t waits = bench.dma_waits();
  const uint64_t writes = bench.dma_imem_writes();
  bench.clear_latency();
  bench.set_no_delay(true);
  for (int round = 0; round < 30; round++) {
    bench.queue_write(DMA_DST, (rng() % 2048) * 16, 0xf);
    bench.queue_write(DMA_CTRL, kToImem << 1 | 1, 0xf);
    // The write latency is measured only in rounds without reads, because a write
    // also waits for a read that holds the slave. Mixed rounds put a read right
    // behind a bundle write, so the host asks for the port twice running.
    if (round % 3 == 0) {
      for (int k = 0; k < 24; k++) bench.queue_read(0x10000 + (rng() % 0x8000) / 4 * 4);
    } else if (round % 3 == 1) {
      for (int k = 0; k < 6; k++) imem_bundle(bench, rng() % 2048, false);
    } else {
      for (int k = 0; k < 6; k++) imem_bundle(bench, rng() % 2048, true);
    }
    bench.run_until_idle();
    wait_dma_idle(bench);
    if (round % 3 == 1 && bench.imem_latency() > 3) {
      bench.result().fail("bundle write answered after %d cycles", bench.imem_latency());
    }
    bench.clear_latency();
  }
  bench.set_no_delay(false);
  if (bench.dma_waits() == waits) bench.result().fail("the dma never waited for the host");
  if (bench.dma_imem_writes() - writes < 900) bench.result().fail("too few dma instruction memory writes");
}

// dma and host shadow writes through the one register stage
void case_dma_gamma_merge(Bench& bench) {
  bench.activity() = Activity();
  bench.activity().force_halted = true;
  bench.activity().dma_writes_low = 30;
  bench.activity().dma_writes_high = 60;
  bench.activity().dma_gap_rate = 0.0;
  bench.activity().dma_tail_high = 2;
  auto& rng = bench.rng();
  const uint64_t waits = bench.dma_waits();
  const uint64_t writes = bench.dma_gamma_writes();
  bench.set_no_delay(true);
  for (double ready : {1.0, 0.5}) {
    bench.activity().gamma_ready_rate = ready;
    bench.clear_latency();
    for (int round = 0; round < 15; round++) {
      bench.queue_write(DMA_DST, rng() & 0x7fc, 0xf);
      bench.queue_write(DMA_CTRL, kToGamma << 1 | 1, 0xf);
      for (int k = 0; k < 12; k++) {
        if (rng() % 4 == 0) {
          bench.queue_write(GAMMA_ZERO0 + 4 * (rng() % 4), rng(), random_strobe(rng));
        } else {
          bench.queue_write(kGammaBase + (rng() % 0x800), rng(), random_strobe(rng));
        }
        if (rng() % 4 == 0) bench.queue_read(kGammaBase + (rng() % 0x800) / 4 * 4);
      }
      bench.run_until_idle();
      wait_dma_idle(bench);
    }
    if (ready >= 1.0 && bench.gamma_latency() > 4) {
      bench.result().fail("shadow write answered after %d cycles", bench.gamma_latency());
    }
  }
  bench.set_no_delay(false);
  if (bench.dma_waits() == waits) bench.result().fail("the dma never waited for the host");
  if (bench.dma_gamma_writes() - writes < 600) bench.result().fail("too few dma shadow writes");
}

// the soft reset in mid-transfer: STATUS[3], START ignored, no end reported, a new start afterwards
void case_dma_soft_reset(Bench& bench) {
  bench.activity() = Activity();
  bench.activity().force_halted = true;
  bench.activity().dma_writes_low = 8;
  bench.activity().dma_writes_high = 30;
  bench.activity().dma_gap_rate = 0.5;
  bench.activity().dma_drain_high = 10;
  auto& rng = bench.rng();
  const uint64_t ignored = bench.model().dma_starts_ignored;
  for (int round = 0; round < 30; round++) {
    bench.queue_write(DMA_CTRL, (rng() % 4) << 1 | 1, 0xf);
    bench.run_until_idle();
    bench.run(rng() % 12);
    bench.queue_write(CTRL, 0x8, 0xf);
    bench.queue_read(STATUS);
    bench.queue_write(DMA_CTRL, (rng() % 4) << 1 | 1, 0xf);
    bench.queue_read(DMA_STATUS);
    bench.queue_read(DMA_CTRL);
    bench.queue_read(STATUS);
    bench.queue_write(CTRL, 0x0, 0xf);
    for (int k = 0; k < 3; k++) {
      bench.queue_read(STATUS);
      bench.queue_read(DMA_STATUS);
    }
    bench.queue_write(DMA_CTRL, (rng() % 4) << 1 | 1, 0xf);
    bench.queue_read(DMA_STATUS);
    bench.run_until_idle();
    wait_dma_idle(bench);
  }
  if (bench.model().dma_starts_ignored == ignored) bench.result().fail("no START met the soft reset or the drain");
}

// system reset with a transfer running, then dma registers in the first cycle after it
void case_dma_system_reset(Bench& bench) {
  bench.activity() = Activity();
  bench.activity().force_halted = true;
  bench.activity().dma_writes_high = 20;
  auto& rng = bench.rng();
  for (int round = 0; round < 8; round++) {
    bench.queue_write(DMA_SRC, rng(), 0xf);
    bench.queue_write(DMA_CTRL, (rng() % 4) << 1 | 1, 0xf);
    for (int k = 0; k < 10; k++) bench.queue_write(kGammaBase + (rng() % 0x800), rng(), 0xf);
    bench.run(10 + rng() % 40);
    bench.system_reset(2 + rng() % 3);
    bench.set_no_delay(true);
    bench.queue_write(DMA_CTRL, kToGamma << 1 | 1, 0xf);
    bench.queue_read(DMA_STATUS);
    bench.queue_read(DMA_SRC);
    bench.queue_read(STATUS);
    bench.run_until_idle();
    bench.set_no_delay(false);
    wait_dma_idle(bench);
  }
}

void case_soak(Bench& bench) {
  bench.activity() = Activity();
  bench.activity().event_rate = 0.01;
  bench.activity().csr_write_rate = 0.1;
  bench.activity().halt_rate = 0.01;
  auto& rng = bench.rng();
  for (int i = 0; i < 3000; i++) {
    const uint32_t pick = rng() % 10;
    uint32_t address;
    if (pick < 5) {
      address = random_rw_offset(rng);
    } else if (pick < 7) {
      address = (rng() % 0x1000) / 4 * 4;
    } else if (pick < 9) {
      address = 0x10000 + (rng() % 0x8000) / 4 * 4;
    } else {
      address = (rng() % 0x100000) / 4 * 4;
    }
    uint32_t data = rng();
    if ((address & 0xfffff) == CTRL && rng() % 4) data &= ~0x4u;
    bench.queue_write(address, data, random_strobe(rng));
    bench.queue_read(rng() % 2 ? address : random_rw_offset(rng));
  }
  bench.queue_write(CTRL, 0, 0xf);
  bench.run_until_idle();
  wait_dma_idle(bench);
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  Bench bench(context.get());

  int passed = 0;
  int failed = 0;
  const std::vector<std::pair<std::string, std::function<void(Bench&)>>> cases = {
      {"reset values", case_reset_values},
      {"read-write registers and wstrb", case_read_write},
      {"read-only registers", case_read_only},
      {"unmapped addresses", case_unmapped},
      {"status events and write-one-to-clear", case_events},
      {"interrupt", case_irq},
      {"run, halt and soft resets", case_control},
      {"core writes and same-cycle writes", case_core_writes},
      {"cycle counter latch", case_cycle_counter},
      {"cycle counter core view", case_cycle_core_view},
      {"line cycles", case_line_cycles},
      {"instruction memory while halted", case_imem_halted},
      {"instruction memory while running", case_imem_running},
      {"instruction memory in core reset", case_imem_core_reset},
      {"instruction memory around run commands", case_imem_with_runs},
      {"system reset in traffic", case_reset_in_traffic},
      {"pixel slot registers and gamma window", case_pixel},
      {"data memory window", case_dmem_window},
      {"data memory write strobes", case_dmem_strobe},
      {"test-and-set and fetch-and-add aliases", case_dmem_atomics},
      {"data memory in core reset", case_dmem_core_reset},
      {"system reset in data memory traffic", case_dmem_reset_in_traffic},
      {"read and write accepted together", case_read_write_together},
      {"dma registers", case_dma_registers},
      {"dma transfers and status", case_dma_transfers},
      {"run command during a dma into instruction memory", case_dma_run_block},
      {"dma and host on the instruction memory port", case_dma_imem_merge},
      {"dma and host on the shadow write port", case_dma_gamma_merge},
      {"dma soft reset", case_dma_soft_reset},
      {"system reset during a dma", case_dma_system_reset},
      {"random soak", case_soak},
  };

  bench.activity().force_halted = true;
  bench.system_reset(4);
  for (const auto& [name, run] : cases) {
    bench.result().begin(name);
    run(bench);
    const bool ok = bench.result().passed();
    std::printf("- %s %s\n", ok ? "pass" : "FAIL", name.c_str());
    (ok ? passed : failed)++;
  }

  std::printf("host LANES=%d WIN_ROWS=%d MAX_LINE=%d: %d passed, %d failed\n", kLanes, kWinRows, kMaxLine,
              passed, failed);
  const bool assertion_failed = context->gotError();
  if (assertion_failed) std::printf("host: assertion failures reported\n");
  return (failed == 0 && !assertion_failed) ? 0 : 1;
}
