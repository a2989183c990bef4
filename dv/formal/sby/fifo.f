fbd_fifo.sv
fbd_fifo_formal.sv
