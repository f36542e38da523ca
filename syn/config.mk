# DESIGN
# run_synth.sh sets the KFS_ variables for one unit at a time.
export PLATFORM = asap7
export DESIGN_NAME = $(KFS_TOP)
export DESIGN_NICKNAME = $(KFS_UNIT)

export VERILOG_FILES = $(KFS_VERILOG_FILES)
export SDC_FILE = $(KFS_ROOT)/syn/constraint.sdc

# FRONTEND
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_DEFINES = -D KFS_ASAP7_MACROS
export VERILOG_TOP_PARAMS = $(KFS_TOP_PARAMS)

# RAM MACROS
# Every shape stays listed because the wrapper's shape case names them all,
# and the slang frontend refuses a module it cannot find in any branch.
KFS_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 \
             fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 \
             fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(KFS_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(KFS_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOW SETTINGS
export ADDER_MAP_FILE :=
# kfs_pfb_memory has 28 fakeram7_64x21 macros, whose 50 pins sit on M4 along
# an 11 um edge. With a 2 um halo the router could not reach them between
# neighbours and left about 1,100 shorts over the next macro, whose
# obstruction covers M1 to M4. A 6 um halo leaves a 12 um channel, and the
# lower utilization gives the room that the wider halos take.
# kfs_separate at 13 had 256 of the same macro. At 40% and 2 um the macro
# placer found no solution, and with 6 um halos it needed the core at 12%,
# whose detailed routing passed 24 GB. Its banks now take one
# fakeram7_128x64 each, and a half of the reorder buffer (kfs_separate_half,
# 32 macros) is placed with the 6 um halo at 30%, the densest core at which
# the macro placer found a tiling in trials at 30, 35 and 40%.
ifeq ($(KFS_TOP),kfs_pfb_memory)
export MACRO_PLACE_HALO = 6 6
export CORE_UTILIZATION ?= 30
else ifeq ($(KFS_TOP),kfs_separate_half)
export MACRO_PLACE_HALO = 6 6
export CORE_UTILIZATION ?= 30
else
export MACRO_PLACE_HALO = 2 2
endif
export GDS_ALLOW_EMPTY = fake.*

# POWER GRID
# In the first kfs_pfb_memory layout with the wider halo one fakeram7_64x21
# got no M4 to M5 via on VDD and failed the final connectivity check
# (PSM-0069). The pieces with that macro get the denser M5 straps of
# pdn_narrow.tcl, and so do the halves of the reorder buffer, whose
# fakeram7_128x64 have not been laid out with the standard straps.
KFS_NARROW_MACRO_TOPS = kfs_pfb_memory kfs_integrator kfs_separate_half
ifneq ($(filter $(KFS_TOP),$(KFS_NARROW_MACRO_TOPS)),)
export PDN_TCL = $(KFS_ROOT)/syn/pdn_narrow.tcl
endif

# FLOORPLAN AND PLACEMENT
# The reset synchronizer has a few cells, and at 40% its core is narrower
# than its two flops, so detailed placement fails.
ifeq ($(KFS_TOP),kfs_rst_sync)
export CORE_UTILIZATION ?= 10
endif
# The walk frame has about 3,800 ports for 30,000 cells, and at 40% its die
# edge had too few pin positions for them.
ifeq ($(KFS_TOP),kfs_dedisp_walk_frame)
export CORE_UTILIZATION ?= 36
endif
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.55

# HOLD REPAIR
# The flow repairs hold after clock tree synthesis and after global routing,
# on estimated wires, and not after detailed routing, so every piece repairs
# to 10 ps to leave room for the routed wires. It is a repair target, not a
# timing constraint, and sign-off still checks hold at 0. 10 ps stays under
# the 19 ps that a flop-to-flop path keeps without repair, so shift registers
# get no hold buffers from it.
# The DMA ring pieces and the low half of the reorder buffer repair to 30 ps.
# Their write-data registers feed RAM macros whose clock pins sit up to 23 ps
# later on the tree, and the routed wires took up to 17 ps from those paths.
ifeq ($(KFS_TOP),kfs_dma_ring)
export HOLD_SLACK_MARGIN ?= 30
endif
ifeq ($(KFS_TOP)$(findstring HALF 0,$(KFS_TOP_PARAMS)),kfs_separate_halfHALF 0)
export HOLD_SLACK_MARGIN ?= 30
endif
export HOLD_SLACK_MARGIN ?= 10

ifeq ($(KFS_TOP),kfs_sk_control)
export PRE_CTS_TCL = $(KFS_ROOT)/syn/hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(KFS_ROOT)/syn/hold_buffers.tcl
endif
