fbd_pkg.sv
fbd_clock_gate_open.sv
fbd_ram_sp_free.sv
fbd_window_row.sv
fbd_window.sv
fbd_window_formal.sv
