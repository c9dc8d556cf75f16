# Unit synthesis and timing

SYNTH_UNITS ?= lnk wgt win txd rxd das env reg seq cmp
SYNTH_LIMIT ?= 1200
SYNTH_CORES ?= 2

.PHONY: synth-units

# Synthesize each unit of the 64-channel build and time it at the slow corner
synth-units:
	UNITS="$(SYNTH_UNITS)" SYNTH_LIMIT=$(SYNTH_LIMIT) NUM_CORES=$(SYNTH_CORES) bash syn/synth_units.sh
