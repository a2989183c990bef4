#include "selftest.h"

namespace selftest {

using namespace fbd::enc;

namespace {

int halo() { return (config.win_rows - 1) / 2; }

uint32_t cause_of(uint64_t scalar, uint64_t vector = 0, uint32_t pixel = 0) {
  Bench b;
  b.put(0, scalar, vector, pixel);
  b.put(1, s_halt());
  b.go();
  return b.model.cause();
}

void illegal_encodings() {
  for (uint32_t op : {0x0du, 0x0eu, 0x0fu, 0x1au, 0x1bu, 0x1eu, 0x1fu, 0x27u, 0x38u, 0x3fu}) {
    expect_eq(cause_of(s_raw(op, 0, 0, 0, 0, 0, 0)), CAUSE_ILLEGAL, "undefined scalar opcode " + std::to_string(op));
  }
  expect_eq(cause_of(s_add(16, 1, 2)), CAUSE_ILLEGAL, "rd[4] set on a scalar destination");
  expect_eq(cause_of(s_raw(SOP_PUSH, 17, 0, 0, 0, 0, 0)), CAUSE_NONE, "rd[4] names a vector for push");
  expect_eq(cause_of(s_lw(1, 0, 0, AMODE_RSVD)), CAUSE_ILLEGAL, "reserved address mode");
  expect_eq(cause_of(s_adv(1, ADV_RSVD)), CAUSE_ILLEGAL, "reserved advance mode");
  expect_eq(cause_of(s_raw(SOP_NOP, 31, 15, 15, 3, 0x7ff, 0xffff)), CAUSE_NONE, "nop ignores its fields");
  for (uint32_t op = 0x15; op <= 0x1f; ++op) {
    expect_eq(cause_of(0, v_raw(op, 1, 2, 3, 4, 0)), CAUSE_ILLEGAL, "undefined vector opcode " + std::to_string(op));
  }
  expect_eq(cause_of(0, v_doth(1, 0, false, DOT_BASE_RSVD, 0, true, true, 0, 0)), CAUSE_ILLEGAL, "reserved base");
  expect_eq(cause_of(0, v_raw(VOP_DOTR, 1, 2, 3, 4, dot_fields(0, true, 0, 0, true, true, 0, 0))), CAUSE_ILLEGAL,
            "dotr with five terms");
  expect_eq(cause_of(0, 0, p_raw(POP_PACKLO, 1, 2, 3)), CAUSE_NONE, "defined pixel opcode");
  for (uint32_t op = 0x08; op <= 0x1f; ++op) {
    expect_eq(cause_of(0, 0, p_raw(op, 1, 2, 3)), CAUSE_ILLEGAL, "undefined pixel opcode " + std::to_string(op));
  }
  expect_eq(cause_of(0, 0, 0x07ffffff), CAUSE_NONE, "pixel nop ignores its fields");

  // window reach of doth and dotv
  int h = halo();
  int rows = config.win_rows;
  expect_eq(cause_of(0, v_doth(1, 0, false, 0, 0, true, false, rows - 1, 0)), CAUSE_NONE, "doth last row");
  expect_eq(cause_of(0, v_doth(1, 0, false, 0, 0, true, false, rows, 0)), CAUSE_ILLEGAL, "doth row out of range");
  expect_eq(cause_of(0, v_doth(1, 0, false, 0, 0, true, false, 0, h - 1)), CAUSE_NONE, "doth column inside");
  expect_eq(cause_of(0, v_doth(1, 0, false, 0, 0, true, false, 0, -h)), CAUSE_ILLEGAL, "doth column leaves");
  expect_eq(cause_of(0, v_doth(1, 0, true, 0, 0, false, false, 0, 0)), h >= 2 ? CAUSE_NONE : CAUSE_ILLEGAL,
            "doth five terms needs a halo of two");
  expect_eq(cause_of(0, v_dotv(1, 0, false, 0, 0, true, false, h - 1, h)), CAUSE_NONE, "dotv inside");
  expect_eq(cause_of(0, v_dotv(1, 0, false, 0, 0, true, false, h, 0)), CAUSE_ILLEGAL, "dotv rows below");
  expect_eq(cause_of(0, v_dotv(1, 0, false, 0, 0, true, false, -h, 0)), CAUSE_ILLEGAL, "dotv rows above");
  expect_eq(cause_of(0, v_dotv(1, 0, false, 0, 0, true, false, 0, h + 1)), CAUSE_ILLEGAL, "dotv column leaves");
  expect_eq(cause_of(0, v_slide(1, 2, 3, config.lanes)), CAUSE_NONE, "vslide by LANES");
  expect_eq(cause_of(0, v_slide(1, 2, 3, config.lanes + 1)), CAUSE_ILLEGAL, "vslide past LANES");
}

// the faulting instruction does nothing, its bundle completes and issued writes drain
void fault_effects() {
  Bench b;
  b.put(0, s_li(1, 5), v_bcasti(1, 0x1111));
  b.put(1, 0, v_bcasti(2, 0x2222));
  b.put(2, s_raw(0x0d, 0, 0, 0, 0, 0, 0), v_bcasti(3, 0x3333));
  b.put(3, s_li(4, 9));
  b.go();
  const fbd::Model &m = b.model;
  expect_eq(m.cause(), CAUSE_ILLEGAL, "illegal cause");
  expect_eq(m.error_pc(), 2u, "illegal pc");
  expect_pcs(m, {0, 1, 2}, "no bundle after the fault");
  expect_lanes(m.vreg(1), splat(0x1111), "earlier write done");
  expect_lanes(m.vreg(2), splat(0x2222), "issued write drains");
  expect_lanes(m.vreg(3), splat(0x3333), "rest of the faulting bundle completes");
  expect_eq(m.sreg(4), 0u, "later bundle discarded");
  check(!m.writes().empty() && m.writes().back().cycle == 3 && m.writes().back().index == 3,
        "drained write on its own cycle");
  expect_eq(b.model.host_read(CSR_CAUSE), CAUSE_ILLEGAL, "CAUSE register");
  expect_eq(b.model.host_read(CSR_STATUS), (1u << STATUS_HALTED) | (1u << STATUS_ERROR), "status after error");
  check(m.irq_status() & (1u << IRQ_PROGRAM_ERROR), "program error irq");

  // a new run clears CAUSE
  Bench again;
  again.put(0, s_raw(0x3f, 0, 0, 0, 0, 0, 0));
  again.put(4, s_halt());
  again.go();
  again.go(4);
  expect_eq(again.model.cause(), CAUSE_NONE, "run clears CAUSE");
}

void address_errors() {
  auto run = [](uint32_t high, uint32_t low, uint64_t access, uint64_t vector = 0) {
    Bench b;
    b.put(0, s_lui(2, high));
    b.put(1, s_ori(2, 2, low));
    b.put(2, access, vector);
    b.put(3, s_halt());
    b.go();
    return b.model;
  };
  uint32_t half_vector = static_cast<uint32_t>(config.lanes);
  expect_eq(run(2, 1, s_lw(1, 2)).cause(), CAUSE_MISALIGNED, "misaligned ahead of range");
  expect_eq(run(2, 0, s_lw(1, 2)).cause(), CAUSE_ADDR_RANGE, "address at 128 KB");
  expect_eq(run(1, 0xf000, s_lw(1, 2)).cause(), CAUSE_ADDR_REGION, "plain load in the synchronisation window");
  expect_eq(run(0, 0x100, s_lws(1, 2)).cause(), CAUSE_ADDR_REGION, "synchronisation load outside the window");
  expect_eq(run(0, 0x100, s_tas(1, 2)).cause(), CAUSE_ADDR_REGION, "tas outside the window");
  expect_eq(run(0, half_vector, s_vld(1, 2)).cause(), CAUSE_MISALIGNED, "vector half aligned");
  expect_eq(run(0, 0x102, s_sw(1, 2)).cause(), CAUSE_MISALIGNED, "store misaligned");
  expect_eq(run(1, 0xf000, s_lw(1, 2), v_raw(0x1f, 0, 0, 0, 0, 0)).cause(), CAUSE_ILLEGAL,
            "illegal ahead of region in one bundle");
  fbd::Model offset = run(0, 0x100, s_lw(1, 2, 0x2, AMODE_OFFSET));
  expect_eq(offset.cause(), CAUSE_MISALIGNED, "offset mode adds the immediate");
  fbd::Model post = run(0, 0x100, s_lw(1, 2, 0x2, AMODE_POSTINC));
  expect_eq(post.cause(), CAUSE_BOUND, "post-increment uses ra unchanged");
  expect_eq(post.sreg(2), 0x102u, "post-increment update");
  fbd::Model faulting = run(0, 0x102, s_lw(1, 2, 4, AMODE_POSTINC));
  expect_eq(faulting.cause(), CAUSE_MISALIGNED, "faulting post-increment");
  expect_eq(faulting.sreg(2), 0x102u, "faulting access leaves ra");
}

void modulo_addressing() {
  struct Case {
    uint32_t start;
    int32_t step;
    uint32_t next;
  };
  for (Case c : {Case{0x13c, 4, 0x100}, Case{0x100, -4, 0x13c}, Case{0x104, 8, 0x10c}}) {
    Bench b;
    b.csr(CSR_MOD_BASE, 0x100);
    b.csr(CSR_MOD_SIZE, 0x40);
    b.put(0, s_li(2, static_cast<int32_t>(c.start)));
    b.put(1, s_sw(1, 2, c.step, AMODE_MODULO));
    b.put(2, s_addi(3, 2, 0));
    b.go();
    expect_eq(b.model.sreg(3), c.next, "modulo update from " + std::to_string(c.start));
    expect_eq(b.model.cause(), CAUSE_BOUND, "modulo access ends in BOUND");
  }
}

void bound_timing() {
  {
    Bench b;
    b.put(0, s_li(2, 0x100));
    b.put(1, s_lw(1, 2));
    for (uint32_t pc = 2; pc < 20; ++pc) b.put(pc, s_addi(3, 3, 1));
    b.go();
    expect_eq(b.model.cause(), CAUSE_BOUND, "load without data memory");
    expect_eq(b.model.error_pc(), 1u, "bound pc is the access");
    expect_pcs(b.model, {0, 1, 2, 3, 4, 5, 6, 7}, "bundles inside the load latency issue, not the one in its last cycle");
    expect_eq(b.model.sreg(3), 6u, "their writes complete");
    expect_eq(b.model.cycle(), 9u, "bound at the end of L_LD");
  }
  struct Case {
    uint64_t access;
    int latency;
    const char *name;
  };
  for (Case c : {Case{s_sw(1, 2), L_ST, "sw"}, Case{s_vst(1, 2), L_ST, "vst"}, Case{s_lws(1, 2), L_LDS, "lws"},
                 Case{s_sws(1, 2), L_STS, "sws"}, Case{s_tas(1, 2), L_AT, "tas"},
                 Case{s_faa(1, 2, 3), L_AT, "faa"}}) {
    Bench b;
    b.put(0, s_lui(2, 1));
    b.put(1, s_ori(2, 2, c.access == s_sw(1, 2) || c.access == s_vst(1, 2) ? 0 : 0xf000));
    b.put(2, c.access);
    b.go();
    expect_eq(b.model.cause(), CAUSE_BOUND, std::string(c.name) + " ends in BOUND");
    expect_eq(b.model.cycle(), static_cast<uint64_t>(2 + c.latency), std::string(c.name) + " latency");
  }
  {
    Bench b;
    b.put(0, s_li(2, 0x100));
    b.put(1, s_lw(1, 2));
    b.put(2, s_sw(1, 2));
    b.put(3, s_halt());
    b.go();
    expect_pcs(b.model, {0, 1}, "access in the port interval stalls");
    expect_eq(b.model.cycle(), 9u, "port stall cycles are counted");
    expect_eq(b.model.cause(), CAUSE_BOUND, "stalled access abandoned at the bound");
  }
  {
    Bench b;
    b.put(0, s_li(2, 0x100));
    b.put(1, s_lw(1, 2));
    b.put(2, s_halt());
    b.go();
    expect_pcs(b.model, {0, 1, 2}, "halt with a load in flight");
    expect_eq(b.model.cause(), CAUSE_BOUND, "load in flight after halt still ends in BOUND");
    expect_eq(b.model.error_pc(), 1u, "bound after halt pc");
  }
}

void adv_interval() {
  int interval = 2 * (config.lanes / 16);
  {
    Bench b;
    b.put(0, s_adv(1));
    b.put(1, s_adv(1));
    b.go();
    expect_eq(b.model.cause(), CAUSE_ADV_INTERVAL, "adv too soon");
    expect_eq(b.model.error_pc(), 1u, "adv interval pc");
    expect_eq(b.model.window().advance_index(), 1, "faulting adv has no effect");
  }
  {
    Bench b;
    b.put(0, s_adv(1));
    b.put(static_cast<uint32_t>(interval), s_adv(1));
    b.put(static_cast<uint32_t>(interval + 1), s_halt());
    b.go();
    expect_eq(b.model.cause(), CAUSE_NONE, "adv at the interval");
    expect_eq(b.model.window().advance_index(), 2, "both advances taken");
  }
  {
    Bench b;
    b.put(0, s_adv(1));
    b.put(1, s_adv(1), v_raw(0x1f, 0, 0, 0, 0, 0));
    b.go();
    expect_eq(b.model.cause(), CAUSE_ILLEGAL, "illegal ahead of adv interval");
  }
}

void write_conflicts() {
  {
    // port V: a dot product and a vector ALU op land in one cycle
    Bench b;
    b.put(0, 0, v_dotr(2, 5, 6, 7, 0, DOT_BASE_ZERO, 0, false, true));
    b.put(3, 0, v_add(1, 5, 6));
    b.put(4, s_li(1, 1));
    b.go();
    expect_eq(b.model.cause(), CAUSE_WRITE_CONFLICT, "two writes through port V");
    expect_eq(b.model.error_pc(), 3u, "later instruction faults");
    bool dot_written = false;
    bool add_written = false;
    for (const fbd::RegWrite &w : b.model.writes()) {
      if (w.port == fbd::Port::VrfV && w.index == 2) dot_written = true;
      if (w.port == fbd::Port::VrfV && w.index == 1) add_written = true;
    }
    check(dot_written && !add_written, "earlier write kept, faulting one dropped");
  }
  {
    // port A against the pending load return on port B, same register
    fbd::Config memory_config = config;
    memory_config.has_data_memory = true;
    Bench b(memory_config);
    b.put(0, s_li(2, 0x100));
    b.put(1, s_lw(1, 2));
    b.put(8, s_li(1, 5));
    b.go();
    expect_eq(b.model.cause(), CAUSE_WRITE_CONFLICT, "one register through ports A and B");
    expect_eq(b.model.error_pc(), 8u, "conflict recorded ahead of the bound");
    expect_eq(b.model.sreg(1), 0u, "faulting li has no effect");
  }
  {
    Bench b;
    b.put(0, s_li(2, 0x100));
    b.put(1, s_lw(2, 2, 4, AMODE_POSTINC));
    b.go();
    expect_eq(b.model.cause(), CAUSE_BOUND, "post-increment and data never conflict");
    expect_eq(b.model.sreg(2), 0x104u, "post-increment of the loaded register");
  }
  {
    // pop and a vector ALU result to one register in one cycle
    Bench b;
    b.csr(CSR_LINE_WIDTH, static_cast<uint32_t>(config.lanes));
    b.feed_containers(std::vector<uint16_t>(config.lanes, 7), false, true);
    b.put(0, 0, v_bcasti(5, 3));
    b.put(1, s_pop(5));
    b.go();
    expect_eq(b.model.cause(), CAUSE_WRITE_CONFLICT, "pop against port V on one register");
    expect_eq(b.model.error_pc(), 1u, "pop faults");
    expect_lanes(b.model.vreg(5), splat(3), "vector ALU write kept");
    expect_eq(b.model.host_read(CSR_STREAM_STATUS) & 0x7f, static_cast<uint32_t>(config.lanes / 8),
              "faulting pop consumes nothing");
  }
  {
    Bench b;
    b.csr(CSR_LINE_WIDTH, static_cast<uint32_t>(config.lanes));
    b.feed_containers(std::vector<uint16_t>(config.lanes, 7), false, true);
    b.put(0, 0, v_bcasti(4, 3));
    b.put(1, s_pop(5));
    b.put(2, s_halt());
    b.go();
    expect_eq(b.model.cause(), CAUSE_NONE, "different ports and registers in one cycle");
    expect_lanes(b.model.vreg(5), splat(7), "pop result");
  }
}

void fetch_range() {
  {
    Bench b;
    b.go(2046);
    expect_pcs(b.model, {2046, 2047, 2048}, "fetch past the end");
    expect_eq(b.model.cause(), CAUSE_FETCH_RANGE, "fetch range cause");
    expect_eq(b.model.error_pc(), 0u, "fetch range pc keeps 11 bits");
  }
  {
    Bench b;
    b.put(2047, s_halt());
    b.go(2046);
    expect_eq(b.model.cause(), CAUSE_NONE, "fetched but not issued past the end");
  }
}

}  // namespace

void test_errors() {
  illegal_encodings();
  fault_effects();
  address_errors();
  modulo_addressing();
  bound_timing();
  adv_interval();
  write_conflicts();
  fetch_range();
}

}  // namespace selftest
