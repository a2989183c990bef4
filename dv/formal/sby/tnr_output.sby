[tasks]
write

[options]
mode bmc
depth 18

[engines]
smtbmc yices

[script]
read_slang -F tnr_output.f --top fbd_tnr_output_formal
prep -top fbd_tnr_output_formal

[files]
tnr_output.f
../../../rtl/tnr/fbd_tnr_pkg.sv
../../../rtl/common/fbd_fifo.sv
fbd_clock_gate_open.sv
fbd_ram_sp_free.sv
../../../rtl/tnr/fbd_tnr_output_write.sv
fbd_tnr_output_formal.sv
