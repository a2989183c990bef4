# The synchronized resets reach thousands of pins unbuffered until repair_design
# has run, so their recovery and removal arcs would steer the early repairs.
set ::sta_recovery_removal_checks_enabled 0
