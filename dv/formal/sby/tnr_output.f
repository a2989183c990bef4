fbd_tnr_pkg.sv
fbd_fifo.sv
fbd_clock_gate_open.sv
fbd_ram_sp_free.sv
fbd_tnr_output_write.sv
fbd_tnr_output_formal.sv
