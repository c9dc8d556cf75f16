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

.PHONY: synth

# Synthesize each unit of the 1024-channel build with its macros as black boxes
synth:
	UNITS="$(SYNTH_FULL_UNITS)" SYNTH_LIMIT=$(SYNTH_FULL_LIMIT) SYNTH_JOBS=$(SYNTH_JOBS) \
	  SYNTH_BIG="$(SYNTH_BIG)" SYNTH_DEADLINE="$(SYNTH_DEADLINE)" SYNTH_STEP=$(SYNTH_STEP) \
	  GBF_CHANNELS=1024 bash syn/synth.sh
