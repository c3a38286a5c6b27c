# OpenROAD-flow-scripts design configuration of ogv_top on ASAP7.
# OGV_ROOT (repository root) and OGV_CONFIG (edge or safety) are set by
# syn/run_synth.sh, syn/run_units.sh and syn/run_pnr.sh.
export DESIGN_NAME     = $(if $(OGV_TOP),$(OGV_TOP),ogv_top)
export DESIGN_NICKNAME = ogv_$(OGV_CONFIG)_$(DESIGN_NAME)
export PLATFORM        = asap7

export SYNTH_HDL_FRONTEND = slang
# OGV_SYNTH_EXTRA adds arguments to Yosys's synth command (e.g. -noshare,
# which skips the SAT-based resource sharing pass; measured below).
# syn/run_synth.sh keeps a run with it in a build folder of its own; the
# unit-by-unit synthesis does not, so set it there only on a clean build.
OGV_SYNTH_EXTRA          ?=
export SYNTH_ARGS         = -noabc $(OGV_SYNTH_EXTRA)
OGV_SYN_FILES            = $(shell bash $(OGV_ROOT)/syn/filelist.sh $(OGV_ROOT) syn)
export VERILOG_FILES      = $(if $(OGV_FILES),$(OGV_FILES),$(OGV_SYN_FILES))
export VERILOG_DEFINES    = -D OGV_ASAP7
export SDC_FILE           = $(OGV_ROOT)/syn/constraints.sdc

# The RTL top takes its configuration as a parameter; the glue netlist of the
# unit-by-unit synthesis (an elaborated ogv_top, read through OGV_FILES) has
# none.
ifeq ($(DESIGN_NAME),ogv_top)
ifeq ($(OGV_FILES),)
ifeq ($(OGV_CONFIG),safety)
export VERILOG_TOP_PARAMS = CONFIG 1
else
export VERILOG_TOP_PARAMS = CONFIG 0
endif
endif
endif

# Whole-design synthesis. Both configurations are synthesized unit by unit
# (syn/run_units.sh; make synth for the main configuration, make pnr for the
# safety-monitor one): syn/split_units.tcl writes every unit module of the
# elaborated ogv_top and the glue (ogv_top with the units as black boxes),
# the flow synthesizes each of them flat on its own, once, several at a time,
# in build/syn/<config>-units/<module>/, and OpenSTA times the glue's netlist
# linked with every unit's netlist against this SDC. These netlists are the
# ones of the sign-off: the gate-level test (syn/run_gls.sh, make gls) runs
# on the glue's netlist linked with every unit's, and make pnr
# (syn/run_pnr.sh) lays out each unit module from its own netlist, in its
# synthesis folder, where the flow continues from the synthesis result. The
# glue (the two reset synchronizers, the error-injection decode, the
# lane-compare merge and result select, the core idle term) is simulated but
# laid out nowhere (alone it would take the units' boundary nets as pins, or
# the units as macros around it; neither is set up): no layout runs the
# recovery and removal checks of the reset synchronizers after placement.
# syn/run_synth.sh safety synthesizes the safety-monitor ogv_top flat (about
# 260,000 cells); that netlist is laid out nowhere and is not the gate-level
# test's default (syn/run_gls.sh --flat runs the test on it). Why not the
# others for the main configuration:
# - flat: Yosys's SAT-based resource sharing pass on the whole design had not
#   ended after 75 minutes;
# - hierarchical (SYNTH_HIERARCHICAL): 3 h 03 min of Yosys plus 35 min of
#   reading on the loaded machine for 1,736,153 cells, in one process; the
#   flow's first "synth -run :fine" of that mode does not get SYNTH_ARGS.
# Unit by unit, each unit is what its own synthesis (syn/wrap/) maps, the
# units run side by side, and a unit whose elaborated design did not change
# is not synthesized again. Nothing is optimized across a unit boundary (as
# in the hierarchical mode): a unit's inputs tied to constants in ogv_top are
# not propagated into it. Measured on the RTL of commit 6ab273f, on the
# 8-core machine at a load average of 22 to 29 (each job got about 30% of a
# core): elaboration of ogv_top 62 min (18 min of CPU), safety-monitor FMA
# pipe 43 min (11 min of CPU, ABC 69% of it; 78,778 cells). Skipping SAT
# resource sharing (OGV_SYNTH_EXTRA=-noshare) was measured on the front end's
# wrapper (bash syn/run_synth.sh edge ogv_cmd_syn, RTL of commit fd61e68,
# NUM_CORES=1, load average about 20): Yosys's synthesis step 73.2 s of CPU
# by default, 63.3 s without sharing (ABC 59 s and 52 s of it; one run
# each), 20,400 cells and 2,817.3 um2 by default, 20,529 cells and
# 2,827.3 um2 without (setup WS +1,143.6 and +1,306.0 ps). Fewer seconds,
# more cells: the default keeps sharing. Not measured on the large units.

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

# The platform's fakeram and fakeregfile macros are abstracts (LEF and
# Liberty, no layout); the final GDS merge may leave both empty (the platform
# allows it for fakeram only).
export GDS_ALLOW_EMPTY = fake.*

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE :=

# The writeback network is pin-limited when laid out alone (every writer's
# beat in, every bank's write out: 1,084 pins in the safety-monitor
# configuration, more than the 1,064 pin positions of the die that 30%
# utilization gives); its die is sized for the pins instead.
ifeq ($(DESIGN_NAME),ogv_wb)
export CORE_UTILIZATION ?= 20
endif
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2
