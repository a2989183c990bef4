#include "selftest.h"

namespace selftest {

using namespace fbd::enc;

namespace {

fbd::Config with_memory() {
  fbd::Config memory_config = config;
  memory_config.has_data_memory = true;
  return memory_config;
}

void store_then_load() {
  Bench b(with_memory());
  b.put(0, s_li(2, 0x200));
  b.put(1, s_li(3, 0x1234));
  b.put(2, s_sw(3, 2));
  b.put(3, s_lw(4, 2));
  b.put(10, s_addi(6, 4, 0));
  b.put(11, s_addi(5, 4, 0));
  b.put(12, s_halt());
  b.go();
  const fbd::Model &m = b.model;
  expect_eq(m.cause(), CAUSE_NONE, "memory run has no error");
  expect_eq(m.sreg(5), 0x1234u, "load result at L_LD");
  expect_eq(m.sreg(6), 0u, "load result not seen one cycle earlier");
  check(m.issues().size() > 3 && m.issues()[3].cycle == 9 && m.issues()[3].port_stall_cycles == 6,
        "load waits for the store interval");
  expect_eq(m.cycle(), 19u, "memory run cycles");
  expect_eq(b.model.host_read(HOST_DMEM_BASE + 0x200), 0x1234u, "host sees the store");
}

void vector_round_trip() {
  Bench b(with_memory());
  b.put(0, s_li(2, 0x400), v_bcasti(1, 0x5a5a));
  b.put(2, s_vst(1, 2, 0x40, AMODE_POSTINC));
  b.put(9, s_vld(2, 2, -0x40));
  b.put(17, s_halt());
  b.go();
  expect_lanes(b.model.vreg(2), splat(0x5a5a), "vld after vst");
  expect_eq(b.model.host_read(HOST_DMEM_BASE + 0x400), 0x5a5a5a5au, "vector in memory");
  expect_eq(b.model.sreg(2), 0x440u, "vst post-increment");
  expect_eq(b.model.cause(), CAUSE_NONE, "vector round trip no error");
}

void atomics() {
  Bench b(with_memory());
  b.put(0, s_lui(2, 1));
  b.put(1, s_ori(2, 2, 0xf000));
  b.put(2, s_li(3, 5));
  b.put(3, s_faa(4, 2, 3));
  b.put(23, s_tas(5, 2));
  b.put(24, s_halt());
  b.go();
  expect_eq(b.model.sreg(4), 0u, "faa returns the old word");
  expect_eq(b.model.sreg(5), 5u, "tas returns the sum");
  expect_eq(b.model.host_read(HOST_DMEM_BASE + SYNC_BASE), 1u, "tas writes 1");
  expect_eq(b.model.cause(), CAUSE_NONE, "atomics no error");
}

void host_windows() {
  Bench b(with_memory());
  fbd::Model &m = b.model;
  expect_eq(m.host_read(CSR_HOST_FAA_ADDEND), 0u, "addend resets to 0");
  check(!m.host_error(), "addend mapped with the data memory");
  m.host_write(HOST_DMEM_BASE + SYNC_BASE + 8, 40);
  m.host_write(CSR_HOST_FAA_ADDEND, 3);
  expect_eq(m.host_read(HOST_FAA_BASE + 8), 40u, "host faa returns the old word");
  expect_eq(m.host_read(HOST_DMEM_BASE + SYNC_BASE + 8), 43u, "host faa adds the addend");
  expect_eq(m.host_read(HOST_TAS_BASE + 8), 43u, "host tas returns the old word");
  expect_eq(m.host_read(HOST_DMEM_BASE + SYNC_BASE + 8), 1u, "host tas writes 1");
  m.host_write(HOST_TAS_BASE + 8, 7);
  check(m.host_error(), "write to the tas alias refused");
  m.host_write(HOST_FAA_BASE + 0xffc, 7);
  check(m.host_error(), "write to the faa alias refused");
  m.host_write(HOST_DMEM_BASE + 0x100, 0x11223344);
  m.host_write(HOST_DMEM_BASE + 0x100, 0xffffffff, 0x3);
  check(m.host_error(), "partial write to the data memory refused");
  expect_eq(m.host_read(HOST_DMEM_BASE + 0x100), 0x11223344u, "refused write has no effect");

  Bench without;
  without.model.host_read(CSR_HOST_FAA_ADDEND);
  check(without.model.host_error(), "addend unmapped without the data memory");
  without.model.host_read(HOST_TAS_BASE);
  check(without.model.host_error(), "tas alias unmapped without the data memory");
}

// a store whose response is dropped by a core soft reset still reaches the memory
void core_reset_store() {
  Bench b(with_memory());
  b.put(0, s_li(2, 0x300));
  b.put(1, s_li(3, 0x77));
  b.put(2, s_sw(3, 2));
  b.put(20, s_halt());
  b.model.host_write(CSR_START_PC, 0);
  b.model.run();
  for (int cycle = 0; cycle < 4; ++cycle) b.model.step();
  b.model.host_write(CSR_CTRL, 1u << CTRL_CORE_RESET);
  b.model.host_write(CSR_CTRL, 0);
  expect_eq(b.model.host_read(HOST_DMEM_BASE + 0x300), 0x77u, "store finished across a core reset");
}

}  // namespace

void test_memory() {
  store_then_load();
  vector_round_trip();
  atomics();
  host_windows();
  core_reset_store();
}

}  // namespace selftest
