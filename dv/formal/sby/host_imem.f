fbd_pkg.sv
fbd_host_imem.sv
fbd_host_imem_formal.sv
