# Unit synthesis and timing

SYNTH_UNITS ?= lnk wgt win txd rxd das env reg seq cmp hlth scv
SYNTH_LIMIT ?= 1200
SYNTH_CORES ?= 2
SYNTH_STEP ?= all

.PHONY: synth-units

# Synthesize each unit of the 64-channel build and time it at the slow corner
synth-units:
	UNITS="$(SYNTH_UNITS)" SYNTH_LIMIT=$(SYNTH_LIMIT) NUM_CORES=$(SYNTH_CORES) SYNTH_STEP=$(SYNTH_STEP) \
	  bash syn/synth_units.sh

# Full-size synthesis and timing

SYNTH_JOBS ?= 3
SYNTH_FULL_LIMIT ?= 7200
SYNTH_FULL_UNITS ?= lnk txd env reg seq cmp scv hlth wgt win das rxd
SYNTH_BIG ?= wgt win das rxd
SYNTH_DEADLINE ?=

.PHONY: synth synth-top

# Synthesize each unit of the 1024-channel build with its macros as black
# boxes, then the whole 64-channel top, and fail if either fails
synth:
	status=0; \
	UNITS="$(SYNTH_FULL_UNITS)" SYNTH_LIMIT=$(SYNTH_FULL_LIMIT) SYNTH_JOBS=$(SYNTH_JOBS) \
	  SYNTH_BIG="$(SYNTH_BIG)" SYNTH_DEADLINE="$(SYNTH_DEADLINE)" SYNTH_STEP=$(SYNTH_STEP) \
	  GBF_CHANNELS=1024 bash syn/synth.sh || status=1; \
	$(MAKE) --no-print-directory synth-top || status=1; \
	exit $$status

# Whole-top synthesis and timing

SYNTH_TOP_LIMIT ?= 7200
SYNTH_TOP_CORES ?= 4
SYNTH_TOP_NETLIST ?=

# Synthesize the whole 64-channel top as one netlist and time it, with the
# paths between units
synth-top:
	SYNTH_LIMIT=$(SYNTH_TOP_LIMIT) NUM_CORES=$(SYNTH_TOP_CORES) SYNTH_STEP=$(SYNTH_STEP) \
	  SYNTH_TOP_NETLIST="$(SYNTH_TOP_NETLIST)" bash syn/synth_top.sh
