[tasks]
read_once_l16
read_once_l32

[options]
mode prove

[engines]
abc pdr

[script]
read_once_l16: read_slang -G LANES=16 -G WIN_ROWS=3 -G MAX_LINE=64 -F window.f --top fbd_window_formal
read_once_l32: read_slang -G LANES=32 -G WIN_ROWS=3 -G MAX_LINE=128 -F window.f --top fbd_window_formal
prep -top fbd_window_formal

[files]
window.f
../../../rtl/fbd_pkg.sv
fbd_clock_gate_open.sv
fbd_ram_sp_free.sv
../../../rtl/core/fbd_window_row.sv
../../../rtl/core/fbd_window.sv
fbd_window_formal.sv
