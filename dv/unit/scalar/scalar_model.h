#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

namespace scalar_model {

constexpr int kLatencyLoad = 8;
constexpr int kLatencyStore = 7;
constexpr int kLatencyLoadSync = 18;
constexpr int kLatencyStoreSync = 17;
constexpr int kLatencyAtomic = 20;
constexpr int kLatencyVectorAlu = 2;
constexpr int kLatencyDot = 5;
constexpr int kLatencyGamma = 6;
constexpr int kLatencyChroma = 3;
constexpr int kLatencyPack = 2;
constexpr uint32_t kDmemBytes = 131072;
constexpr uint32_t kSyncBase = kDmemBytes - 4096;
constexpr int kPcMask = 2047;

enum Cause {
  kNone = 0,
  kIllegal = 1,
  kLoopOverflow = 2,
  kLoopNest = 3,
  kMisaligned = 4,
  kAddrRange = 5,
  kAddrRegion = 6,
  kAdvInterval = 7,
  kWriteConflict = 8,
  kFetchRange = 9,
  kBound = 10
};

enum Stall { kStallNone = 0, kStallPort = 1, kStallStream = 2, kStallIdle = 3 };

enum MemOp { kMemRead = 0, kMemWrite = 1, kMemTas = 2, kMemFaa = 3 };

using Vector = std::array<uint32_t, 16>;

struct Bundle {
  uint64_t scalar = 0;
  uint64_t vector = 0;
  uint32_t pixel = 0;
};

// everything the unit sees in one cycle, from the environment
struct Inputs {
  bool valid = false;
  int pc = 0;
  Bundle bundle;
  bool range_fault = false;
  bool host_run = false;
  bool host_halt = false;
  int start_pc = 0;
  uint32_t mod_base = 0;
  uint32_t mod_size = 0;
  bool pop_ready = false;
  Vector pop_data{};
  bool push_ready = false;
  bool wfl_ready = false;
  bool wff_ready = false;
  bool adv_ready = true;
  bool pixel_busy = false;
  bool pop_frame_start = false;
  bool req_ready = false;
  bool rsp_valid = false;
  Vector rsp_data{};
  std::function<uint32_t(uint32_t)> csr_read;
  std::function<Vector(int)> vector_read;
  std::function<int(int)> loop_fault;  // cause for a push at this pc, 0 when none
};

// everything the unit drives in one cycle, as the specification predicts it
struct Outputs {
  bool issue = false;
  int pc = 0;
  int stall = kStallIdle;
  bool core_stall = false;
  bool write_a = false;
  int index_a = 0;
  uint32_t data_a = 0;
  bool known_a = true;
  bool write_b = false;
  int index_b = 0;
  uint32_t data_b = 0;
  bool write_l = false;
  int index_l = 0;
  Vector data_l{};
  bool error = false;
  int cause = 0;
  bool vector_issue = false;
  uint64_t vector_instr = 0;
  bool pixel_issue = false;
  uint32_t pixel_instr = 0;
  bool pop_frame_start = false;
  bool pop = false;
  bool push = false;
  int push_flags = 0;
  bool adv = false;
  int adv_mode = 0;
  bool csr_write = false;
  int csr_waddr = 0;
  uint32_t csr_wdata = 0;
  bool csr_wdata_known = true;
  bool req_valid = false;
  int req_op = 0;
  int req_size = 0;
  uint32_t req_addr = 0;
  Vector req_wdata{};
  bool redirect = false;
  int target = 0;
  bool loop_push = false;
  int loop_end = 0;
  int loop_count = 0;
  bool fetch_start = false;
  int fetch_start_pc = 0;
  bool fetch_stop = false;
  bool halted = true;
  bool running = false;
  bool halt_event = false;
  int host_pc = 0;
  bool host_error = false;
  int host_cause = 0;
  int host_error_pc = 0;
  bool waiting = false;
  bool wff_wait = false;
  bool line_start = false;
  bool line_stop = false;
};

// scalar slot fields
inline int scalar_op(uint64_t s) { return (s >> 42) & 0x3f; }
inline int scalar_rd(uint64_t s) { return (s >> 37) & 0x1f; }
inline int scalar_ra(uint64_t s) { return (s >> 33) & 0xf; }
inline int scalar_rb(uint64_t s) { return (s >> 29) & 0xf; }
inline int scalar_amode(uint64_t s) { return (s >> 27) & 0x3; }
inline int scalar_target(uint64_t s) { return (s >> 16) & 0x7ff; }
inline uint32_t scalar_imm(uint64_t s) { return s & 0xffff; }
inline uint32_t sext16(uint32_t v) { return (v & 0x8000) ? (v | 0xffff0000u) : v; }

inline int vector_op(uint64_t v) { return (v >> 43) & 0x1f; }
inline int vector_vd(uint64_t v) { return (v >> 38) & 0x1f; }
inline uint32_t vector_fields(uint64_t v) { return v & 0x7fffff; }

inline int pixel_op(uint32_t p) { return (p >> 27) & 0x1f; }
inline int pixel_vd(uint32_t p) { return (p >> 22) & 0x1f; }

class Model {
 public:
  Model(int lanes, int win_rows) : lanes_(lanes), win_rows_(win_rows) {}

  // registers the testbench knows, for result checks at the end of a test
  std::array<uint32_t, 16> srf{};
  std::array<bool, 16> srf_known{};

  Outputs step(const Inputs& in);

  bool halted() const { return state_ == kHalted; }

  std::string problem;

 private:
  enum State { kHalted, kRunning, kDraining };

  struct PendingWrite {
    bool vector_file;  // vector register file, else scalar
    int port;          // 0 a, 1 b, 2 l, 3 v, 4 p
    int index;
    int distance;      // unstalled cycles until the write, 0 is this cycle
  };

  struct Access {
    bool active = false;
    int count = 0;
    bool load = false;
    bool vector = false;
    int index = 0;
    int pc = 0;
    bool request = false;
    bool response = false;
    Vector data{};
  };

  int lanes_;
  int win_rows_;
  State state_ = kHalted;
  int drain_from_ = 0;
  long cycle_ = 0;
  bool halted_out_ = true;
  bool halt_event_out_ = false;
  bool stop_out_ = false;
  bool recorded_ = false;
  bool error_out_ = false;
  int cause_out_ = 0;
  int error_pc_out_ = 0;
  int host_pc_ = 0;
  bool wfl_waiting_ = false;
  Access access_;
  Outputs pending_request_;
  std::vector<PendingWrite> vector_writes_;
};

}  // namespace scalar_model
