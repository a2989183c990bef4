#include "top_tests.h"

namespace fbd {
namespace top {

namespace {

// work in flight when the error is raised: a dot product and an ALU result that must still land
void prologue(Program &program) {
  program.add(s_li(1, 0x40), v_bcasti(1, 3));
  program.add(s_li(2, 0x7ff), v_bcasti(2, 0xfff0));
  program.add(s_li(3, -1), v_bcasti(3, 0x0101));
  program.add(s_li(6, 0));
  program.add(s_li(7, 0), v_dotr(10, 1, 2, 3, 0, DOT_BASE_ZERO, 0, true, true));
  program.add(s_addi(5, 2, 9), v_add(11, 1, 2));
  program.add(s_li(8, 0));
}

void epilogue(Program &program) {
  program.add(s_addi(6, 6, 1), v_add(12, 1, 1));
  program.add(s_addi(7, 7, 1));
  program.add(s_halt());
}

std::vector<StreamBeat> stream_line(Bench &bench, Scenario &scenario) {
  uint32_t lanes = static_cast<uint32_t>(bench.config().lanes);
  scenario.setup = {{CSR_IN_FORMAT, 1}, {CSR_LINE_WIDTH, 4 * lanes}, {CSR_OUT_WIDTH, 4 * lanes}};
  return tb::make_lines(random_lines(bench, 1, 4 * bench.config().lanes, 16), 1, true);
}

void run_case(Bench &bench, const std::string &name, const Program &program, bool with_stream = false) {
  Scenario scenario = make_scenario(name, program);
  int coef[5] = {3, -2, 1, 0, 0};
  add_coef_set(scenario, 0, coef, 0, 0, -32768, 32767);
  if (with_stream) {
    std::vector<std::pair<uint32_t, uint32_t>> coefs = scenario.setup;
    scenario.input = stream_line(bench, scenario);
    scenario.setup.insert(scenario.setup.end(), coefs.begin(), coefs.end());
  }
  tb::run_and_compare(bench, scenario);
}

// one faulting bundle between the shared prologue and epilogue
void single(Bench &bench, const std::string &name, uint64_t scalar, uint64_t vector = 0, uint32_t pixel = 0) {
  Program program;
  prologue(program);
  program.add(scalar, vector, pixel);
  epilogue(program);
  run_case(bench, name, program);
}

}  // namespace

TOP_TEST(error_illegal) {
  int lanes = bench.config().lanes;
  int rows = bench.config().win_rows;
  int halo = (rows - 1) / 2;
  single(bench, "illegal_scalar_opcode_0d", s_raw(0x0d, 1, 2, 3, 0, 0, 0));
  single(bench, "illegal_scalar_opcode_3f", s_raw(0x3f, 1, 2, 3, 0, 0, 0));
  single(bench, "illegal_scalar_opcode_1a", s_raw(0x1a, 1, 2, 3, 0, 0, 0));
  single(bench, "illegal_scalar_rd4", s_raw(SOP_ADDI, 17, 2, 0, 0, 0, 1));
  single(bench, "illegal_amode", s_lw(8, 1, 0, AMODE_RSVD));
  single(bench, "illegal_adv_mode", s_adv(1, ADV_RSVD));
  single(bench, "illegal_vector_opcode_15", 0, v_raw(0x15, 13, 1, 2, 3, 0));
  single(bench, "illegal_vector_opcode_1f", s_li(8, 5), v_raw(0x1f, 13, 1, 2, 3, 0));
  single(bench, "illegal_dot_base", 0, v_dotr(13, 1, 2, 3, 0, DOT_BASE_RSVD, 0, true, true));
  single(bench, "illegal_dotr_terms5", 0, v_raw(VOP_DOTR, 13, 1, 2, 3, dot_fields(0, true, 0, 0, false, true, 0, 0)));
  single(bench, "illegal_slide", s_li(8, 1), v_slide(13, 1, 2, lanes + 1));
  single(bench, "illegal_doth_row", 0, v_doth(13, 0, false, DOT_BASE_ZERO, 0, false, true, rows, 0));
  single(bench, "illegal_doth_column", 0, v_doth(13, 0, true, DOT_BASE_ZERO, 0, false, true, halo, halo - 1));
  single(bench, "illegal_dotv_column", 0, v_dotv(13, 0, false, DOT_BASE_ZERO, 0, false, true, 0, -halo - 1));
  single(bench, "illegal_dotv_row", 0, v_dotv(13, 0, false, DOT_BASE_ZERO, 0, false, true, halo, 0));
  single(bench, "illegal_pixel_opcode_08", s_li(8, 9), v_add(13, 1, 2), p_raw(0x08, 14, 1, 0));
  single(bench, "illegal_pixel_opcode_1f", 0, 0, p_raw(0x1f, 0, 0, 0));
}

TOP_TEST(error_loop_overflow) {
  Program program;
  prologue(program);
  uint32_t base = program.here();
  program.add(s_loop(2, base + 20));
  program.add();
  program.add();
  program.add(s_loop(2, base + 19));
  program.add();
  program.add();
  program.add(s_loop(2, base + 18));
  program.add();
  program.add();
  program.add(s_loop(0, base + 13));
  program.add(s_addi(6, 6, 1));
  program.add(s_addi(6, 6, 2));
  program.add(s_addi(6, 6, 4));
  program.add(s_addi(6, 6, 8));
  program.add(s_loop(3, base + 17));
  program.add(s_addi(7, 7, 1));
  program.add(s_addi(7, 7, 2));
  program.add(s_addi(7, 7, 4));
  program.add(s_addi(7, 7, 8));
  program.add(s_addi(7, 7, 16));
  program.add(s_addi(7, 7, 32));
  epilogue(program);
  run_case(bench, "loop_overflow", program);
}

TOP_TEST(error_loop_nest) {
  {
    Program program;
    prologue(program);
    uint32_t base = program.here();
    program.add(s_loop(3, base + 2));
    program.add(s_addi(6, 6, 1));
    program.add(s_addi(6, 6, 2));
    epilogue(program);
    run_case(bench, "loop_nest_empty_body", program);
  }
  {
    Program program;
    prologue(program);
    uint32_t base = program.here();
    program.add(s_loop(2, base + 10));
    program.add();
    program.add();
    program.add(s_loop(2, base + 10));
    program.add(s_addi(6, 6, 1));
    program.add(s_addi(6, 6, 2));
    program.pad_to(base + 11);
    epilogue(program);
    run_case(bench, "loop_nest_same_end", program);
  }
  {
    Program program;
    prologue(program);
    uint32_t base = program.here();
    program.add(s_loop(2, base + 8));
    program.add();
    program.add();
    program.add(s_loop(2, base + 12));
    program.add(s_addi(6, 6, 1));
    program.add(s_addi(6, 6, 2));
    program.pad_to(base + 13);
    epilogue(program);
    run_case(bench, "loop_nest_outside", program);
  }
  {
    Program program;
    prologue(program);
    program.add(s_li(9, 4));
    uint32_t base = program.here();
    program.add(s_loopr(9, base + 1));
    program.add(s_addi(6, 6, 1));
    program.add(s_addi(6, 6, 2));
    epilogue(program);
    run_case(bench, "loop_nest_loopr_backwards", program);
  }
}

TOP_TEST(error_misaligned) {
  uint32_t vbytes = 2 * static_cast<uint32_t>(bench.config().lanes);
  struct Case {
    const char *name;
    uint64_t scalar;
    uint32_t base;
  } cases[] = {
      {"misaligned_lw", s_lw(8, 9, 2), 0x100},
      {"misaligned_sw", s_sw(3, 9, 1), 0x100},
      {"misaligned_vld", s_vld(13, 9, 0), 0x100 + vbytes / 2},
      {"misaligned_vst_postinc", s_vst(1, 9, static_cast<int32_t>(vbytes), AMODE_POSTINC), 0x100 + 4},
      {"misaligned_lws", s_lws(8, 9, 2), SYNC_BASE},
      {"misaligned_tas", s_tas(8, 9, 3), SYNC_BASE},
      {"misaligned_before_range", s_lw(8, 9, 2), DMEM_BYTES},
  };
  for (const Case &item : cases) {
    Program program;
    prologue(program);
    load_constant(program, 9, item.base);
    program.add(item.scalar);
    epilogue(program);
    run_case(bench, item.name, program);
  }
}

TOP_TEST(error_addr_range) {
  struct Case {
    const char *name;
    uint64_t scalar;
    uint32_t base;
  } cases[] = {
      {"range_lw", s_lw(8, 9, 0), DMEM_BYTES},
      {"range_vst", s_vst(1, 9, 0), 0x40000},
      {"range_negative_offset", s_sw(3, 9, -4), 0},
      {"range_faa", s_faa(8, 9, 3, 0), 0xfffff000},
      {"range_before_region", s_lw(8, 9, 4), DMEM_BYTES - 4},
  };
  for (const Case &item : cases) {
    Program program;
    prologue(program);
    load_constant(program, 9, item.base);
    program.add(item.scalar);
    epilogue(program);
    run_case(bench, item.name, program);
  }
}

TOP_TEST(error_addr_region) {
  struct Case {
    const char *name;
    uint64_t scalar;
    uint32_t base;
  } cases[] = {
      {"region_lw_in_sync", s_lw(8, 9, 0), SYNC_BASE},
      {"region_vld_in_sync", s_vld(13, 9, 0), SYNC_BASE + 0x40},
      {"region_sw_in_sync", s_sw(3, 9, 0x7fc), SYNC_BASE},
      {"region_lws_plain", s_lws(8, 9, 0), 0x100},
      {"region_sws_plain", s_sws(3, 9, 0), 0},
      {"region_tas_plain", s_tas(8, 9, 0), SYNC_BASE - 4},
      {"region_faa_plain", s_faa(8, 9, 3, 0), 0x1000},
  };
  for (const Case &item : cases) {
    Program program;
    prologue(program);
    load_constant(program, 9, item.base);
    program.add(item.scalar);
    epilogue(program);
    run_case(bench, item.name, program);
  }
}

TOP_TEST(error_adv_interval) {
  int interval = 2 * (bench.config().lanes / 16);
  for (int gap = 1; gap < interval; ++gap) {
    Program program;
    prologue(program);
    program.add(s_adv(1, ADV_FIRST));
    program.nops(interval - 1);
    program.add(s_adv(2));
    program.nops(gap - 1);
    program.add(s_adv(3), v_add(13, 2, 3));
    epilogue(program);
    run_case(bench, "adv_interval_gap_" + std::to_string(gap), program);
  }
}

TOP_TEST(error_write_conflict) {
  {
    // a dot product and a vector ALU result through port V in one cycle
    Program program;
    prologue(program);
    program.add(0, v_dotr(13, 1, 2, 3, 0, DOT_BASE_ZERO, 1, true, true));
    program.add(s_addi(6, 6, 1));
    program.add(s_addi(6, 6, 2));
    program.add(s_addi(8, 8, 1), v_sub(14, 1, 2));
    epilogue(program);
    run_case(bench, "write_conflict_port_v", program);
  }
  {
    // a vector ALU result and a pop into one register in one cycle
    Program program;
    prologue(program);
    program.add(s_wfl());
    program.add(s_pop(15));
    program.add(0, v_add(16, 1, 2));
    program.add(s_pop(16), v_add(17, 1, 1));
    epilogue(program);
    run_case(bench, "write_conflict_register", program, true);
  }
  {
    // the later issue is the faulting one even when the earlier write comes from a dot product
    Program program;
    prologue(program);
    program.add(s_wfl());
    program.add(0, v_dotr(18, 1, 2, 3, 0, DOT_BASE_ZERO, 2, false, true));
    program.nops(3);
    program.add(s_pop(18));
    program.add(s_pop(19));
    epilogue(program);
    run_case(bench, "write_conflict_dot_pop", program, true);
  }
}

TOP_TEST(error_fetch_range) {
  {
    Program program;
    prologue(program);
    program.add(s_j(2044));
    program.add(s_addi(6, 6, 1));
    program.add(s_addi(6, 6, 2));
    program.pad_to(2044);
    program.add(s_addi(7, 7, 1), v_add(13, 1, 2));
    program.add(s_addi(7, 7, 2));
    program.add(s_addi(7, 7, 4));
    program.add(s_addi(7, 7, 8));
    run_case(bench, "fetch_range_run_off", program);
  }
  {
    // the delay slots of a branch in the last bundle lie past the end
    Program program;
    prologue(program);
    program.add(s_j(2045));
    program.add();
    program.add();
    program.add(s_halt());
    program.pad_to(2045);
    program.add(s_addi(7, 7, 1));
    program.add(s_addi(7, 7, 2));
    program.add(s_j(3));
    run_case(bench, "fetch_range_delay_slot", program);
  }
}

// With the data memory in place no access ends in BOUND. Each case checks the data and the fixed latency.
TOP_TEST(error_bound) {
  uint32_t vbytes = 2 * static_cast<uint32_t>(bench.config().lanes);
  auto memory_case = [&](const std::string &name, const Program &program, std::vector<uint32_t> words, bool load) {
    Scenario scenario = make_scenario(name, program);
    int coef[5] = {3, -2, 1, 0, 0};
    add_coef_set(scenario, 0, coef, 0, 0, -32768, 32767);
    for (uint32_t address : words) {
      scenario.setup.push_back({HOST_DMEM_BASE + address, static_cast<uint32_t>(bench.rng()())});
      scenario.memory_reads.push_back(address);
    }
    scenario.check_access_latency = load;
    tb::run_and_compare(bench, scenario);
  };
  auto span = [](uint32_t first, uint32_t bytes) {
    std::vector<uint32_t> words;
    for (uint32_t offset = 0; offset < bytes; offset += 4) words.push_back(first + offset);
    return words;
  };

  struct Case {
    const char *name;
    uint64_t scalar;
    uint32_t base;
    std::vector<uint32_t> words;
  } cases[] = {
      {"bound_lw", s_lw(8, 9, 4), 0x100, {0x104}},
      {"bound_sw", s_sw(3, 9, 8), 0x100, {0x108}},
      {"bound_vld_postinc", s_vld(13, 9, 64, AMODE_POSTINC), 0x1000, span(0x1000, vbytes)},
      {"bound_vst", s_vst(1, 9, 0), 0x1000, span(0x1000, vbytes)},
      {"bound_lws", s_lws(8, 9, 4), SYNC_BASE, {SYNC_BASE + 4}},
      {"bound_sws", s_sws(3, 9, 8), SYNC_BASE, {SYNC_BASE + 8}},
      {"bound_tas", s_tas(8, 9, 12), SYNC_BASE, {SYNC_BASE + 12}},
      {"bound_faa", s_faa(8, 9, 3, 16), SYNC_BASE, {SYNC_BASE + 16}},
  };
  for (const Case &item : cases) {
    Program program;
    prologue(program);
    load_constant(program, 9, item.base);
    program.add(item.scalar);
    for (int index = 0; index < 24; ++index) program.add(s_addi(6, 6, index), v_add(12, 11, 1));
    epilogue(program);
    uint32_t op = static_cast<uint32_t>(field(item.scalar, 42, 6));
    memory_case(item.name, program, item.words, op != SOP_SW && op != SOP_VST && op != SOP_SWS);
  }

  // a second access waits for the port interval of the first
  Program program;
  prologue(program);
  load_constant(program, 9, 0x200);
  program.add(s_sw(3, 9, 0));
  program.add(s_sw(3, 9, 4));
  for (int index = 0; index < 24; ++index) program.add(s_addi(6, 6, index));
  epilogue(program);
  memory_case("bound_port_stall", program, {0x200, 0x204}, false);
}

}  // namespace top
}  // namespace fbd
