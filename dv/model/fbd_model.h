#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <optional>
#include <vector>

#include "fbd_dma.h"
#include "fbd_encode.h"
#include "fbd_pixel.h"
#include "fbd_stream.h"
#include "fbd_window.h"

namespace fbd {

struct Config {
  int lanes = 32;
  int win_rows = 5;
  int max_line = 4096;
  bool has_data_memory = false;
  bool has_pixel = true;
};

enum class Port { SrfA, SrfB, VrfL, VrfV, VrfP };

// cycle is the model cycle at whose end the register is written
struct RegWrite {
  Port port;
  int index;
  uint32_t scalar;
  std::vector<uint16_t> vector;
  uint64_t cycle;
};

struct Issue {
  uint32_t pc;
  uint64_t cycle;
  uint32_t port_stall_cycles;
};

class Model {
 public:
  explicit Model(const Config &config);

  void write_bundle(uint32_t index, const enc::Bundle &bundle);
  void host_write(uint32_t offset, uint32_t value, uint32_t strobe = 0xf);
  uint32_t host_read(uint32_t offset);
  bool host_error() const { return host_error_; }

  // a beat fed now counts as taken at the input port now, with the LINE_WIDTH of this moment
  void feed(const Beat &beat);
  void run();

  // Model cycles are issue and port-stall cycles. A stream stall takes no model time and step() returns
  // Blocked until more input is fed.
  enum class State { Running, Halted, Blocked };
  State step();
  State run_until(uint64_t max_cycles);

  const std::vector<Issue> &issues() const { return issues_; }
  const std::vector<RegWrite> &writes() const { return writes_; }
  const std::vector<Beat> &output() const { return output_; }

  uint32_t sreg(int i) const { return sreg_[i]; }
  std::vector<uint16_t> vreg(int i) const { return vreg_[i]; }
  int64_t acc(int a, int lane) const { return acc_[a][lane]; }
  uint32_t cause() const { return cause_; }
  uint32_t error_pc() const { return error_pc_; }
  uint32_t line_cycles() const { return line_cycles_; }
  bool halted() const { return halted_; }

  uint64_t cycle() const { return cycle_; }
  uint32_t pc() const { return pc_; }
  uint32_t irq_status() const { return irq_status_; }
  uint32_t error_status() const { return error_status_; }
  bool irq() const { return (irq_status_ & irq_enable_) != 0; }
  int loop_depth() const { return static_cast<int>(loops_.size()); }
  uint16_t window_cell(int row, int column) const { return window_.cell(row, column); }
  const Window &window() const { return window_; }
  const PixelSlot &pixel() const { return pixel_; }

  // The model has no AXI timing. A test applies a running transfer once it has seen it end, giving the first
  // system beat address that answers with an error response, and tells the model when the traffic left by a
  // transfer that CTRL.DMA_RESET stopped has settled.
  bool dma_transfer(SystemMemory &memory, std::optional<uint32_t> failing = std::nullopt);
  void dma_drain_end();
  bool dma_busy() const { return dma_running_ || dma_stopped_; }

 private:
  struct Pending {
    Port port;
    int index;
    uint32_t scalar;
    std::vector<uint16_t> vector;
    int64_t due;
    bool memory;
  };

  struct Planned {
    Port port;
    int index;
    int64_t due;
  };

  struct Access {
    uint32_t pc;
    uint32_t op;
    uint32_t address;
    int rd;
    uint32_t data;
    std::vector<uint16_t> vector;
    uint64_t end_cycle;
  };

  struct LoopEntry {
    uint32_t start;
    uint32_t end;
    uint32_t count;
  };

  struct DmaCommand {
    uint32_t source;
    uint32_t destination;
    uint32_t beats;
    int direction;
  };

  struct Coef {
    int c[5];
    int shift;
    int32_t bias;
    int sat_lo;
    int sat_hi;
  };

  // issue
  void issue(uint32_t pc, const enc::Bundle &bundle);
  uint32_t check_scalar(uint64_t slot, uint32_t pc) const;
  uint32_t check_vector(uint64_t slot) const;
  uint32_t check_pixel(uint32_t slot) const;
  std::vector<Planned> scalar_writes(uint64_t slot) const;
  std::vector<Planned> vector_writes(uint64_t slot) const;
  std::vector<Planned> pixel_writes(uint32_t slot) const;
  bool conflicts(const std::vector<Planned> &planned, const std::vector<Planned> &same_bundle) const;
  void execute_scalar(uint64_t slot, uint32_t pc);
  void execute_vector(uint64_t slot);
  void execute_pixel(uint32_t slot);
  uint32_t access_address(uint64_t slot) const;

  // cycle bookkeeping
  void schedule(Port port, int index, uint32_t scalar, std::vector<uint16_t> vector, int64_t due, bool memory);
  void end_cycle(bool issued);
  void complete_access(uint64_t cycle, bool deliver = true);
  void apply(const Pending &write, uint64_t cycle);
  void raise(uint32_t cause, uint32_t pc);
  void halt_now();
  void drain();

  // fetch
  void present();

  // dma channel
  uint32_t dma_read(uint32_t offset) const;
  void dma_write(uint32_t offset, uint32_t value, uint32_t mask);
  void dma_set_reset(bool reset);
  void dma_start();
  void dma_finish(dma::Kind kind, bool write, uint32_t address);
  bool dma_holds_run() const { return dma_busy() && dma_command_.direction == dma::TO_IMEM; }
  dma::Beat dma_read_internal(uint32_t address) const;
  void dma_write_internal(int direction, uint32_t address, const dma::Beat &beat);

  // control page
  bool csr_mapped(uint32_t offset) const;
  uint32_t csr_read(uint32_t offset, bool host) const;
  void csr_write_core(uint32_t offset, uint32_t value);
  Coef coef(int set) const;
  int line_width() const;
  int components() const;
  void core_reset();
  uint32_t dmem_word(uint32_t address) const;
  void set_dmem_word(uint32_t address, uint32_t value);

  Config config_;
  int lanes_;
  int rows_;
  int halo_;
  int rows_per_word_;
  int adv_interval_;
  uint32_t vbytes_;

  std::vector<enc::Bundle> imem_;
  std::array<uint32_t, 3> imem_stage_{};
  std::array<uint32_t, 16> sreg_{};
  std::vector<std::vector<uint16_t>> vreg_;
  std::vector<std::vector<int64_t>> acc_;
  Window window_;
  PixelSlot pixel_;
  StreamIn input_;
  std::vector<Beat> output_;
  std::vector<uint8_t> dmem_;

  // control registers
  uint32_t start_pc_ = 0;
  uint32_t pc_ = 0;
  uint32_t cause_ = 0;
  uint32_t error_pc_ = 0;
  uint32_t cycle_hi_latch_ = 0;
  uint32_t line_cycles_ = 0;
  uint32_t irq_status_ = 0;
  uint32_t irq_enable_ = 0;
  uint32_t error_status_ = 0;
  uint32_t scratch_ = 0;
  uint32_t in_format_ = 1;
  uint32_t line_width_;
  uint32_t wfl_threshold_ = 0;
  uint32_t out_width_;
  uint32_t mod_base_ = 0;
  uint32_t mod_size_ = 0;
  std::array<std::array<uint32_t, 5>, enc::COEF_SETS> coef_words_{};
  uint32_t host_faa_addend_ = 0;
  bool core_reset_ = false;
  bool dma_reset_ = false;
  uint32_t chroma_down_ = 0;
  uint32_t chroma_up_ = 0;
  bool host_error_ = false;

  // dma channel
  uint32_t dma_source_ = 0;
  uint32_t dma_destination_ = 0;
  uint32_t dma_length_ = 0;
  uint32_t dma_control_ = 0;
  uint32_t dma_outcome_ = 0;
  uint32_t dma_error_address_ = 0;
  DmaCommand dma_command_{};
  bool dma_running_ = false;
  bool dma_stopped_ = false;
  bool dma_outstanding_ = false;

  // sequencer
  bool halted_ = true;
  bool halting_ = false;
  bool waiting_ = false;
  bool head_seen_ = false;
  uint64_t cycle_ = 0;
  int64_t issue_index_ = 0;
  uint32_t stall_run_ = 0;
  std::deque<uint32_t> fetch_;
  uint32_t next_fetch_ = 0;
  std::optional<uint32_t> redirect_;
  std::vector<LoopEntry> loops_;
  std::vector<Pending> pending_;
  std::vector<std::pair<uint32_t, uint32_t>> csr_pending_;
  std::optional<int64_t> window_due_;
  std::optional<Access> access_;
  bool have_adv_ = false;
  int64_t last_adv_ = 0;
  bool line_running_ = false;
  uint64_t line_start_ = 0;
  uint32_t last_issued_pc_ = 0;

  // pixel slot: the last bundle issued held a gamma, and this bundle pops a start-of-frame group
  bool pixel_busy_ = false;
  bool frame_pop_ = false;

  std::vector<Issue> issues_;
  std::vector<RegWrite> writes_;
};

}  // namespace fbd
