[tasks]
bursts

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -F dma_reader.f --top fbd_dma_reader_formal
prep -top fbd_dma_reader_formal

[files]
dma_reader.f
../../../rtl/fbd_pkg.sv
../../../rtl/dma/fbd_dma_pkg.sv
../../../rtl/dma/fbd_dma_reader.sv
fbd_dma_reader_formal.sv
