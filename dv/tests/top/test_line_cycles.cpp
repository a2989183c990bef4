#include <string>

#include "fbd_model.h"
#include "top_tests.h"

namespace fbd {
namespace top {

namespace {

enum class Ending { Halt, HostHalt, Error, CoreReset };

constexpr uint32_t SECOND_RUN = 100;
constexpr uint32_t RESULT_ADDRESS = 0x200;
constexpr uint32_t ILLEGAL_OPCODE = 0x3f;
constexpr uint64_t RUN_LIMIT = 4000;

bool spins(Ending ending) { return ending == Ending::HostHalt || ending == Ending::CoreReset; }

// The first run counts one line of 11 cycles and ends while the next line is counted. The second run stores
// LINE_CYCLES as read after its first wfl and after its second.
Program line_program(Ending ending) {
  Program program;
  program.add(s_wfl());
  program.nops(10);
  program.add(s_wfl());
  if (spins(ending)) {
    uint32_t spin = program.here();
    program.add(s_j(spin));
    program.nops(2);
  } else {
    program.nops(3);
    program.add(ending == Ending::Halt ? s_halt() : s_raw(ILLEGAL_OPCODE, 0, 0, 0, 0, 0, 0));
    program.nops(2);
  }

  program.pad_to(SECOND_RUN);
  program.add(s_wfl());
  program.add(s_li(3, RESULT_ADDRESS));
  program.add();
  program.add(s_csrr(1, CSR_LINE_CYCLES));
  program.add(s_sw(1, 3, 0));
  program.nops(3);
  program.add(s_wfl());
  program.nops(2);
  program.add(s_csrr(2, CSR_LINE_CYCLES));
  program.add(s_sw(2, 3, 4));
  program.add(s_halt());
  return program;
}

struct Figures {
  uint32_t after_first_run = 0;
  uint32_t cause = 0;
  uint32_t error_pc = 0;
  uint32_t after_first_wfl = 0;
  uint32_t after_second_wfl = 0;
  uint32_t after_second_run = 0;
  uint32_t cause_after_second_run = 0;
  uint32_t error_pc_after_second_run = 0;
};

Figures model_figures(Bench &bench, const Program &program, Ending ending, uint64_t spin_cycles) {
  Model model(tb::model_config(bench.config()));
  model.host_write(CSR_WFL_THRESHOLD, 0);
  for (size_t index = 0; index < program.bundles().size(); ++index)
    model.write_bundle(static_cast<uint32_t>(index), program.bundles()[index]);

  // first run and its ending
  model.host_write(CSR_START_PC, 0);
  model.host_write(CSR_CTRL, 1u << CTRL_RUN);
  Model::State state = model.run_until(spins(ending) ? spin_cycles : RUN_LIMIT);
  if (spins(ending) != (state == Model::State::Running))
    bench.fail("the model's first run ended in state " + std::to_string(static_cast<int>(state)));
  if (ending == Ending::HostHalt) model.host_write(CSR_CTRL, 1u << CTRL_HALT);
  if (ending == Ending::CoreReset) {
    model.host_write(CSR_CTRL, 1u << CTRL_CORE_RESET);
    model.host_write(CSR_CTRL, 0);
  }
  if (!model.halted()) bench.fail("the model is not halted after the first run");

  Figures figures;
  figures.after_first_run = model.line_cycles();
  figures.cause = model.cause();
  figures.error_pc = model.error_pc();

  // second run
  model.host_write(CSR_START_PC, SECOND_RUN);
  model.host_write(CSR_CTRL, 1u << CTRL_RUN);
  if (model.run_until(RUN_LIMIT) != Model::State::Halted) bench.fail("the model's second run did not halt");
  figures.after_first_wfl = model.host_read(HOST_DMEM_BASE + RESULT_ADDRESS);
  figures.after_second_wfl = model.host_read(HOST_DMEM_BASE + RESULT_ADDRESS + 4);
  figures.after_second_run = model.line_cycles();
  figures.cause_after_second_run = model.cause();
  figures.error_pc_after_second_run = model.error_pc();
  return figures;
}

void expect_value(Bench &bench, const std::string &what, uint32_t expected, uint32_t seen) {
  if (expected != seen)
    bench.fail(what + ": expected " + std::to_string(expected) + ", seen " + std::to_string(seen));
}

// the core is running its spin loop, past the second wfl
void expect_running(Bench &bench) {
  uint32_t status = bench.host.read(CSR_STATUS);
  if (!(status & (1u << STATUS_RUNNING)) || (status & (1u << STATUS_WAITING)))
    bench.fail("STATUS before the end of the first run is " + std::to_string(status) + ", running expected");
}

void run_case(Bench &bench, Ending ending) {
  Program program = line_program(ending);
  const uint64_t spin_cycles = 40 + bench.random(80);
  const uint64_t gap = 200 + bench.random(201);
  const Figures expected = model_figures(bench, program, ending, spin_cycles);

  bench.host.write(CSR_WFL_THRESHOLD, 0);
  bench.load_program(program.bundles());
  bench.host.write(HOST_DMEM_BASE + RESULT_ADDRESS, 0xffffffff);
  bench.host.write(HOST_DMEM_BASE + RESULT_ADDRESS + 4, 0xffffffff);

  // first run and its ending
  bench.start(0);
  switch (ending) {
    case Ending::Halt:
    case Ending::Error:
      bench.wait_halted(RUN_LIMIT);
      break;
    case Ending::HostHalt:
      bench.tick(spin_cycles);
      expect_running(bench);
      bench.host.write(CSR_CTRL, 1u << CTRL_HALT);
      bench.wait_halted(RUN_LIMIT);
      break;
    case Ending::CoreReset:
      bench.tick(spin_cycles);
      expect_running(bench);
      bench.host.write(CSR_CTRL, 1u << CTRL_CORE_RESET);
      bench.tick(20);
      bench.host.write(CSR_CTRL, 0);
      bench.tick_until(
          [&] {
            uint32_t status = bench.host.read(CSR_STATUS);
            return !(status & (1u << STATUS_CORE_RESET)) && (status & (1u << STATUS_HALTED));
          },
          RUN_LIMIT, "the end of the core soft reset");
      break;
  }
  uint32_t after_first_run = bench.host.read(CSR_LINE_CYCLES);
  expect_value(bench, "LINE_CYCLES after the first run", expected.after_first_run, after_first_run);
  expect_value(bench, "CAUSE after the first run", expected.cause, bench.host.read(CSR_CAUSE));
  expect_value(bench, "ERROR_PC after the first run", expected.error_pc, bench.host.read(CSR_ERROR_PC));

  // idle gap
  bench.tick(gap);
  expect_value(bench, "LINE_CYCLES after " + std::to_string(gap) + " idle cycles", expected.after_first_run,
               bench.host.read(CSR_LINE_CYCLES));

  // second run
  bench.start(SECOND_RUN);
  bench.wait_halted(RUN_LIMIT);
  uint32_t after_first_wfl = bench.host.read(HOST_DMEM_BASE + RESULT_ADDRESS);
  uint32_t after_second_wfl = bench.host.read(HOST_DMEM_BASE + RESULT_ADDRESS + 4);
  uint32_t after_second_run = bench.host.read(CSR_LINE_CYCLES);
  expect_value(bench, "LINE_CYCLES after the first wfl of the second run", expected.after_first_wfl,
               after_first_wfl);
  expect_value(bench, "LINE_CYCLES after the second wfl of the second run", expected.after_second_wfl,
               after_second_wfl);
  expect_value(bench, "LINE_CYCLES after the second run", expected.after_second_run, after_second_run);
  expect_value(bench, "CAUSE after the second run", expected.cause_after_second_run, bench.host.read(CSR_CAUSE));
  expect_value(bench, "ERROR_PC after the second run", expected.error_pc_after_second_run,
               bench.host.read(CSR_ERROR_PC));

  bench.note("LINE_CYCLES " + std::to_string(after_first_run) + " after the first run, " +
             std::to_string(after_first_wfl) + " and " + std::to_string(after_second_wfl) +
             " after the two wfl of the second run, idle gap " + std::to_string(gap) + " cycles");
}

}  // namespace

TOP_TEST(line_cycles_after_halt) { run_case(bench, Ending::Halt); }

TOP_TEST(line_cycles_after_host_halt) { run_case(bench, Ending::HostHalt); }

TOP_TEST(line_cycles_after_error) { run_case(bench, Ending::Error); }

TOP_TEST(line_cycles_after_core_reset) { run_case(bench, Ending::CoreReset); }

}  // namespace top
}  // namespace fbd
