`verilator_config

// bound checkers sample rst_n as data to check the reset state, which the
// design also uses as an asynchronous reset
lint_off -rule SYNCASYNCNET -file "*dv/sva/*_checker.sv"
