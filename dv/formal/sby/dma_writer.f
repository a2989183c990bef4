fbd_pkg.sv
fbd_dma_pkg.sv
fbd_fifo.sv
fbd_dma_writer.sv
fbd_dma_writer_formal.sv
