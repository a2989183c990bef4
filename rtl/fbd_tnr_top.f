rtl/fbd_pkg.sv
rtl/core/fbd_scalar_pkg.sv
rtl/tnr/fbd_tnr_pkg.sv
rtl/common/fbd_clock_gate.sv
rtl/common/fbd_fifo.sv
rtl/common/fbd_ram_1r1w.sv
rtl/common/fbd_ram_sp.sv
rtl/common/fbd_reset_flop.sv
rtl/common/fbd_reset_sync.sv
rtl/host/fbd_axil_slave.sv
rtl/tnr/fbd_tnr_input.sv
rtl/tnr/fbd_tnr_fetch_strips.sv
rtl/tnr/fbd_tnr_fetch.sv
rtl/tnr/fbd_tnr_cache_bank.sv
rtl/tnr/fbd_tnr_cache_request.sv
rtl/tnr/fbd_tnr_cache_shifter.sv
rtl/tnr/fbd_tnr_cache.sv
rtl/tnr/fbd_tnr_motion_decide.sv
rtl/tnr/fbd_tnr_motion_issue.sv
rtl/tnr/fbd_tnr_motion_rows.sv
rtl/tnr/fbd_tnr_motion_vectors.sv
rtl/tnr/fbd_tnr_motion.sv
rtl/tnr/fbd_tnr_blend.sv
rtl/tnr/fbd_tnr_output_write.sv
rtl/tnr/fbd_tnr_output.sv
rtl/tnr/fbd_tnr_host_frame.sv
rtl/tnr/fbd_tnr_host_regs.sv
rtl/tnr/fbd_tnr_host.sv
rtl/tnr/fbd_tnr_top.sv
