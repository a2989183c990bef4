fbd_pkg.sv
fbd_dma_pkg.sv
fbd_dma_reader.sv
fbd_dma_reader_formal.sv
