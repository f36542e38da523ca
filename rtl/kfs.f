rtl/common/kfs_pkg.sv
rtl/common/kfs_ram_sp.sv
rtl/common/kfs_ram_1r1w.sv
rtl/common/kfs_ram_read_mux.sv
rtl/common/kfs_rst_sync.sv
rtl/ingress/kfs_ingress.sv
rtl/ingress/kfs_ingress_diode.sv
rtl/ingress/kfs_ingress_histogram.sv
rtl/ingress/kfs_ingress_pattern.sv
rtl/ingress/kfs_ingress_sine_table.sv
rtl/ingress/kfs_ingress_source.sv
rtl/pfb/kfs_pfb_memory.sv
rtl/pfb/kfs_pfb_lane.sv
rtl/pfb/kfs_pfb.sv
rtl/fft/kfs_fft.sv
rtl/fft/kfs_fft_butterfly.sv
rtl/fft/kfs_fft_cmul.sv
rtl/fft/kfs_fft_cross.sv
rtl/fft/kfs_fft_delay.sv
rtl/fft/kfs_fft_frame.sv
rtl/fft/kfs_fft_lane_index.sv
rtl/fft/kfs_fft_lane_rotator.sv
rtl/fft/kfs_fft_rotator.sv
rtl/fft/kfs_fft_rotator_frame.sv
rtl/fft/kfs_fft_rotator_index.sv
rtl/fft/kfs_fft_sdf_stage.sv
rtl/fft/kfs_twiddle.sv
rtl/fft/kfs_twiddle_table.sv
rtl/separate/kfs_separate_frame.sv
rtl/separate/kfs_separate_half.sv
rtl/separate/kfs_separate_pair.sv
rtl/separate/kfs_separate.sv
rtl/stokes/kfs_stokes_channel.sv
rtl/stokes/kfs_stokes_frame.sv
rtl/stokes/kfs_stokes.sv
rtl/sk/kfs_sk.sv
rtl/sk/kfs_sk_channel.sv
rtl/sk/kfs_sk_control.sv
rtl/sk/kfs_sk_eval.sv
rtl/sk/kfs_sk_schedule.sv
rtl/integrator/kfs_integrator.sv
rtl/filterbank/kfs_filterbank.sv
rtl/filterbank/kfs_filterbank_pack.sv
rtl/filterbank/kfs_filterbank_table.sv
rtl/dedisp/kfs_dedisp_curve.sv
rtl/dedisp/kfs_dedisp_walk_frame.sv
rtl/dedisp/kfs_dedisp_walk_lane.sv
rtl/dedisp/kfs_dedisp_walk.sv
rtl/dedisp/kfs_dedisp_port.sv
rtl/dedisp/kfs_dedisp_boxcar.sv
rtl/dedisp/kfs_dedisp_select.sv
rtl/dedisp/kfs_dedisp_queue.sv
rtl/dedisp/kfs_dedisp_run.sv
rtl/dedisp/kfs_dedisp.sv
rtl/dma/kfs_dma.sv
rtl/dma/kfs_dma_axi_write.sv
rtl/dma/kfs_dma_fifo.sv
rtl/dma/kfs_dma_ingest.sv
rtl/dma/kfs_dma_ring.sv
rtl/ctrl/kfs_ctrl.sv
rtl/ctrl/kfs_ctrl_pps.sv
rtl/ctrl/kfs_ctrl_run.sv
rtl/ctrl/kfs_ctrl_stats.sv
rtl/ctrl/kfs_ctrl_table.sv
rtl/top/kfs_top.sv
