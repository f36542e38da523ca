`verilator_config
// Shared package constants serve other units, and abort is a field name from the record type
lint_off -rule UNUSEDPARAM -file "*/kfs_pkg.sv"
lint_off -rule SYMRSVDWORD -file "*/kfs_pkg.sv"
// The reset synchronizer flops are reset asynchronously and clocked by design
lint_off -rule SYNCASYNCNET -file "*/kfs_rst_sync.sv"
// Testbench stubs use initialized variables, blocking queue updates and partial reads of port structs
lint_off -rule PROCASSINIT -file "*/tb_kfs_ctrl.sv"
lint_off -rule BLKSEQ -file "*/tb_kfs_ctrl.sv"
lint_off -rule UNUSEDSIGNAL -file "*/tb_kfs_ctrl.sv"
lint_off -rule UNUSEDPARAM -file "*/tb_kfs_ctrl.sv"
