[tasks]
merge

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -F host_imem.f --top fbd_host_imem_formal
prep -top fbd_host_imem_formal

[files]
host_imem.f
../../../rtl/fbd_pkg.sv
../../../rtl/host/fbd_host_imem.sv
fbd_host_imem_formal.sv
