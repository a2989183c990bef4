#include <algorithm>
#include <cstdio>
#include <map>

#include "Vfbd_top.h"
#include "fbd_model.h"
#include "top_tests.h"

namespace fbd {
namespace top {

namespace {

constexpr uint32_t GAMMA_CTRL = 0x0c0;
constexpr uint32_t GAMMA_STATUS = 0x0c4;
constexpr uint32_t GAMMA_ZERO = 0x0c8;

using tb::HostOpPtr;
using Writes = std::vector<std::pair<uint32_t, uint32_t>>;

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

void expect_value(Bench &bench, const std::string &what, uint32_t expected, uint32_t seen) {
  if (expected != seen) bench.fail(what + ": expected " + hex(expected) + ", seen " + hex(seen));
}

Model data_model(Bench &bench) {
  Config config;
  config.lanes = bench.config().lanes;
  config.win_rows = bench.config().win_rows;
  config.max_line = bench.config().max_line;
  config.has_data_memory = true;
  return Model(config);
}

// cycles from the last handshake of a host op to the first cycle of its response
uint64_t response_latency(const HostOpPtr &op) { return op->response_cycle - (op->accept_cycle - 1); }

void settle_host(Bench &bench, const char *what) {
  bench.tick_until([&] { return bench.host.idle(); }, 100000, what);
}

// Drops every host op in flight, as the slave does. The stream source forgets its beat for the same reason.
void enter_reset(Bench &bench, int cycles) {
  bench.set_rst_n(false);
  bench.host.reset_state();
  bench.source.clear();
  bench.tick(static_cast<uint64_t>(cycles));
  if (bench.top().irq) bench.fail("irq high while rst_n is asserted");
}

void write_dmem(Bench &bench, uint32_t address, const std::vector<uint8_t> &bytes) {
  for (size_t index = 0; index < bytes.size(); index += 4) {
    uint32_t word = 0;
    for (size_t k = 0; k < 4; ++k) word |= static_cast<uint32_t>(bytes[index + k]) << (8 * k);
    bench.host.post_write(HOST_DMEM_BASE + address + static_cast<uint32_t>(index), word);
  }
  settle_host(bench, "data-memory writes");
}

std::vector<uint8_t> read_window(Bench &bench, uint32_t host_address, size_t count) {
  std::vector<HostOpPtr> reads;
  for (size_t index = 0; index < count; index += 4)
    reads.push_back(bench.host.post_read(host_address + static_cast<uint32_t>(index)));
  settle_host(bench, "host window reads");
  std::vector<uint8_t> bytes;
  for (const HostOpPtr &read : reads)
    for (int k = 0; k < 4; ++k) bytes.push_back(static_cast<uint8_t>(read->read_data >> (8 * k)));
  return bytes;
}

std::vector<uint8_t> random_bytes(Bench &bench, size_t count) {
  std::vector<uint8_t> bytes(count);
  for (uint8_t &byte : bytes) byte = static_cast<uint8_t>(bench.random(256));
  return bytes;
}

bool same_bytes(Bench &bench, const std::string &what, uint32_t address, const std::vector<uint8_t> &expected,
                const std::vector<uint8_t> &seen) {
  for (size_t index = 0; index < expected.size(); ++index) {
    if (index >= seen.size() || expected[index] != seen[index]) {
      bench.fail(what + ": byte " + hex(address + static_cast<uint32_t>(index)) + " expected " + hex(expected[index]) +
                 ", seen " + (index < seen.size() ? hex(seen[index]) : std::string("nothing")));
      return false;
    }
  }
  return true;
}

// one MAX_LINE line through pop, subtract and push under the reset values of the stream registers
void add_line_program(Program &program, int words) {
  program.add(s_wff());
  program.add(s_li(1, words - 1), v_bcasti(3, 0x0011));
  program.nops(2);
  program.add(s_wfl());
  uint32_t loop_at = program.add();
  program.nops(2);
  program.add(s_pop(1));
  program.add(0, v_sub(2, 1, 3));
  program.add();
  uint32_t loop_end = program.add(s_push(2));
  program.add(s_pop(1));
  program.add(0, v_sub(2, 1, 3));
  program.add();
  program.add(s_push(2, true));
  program.add(s_halt());
  program.set_scalar(loop_at, s_loopr(1, loop_end));
}

// data-memory words of the core and of the host, side by side in the same banks
const uint32_t plain_base = 0x1000;
const uint32_t vector_base = 0x2000;
const uint32_t sync_base = SYNC_BASE + 0x100;
const uint32_t core_store = plain_base;
const uint32_t core_sync_store = sync_base;
const uint32_t core_add = sync_base + 8;
const uint32_t core_test = sync_base + 16;
const uint32_t stream_pc = 64;

// endless loop of every load-store kind, with a counter in r6 as the stored value
void add_traffic_program(Program &program, uint32_t counter) {
  load_constant(program, 1, plain_base);
  load_constant(program, 2, vector_base);
  load_constant(program, 3, sync_base);
  program.add(s_li(6, static_cast<int32_t>(counter)));
  program.add(s_li(7, 1));
  uint32_t loop_top = program.add(0, v_bcast(1, 6));
  program.add();
  program.add(s_sw(6, 1, 0));
  program.add(s_lw(8, 1, 0));
  program.add(s_vst(1, 2, 0));
  program.add(s_vld(2, 2, 0));
  program.add(s_sws(6, 3, 0));
  program.add(s_lws(9, 3, 0));
  program.add(s_faa(10, 3, 7, 8));
  program.add(s_tas(11, 3, 16));
  program.add(s_addi(6, 6, 1));
  program.add(s_j(loop_top));
  program.nops(2);
}

enum class HostKind { Read, Write, TestAndSet, FetchAndAdd, Status };

struct HostAccess {
  HostOpPtr op;
  HostKind kind = HostKind::Read;
  uint32_t word = 0;
  uint32_t expected = 0;
  uint32_t before = 0;
  uint32_t after = 0;
};

class HostWords {
 public:
  HostWords(Bench &bench, Model &model) : bench_(bench), model_(model) {
    for (uint32_t k = 0; k < 8; ++k) plain_.push_back(plain_base + 4 + 8 * k);
    for (uint32_t k = 0; k < 4; ++k) sync_.push_back(sync_base + 4 + 8 * k);
  }

  const std::vector<uint32_t> &plain() const { return plain_; }
  const std::vector<uint32_t> &sync() const { return sync_; }

  uint32_t value(uint32_t word) { return model_.host_read(HOST_DMEM_BASE + word); }

  void initialise() {
    for (const auto *words : {&plain_, &sync_}) {
      for (uint32_t word : *words) {
        uint32_t data = static_cast<uint32_t>(bench_.rng()());
        model_.host_write(HOST_DMEM_BASE + word, data);
        bench_.host.post_write(HOST_DMEM_BASE + word, data);
      }
    }
  }

  // the model takes every access when it is posted, and a lost one is undone by resolve()
  HostAccess post() {
    HostAccess access;
    uint32_t pick = bench_.random(10);
    bool sync_word = pick >= 4 || bench_.chance(30);
    const std::vector<uint32_t> &words = sync_word ? sync_ : plain_;
    access.word = words[bench_.random(static_cast<uint32_t>(words.size()))];
    access.before = value(access.word);
    uint32_t window = access.word - SYNC_BASE;
    if (pick == 0) {
      access.kind = HostKind::Status;
      access.op = bench_.host.post_read(CSR_STATUS);
    } else if (pick <= 3) {
      access.kind = HostKind::Read;
      access.expected = access.before;
      access.op = bench_.host.post_read(HOST_DMEM_BASE + access.word);
    } else if (pick <= 5) {
      access.kind = HostKind::Write;
      uint32_t data = static_cast<uint32_t>(bench_.rng()());
      model_.host_write(HOST_DMEM_BASE + access.word, data);
      access.op = bench_.host.post_write(HOST_DMEM_BASE + access.word, data);
    } else if (pick <= 7) {
      access.kind = HostKind::TestAndSet;
      access.expected = model_.host_read(HOST_TAS_BASE + window);
      access.op = bench_.host.post_read(HOST_TAS_BASE + window);
    } else {
      access.kind = HostKind::FetchAndAdd;
      access.expected = model_.host_read(HOST_FAA_BASE + window);
      access.op = bench_.host.post_read(HOST_FAA_BASE + window);
    }
    access.after = value(access.word);
    return access;
  }

  void check(const HostAccess &access) {
    if (access.kind == HostKind::Status) {
      if (!((access.op->read_data >> STATUS_RUNNING) & 1))
        bench_.fail("STATUS " + hex(access.op->read_data) + " before rst_n, the traffic program must be running");
      return;
    }
    if (access.kind == HostKind::Write) return;
    if (access.op->read_data != access.expected)
      bench_.fail("host access to data-memory word " + hex(access.word) + " before rst_n: expected " +
                  hex(access.expected) + ", seen " + hex(access.op->read_data));
  }

  // An access cut by rst_n has either taken effect or not, and the model follows what the memory holds.
  void resolve(const HostAccess &access) {
    uint32_t seen = bench_.host.read(HOST_DMEM_BASE + access.word);
    if (seen != access.before && seen != access.after) {
      bench_.fail("data-memory word " + hex(access.word) + " after an access cut by rst_n is " + hex(seen) +
                  ", expected " + hex(access.before) + " or " + hex(access.after));
      return;
    }
    model_.host_write(HOST_DMEM_BASE + access.word, seen);
  }

  void verify(const std::string &what) {
    for (const auto *words : {&plain_, &sync_})
      for (uint32_t word : *words)
        expect_value(bench_, what + ": host word " + hex(word), value(word), bench_.host.read(HOST_DMEM_BASE + word));
  }

 private:
  Bench &bench_;
  Model &model_;
  std::vector<uint32_t> plain_;
  std::vector<uint32_t> sync_;
};

// random segment words and zero values for the four tables
struct Tables {
  uint32_t words[4][128];
  uint32_t zero[4];
};

Tables random_tables(Bench &bench) {
  Tables tables{};
  for (int table = 0; table < 4; ++table) {
    for (int segment = 0; segment < 128; ++segment) tables.words[table][segment] = static_cast<uint32_t>(bench.rng()());
    tables.zero[table] = bench.random(0x10000);
  }
  return tables;
}

uint32_t segment_address(int table, int segment) {
  return HOST_GAMMA_BASE + 512 * static_cast<uint32_t>(table) + 4 * static_cast<uint32_t>(segment);
}

Writes table_writes(const Tables &tables) {
  Writes writes;
  for (int table = 0; table < 4; ++table) {
    for (int segment = 0; segment < 128; ++segment)
      writes.push_back({segment_address(table, segment), tables.words[table][segment]});
    writes.push_back({GAMMA_ZERO + 4 * static_cast<uint32_t>(table), tables.zero[table]});
  }
  return writes;
}

// leading-one segment of a non-zero gamma input
int segment_of(uint16_t x) {
  int position = 15;
  while (!((x >> position) & 1)) --position;
  uint32_t normalised = (static_cast<uint32_t>(x) << (15 - position)) & 0xffff;
  return 8 * position + static_cast<int>((normalised >> 12) & 7);
}

Writes stream_registers(int lanes) {
  uint32_t width = static_cast<uint32_t>(lanes);
  return {{CSR_IN_FORMAT, 1}, {CSR_LINE_WIDTH, width}, {CSR_OUT_WIDTH, width}, {CSR_WFL_THRESHOLD, 0}};
}

// a start-of-frame pop, then one gamma per table unless bare, and GAMMA_STATUS read by the core
Program frame_program(bool with_gammas) {
  Program program;
  program.add(s_wff());
  program.add(s_pop(1));
  program.add();
  if (with_gammas) {
    for (int table = 0; table < 4; ++table) {
      program.add(0, 0, p_raw(POP_GAMMA, 2 + static_cast<uint32_t>(table), 1, 0, static_cast<uint32_t>(table)));
      program.add();
    }
    program.nops(L_GAMMA);
    for (int table = 0; table < 4; ++table) program.add(s_push(2 + table, true, table == 0));
  }
  program.add(s_csrr(6, GAMMA_STATUS));
  program.add(s_csrr(7, GAMMA_CTRL));
  program.nops(2);
  program.add(s_halt());
  return program;
}

std::vector<StreamBeat> frame_line(const std::vector<uint16_t> &values) {
  return tb::make_lines({values}, 1, true);
}

std::vector<uint16_t> gamma_inputs(Bench &bench, int lanes) {
  std::vector<uint16_t> values(static_cast<size_t>(lanes));
  for (uint16_t &value : values) value = static_cast<uint16_t>(bench.random(0x10000) >> bench.random(14));
  values[1] = 0;
  return values;
}

void random_timing(Bench &bench) {
  tb::AxiMemory::Timing timing;
  timing.aw_ready_percent = 20 + static_cast<int>(bench.random(80));
  timing.w_ready_percent = 20 + static_cast<int>(bench.random(80));
  timing.ar_ready_percent = 20 + static_cast<int>(bench.random(80));
  timing.read_latency = static_cast<int>(bench.random(16));
  timing.read_gap = static_cast<int>(bench.random(4));
  timing.write_latency = static_cast<int>(bench.random(12));
  bench.memory.set_timing(timing);
}

uint32_t wait_dma(Bench &bench) {
  uint32_t status = 0;
  bench.tick_until(
      [&] {
        status = bench.host.read(tb::CSR_DMA_STATUS);
        return !(status & tb::DMA_BUSY);
      },
      100000, "the end of a DMA transfer");
  return status;
}

}  // namespace

// rst_n while the core loads, stores and runs atomics and the host reads, writes and uses the aliases, then one
// access on every port from the first cycle after release
TOP_TEST(reset_dmem_traffic) {
  const tb::BuildConfig &config = bench.config();
  const uint32_t vbytes = 2 * static_cast<uint32_t>(config.lanes);
  Model model = data_model(bench);
  HostWords host_words(bench, model);

  for (int round = 0; round < 4; ++round) {
    const std::string name = "round " + std::to_string(round);
    bench.host.set_delays(1, 90);
    const uint32_t counter = bench.random(0x4000);
    Program image;
    add_traffic_program(image, counter);
    image.pad_to(stream_pc);
    add_line_program(image, config.max_line / config.lanes);
    bench.load_program(image.bundles());

    // starting contents
    std::map<uint32_t, uint32_t> initial;
    for (uint32_t word : {core_store, core_sync_store, core_add, core_test}) initial[word] = static_cast<uint32_t>(bench.rng()());
    for (uint32_t offset = 0; offset < vbytes; offset += 4) initial[vector_base + offset] = static_cast<uint32_t>(bench.rng()());
    for (const auto &entry : initial) bench.host.post_write(HOST_DMEM_BASE + entry.first, entry.second);
    host_words.initialise();
    uint32_t addend = 1 + bench.random(1000);
    model.host_write(CSR_HOST_FAA_ADDEND, addend);
    bench.host.post_write(CSR_HOST_FAA_ADDEND, addend);
    bench.host.post_write(CSR_SCRATCH, 0x5ca70000u | static_cast<uint32_t>(round));
    bench.host.post_write(CSR_IRQ_ENABLE, 0xff);
    settle_host(bench, "starting contents");
    bench.start(0);
    const uint64_t run_start = bench.cycle();

    // host traffic one access at a time until rst_n
    const uint64_t reset_at = run_start + 300 + bench.random(700);
    HostAccess access;
    size_t accesses = 0;
    while (bench.cycle() < reset_at) {
      if (!access.op || access.op->done) {
        if (access.op) host_words.check(access);
        access = host_words.post();
        ++accesses;
      }
      bench.tick();
    }
    const uint64_t elapsed = bench.cycle() - run_start;
    const bool cut = !access.op->done;
    enter_reset(bench, 2 + static_cast<int>(bench.random(5)));
    model.host_write(CSR_HOST_FAA_ADDEND, 0);

    // one read and one write of each kind over the four rounds, with a line offered on the input stream
    bench.host.set_delays(0, 100);
    std::vector<StreamBeat> line = tb::make_lines(random_lines(bench, 1, config.max_line, 16), 1, true);
    bench.source.enqueue(line);
    const int read_kind = round;
    const int write_kind = (round + 2) % 4;
    if (!cut) host_words.check(access);
    const std::vector<uint32_t> &plain = host_words.plain();
    const std::vector<uint32_t> &sync = host_words.sync();
    const uint32_t read_word = read_kind == 1 ? (access.word == plain[0] ? plain[2] : plain[0])
                                              : (access.word == sync[0] ? sync[1] : sync[0]);
    const uint32_t write_word = access.word == plain[1] ? plain[3] : plain[1];
    HostOpPtr read;
    uint32_t read_expected = 0;
    const char *read_name = "";
    switch (read_kind) {
      case 0:
        read_name = "SCRATCH read";
        read = bench.host.post_read(CSR_SCRATCH);
        break;
      case 1:
        read_name = "data-memory read";
        read_expected = model.host_read(HOST_DMEM_BASE + read_word);
        read = bench.host.post_read(HOST_DMEM_BASE + read_word);
        break;
      case 2:
        read_name = "test-and-set alias read";
        read_expected = model.host_read(HOST_TAS_BASE + (read_word - SYNC_BASE));
        read = bench.host.post_read(HOST_TAS_BASE + (read_word - SYNC_BASE));
        break;
      default:
        read_name = "fetch-and-add alias read";
        read_expected = model.host_read(HOST_FAA_BASE + (read_word - SYNC_BASE));
        read = bench.host.post_read(HOST_FAA_BASE + (read_word - SYNC_BASE));
        break;
    }
    HostOpPtr write;
    uint32_t scratch = 0;
    const uint32_t write_data = static_cast<uint32_t>(bench.rng()());
    switch (write_kind) {
      case 0:
        write = bench.host.post_write(segment_address(static_cast<int>(bench.random(4)), static_cast<int>(bench.random(128))),
                                      write_data);
        break;
      case 1:
        write = bench.host.post_write(tb::CSR_DMA_CTRL, tb::dma_ctrl(tb::DMA_TO_DMEM));
        break;
      case 2:
        scratch = write_data;
        write = bench.host.post_write(CSR_SCRATCH, write_data);
        break;
      default:
        model.host_write(HOST_DMEM_BASE + write_word, write_data);
        write = bench.host.post_write(HOST_DMEM_BASE + write_word, write_data);
        break;
    }
    const uint64_t release = bench.cycle();
    bench.set_rst_n(true);
    bench.host.wait(read);
    bench.host.wait(write);
    bench.note(name + ": " + std::to_string(accesses) + " host accesses, rst_n after " + std::to_string(elapsed) +
               " cycles of the program; " + read_name + " accepted " + std::to_string(read->accept_cycle - 1 - release) +
               " and write " + std::to_string(write->accept_cycle - 1 - release) + " cycles after release");
    // a SCRATCH read beside a SCRATCH write may take effect on either side of it
    if (read_kind == 0 && write_kind == 2 && read->read_data == write_data) read_expected = write_data;
    expect_value(bench, name + ": " + read_name + " from the first cycle", read_expected, read->read_data);
    if (cut) host_words.resolve(access);

    // registers as rst_n leaves them, with the first-cycle write in place
    bench.tick(10);
    if (bench.top().irq) bench.fail(name + ": irq high after rst_n");
    expect_value(bench, name + ": SCRATCH", scratch, bench.host.read(CSR_SCRATCH));
    expect_value(bench, name + ": HOST_FAA_ADDEND", 0, bench.host.read(CSR_HOST_FAA_ADDEND));
    expect_value(bench, name + ": IRQ_ENABLE", 0, bench.host.read(CSR_IRQ_ENABLE));
    expect_value(bench, name + ": GAMMA_STATUS", 0, bench.host.read(GAMMA_STATUS));
    expect_value(bench, name + ": GAMMA_CTRL", 0, bench.host.read(GAMMA_CTRL));
    const bool dma_started = write_kind == 1;
    expect_value(bench, name + ": DMA_STATUS", dma_started ? tb::DMA_DONE : 0, bench.host.read(tb::CSR_DMA_STATUS));
    expect_value(bench, name + ": IRQ_STATUS without the line bit", dma_started ? 1u << IRQ_DMA_DONE : 0,
                 bench.host.read(CSR_IRQ_STATUS) & ~(1u << IRQ_LINE));
    uint32_t status = bench.host.read(CSR_STATUS);
    if (!((status >> STATUS_HALTED) & 1) || ((status >> STATUS_RUNNING) & 1))
      bench.fail(name + ": STATUS after rst_n is " + hex(status) + ", the core must be halted");

    // host words exactly as the model has them, core words at a value the program could have left
    host_words.verify(name);
    auto stored = [&](uint32_t seen, uint32_t first) { return seen == first || seen - counter <= elapsed; };
    uint32_t seen = bench.host.read(HOST_DMEM_BASE + core_store);
    if (!stored(seen, initial[core_store]))
      bench.fail(name + ": sw word " + hex(seen) + ", neither its start value nor a counter value");
    seen = bench.host.read(HOST_DMEM_BASE + core_sync_store);
    if (!stored(seen, initial[core_sync_store]))
      bench.fail(name + ": sws word " + hex(seen) + ", neither its start value nor a counter value");
    seen = bench.host.read(HOST_DMEM_BASE + core_add);
    if (seen - initial[core_add] > elapsed)
      bench.fail(name + ": faa word " + hex(seen) + " from " + hex(initial[core_add]) + " in " + std::to_string(elapsed) +
                 " cycles");
    seen = bench.host.read(HOST_DMEM_BASE + core_test);
    if (seen != initial[core_test] && seen != 1) bench.fail(name + ": tas word " + hex(seen) + ", expected its start value or 1");

    // a vector store lands whole or not at all
    std::vector<uint8_t> vector = read_window(bench, HOST_DMEM_BASE + vector_base, vbytes);
    bool untouched = true;
    bool one_store = true;
    uint32_t lane = uint32_t{vector[0]} | (uint32_t{vector[1]} << 8);
    for (uint32_t offset = 0; offset < vbytes; offset += 4) {
      uint32_t word = uint32_t{vector[offset]} | (uint32_t{vector[offset + 1]} << 8) | (uint32_t{vector[offset + 2]} << 16) |
                      (uint32_t{vector[offset + 3]} << 24);
      untouched = untouched && word == initial[vector_base + offset];
      one_store = one_store && word == (lane | (lane << 16));
    }
    one_store = one_store && ((lane - counter) & 0xffff) <= elapsed;
    if (!untouched && !one_store) bench.fail(name + ": vector at " + hex(vector_base) + " is neither its start value nor one vst");

    // the line offered from the first cycle goes through a fresh copy of the line program
    std::vector<enc::Bundle> tail(image.bundles().begin() + stream_pc, image.bundles().end());
    bench.load_program(tail, stream_pc);
    Scenario scenario = make_scenario("reset_dmem_traffic_" + std::to_string(round), image);
    scenario.start_pc = stream_pc;
    scenario.input = line;
    scenario.preloaded = true;
    tb::run_and_compare(bench, scenario);
    if (bench.source.pending() != 0) bench.fail(name + ": input beats left after the line program");
  }
}

// rst_n in the middle of a transfer in each direction under random AXI4 delays, then a transfer started at once
TOP_TEST(reset_dma_traffic) {
  bench.host.set_delays(0, 100);
  const uint32_t interrupted_dmem = 0x8000;
  const uint32_t next_dmem = 0xa000;

  for (int direction = 0; direction < 4; ++direction) {
    const std::string name = "direction " + std::to_string(direction);
    const uint32_t beats = 48 + bench.random(80);
    const uint32_t next_beats = direction == tb::DMA_TO_GAMMA ? beats / 2 : beats;
    const uint32_t bytes = 16 * beats;
    const uint32_t system = 0x60000000u + 0x100000u * static_cast<uint32_t>(direction) + 0x1000u - 16 * bench.random(24);
    const uint32_t next_system = system + 0x80000u;
    uint32_t internal = 0;
    uint32_t next_internal = 0;
    switch (direction) {
      case tb::DMA_TO_IMEM:
        internal = 16 * bench.random(256);
        next_internal = 0x4000 + 16 * bench.random(256);
        break;
      case tb::DMA_TO_GAMMA:
        internal = 0;
        next_internal = 16 * bench.random(128 - beats / 2 + 1);
        break;
      default:
        internal = interrupted_dmem;
        next_internal = next_dmem;
        break;
    }

    // contents on both sides of the transfer that rst_n cuts and of the one after it
    std::vector<uint8_t> source = random_bytes(bench, bytes);
    std::vector<uint8_t> old_dmem = random_bytes(bench, bytes);
    std::vector<uint8_t> next = random_bytes(bench, 16 * next_beats);
    if (direction == tb::DMA_FROM_DMEM) {
      write_dmem(bench, interrupted_dmem, source);
      write_dmem(bench, next_dmem, next);
    } else {
      if (direction == tb::DMA_TO_DMEM) write_dmem(bench, interrupted_dmem, old_dmem);
      bench.memory.store(system, source);
      bench.memory.store(next_system, next);
    }
    random_timing(bench);
    bench.memory.clear_counters();
    bench.memory.set_expect_idle(false);

    tb::DmaCommand cut;
    cut.direction = direction;
    cut.length = bytes;
    cut.source = direction == tb::DMA_FROM_DMEM ? internal : system;
    cut.destination = direction == tb::DMA_FROM_DMEM ? system : internal;
    bench.host.write(tb::CSR_DMA_SRC, cut.source);
    bench.host.write(tb::CSR_DMA_DST, cut.destination);
    bench.host.write(tb::CSR_DMA_LENGTH, cut.length);
    bench.host.write(tb::CSR_DMA_CTRL, tb::dma_ctrl(direction));

    const tb::AxiCounters &counters = bench.memory.counters();
    const uint64_t taken = 1 + bench.random(beats - 2);
    bench.tick_until([&] { return (direction == tb::DMA_FROM_DMEM ? counters.write_beats : counters.read_beats) >= taken; },
                     50000, "the middle of the transfer");
    bench.tick(bench.random(4));
    const uint64_t moved = direction == tb::DMA_FROM_DMEM ? counters.write_beats : counters.read_beats;
    const bool busy_bus = bench.memory.offering() || !bench.memory.idle();

    // With idle expected, the system-memory model fails any AR, AW or W before the next START.
    bench.memory.set_expect_idle(true);
    enter_reset(bench, 2 + static_cast<int>(bench.random(5)));

    // the next transfer is programmed and started from the first cycle after release
    tb::DmaCommand command;
    command.direction = direction;
    command.length = 16 * next_beats;
    command.source = direction == tb::DMA_FROM_DMEM ? next_internal : next_system;
    command.destination = direction == tb::DMA_FROM_DMEM ? next_system : next_internal;
    HostOpPtr dma_status = bench.host.post_read(tb::CSR_DMA_STATUS);
    HostOpPtr status = bench.host.post_read(CSR_STATUS);
    HostOpPtr irq_status = bench.host.post_read(CSR_IRQ_STATUS);
    bench.host.post_write(tb::CSR_DMA_SRC, command.source);
    bench.host.post_write(tb::CSR_DMA_DST, command.destination);
    bench.host.post_write(tb::CSR_DMA_LENGTH, command.length);
    HostOpPtr start = bench.host.post_write(tb::CSR_DMA_CTRL, tb::dma_ctrl(direction));
    const uint64_t release = bench.cycle();
    bench.set_rst_n(true);
    bench.host.wait(start);
    bench.memory.set_expect_idle(false);
    bench.note(name + ": rst_n after " + std::to_string(moved) + " of " + std::to_string(beats) + " beats" +
               (busy_bus ? " with the bus busy" : "") + ", START answered " +
               std::to_string(start->response_cycle - release) + " cycles after release");
    bench.host.wait(dma_status);
    bench.host.wait(status);
    bench.host.wait(irq_status);
    expect_value(bench, name + ": DMA_STATUS after rst_n", 0, dma_status->read_data);
    if ((status->read_data >> STATUS_DMA_RESET) & 1) bench.fail(name + ": STATUS.DMA_RESET set after rst_n");
    expect_value(bench, name + ": IRQ_STATUS after rst_n", 0, irq_status->read_data & ~(1u << IRQ_LINE));

    uint32_t end = wait_dma(bench);
    expect_value(bench, name + ": DMA_STATUS of the transfer after rst_n", tb::DMA_DONE, end);
    expect_value(bench, name + ": IRQ_STATUS DMA bits", 1u << IRQ_DMA_DONE,
                 bench.host.read(CSR_IRQ_STATUS) & (3u << IRQ_DMA_DONE));
    if (!bench.memory.idle() || bench.memory.offering()) bench.fail(name + ": system memory bus busy after DONE");

    // contents written by the transfer after release
    switch (direction) {
      case tb::DMA_TO_IMEM:
        same_bytes(bench, name, next_internal, next, read_window(bench, HOST_IMEM_BASE + next_internal, next.size()));
        break;
      case tb::DMA_TO_DMEM:
        same_bytes(bench, name, next_internal, next, read_window(bench, HOST_DMEM_BASE + next_internal, next.size()));
        break;
      case tb::DMA_FROM_DMEM:
        same_bytes(bench, name, next_system, next, bench.memory.load(next_system, next.size()));
        break;
      default:
        break;
    }

    // every beat of the cut transfer into data memory holds its old or its new data
    if (direction == tb::DMA_TO_DMEM) {
      std::vector<uint8_t> seen = read_window(bench, HOST_DMEM_BASE + interrupted_dmem, bytes);
      for (uint32_t beat = 0; beat < beats; ++beat) {
        auto slice = [beat](const std::vector<uint8_t> &data) {
          return std::vector<uint8_t>(data.begin() + 16 * beat, data.begin() + 16 * beat + 16);
        };
        if (slice(seen) != slice(old_dmem) && slice(seen) != slice(source)) {
          bench.fail(name + ": beat " + std::to_string(beat) + " of the cut transfer holds neither its old nor its new data");
          break;
        }
      }
    }
    bench.host.write(CSR_IRQ_STATUS, 0xff);
  }
}

// rst_n among host shadow writes with a swap armed and bank 1 active, then the first shadow write from the first
// cycle after release and a swap to a fresh set
TOP_TEST(reset_gamma_swap) {
  const int lanes = bench.config().lanes;
  bench.host.set_delays(0, 100);
  HostOpPtr probe = bench.host.post_write(CSR_SCRATCH, 1);
  bench.host.wait(probe);
  const uint64_t register_latency = response_latency(probe);

  // one swap so that bank 1 is active before rst_n
  Scenario first_swap = make_scenario("reset_gamma_swap_first", frame_program(true));
  first_swap.setup = stream_registers(lanes);
  Writes loaded = table_writes(random_tables(bench));
  first_swap.setup.insert(first_swap.setup.end(), loaded.begin(), loaded.end());
  first_swap.setup.push_back({GAMMA_CTRL, 1});
  first_swap.input = frame_line(gamma_inputs(bench, lanes));
  tb::run_and_compare(bench, first_swap);
  expect_value(bench, "GAMMA_STATUS after the first swap", 1, bench.host.read(GAMMA_STATUS));

  // arm again and stream a set into the shadow, rst_n among the writes
  bench.host.write(GAMMA_CTRL, 1);
  expect_value(bench, "GAMMA_CTRL armed", 1, bench.host.read(GAMMA_CTRL));
  std::vector<HostOpPtr> lost;
  for (const auto &write : table_writes(random_tables(bench))) lost.push_back(bench.host.post_write(write.first, write.second));
  bench.tick(40 + bench.random(1200));
  size_t answered = 0;
  for (const HostOpPtr &op : lost) answered += op->done ? 1 : 0;
  bench.note(std::to_string(answered) + " of " + std::to_string(lost.size()) + " shadow writes answered before rst_n");
  if (answered == 0 || answered == lost.size()) bench.fail("rst_n did not fall among the shadow writes");
  enter_reset(bench, 2 + static_cast<int>(bench.random(5)));

  // the first shadow write after release, on a segment that a lane below uses
  Tables fresh = random_tables(bench);
  std::vector<uint16_t> inputs = gamma_inputs(bench, lanes);
  if (inputs[0] == 0) inputs[0] = 1;
  const int table = static_cast<int>(bench.random(4));
  const int segment = segment_of(inputs[0]);
  const uint32_t first_address = segment_address(table, segment);
  HostOpPtr first = bench.host.post_write(first_address, fresh.words[table][segment]);
  HostOpPtr bank = bench.host.post_read(GAMMA_STATUS);
  const uint64_t release = bench.cycle();
  bench.set_rst_n(true);
  bench.host.wait(first);
  bench.host.wait(bank);
  bench.note("first shadow write accepted " + std::to_string(first->accept_cycle - 1 - release) +
             " cycles after release and answered after " + std::to_string(response_latency(first)) +
             " cycles, a register write after " + std::to_string(register_latency));
  if (response_latency(first) != register_latency)
    bench.fail("first shadow write after rst_n answered after " + std::to_string(response_latency(first)) +
               " cycles, a register write after " + std::to_string(register_latency) + ", with no swap to wait for");
  expect_value(bench, "GAMMA_STATUS from the first cycle after rst_n", 0, bank->read_data);
  expect_value(bench, "GAMMA_CTRL after rst_n", 0, bench.host.read(GAMMA_CTRL));
  expect_value(bench, "IRQ_STATUS after rst_n", 0, bench.host.read(CSR_IRQ_STATUS));

  // the arm is gone, so a start-of-frame pop leaves bank 0 active
  Scenario unarmed = make_scenario("reset_gamma_swap_unarmed", frame_program(false));
  unarmed.setup = stream_registers(lanes);
  unarmed.input = frame_line(gamma_inputs(bench, lanes));
  tb::run_and_compare(bench, unarmed);
  expect_value(bench, "GAMMA_STATUS after a frame with no arm", 0, bench.host.read(GAMMA_STATUS));
  expect_value(bench, "IRQ_STATUS.GAMMA_SWAP after a frame with no arm", 0,
               bench.host.read(CSR_IRQ_STATUS) & (1u << IRQ_GAMMA_SWAP));

  // the rest of the fresh set, an arm and a swap, and gammas on the new bank against the model
  Scenario swap = make_scenario("reset_gamma_swap_fresh", frame_program(true));
  swap.setup = stream_registers(lanes);
  Writes rest;
  for (const auto &write : table_writes(fresh))
    if (write.first != first_address) rest.push_back(write);
  for (const auto &write : swap.setup) bench.host.post_write(write.first, write.second);
  for (const auto &write : rest) bench.host.post_write(write.first, write.second);
  bench.host.post_write(GAMMA_CTRL, 1);
  settle_host(bench, "the fresh table set");
  bench.load_program(swap.program);
  swap.setup.push_back({first_address, fresh.words[table][segment]});
  swap.setup.insert(swap.setup.end(), rest.begin(), rest.end());
  swap.setup.push_back({GAMMA_CTRL, 1});
  swap.input = frame_line(inputs);
  bench.source.enqueue(swap.input);
  swap.preloaded = true;
  tb::run_and_compare(bench, swap);
  expect_value(bench, "GAMMA_STATUS after the fresh swap", 1, bench.host.read(GAMMA_STATUS));
}

// An input beat offered one cycle before, in, or one cycle after the cycle in which bvalid of the write that sets
// CTRL.CORE_RESET rises, with the core waiting at wff. The first two are taken and must be discarded with the
// input FIFO. The third meets tready low and must be taken after the reset as the first beat of the next frame.
TOP_TEST(core_reset_input_beat) {
  const int lanes = bench.config().lanes;
  const int width = 2 * lanes;
  const Writes setup = {{CSR_IN_FORMAT, 1},
                        {CSR_LINE_WIDTH, static_cast<uint32_t>(width)},
                        {CSR_OUT_WIDTH, static_cast<uint32_t>(width)},
                        {CSR_WFL_THRESHOLD, 1}};
  Program program;
  program.add(s_wff());
  for (int line = 0; line < 2; ++line) {
    program.add(s_wfl());
    program.add(s_pop(1));
    program.add(s_pop(2));
    program.add(s_push(1));
    program.add(s_push(2, true));
  }
  program.add(s_halt());

  bench.host.set_delays(0, 100);
  for (const auto &write : setup) bench.host.write(write.first, write.second);
  bench.load_program(program.bundles());

  // cycles from the first cycle a register write is offered to its bvalid
  tb::HostOpPtr probe = bench.host.post_write(CSR_SCRATCH, 0);
  probe->not_before = bench.cycle() + 2;
  bench.host.wait(probe);
  const uint64_t write_latency = probe->response_cycle - probe->not_before;

  for (int offset : {-1, 0, 1}) {
    const std::string round = "beat " + std::to_string(offset) + " from bvalid";
    std::vector<StreamBeat> frame = tb::make_lines(random_lines(bench, 2, width, 16), 1, true);
    // a one-beat frame of its own, which shows up in the output if any part of it is kept
    StreamBeat stale{};
    for (uint16_t &value : stale.data) value = static_cast<uint16_t>(0x8000 | bench.random(0x8000));
    stale.last = true;
    stale.user = true;
    const StreamBeat offered = offset > 0 ? frame.front() : stale;

    // the core waits at wff with the input empty
    bench.start(0);
    bench.tick(10);
    if (bench.host.read(CSR_STATUS) & (1u << STATUS_HALTED)) bench.fail(round + ": core halted before the reset");

    tb::HostOpPtr set = bench.host.post_write(CSR_CTRL, 1u << CTRL_CORE_RESET);
    set->not_before = bench.cycle() + 8;
    const uint64_t offer_cycle = set->not_before + write_latency + static_cast<uint64_t>(offset);
    const size_t sent = bench.source.sent();
    uint64_t handshake = 0;
    while (!set->done || bench.cycle() < offer_cycle + 4) {
      if (bench.cycle() == offer_cycle) bench.source.enqueue({offered});
      bench.tick();
      if (handshake == 0 && bench.source.sent() != sent) handshake = bench.cycle() - 1;
    }
    const uint64_t response = set->response_cycle;
    if (response != set->not_before + write_latency)
      bench.fail(round + ": bvalid in cycle " + std::to_string(response) + ", placed for " +
                 std::to_string(set->not_before + write_latency));

    // handshake cycle, then nothing taken or held in the reset
    if (offset <= 0 && handshake != response + static_cast<uint64_t>(offset))
      bench.fail(round + ": handshake " + (handshake ? std::to_string(static_cast<int64_t>(handshake - response)) :
                                                       std::string("missing")) + " cycles from bvalid");
    if (offset > 0 && handshake != 0)
      bench.fail(round + ": beat taken " + std::to_string(static_cast<int64_t>(handshake - response)) +
                 " cycles from bvalid, inside the core soft reset");
    bench.tick(20);
    if (bench.source.sent() != sent + (offset <= 0 ? 1 : 0))
      bench.fail(round + ": beat taken in the core soft reset");
    expect_value(bench, round + ": input FIFO beats in the core soft reset", 0,
                 bench.host.read(CSR_STREAM_STATUS) & 0x7f);
    if (offset > 0 && !bench.source.offering()) bench.fail(round + ": beat no longer offered");

    // release, then one frame through the program
    Scenario scenario = make_scenario("core_reset_input_beat_" + std::to_string(offset + 1), program);
    scenario.setup = setup;
    scenario.input = frame;
    scenario.preloaded = true;
    bench.source.enqueue(std::vector<StreamBeat>(frame.begin() + (offset > 0 ? 1 : 0), frame.end()));
    scenario.launch = [](Bench &b) {
      b.host.write(CSR_CTRL, 0);
      while (b.host.read(CSR_STATUS) & (1u << STATUS_CORE_RESET)) {
      }
      b.host.write(CSR_IRQ_STATUS, 0xff);
      b.host.write(CSR_CTRL, 1u << CTRL_RUN);
    };
    tb::run_and_compare(bench, scenario);
  }
}

}  // namespace top
}  // namespace fbd
