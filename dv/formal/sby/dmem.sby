[tasks]
ownership_l32
bound_l32
ownership_l16
bound_l16

[options]
mode prove

[engines]
abc pdr

[script]
ownership_l32: read_slang -D FORMAL_OWNERSHIP -G LANES=32 -F sources.f --top fbd_dmem_formal
bound_l32: read_slang -D FORMAL_BOUND -G LANES=32 -F sources.f --top fbd_dmem_formal
ownership_l16: read_slang -D FORMAL_OWNERSHIP -G LANES=16 -F sources.f --top fbd_dmem_formal
bound_l16: read_slang -D FORMAL_BOUND -G LANES=16 -F sources.f --top fbd_dmem_formal
prep -top fbd_dmem_formal

[files]
sources.f
../../../rtl/fbd_pkg.sv
fbd_ram_sp_free.sv
fbd_clock_gate_open.sv
../../../rtl/dmem/fbd_dmem_pkg.sv
../../../rtl/dmem/fbd_dmem_port.sv
../../../rtl/dmem/fbd_dmem_arbiter.sv
../../../rtl/dmem/fbd_dmem_bank.sv
../../../rtl/dmem/fbd_dmem.sv
fbd_dmem_formal.sv
