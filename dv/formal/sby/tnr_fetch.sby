[tasks]
bus
count
count_reset
address
route

[options]
bus: mode prove
bus: depth 1
count: mode prove
count: depth 1
count_reset: mode bmc
count_reset: depth 10
address: mode prove
address: depth 2
route: mode bmc
route: depth 14

[engines]
smtbmc yices

[script]
bus: read_slang -D FORMAL_BUS -F tnr_fetch.f --top fbd_tnr_fetch_formal
count: read_slang -D FORMAL_COUNT -F tnr_fetch.f --top fbd_tnr_fetch_formal
count_reset: read_slang -D FORMAL_COUNT -D FORMAL_SOFT_RESET -F tnr_fetch.f --top fbd_tnr_fetch_formal
address: read_slang -D FORMAL_ADDRESS -F tnr_fetch.f --top fbd_tnr_fetch_formal
route: read_slang -D FORMAL_ROUTE -G WIDTH_FLOOR=8 -G HEIGHT_LIMIT=16 -F tnr_fetch.f --top fbd_tnr_fetch_formal
prep -top fbd_tnr_fetch_formal
flatten
bus: cutpoint w:u_fetch.tile_request w:u_fetch.vector_request w:u_fetch.ar_length
count: cutpoint w:u_fetch.tile_request w:u_fetch.vector_request w:u_fetch.ar_length
count_reset: cutpoint w:u_fetch.tile_request w:u_fetch.vector_request w:u_fetch.ar_length
address: cutpoint w:u_fetch.tag_count w:u_fetch.strips_issue_free
route: cutpoint w:u_fetch.ar_address

[files]
tnr_fetch.f
../../../rtl/fbd_pkg.sv
../../../rtl/core/fbd_scalar_pkg.sv
../../../rtl/tnr/fbd_tnr_pkg.sv
../../../rtl/common/fbd_fifo.sv
fbd_clock_gate_open.sv
fbd_ram_1r1w_tracked.sv
../../../rtl/tnr/fbd_tnr_fetch_strips.sv
../../../rtl/tnr/fbd_tnr_fetch.sv
fbd_tnr_fetch_formal.sv
