rtl/fbd_pkg.sv
rtl/dmem/fbd_dmem_pkg.sv
rtl/dma/fbd_dma_pkg.sv
rtl/pixel/fbd_pixel_pkg.sv
rtl/core/fbd_scalar_pkg.sv
rtl/common/fbd_clock_gate.sv
rtl/common/fbd_fifo.sv
rtl/common/fbd_ram_1r1w.sv
rtl/common/fbd_ram_sp.sv
rtl/common/fbd_reset_flop.sv
rtl/common/fbd_reset_sync.sv
rtl/core/fbd_loop_stack.sv
rtl/core/fbd_loop_buffer.sv
rtl/core/fbd_fetch.sv
rtl/core/fbd_decode.sv
rtl/core/fbd_scalar_alu.sv
rtl/core/fbd_scalar_regfile.sv
rtl/core/fbd_lsu.sv
rtl/core/fbd_write_scoreboard.sv
rtl/core/fbd_sequencer.sv
rtl/core/fbd_scalar.sv
rtl/core/fbd_vrf.sv
rtl/core/fbd_dot_operands.sv
rtl/core/fbd_valu.sv
rtl/core/fbd_mac_lane.sv
rtl/core/fbd_vector.sv
rtl/core/fbd_window_row.sv
rtl/core/fbd_window.sv
rtl/pixel/fbd_gamma_tables.sv
rtl/pixel/fbd_gamma.sv
rtl/pixel/fbd_chroma_down.sv
rtl/pixel/fbd_chroma_up.sv
rtl/pixel/fbd_pixel.sv
rtl/core/fbd_core.sv
rtl/dmem/fbd_dmem_bank.sv
rtl/dmem/fbd_dmem_port.sv
rtl/dmem/fbd_dmem_arbiter.sv
rtl/dmem/fbd_dmem.sv
rtl/stream/fbd_unpacker.sv
rtl/stream/fbd_stream_in.sv
rtl/stream/fbd_stream_out.sv
rtl/dma/fbd_dma_buffer.sv
rtl/dma/fbd_dma_reader.sv
rtl/dma/fbd_dma_writer.sv
rtl/dma/fbd_dma_target.sv
rtl/dma/fbd_dma.sv
rtl/host/fbd_axil_slave.sv
rtl/host/fbd_host_ctrl_regs.sv
rtl/host/fbd_host_dma_regs.sv
rtl/host/fbd_host_regs.sv
rtl/host/fbd_host_imem.sv
rtl/host/fbd_host_dmem.sv
rtl/host/fbd_host.sv
rtl/fbd_top.sv
