#include "selftest.h"

namespace selftest {

using namespace fbd::enc;
namespace dma = fbd::dma;

namespace {

fbd::Config with_memory() {
  fbd::Config memory_config = config;
  memory_config.has_data_memory = true;
  return memory_config;
}

uint8_t pattern(uint32_t address) { return static_cast<uint8_t>((address * 7) ^ (address >> 8)); }

std::vector<uint8_t> counting(size_t count, uint8_t first) {
  std::vector<uint8_t> bytes(count);
  for (size_t index = 0; index < count; ++index) bytes[index] = static_cast<uint8_t>(first + 3 * index);
  return bytes;
}

void program(fbd::Model &model, uint32_t source, uint32_t destination, uint32_t length) {
  model.host_write(dma::CSR_SRC, source);
  model.host_write(dma::CSR_DST, destination);
  model.host_write(dma::CSR_LENGTH, length);
}

void start(fbd::Model &model, uint32_t source, uint32_t destination, uint32_t length, int direction) {
  program(model, source, destination, length);
  model.host_write(dma::CSR_CTRL, dma::START | (static_cast<uint32_t>(direction) << 1));
}

uint32_t word_at(const std::vector<uint8_t> &bytes, size_t offset) {
  return static_cast<uint32_t>(bytes[offset]) | (static_cast<uint32_t>(bytes[offset + 1]) << 8) |
         (static_cast<uint32_t>(bytes[offset + 2]) << 16) | (static_cast<uint32_t>(bytes[offset + 3]) << 24);
}

uint32_t status(fbd::Model &model) { return model.host_read(dma::CSR_STATUS); }

uint32_t dmem_word(fbd::Model &model, uint32_t address) { return model.host_read(HOST_DMEM_BASE + address); }

void clear_events(fbd::Model &model) {
  model.host_write(CSR_IRQ_STATUS, 0xff);
  model.host_write(CSR_ERROR_STATUS, 0xf);
}

void burst_split() {
  auto split = dma::bursts(0x10000fc0u, 40);
  check(split.size() == 4 && split[0].second == 4 && split[1].second == 16 && split[2].second == 16 &&
            split[3].second == 4 && split[1].first == 0x10001000u,
        "dma bursts of 40 beats from 0x10000fc0 are 4, 16, 16 and 4");
  split = dma::bursts(0xffffffe0u, 3);
  check(split.size() == 2 && split[0].second == 2 && split[1].first == 0 && split[1].second == 1,
        "dma bursts wrap at 4 GB");
}

void registers() {
  fbd::Model model(with_memory());
  for (uint32_t offset = dma::CSR_SRC; offset <= dma::CSR_ERROR_ADDR; offset += 4)
    expect_eq(model.host_read(offset), 0u, "dma register reset value");
  check(!model.host_error(), "dma registers are mapped");

  program(model, 0xffffffffu, 0x1234567fu, 0xffffffffu);
  expect_eq(model.host_read(dma::CSR_SRC), 0xffffffffu, "DMA_SRC keeps its low bits");
  expect_eq(model.host_read(dma::CSR_DST), 0x1234567fu, "DMA_DST keeps its low bits");
  expect_eq(model.host_read(dma::CSR_LENGTH), 0x1fffffu, "DMA_LENGTH holds 21 bits");
  model.host_write(dma::CSR_CTRL, 0xfffffffeu);
  expect_eq(model.host_read(dma::CSR_CTRL), 0x6u, "DMA_CTRL holds DIRECTION only");
  model.host_write(dma::CSR_LENGTH, 0xabcdef01u, 0x2);
  expect_eq(model.host_read(dma::CSR_LENGTH), 0x1fefffu, "DMA_LENGTH byte strobe");

  model.host_write(dma::CSR_STATUS, 0xffffffffu);
  check(model.host_error(), "DMA_STATUS write answers SLVERR");
  model.host_write(dma::CSR_ERROR_ADDR, 0xffffffffu);
  check(model.host_error(), "DMA_ERROR_ADDR write answers SLVERR");
  expect_eq(status(model), 0u, "DMA_STATUS unchanged by a write");
  model.host_write(0x098, 1);
  check(model.host_error(), "offset 0x098 is unmapped");
}

void into_dmem() {
  fbd::Model model(with_memory());
  fbd::SystemImage system(pattern);
  std::vector<uint8_t> source = counting(16 * 17, 5);
  system.store(0x10000f00u, source);
  model.host_write(HOST_DMEM_BASE + 0x1000 - 4, 0x11111111);
  model.host_write(HOST_DMEM_BASE + 0x1000 + 16 * 17, 0x22222222);

  start(model, 0x10000f0fu, 0x100fu, 16 * 17 + 0xf, dma::TO_DMEM);
  expect_eq(status(model), dma::BUSY, "BUSY alone after START");
  check(model.dma_transfer(system), "running transfer is applied");
  expect_eq(status(model), dma::DONE, "DONE after 17 beats into the data memory");
  check(!model.dma_transfer(system), "no second transfer without START");

  bool same = true;
  for (uint32_t offset = 0; offset < 16 * 17; offset += 4)
    same = same && dmem_word(model, 0x1000 + offset) == word_at(source, offset);
  check(same, "17 beats land in the data memory, low address bits ignored");
  expect_eq(dmem_word(model, 0x1000 - 4), 0x11111111u, "word below the transfer kept");
  expect_eq(dmem_word(model, 0x1000 + 16 * 17), 0x22222222u, "word above the transfer kept");
  expect_eq(model.irq_status() & (3u << IRQ_DMA_DONE), 1u << IRQ_DMA_DONE, "IRQ_STATUS DMA_DONE");
  expect_eq(model.error_status(), 0u, "no error status after a clean transfer");
}

void out_of_dmem() {
  fbd::Model model(with_memory());
  fbd::SystemImage system(pattern);
  for (uint32_t offset = 0; offset < 16 * 40; offset += 4)
    model.host_write(HOST_DMEM_BASE + 0x4000 + offset, 0xa0000000u + offset);

  start(model, 0x4000, 0xfffff000u - 16 * 20, 16 * 40, dma::FROM_DMEM);
  model.dma_transfer(system);
  expect_eq(status(model), dma::DONE, "DONE after 40 beats out of the data memory");
  std::vector<uint8_t> seen = system.load(0xfffff000u - 16 * 20, 16 * 40);
  bool same = true;
  for (uint32_t offset = 0; offset < 16 * 40; offset += 4) same = same && word_at(seen, offset) == 0xa0000000u + offset;
  check(same, "40 beats written to system memory across the top of the address space");
  check(!system.written(0xfffff000u - 16 * 21) && !system.written(0xfffff000u + 16 * 20), "nothing written outside");
}

void into_imem_and_run() {
  fbd::Model model(with_memory());
  fbd::SystemImage system(pattern);
  std::vector<uint32_t> words;
  for (uint32_t index = 0; index < 8; ++index) {
    Bundle b = bundle(index == 1 ? s_li(2, 9) : index == 6 ? s_halt() : 0);
    words.insert(words.end(), b.word, b.word + 4);
  }
  std::vector<uint8_t> bytes;
  for (uint32_t word : words)
    for (int k = 0; k < 4; ++k) bytes.push_back(static_cast<uint8_t>(word >> (8 * k)));
  system.store(0x20000ff0u, bytes);

  start(model, 0x20000ff0u, 16 * 100, 16 * 8, dma::TO_IMEM);
  model.host_write(CSR_START_PC, 100);
  model.host_write(CSR_CTRL, 1u << CTRL_RUN);
  check(model.halted(), "run command ignored while a transfer into the instruction memory is busy");
  model.dma_transfer(system);
  expect_eq(status(model), dma::DONE, "DONE after a program load");
  bool same = true;
  for (uint32_t index = 0; index < words.size(); ++index)
    same = same && model.host_read(HOST_IMEM_BASE + 16 * 100 + 4 * index) == words[index];
  check(same, "program load lands in the instruction memory");
  model.host_write(CSR_CTRL, 1u << CTRL_RUN);
  check(!model.halted(), "run command taken after the load");
  model.run_until(1000);
  expect_eq(model.sreg(2), 9u, "loaded program runs");

  // a transfer into the data memory does not hold the run command back
  fbd::Model other(with_memory());
  other.write_bundle(0, bundle(s_halt()));
  start(other, 0x1000, 0x2000, 16, dma::TO_DMEM);
  other.host_write(CSR_CTRL, 1u << CTRL_RUN);
  check(!other.halted(), "run command taken during a transfer into the data memory");
}

void into_shadow_bank() {
  fbd::Model model(with_memory());
  fbd::SystemImage system(pattern);
  start(model, 0x7ffff800u, 0x200, 16 * 3, dma::TO_GAMMA);
  model.dma_transfer(system);
  expect_eq(status(model), dma::DONE, "DONE after a shadow bank load");
  int shadow = 1 - model.pixel().active_bank();
  bool same = true;
  for (uint32_t word = 0; word < 12; ++word) {
    uint32_t window_word = 0x200 / 4 + word;
    uint32_t value = word_at(system.load(0x7ffff800u + 4 * word, 4), 0);
    const fbd::GammaTable &table = model.pixel().table(shadow, static_cast<int>((window_word >> 7) & 3));
    same = same && table.base[window_word & 0x7f] == (value & 0xffff) &&
           static_cast<uint16_t>(table.slope[window_word & 0x7f]) == (value >> 16);
  }
  check(same, "shadow bank words in address order");
}

void start_checks() {
  fbd::Model model(with_memory());
  fbd::SystemImage system(pattern);

  // range, one beat past the end of each memory, then the exact fit
  const uint32_t sizes[4] = {dma::IMEM_BYTES, DMEM_BYTES, dma::GAMMA_BYTES, DMEM_BYTES};
  for (int direction = 0; direction < 4; ++direction) {
    uint32_t past = sizes[direction] - 16 * 4;
    bool out = direction == dma::FROM_DMEM;
    start(model, out ? past : 0x33330000u, out ? 0x33330000u : past, 16 * 5, direction);
    expect_eq(status(model), dma::ERROR | (3u << dma::KIND_SHIFT), "RANGE one beat past the end");
    expect_eq(model.host_read(dma::CSR_ERROR_ADDR), past, "RANGE error address");
    expect_eq(model.irq_status() & (3u << IRQ_DMA_DONE), 1u << IRQ_DMA_ERROR, "IRQ_STATUS DMA_ERROR on RANGE");
    expect_eq(model.error_status(), 0u, "RANGE sets no error status");
    clear_events(model);
    start(model, out ? past - 16 + 0xf : 0x33330000u, out ? 0x33330000u : past - 16 + 0xf, 16 * 5 + 0xf, direction);
    check(model.dma_busy(), "exact fit starts");
    model.dma_transfer(system);
    expect_eq(status(model), dma::DONE, "exact fit ends as done");
    expect_eq(model.host_read(dma::CSR_ERROR_ADDR), 0u, "DMA_ERROR_ADDR cleared by START");
    clear_events(model);
  }
  start(model, 0, 0xfffffff0u, 16 * 2, dma::TO_DMEM);
  expect_eq(status(model), dma::ERROR | (3u << dma::KIND_SHIFT), "RANGE with the end past 4 GB");
  clear_events(model);

  // system range, one beat past 4 GB and the exact fit, in each direction
  for (int direction = 0; direction < 4; ++direction) {
    bool out = direction == dma::FROM_DMEM;
    uint32_t top = 0xffffffc0u;
    start(model, out ? 0x40 : top + 0x7, out ? top + 0x7 : 0x40, 16 * 5, direction);
    expect_eq(status(model), dma::ERROR | (3u << dma::KIND_SHIFT), "system RANGE one beat past 4 GB");
    expect_eq(model.host_read(dma::CSR_ERROR_ADDR), top, "system RANGE error address is the beat-aligned address");
    expect_eq(model.irq_status() & (3u << IRQ_DMA_DONE), 1u << IRQ_DMA_ERROR, "IRQ_STATUS DMA_ERROR on system RANGE");
    expect_eq(model.error_status(), 0u, "system RANGE sets no error status");
    clear_events(model);
    start(model, out ? 0x40 : top + 0x7, out ? top + 0x7 : 0x40, 16 * 4 + 0xf, direction);
    check(model.dma_busy(), "system range ending at 4 GB starts");
    model.dma_transfer(system);
    expect_eq(status(model), dma::DONE, "system range ending at 4 GB ends as done");
    clear_events(model);
  }
  bool written = true;
  for (uint32_t beat = 0; beat < 4; ++beat) written = written && system.written(0xffffffc0u + 16 * beat);
  check(written && !system.written(0), "exact fit out of the data memory writes the last four beats below 4 GB");

  // the internal range is checked first
  start(model, 0xfffffff0u, DMEM_BYTES - 16, 16 * 2, dma::TO_DMEM);
  expect_eq(model.host_read(dma::CSR_ERROR_ADDR), DMEM_BYTES - 16, "internal RANGE reported before system RANGE");
  clear_events(model);
  start(model, 0xffff0000u, 0x100, 16 * 0x1ffff, dma::TO_DMEM);
  expect_eq(model.host_read(dma::CSR_ERROR_ADDR), 0x100u, "largest count fails the internal range first");
  clear_events(model);
  start(model, 0u - DMEM_BYTES + 16, 0, DMEM_BYTES, dma::TO_DMEM);
  expect_eq(status(model), dma::ERROR | (3u << dma::KIND_SHIFT), "whole data memory one beat past 4 GB");
  expect_eq(model.host_read(dma::CSR_ERROR_ADDR), 0u - DMEM_BYTES + 16, "whole data memory system error address");
  clear_events(model);
  start(model, 0u - DMEM_BYTES, 0, DMEM_BYTES, dma::TO_DMEM);
  check(model.dma_busy(), "whole data memory ending at 4 GB starts");
  model.dma_transfer(system);
  expect_eq(status(model), dma::DONE, "whole data memory ending at 4 GB ends as done");
  clear_events(model);

  start(model, 0x44440000u, 0x100, 0xf, dma::TO_DMEM);
  expect_eq(status(model), dma::DONE, "zero beats end as done");
  expect_eq(model.irq_status() & (3u << IRQ_DMA_DONE), 1u << IRQ_DMA_DONE, "IRQ_STATUS DMA_DONE on zero beats");
  clear_events(model);

  // halt check with the core running, then in its soft reset
  model.write_bundle(0, bundle(s_wff()));
  model.host_write(CSR_START_PC, 0);
  model.host_write(CSR_CTRL, 1u << CTRL_RUN);
  start(model, 0x44440000u, 0x100, 16 * 4, dma::TO_IMEM);
  expect_eq(status(model), dma::ERROR | (2u << dma::KIND_SHIFT), "HALT with the core running");
  expect_eq(model.host_read(dma::CSR_ERROR_ADDR), 0u, "HALT error address");
  expect_eq(model.irq_status() & (3u << IRQ_DMA_DONE), 1u << IRQ_DMA_ERROR, "IRQ_STATUS DMA_ERROR on HALT");
  model.host_write(CSR_CTRL, 1u << CTRL_HALT);
  model.host_write(CSR_CTRL, 1u << CTRL_CORE_RESET);
  start(model, 0x44440000u, 0x100, 16 * 4, dma::TO_IMEM);
  expect_eq(status(model), dma::ERROR | (2u << dma::KIND_SHIFT), "HALT during the core soft reset");
  model.host_write(CSR_CTRL, 0);
  start(model, 0x44440000u, 0x100, 16 * 4, dma::TO_IMEM);
  expect_eq(status(model), dma::BUSY, "program load starts with the core halted");

  // a START while busy is dropped with its direction
  start(model, 0x8000, 0x22220000u, 16 * 4, dma::FROM_DMEM);
  expect_eq(model.host_read(dma::CSR_CTRL), static_cast<uint32_t>(dma::TO_IMEM) << 1, "ignored START keeps DIRECTION");
  expect_eq(model.host_read(dma::CSR_SRC), 0x8000u, "channel registers written while busy");
  model.dma_transfer(system);
  expect_eq(status(model), dma::DONE, "first transfer ends");
  expect_eq(model.host_read(HOST_IMEM_BASE + 0x100), word_at(system.load(0x44440000u, 4), 0),
            "first transfer wrote its own destination");
}

void error_responses() {
  fbd::Model model(with_memory());
  fbd::SystemImage system(pattern);
  for (uint32_t offset = 0; offset < 16 * 40; offset += 4)
    model.host_write(HOST_DMEM_BASE + 0x5000 + offset, 0x5a5a5a5a);

  start(model, 0x40000f00u, 0x5000, 16 * 40, dma::TO_DMEM);
  model.dma_transfer(system, 0x40000f00u + 16 * 21 + 4);
  expect_eq(status(model), dma::ERROR | (1u << dma::KIND_SHIFT), "read error response");
  expect_eq(model.host_read(dma::CSR_ERROR_ADDR), 0x40000f00u + 16 * 21, "read error address is the failing beat");
  expect_eq(model.error_status(), 1u << ERROR_DMA_RESPONSE, "ERROR_STATUS.DMA_RESPONSE");
  expect_eq(dmem_word(model, 0x5000 + 16 * 20), word_at(system.load(0x40000f00u + 16 * 20, 4), 0),
            "beat before the failing one written");
  expect_eq(dmem_word(model, 0x5000 + 16 * 21), 0x5a5a5a5au, "failing beat not written");
  expect_eq(dmem_word(model, 0x5000 + 16 * 39), 0x5a5a5a5au, "later beats not written");
  clear_events(model);

  auto split = dma::bursts(0x50000f80u, 40);
  start(model, 0x5000, 0x50000f80u, 16 * 40, dma::FROM_DMEM);
  model.dma_transfer(system, split[1].first + 16);
  expect_eq(status(model), dma::ERROR | dma::ERROR_WRITE | (1u << dma::KIND_SHIFT), "write error response");
  expect_eq(model.host_read(dma::CSR_ERROR_ADDR), split[1].first, "write error address is the failing burst");
  check(system.written(split[0].first) && system.written(split[0].first + 16 * (split[0].second - 1)),
        "burst before the failing one written");
  check(!system.written(split[1].first) && !system.written(split[2].first), "failing and later bursts not written");
  clear_events(model);

  start(model, 0x5000, 0x60000000u, 16, dma::FROM_DMEM);
  model.dma_transfer(system);
  expect_eq(status(model), dma::DONE, "clean transfer after errors clears the error fields");
  expect_eq(model.host_read(dma::CSR_ERROR_ADDR), 0u, "error address cleared after errors");
}

void soft_reset() {
  fbd::Model model(with_memory());
  fbd::SystemImage system(pattern);
  model.host_write(HOST_DMEM_BASE + 0x9000, 0x77777777);

  // idle: the clearing write ends the reset
  model.host_write(CSR_CTRL, 1u << CTRL_DMA_RESET);
  expect_eq(model.host_read(CSR_STATUS) & (1u << STATUS_DMA_RESET), 1u << STATUS_DMA_RESET, "STATUS[3] while held");
  expect_eq(model.host_read(CSR_CTRL), 1u << CTRL_DMA_RESET, "CTRL.DMA_RESET reads back");
  start(model, 0x70000000u, 0x9000, 16, dma::TO_DMEM);
  expect_eq(status(model), 0u, "START ignored while CTRL.DMA_RESET is 1");
  model.host_write(CSR_CTRL, 0);
  expect_eq(model.host_read(CSR_STATUS) & (1u << STATUS_DMA_RESET), 0u, "idle reset ends with the clearing write");

  // a stopped transfer drains until its traffic has settled
  start(model, 0x70000000u, 0x9000, 16 * 128, dma::TO_DMEM);
  model.host_write(CSR_CTRL, 1u << CTRL_DMA_RESET);
  expect_eq(status(model), dma::BUSY, "BUSY held by the drain");
  start(model, 0x72000000u, 0x100, 16, dma::TO_DMEM);
  model.host_write(CSR_CTRL, 0);
  expect_eq(model.host_read(CSR_STATUS) & (1u << STATUS_DMA_RESET), 1u << STATUS_DMA_RESET,
            "STATUS[3] during the drain");
  start(model, 0x72000000u, 0x100, 16, dma::TO_DMEM);
  expect_eq(status(model), dma::BUSY, "START ignored during the drain");
  check(!model.dma_transfer(system), "stopped transfer cannot be applied");
  model.dma_drain_end();
  expect_eq(model.host_read(CSR_STATUS) & (1u << STATUS_DMA_RESET), 0u, "STATUS[3] falls at the end of the drain");
  expect_eq(status(model), 0u, "stopped transfer ends with neither DONE nor ERROR");
  expect_eq(model.irq_status() & (3u << IRQ_DMA_DONE), 0u, "no DMA interrupt for a stopped transfer");
  expect_eq(dmem_word(model, 0x9000), 0x77777777u, "stopped transfer leaves the model's data memory");

  // traffic that settles while the bit is held lets the clearing write end the drain
  start(model, 0x70000000u, 0x9000, 16 * 128, dma::TO_DMEM);
  model.host_write(CSR_CTRL, 1u << CTRL_DMA_RESET);
  model.dma_drain_end();
  expect_eq(status(model), dma::BUSY, "BUSY while CTRL.DMA_RESET is 1");
  model.host_write(CSR_CTRL, 0);
  expect_eq(status(model), 0u, "clearing write ends a settled drain");
  start(model, 0x72000000u, 0x100, 16, dma::TO_DMEM);
  model.dma_transfer(system);
  expect_eq(status(model), dma::DONE, "transfer after the drain runs");

  // a drained program load no longer holds the run command
  model.write_bundle(0, bundle(s_halt()));
  start(model, 0x70000000u, 0, 16 * 8, dma::TO_IMEM);
  model.host_write(CSR_CTRL, 1u << CTRL_DMA_RESET);
  model.host_write(CSR_CTRL, 0);
  model.host_write(CSR_CTRL, 1u << CTRL_RUN);
  check(model.halted(), "run ignored during the drain of a program load");
  model.dma_drain_end();
  model.host_write(CSR_CTRL, 1u << CTRL_RUN);
  check(!model.halted(), "run taken after the drain");
}

}  // namespace

void test_dma() {
  burst_split();
  registers();
  into_dmem();
  out_of_dmem();
  into_imem_and_run();
  into_shadow_bank();
  start_checks();
  error_responses();
  soft_reset();
}

}  // namespace selftest
