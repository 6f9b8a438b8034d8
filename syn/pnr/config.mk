# one layout configuration for every unit, chosen by KHB_UNIT
KHB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
KHB_UNIT ?= timebase

# units behind interfaces are laid out through their flat wrappers
KHB_FLAT_UNITS := timebase ingress admission index bank release scrubber output service regs matcher

ifneq ($(filter $(KHB_UNIT),$(KHB_FLAT_UNITS)),)
export DESIGN_NAME = khb_$(KHB_UNIT)_flat
KHB_LIST := rtl/khb.f
KHB_WRAPPER := $(KHB_ROOT)/syn/pnr/$(DESIGN_NAME).sv
else ifeq ($(KHB_UNIT),top)
# the whole hit buffer, flat, so that the paths across units are timed
export DESIGN_NAME = khb_top
KHB_LIST := rtl/khb.f
KHB_WRAPPER :=
else ifeq ($(KHB_UNIT),cluster)
# the compressor is laid out whole in its default build, and its ports are flat already
export DESIGN_NAME = khb_cluster_top
KHB_LIST := rtl/khb_cluster.f
KHB_WRAPPER :=
else
$(error unknown layout unit $(KHB_UNIT))
endif

export PLATFORM = asap7
export DESIGN_NICKNAME = khb
export FLOW_VARIANT = $(KHB_UNIT)

export VERILOG_FILES = $(addprefix $(KHB_ROOT)/,$(shell cat $(KHB_ROOT)/$(KHB_LIST))) $(KHB_WRAPPER)
export VERILOG_DEFINES = -D KHB_FAKERAM
export SDC_FILE = $(KHB_ROOT)/syn/pnr/khb_pnr.sdc

# the whole block keeps the port budget of khb.sdc and adds the drive and load of its ports
ifeq ($(KHB_UNIT),top)
export SDC_FILE = $(KHB_ROOT)/syn/pnr/khb_top_pnr.sdc
export KHB_ROOT
endif

# the whole matcher fits one layout only with a shorter trigger queue
ifeq ($(KHB_UNIT),matcher)
export VERILOG_DEFINES += -D KHB_LAYOUT_SIZE
endif

# the compressor is past the cell budget of one layout with contexts of 64 records, so it is laid
# out with contexts of 32
ifeq ($(KHB_UNIT),cluster)
export VERILOG_DEFINES += -D KHB_CLUSTER_LAYOUT_SIZE
endif

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ram macros of the wrappers
KHB_MACROS := fakeram_256x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(KHB_MACROS),$(PLATFORM_HOME)/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(KHB_MACROS),$(PLATFORM_HOME)/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# hold repair over-fixes by 25 ps, because detailed routing moves the
# parasitics after the last repair and left a macro address pin 8 ps short
export HOLD_SLACK_MARGIN = 25

# floorplan
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY_LB_ADDON ?= 0.20

# per-corner slack after the final report
export POST_FINAL_REPORT_TCL = $(KHB_ROOT)/syn/pnr/khb_corner_slack.tcl

# slack of the whole block and its paths across units, on the parasitics of global routing
ifeq ($(KHB_UNIT),top)
export POST_GLOBAL_ROUTE_TCL = $(KHB_ROOT)/syn/pnr/khb_top_slack.tcl
endif

# The flat block left about 115 cells beside the bank data macros unplaced in detailed placement at
# 40% utilization with a 2 um halo, so it gets more room and a wider halo.
ifeq ($(KHB_UNIT),top)
export CORE_UTILIZATION = 30
export MACRO_PLACE_HALO = 6 6
endif
