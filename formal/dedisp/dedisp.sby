[tasks]
port
miter
data
data_cover
queue
queue_cover

[options]
port: mode prove
miter: mode prove
data: mode prove
data: depth 12
data_cover: mode cover
data_cover: depth 170
queue: mode prove
queue: depth 6
queue_cover: mode cover
queue_cover: depth 72
timeout 1800

[engines]
port: abc pdr
miter: abc pdr
data: smtbmc yices
data_cover: smtbmc yices
queue: smtbmc bitwuzla
queue_cover: smtbmc yices

[script]
port: read_slang --top kfs_dedisp_formal_overlay kfs_pkg.sv kfs_ram_sp.sv kfs_ram_read_mux.sv kfs_filterbank_table.sv kfs_filterbank_pack.sv kfs_filterbank.sv kfs_dedisp_formal_overlay.sv
miter: read_slang --top kfs_dedisp_formal_miter kfs_pkg.sv kfs_ram_sp.sv kfs_ram_read_mux.sv kfs_filterbank_table.sv kfs_filterbank_pack.sv kfs_filterbank.sv kfs_dedisp_formal_miter.sv
data: read_slang --top kfs_dedisp_formal_overlay -D OVERLAY_FORMAL_DATA kfs_pkg.sv kfs_ram_sp.sv kfs_ram_read_mux.sv kfs_filterbank_table.sv kfs_filterbank_pack.sv kfs_filterbank.sv kfs_dedisp_formal_overlay.sv
data_cover: read_slang --top kfs_dedisp_formal_overlay -D OVERLAY_FORMAL_DATA -D OVERLAY_FORMAL_COVER kfs_pkg.sv kfs_ram_sp.sv kfs_ram_read_mux.sv kfs_filterbank_table.sv kfs_filterbank_pack.sv kfs_filterbank.sv kfs_dedisp_formal_overlay.sv
queue: read_slang --top kfs_dedisp_formal_queue kfs_pkg.sv kfs_ram_read_mux.sv kfs_ram_1r1w.sv kfs_dedisp_queue.sv kfs_dedisp_formal_queue.sv
queue_cover: read_slang --top kfs_dedisp_formal_queue -D QUEUE_FORMAL_COVER kfs_pkg.sv kfs_ram_read_mux.sv kfs_ram_1r1w.sv kfs_dedisp_queue.sv kfs_dedisp_formal_queue.sv
port: prep -top kfs_dedisp_formal_overlay
miter: prep -top kfs_dedisp_formal_miter
data: prep -top kfs_dedisp_formal_overlay
data_cover: prep -top kfs_dedisp_formal_overlay
queue: prep -top kfs_dedisp_formal_queue
queue_cover: prep -top kfs_dedisp_formal_queue

[files]
../../rtl/common/kfs_pkg.sv
../../rtl/common/kfs_ram_sp.sv
../../rtl/common/kfs_ram_1r1w.sv
../../rtl/common/kfs_ram_read_mux.sv
../../rtl/filterbank/kfs_filterbank_table.sv
../../rtl/filterbank/kfs_filterbank_pack.sv
../../rtl/filterbank/kfs_filterbank.sv
../../rtl/dedisp/kfs_dedisp_queue.sv
kfs_dedisp_formal_overlay.sv
kfs_dedisp_formal_miter.sv
kfs_dedisp_formal_queue.sv
