[tasks]
order_l16

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -G LANES=16 -F stream_in.f --top fbd_stream_in_formal
prep -top fbd_stream_in_formal

[files]
stream_in.f
../../../rtl/fbd_pkg.sv
fbd_clock_gate_open.sv
fbd_ram_1r1w_tracked.sv
../../../rtl/stream/fbd_unpacker.sv
../../../rtl/stream/fbd_stream_in.sv
fbd_stream_in_formal.sv
