`verilator_config
// the unit is built alone, so package constants of the other units look unused
lint_off -rule UNUSEDPARAM -file "*rtl/tnr/fbd_tnr_pkg.sv"

// the bound checkers sample rst_n as data to check the reset state, which the
// design also uses as an asynchronous reset
lint_off -rule SYNCASYNCNET -file "*dv/sva/*_checker.sv"
