#include "selftest.h"

namespace selftest {

using namespace fbd::enc;
using State = fbd::Model::State;

namespace {

void alu_registers() {
  Bench b;
  b.put(0, s_li(1, 5));
  b.put(1, s_li(2, -3));
  b.put(2, s_li(5, 33));
  b.put(3, s_add(3, 1, 2));
  b.put(4, s_sub(4, 1, 2));
  b.put(5, s_and(6, 1, 2));
  b.put(6, s_or(7, 1, 2));
  b.put(7, s_xor(8, 1, 2));
  b.put(8, s_sll(9, 1, 5));
  b.put(9, s_srl(10, 2, 5));
  b.put(10, s_sra(11, 2, 5));
  b.put(11, s_slt(12, 2, 1));
  b.put(12, s_sltu(13, 2, 1));
  b.put(13, s_min(14, 1, 2));
  b.put(14, s_max(15, 1, 2));
  b.put(15, s_halt());
  check(b.go() == State::Halted, "alu halts");
  const fbd::Model &m = b.model;
  expect_eq(m.sreg(3), 2u, "add");
  expect_eq(m.sreg(4), 8u, "sub");
  expect_eq(m.sreg(6), 5u, "and");
  expect_eq(m.sreg(7), 0xfffffffdu, "or");
  expect_eq(m.sreg(8), 0xfffffff8u, "xor");
  expect_eq(m.sreg(9), 10u, "sll uses rb[4:0]");
  expect_eq(m.sreg(10), 0x7ffffffeu, "srl");
  expect_eq(m.sreg(11), 0xfffffffeu, "sra");
  expect_eq(m.sreg(12), 1u, "slt signed");
  expect_eq(m.sreg(13), 0u, "sltu unsigned");
  expect_eq(m.sreg(14), 0xfffffffdu, "min signed");
  expect_eq(m.sreg(15), 5u, "max signed");
  expect_eq(m.cause(), CAUSE_NONE, "alu no error");
  expect_eq(m.cycle(), 16u, "alu one cycle per bundle");
  expect_eq(b.model.host_read(CSR_PC), 15u, "pc holds the halt bundle");
}

void alu_immediates() {
  Bench b;
  b.put(0, s_li(6, 0x10));
  b.put(1, s_li(1, -3));
  b.put(2, s_addi(2, 1, -1));
  b.put(3, s_andi(3, 1, 0xff00));
  b.put(4, s_ori(4, 6, 0x8001));
  b.put(5, s_xori(5, 1, 0xffff));
  b.put(6, s_slli(7, 1, 4));
  b.put(7, s_srli(8, 1, 28));
  b.put(8, s_srai(9, 1, 1));
  b.put(9, s_slti(10, 1, -2));
  b.put(10, s_slti(11, 1, -3));
  b.put(11, s_lui(12, 0xabcd));
  b.put(12, s_li(13, 0x7fff));
  b.put(13, s_li(14, 0x8000));
  b.put(14, s_halt());
  b.go();
  const fbd::Model &m = b.model;
  expect_eq(m.sreg(1), 0xfffffffdu, "li sign-extends");
  expect_eq(m.sreg(2), 0xfffffffcu, "addi");
  expect_eq(m.sreg(3), 0x0000ff00u, "andi zero-extends");
  expect_eq(m.sreg(4), 0x00008011u, "ori zero-extends");
  expect_eq(m.sreg(5), 0xffff0002u, "xori zero-extends");
  expect_eq(m.sreg(7), 0xffffffd0u, "slli");
  expect_eq(m.sreg(8), 0xfu, "srli");
  expect_eq(m.sreg(9), 0xfffffffeu, "srai");
  expect_eq(m.sreg(10), 1u, "slti taken");
  expect_eq(m.sreg(11), 0u, "slti equal");
  expect_eq(m.sreg(12), 0xabcd0000u, "lui");
  expect_eq(m.sreg(13), 0x7fffu, "li positive");
  expect_eq(m.sreg(14), 0xffff8000u, "li negative");
}

void read_before_write() {
  Bench b;
  b.put(0, s_li(1, 5));
  b.put(1, s_addi(1, 1, 1));
  b.put(2, s_addi(1, 1, 1));
  b.put(3, s_add(2, 1, 1), v_bcast(0, 1));
  b.put(4, s_li(1, 100), v_bcast(1, 1));
  b.put(5, s_halt());
  b.go();
  expect_eq(b.model.sreg(1), 100u, "alu latency 1 chain");
  expect_eq(b.model.sreg(2), 14u, "alu reads previous result");
  expect_lanes(b.model.vreg(0), splat(7), "vbcast reads scalar");
  expect_lanes(b.model.vreg(1), splat(7), "vbcast reads before the scalar write of its bundle");
}

bool branch_taken(uint64_t branch, int32_t a, int32_t bvalue) {
  Bench b;
  b.put(0, s_li(1, a));
  b.put(1, s_li(2, bvalue));
  b.put(2, branch);
  b.put(3, s_li(3, 1));
  b.put(4, s_li(4, 1));
  b.put(5, s_li(5, 1));
  b.put(6, s_halt());
  b.put(8, s_li(6, 1));
  b.put(9, s_halt());
  b.go();
  bool taken = b.pcs() == std::vector<uint32_t>{0, 1, 2, 3, 4, 8, 9};
  bool fallthrough = b.pcs() == std::vector<uint32_t>{0, 1, 2, 3, 4, 5, 6};
  check(taken || fallthrough, "branch issue order", "got [" + join(b.pcs()) + "]");
  if (taken) check(b.model.sreg(3) == 1 && b.model.sreg(4) == 1 && b.model.sreg(5) == 0, "delay slots execute");
  return taken;
}

void branches() {
  check(branch_taken(s_beq(1, 2, 8), 5, 5), "beq equal");
  check(!branch_taken(s_beq(1, 2, 8), 5, 6), "beq unequal");
  check(branch_taken(s_bne(1, 2, 8), 5, 6), "bne");
  check(branch_taken(s_blt(1, 2, 8), -1, 1), "blt signed");
  check(!branch_taken(s_blt(1, 2, 8), 1, -1), "blt signed not");
  check(branch_taken(s_bge(1, 2, 8), 1, -1), "bge signed");
  check(branch_taken(s_bge(1, 2, 8), -1, -1), "bge equal");
  check(!branch_taken(s_bltu(1, 2, 8), -1, 1), "bltu unsigned not");
  check(branch_taken(s_bltu(1, 2, 8), 1, -1), "bltu unsigned");
  check(branch_taken(s_bgeu(1, 2, 8), -1, 1), "bgeu unsigned");
  check(!branch_taken(s_bgeu(1, 2, 8), 1, 2), "bgeu not");
  check(branch_taken(s_j(8), 0, 0), "j");

  // a branch in a delay slot redirects after its own two delay slots
  Bench b;
  b.put(0, s_j(10));
  b.put(1, s_j(20));
  b.put(2, s_li(1, 1));
  b.put(10, s_li(2, 2));
  b.put(11, s_li(3, 3));
  b.put(20, s_halt());
  b.go();
  expect_pcs(b.model, {0, 1, 2, 10, 20}, "branch in a delay slot");
  expect_eq(b.model.sreg(3), 0u, "bundle after the first target skipped");
}

void control_registers() {
  Bench b;
  b.put(0, s_csrr(1, CSR_ID));
  b.put(1, s_li(2, 0x1234));
  b.put(2, s_csrw(CSR_SCRATCH, 2));
  b.put(3, s_csrr(3, CSR_SCRATCH));
  b.put(4, s_csrw(CSR_ID, 2));
  b.put(5, s_csrr(4, CSR_ID));
  b.put(6, s_csrw(CSR_WFL_THRESHOLD, 2));
  b.put(7, s_csrr(5, CSR_WFL_THRESHOLD));
  b.put(8, s_csrr(6, CSR_PC));
  b.put(9, s_csrr(7, CSR_PARAMS));
  b.put(10, s_halt());
  b.go();
  const fbd::Model &m = b.model;
  uint32_t params = static_cast<uint32_t>(config.lanes) | (static_cast<uint32_t>(config.win_rows) << 8) |
                    (static_cast<uint32_t>(config.max_line / 16) << 16);
  expect_eq(m.sreg(1), FBD_ID_VALUE, "csrr ID");
  expect_eq(m.sreg(3), 0x1234u, "csrw seen by the next bundle");
  expect_eq(m.sreg(4), FBD_ID_VALUE, "csrw to ID has no effect");
  expect_eq(m.sreg(5), 0x34u, "csrw WFL_THRESHOLD keeps [6:0]");
  expect_eq(m.sreg(6), 7u, "csrr PC reads the previous bundle");
  expect_eq(m.sreg(7), params, "csrr PARAMS");
  expect_eq(b.model.host_read(CSR_SCRATCH), 0x1234u, "host reads SCRATCH");
}

void host_page() {
  Bench b;
  fbd::Model &m = b.model;
  uint32_t params = static_cast<uint32_t>(config.lanes) | (static_cast<uint32_t>(config.win_rows) << 8) |
                    (static_cast<uint32_t>(config.max_line / 16) << 16);
  expect_eq(m.host_read(CSR_ID), FBD_ID_VALUE, "host ID");
  expect_eq(m.host_read(CSR_PARAMS), params, "host PARAMS");
  expect_eq(m.host_read(CSR_STATUS), 1u << STATUS_HALTED, "status after reset");
  expect_eq(m.host_read(CSR_IN_FORMAT), 1u, "IN_FORMAT reset");
  expect_eq(m.host_read(CSR_LINE_WIDTH), static_cast<uint32_t>(config.max_line), "LINE_WIDTH reset");
  expect_eq(m.host_read(CSR_OUT_WIDTH), static_cast<uint32_t>(config.max_line), "OUT_WIDTH reset");
  m.host_read(0x03c);
  check(m.host_error(), "unmapped read is SLVERR");
  m.host_read(0x080);
  check(!m.host_error(), "DMA_SRC mapped");
  m.host_read(0x098);
  check(m.host_error(), "offset past DMA_ERROR_ADDR unmapped");
  m.host_write(CSR_ID, 5);
  check(m.host_error(), "write to RO is SLVERR");
  m.host_write(CSR_SCRATCH, 0xaabbccdd);
  m.host_write(CSR_SCRATCH, 0x11223344, 0x2);
  expect_eq(m.host_read(CSR_SCRATCH), 0xaabb33ddu, "wstrb writes enabled bytes only");
  m.host_write(coef_offset(3, 5), 0xffffffff);
  check(!m.host_error(), "coefficient word 5 accepts writes");
  expect_eq(m.host_read(coef_offset(3, 5)), 0u, "coefficient word 5 reads 0");
  m.host_write(coef_offset(3, 2), 0xffffffff);
  expect_eq(m.host_read(coef_offset(3, 2)), 0x001f0fffu, "coefficient word 2 fields");

  // staged instruction memory writes
  m.host_write(HOST_IMEM_BASE + 16 * 5 + 0, 0x11111111);
  m.host_write(HOST_IMEM_BASE + 16 * 5 + 4, 0x22222222);
  m.host_write(HOST_IMEM_BASE + 16 * 5 + 8, 0x33333333);
  expect_eq(m.host_read(HOST_IMEM_BASE + 16 * 5 + 0), 0u, "staged word not yet written");
  m.host_write(HOST_IMEM_BASE + 16 * 5 + 12, 0x44444444);
  expect_eq(m.host_read(HOST_IMEM_BASE + 16 * 5 + 0), 0x11111111u, "bundle word 0");
  expect_eq(m.host_read(HOST_IMEM_BASE + 16 * 5 + 12), 0x44444444u, "bundle word 3");

  // run and halt together: halt wins
  m.host_write(CSR_CTRL, 3);
  check(m.halted() && m.issues().empty(), "run with halt stays halted");

  // instruction memory refused while running
  b.csr(CSR_WFL_THRESHOLD, 1);
  b.put(0, s_wfl());
  check(b.go() == State::Blocked, "wfl blocks without input");
  expect_eq(m.host_read(CSR_STATUS), (1u << STATUS_RUNNING) | (1u << STATUS_WAITING), "status waiting");
  m.host_write(HOST_IMEM_BASE, 0);
  check(m.host_error(), "imem write while running is SLVERR");
  expect_eq(m.host_read(CSR_ERROR_STATUS), 1u << ERROR_IMEM_WRITE, "imem access error status");
  check(m.irq_status() & (1u << IRQ_IMEM_ERROR), "imem access irq");
  m.host_write(CSR_CTRL, 1);
  check(!m.halted(), "run ignored while running");
  m.host_write(CSR_CTRL, 2);
  check(m.halted(), "host halt");
  check(m.issues().empty(), "stalled wfl abandoned");
  check(m.irq_status() & (1u << IRQ_HALTED), "halt irq");
  m.host_write(CSR_IRQ_ENABLE, 1u << IRQ_HALTED);
  check(m.irq(), "irq when enabled");
  m.host_write(CSR_IRQ_STATUS, 1u << IRQ_HALTED);
  check(!m.irq(), "irq status W1C");

  // core soft reset holds the core halted and ignores run
  m.host_write(CSR_CTRL, 1u << CTRL_CORE_RESET);
  expect_eq(m.host_read(CSR_STATUS), (1u << STATUS_HALTED) | (1u << STATUS_CORE_RESET), "status in core reset");
  m.host_write(CSR_CTRL, (1u << CTRL_CORE_RESET) | 1u);
  check(m.halted(), "run ignored in core reset");
  m.host_read(HOST_IMEM_BASE);
  check(m.host_error(), "imem read in core reset is SLVERR");
  m.host_write(CSR_CTRL, 0);
  expect_eq(m.host_read(CSR_STATUS), 1u << STATUS_HALTED, "core reset released");
}

}  // namespace

void test_scalar() {
  alu_registers();
  alu_immediates();
  read_before_write();
  branches();
  control_registers();
  host_page();
}

}  // namespace selftest
