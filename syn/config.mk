# OpenROAD-flow-scripts design configuration of ogv_top on ASAP7.
# OGV_ROOT (repository root) and OGV_CONFIG (edge or safety) are set by
# syn/run_synth.sh and syn/run_pnr.sh.
export DESIGN_NAME     = $(if $(OGV_TOP),$(OGV_TOP),ogv_top)
export DESIGN_NICKNAME = ogv_$(OGV_CONFIG)_$(DESIGN_NAME)
export PLATFORM        = asap7

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
OGV_SYN_FILES            = $(shell bash $(OGV_ROOT)/syn/filelist.sh $(OGV_ROOT) syn)
export VERILOG_FILES      = $(if $(OGV_FILES),$(OGV_FILES),$(OGV_SYN_FILES))
export VERILOG_DEFINES    = -D OGV_ASAP7
export SDC_FILE           = $(OGV_ROOT)/syn/constraints.sdc

ifeq ($(DESIGN_NAME),ogv_top)
ifeq ($(OGV_CONFIG),safety)
export VERILOG_TOP_PARAMS = CONFIG 1
else
export VERILOG_TOP_PARAMS = CONFIG 0
# The main configuration (about 850,000 cells) is synthesized hierarchically:
# flat, Yosys's SAT-based resource sharing pass on the whole design had not
# ended after 75 minutes. Modules above the platform's SYNTH_MINIMUM_KEEP_SIZE
# stay blocks and are mapped one by one (the slang front end gives every
# instance a module of its own, so a repeated unit is mapped once per
# instance); nothing is optimized across a kept boundary, so the netlist is
# larger than a flat one and its paths are no shorter, as a rule.
export SYNTH_HIERARCHICAL ?= 1
endif
endif

# Macros the RAM wrappers may instantiate (the safety-monitor configuration
# forces the VRF, history, landing and store buffers into them): every shape
# that has a simulation model in rtl/common/macro_models.f (its fake* entries;
# the ogv_*_model entries are the models of the macro bodies, not macros).
OGV_MACROS ?= $(shell sed -n 's/.*macro_models\/\(fake[a-z0-9_]*\)\.s\{0,1\}v.*/\1/p' \
                $(OGV_ROOT)/rtl/common/macro_models.f)
ifeq ($(strip $(OGV_MACROS)),)
$(error no macro shape found in $(OGV_ROOT)/rtl/common/macro_models.f)
endif
export ADDITIONAL_LEFS = $(wildcard $(foreach m,$(OGV_MACROS),$(PLATFORM_DIR)/lef/$(m).lef))
export ADDITIONAL_LIBS = $(wildcard $(foreach m,$(OGV_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib))

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE :=

# The writeback network is pin-limited when laid out alone (every writer's
# beat in, every bank's write out: about 1,000 pins in the safety-monitor
# configuration, more than the 896 pin positions of the die that 40%
# utilization gives); its die is sized for the pins instead.
ifeq ($(DESIGN_NAME),ogv_wb)
export CORE_UTILIZATION ?= 30
endif
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2
