[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 72
timeout 1800

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top kfs_ctrl_formal -D FORMAL kfs_pkg.sv kfs_ctrl_pps.sv kfs_ctrl_stats.sv kfs_ctrl_table.sv kfs_ctrl_run.sv kfs_ctrl.sv kfs_ctrl_formal.sv
prep -top kfs_ctrl_formal

[files]
../../rtl/common/kfs_pkg.sv
../../rtl/ctrl/kfs_ctrl_pps.sv
../../rtl/ctrl/kfs_ctrl_stats.sv
../../rtl/ctrl/kfs_ctrl_table.sv
../../rtl/ctrl/kfs_ctrl_run.sv
../../rtl/ctrl/kfs_ctrl.sv
kfs_ctrl_formal.sv
