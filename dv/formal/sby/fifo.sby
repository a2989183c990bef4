[tasks]
order
occupancy

[options]
mode prove

[engines]
abc pdr

[script]
order: read_slang -D FORMAL_ORDER -G WIDTH=4 -G DEPTH=4 -F fifo.f --top fbd_fifo_formal
occupancy: read_slang -D FORMAL_OCCUPANCY -G WIDTH=4 -G DEPTH=4 -F fifo.f --top fbd_fifo_formal
prep -top fbd_fifo_formal

[files]
fifo.f
../../../rtl/common/fbd_fifo.sv
fbd_fifo_formal.sv
