[tasks]
bmc
narrow
reach

[options]
mode bmc
bmc: depth 28
narrow: depth 44
reach: depth 44
reach: expect fail

[engines]
abc bmc3

[script]
bmc: read_slang --top kfs_dma_formal kfs_pkg.sv kfs_ram_1r1w.sv kfs_dma_fifo.sv kfs_dma_ingest.sv kfs_dma_ring.sv kfs_dma_axi_write.sv kfs_dma.sv kfs_dma_formal.sv
narrow: read_slang --top kfs_dma_formal -D DMA_FORMAL_NARROW kfs_pkg.sv kfs_ram_1r1w.sv kfs_dma_fifo.sv kfs_dma_ingest.sv kfs_dma_ring.sv kfs_dma_axi_write.sv kfs_dma.sv kfs_dma_formal.sv
reach: read_slang --top kfs_dma_formal -D DMA_FORMAL_NARROW -D DMA_FORMAL_REACH kfs_pkg.sv kfs_ram_1r1w.sv kfs_dma_fifo.sv kfs_dma_ingest.sv kfs_dma_ring.sv kfs_dma_axi_write.sv kfs_dma.sv kfs_dma_formal.sv
prep -top kfs_dma_formal

[files]
../../rtl/common/kfs_pkg.sv
../../rtl/common/kfs_ram_1r1w.sv
../../rtl/dma/kfs_dma_fifo.sv
../../rtl/dma/kfs_dma_ingest.sv
../../rtl/dma/kfs_dma_ring.sv
../../rtl/dma/kfs_dma_axi_write.sv
../../rtl/dma/kfs_dma.sv
kfs_dma_formal.sv
