[tasks]
write
write_cover
slot0
slot1
system

[options]
write: mode prove
write: depth 4
write_cover: mode cover
write_cover: depth 24
slot0: mode prove
slot0: depth 1
slot1: mode prove
slot1: depth 1
system: mode bmc
system: depth 28

[engines]
write: smtbmc yices
write_cover: smtbmc yices
slot0: smtbmc bitwuzla
slot1: smtbmc bitwuzla
system: abc bmc3

[script]
write: read_slang --top kfs_dma_axi_write_formal kfs_pkg.sv kfs_dma_axi_write.sv kfs_dma_axi_write_formal.sv
write_cover: read_slang --top kfs_dma_axi_write_formal -D DMA_FORMAL_COVER kfs_pkg.sv kfs_dma_axi_write.sv kfs_dma_axi_write_formal.sv
slot0: read_slang --top kfs_dma_formal -D DMA_FORMAL_SLOT -D DMA_FORMAL_ONE_RING=0 -D DMA_FORMAL_RECORDS_MAX=7 -D DMA_FORMAL_OUTSTANDING_MAX=7 -D DMA_FORMAL_LENGTH_MAX=208 kfs_pkg.sv kfs_ram_1r1w.sv kfs_ram_read_mux.sv kfs_dma_fifo.sv kfs_dma_ingest.sv kfs_dma_ring.sv kfs_dma_axi_write.sv kfs_dma_one_ring.sv kfs_dma_formal.sv
slot1: read_slang --top kfs_dma_formal -D DMA_FORMAL_SLOT -D DMA_FORMAL_ONE_RING=1 -D DMA_FORMAL_RECORDS_MAX=7 -D DMA_FORMAL_OUTSTANDING_MAX=7 -D DMA_FORMAL_LENGTH_MAX=208 kfs_pkg.sv kfs_ram_1r1w.sv kfs_ram_read_mux.sv kfs_dma_fifo.sv kfs_dma_ingest.sv kfs_dma_ring.sv kfs_dma_axi_write.sv kfs_dma_one_ring.sv kfs_dma_formal.sv
system: read_slang --top kfs_dma_formal -D DMA_FORMAL_LENGTH_MAX=208 -D DMA_FORMAL_WATCH kfs_pkg.sv kfs_ram_1r1w.sv kfs_ram_read_mux.sv kfs_dma_fifo.sv kfs_dma_ingest.sv kfs_dma_ring.sv kfs_dma_axi_write.sv kfs_dma.sv kfs_dma_formal.sv
write: prep -top kfs_dma_axi_write_formal
write_cover: prep -top kfs_dma_axi_write_formal
slot0: prep -top kfs_dma_formal
slot1: prep -top kfs_dma_formal
system: prep -top kfs_dma_formal
# The slot table reads itself through the publish offset, which the SMT
# memory model takes for a loop, so the slot tasks map memories to flops
slot0: memory_map
slot1: memory_map
# Free space, FIFO levels and the distance to the next 4 KB boundary become
# free values, so the proof holds for any admission and burst-cut decision
slot0: cutpoint w:u_dma.u_ring.u_ingest.space_ok w:u_dma.u_ring.u_ingest.fifo_ok w:u_dma.u_ring.avail_q w:u_dma.u_ring.boundary_q
slot1: cutpoint w:u_dma.u_ring.u_ingest.space_ok w:u_dma.u_ring.u_ingest.fifo_ok w:u_dma.u_ring.avail_q w:u_dma.u_ring.boundary_q
slot0: opt_clean
slot1: opt_clean

[files]
../../rtl/common/kfs_pkg.sv
../../rtl/common/kfs_ram_1r1w.sv
../../rtl/common/kfs_ram_read_mux.sv
../../rtl/dma/kfs_dma_fifo.sv
../../rtl/dma/kfs_dma_ingest.sv
../../rtl/dma/kfs_dma_ring.sv
../../rtl/dma/kfs_dma_axi_write.sv
../../rtl/dma/kfs_dma.sv
../../rtl/dma/kfs_dma_ring_view.svh
kfs_dma_one_ring.sv
kfs_dma_axi_write_formal.sv
kfs_dma_formal.sv
