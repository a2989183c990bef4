`verilator_config
// the unit is linted alone, so package constants used by other units look unused
lint_off -rule UNUSEDPARAM -file "*rtl/fbd_pkg.sv"
