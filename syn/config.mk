# OpenROAD flow configuration for ASAP7

GBF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Look up the setting of this unit in a per-unit table
gbf_unit = $(strip $($(1).$(DESIGN_NAME)))

# Design and build size
export PLATFORM = asap7
export DESIGN_NAME ?= gbf_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
GBF_CHANNELS ?= 64
GBF_ARRAY_ROWS ?= 1

# Array of each unit's layout in make pnr. gbf_rxd is laid out in the 8x8
# array, because in the 1x64 array its 64 column terms would need a die of
# about 290 um, whose detailed router would not fit the machine.
GBF_PNR_ARRAY_ROWS.gbf_rxd = 8
GBF_PNR_ARRAY_ROWS := $(or $(call gbf_unit,GBF_PNR_ARRAY_ROWS),1)
ifeq ($(GBF_CHANNELS),64)
  ifeq ($(filter 1 8,$(GBF_ARRAY_ROWS)),)
    $(error GBF_ARRAY_ROWS must be 1 or 8 in the 64-channel build)
  endif
  GBF_SIZE_DEFINES = -D GBF_ARRAY_ROWS=$(GBF_ARRAY_ROWS) -D GBF_ARRAY_COLS=$(shell echo $$((64 / $(GBF_ARRAY_ROWS))))
else ifeq ($(GBF_CHANNELS),1024)
  GBF_SIZE_DEFINES =
else
  $(error GBF_CHANNELS must be 64 or 1024)
endif
ifneq ($(GBF_WIN_DEPTH),)
  GBF_SIZE_DEFINES += -D GBF_WIN_DEPTH=$(GBF_WIN_DEPTH)
endif

# Sources from the design file list
export VERILOG_FILES = $(addprefix $(GBF_ROOT)/,$(shell grep -v -E '^[[:space:]]*(\+|//|$$)' $(GBF_ROOT)/rtl/gbf.f))
export VERILOG_INCLUDE_DIRS = $(GBF_ROOT)/rtl/include
export VERILOG_DEFINES = -D GBF_ASAP7_MACROS $(GBF_SIZE_DEFINES)
export SDC_FILE = $(GBF_ROOT)/syn/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Let the constant ROMs of gbf_das_recip (512x11) and gbf_rxd_ap (256x20)
# through the memory check. They map to logic, and every RAM over 4096 bits
# is already a macro behind the RAM wrappers.
export SYNTH_MEMORY_MAX_BITS = 5632

# Memory macros, one for each simulation model in rtl/common/macros
GBF_MACROS = $(basename $(notdir $(wildcard $(GBF_ROOT)/rtl/common/macros/*.v)))
export ADDITIONAL_LEFS = $(foreach macro,$(GBF_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(GBF_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Leave rows between the window macro columns of gbf_win for the clock
# buffers of its macros. With 2 um halos the macros filled its core, and the
# legalization after the clock tree moved those buffers up to 153 um, so the
# macros saw the clock 482 ps after the latest register. The flow reads
# MACRO_BLOCKAGE_HALO but never applies it, so it is not set.
GBF_MACRO_PLACE_HALO.gbf_win = 4 2 # macro clock at most 36.5 ps after the latest register in a trial
GBF_MACRO_PLACE_HALO := $(call gbf_unit,GBF_MACRO_PLACE_HALO)
ifneq ($(GBF_MACRO_PLACE_HALO),)
  export MACRO_PLACE_HALO = $(GBF_MACRO_PLACE_HALO)
endif

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Repair hold with a margin, because a hold path into a fakeregfile write
# enable (50 ps hold time) that met after global route ended 4.9 ps short at
# BC on the detailed route's parasitics
export HOLD_SLACK_MARGIN = 20

# Let the repair after the clock tree insert more buffers in a unit with
# many short hold paths into its macros or to its outputs, where the flow
# stops at 20% of the instances. The buffer figures are hold census
# estimates from synthesis.
GBF_REPAIR_BUFFER_PERCENT.gbf_hlth = 45 # 2137 macro hold endpoints, about 11,800 buffers (31%) with 150 ps for the macros
GBF_REPAIR_BUFFER_PERCENT := $(call gbf_unit,GBF_REPAIR_BUFFER_PERCENT)
export GBF_REPAIR_BUFFER_PERCENT

# Repair after the clock tree in a step of its own for every unit, because
# the port delays must be referred to the new tree before hold is repaired,
# and the flow repairs before POST_CTS_TCL runs
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(GBF_ROOT)/syn/cts_repair.tcl

# Floorplan
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# Spread the pins of a unit whose pins would otherwise bunch in the middle
# of each edge of a die sized for them. The pin distance is the least
# spacing on each pin layer, in um. A unit can also take its own placement
# density.
GBF_PIN_DISTANCE.gbf_das = 0.45 # 2488 slots for 2182 pins on a 140 um die
GBF_PLACE_DENSITY.gbf_win = 0.30 # global route overflow cleared in 11 extra iterations in a trial, 20,353 left after 5 at 0.60
GBF_PLACE_DENSITY := $(call gbf_unit,GBF_PLACE_DENSITY)
GBF_PIN_DISTANCE := $(call gbf_unit,GBF_PIN_DISTANCE)
ifneq ($(GBF_PLACE_DENSITY),)
  export PLACE_DENSITY = $(GBF_PLACE_DENSITY)
endif
ifneq ($(GBF_PIN_DISTANCE),)
  export PLACE_PINS_ARGS = -min_distance $(GBF_PIN_DISTANCE)
endif

# Put the pins on two layers of each edge
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# Size the die of a unit whose ports need more edge than its cell area
# gives. A listed side leaves about 0.75 um of edge for each pin on each
# pin layer (port bits x 0.75 / 8). The unlisted units are sized by
# CORE_UTILIZATION, because their cell and macro area gives the longer edge.
GBF_DIE_SIDE.gbf_reg = 190 # 2068 port bits, 3754 um2 of cells
GBF_DIE_SIDE.gbf_das = 140 # 2182 port bits, 6077 um2 of cells, router memory grows with the die
GBF_DIE_SIDE := $(call gbf_unit,GBF_DIE_SIDE)
ifneq ($(GBF_DIE_SIDE),)
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 $(GBF_DIE_SIDE) $(GBF_DIE_SIDE)
  export CORE_AREA = 2 2 $(shell echo $$(($(GBF_DIE_SIDE) - 2))) $(shell echo $$(($(GBF_DIE_SIDE) - 2)))
endif
