fbd_pkg.sv
fbd_clock_gate_open.sv
fbd_ram_1r1w_tracked.sv
fbd_unpacker.sv
fbd_stream_in.sv
fbd_stream_in_formal.sv
