rtl/fbd_pkg.sv
rtl/common/fbd_clock_gate.sv
rtl/common/fbd_fifo.sv
rtl/common/fbd_ram_1r1w.sv
rtl/common/fbd_ram_sp.sv
rtl/common/fbd_reset_sync.sv
