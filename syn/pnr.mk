# Unit place and route

PNR_UNITS ?= reg lnk hlth seq wgt das cmp env txd rxd scv win
PNR_CORES ?= $(shell nproc)
PNR_LIMIT ?= 10800
PNR_STEP ?= all

.PHONY: pnr

# Place and route each unit of the 64-channel build and check it at both corners
pnr:
	UNITS="$(PNR_UNITS)" NUM_CORES=$(PNR_CORES) PNR_LIMIT=$(PNR_LIMIT) PNR_STEP=$(PNR_STEP) \
	  bash syn/pnr.sh

.PHONY: pnr-standin

# Lay out the two clock stand-ins and check their port reference
pnr-standin:
	STANDIN_STEP=$(PNR_STEP) bash syn/pnr_standin.sh
