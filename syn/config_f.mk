export HRL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
HRL_UNIT ?= top

export DESIGN_NAME = hrl_top
export DESIGN_NICKNAME = hrl_f
export PLATFORM = asap7

export VERILOG_FILES = $(addprefix $(HRL_ROOT)/,$(filter %.sv,$(file < $(HRL_ROOT)/rtl/hrl_f.f)))

# A unit of hrl_top is laid out on its own, as its own top, from this config and SDC.
HRL_UNITS = loop ingest emit hitbuf ctl
ifneq ($(HRL_UNIT),top)
ifeq ($(filter $(HRL_UNIT),$(HRL_UNITS)),)
$(error HRL_UNIT must be top or one of $(HRL_UNITS))
endif
export DESIGN_NAME = hrl_$(HRL_UNIT)
export DESIGN_NICKNAME = hrl_f_$(HRL_UNIT)
endif

export VERILOG_DEFINES = -DSYNTHESIS
export SDC_FILE = $(HRL_ROOT)/syn/constraint_f.sdc

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# memory macros, the shapes that hrl_ram_sp chooses
HRL_MACROS = fakeram7_2048x39 fakeram7_128x64 fakeram7_256x32
export ADDITIONAL_LEFS = $(foreach macro,$(HRL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(HRL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# corners
export CORNER = WC
export CORNERS = WC BC
# the fakeram Liberty has no corners, so memory paths take the same figures at WC and BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
# the die is sized for the macros, and detailed routing memory follows the die
export CORE_UTILIZATION = 50
# the halos of the commit queue's many small macros need more than half of a core at 50%
ifeq ($(HRL_UNIT),ingest)
export CORE_UTILIZATION = 25
endif
# the macros of emit are placed by hand, in two rows of back-to-back pairs
ifeq ($(HRL_UNIT),emit)
# the flow takes exactly one way of sizing the core
export CORE_UTILIZATION =
export DIE_AREA = 0 0 214.92 359.37
export CORE_AREA = 1.08 1.08 213.84 358.29
export MACRO_PLACEMENT_TCL = $(HRL_ROOT)/syn/hrl_emit_macros.tcl
endif
export PLACE_DENSITY = 0.55
# wide channels keep rows between the macros, where clock buffers are placed
export MACRO_PLACE_HALO = 5 2

# hitbuf's macros with halos fill more than the core that routing fits in memory
ifeq ($(HRL_UNIT),hitbuf)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 297.162 357.75
export CORE_AREA = 1.08 1.08 296.082 356.67
export MACRO_PLACEMENT_TCL = $(HRL_ROOT)/syn/hrl_hitbuf_macros.tcl
# the macro placer counts the halos of the placed macros against the core
export MACRO_PLACE_HALO = 0 0
# the last payload column backs onto the right edge, where M4 pins would face its blockage
export PLACE_PINS_ARGS = -exclude right:*
# a dummy load that clock tree synthesis adds finds no site between the macros
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -dont_use_dummy_load
endif

# Hold is repaired to 20 ps, because no repair follows detailed routing and its parasitics took
# 4 ps from a ctl input path that global routing left at zero.
export HOLD_SLACK_MARGIN = 20
