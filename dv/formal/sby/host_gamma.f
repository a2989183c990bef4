fbd_pkg.sv
fbd_axil_slave.sv
fbd_host_ctrl_regs.sv
fbd_host_dma_regs.sv
fbd_host_regs.sv
fbd_host_imem.sv
fbd_host_dmem.sv
fbd_host.sv
fbd_host_gamma_formal.sv
