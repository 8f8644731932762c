# Synthesis of one build on ASAP7

export PLATFORM = asap7
export DESIGN_NAME = $(SYNTH_TOP)
export DESIGN_NICKNAME = $(SYNTH_TOP)
export NUM_CORES = 4

# Expand a file list, following -F into nested lists
expand_list = $(foreach item,$(shell sed 's/^-F */-F:/' $(1)), \
	$(if $(filter -F:%,$(item)), \
		$(call expand_list,$(abspath $(dir $(1))$(patsubst -F:%,%,$(item)))), \
		$(abspath $(dir $(1))$(item))))

export VERILOG_FILES = $(strip $(call expand_list,$(SYNTH_FILE_LIST)))
export VERILOG_DEFINES = -D ISZ_ASAP7_MACROS
export SDC_FILE = $(dir $(DESIGN_CONFIG))constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE =

# RAM macros chosen by the wrappers
MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x32 fakeram7_128x64 \
	fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Allow the reciprocal ROMs of isz_rue (4096 x 15), which Yosys maps to logic.
# RAMs over 4,096 bits reach the macros through the wrappers, not through this limit.
export SYNTH_MEMORY_MAX_BITS = 65536

# Layout
export CORE_UTILIZATION ?= 40

# Size the rate port and the registers for their pins (4,194 and 4,579), because the
# pins of a block at 40 % would need a die perimeter about 1.5 times as long
ifneq ($(filter $(SYNTH_TOP),isz_rate_port isz_regs_c256),)
export CORE_UTILIZATION = 15
endif

# Size loss recovery for its 5,498 pins, which need a perimeter 1.3 times that at 40 %
ifneq ($(filter $(SYNTH_TOP),isz_loss_c256),)
export CORE_UTILIZATION = 20
endif

# Spread the ITT and TTT pools, whose 46 and 60 RAM macros and wide response
# buses overflow the horizontal tracks between the macros at 40 %
ifneq ($(filter $(SYNTH_TOP),isz_itt_pool_c256 isz_ttt_pool_c256),)
export CORE_UTILIZATION = 20
endif
export PLACE_DENSITY = 0.60

# Place the macros of the receive processor and the context store in one level of
# clusters. With two levels the annealer finds no legal shape for the clusters of small
# RAMs (MPL-0040).
ifneq ($(filter $(SYNTH_TOP),isz_rx_proc_c256 isz_ctx_store_c256),)
export RTLMP_MAX_LEVEL = 1
endif

# Keep the context store's 495 macros 8 um apart, because the power grid cannot fill the
# slivers that a 2 um halo leaves between them (PDN-0179)
ifneq ($(filter $(SYNTH_TOP),isz_ctx_store_c256),)
export MACRO_PLACE_HALO = 4 4
endif
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 20
export SETUP_SLACK_MARGIN = 0
export SKIP_LAST_GASP = 0
export PRE_CTS_TCL = $(dir $(DESIGN_CONFIG))pnr_hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))pnr_hold.tcl

# Let detailed placement move a cell up to 200 um. Cells that global placement leaves in
# the channels between RAM macros, and the hold buffers of inputs that reach flops near
# the macros, find no free site within the default 27 um.
export PLACE_REACH = 200 200
export DETAIL_PLACEMENT_ARGS = -max_displacement {$(PLACE_REACH)}

# Build the clock tree of the larger units from smaller buffers spaced 30 um apart. The
# default tree of BUFx24 drives long leaf wires and puts 430 to 800 ps of latency on the
# flops at WC, which every input path then has to match with hold buffers.
ifneq ($(filter $(SYNTH_TOP),isz_loss_c256 isz_itt_pool_c256 isz_ttt_pool_c256 isz_desc_pool_c256 \
	isz_tx_sched_c256 isz_ctx_store_c256 isz_rx_proc_c256 isz_txn_c256),)
export CTS_BUF_LIST = BUFx4_ASAP7_75t_R BUFx8_ASAP7_75t_R BUFx12f_ASAP7_75t_R
export CTS_BUF_DISTANCE = 30
endif
