[tasks]
merge

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -F host_gamma.f --top fbd_host_gamma_formal
cutpoint w:u_host.slave_host_access_* w:u_host.regs_gamma_zero_*
prep -top fbd_host_gamma_formal

[files]
host_gamma.f
../../../rtl/fbd_pkg.sv
../../../rtl/host/fbd_axil_slave.sv
../../../rtl/host/fbd_host_ctrl_regs.sv
../../../rtl/host/fbd_host_dma_regs.sv
../../../rtl/host/fbd_host_regs.sv
../../../rtl/host/fbd_host_imem.sv
../../../rtl/host/fbd_host_dmem.sv
../../../rtl/host/fbd_host.sv
fbd_host_gamma_formal.sv
