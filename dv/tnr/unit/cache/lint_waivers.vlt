`verilator_config
// the unit is built alone, so package constants of the other units have no reader
lint_off -rule UNUSEDPARAM -file "*rtl/tnr/fbd_tnr_pkg.sv"
