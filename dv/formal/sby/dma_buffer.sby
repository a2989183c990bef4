[tasks]
credit_order

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -F dma_buffer.f --top fbd_dma_buffer_formal
prep -top fbd_dma_buffer_formal

[files]
dma_buffer.f
../../../rtl/fbd_pkg.sv
../../../rtl/dma/fbd_dma_pkg.sv
../../../rtl/common/fbd_fifo.sv
fbd_ram_1r1w_tracked.sv
../../../rtl/dma/fbd_dma_buffer.sv
fbd_dma_buffer_formal.sv
