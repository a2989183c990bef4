[tasks]
address
buffered
data

[options]
address: mode prove
buffered: mode prove
buffered: depth 4
data: mode prove

[engines]
address: abc pdr
buffered: smtbmc yices
data: abc pdr

[script]
address: read_slang -D FORMAL_ADDRESS -F dma_writer.f --top fbd_dma_writer_formal
buffered: read_slang -D FORMAL_BUFFERED -F dma_writer.f --top fbd_dma_writer_formal
data: read_slang -D FORMAL_DATA -F dma_writer.f --top fbd_dma_writer_formal
prep -top fbd_dma_writer_formal

[files]
dma_writer.f
../../../rtl/fbd_pkg.sv
../../../rtl/dma/fbd_dma_pkg.sv
../../../rtl/common/fbd_fifo.sv
../../../rtl/dma/fbd_dma_writer.sv
fbd_dma_writer_formal.sv
