`verilator_config

// bound checkers sample rst_n as data to check the reset state, which the
// design also uses as an asynchronous reset
lint_off -rule SYNCASYNCNET -file "*dv/sva/*_checker.sv"

// the core's package is read only for the AXI4-Lite slave, so most of its
// constants have no reader in this block
lint_off -rule UNUSEDPARAM -file "*rtl/fbd_pkg.sv"

// a reset flop loads its input as data and drives the asynchronous resets of
// the block, which is the purpose of the wrapper
lint_off -rule SYNCASYNCNET -file "*rtl/common/fbd_reset_flop.sv"

// the update table is the package function update_vector, indexed by four bits,
// and the constant only names its size
lint_off -rule UNUSEDPARAM -file "*rtl/tnr/fbd_tnr_pkg.sv" -match "*UPDATE_ENTRIES*"
