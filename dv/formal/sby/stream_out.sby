[tasks]
order_l16
order_l32

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
order_l16: read_slang -G LANES=16 -F stream_out.f --top fbd_stream_out_formal
order_l32: read_slang -G LANES=32 -F stream_out.f --top fbd_stream_out_formal
prep -top fbd_stream_out_formal

[files]
stream_out.f
../../../rtl/fbd_pkg.sv
../../../rtl/stream/fbd_stream_out.sv
fbd_stream_out_formal.sv
