fbd_pkg.sv
fbd_dma_pkg.sv
fbd_fifo.sv
fbd_ram_1r1w_tracked.sv
fbd_dma_buffer.sv
fbd_dma_buffer_formal.sv
