[tasks]
ports

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -F tnr_cache.f --top fbd_tnr_cache_formal
prep -top fbd_tnr_cache_formal

[files]
tnr_cache.f
../../../rtl/tnr/fbd_tnr_pkg.sv
fbd_clock_gate_open.sv
fbd_ram_sp_free.sv
../../../rtl/tnr/fbd_tnr_cache_bank.sv
../../../rtl/tnr/fbd_tnr_cache_request.sv
../../../rtl/tnr/fbd_tnr_cache_shifter.sv
../../../rtl/tnr/fbd_tnr_cache.sv
fbd_tnr_cache_formal.sv
