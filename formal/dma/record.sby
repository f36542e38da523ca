[tasks]
chain0
chain1
burst0
burst1
words0
words1

[options]
chain0: mode prove
chain0: depth 1
chain1: mode prove
chain1: depth 1
burst0: mode prove
burst0: depth 1
burst1: mode prove
burst1: depth 1
words0: mode prove
words0: depth 1
words1: mode prove
words1: depth 1

[engines]
chain0: smtbmc bitwuzla
chain1: smtbmc bitwuzla
burst0: smtbmc bitwuzla
burst1: smtbmc bitwuzla
words0: smtbmc bitwuzla
words1: smtbmc bitwuzla

[script]
chain0: read_slang --top kfs_dma_formal -D DMA_FORMAL_SLOT -D DMA_FORMAL_ATOMIC -D DMA_FORMAL_LEMMAS -D DMA_FORMAL_ONE_RING=0 -D DMA_FORMAL_RECORDS_MAX=7 -D DMA_FORMAL_OUTSTANDING_MAX=7 -D DMA_FORMAL_LENGTH_MAX=208 kfs_pkg.sv kfs_ram_1r1w.sv kfs_ram_read_mux.sv kfs_dma_fifo.sv kfs_dma_ingest.sv kfs_dma_ring.sv kfs_dma_axi_write.sv kfs_dma_one_ring.sv kfs_dma_formal.sv
chain1: read_slang --top kfs_dma_formal -D DMA_FORMAL_SLOT -D DMA_FORMAL_ATOMIC -D DMA_FORMAL_LEMMAS -D DMA_FORMAL_ONE_RING=1 -D DMA_FORMAL_RECORDS_MAX=7 -D DMA_FORMAL_OUTSTANDING_MAX=7 -D DMA_FORMAL_LENGTH_MAX=208 kfs_pkg.sv kfs_ram_1r1w.sv kfs_ram_read_mux.sv kfs_dma_fifo.sv kfs_dma_ingest.sv kfs_dma_ring.sv kfs_dma_axi_write.sv kfs_dma_one_ring.sv kfs_dma_formal.sv
burst0: read_slang --top kfs_dma_formal -D DMA_FORMAL_SLOT -D DMA_FORMAL_ATOMIC -D DMA_FORMAL_LEMMAS -D DMA_FORMAL_CHAIN_LEMMAS -D DMA_FORMAL_BURSTS -D DMA_FORMAL_ONE_RING=0 -D DMA_FORMAL_RECORDS_MAX=7 -D DMA_FORMAL_OUTSTANDING_MAX=7 -D DMA_FORMAL_LENGTH_MAX=208 kfs_pkg.sv kfs_ram_1r1w.sv kfs_ram_read_mux.sv kfs_dma_fifo.sv kfs_dma_ingest.sv kfs_dma_ring.sv kfs_dma_axi_write.sv kfs_dma_one_ring.sv kfs_dma_formal.sv
burst1: read_slang --top kfs_dma_formal -D DMA_FORMAL_SLOT -D DMA_FORMAL_ATOMIC -D DMA_FORMAL_LEMMAS -D DMA_FORMAL_CHAIN_LEMMAS -D DMA_FORMAL_BURSTS -D DMA_FORMAL_ONE_RING=1 -D DMA_FORMAL_RECORDS_MAX=7 -D DMA_FORMAL_OUTSTANDING_MAX=7 -D DMA_FORMAL_LENGTH_MAX=208 kfs_pkg.sv kfs_ram_1r1w.sv kfs_ram_read_mux.sv kfs_dma_fifo.sv kfs_dma_ingest.sv kfs_dma_ring.sv kfs_dma_axi_write.sv kfs_dma_one_ring.sv kfs_dma_formal.sv
words0: read_slang --top kfs_dma_formal -D DMA_FORMAL_SLOT -D DMA_FORMAL_ATOMIC -D DMA_FORMAL_LEMMAS -D DMA_FORMAL_CHAIN_LEMMAS -D DMA_FORMAL_BURSTS -D DMA_FORMAL_BURST_LEMMAS -D DMA_FORMAL_WORDS -D DMA_FORMAL_ONE_RING=0 -D DMA_FORMAL_RECORDS_MAX=7 -D DMA_FORMAL_OUTSTANDING_MAX=7 -D DMA_FORMAL_LENGTH_MAX=208 kfs_pkg.sv kfs_ram_1r1w.sv kfs_ram_read_mux.sv kfs_dma_fifo.sv kfs_dma_ingest.sv kfs_dma_ring.sv kfs_dma_axi_write.sv kfs_dma_one_ring.sv kfs_dma_formal.sv
words1: read_slang --top kfs_dma_formal -D DMA_FORMAL_SLOT -D DMA_FORMAL_ATOMIC -D DMA_FORMAL_LEMMAS -D DMA_FORMAL_CHAIN_LEMMAS -D DMA_FORMAL_BURSTS -D DMA_FORMAL_BURST_LEMMAS -D DMA_FORMAL_WORDS -D DMA_FORMAL_ONE_RING=1 -D DMA_FORMAL_RECORDS_MAX=7 -D DMA_FORMAL_OUTSTANDING_MAX=7 -D DMA_FORMAL_LENGTH_MAX=208 kfs_pkg.sv kfs_ram_1r1w.sv kfs_ram_read_mux.sv kfs_dma_fifo.sv kfs_dma_ingest.sv kfs_dma_ring.sv kfs_dma_axi_write.sv kfs_dma_one_ring.sv kfs_dma_formal.sv
prep -top kfs_dma_formal
# The slot table reads itself through the publish offset, which the SMT
# memory model takes for a loop, so memories are mapped to flops
memory_map
# These tasks assume what the slot tasks of dma.sby prove, so they keep the
# slot tasks' model: the same defines, limits and free values
cutpoint w:u_dma.u_ring.u_ingest.space_ok w:u_dma.u_ring.u_ingest.fifo_ok w:u_dma.u_ring.avail_q w:u_dma.u_ring.boundary_q
opt_clean

[files]
../../rtl/common/kfs_pkg.sv
../../rtl/common/kfs_ram_1r1w.sv
../../rtl/common/kfs_ram_read_mux.sv
../../rtl/dma/kfs_dma_fifo.sv
../../rtl/dma/kfs_dma_ingest.sv
../../rtl/dma/kfs_dma_ring.sv
../../rtl/dma/kfs_dma_axi_write.sv
../../rtl/dma/kfs_dma_ring_view.svh
kfs_dma_one_ring.sv
kfs_dma_formal.sv
