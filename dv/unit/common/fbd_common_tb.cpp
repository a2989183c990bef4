#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vfbd_common_tb.h"
#include "verilated.h"
#include "../../coverage/fbd_coverage.h"

namespace {

constexpr int kFifoDepth = 4;
constexpr uint32_t kFifoDataMask = 0xffff;
constexpr int kRamSpDepth = 2048;
constexpr int kRam1r1wDepth = 64;
constexpr int kWideWords = 4;
constexpr int kCyclesPerSeed = 20000;
constexpr int kMaxReported = 10;
const std::array<uint32_t, 3> kSeeds = {1, 2, 3};

using Word = std::array<uint32_t, kWideWords>;

class Check {
 public:
  explicit Check(std::string name) : name_(std::move(name)) {}

  template <typename... Args>
  void fail(const char* format, Args... args) {
    if (errors_ < kMaxReported) {
      std::printf("%s: error: ", name_.c_str());
      std::printf(format, args...);
      std::printf("\n");
    }
    errors_++;
  }

  bool passed() const { return errors_ == 0; }
  int errors() const { return errors_; }

 private:
  std::string name_;
  int errors_ = 0;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context)
      : context_(context), top_(std::make_unique<Vfbd_common_tb>(context)) {
    top_->clk = 0;
    top_->rst_n = 1;
    idle();
    top_->eval();
  }

  ~Bench() {
    top_->final();
    fbd::write_coverage(top_->contextp());
  }

  Vfbd_common_tb* top() { return top_.get(); }

  void idle() {
    top_->fifo_clear = 0;
    top_->fifo_push_valid = 0;
    top_->fifo_pop_ready = 0;
    top_->ram_sp_ce = 0;
    top_->ram_sp_we = 0;
    top_->ram_1r1w_write_enable = 0;
    top_->ram_1r1w_read_enable = 0;
  }

  void settle() { top_->eval(); }

  void rising_edge() {
    context_->timeInc(1);
    top_->clk = 1;
    top_->eval();
  }

  void falling_edge() {
    context_->timeInc(1);
    top_->clk = 0;
    top_->eval();
  }

  bool assertion_failed() const { return context_->gotError(); }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vfbd_common_tb> top_;
};

Word random_word(std::mt19937& generator) {
  Word word;
  for (auto& part : word) part = generator();
  return word;
}

void drive_wide(VlWide<kWideWords>& signal, const Word& word) {
  for (int i = 0; i < kWideWords; i++) signal[i] = word[i];
}

Word sample_wide(const VlWide<kWideWords>& signal) {
  Word word;
  for (int i = 0; i < kWideWords; i++) word[i] = signal[i];
  return word;
}

bool chance(std::mt19937& generator, int percent) {
  return static_cast<int>(generator() % 100) < percent;
}

// fifo against a deque, with clears and asynchronous resets in traffic
bool test_fifo(Bench& bench) {
  Check check("fifo");
  auto* top = bench.top();

  for (uint32_t seed : kSeeds) {
    std::mt19937 generator(seed);
    std::deque<uint32_t> model;
    // the flops start from random values until the first reset
    int reset_cycles = 2;
    top->rst_n = 0;
    int push_percent = 50;
    int pop_percent = 50;
    int full_cycles = 0;
    int empty_cycles = 0;

    for (int cycle = 0; cycle < kCyclesPerSeed; cycle++) {
      // traffic phases
      if (cycle % 500 == 0) {
        push_percent = 10 + generator() % 81;
        pop_percent = 10 + generator() % 81;
      }

      // reset in traffic
      if (reset_cycles == 0 && chance(generator, 1) && generator() % 20 == 0) {
        reset_cycles = 1 + generator() % 3;
        top->rst_n = 0;
        bench.settle();
        model.clear();
      }

      top->fifo_clear = chance(generator, 1) && generator() % 4 == 0;
      top->fifo_push_valid = chance(generator, push_percent);
      top->fifo_push_data = generator() & kFifoDataMask;
      top->fifo_pop_ready = chance(generator, pop_percent);
      if (top->fifo_clear) {
        top->fifo_push_valid = 0;
        top->fifo_pop_ready = 0;
      }
      bench.settle();

      // outputs against the model
      const size_t size = model.size();
      if (top->fifo_count != size) {
        check.fail("seed %u cycle %d: count %u, expected %zu", seed, cycle, top->fifo_count,
                   size);
      }
      if (top->fifo_free_count != kFifoDepth - size) {
        check.fail("seed %u cycle %d: free_count %u, expected %zu", seed, cycle,
                   top->fifo_free_count, kFifoDepth - size);
      }
      if (top->fifo_push_ready != (size < kFifoDepth)) {
        check.fail("seed %u cycle %d: push_ready %u with %zu entries", seed, cycle,
                   top->fifo_push_ready, size);
      }
      if (top->fifo_pop_valid != !model.empty()) {
        check.fail("seed %u cycle %d: pop_valid %u with %zu entries", seed, cycle,
                   top->fifo_pop_valid, size);
      }
      if (!model.empty() && top->fifo_pop_data != model.front()) {
        check.fail("seed %u cycle %d: pop_data %04x, expected %04x", seed, cycle,
                   top->fifo_pop_data, model.front());
      }
      full_cycles += size == kFifoDepth;
      empty_cycles += size == 0;

      // model update at the clock edge
      const bool push = top->fifo_push_valid && size < kFifoDepth;
      const bool pop = top->fifo_pop_ready && !model.empty();
      if (top->rst_n && !top->fifo_clear) {
        if (pop) model.pop_front();
        if (push) model.push_back(top->fifo_push_data);
      } else {
        model.clear();
      }

      bench.rising_edge();
      bench.falling_edge();

      if (reset_cycles > 0 && --reset_cycles == 0) top->rst_n = 1;

      if (bench.assertion_failed()) {
        check.fail("seed %u cycle %d: assertion failed", seed, cycle);
        break;
      }
    }

    if (full_cycles == 0 || empty_cycles == 0) {
      check.fail("seed %u: full for %d and empty for %d cycles, both must occur", seed,
                 full_cycles, empty_cycles);
    }
    top->rst_n = 1;
    bench.idle();
    if (bench.assertion_failed()) break;
  }

  std::printf("fifo: %s (%d errors)\n", check.passed() ? "PASS" : "FAIL", check.errors());
  return check.passed();
}

// one-port ram against an array, read data checked only where defined
bool test_ram_sp(Bench& bench) {
  Check check("ram_sp");
  auto* top = bench.top();

  for (uint32_t seed : kSeeds) {
    std::mt19937 generator(seed + 100);
    std::vector<Word> memory(kRamSpDepth);
    std::vector<bool> written(kRamSpDepth, false);
    int checked_reads = 0;
    int undefined_cycles = 0;
    int held_cycles = 0;
    Word last_read{};
    bool have_last_read = false;

    for (int cycle = 0; cycle < kCyclesPerSeed; cycle++) {
      const bool ce = chance(generator, 70);
      const bool we = chance(generator, 40);
      // mostly a small working set, so reads find written words
      const uint32_t address =
          chance(generator, 80) ? generator() % 32 : generator() % kRamSpDepth;
      const Word data = random_word(generator);

      top->ram_sp_ce = ce;
      top->ram_sp_we = we;
      top->ram_sp_addr = address;
      drive_wide(top->ram_sp_wdata, data);
      bench.settle();

      const bool read = ce && !we;
      const bool defined = read && written[address];
      const Word expected = memory[address];
      if (ce && we) {
        memory[address] = data;
        written[address] = true;
      }

      bench.rising_edge();
      const Word observed = sample_wide(top->ram_sp_rdata);
      if (defined) {
        checked_reads++;
        if (observed != expected) {
          check.fail("seed %u cycle %d: read of %u returned %08x.., expected %08x..", seed,
                     cycle, address, observed[kWideWords - 1], expected[kWideWords - 1]);
        }
      }
      if (!read && have_last_read) {
        undefined_cycles++;
        held_cycles += observed == last_read;
      }
      if (read) {
        last_read = observed;
        have_last_read = true;
      }
      bench.falling_edge();
    }

    if (checked_reads < kCyclesPerSeed / 10) {
      check.fail("seed %u: only %d reads checked", seed, checked_reads);
    }
    if (undefined_cycles > 0 && held_cycles == undefined_cycles) {
      check.fail("seed %u: read data was held through all %d cycles without a read", seed,
                 undefined_cycles);
    }
  }
  bench.idle();

  std::printf("ram_sp: %s (%d errors)\n", check.passed() ? "PASS" : "FAIL", check.errors());
  return check.passed();
}

// two-port ram, a read of the row being written returns the old row
bool test_ram_1r1w(Bench& bench) {
  Check check("ram_1r1w");
  auto* top = bench.top();

  for (uint32_t seed : kSeeds) {
    std::mt19937 generator(seed + 200);
    std::vector<Word> memory(kRam1r1wDepth);
    std::vector<bool> written(kRam1r1wDepth, false);
    int checked_reads = 0;
    int collisions = 0;
    int undefined_cycles = 0;
    int held_cycles = 0;
    Word last_read{};
    bool have_last_read = false;

    for (int cycle = 0; cycle < kCyclesPerSeed; cycle++) {
      const bool write = chance(generator, 50);
      const bool read = chance(generator, 60);
      const uint32_t write_address = generator() % kRam1r1wDepth;
      const uint32_t read_address =
          chance(generator, 20) ? write_address : generator() % kRam1r1wDepth;
      const Word data = random_word(generator);

      top->ram_1r1w_write_enable = write;
      top->ram_1r1w_write_address = write_address;
      drive_wide(top->ram_1r1w_write_data, data);
      top->ram_1r1w_read_enable = read;
      top->ram_1r1w_read_address = read_address;
      bench.settle();

      const bool defined = read && written[read_address];
      const Word expected = memory[read_address];
      if (defined && write && write_address == read_address) collisions++;
      if (write) {
        memory[write_address] = data;
        written[write_address] = true;
      }

      bench.rising_edge();
      const Word observed = sample_wide(top->ram_1r1w_read_data);
      if (defined) {
        checked_reads++;
        if (observed != expected) {
          check.fail("seed %u cycle %d: read of %u returned %08x.., expected %08x..", seed,
                     cycle, read_address, observed[kWideWords - 1], expected[kWideWords - 1]);
        }
      }
      if (!read && have_last_read) {
        undefined_cycles++;
        held_cycles += observed == last_read;
      }
      if (read) {
        last_read = observed;
        have_last_read = true;
      }
      bench.falling_edge();
    }

    if (checked_reads < kCyclesPerSeed / 10 || collisions == 0) {
      check.fail("seed %u: %d reads and %d collisions checked", seed, checked_reads,
                 collisions);
    }
    if (undefined_cycles > 0 && held_cycles == undefined_cycles) {
      check.fail("seed %u: read data was held through all %d cycles without a read", seed,
                 undefined_cycles);
    }
  }
  bench.idle();

  std::printf("ram_1r1w: %s (%d errors)\n", check.passed() ? "PASS" : "FAIL",
              check.errors());
  return check.passed();
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  int passed = 0;
  int failed = 0;
  {
    Bench bench(context.get());
    const std::array<std::function<bool(Bench&)>, 3> tests = {test_fifo, test_ram_sp,
                                                              test_ram_1r1w};
    for (const auto& test : tests) {
      if (test(bench)) {
        passed++;
      } else {
        failed++;
      }
    }
  }

  std::printf("common: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
