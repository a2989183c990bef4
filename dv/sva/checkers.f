dv/sva/fbd_fifo_checker.sv
