`verilator_config

// bound checkers sample rst_n as data to check the reset state, which the
// design also uses as an asynchronous reset
lint_off -rule SYNCASYNCNET -file "*dv/sva/*_checker.sv"

// the package also holds constants of units not in this release (data memory,
// pixel slot, dma) and encodings used only by software and the testbench
lint_off -rule UNUSEDPARAM -file "*rtl/fbd_pkg.sv"

// a reset flop loads its input as data and drives the asynchronous resets of
// the block, which is the purpose of the wrapper
lint_off -rule SYNCASYNCNET -file "*rtl/common/fbd_reset_flop.sv"
