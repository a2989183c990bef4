dv/sva/fbd_fifo_checker.sv
dv/sva/fbd_fetch_checker.sv
dv/sva/fbd_scalar_checker.sv
dv/sva/fbd_vector_checker.sv
dv/sva/fbd_window_checker.sv
dv/sva/fbd_pixel_checker.sv
dv/sva/fbd_axis_checker.sv
dv/sva/fbd_stream_out_checker.sv
dv/sva/fbd_axil_checker.sv
dv/sva/fbd_host_checker.sv
dv/sva/fbd_host_imem_checker.sv
dv/sva/fbd_host_gamma_checker.sv
dv/sva/fbd_stream_in_checker.sv
dv/sva/fbd_stream_in_fifo_checker.sv
dv/sva/fbd_dmem_checker.sv
dv/sva/fbd_top_checker.sv
dv/sva/fbd_axi_master_checker.sv
dv/sva/fbd_dma_checker.sv
dv/sva/fbd_dma_buffer_checker.sv
dv/sva/fbd_dma_reader_checker.sv
dv/sva/fbd_dma_writer_checker.sv
dv/sva/fbd_window_cover.sv
dv/sva/fbd_gamma_cover.sv
dv/sva/fbd_dmem_cover.sv
dv/sva/fbd_stream_out_cover.sv
dv/sva/fbd_fetch_cover.sv
dv/sva/fbd_top_cover.sv
dv/sva/fbd_scalar_cover.sv
