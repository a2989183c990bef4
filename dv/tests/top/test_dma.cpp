#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>

#include <optional>

#include "fbd_model.h"
#include "line_pixel_program.h"
#include "top_tests.h"

namespace fbd {
namespace top {

namespace {

using namespace line_pixel;

constexpr uint32_t GAMMA_CTRL = 0x0c0;
constexpr uint32_t GAMMA_ZERO = 0x0c8;
constexpr uint32_t CHROMA_DOWN = 0x0e0;

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

void expect_value(Bench &bench, const std::string &what, uint32_t expected, uint32_t seen) {
  if (expected != seen) bench.fail(what + ": expected " + hex(expected) + ", seen " + hex(seen));
}

// System memory of the bench as the model's transfers see it. The model's writes are kept aside and laid over a
// copy taken before the transfer, because the bench memory by then holds what the RTL wrote.
class BenchSystem : public SystemMemory {
 public:
  explicit BenchSystem(Bench &bench) : bench_(bench) {}

  dma::Beat read_beat(uint32_t address) const override {
    std::vector<uint8_t> bytes = bench_.memory.load(address & ~15u, dma::BEAT_BYTES);
    dma::Beat beat;
    std::copy(bytes.begin(), bytes.end(), beat.begin());
    return beat;
  }

  void write_beat(uint32_t address, const dma::Beat &beat) override { written_.write_beat(address, beat); }

  std::vector<uint8_t> expected(uint32_t address, std::vector<uint8_t> before) const {
    for (size_t index = 0; index < before.size(); ++index) {
      uint32_t byte = address + static_cast<uint32_t>(index);
      if (written_.written(byte)) before[index] = written_.load(byte, 1)[0];
    }
    return before;
  }

  void forget() { written_ = SystemImage(); }

 private:
  Bench &bench_;
  SystemImage written_;
};

// the host port with the model beside it
struct Channel {
  explicit Channel(Bench &target) : bench(target), model(tb::model_config(target.config())), system(target) {}

  void write(uint32_t offset, uint32_t value) {
    model.host_write(offset, value);
    bench.host.write(offset, value, model.host_error() ? Response::SlvErr : Response::Okay);
  }

  uint32_t read(const std::string &what, uint32_t offset) {
    uint32_t expected = model.host_read(offset);
    uint32_t seen = bench.host.read(offset, model.host_error() ? Response::SlvErr : Response::Okay);
    expect_value(bench, what, expected, seen);
    return seen;
  }

  Bench &bench;
  Model model;
  BenchSystem system;
};

// channel access through the host port

void program_dma(Channel &channel, const tb::DmaCommand &command) {
  channel.write(tb::CSR_DMA_SRC, command.source);
  channel.write(tb::CSR_DMA_DST, command.destination);
  channel.write(tb::CSR_DMA_LENGTH, command.length);
}

void start_dma(Channel &channel, const tb::DmaCommand &command) {
  program_dma(channel, command);
  channel.system.forget();
  channel.write(tb::CSR_DMA_CTRL, tb::dma_ctrl(command.direction));
}

uint32_t wait_dma(Bench &bench, uint64_t limit = 100000) {
  uint32_t status = 0;
  bench.tick_until(
      [&] {
        status = bench.host.read(tb::CSR_DMA_STATUS);
        return !(status & tb::DMA_BUSY);
      },
      limit, "the end of a DMA transfer");
  return status;
}

// the end seen on the RTL, then the transfer applied to the model
uint32_t finish_dma(Channel &channel, std::optional<uint32_t> failing = std::nullopt, uint64_t limit = 100000) {
  uint32_t status = wait_dma(channel.bench, limit);
  channel.model.dma_transfer(channel.system, failing);
  return status;
}

uint32_t run_dma(Channel &channel, const tb::DmaCommand &command, std::optional<uint32_t> failing = std::nullopt) {
  start_dma(channel, command);
  return finish_dma(channel, failing);
}

// End of a transfer with its interrupt, error bits and error address against the model, which must agree with the
// status the test intends. The interrupt and error bits are then cleared.
void expect_end(Channel &channel, const std::string &what, uint32_t status, uint32_t intended_status) {
  Bench &bench = channel.bench;
  uint32_t modelled = channel.model.host_read(tb::CSR_DMA_STATUS);
  if (modelled != intended_status)
    bench.fail(what + ": the model ends with DMA_STATUS " + hex(modelled) + ", the test intends " +
               hex(intended_status));
  expect_value(bench, what + ": DMA_STATUS", modelled, status);
  uint32_t irq = bench.host.read(CSR_IRQ_STATUS) & (3u << IRQ_DMA_DONE);
  expect_value(bench, what + ": IRQ_STATUS DMA bits", channel.model.irq_status() & (3u << IRQ_DMA_DONE), irq);
  uint32_t errors = bench.host.read(CSR_ERROR_STATUS) & (1u << ERROR_DMA_RESPONSE);
  expect_value(bench, what + ": ERROR_STATUS.DMA_RESPONSE", channel.model.error_status() & (1u << ERROR_DMA_RESPONSE),
               errors);
  channel.read(what + ": DMA_ERROR_ADDR", tb::CSR_DMA_ERROR_ADDR);
  channel.write(CSR_IRQ_STATUS, 3u << IRQ_DMA_DONE);
  channel.write(CSR_ERROR_STATUS, 1u << ERROR_DMA_RESPONSE);
}

// data memory through the host window

// DMA_ERROR_ADDR against the model, which must agree with the address the test intends
void expect_error_address(Channel &channel, const std::string &what, uint32_t intended) {
  uint32_t modelled = channel.model.host_read(tb::CSR_DMA_ERROR_ADDR);
  if (modelled != intended)
    channel.bench.fail(what + ": the model gives " + hex(modelled) + ", the test intends " + hex(intended));
  channel.read(what, tb::CSR_DMA_ERROR_ADDR);
}

void write_dmem(Channel &channel, uint32_t address, const std::vector<uint8_t> &bytes) {
  Bench &bench = channel.bench;
  for (size_t index = 0; index < bytes.size(); index += 4) {
    uint32_t word = 0;
    for (size_t k = 0; k < 4; ++k) word |= static_cast<uint32_t>(bytes[index + k]) << (8 * k);
    uint32_t offset = HOST_DMEM_BASE + address + static_cast<uint32_t>(index);
    channel.model.host_write(offset, word);
    bench.host.post_write(offset, word);
  }
  bench.tick_until([&] { return bench.host.idle(); }, 40 * bytes.size() + 2000, "data-memory writes");
}

std::vector<uint8_t> model_dmem(Model &model, uint32_t address, size_t count) {
  std::vector<uint8_t> bytes;
  for (size_t index = 0; index < count; index += 4) {
    uint32_t word = model.host_read(HOST_DMEM_BASE + address + static_cast<uint32_t>(index));
    for (int k = 0; k < 4; ++k) bytes.push_back(static_cast<uint8_t>(word >> (8 * k)));
  }
  return bytes;
}

std::vector<uint8_t> read_dmem(Bench &bench, uint32_t address, size_t count) {
  std::vector<tb::HostOpPtr> reads;
  for (size_t index = 0; index < count; index += 4)
    reads.push_back(bench.host.post_read(HOST_DMEM_BASE + address + static_cast<uint32_t>(index)));
  bench.tick_until([&] { return bench.host.idle(); }, 40 * count + 2000, "data-memory reads");
  std::vector<uint8_t> bytes;
  for (const tb::HostOpPtr &read : reads)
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

// the bursts recorded from index first on against the split the engine must make
void expect_bursts(Bench &bench, const std::string &what, size_t first, uint32_t address, uint32_t beats, bool write) {
  const std::vector<tb::AxiBurst> &seen = bench.memory.bursts();
  std::vector<std::pair<uint32_t, int>> expected = tb::dma_bursts(address, beats);
  std::vector<const tb::AxiBurst *> side;
  for (size_t index = first; index < seen.size(); ++index)
    if (seen[index].write == write) side.push_back(&seen[index]);
  if (side.size() != expected.size()) {
    bench.fail(what + ": " + std::to_string(side.size()) + (write ? " write" : " read") + " bursts, expected " +
               std::to_string(expected.size()));
    return;
  }
  for (size_t index = 0; index < expected.size(); ++index) {
    if (side[index]->address != expected[index].first || side[index]->length != expected[index].second) {
      bench.fail(what + ": burst " + std::to_string(index) + " at " + hex(side[index]->address) + " of " +
                 std::to_string(side[index]->length) + " beats, expected " + hex(expected[index].first) + " of " +
                 std::to_string(expected[index].second));
      return;
    }
  }
}

// segment words of the reference tables by shadow-window offset, and the four GAMMA_ZERO values
bool reference_tables(Bench &bench, const std::string &root, const std::string &stem, std::vector<uint32_t> &words,
                      uint32_t zeros[4]) {
  std::string path = stem + "_tables.txt";
  if (run_python(root + "/dv/py/gamma_tables.py --tables " + path) != 0) {
    bench.fail("dv/py/gamma_tables.py failed");
    return false;
  }
  std::ifstream tables(path);
  std::string word;
  words.assign(tb::GAMMA_WINDOW_BYTES / 4, 0);
  for (uint32_t table = 0; table < 4; ++table) {
    int index = 0;
    int zero = 0;
    std::string name;
    tables >> word >> index >> name >> word >> zero;
    zeros[table] = static_cast<uint32_t>(zero);
    for (uint32_t segment = 0; segment < 128; ++segment) {
      int number = 0;
      long base = 0;
      long slope = 0;
      tables >> number >> base >> slope;
      words[128 * table + segment] = (static_cast<uint32_t>(base) & 0xffff) | ((static_cast<uint32_t>(slope) & 0xffff) << 16);
    }
  }
  if (!tables) {
    bench.fail("cannot parse the gamma table file");
    return false;
  }
  return true;
}

std::vector<uint8_t> little_endian(const std::vector<uint32_t> &words) {
  std::vector<uint8_t> bytes;
  for (uint32_t word : words)
    for (int k = 0; k < 4; ++k) bytes.push_back(static_cast<uint8_t>(word >> (8 * k)));
  return bytes;
}

}  // namespace

// Program and gamma tables loaded by DMA from system memory with the core halted, then a frame through the line
// program, checked against the model and the NumPy reference.
TOP_TEST(dma_program_tables) {
  const tb::BuildConfig &config = bench.config();
  const char *root = std::getenv("FBD_ROOT");
  const char *work = std::getenv("FBD_WORK");
  if (!root || !work) {
    bench.fail("FBD_ROOT and FBD_WORK must be set to run the pixel reference");
    return;
  }
  const int width = 6 * config.lanes - 5;
  const int lines = 3;
  std::string name = "dma_program_tables";
  std::string stem = std::string(work) + "/" + name + "_s" + std::to_string(bench.seed());

  Shape shape;
  shape.lanes = config.lanes;
  shape.rows = config.win_rows;
  shape.taps = config.win_rows >= 5 ? 5 : 3;
  shape.words = (width + config.lanes - 1) / config.lanes;
  shape.width = width;
  const int *kernel = shape.taps == 5 ? kernel5 : kernel3;
  int kernel_sum = 0;
  for (int tap = 0; tap < shape.taps; ++tap) kernel_sum += kernel[tap];
  int filter_shift = 0;
  while ((1 << filter_shift) < kernel_sum * kernel_sum) ++filter_shift;

  Scenario scenario = make_scenario(name, line_program(shape, lines, 1));
  uint32_t chroma = (static_cast<uint32_t>(chroma_taps[0]) & 0xff) | (static_cast<uint32_t>(chroma_taps[1]) << 8) |
                    (static_cast<uint32_t>(chroma_taps[2]) << 15) | (static_cast<uint32_t>(chroma_taps[3]) << 22) |
                    (static_cast<uint32_t>(chroma_shift) << 29);
  scenario.setup = {{CSR_IN_FORMAT, 3},
                    {CSR_LINE_WIDTH, static_cast<uint32_t>(width)},
                    {CSR_OUT_WIDTH, static_cast<uint32_t>(2 * width)},
                    {CSR_WFL_THRESHOLD, static_cast<uint32_t>(3 * (3 * config.lanes / 8))},
                    {CHROMA_DOWN, chroma}};
  for (int row = 0; row < 3; ++row) {
    int coef[5] = {matrix[row][0], matrix[row][1], matrix[row][2], 0, 0};
    add_coef_set(scenario, row, coef, matrix_shift, matrix_bias[row], 0, 1023);
  }
  for (int row = 0; row < shape.taps; ++row) {
    int coef[5] = {0, 0, 0, 0, 0};
    for (int tap = 0; tap < shape.taps; ++tap) coef[tap] = kernel[row] * kernel[tap];
    add_coef_set(scenario, first_filter_set + row, coef, filter_shift, 0, 0, 1023);
  }
  std::vector<uint32_t> segments;
  uint32_t zeros[4] = {};
  if (!reference_tables(bench, root, stem, segments, zeros)) return;
  for (uint32_t table = 0; table < 4; ++table) scenario.setup.push_back({GAMMA_ZERO + 4 * table, zeros[table]});
  const size_t host_writes = scenario.setup.size();

  // the model takes the tables as host writes to the shadow window
  for (uint32_t index = 0; index < segments.size(); ++index)
    scenario.setup.push_back({HOST_GAMMA_BASE + 4 * index, segments[index]});
  scenario.setup.push_back({GAMMA_CTRL, 1});

  std::vector<uint16_t> codes;
  std::vector<std::vector<uint16_t>> frame_lines(static_cast<size_t>(lines));
  for (int line = 0; line < lines; ++line) {
    for (int pixel = 0; pixel < width; ++pixel) {
      for (int component = 0; component < 3; ++component) {
        int value = (pixel * (component + 1) + line * 97 + static_cast<int>(bench.random(512))) % 4096;
        if (bench.chance(2)) value = bench.chance(50) ? 0 : 4095;
        codes.push_back(static_cast<uint16_t>(value));
        frame_lines[static_cast<size_t>(line)].push_back(static_cast<uint16_t>(value << 4));
      }
    }
  }
  scenario.input = tb::make_lines(frame_lines, 3, true);
  scenario.check_line_cycles = true;
  scenario.cycle_limit = static_cast<uint64_t>(lines) * (shape.words + 8) * 12 * 3 + 40000;

  // images in system memory, the program across a 4 KB boundary
  const uint32_t program_base = 0x3000f000u - 16 * 24;
  const uint32_t table_base = 0x7ffff800u;
  std::vector<uint32_t> program_words;
  for (const Bundle &bundle : scenario.program)
    for (uint32_t word : bundle.word) program_words.push_back(word);
  bench.memory.store(program_base, little_endian(program_words));
  bench.memory.store(table_base, little_endian(segments));
  bench.memory.set_expect_idle(false);
  random_timing(bench);
  bench.host.set_delays(2, 80);

  Channel channel(bench);
  for (size_t index = 0; index < host_writes; ++index)
    channel.write(scenario.setup[index].first, scenario.setup[index].second);
  uint32_t program_bytes = 16 * static_cast<uint32_t>(scenario.program.size());
  size_t first = bench.memory.bursts().size();
  uint32_t status = run_dma(channel, {program_base, 0, program_bytes, tb::DMA_TO_IMEM});
  expect_end(channel, "program load", status, tb::DMA_DONE);
  expect_bursts(bench, "program load", first, program_base, program_bytes / 16, false);
  for (uint32_t bundle : {0u, 1u, static_cast<uint32_t>(scenario.program.size()) - 1})
    for (uint32_t word = 0; word < 4; ++word)
      channel.read("bundle " + std::to_string(bundle) + " word " + std::to_string(word),
                   HOST_IMEM_BASE + 16 * bundle + 4 * word);

  first = bench.memory.bursts().size();
  status = run_dma(channel, {table_base, 0, tb::GAMMA_WINDOW_BYTES, tb::DMA_TO_GAMMA});
  expect_end(channel, "table load", status, tb::DMA_DONE);
  expect_bursts(bench, "table load", first, table_base, tb::GAMMA_WINDOW_BYTES / 16, false);
  channel.write(GAMMA_CTRL, 1);
  if (bench.failed()) return;

  bench.source.set_continuous();
  bench.sink.set_ready_percent(100);
  bench.source.enqueue(scenario.input);
  scenario.preloaded = true;
  bool same = false;
  tb::Observed observed = tb::run_and_compare_observed(bench, scenario, &same);
  if (tb::model_only) return;

  std::vector<uint16_t> output;
  for (const auto &beat : observed.output) output.insert(output.end(), beat.data, beat.data + 8);
  write_raw(stem + "_in.raw", codes);
  write_raw(stem + "_out.raw", output);
  int chroma_fields[5] = {chroma_taps[0], chroma_taps[1], chroma_taps[2], chroma_taps[3], chroma_shift};
  std::ostringstream command;
  command << root << "/dv/py/line_gamma_422_reference.py --input " << stem << "_in.raw --observed " << stem
          << "_out.raw --width " << width << " --lines " << lines << " --frames 1 --lanes " << config.lanes
          << " --matrix-shift " << matrix_shift << " --kernel=" << join(kernel, shape.taps) << " --filter-shift "
          << filter_shift << " --chroma=" << join(chroma_fields, 5);
  for (int row = 0; row < 3; ++row) command << " --matrix=" << join(matrix[row], 3) << "," << matrix_bias[row];
  int result = run_python(command.str());
  if (result != 0) bench.fail("pixel reference check failed (status " + std::to_string(result) + ")");
}

// system memory to data memory and back, 1, 16, 17 and 40 beats, the last across 4 KB boundaries on both sides
TOP_TEST(dma_dmem_lengths) {
  bench.memory.set_expect_idle(false);
  bench.host.set_delays(2, 70);
  const uint32_t beats_list[] = {1, 16, 17, 40};
  const uint32_t system_in[] = {0x10000000u, 0x10002100u, 0x1ffff000u - 16 * 9, 0x00000fc0u};
  const uint32_t system_out[] = {0x20000010u, 0x20003000u - 16 * 3, 0x2000a000u, 0xfffff000u - 16 * 20};
  const uint32_t internal[] = {0x00010u, 0x1f000u - 16 * 4, 0x0fff0u, 0x1ec00u - 16 * 2};
  Channel channel(bench);

  for (int round = 0; round < 4; ++round) {
    random_timing(bench);
    const uint32_t beats = beats_list[round];
    const uint32_t bytes = 16 * beats;
    const std::string name = std::to_string(beats) + " beats";

    // one guard beat either side of the data-memory range
    std::vector<uint8_t> source = random_bytes(bench, bytes);
    std::vector<uint8_t> guards = random_bytes(bench, bytes + 32);
    bench.memory.store(system_in[round], source);
    write_dmem(channel, internal[round] - 16, guards);
    size_t first = bench.memory.bursts().size();
    expect_end(channel, name + " in", run_dma(channel, {system_in[round], internal[round], bytes, tb::DMA_TO_DMEM}),
               tb::DMA_DONE);
    expect_bursts(bench, name + " in", first, system_in[round], beats, false);
    same_bytes(bench, name + " in", internal[round] - 16, model_dmem(channel.model, internal[round] - 16, bytes + 32),
               read_dmem(bench, internal[round] - 16, bytes + 32));

    std::vector<uint8_t> before = bench.memory.load(system_out[round] - 16, bytes + 32);
    first = bench.memory.bursts().size();
    expect_end(channel, name + " out", run_dma(channel, {internal[round], system_out[round], bytes, tb::DMA_FROM_DMEM}),
               tb::DMA_DONE);
    expect_bursts(bench, name + " out", first, system_out[round], beats, true);
    same_bytes(bench, name + " out", system_out[round] - 16, channel.system.expected(system_out[round] - 16, before),
               bench.memory.load(system_out[round] - 16, bytes + 32));
    if (!bench.memory.idle()) bench.fail(name + ": system memory not idle after DONE");
  }
  const tb::AxiCounters &counters = bench.memory.counters();
  bench.note("read bursts outstanding at most " + std::to_string(counters.max_reads_outstanding) +
             ", write bursts " + std::to_string(counters.max_writes_outstanding));
}

// SLVERR on a read beat and DECERR on a write burst, then a clean transfer on the same channel
TOP_TEST(dma_error_response) {
  bench.memory.set_expect_idle(false);
  bench.host.set_delays(1, 80);
  random_timing(bench);
  const uint32_t internal = 0x5000;
  const uint32_t system_in = 0x40000f00u;
  const uint32_t beats = 40;
  std::vector<uint8_t> source = random_bytes(bench, 16 * beats);
  std::vector<uint8_t> old = random_bytes(bench, 16 * beats);
  Channel channel(bench);
  bench.memory.store(system_in, source);
  write_dmem(channel, internal, old);

  // beat 21 fails, so only the beats before it are written
  const uint32_t failing = system_in + 16 * 21;
  bench.memory.set_error_window(failing, failing + 16, tb::AXI_RESP_SLVERR, true, false);
  bench.memory.clear_counters();
  uint32_t status = run_dma(channel, {system_in, internal, 16 * beats, tb::DMA_TO_DMEM}, failing);
  expect_end(channel, "read error", status, tb::DMA_ERROR | tb::DMA_KIND_RESPONSE);
  expect_error_address(channel, "read error: DMA_ERROR_ADDR", failing);
  std::vector<uint8_t> expected = model_dmem(channel.model, internal, 16 * beats);
  same_bytes(bench, "read error: data memory", internal, expected, read_dmem(bench, internal, 16 * beats));
  for (const tb::AxiBurst &burst : bench.memory.bursts())
    if (burst.offer_cycle > bench.memory.first_error_cycle())
      bench.fail("read error: AR at " + hex(burst.address) + " offered in cycle " + std::to_string(burst.offer_cycle) +
                 ", after the error response in cycle " + std::to_string(bench.memory.first_error_cycle()));
  if (!bench.memory.idle() || bench.memory.offering()) bench.fail("read error: system memory bus not idle at the end");

  // the second write burst fails, and every burst accepted before its response is still sent in full
  const uint32_t system_out = 0x50000f80u;
  std::vector<std::pair<uint32_t, int>> split = tb::dma_bursts(system_out, beats);
  std::vector<uint8_t> before = bench.memory.load(system_out, 16 * beats);
  bench.memory.set_error_window(split[1].first + 16, split[1].first + 32, tb::AXI_RESP_DECERR, false, true);
  bench.memory.clear_counters();
  status = run_dma(channel, {internal, system_out, 16 * beats, tb::DMA_FROM_DMEM}, split[1].first + 16);
  expect_end(channel, "write error", status, tb::DMA_ERROR | tb::DMA_ERROR_WRITE | tb::DMA_KIND_RESPONSE);
  expect_error_address(channel, "write error: DMA_ERROR_ADDR", split[1].first);
  std::vector<uint8_t> after = bench.memory.load(system_out, 16 * beats);
  std::vector<uint8_t> modelled = channel.system.expected(system_out, before);
  auto part = [](const std::vector<uint8_t> &bytes, size_t from, size_t count) {
    return std::vector<uint8_t>(bytes.begin() + static_cast<long>(from),
                                bytes.begin() + static_cast<long>(from + count));
  };
  size_t offset = 16 * static_cast<size_t>(split[0].second);
  same_bytes(bench, "write error: first burst", system_out, part(modelled, 0, offset), part(after, 0, offset));
  same_bytes(bench, "write error: failing burst left alone", split[1].first,
             part(modelled, offset, 16 * static_cast<size_t>(split[1].second)),
             part(after, offset, 16 * static_cast<size_t>(split[1].second)));
  for (const tb::AxiBurst &burst : bench.memory.bursts()) {
    if (burst.offer_cycle > bench.memory.first_error_cycle())
      bench.fail("write error: AW at " + hex(burst.address) + " offered in cycle " + std::to_string(burst.offer_cycle) +
                 ", after the error response in cycle " + std::to_string(bench.memory.first_error_cycle()));
    if (burst.finish_cycle == 0) bench.fail("write error: no B response for the burst at " + hex(burst.address));
  }
  if (bench.memory.counters().zero_strobe_beats != 0) bench.fail("write error: W beats with wstrb zero");
  if (!bench.memory.idle() || bench.memory.offering()) bench.fail("write error: system memory bus not idle at the end");

  // the channel still works
  bench.memory.set_error_window(0, 0, tb::AXI_RESP_OKAY, false, false);
  before = bench.memory.load(0x60000000u, 16 * beats);
  expect_end(channel, "after the errors", run_dma(channel, {internal, 0x60000000u, 16 * beats, tb::DMA_FROM_DMEM}),
             tb::DMA_DONE);
  same_bytes(bench, "after the errors", 0x60000000u, channel.system.expected(0x60000000u, before),
             bench.memory.load(0x60000000u, 16 * beats));
}

// START while busy, the HALT and RANGE checks, zero beats, and a run command during a load of the program
TOP_TEST(dma_start_checks) {
  bench.host.set_delays(1, 90);
  bench.memory.set_expect_idle(false);
  tb::AxiMemory::Timing slow;
  slow.ar_ready_percent = 30;
  slow.read_latency = 30;
  slow.read_gap = 6;
  bench.memory.set_timing(slow);
  Channel channel(bench);

  // a second START with other registers changes nothing
  std::vector<uint8_t> source = random_bytes(bench, 16 * 48);
  bench.memory.store(0x11110000u, source);
  bench.memory.clear_counters();
  start_dma(channel, {0x11110000u, 0x8000, 16 * 48, tb::DMA_TO_DMEM});
  channel.read("DMA_STATUS while busy", tb::CSR_DMA_STATUS);
  start_dma(channel, {0x8000, 0x22220000u, 16 * 4, tb::DMA_FROM_DMEM});
  channel.read("DMA_CTRL after an ignored START", tb::CSR_DMA_CTRL);
  expect_end(channel, "START while busy", finish_dma(channel), tb::DMA_DONE);
  if (bench.memory.counters().write_bursts != 0) bench.fail("START while busy: the second command wrote system memory");
  expect_bursts(bench, "START while busy", 0, 0x11110000u, 48, false);
  same_bytes(bench, "START while busy", 0x8000, model_dmem(channel.model, 0x8000, 16 * 48),
             read_dmem(bench, 0x8000, 16 * 48));
  bench.memory.set_timing(tb::AxiMemory::Timing());

  // checks that fail before any traffic
  bench.memory.set_expect_idle(true);
  struct Refused {
    int direction;
    uint32_t internal;
    uint32_t size;
  };
  const Refused ranges[] = {{tb::DMA_TO_IMEM, 0, tb::IMEM_BYTES},
                            {tb::DMA_TO_DMEM, 0, DMEM_BYTES},
                            {tb::DMA_TO_GAMMA, 0, tb::GAMMA_WINDOW_BYTES},
                            {tb::DMA_FROM_DMEM, 0, DMEM_BYTES}};
  for (const Refused &range : ranges) {
    const uint32_t beats = 5;
    uint32_t past = range.size - 16 * beats + 16;
    tb::DmaCommand command{0x33330000u, past, 16 * beats, range.direction};
    if (range.direction == tb::DMA_FROM_DMEM) std::swap(command.source, command.destination);
    std::string name = "RANGE in direction " + std::to_string(range.direction);
    expect_end(channel, name, run_dma(channel, command), tb::DMA_ERROR | tb::DMA_KIND_RANGE);
    expect_error_address(channel, name + ": DMA_ERROR_ADDR", past);
    // the same span with the ignored low bits set fits exactly
    bench.memory.set_expect_idle(false);
    if (range.direction == tb::DMA_FROM_DMEM)
      command.source = past - 16 + 0xf;
    else
      command.destination = past - 16 + 0xf;
    command.length |= 0xf;
    expect_end(channel, "exact fit in direction " + std::to_string(range.direction), run_dma(channel, command),
               tb::DMA_DONE);
    bench.memory.set_expect_idle(true);
  }
  expect_end(channel, "zero beats", run_dma(channel, {0x44440000u, 0x100, 0xf, tb::DMA_TO_DMEM}), tb::DMA_DONE);

  // a program waiting in wff keeps the core running for the HALT check
  Program waiting;
  waiting.add(s_li(1, 3));
  waiting.add(s_wff());
  waiting.add(s_halt());
  bench.load_program(waiting.bundles(), 0);
  for (uint32_t index = 0; index < waiting.here(); ++index) channel.model.write_bundle(index, waiting.bundles()[index]);
  channel.write(CSR_START_PC, 0);
  channel.write(CSR_IRQ_STATUS, 0xff);
  channel.write(CSR_CTRL, 1u << CTRL_RUN);
  bench.tick(30);
  expect_end(channel, "HALT", run_dma(channel, {0x44440000u, 0x100, 16 * 4, tb::DMA_TO_IMEM}),
             tb::DMA_ERROR | tb::DMA_KIND_HALT);
  expect_error_address(channel, "HALT: DMA_ERROR_ADDR", 0);
  channel.write(CSR_CTRL, 1u << CTRL_HALT);
  bench.wait_halted(1000);

  // a run command while the program is loaded is ignored, and taken once the load is done
  Program image;
  image.add(s_li(2, 9));
  image.add(s_addi(3, 2, 5));
  image.nops(2);
  image.add(s_halt());
  image.pad_to(200);
  std::vector<uint32_t> words;
  for (const Bundle &bundle : image.bundles())
    for (uint32_t word : bundle.word) words.push_back(word);
  bench.memory.store(0x55550000u, little_endian(words));
  bench.memory.set_expect_idle(false);
  bench.memory.set_timing(slow);
  channel.write(CSR_IRQ_STATUS, 0xff);
  bench.trace.clear();
  start_dma(channel, {0x55550000u, 0, 16 * 200, tb::DMA_TO_IMEM});
  channel.write(CSR_CTRL, 1u << CTRL_RUN);
  bench.tick(20);
  uint32_t dma_status = bench.host.read(tb::CSR_DMA_STATUS);
  uint32_t status = channel.read("run during the load: STATUS", CSR_STATUS);
  if (!(dma_status & tb::DMA_BUSY)) bench.fail("run during the load: the transfer ended before the run command was checked");
  if (!(status & (1u << STATUS_HALTED)) || !bench.trace.issues.empty())
    bench.fail("run during the load: STATUS " + hex(status) + " and " + std::to_string(bench.trace.issues.size()) +
               " bundles issued, the core must stay halted");
  expect_end(channel, "program load", finish_dma(channel), tb::DMA_DONE);
  if (!bench.trace.issues.empty()) bench.fail("run during the load: bundles issued after the load");
  for (uint32_t bundle : {0u, 1u, 4u, 199u})
    for (uint32_t word = 0; word < 4; ++word)
      channel.read("program load: bundle " + std::to_string(bundle) + " word " + std::to_string(word),
                   HOST_IMEM_BASE + 16 * bundle + 4 * word);

  Scenario scenario = make_scenario("dma_start_checks", image);
  scenario.preloaded = true;
  tb::run_and_compare(bench, scenario);
}

// The system range against 2^32 in every direction: one beat past the top is refused before any traffic with the
// beat-aligned system address, a range that ends at the top runs, and so do the largest counts that fit.
TOP_TEST(dma_system_range) {
  bench.host.set_delays(1, 90);
  Channel channel(bench);
  const uint32_t internal_size[4] = {tb::IMEM_BYTES, DMEM_BYTES, tb::GAMMA_WINDOW_BYTES, DMEM_BYTES};

  // data memory and instruction memory hold known words, so that a refused transfer shows if it wrote anything
  write_dmem(channel, 0, random_bytes(bench, 0x400));
  write_dmem(channel, DMEM_BYTES - 0x400, random_bytes(bench, 0x400));
  for (uint32_t first : {0u, IMEM_DEPTH - 64}) {
    std::vector<Bundle> image;
    for (int index = 0; index < 64; ++index)
      image.push_back({{static_cast<uint32_t>(bench.rng()()), static_cast<uint32_t>(bench.rng()()),
                        static_cast<uint32_t>(bench.rng()()), static_cast<uint32_t>(bench.rng()())}});
    bench.load_program(image, first);
    for (uint32_t index = 0; index < image.size(); ++index) channel.model.write_bundle(first + index, image[index]);
  }

  auto command_for = [](int direction, uint32_t system, uint32_t internal, uint32_t beats) {
    tb::DmaCommand command{system, internal, 16 * beats, direction};
    if (direction == tb::DMA_FROM_DMEM) std::swap(command.source, command.destination);
    return command;
  };

  // internal words a transfer may touch, compared with the model after it
  auto check_internal = [&](const std::string &what, int direction, uint32_t internal, uint32_t beats) {
    if (direction == tb::DMA_TO_GAMMA) return;
    std::vector<uint32_t> beat_list;
    uint32_t stride = beats > 64 ? beats / 61 : 1;
    for (uint32_t beat = 0; beat < beats; beat += stride) beat_list.push_back(beat);
    beat_list.push_back(beats - 1);
    for (uint32_t beat : beat_list) {
      uint32_t address = internal + 16 * beat;
      if (direction == tb::DMA_TO_IMEM) {
        for (uint32_t word = 0; word < 4; ++word)
          channel.read(what + ": instruction memory word " + hex(address + 4 * word), HOST_IMEM_BASE + address + 4 * word);
      } else if (!same_bytes(bench, what + ": data memory", address, model_dmem(channel.model, address, 16),
                             read_dmem(bench, address, 16))) {
        return;
      }
    }
  };

  auto refused = [&](const std::string &what, const tb::DmaCommand &command, uint32_t error_address,
                     uint32_t internal) {
    bench.memory.set_expect_idle(true);
    bench.memory.clear_counters();
    std::vector<uint8_t> system_before = bench.memory.load(0xffffffc0u, 64);
    uint32_t status = run_dma(channel, command);
    bench.tick(20);
    expect_end(channel, what, status, tb::DMA_ERROR | tb::DMA_KIND_RANGE);
    expect_error_address(channel, what + ": DMA_ERROR_ADDR", error_address);
    if (!bench.memory.bursts().empty() || bench.memory.counters().read_beats || bench.memory.counters().write_beats)
      bench.fail(what + ": traffic on the AXI4 master for a refused transfer");
    same_bytes(bench, what + ": system memory below 4 GB", 0xffffffc0u, system_before, bench.memory.load(0xffffffc0u, 64));
    check_internal(what, command.direction, internal, std::min<uint32_t>(command.length / 16, 8));
    bench.memory.set_expect_idle(false);
  };

  auto runs = [&](const std::string &what, const tb::DmaCommand &command, uint32_t system, uint32_t internal) {
    uint32_t beats = command.length / 16;
    bench.memory.set_expect_idle(false);
    bench.memory.clear_counters();
    std::vector<uint8_t> before;
    if (command.direction == tb::DMA_FROM_DMEM) before = bench.memory.load(system - 16, 16 * beats + 16);
    uint32_t status = finish_dma(channel, std::nullopt, 40 * static_cast<uint64_t>(beats) + 20000);
    expect_end(channel, what, status, tb::DMA_DONE);
    expect_bursts(bench, what, 0, system, beats, command.direction == tb::DMA_FROM_DMEM);
    if (command.direction == tb::DMA_FROM_DMEM)
      same_bytes(bench, what + ": system memory", system - 16, channel.system.expected(system - 16, before),
                 bench.memory.load(system - 16, 16 * beats + 16));
    check_internal(what, command.direction, internal, beats);
    if (!bench.memory.idle() || bench.memory.offering()) bench.fail(what + ": system memory bus not idle after DONE");
  };

  for (int direction = 0; direction < 4; ++direction) {
    random_timing(bench);
    const std::string tag = "direction " + std::to_string(direction) + ": ";
    const uint32_t size = internal_size[direction];
    const uint32_t internal = size - 16 * 4;

    // five beats from 64 bytes below the top, low bits set, then four
    uint32_t system = 0xffffffc0u;
    tb::DmaCommand command = command_for(direction, system + 0xb, internal - 16 + 0x7, 5);
    refused(tag + "one beat past 4 GB", command, system, internal - 16);
    command = command_for(direction, system + 0xb, internal + 0x7, 4);
    command.length |= 0xf;
    bench.memory.store(system, random_bytes(bench, 64));
    start_dma(channel, command);
    runs(tag + "exact fit at 4 GB", command, system, internal);

    // one beat at the last beat address, then two
    command = command_for(direction, 0xfffffff0u, internal, 2);
    refused(tag + "two beats from the last beat of the space", command, 0xfffffff0u, internal);
    command = command_for(direction, 0xfffffff0u, internal, 1);
    start_dma(channel, command);
    runs(tag + "last beat of the space", command, 0xfffffff0u, internal);

    // the whole internal memory against the top of the space
    const uint32_t beats = size / 16;
    command = command_for(direction, 0u - size + 16, 0, beats);
    refused(tag + "whole memory one beat past 4 GB", command, 0u - size + 16, 0);
    command = command_for(direction, 0u - size, 0, beats);
    start_dma(channel, command);
    runs(tag + "whole memory ending at 4 GB", command, 0u - size, 0);

    // the largest count fails on both sides and reports the internal address
    command = command_for(direction, 0xffff0000u, 0x40, tb::DMA_LENGTH_MASK >> 4);
    refused(tag + "largest count", command, 0x40, 0x40);
    command = command_for(direction, 0xfffffff0u, 0, 0);
    command.length = 0xf;
    bench.memory.set_expect_idle(true);
    expect_end(channel, tag + "zero beats at the last beat address", run_dma(channel, command), tb::DMA_DONE);
    bench.memory.set_expect_idle(false);
  }
}

// CTRL.DMA_RESET in the middle of a read burst and of a write burst, then a transfer started at once
TOP_TEST(dma_soft_reset) {
  bench.host.set_delays(0, 100);
  bench.memory.set_expect_idle(false);
  const uint32_t beats = 128;
  const uint32_t internal = 0x9000;
  std::vector<uint8_t> old = random_bytes(bench, 16 * beats);
  std::vector<uint8_t> source = random_bytes(bench, 16 * beats);
  Channel channel(bench);
  bench.memory.store(0x70000000u, source);
  write_dmem(channel, internal, old);

  for (int round = 0; round < 2; ++round) {
    const bool reading = round == 0;
    const std::string name = reading ? "reset in a read burst" : "reset in a write burst";
    tb::AxiMemory::Timing timing;
    timing.read_gap = 5;
    timing.w_ready_percent = 25;
    timing.write_latency = 10;
    bench.memory.set_timing(timing);
    bench.memory.clear_counters();
    std::vector<uint8_t> system_before = bench.memory.load(0x71000000u, 16 * beats);
    std::vector<uint8_t> dmem_before = read_dmem(bench, internal, 16 * beats);
    if (reading)
      start_dma(channel, {0x70000000u, internal, 16 * beats, tb::DMA_TO_DMEM});
    else
      start_dma(channel, {internal, 0x71000000u, 16 * beats, tb::DMA_FROM_DMEM});

    // stop inside the second burst
    const tb::AxiCounters &counters = bench.memory.counters();
    const uint64_t taken = 17 + bench.random(14);
    bench.tick_until([&] { return (reading ? counters.read_beats : counters.write_beats) == taken; }, 20000,
                     "the middle of the second burst");
    bench.memory.set_drain(true);
    channel.model.host_write(CSR_CTRL, 1u << CTRL_DMA_RESET);
    tb::HostOpPtr reset = bench.host.post_write(CSR_CTRL, 1u << CTRL_DMA_RESET);
    bench.host.wait(reset);
    bench.note(name + ": CTRL.DMA_RESET write answered in cycle " + std::to_string(reset->response_cycle));
    bench.tick(12);
    uint32_t status = channel.read(name + ": STATUS during the DMA soft reset", CSR_STATUS);
    if (!(status & (1u << STATUS_DMA_RESET))) bench.fail(name + ": STATUS.DMA_RESET clear while CTRL.DMA_RESET is 1");
    start_dma(channel, {0x72000000u, 0x100, 16, tb::DMA_TO_DMEM});
    channel.write(CSR_CTRL, 0);

    // the first START of the polling loop that finds the drain over starts the next transfer
    uint32_t dma_status = 0;
    bench.tick_until(
        [&] {
          status = bench.host.read(CSR_STATUS);
          dma_status = bench.host.read(tb::CSR_DMA_STATUS);
          return !(status & (1u << STATUS_DMA_RESET));
        },
        20000, "the end of the drain");
    channel.model.dma_drain_end();
    expect_value(bench, name + ": STATUS after the drain", channel.model.host_read(CSR_STATUS), status);
    expect_value(bench, name + ": DMA_STATUS after the drain", channel.model.host_read(tb::CSR_DMA_STATUS), dma_status);
    if (channel.model.host_read(tb::CSR_DMA_STATUS) != 0)
      bench.fail(name + ": the model reports an outcome after the drain");
    expect_value(bench, name + ": IRQ_STATUS DMA bits after the drain",
                 channel.model.irq_status() & (3u << IRQ_DMA_DONE),
                 bench.host.read(CSR_IRQ_STATUS) & (3u << IRQ_DMA_DONE));
    if (!bench.memory.idle() || bench.memory.offering()) bench.fail(name + ": system memory bus not idle after the drain");
    bench.memory.set_drain(false);
    for (const tb::AxiBurst &burst : bench.memory.bursts()) {
      if (burst.offer_cycle > reset->response_cycle)
        bench.fail(name + ": burst at " + hex(burst.address) + " offered in cycle " + std::to_string(burst.offer_cycle) +
                   ", after CTRL.DMA_RESET was written in cycle " + std::to_string(reset->response_cycle));
      if (burst.finish_cycle == 0) bench.fail(name + ": burst at " + hex(burst.address) + " never finished");
    }
    for (const tb::AxiWriteBeat &beat : bench.memory.write_beats()) {
      if (beat.offer_cycle > reset->response_cycle && beat.strobe != 0) {
        bench.fail(name + ": W beat offered in cycle " + std::to_string(beat.offer_cycle) + " with wstrb " +
                   hex(beat.strobe) + ", after CTRL.DMA_RESET was written in cycle " +
                   std::to_string(reset->response_cycle));
        break;
      }
    }
    bench.note(name + ": " + std::to_string(bench.memory.counters().zero_strobe_beats) + " W beats with wstrb zero, " +
               std::to_string(bench.memory.counters().read_beats) + " R beats");

    // every beat holds either its old or its new data
    std::vector<uint8_t> seen = reading ? read_dmem(bench, internal, 16 * beats) : bench.memory.load(0x71000000u, 16 * beats);
    const std::vector<uint8_t> &was = reading ? dmem_before : system_before;
    const std::vector<uint8_t> &data = reading ? source : dmem_before;
    for (uint32_t beat = 0; beat < beats; ++beat) {
      auto at = [&](const std::vector<uint8_t> &bytes) {
        return std::vector<uint8_t>(bytes.begin() + 16 * beat, bytes.begin() + 16 * beat + 16);
      };
      if (at(seen) != at(was) && at(seen) != at(data)) {
        bench.fail(name + ": beat " + std::to_string(beat) + " holds neither its old nor its new data");
        break;
      }
    }

    // a transfer started right after the drain runs in full
    std::vector<uint8_t> next = random_bytes(bench, 16 * 17);
    bench.memory.store(0x73000ff0u, next);
    expect_end(channel, name + ": next transfer", run_dma(channel, {0x73000ff0u, 0xa000, 16 * 17, tb::DMA_TO_DMEM}),
               tb::DMA_DONE);
    same_bytes(bench, name + ": next transfer", 0xa000, model_dmem(channel.model, 0xa000, 16 * 17),
               read_dmem(bench, 0xa000, 16 * 17));
  }
}

// START placed in the last cycle of the drain, which the held R beat decides, and in the cycles after it
TOP_TEST(dma_reset_first_cycle) {
  bench.host.set_delays(0, 100);
  bench.memory.set_expect_idle(false);
  tb::AxiMemory::Timing timing;
  timing.ar_ready_percent = 100;
  timing.read_latency = 0;
  bench.memory.set_timing(timing);
  Channel channel(bench);

  tb::HostOpPtr probe = bench.host.post_write(CSR_SCRATCH, 1);
  bench.host.wait(probe);
  const uint64_t latency = probe->response_cycle - (probe->accept_cycle - 1);

  // the gap counts cycles from the last R beat to the cycle the START write takes effect
  for (int gap = 0; gap < 4; ++gap) {
    const bool accepted = gap >= 2;
    const std::string name = "START " + std::to_string(gap) + " cycles after the last R beat of the drain";
    const uint32_t source = 0x74000000u + 16 * static_cast<uint32_t>(gap);
    std::vector<uint8_t> next = random_bytes(bench, 16);
    bench.memory.store(source, next);
    write_dmem(channel, 0xb000, std::vector<uint8_t>(16, 0));
    write_dmem(channel, 0xc000, std::vector<uint8_t>(16, 0));

    // one beat held in system memory keeps the drain running after CTRL.DMA_RESET is cleared
    bench.memory.clear_counters();
    bench.memory.hold_reads_until(UINT64_MAX);
    start_dma(channel, {0x75000000u, 0xc000, 16, tb::DMA_TO_DMEM});
    bench.tick_until([&] { return bench.memory.counters().read_bursts == 1; }, 2000, "the AR of the held beat");
    bench.memory.set_drain(true);
    channel.write(CSR_CTRL, 1u << CTRL_DMA_RESET);
    bench.tick(5);
    channel.write(CSR_CTRL, 0);
    bench.tick(10);
    if (!(channel.read(name + ": STATUS during the drain", CSR_STATUS) & (1u << STATUS_DMA_RESET)))
      bench.fail(name + ": STATUS.DMA_RESET clear with a read burst outstanding");
    program_dma(channel, {source, 0xb000, 16, tb::DMA_TO_DMEM});

    const uint64_t handshake = bench.cycle() + 4;
    const uint64_t effect = handshake + latency - 1;
    const uint64_t last_beat = effect - static_cast<uint64_t>(gap);
    // The model has no bus timing, so it is told that the drain ended before a START that the drain table accepts.
    if (accepted) channel.model.dma_drain_end();
    channel.model.host_write(tb::CSR_DMA_CTRL, tb::dma_ctrl(tb::DMA_TO_DMEM));
    tb::HostOpPtr start = bench.host.post_write(tb::CSR_DMA_CTRL, tb::dma_ctrl(tb::DMA_TO_DMEM));
    start->not_before = handshake;
    bench.memory.hold_reads_until(last_beat);
    bench.host.wait(start);
    bench.tick(4);
    const std::vector<tb::AxiBurst> &bursts = bench.memory.bursts();
    if (start->accept_cycle - 1 != handshake || start->response_cycle - 1 != effect || bursts.empty() ||
        bursts.front().finish_cycle != last_beat)
      bench.fail(name + ": START or R beat not placed at the planned cycles");

    uint32_t status = wait_dma(bench);
    channel.model.dma_drain_end();
    channel.model.dma_transfer(channel.system);
    bench.memory.set_drain(false);
    bench.note(name + ": " + (status & tb::DMA_DONE ? "accepted" : "ignored"));
    if (accepted) {
      expect_end(channel, name, status, tb::DMA_DONE);
    } else {
      if (channel.model.host_read(tb::CSR_DMA_STATUS) != 0) bench.fail(name + ": the model reports an ignored START");
      expect_value(bench, name + ": DMA_STATUS", channel.model.host_read(tb::CSR_DMA_STATUS), status);
    }
    same_bytes(bench, name, 0xb000, model_dmem(channel.model, 0xb000, 16), read_dmem(bench, 0xb000, 16));
    same_bytes(bench, name + ": held beat discarded", 0xc000, model_dmem(channel.model, 0xc000, 16),
               read_dmem(bench, 0xc000, 16));
    channel.write(CSR_IRQ_STATUS, 0xff);
  }
  bench.memory.hold_reads_until(0);
}

// Random DMA transfers into and out of data memory beside a program of loads, stores and atomics. The run must take
// the same cycles as without the traffic, and every wait must stay within its bound.
TOP_TEST(dma_traffic_program) {
  const uint32_t vbytes = 2 * static_cast<uint32_t>(bench.config().lanes);
  const uint32_t plain = 0x1000;
  const uint32_t vectors = 0x2000;
  const uint32_t sync = SYNC_BASE + 0x100;
  bench.host.set_delays(1, 90);

  Program program;
  load_constant(program, 1, plain);
  load_constant(program, 2, vectors);
  load_constant(program, 3, sync);
  program.add(s_li(6, 5), v_bcasti(1, 0x1234));
  program.add(0, v_bcasti(2, 0x0f0f));
  uint32_t loop_at = program.add();
  program.nops(2);
  program.add(s_lw(5, 1, 0), v_add(1, 1, 2));
  program.add(s_sw(6, 1, 8));
  program.add(s_vld(3, 2, 0));
  program.add(s_vst(1, 2, static_cast<int32_t>(vbytes)));
  program.add(s_lws(7, 3, 0));
  program.add(s_sws(6, 3, 8));
  program.add(s_tas(8, 3, 16));
  program.add(s_faa(9, 3, 6, 24));
  program.add(s_addi(6, 6, 3));
  program.add(s_lw(10, 1, 8));
  program.nops(3);
  uint32_t end = program.add(s_vld(4, 2, static_cast<int32_t>(vbytes)));
  program.set_scalar(loop_at, s_loop(120, end));
  program.nops(L_AT + 2);
  program.add(s_halt());

  Scenario scenario = make_scenario("dma_traffic_program", program);
  for (uint32_t address : {plain, plain + 8, sync, sync + 8, sync + 16, sync + 24}) {
    scenario.setup.push_back({HOST_DMEM_BASE + address, static_cast<uint32_t>(bench.rng()())});
    scenario.memory_reads.push_back(address);
  }
  for (uint32_t offset = 0; offset < 2 * vbytes; offset += 4) {
    scenario.setup.push_back({HOST_DMEM_BASE + vectors + offset, static_cast<uint32_t>(bench.rng()())});
    scenario.memory_reads.push_back(vectors + offset);
  }
  scenario.check_access_latency = true;
  scenario.cycle_limit = 40000;

  tb::Observed quiet = tb::run_and_compare_observed(bench, scenario, nullptr);
  if (tb::model_only) return;

  // beats beside the core's words in the same banks and in the window
  tb::DmaTraffic traffic(bench, 0x40000000u);
  traffic.own(0x6000, 0x6800);
  traffic.own(plain + 0x40, plain + 0x100);
  traffic.own(SYNC_BASE + 0x400, SYNC_BASE + 0x600);
  random_timing(bench);
  traffic.initialize();
  scenario.launch = [&traffic](Bench &b) {
    traffic.start(100);
    b.start(0);
  };
  tb::Observed busy = tb::run_and_compare_observed(bench, scenario, nullptr);
  traffic.stop();
  traffic.verify();
  bench.note(traffic.summary());
  if (traffic.transfers() < 5) bench.fail("fewer than five DMA transfers ran beside the program");

  auto span = [](const tb::Observed &observed) {
    return observed.issues.empty() ? 0 : observed.issues.back().cycle - observed.issues.front().cycle;
  };
  if (span(quiet) != span(busy))
    bench.fail("the program took " + std::to_string(span(busy)) + " cycles under DMA traffic and " +
               std::to_string(span(quiet)) + " without");

  // waits at the arbiter ports against the bounds of the data-memory chapter
  static const uint32_t core_bounds[tb::DMEM_KINDS] = {7, 6, 15, 14, 18};
  static const uint32_t dma_bounds[tb::DMEM_KINDS] = {7, 6, 19, 18, 0};
  const tb::DmemWaits &waits = bench.trace.dmem_waits;
  std::ostringstream figures;
  for (int requester : {tb::DMEM_CORE, tb::DMEM_DMA}) {
    const uint32_t *bounds = requester == tb::DMEM_DMA ? dma_bounds : core_bounds;
    for (int kind = 0; kind < tb::DMEM_KINDS; ++kind) {
      if (waits.count[requester][kind] == 0) continue;
      figures << " " << requester << "/" << kind << "=" << waits.longest[requester][kind];
      if (waits.longest[requester][kind] > bounds[kind])
        bench.fail("requester " + std::to_string(requester) + " kind " + std::to_string(kind) + " waited " +
                   std::to_string(waits.longest[requester][kind]) + " cycles, the bound is " +
                   std::to_string(bounds[kind]));
    }
  }
  bench.note("longest waits (requester/kind=cycles):" + figures.str());
  for (int kind : {tb::DMEM_READ, tb::DMEM_WRITE, tb::DMEM_SYNC_READ, tb::DMEM_SYNC_WRITE})
    if (waits.count[tb::DMEM_DMA][kind] == 0)
      bench.fail("the wait probe saw no DMA request of kind " + std::to_string(kind) + " during the run");
}

}  // namespace top
}  // namespace fbd
