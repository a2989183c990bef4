#include <algorithm>
#include <cstdio>
#include <fstream>
#include <map>
#include <regex>
#include <sstream>
#include <string>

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

// constants of the RTL package with a literal value (localparams and enum members)
std::map<std::string, unsigned> read_package(const char *path) {
  std::map<std::string, unsigned> constants;
  std::ifstream file(path);
  if (!file) return constants;
  std::stringstream text;
  text << file.rdbuf();
  const std::string source = text.str();
  const std::regex pattern(R"(\b([A-Z][A-Z0-9_]*)\s*=\s*(?:\d+'([hdb])([0-9a-fA-F_]+)|(\d+))\s*[;,\n])");
  for (std::sregex_iterator it(source.begin(), source.end(), pattern), end; it != end; ++it) {
    const std::smatch &match = *it;
    std::string digits = match[2].matched ? match[3].str() : match[4].str();
    digits.erase(std::remove(digits.begin(), digits.end(), '_'), digits.end());
    const int base = !match[2].matched ? 10 : match[2] == "h" ? 16 : match[2] == "b" ? 2 : 10;
    constants[match[1]] = static_cast<unsigned>(std::stoul(digits, nullptr, base));
  }
  return constants;
}

void expect_package(const std::map<std::string, unsigned> &package, const char *name, unsigned header) {
  const auto found = package.find(name);
  if (found == package.end()) {
    ++failed;
    std::printf("FAIL %s: not found in the package\n", name);
    return;
  }
  expect(name, header, found->second);
}

unsigned bit_of(unsigned mask) {
  unsigned bit = 0;
  while (mask > 1) {
    mask >>= 1;
    ++bit;
  }
  return bit;
}

// lowest status bit that the KIND macro reads as its bit 0
unsigned kind_lsb() {
  for (unsigned bit = 0; bit < 32; bit++) {
    if (FBD_DMA_KIND(1u << bit) == 1u) return bit;
  }
  return 32;
}

}  // namespace

int main(int argc, char **argv) {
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

  // DMA channel and status bits, against the RTL package itself
  const char *package_path = argc > 1 ? argv[1] : "rtl/fbd_pkg.sv";
  const std::map<std::string, unsigned> package = read_package(package_path);
  if (package.empty()) {
    ++failed;
    std::printf("FAIL cannot read constants from %s\n", package_path);
  }
  expect_package(package, "CSR_DMA_SRC", FBD_DMA_SRC);
  expect_package(package, "CSR_DMA_DST", FBD_DMA_DST);
  expect_package(package, "CSR_DMA_LENGTH", FBD_DMA_LENGTH);
  expect_package(package, "CSR_DMA_CTRL", FBD_DMA_CTRL);
  expect_package(package, "CSR_DMA_STATUS", FBD_DMA_STATUS);
  expect_package(package, "CSR_DMA_ERROR_ADDR", FBD_DMA_ERROR_ADDR);
  expect_package(package, "CSR_GAMMA_CTRL", FBD_GAMMA_CTRL);
  expect_package(package, "CSR_GAMMA_STATUS", FBD_GAMMA_STATUS);
  expect_package(package, "CSR_GAMMA_ZERO0", FBD_GAMMA_ZERO(0));
  expect_package(package, "CSR_CHROMA_DOWN", FBD_CHROMA_DOWN);
  expect_package(package, "CSR_CHROMA_UP", FBD_CHROMA_UP);
  expect_package(package, "DMA_CTRL_START", bit_of(FBD_DMA_START));
  expect_package(package, "DMA_CTRL_DIRECTION_LSB", bit_of(FBD_DMA_DIRECTION(1)));
  expect_package(package, "DMA_TO_IMEM", FBD_DMA_TO_IMEM);
  expect_package(package, "DMA_TO_DMEM", FBD_DMA_TO_DMEM);
  expect_package(package, "DMA_TO_GAMMA", FBD_DMA_TO_GAMMA);
  expect_package(package, "DMA_FROM_DMEM", FBD_DMA_FROM_DMEM);
  expect_package(package, "DMA_LENGTH_BITS", bit_of(FBD_DMA_LENGTH_MASK + 1));
  expect_package(package, "DMA_STATUS_BUSY", bit_of(FBD_DMA_BUSY));
  expect_package(package, "DMA_STATUS_DONE", bit_of(FBD_DMA_DONE));
  expect_package(package, "DMA_STATUS_ERROR", bit_of(FBD_DMA_ERROR));
  expect_package(package, "DMA_STATUS_ERROR_WRITE", bit_of(FBD_DMA_ERROR_WRITE));
  expect_package(package, "DMA_STATUS_KIND_LSB", kind_lsb());
  expect_package(package, "DMA_ERROR_NONE", FBD_DMA_KIND_NONE);
  expect_package(package, "DMA_ERROR_RESPONSE", FBD_DMA_KIND_RESPONSE);
  expect_package(package, "DMA_ERROR_HALT", FBD_DMA_KIND_HALT);
  expect_package(package, "DMA_ERROR_RANGE", FBD_DMA_KIND_RANGE);
  expect_package(package, "CTRL_RUN", bit_of(FBD_CTRL_RUN));
  expect_package(package, "CTRL_HALT", bit_of(FBD_CTRL_HALT));
  expect_package(package, "CTRL_CORE_RESET", bit_of(FBD_CTRL_CORE_RESET));
  expect_package(package, "CTRL_DMA_RESET", bit_of(FBD_CTRL_DMA_RESET));
  expect_package(package, "STATUS_RUNNING", bit_of(FBD_STATUS_RUNNING));
  expect_package(package, "STATUS_HALTED", bit_of(FBD_STATUS_HALTED));
  expect_package(package, "STATUS_CORE_RESET", bit_of(FBD_STATUS_CORE_RESET));
  expect_package(package, "STATUS_DMA_RESET", bit_of(FBD_STATUS_DMA_RESET));
  expect_package(package, "STATUS_WAITING", bit_of(FBD_STATUS_WAITING));
  expect_package(package, "STATUS_ERROR", bit_of(FBD_STATUS_ERROR));
  expect_package(package, "IRQ_HALTED", bit_of(FBD_IRQ_HALTED));
  expect_package(package, "IRQ_PROGRAM_ERROR", bit_of(FBD_IRQ_PROGRAM_ERROR));
  expect_package(package, "IRQ_STREAM_ERROR", bit_of(FBD_IRQ_STREAM_ERROR));
  expect_package(package, "IRQ_IMEM_ERROR", bit_of(FBD_IRQ_IMEM_ERROR));
  expect_package(package, "IRQ_DMA_DONE", bit_of(FBD_IRQ_DMA_DONE));
  expect_package(package, "IRQ_DMA_ERROR", bit_of(FBD_IRQ_DMA_ERROR));
  expect_package(package, "IRQ_LINE", bit_of(FBD_IRQ_LINE));
  expect_package(package, "IRQ_GAMMA_SWAP", bit_of(FBD_IRQ_GAMMA_SWAP));
  expect_package(package, "ERROR_LINE_SHORT", bit_of(FBD_ERROR_LINE_SHORT));
  expect_package(package, "ERROR_LINE_LONG", bit_of(FBD_ERROR_LINE_LONG));
  expect_package(package, "ERROR_IMEM_WRITE", bit_of(FBD_ERROR_IMEM_ACCESS));
  expect_package(package, "ERROR_DMA_RESPONSE", bit_of(FBD_ERROR_DMA_RESPONSE));

  std::printf("header: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
