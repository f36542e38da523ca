[tasks]
pfb
filterbank
ingress
curve
cover
curve_cover

[options]
pfb: mode prove
filterbank: mode prove
ingress: mode prove
curve: mode prove
cover: mode cover
cover: depth 16
curve_cover: mode cover
curve_cover: depth 16
timeout 600

[engines]
pfb: abc pdr
filterbank: abc pdr
ingress: abc pdr
curve: abc pdr
cover: smtbmc yices
curve_cover: smtbmc yices

[script]
pfb: read_slang --top kfs_table_formal_pfb kfs_pkg.sv kfs_ram_sp.sv kfs_ram_read_mux.sv kfs_pfb_memory.sv kfs_pfb_lane.sv kfs_pfb.sv kfs_table_answer_checker.sv kfs_table_formal_port.sv kfs_table_formal_pfb.sv
filterbank: read_slang --top kfs_table_formal_filterbank kfs_pkg.sv kfs_ram_sp.sv kfs_ram_read_mux.sv kfs_filterbank_table.sv kfs_filterbank_pack.sv kfs_filterbank.sv kfs_table_answer_checker.sv kfs_table_formal_port.sv kfs_table_formal_filterbank.sv
ingress: read_slang --top kfs_table_formal_ingress kfs_pkg.sv kfs_ram_sp.sv kfs_ram_read_mux.sv kfs_ingress_diode.sv kfs_ingress_histogram.sv kfs_ingress_pattern.sv kfs_ingress_sine_table.sv kfs_ingress_source.sv kfs_ingress.sv kfs_table_answer_checker.sv kfs_table_formal_port.sv kfs_table_formal_ingress.sv
curve: read_slang --top kfs_table_formal_curve kfs_pkg.sv kfs_ram_sp.sv kfs_ram_read_mux.sv kfs_dedisp_curve.sv kfs_table_answer_checker.sv kfs_table_formal_port.sv kfs_table_formal_curve.sv
cover: read_slang --top kfs_table_formal_cover -D TABLE_FORMAL_COVER kfs_pkg.sv kfs_ram_sp.sv kfs_ram_read_mux.sv kfs_pfb_memory.sv kfs_pfb_lane.sv kfs_pfb.sv kfs_filterbank_table.sv kfs_filterbank_pack.sv kfs_filterbank.sv kfs_ingress_diode.sv kfs_ingress_histogram.sv kfs_ingress_pattern.sv kfs_ingress_sine_table.sv kfs_ingress_source.sv kfs_ingress.sv kfs_table_answer_checker.sv kfs_table_formal_port.sv kfs_table_formal_pfb.sv kfs_table_formal_filterbank.sv kfs_table_formal_ingress.sv kfs_table_formal_cover.sv
curve_cover: read_slang --top kfs_table_formal_curve -D TABLE_FORMAL_COVER kfs_pkg.sv kfs_ram_sp.sv kfs_ram_read_mux.sv kfs_dedisp_curve.sv kfs_table_answer_checker.sv kfs_table_formal_port.sv kfs_table_formal_curve.sv
pfb: prep -top kfs_table_formal_pfb
filterbank: prep -top kfs_table_formal_filterbank
ingress: prep -top kfs_table_formal_ingress
curve: prep -top kfs_table_formal_curve
cover: prep -top kfs_table_formal_cover
curve_cover: prep -top kfs_table_formal_curve

[files]
../../rtl/common/kfs_pkg.sv
../../rtl/common/kfs_ram_sp.sv
../../rtl/common/kfs_ram_read_mux.sv
../../rtl/pfb/kfs_pfb_memory.sv
../../rtl/pfb/kfs_pfb_lane.sv
../../rtl/pfb/kfs_pfb.sv
../../rtl/filterbank/kfs_filterbank_table.sv
../../rtl/filterbank/kfs_filterbank_pack.sv
../../rtl/filterbank/kfs_filterbank.sv
../../rtl/ingress/kfs_ingress_diode.sv
../../rtl/ingress/kfs_ingress_histogram.sv
../../rtl/ingress/kfs_ingress_pattern.sv
../../rtl/ingress/kfs_ingress_sine_table.sv
../../rtl/ingress/kfs_ingress_source.sv
../../rtl/ingress/kfs_ingress.sv
../../rtl/dedisp/kfs_dedisp_curve.sv
../../rtl/common/kfs_table_answer_checker.sv
kfs_table_formal_port.sv
kfs_table_formal_pfb.sv
kfs_table_formal_filterbank.sv
kfs_table_formal_ingress.sv
kfs_table_formal_curve.sv
kfs_table_formal_cover.sv
