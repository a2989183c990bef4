dv/sva/fbd_tnr_blend_checker.sv
dv/sva/fbd_tnr_cache_checker.sv
dv/sva/fbd_tnr_fetch_checker.sv
dv/sva/fbd_tnr_host_checker.sv
dv/sva/fbd_tnr_input_checker.sv
dv/sva/fbd_tnr_motion_checker.sv
dv/sva/fbd_tnr_output_checker.sv
dv/sva/fbd_tnr_axi_checker.sv
dv/sva/fbd_tnr_top_checker.sv
dv/sva/fbd_tnr_top_cover.sv
dv/sva/fbd_tnr_input_cover.sv
dv/sva/fbd_tnr_fetch_cover.sv
dv/sva/fbd_tnr_cache_cover.sv
dv/sva/fbd_tnr_motion_cover.sv
