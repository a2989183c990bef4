#include <cstdio>

#include "fbd_encode.h"

// the package's identification value, taken before the header's macro of the same name is defined
static constexpr unsigned package_id_value = fbd::enc::FBD_ID_VALUE;

#include "fbd_regs.h"

namespace {

int failed = 0;
int passed = 0;

void expect(const char *name, unsigned header, unsigned package) {
  if (header == package) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s: header 0x%x, package 0x%x\n", name, header, package);
  }
}

}  // namespace

int main() {
  using namespace fbd::enc;

  // control registers
  expect("ID", FBD_ID, CSR_ID);
  expect("PARAMS", FBD_PARAMS, CSR_PARAMS);
  expect("CTRL", FBD_CTRL, CSR_CTRL);
  expect("STATUS", FBD_STATUS, CSR_STATUS);
  expect("START_PC", FBD_START_PC, CSR_START_PC);
  expect("PC", FBD_PC, CSR_PC);
  expect("CAUSE", FBD_CAUSE, CSR_CAUSE);
  expect("ERROR_PC", FBD_ERROR_PC, CSR_ERROR_PC);
  expect("CYCLE_LO", FBD_CYCLE_LO, CSR_CYCLE_LO);
  expect("CYCLE_HI", FBD_CYCLE_HI, CSR_CYCLE_HI);
  expect("LINE_CYCLES", FBD_LINE_CYCLES, CSR_LINE_CYCLES);
  expect("IRQ_STATUS", FBD_IRQ_STATUS, CSR_IRQ_STATUS);
  expect("IRQ_ENABLE", FBD_IRQ_ENABLE, CSR_IRQ_ENABLE);
  expect("ERROR_STATUS", FBD_ERROR_STATUS, CSR_ERROR_STATUS);
  expect("SCRATCH", FBD_SCRATCH, CSR_SCRATCH);
  expect("IN_FORMAT", FBD_IN_FORMAT, CSR_IN_FORMAT);
  expect("LINE_WIDTH", FBD_LINE_WIDTH, CSR_LINE_WIDTH);
  expect("WFL_THRESHOLD", FBD_WFL_THRESHOLD, CSR_WFL_THRESHOLD);
  expect("OUT_WIDTH", FBD_OUT_WIDTH, CSR_OUT_WIDTH);
  expect("MOD_BASE", FBD_MOD_BASE, CSR_MOD_BASE);
  expect("MOD_SIZE", FBD_MOD_SIZE, CSR_MOD_SIZE);
  expect("STREAM_STATUS", FBD_STREAM_STATUS, CSR_STREAM_STATUS);
  expect("HOST_FAA_ADDEND", FBD_HOST_FAA_ADDEND, CSR_HOST_FAA_ADDEND);
  expect("COEF set 5 word 3", FBD_COEF(5, 3), coef_offset(5, 3));
  expect("ID value", FBD_ID_VALUE, package_id_value);

  // address map
  expect("IMEM base", FBD_IMEM_BASE, HOST_IMEM_BASE);
  expect("DMEM base", FBD_DMEM_BASE, HOST_DMEM_BASE);
  expect("TAS base", FBD_TAS_BASE, HOST_TAS_BASE);
  expect("FAA base", FBD_FAA_BASE, HOST_FAA_BASE);
  expect("GAMMA base", FBD_GAMMA_BASE, HOST_GAMMA_BASE);
  expect("sync window", FBD_DMEM_BYTES - FBD_SYNC_BYTES, SYNC_BASE);

  // causes
  expect("ILLEGAL", FBD_CAUSE_ILLEGAL, CAUSE_ILLEGAL);
  expect("LOOP_OVERFLOW", FBD_CAUSE_LOOP_OVERFLOW, CAUSE_LOOP_OVERFLOW);
  expect("LOOP_NEST", FBD_CAUSE_LOOP_NEST, CAUSE_LOOP_NEST);
  expect("MISALIGNED", FBD_CAUSE_MISALIGNED, CAUSE_MISALIGNED);
  expect("ADDR_RANGE", FBD_CAUSE_ADDR_RANGE, CAUSE_ADDR_RANGE);
  expect("ADDR_REGION", FBD_CAUSE_ADDR_REGION, CAUSE_ADDR_REGION);
  expect("ADV_INTERVAL", FBD_CAUSE_ADV_INTERVAL, CAUSE_ADV_INTERVAL);
  expect("WRITE_CONFLICT", FBD_CAUSE_WRITE_CONFLICT, CAUSE_WRITE_CONFLICT);
  expect("FETCH_RANGE", FBD_CAUSE_FETCH_RANGE, CAUSE_FETCH_RANGE);
  expect("BOUND", FBD_CAUSE_BOUND, CAUSE_BOUND);

  std::printf("header: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
