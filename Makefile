# Kalaupapa-FFTS build and test targets
SHELL := /bin/bash
export TMPDIR := /tmp

.PHONY: ci lint elab test mutants formal model targets synth timing pnr netlist coverage clean

ci:
	scripts/ci.sh

lint:
	scripts/lint.sh

elab:
	scripts/elab.sh

test:
	scripts/run_tests.sh

mutants:
	python3 scripts/mutants.py run

model:
	python3 dv/model/targets.py

targets:
	status=0; dv/tb/run_full.sh || status=1; dv/unit/fft/run_full.sh || status=1; exit $$status

synth:
	status=0; syn/run_synth.sh || status=1; python3 syn/report.py || status=1; exit $$status

timing:
	syn/timing_all.sh

# Layout pieces as module:LOG2_POINTS[:NAME=VALUE,...], one flow run at a time
PNR_PIECES ?= kfs_rst_sync:10 kfs_ctrl:10 kfs_ingress:10 kfs_integrator:10 kfs_filterbank:10 \
  kfs_separate_frame:13 kfs_separate_half:13:HALF=0 kfs_separate_half:13:HALF=1 kfs_separate_pair:13 \
  $(PNR_FFT_STAGES) kfs_fft_cmul:10 kfs_twiddle:10 kfs_fft_cross:10:LATENCY=146 \
  kfs_fft_frame:10 kfs_fft_rotator_frame:10:LATENCY=98 kfs_fft_rotator_frame:10:LATENCY=127 \
  kfs_fft_rotator_frame:10:LATENCY=138 kfs_fft_rotator_frame:10:LATENCY=143 \
  kfs_fft_rotator_index:10:PAIR=0 kfs_fft_rotator_index:10:PAIR=1 kfs_fft_rotator_index:10:PAIR=2 \
  kfs_fft_lane_index:10 \
  kfs_dma_ring:13:RING=0 kfs_dma_ring:10:RING=1,BEAT_W=128 kfs_dma_axi_write:10 \
  kfs_stokes_channel:10 kfs_stokes_frame:10 kfs_pfb_memory:10 kfs_pfb_lane:10 \
  kfs_sk_control:10 kfs_sk_channel:10 kfs_sk_eval:10 kfs_sk_schedule:10 \
  kfs_dedisp_curve:14 kfs_dedisp_walk_frame:10 kfs_dedisp_walk_lane:10 kfs_dedisp_port:10 \
  kfs_dedisp_boxcar:10 kfs_dedisp_select:10 kfs_dedisp_queue:10 kfs_dedisp_run:10
# The FFT pieces carry the LATENCY that kfs_fft gives each instance at 10,
# because it sets a constant in their frame position logic.
PNR_FFT_STAGES = kfs_fft_sdf_stage:10:STAGE=0,LATENCY=0 kfs_fft_sdf_stage:10:STAGE=1,LATENCY=65 \
  kfs_fft_sdf_stage:10:STAGE=2,LATENCY=101 kfs_fft_sdf_stage:10:STAGE=3,LATENCY=118 \
  kfs_fft_sdf_stage:10:STAGE=4,LATENCY=130 kfs_fft_sdf_stage:10:STAGE=5,LATENCY=135 \
  kfs_fft_sdf_stage:10:STAGE=6,LATENCY=141
pnr:
	status=0; for piece in $(PNR_PIECES); do \
	  syn/pnr.sh $$(tr ':,' '  ' <<< "$$piece") || status=1; done; exit $$status

# Netlist tests: synthesis, top-level scenario and reset from X. An entry is one
# testbench build of pieces joined by +, each written module[:LOG2_POINTS][:NAME=VALUE,...]
# (size 10 by default), and piece=<netlist.v> takes that netlist instead of synthesizing.
# FFT pieces carry the LATENCY that kfs_fft gives them, because it sets a constant
# in their logic. The DMA pieces run at 13, the layout size of ring 0.
NETLIST_FFT_STAGES = kfs_fft_sdf_stage:STAGE=0,LATENCY=0+kfs_fft_sdf_stage:STAGE=1,LATENCY=65+$\
  kfs_fft_sdf_stage:STAGE=2,LATENCY=101+kfs_fft_sdf_stage:STAGE=3,LATENCY=118+$\
  kfs_fft_sdf_stage:STAGE=4,LATENCY=130+kfs_fft_sdf_stage:STAGE=5,LATENCY=135+$\
  kfs_fft_sdf_stage:STAGE=6,LATENCY=141
NETLIST_FFT_PARTS = kfs_fft_frame+kfs_fft_cmul+kfs_twiddle+kfs_fft_cross:LATENCY=146+$\
  kfs_fft_rotator_frame:LATENCY=98+kfs_fft_rotator_frame:LATENCY=127+$\
  kfs_fft_rotator_frame:LATENCY=138+kfs_fft_rotator_frame:LATENCY=143+$\
  kfs_fft_rotator_index:PAIR=0+kfs_fft_rotator_index:PAIR=1+kfs_fft_rotator_index:PAIR=2+$\
  kfs_fft_lane_index
NETLIST_DMA_PIECES = kfs_dma_ring:13:RING=0+kfs_dma_ring:13:RING=1,BEAT_W=128+kfs_dma_axi_write:13
NETLIST_SEPARATE_PIECES = kfs_separate_frame:13+kfs_separate_half:13:HALF=0+$\
  kfs_separate_half:13:HALF=1+kfs_separate_pair:13
# The PFB, Stokes and SK pieces share one build.
NETLIST_PFB_PIECES = kfs_pfb_memory+kfs_pfb_lane
NETLIST_STOKES_PIECES = kfs_stokes_channel+kfs_stokes_frame
NETLIST_SK_PIECES = kfs_sk_control+kfs_sk_channel+kfs_sk_eval+kfs_sk_schedule
# The search pieces and the filterbank share one build at 13, the smallest size
# with a search case.
NETLIST_DEDISP_PIECES = kfs_dedisp_curve:13+kfs_dedisp_walk_frame:13+kfs_dedisp_walk_lane:13+$\
  kfs_dedisp_port:13+kfs_dedisp_boxcar:13+kfs_dedisp_select:13+kfs_dedisp_queue:13+$\
  kfs_dedisp_run:13+kfs_filterbank:13
NETLIST_UNITS ?= kfs_ctrl kfs_dma kfs_ingress kfs_pfb kfs_stokes+kfs_integrator kfs_sk \
                 kfs_filterbank $(NETLIST_FFT_STAGES) $(NETLIST_FFT_PARTS) $(NETLIST_SEPARATE_PIECES) \
                 $(NETLIST_DMA_PIECES) $(NETLIST_PFB_PIECES)+$(NETLIST_STOKES_PIECES)+$(NETLIST_SK_PIECES) \
                 $(NETLIST_DEDISP_PIECES)
netlist:
	status=0; for entry in $(NETLIST_UNITS); do syn/netlist_test $${entry//+/ } || status=1; done; exit $$status

coverage:
	scripts/coverage.sh

formal:
	formal/run.sh

clean:
	rm -rf build
