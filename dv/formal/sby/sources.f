fbd_pkg.sv
fbd_ram_sp_free.sv
fbd_clock_gate_open.sv
fbd_dmem_pkg.sv
fbd_dmem_port.sv
fbd_dmem_arbiter.sv
fbd_dmem_bank.sv
fbd_dmem.sv
fbd_dmem_formal.sv
