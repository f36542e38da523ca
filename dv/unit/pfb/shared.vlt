`verilator_config
// Warnings in the shared package and RAM wrappers belong to their own lint run.
lint_off -file "*/rtl/common/*"
