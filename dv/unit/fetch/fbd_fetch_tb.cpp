#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "Vfbd_fetch_tb.h"
#include "verilated.h"
#include "../../coverage/fbd_coverage.h"

namespace {

constexpr int kImemDepth = 2048;
constexpr int kBufferDepth = 64;
constexpr int kLoopLevels = 3;
constexpr int kIssueBudget = 30000;

constexpr unsigned kCauseLoopOverflow = 2;
constexpr unsigned kCauseLoopNest = 3;

// scalar opcodes
constexpr unsigned kOpNop = 0x00;
constexpr unsigned kOpBeq = 0x20;
constexpr unsigned kOpBgeu = 0x25;
constexpr unsigned kOpJ = 0x26;
constexpr unsigned kOpLoop = 0x28;
constexpr unsigned kOpLoopr = 0x29;
constexpr unsigned kOpHalt = 0x2a;
const unsigned kPlainOps[] = {0x00, 0x01, 0x02, 0x05, 0x10, 0x18, 0x1c, 0x2d, 0x30, 0x33};

// Branch outcome chosen by the testbench acting as the scalar slot. It is kept in vector-slot
// bits [47:45], which the fetch unit never looks at.
enum BranchMode { kAlways, kNever, kFirstOnly, kRandom, kNotFirst, kEveryThird, kModeCount };

struct Bundle {
  uint32_t word[4] = {0, 0, 0, 0};

  void set(int low, int width, uint32_t value) {
    for (int bit = 0; bit < width; bit++) {
      const int position = low + bit;
      const uint32_t mask = 1u << (position % 32);
      if ((value >> bit) & 1u) {
        word[position / 32] |= mask;
      } else {
        word[position / 32] &= ~mask;
      }
    }
  }

  uint32_t get(int low, int width) const {
    uint32_t value = 0;
    for (int bit = 0; bit < width; bit++) {
      const int position = low + bit;
      value |= ((word[position / 32] >> (position % 32)) & 1u) << bit;
    }
    return value;
  }

  bool operator==(const Bundle& other) const {
    for (int i = 0; i < 4; i++) {
      if (word[i] != other.word[i]) return false;
    }
    return true;
  }

  unsigned op() const { return get(122, 6); }
  int target() const { return static_cast<int>(get(96, 11)); }
  unsigned imm() const { return get(80, 16); }
  int mode() const { return static_cast<int>(get(77, 3)); }
  int tag() const { return static_cast<int>(get(0, 16)); }
};

bool is_branch(unsigned op) { return (op >= kOpBeq && op <= kOpBgeu) || op == kOpJ; }
bool is_loop(unsigned op) { return op == kOpLoop || op == kOpLoopr; }

// instruction as written by the program builders
struct Instr {
  unsigned op = kOpNop;
  int target = 0;
  unsigned imm = 0;
  int mode = kAlways;
};

Bundle encode(int address, const Instr& instr, std::mt19937& rng) {
  Bundle bundle;
  for (auto& word : bundle.word) word = rng();
  bundle.set(122, 6, instr.op);
  bundle.set(96, 11, static_cast<uint32_t>(instr.target));
  bundle.set(80, 16, instr.imm);
  bundle.set(77, 3, static_cast<uint32_t>(instr.mode));
  bundle.set(0, 16, static_cast<uint32_t>(address));
  return bundle;
}

// fetch-order model
struct LoopEntry {
  int start;
  int end;
  unsigned count;
};

struct Presented {
  int address;
  bool buffered;
  long capture;
};

struct Action {
  bool redirect = false;
  int target = 0;
  bool push = false;
  int end = 0;
  unsigned count = 0;
  bool halt = false;
};

class FetchModel {
 public:
  void start(int pc) {
    stack_.clear();
    in_flight_.clear();
    next_address_ = pc;
    have_capture_ = false;
    present();
    present();
  }

  const Presented& oldest() const { return in_flight_.front(); }
  bool empty() const { return in_flight_.empty(); }

  // One issue cycle: the oldest bundle issues, fetch presents one address, then the issued
  // bundle's branch or loop takes effect. Returns the loop fault cause, 0 when none.
  unsigned issue(const Action& action) {
    const Presented issued = in_flight_.front();
    in_flight_.pop_front();
    present();
    if (action.redirect) {
      while (!stack_.empty() &&
             !(stack_.back().start <= action.target && action.target <= stack_.back().end)) {
        stack_.pop_back();
      }
      next_address_ = action.target;
    }
    if (!action.push) return 0;
    const int start = issued.address + 3;
    if (static_cast<int>(stack_.size()) == kLoopLevels) return kCauseLoopOverflow;
    if (action.end < start) return kCauseLoopNest;
    if (!stack_.empty() && action.end >= stack_.back().end) return kCauseLoopNest;
    stack_.push_back({start, action.end, action.count});
    return 0;
  }

  long captures() const { return capture_id_; }

 private:
  void present() {
    const int address = next_address_;
    Presented presented{address, false, 0};
    if (!stack_.empty()) {
      const LoopEntry& inner = stack_.back();
      const bool short_body = inner.end - inner.start + 1 <= kBufferDepth;
      if (short_body && address >= inner.start && address <= inner.end) {
        if (!have_capture_ || capture_start_ != inner.start || capture_end_ != inner.end) {
          capture_id_++;
          have_capture_ = true;
          capture_start_ = inner.start;
          capture_end_ = inner.end;
        }
        presented.buffered = true;
        presented.capture = capture_id_;
      }
    }
    in_flight_.push_back(presented);

    if (!stack_.empty() && address == stack_.back().end) {
      if (stack_.back().count > 1) {
        stack_.back().count--;
        next_address_ = stack_.back().start;
      } else {
        stack_.pop_back();
        next_address_ = address + 1;
      }
    } else {
      next_address_ = address + 1;
    }
  }

  std::vector<LoopEntry> stack_;
  std::deque<Presented> in_flight_;
  int next_address_ = 0;
  bool have_capture_ = false;
  int capture_start_ = 0;
  int capture_end_ = 0;
  long capture_id_ = 0;
};

// program images
struct Segment {
  std::string name;
  int entry;
  int first;
  int last;
};

class Builder {
 public:
  explicit Builder(std::mt19937& rng) : rng_(rng), code_(kImemDepth) {
    for (auto& instr : code_) instr = plain_instr();
  }

  int cursor() const { return cursor_; }
  void seek(int address) { cursor_ = address; }
  int room() const { return kImemDepth - cursor_; }

  Instr plain_instr() {
    Instr instr;
    instr.op = kPlainOps[rng_() % (sizeof(kPlainOps) / sizeof(kPlainOps[0]))];
    return instr;
  }

  int plain(int count = 1) {
    const int first = cursor_;
    for (int i = 0; i < count; i++) put(plain_instr());
    return first;
  }

  int branch(int target, int mode) {
    Instr instr;
    instr.op = (mode == kAlways && (rng_() & 1u)) ? kOpJ : kOpBeq + rng_() % 6;
    instr.target = target;
    instr.mode = mode;
    return put(instr);
  }

  int loop(int end, unsigned count) {
    Instr instr;
    instr.op = (rng_() & 1u) ? kOpLoop : kOpLoopr;
    instr.target = end;
    instr.imm = count;
    return put(instr);
  }

  int halt() {
    Instr instr;
    instr.op = kOpHalt;
    return put(instr);
  }

  int put(const Instr& instr) {
    const int address = cursor_++;
    if (address < kImemDepth) code_[address] = instr;
    return address;
  }

  Instr& at(int address) { return code_[address]; }

  void begin(const std::string& name) {
    current_ = Segment{name, cursor_, cursor_, cursor_};
  }

  void begin_at(const std::string& name, int entry) {
    current_ = Segment{name, entry, cursor_, cursor_};
  }

  void end() {
    current_.last = cursor_ - 1;
    segments_.push_back(current_);
  }

  std::vector<Bundle> image() {
    std::vector<Bundle> bundles(kImemDepth);
    for (int address = 0; address < kImemDepth; address++) {
      bundles[address] = encode(address, code_[address], rng_);
    }
    return bundles;
  }

  const std::vector<Segment>& segments() const { return segments_; }

 private:
  std::mt19937& rng_;
  std::vector<Instr> code_;
  int cursor_ = 0;
  Segment current_;
  std::vector<Segment> segments_;
};

// directed segments
void directed_straight(Builder& b) {
  b.begin("straight");
  b.plain(12);
  b.halt();
  b.end();
}

void directed_branches(Builder& b) {
  b.begin("branch_forward");
  const int p = b.cursor();
  b.branch(p + 10, kAlways);
  b.plain(12);
  b.halt();
  b.end();

  b.begin("branch_not_taken");
  b.branch(b.cursor() + 6, kNever);
  b.plain(8);
  b.halt();
  b.end();

  b.begin("branch_in_delay_slot");
  const int q = b.cursor();
  b.branch(q + 8, kAlways);
  b.branch(q + 14, kAlways);
  b.plain(18);
  b.halt();
  b.end();

  b.begin("branch_back_first_only");
  const int r = b.cursor();
  b.plain(3);
  b.branch(r, kFirstOnly);
  b.plain(4);
  b.halt();
  b.end();
}

// loop at the cursor with a body of plain bundles
int simple_loop(Builder& b, int body, unsigned count) {
  const int p = b.cursor();
  b.loop(p + 2 + body, count);
  b.plain(2 + body);
  return p;
}

void directed_loop_counts(Builder& b) {
  const int bodies[] = {1, 2, 3, 5};
  const unsigned counts[] = {1, 2, 3, 5};
  for (int body : bodies) {
    b.begin("loop_body" + std::to_string(body));
    for (unsigned count : counts) {
      simple_loop(b, body, count);
      b.plain(1);
    }
    b.halt();
    b.end();
  }

  b.begin("loop_count_zero");
  simple_loop(b, 4, 0);
  b.plain(2);
  simple_loop(b, 1, 0);
  b.halt();
  b.end();

  b.begin("loop_back_to_back");
  simple_loop(b, 1, 3);
  simple_loop(b, 2, 2);
  simple_loop(b, 1, 1);
  b.halt();
  b.end();
}

// three levels: outer [o+3, oe], middle inside, inner innermost
void nested3(Builder& b, unsigned outer, unsigned middle, unsigned inner, int inner_body,
             bool inner_at_middle_end_minus_one) {
  const int o = b.cursor();
  b.loop(0, outer);
  b.plain(3);
  const int m = b.cursor();
  b.loop(0, middle);
  b.plain(2);
  const int i = b.cursor();
  b.loop(i + 2 + inner_body, inner);
  b.plain(2 + inner_body);
  const int middle_end = inner_at_middle_end_minus_one ? b.cursor() : b.cursor() + 2;
  b.plain(middle_end - b.cursor() + 1);
  b.at(m).target = middle_end;
  b.plain(2);
  b.at(o).target = b.cursor() - 1;
  b.plain(1);
}

void directed_nested(Builder& b) {
  b.begin("nested_3_2_4");
  nested3(b, 3, 2, 4, 1, false);
  b.halt();
  b.end();

  b.begin("nested_counts_one");
  nested3(b, 1, 1, 1, 2, true);
  b.halt();
  b.end();

  b.begin("nested_2_3_1");
  nested3(b, 2, 3, 1, 3, true);
  b.halt();
  b.end();

  b.begin("nested_inner_at_outer_end_minus_one");
  const int o = b.cursor();
  b.loop(0, 2);
  b.plain(2);
  const int i = b.cursor();
  b.loop(i + 3, 3);
  b.plain(3);
  b.plain(1);
  b.at(o).target = b.cursor() - 1;
  b.halt();
  b.end();
}

void directed_branch_in_body(Builder& b) {
  const int modes[] = {kAlways, kRandom, kEveryThird, kNotFirst};
  for (int mode : modes) {
    b.begin("branch_last_bundle_exit_mode" + std::to_string(mode));
    const int p = b.cursor();
    b.loop(p + 7, 4);
    b.plain(6);
    b.branch(p + 12, mode);
    b.plain(6);
    b.halt();
    b.end();

    b.begin("branch_before_last_exit_mode" + std::to_string(mode));
    const int q = b.cursor();
    b.loop(q + 7, 4);
    b.plain(5);
    b.branch(q + 12, mode);
    b.plain(7);
    b.halt();
    b.end();
  }

  b.begin("branch_last_bundle_inside");
  const int p = b.cursor();
  b.loop(p + 8, 3);
  b.plain(7);
  b.branch(p + 4, kEveryThird);
  b.plain(2);
  b.halt();
  b.end();

  b.begin("branch_single_bundle_body");
  const int s = b.cursor();
  b.loop(s + 3, 5);
  b.plain(2);
  b.branch(s + 9, kNotFirst);
  b.plain(7);
  b.halt();
  b.end();

  b.begin("branch_body_of_two");
  const int t = b.cursor();
  b.loop(t + 4, 6);
  b.plain(2);
  b.branch(t + 10, kEveryThird);
  b.plain(8);
  b.halt();
  b.end();

  b.begin("branch_out_of_inner_to_outer");
  const int o = b.cursor();
  b.loop(0, 3);
  b.plain(2);
  const int i = b.cursor();
  b.loop(i + 8, 4);
  b.plain(4);
  const int br = b.branch(0, kEveryThird);
  b.plain(4);
  const int after_inner = b.cursor();
  b.plain(3);
  b.at(o).target = b.cursor() - 1;
  b.at(br).target = after_inner + 1;
  b.plain(2);
  b.halt();
  b.end();

  b.begin("branch_out_of_all_loops");
  const int o2 = b.cursor();
  b.loop(0, 2);
  b.plain(2);
  const int i2 = b.cursor();
  b.loop(i2 + 6, 3);
  b.plain(3);
  const int br2 = b.branch(0, kNotFirst);
  b.plain(3);
  b.plain(2);
  b.at(o2).target = b.cursor() - 1;
  b.plain(3);
  b.at(br2).target = b.cursor();
  b.plain(2);
  b.halt();
  b.end();

  b.begin("branch_forward_inside_body");
  const int f = b.cursor();
  b.loop(f + 14, 3);
  b.plain(3);
  b.branch(f + 10, kAlways);
  b.plain(11);
  b.plain(2);
  b.halt();
  b.end();

  b.begin("branch_into_inactive_body");
  const int g = b.cursor();
  b.branch(g + 8, kAlways);
  b.plain(2);
  b.loop(g + 12, 3);
  b.plain(11);
  b.halt();
  b.end();

  b.begin("loop_in_branch_delay_slot");
  const int h = b.cursor();
  b.branch(h + 10, kAlways);
  b.loop(h + 6, 2);
  b.plain(12);
  b.halt();
  b.end();

  b.begin("branch_in_loop_delay_slot");
  const int k = b.cursor();
  b.loop(k + 5, 3);
  b.branch(k + 9, kAlways);
  b.plain(10);
  b.halt();
  b.end();

  b.begin("branch_back_to_loop_instruction");
  const int l = b.cursor();
  b.loop(l + 5, 2);
  b.plain(5);
  b.branch(l, kFirstOnly);
  b.plain(3);
  b.halt();
  b.end();
}

void directed_r6(Builder& b) {
  b.begin("r6_first_iteration_skip");
  const int p = b.cursor();
  b.loop(p + 14, 4);
  b.plain(3);
  b.branch(p + 10, kFirstOnly);
  b.plain(11);
  b.plain(1);
  b.halt();
  b.end();

  b.begin("r6_skip_to_body_end");
  const int q = b.cursor();
  b.loop(q + 12, 3);
  b.plain(2);
  b.branch(q + 12, kFirstOnly);
  b.plain(10);
  b.halt();
  b.end();

  b.begin("r6_inner_loop");
  const int o = b.cursor();
  b.loop(0, 3);
  b.plain(2);
  const int i = b.cursor();
  b.loop(i + 11, 3);
  b.plain(2);
  b.branch(i + 8, kFirstOnly);
  b.plain(9);
  b.plain(2);
  b.at(o).target = b.cursor() - 1;
  b.halt();
  b.end();

  b.begin("r6_skip_on_later_iterations");
  const int r = b.cursor();
  b.loop(r + 12, 4);
  b.plain(3);
  b.branch(r + 9, kNotFirst);
  b.plain(9);
  b.halt();
  b.end();
}

void directed_long(Builder& b) {
  const int bodies[] = {63, 64, 65, 100};
  for (int body : bodies) {
    b.begin("long_body" + std::to_string(body));
    simple_loop(b, body, 3);
    b.halt();
    b.end();
  }

  b.begin("long_outer_short_inner");
  const int o = b.cursor();
  b.loop(0, 3);
  b.plain(20);
  simple_loop(b, 8, 3);
  b.plain(50);
  b.at(o).target = b.cursor() - 1;
  b.halt();
  b.end();

  b.begin("short_outer_short_inner");
  const int s = b.cursor();
  b.loop(0, 3);
  b.plain(4);
  simple_loop(b, 3, 3);
  b.plain(4);
  b.at(s).target = b.cursor() - 1;
  b.halt();
  b.end();

  b.begin("long_body_branch_first_only");
  const int l = b.cursor();
  b.loop(l + 2 + 80, 3);
  b.plain(10);
  b.branch(l + 50, kFirstOnly);
  b.plain(72);
  b.halt();
  b.end();
}

void directed_faults(Builder& b) {
  b.begin("loop_overflow");
  const int a = b.cursor();
  b.loop(a + 30, 2);
  b.plain(2);
  b.loop(a + 28, 2);
  b.plain(2);
  b.loop(a + 26, 2);
  b.plain(2);
  b.loop(a + 24, 2);
  b.plain(28);
  b.halt();
  b.end();

  b.begin("loop_nest_empty_body");
  const int e = b.cursor();
  b.loop(e + 2, 3);
  b.plain(4);
  b.halt();
  b.end();

  b.begin("loop_nest_same_end");
  const int n = b.cursor();
  b.loop(n + 12, 2);
  b.plain(2);
  b.loop(n + 12, 2);
  b.plain(12);
  b.halt();
  b.end();

  b.begin("loop_nest_past_end");
  const int m = b.cursor();
  b.loop(m + 10, 2);
  b.plain(2);
  b.loop(m + 14, 2);
  b.plain(14);
  b.halt();
  b.end();

  b.begin("loop_at_outer_end_popping");
  const int o = b.cursor();
  b.loop(o + 5, 1);
  b.plain(2);
  b.loop(o + 9, 2);
  b.plain(8);
  b.halt();
  b.end();

  b.begin("loop_at_outer_end_looping");
  const int q = b.cursor();
  b.loop(q + 5, 2);
  b.plain(2);
  b.loop(q + 9, 2);
  b.plain(8);
  b.halt();
  b.end();
}

// end of the image: body ending at the last bundle, then sequential fetch runs off the end
void directed_past_end(Builder& b, int variant) {
  if (variant == 0) {
    b.seek(kImemDepth - 12);
    b.begin("past_end_sequential");
    b.plain(12);
  } else if (variant == 1) {
    b.seek(kImemDepth - 10);
    b.begin("past_end_after_loop");
    b.loop(kImemDepth - 1, 3);
    b.plain(9);
  } else {
    b.seek(kImemDepth - 8);
    b.begin("past_end_branch_delay_slot");
    b.plain(6);
    b.branch(kImemDepth - 8, kFirstOnly);
    b.plain(1);
  }
  b.end();
}

// random structured segments
class RandomProgram {
 public:
  RandomProgram(Builder& b, std::mt19937& rng) : b_(b), rng_(rng) {}

  void segment(int budget, const std::string& name) {
    b_.begin(name);
    exits_.clear();
    exits_.push_back({});
    block(0, budget);
    const int end = b_.cursor();
    for (int address : exits_.back()) b_.at(address).target = end;
    b_.plain(1 + rng_() % 3);
    b_.halt();
    b_.end();
  }

 private:
  int pick(int low, int high) { return low + static_cast<int>(rng_() % (high - low + 1)); }

  // bundles inside the current body that branch forward to a point still inside it
  void block(int level, int budget) {
    const int first = b_.cursor();
    std::vector<std::pair<int, int>> forward;
    while (b_.cursor() - first < budget) {
      const int left = budget - (b_.cursor() - first);
      const int choice = pick(0, 99);
      if (choice < 45 || left < 2) {
        b_.plain(1);
      } else if (choice < 54) {
        forward.push_back({b_.branch(0, pick(0, kModeCount - 1)), pick(1, 10)});
      } else if (choice < 58 && b_.cursor() > first) {
        b_.branch(pick(first, b_.cursor() - 1), kFirstOnly);
      } else if (choice < 62) {
        const int out_level = pick(0, level);
        exits_[out_level].push_back(b_.branch(0, pick(0, kModeCount - 1)));
      } else if (choice < 90 && left >= 5) {
        nested_loop(level, left);
      } else if (choice < 92 && pick(0, 15) == 0) {
        const int p = b_.cursor();
        b_.loop(p + pick(0, 2), pick(1, 3));
        b_.plain(2);
      } else {
        b_.plain(1);
      }
    }
    const int last = b_.cursor() - 1;
    for (const auto& [address, distance] : forward) {
      b_.at(address).target = std::min(address + distance, last);
    }
  }

  void nested_loop(int level, int left) {
    int body;
    const int size = pick(0, 99);
    if (size < 45) {
      body = pick(1, 4);
    } else if (size < 80) {
      body = pick(5, 40);
    } else if (size < 90) {
      body = pick(60, 68);
    } else {
      body = pick(65, 110);
    }
    body = std::max(1, std::min(body, left - 4));
    unsigned count;
    const int count_choice = pick(0, 99);
    if (count_choice < 6) {
      count = 0;
    } else if (count_choice < 30) {
      count = 1;
    } else {
      count = static_cast<unsigned>(pick(2, level >= 2 ? 3 : 5));
    }
    const int p = b_.loop(0, count);
    b_.plain(2);
    exits_.push_back({});
    block(level + 1, body);
    const int end = b_.cursor() - 1;
    b_.at(p).target = end;
    for (int address : exits_.back()) b_.at(address).target = end + 1;
    exits_.pop_back();
  }

  Builder& b_;
  std::mt19937& rng_;
  std::vector<std::vector<int>> exits_;
};

// design under test and the scalar slot around it
class Bench {
 public:
  Bench(VerilatedContext* context, uint32_t seed) : context_(context), rng_(seed) {
    dut_ = std::make_unique<Vfbd_fetch_tb>(context_);
    idle_inputs();
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->eval();
    tick();
    tick();
    dut_->rst_n = 1;
    dut_->eval();
  }

  ~Bench() {
    dut_->final();
    fbd::write_coverage(dut_->contextp());
  }

  void load(const std::vector<Bundle>& image) {
    image_ = image;
    for (int address = 0; address < kImemDepth; address++) host_write(address, image_[address]);
    for (int i = 0; i < 32; i++) host_read_check(static_cast<int>(rng_() % kImemDepth));
  }

  void patch(int address, const Bundle& bundle) {
    image_[address] = bundle;
    host_write(address, bundle);
  }

  const Bundle& bundle_at(int address) const { return image_[address]; }

  // one run from entry to halt, fault, range fault or the issue budget
  bool run(const std::string& name, int entry, int stall_percent, bool reset_mid_run) {
    errors_ = 0;
    name_ = name;
    const int assertion_errors = context_->errorCount();
    exec_count_.clear();
    reads_.clear();
    model_.start(entry);
    dut_fetches_.clear();

    start(entry);
    int issued = 0;
    int cycles = 0;
    const int reset_cycle = reset_mid_run ? 5 + static_cast<int>(rng_() % 60) : -1;
    bool have_action = false;
    Action action;
    bool stop_next = false;
    bool done = false;

    while (!done) {
      idle_inputs();
      if (cycles == reset_cycle) {
        reset_pulse();
        stats_.resets++;
        break;
      }

      if (stop_next) {
        dut_->scalar_fetch_stop = 1;
        dut_->scalar_fetch_stall = rng_() & 1u;
        settle();
        tick();
        break;
      }

      const bool stall = burst_stall(stall_percent);
      dut_->scalar_fetch_stall = stall;
      const bool valid = dut_->fetch_scalar_valid_e;
      Bundle bundle;
      int pc = 0;
      if (valid) {
        bundle = read_bundle();
        pc = dut_->fetch_scalar_pc_e + (dut_->fetch_scalar_range_fault_e ? kImemDepth : 0);
        if (!have_action) {
          action = decide(bundle, pc, dut_->fetch_scalar_range_fault_e);
          have_action = true;
        }
        if (stall) {
          // a branch that is not issuing may already be flagged; fetch must ignore it
          dut_->scalar_fetch_redirect_e = action.redirect && (rng_() & 1u);
        } else {
          dut_->scalar_fetch_redirect_e = action.redirect;
          dut_->scalar_fetch_loop_push_e = action.push;
        }
        dut_->scalar_fetch_target_e = action.target & (kImemDepth - 1);
        dut_->scalar_fetch_loop_end_e = action.end & (kImemDepth - 1);
        dut_->scalar_fetch_loop_count_e = action.count;
      }
      if (issued >= kIssueBudget) {
        dut_->scalar_fetch_stop = 1;
        dut_->scalar_fetch_redirect_e = 0;
        dut_->scalar_fetch_loop_push_e = 0;
        settle();
        tick();
        stats_.budget_stops++;
        break;
      }
      settle();

      if (valid && !stall) {
        const bool range_fault = dut_->fetch_scalar_range_fault_e;
        const unsigned dut_fault = dut_->fetch_scalar_loop_fault_e ? dut_->fetch_scalar_loop_cause_e : 0;
        check_issue(pc, bundle, range_fault);
        if (!trace_.empty() && name_.rfind(trace_, 0) == 0) {
          std::printf("issue %d op %02x target %d imm %u redirect %d push %d\n", pc, bundle.op(),
                      bundle.target(), bundle.imm(), action.redirect, action.push);
        }
        const unsigned model_fault = model_.issue(action);
        if (dut_fault != model_fault) {
          fail("pc %d loop fault %u, expected %u", pc, dut_fault, model_fault);
        }
        if (model_fault == kCauseLoopOverflow) stats_.overflow_faults++;
        if (model_fault == kCauseLoopNest) stats_.nest_faults++;
        if (action.push && !model_fault) stats_.pushes++;
        if (action.redirect) stats_.redirects++;
        issued++;
        have_action = false;
        if (action.halt || model_fault || range_fault) {
          if (range_fault) stats_.range_faults++;
          if (rng_() % 4 == 0) {
            dut_->scalar_fetch_stop = 1;
            settle();
            tick();
            break;
          }
          stop_next = true;
        }
      }

      record_presentation(stall);
      tick();
      cycles++;
      if (errors_ > 8) break;
    }

    running_ = false;
    dut_fetches_.clear();
    idle_inputs();
    settle();
    const int host_accesses = static_cast<int>(rng_() % 4);
    for (int i = 0; i < host_accesses; i++) host_read_check(static_cast<int>(rng_() % kImemDepth));
    const int idle = static_cast<int>(rng_() % 3);
    for (int i = 0; i < idle; i++) tick();

    if (context_->errorCount() != assertion_errors) {
      fail("%d assertion failures", context_->errorCount() - assertion_errors);
    }
    stats_.issued += issued;
    stats_.cycles += cycles;
    return errors_ == 0;
  }

  struct Stats {
    long issued = 0;
    long cycles = 0;
    long buffer_served = 0;
    long imem_served = 0;
    long stall_cycles = 0;
    long pushes = 0;
    long redirects = 0;
    long overflow_faults = 0;
    long nest_faults = 0;
    long range_faults = 0;
    long budget_stops = 0;
    long resets = 0;
    long loop_backs = 0;
  };

  const Stats& stats() const { return stats_; }

  // issued bundles of the runs whose name starts with the prefix are printed
  void trace(const std::string& prefix) { trace_ = prefix; }

 private:
  template <typename... Args>
  void fail(const char* format, Args... args) {
    errors_++;
    if (errors_ <= 3) {
      std::printf("  %s: ", name_.c_str());
      std::printf(format, args...);
      std::printf("\n");
    }
  }

  void idle_inputs() {
    dut_->scalar_fetch_start = 0;
    dut_->scalar_fetch_start_pc = 0;
    dut_->scalar_fetch_stop = 0;
    dut_->scalar_fetch_stall = 0;
    dut_->scalar_fetch_redirect_e = 0;
    dut_->scalar_fetch_target_e = rng_() & (kImemDepth - 1);
    dut_->scalar_fetch_loop_push_e = 0;
    dut_->scalar_fetch_loop_end_e = rng_() & (kImemDepth - 1);
    dut_->scalar_fetch_loop_count_e = rng_() & 0xffff;
    dut_->host_fetch_imem_valid = 0;
    dut_->host_fetch_imem_write = 0;
    dut_->host_fetch_imem_address = 0;
  }

  void settle() { dut_->eval(); }

  void tick() {
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    dut_->clk = 0;
    dut_->eval();
    context_->timeInc(1);
  }

  void reset_pulse() {
    dut_->rst_n = 0;
    dut_->eval();
    tick();
    dut_->rst_n = 1;
    dut_->eval();
    // an access in the first cycle after reset
    host_read_check(static_cast<int>(rng_() % kImemDepth));
  }

  void start(int entry) {
    idle_inputs();
    dut_->scalar_fetch_start = 1;
    dut_->scalar_fetch_start_pc = entry;
    dut_->scalar_fetch_stall = rng_() % 4 == 0;
    settle();
    tick();
    running_ = true;
  }

  bool burst_stall(int percent) {
    if (stall_left_ > 0) {
      stall_left_--;
      stats_.stall_cycles++;
      return true;
    }
    if (percent == 0) return false;
    if (static_cast<int>(rng_() % 100) < percent) {
      if (rng_() % 8 == 0) stall_left_ = static_cast<int>(rng_() % 12);
      stats_.stall_cycles++;
      return true;
    }
    return false;
  }

  Bundle read_bundle() const {
    Bundle bundle;
    for (int i = 0; i < 4; i++) bundle.word[i] = dut_->fetch_scalar_bundle_e[i];
    return bundle;
  }

  // the scalar slot's view of the bundle in E, fixed once per bundle
  Action decide(const Bundle& bundle, int pc, bool range_fault) {
    Action action;
    if (range_fault) return action;
    const unsigned op = bundle.op();
    const int executions = exec_count_[pc];
    if (is_branch(op)) {
      bool taken = false;
      switch (bundle.mode()) {
        case kAlways:
          taken = true;
          break;
        case kNever:
          taken = false;
          break;
        case kFirstOnly:
          taken = executions == 0;
          break;
        case kRandom:
          taken = rng_() & 1u;
          break;
        case kNotFirst:
          taken = executions != 0;
          break;
        case kEveryThird:
          taken = executions % 3 == 2;
          break;
        default:
          taken = rng_() & 1u;
          break;
      }
      action.redirect = taken;
      action.target = bundle.target();
    } else if (is_loop(op)) {
      action.count = bundle.imm();
      action.end = bundle.target();
      if (action.count == 0) {
        action.redirect = true;
        action.target = bundle.target() + 1;
      } else {
        action.push = true;
      }
    } else if (op == kOpHalt) {
      action.halt = true;
    }
    return action;
  }

  void check_issue(int pc, const Bundle& bundle, bool range_fault) {
    exec_count_[pc]++;
    const Presented expected = model_.oldest();
    if (pc != expected.address) {
      fail("issued pc %d, expected %d", pc, expected.address);
    }
    if (range_fault != (expected.address >= kImemDepth)) {
      fail("pc %d range fault %d", pc, range_fault);
    }
    if (pc < kImemDepth) {
      if (!(bundle == image_[pc])) fail("pc %d bundle differs from memory (tag %d)", pc, bundle.tag());
    } else {
      if (!(bundle == Bundle())) fail("pc %d range-fault bundle not empty", pc);
    }

    if (dut_fetches_.empty()) {
      fail("pc %d issued with no recorded presentation", pc);
      return;
    }
    const auto [imem_read, read_address] = dut_fetches_.front();
    dut_fetches_.pop_front();
    if (imem_read && read_address != expected.address) {
      fail("pc %d fetched from memory address %d", expected.address, read_address);
    }
    if (expected.address >= kImemDepth) {
      if (imem_read) fail("pc %d past the end read memory", expected.address);
    } else if (!expected.buffered) {
      if (!imem_read) fail("pc %d outside a buffered body not read from memory", expected.address);
      stats_.imem_served++;
    } else if (imem_read) {
      stats_.imem_served++;
      if (++reads_[{expected.capture, expected.address}] > 1) {
        fail("pc %d read from memory twice in capture %ld", expected.address, expected.capture);
      }
    } else {
      stats_.buffer_served++;
    }
  }

  void record_presentation(bool stall) {
    if (!running_ || stall || dut_->scalar_fetch_stop || dut_->scalar_fetch_start) return;
    const bool read = dut_->probe_imem_ce && !dut_->probe_imem_we;
    dut_fetches_.push_back({read, static_cast<int>(dut_->probe_imem_address)});
  }

  void host_write(int address, const Bundle& bundle) {
    idle_inputs();
    dut_->host_fetch_imem_valid = 1;
    dut_->host_fetch_imem_write = 1;
    dut_->host_fetch_imem_address = address;
    for (int i = 0; i < 4; i++) dut_->host_fetch_imem_wdata[i] = bundle.word[i];
    settle();
    tick();
    idle_inputs();
    settle();
  }

  void host_read_check(int address) {
    idle_inputs();
    dut_->host_fetch_imem_valid = 1;
    dut_->host_fetch_imem_address = address;
    settle();
    tick();
    idle_inputs();
    settle();
    if (!dut_->fetch_host_imem_rvalid) {
      fail("host read of %d without rvalid", address);
      return;
    }
    Bundle bundle;
    for (int i = 0; i < 4; i++) bundle.word[i] = dut_->fetch_host_imem_rdata[i];
    if (!(bundle == image_[address])) fail("host read of %d returned other data", address);
  }

  VerilatedContext* context_;
  std::unique_ptr<Vfbd_fetch_tb> dut_;
  std::mt19937 rng_;
  std::vector<Bundle> image_;
  FetchModel model_;
  std::deque<std::pair<bool, int>> dut_fetches_;
  std::map<int, int> exec_count_;
  std::map<std::pair<long, int>, int> reads_;
  std::string name_;
  std::string trace_;
  bool running_ = false;
  int errors_ = 0;
  int stall_left_ = 0;
  Stats stats_;
};

struct Tally {
  int passed = 0;
  int failed = 0;
  std::vector<std::string> failures;

  void add(const std::string& name, bool ok) {
    if (ok) {
      passed++;
    } else {
      failed++;
      failures.push_back(name);
    }
  }
};

void run_segments(Bench& bench, const std::vector<Segment>& segments, const std::vector<int>& stalls,
                  Tally& tally) {
  for (const auto& segment : segments) {
    for (int stall : stalls) {
      const std::string name = segment.name + "/stall" + std::to_string(stall);
      tally.add(name, bench.run(name, segment.entry, stall, false));
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->errorLimit(1000000);

  uint32_t seed = 1;
  int random_images = 400;
  std::string trace;
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = static_cast<uint32_t>(std::stoul(arg.substr(6)));
    if (arg.rfind("+images=", 0) == 0) random_images = std::stoi(arg.substr(8));
    if (arg.rfind("+trace=", 0) == 0) trace = arg.substr(7);
  }

  std::mt19937 rng(seed);
  Bench bench(context.get(), seed * 7919u + 1);
  bench.trace(trace);
  Tally tally;
  const std::vector<int> directed_stalls = {0, 25, 60};

  // directed image
  {
    Builder builder(rng);
    directed_straight(builder);
    directed_branches(builder);
    directed_loop_counts(builder);
    directed_nested(builder);
    directed_branch_in_body(builder);
    directed_r6(builder);
    directed_long(builder);
    directed_faults(builder);
    directed_past_end(builder, 0);
    bench.load(builder.image());
    run_segments(bench, builder.segments(), directed_stalls, tally);

    // a body bundle rewritten between runs must not come back from the loop buffer
    for (const auto& segment : builder.segments()) {
      if (segment.name != "short_outer_short_inner" && segment.name != "r6_first_iteration_skip") {
        continue;
      }
      for (int address = segment.first + 3; address < segment.last; address++) {
        const unsigned op = bench.bundle_at(address).op();
        if (is_branch(op) || is_loop(op) || op == kOpHalt) continue;
        Instr plain;
        plain.op = 0x01;
        bench.patch(address, encode(address, plain, rng));
      }
      const std::string name = segment.name + "/patched";
      tally.add(name, bench.run(name, segment.entry, 20, false));
    }
  }

  // the other two ends of the image
  for (int variant = 1; variant <= 2; variant++) {
    Builder builder(rng);
    directed_straight(builder);
    directed_past_end(builder, variant);
    bench.load(builder.image());
    run_segments(bench, builder.segments(), directed_stalls, tally);
  }

  // random images
  for (int image = 0; image < random_images; image++) {
    Builder builder(rng);
    RandomProgram program(builder, rng);
    int index = 0;
    while (builder.room() > 260) {
      const int budget = 20 + static_cast<int>(rng() % 200);
      program.segment(budget, "random" + std::to_string(image) + "_" + std::to_string(index++));
    }
    if (rng() & 1u) {
      builder.seek(kImemDepth - 20);
      builder.begin("random" + std::to_string(image) + "_past_end");
      builder.plain(4);
      builder.loop(kImemDepth - 1, 1 + rng() % 3);
      builder.plain(15);
      builder.end();
    }
    bench.load(builder.image());
    for (const auto& segment : builder.segments()) {
      const int stall = static_cast<int>(rng() % 4) * 20;
      const bool reset = rng() % 20 == 0;
      const std::string name = segment.name + "/stall" + std::to_string(stall) + (reset ? "/reset" : "");
      tally.add(name, bench.run(name, segment.entry, stall, reset));
    }
  }

  const auto& stats = bench.stats();
  std::printf(
      "fetch: %ld cycles, %ld issued, %ld stalled, %ld from the loop buffer, %ld from memory, "
      "%ld pushes, %ld redirects, %ld overflow, %ld nest, %ld range faults, %ld budget stops, "
      "%ld resets\n",
      stats.cycles, stats.issued, stats.stall_cycles, stats.buffer_served, stats.imem_served,
      stats.pushes, stats.redirects, stats.overflow_faults, stats.nest_faults, stats.range_faults,
      stats.budget_stops, stats.resets);
  for (const auto& name : tally.failures) std::printf("fetch: failed %s\n", name.c_str());
  std::printf("fetch: %d passed, %d failed\n", tally.passed, tally.failed);
  return tally.failed == 0 ? 0 : 1;
}
