fbd_tnr_pkg.sv
fbd_clock_gate_open.sv
fbd_ram_sp_free.sv
fbd_tnr_cache_bank.sv
fbd_tnr_cache_request.sv
fbd_tnr_cache_shifter.sv
fbd_tnr_cache.sv
fbd_tnr_cache_formal.sv
