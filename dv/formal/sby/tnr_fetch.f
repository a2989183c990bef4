fbd_pkg.sv
fbd_scalar_pkg.sv
fbd_tnr_pkg.sv
fbd_fifo.sv
fbd_clock_gate_open.sv
fbd_ram_1r1w_tracked.sv
fbd_tnr_fetch_strips.sv
fbd_tnr_fetch.sv
fbd_tnr_fetch_formal.sv
