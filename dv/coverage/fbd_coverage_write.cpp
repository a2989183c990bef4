#include "svdpi.h"
#include "verilated.h"

#include "fbd_coverage.h"

// Called from a final block, so the counters are still in the model. The scope names the model's
// own context, which may not be the thread's current one when a bench holds several models.
extern "C" void fbd_coverage_write_context() {
  const VerilatedScope *scope = static_cast<const VerilatedScope *>(svGetScope());
  fbd::write_coverage(scope->contextp());
}
