# OpenROAD flow configuration for ASAP7, one unit or the whole block

UNIT ?= tce_top
SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_DIR := $(abspath $(SYN_DIR)/..)
ASAP7_DIR = $(FLOW_HOME)/platforms/asap7

# Layout wrappers in syn/ and the file list of the unit they draw on
RUN_LIST_tce_layout_rotate = rtl/tce_xform.f
RUN_LIST_tce_layout_sdf = rtl/tce_xform.f
RUN_LIST_tce_layout_cross = rtl/tce_xform.f
RUN_LIST_tce_layout_tapdet = rtl/tce_tapdet.f
RUN_LIST_tce_layout_ingest = rtl/tce_ingest.f
RUN_LIST_tce_layout_detect = rtl/tce_ingest.f
RUN_LIST_tce_layout_near = rtl/tce_ingest.f
RUN_LIST_tce_layout_refill = rtl/tce_refill.f
RUN_LIST_tce_layout_interp = rtl/tce_refill.f
RUN_LIST_tce_layout_xform = rtl/tce_xform.f

# Files that a run reads in place of files of its list
RUN_DROP_tce_layout_xform = rtl/tce_xform_sdf.sv rtl/tce_xform_rotate.sv rtl/tce_xform_cross.sv \
	rtl/tce_xform_reorder.sv
RUN_ADD_tce_layout_xform = syn/tce_layout_xform_stand_ins.sv

WRAPPER := $(wildcard $(SYN_DIR)/$(UNIT).sv)

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# Source files, from the file lists with nested lists expanded. A submodule
# without a list of its own takes the list of the unit that holds it.
expand_list = ${if $(1),${shell cd $(REPO_DIR) && sh -c 'expand() { \
	while read -r first second rest || [ -n "$$first" ]; do case "$$first" in \
	""|//*) ;; -f|-F) expand < "$$second" ;; *) echo "$(REPO_DIR)/$$first" ;; esac; done; }; \
	expand < $(1)'}}

ifneq ($(wildcard $(REPO_DIR)/rtl/$(UNIT).f),)
  UNIT_LISTS := rtl/$(UNIT).f
else
  UNIT_LISTS := $(or $(RUN_LIST_$(UNIT)),$(firstword $(shell cd $(REPO_DIR) && \
	grep -l -x 'rtl/$(UNIT).sv' $(filter-out %/tce_top.f,$(wildcard $(REPO_DIR)/rtl/*.f)))))
endif
ifeq ($(UNIT_LISTS),)
  $(error no file list holds $(UNIT))
endif
ifeq ($(UNIT),tce_top)
  SHARED_FILES :=
else
  SHARED_FILES := $(addprefix $(REPO_DIR)/,rtl/tce_pkg.sv rtl/tce_ram_sp.sv rtl/tce_rf_2p.sv)
endif

export VERILOG_FILES = $(SHARED_FILES) \
	$(filter-out $(addprefix $(REPO_DIR)/,$(RUN_DROP_$(UNIT))), \
	$(foreach list,$(UNIT_LISTS),$(call expand_list,$(list)))) \
	$(addprefix $(REPO_DIR)/,$(RUN_ADD_$(UNIT))) $(WRAPPER)
export VERILOG_DEFINES = -DSYNTHESIS
export SDC_FILE = $(SYN_DIR)/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
# A wrapper is flattened, so the lanes it leaves undriven are removed
ifneq ($(WRAPPER),)
  export SYNTH_HIERARCHICAL = 0
endif
export ADDER_MAP_FILE :=

# Macros behind the RAM wrappers
MACROS = fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(ASAP7_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(ASAP7_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners: setup at the slow corner, hold at the fast one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
# The eight macros of the reorder buffer with their halos take three quarters
# of a core sized for 30%, and the macro placer finds no legal placement
CORE_UTILIZATION_tce_xform_reorder = 25
export CORE_UTILIZATION ?= $(or $(CORE_UTILIZATION_$(UNIT)),30)
export PLACE_DENSITY ?= 0.55
# Macros 16 um apart, with only 2 um next to each blocked for standard
# cells. The RAM clock pins sit at a macro corner. With halos of 2 um the
# macro placer packed them against the die edge and into channels of 4 um
# that its blockages closed, so clock tree synthesis had to drive some
# tce_mem macros over 100 to 200 um of unbuffered wire, up to 500 ps after
# the registers. The flow reads MACRO_BLOCKAGE_HALO but does not apply it,
# so a hook does.
export MACRO_PLACE_HALO = 8 8
export MACRO_BLOCKAGE_HALO = 2
export POST_MACRO_PLACE_TCL = $(SYN_DIR)/macro_blockages.tcl

# Pins on every track, because a unit laid out alone has far more ports than
# a small die has pin slots at the default spacing of two tracks
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Hold repair aims 20 ps above zero, because routing moved one register-file
# address path of the delay-feedback run from a repaired slack to -3.8 ps at
# BC. The hold check itself stays at zero.
export HOLD_SLACK_MARGIN = 20

# Port delays counted from the clock tree once it is built
export PRE_CTS_TCL = $(SYN_DIR)/cts_ports.tcl

# Slack per corner and unrouted nets
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/final_checks.tcl

export TMPDIR = /tmp
