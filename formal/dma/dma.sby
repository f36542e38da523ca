[tasks]
write
write_cover
system

[options]
write: mode prove
write: depth 4
write_cover: mode cover
write_cover: depth 24
system: mode bmc
system: depth 28

[engines]
write: smtbmc yices
write_cover: smtbmc yices
system: abc bmc3

[script]
write: read_slang --top kfs_dma_axi_write_formal kfs_pkg.sv kfs_dma_axi_write.sv kfs_dma_axi_write_formal.sv
write_cover: read_slang --top kfs_dma_axi_write_formal -D DMA_FORMAL_COVER kfs_pkg.sv kfs_dma_axi_write.sv kfs_dma_axi_write_formal.sv
system: read_slang --top kfs_dma_formal -D DMA_FORMAL_LENGTH_MAX=208 kfs_pkg.sv kfs_ram_1r1w.sv kfs_ram_read_mux.sv kfs_dma_fifo.sv kfs_dma_ingest.sv kfs_dma_ring.sv kfs_dma_axi_write.sv kfs_dma.sv kfs_dma_formal.sv
write: prep -top kfs_dma_axi_write_formal
write_cover: prep -top kfs_dma_axi_write_formal
system: prep -top kfs_dma_formal

[files]
../../rtl/common/kfs_pkg.sv
../../rtl/common/kfs_ram_1r1w.sv
../../rtl/common/kfs_ram_read_mux.sv
../../rtl/dma/kfs_dma_fifo.sv
../../rtl/dma/kfs_dma_ingest.sv
../../rtl/dma/kfs_dma_ring.sv
../../rtl/dma/kfs_dma_axi_write.sv
../../rtl/dma/kfs_dma.sv
kfs_dma_axi_write_formal.sv
kfs_dma_formal.sv
