fbd_pkg.sv
fbd_stream_out.sv
fbd_stream_out_formal.sv
