# Gabardine-BF build and check targets

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

JOBS ?= $(shell nproc)
TESTS ?=
export JOBS TESTS

TOP := gbf_top
FILELIST := rtl/gbf.f
MACROS := $(sort $(wildcard rtl/common/macros/*.v))
WAIVERS := dv/lint/waivers.vlt
SLANG_WAIVERS := dv/lint/slang.f
SHIPPED := GBF_ASAP7_MACROS
DEFINES.1024 := $(addprefix +define+,$(SHIPPED))
DEFINES.64 := $(DEFINES.1024) +define+GBF_ARRAY_ROWS=1 +define+GBF_ARRAY_COLS=64

.PHONY: ci lint lint.1024 lint.64 lint.format test test-full elab mutants model clean

ci:
	$(MAKE) lint
	$(MAKE) test
	$(MAKE) elab
	$(MAKE) -j4 formal
	$(MAKE) mutants

lint: lint.format lint.1024 lint.64

# Check that every RTL file is as verible-verilog-format writes it
RTL_SOURCES := $(sort $(wildcard rtl/*/*.v rtl/include/*.vh))
lint.format:
	@command -v verible-verilog-format >/dev/null || { echo "FAIL lint: verible-verilog-format is not on PATH"; exit 1; }
	@mkdir -p build
	@echo "lint: verible-verilog-format on $(words $(RTL_SOURCES)) files"
	@bad=0; for f in $(RTL_SOURCES); do \
	  verible-verilog-format "$$f" >build/lint.format.tmp 2>&1 || { echo "FAIL lint: verible-verilog-format cannot read $$f"; bad=1; continue; }; \
	  cmp -s build/lint.format.tmp "$$f" || { echo "FAIL lint: $$f is not formatted"; bad=1; }; \
	done; rm -f build/lint.format.tmp; exit $$bad

# Lint one build with both tools
lint.1024 lint.64: lint.%:
	@mkdir -p build/lint
	@echo "lint: Verilator, $*-channel build"
	verilator --lint-only -Wall --top-module $(TOP) --Mdir build/lint/obj.$* $(WAIVERS) \
	  -f $(FILELIST) $(addprefix -v ,$(MACROS)) $(DEFINES.$*) 2>&1 | tee build/lint/verilator.$*.log
	@echo "lint: slang, $*-channel build"
	slang -q --top $(TOP) -Wextra -Werror -f $(SLANG_WAIVERS) \
	  -f $(FILELIST) $(addprefix -v ,$(MACROS)) $(DEFINES.$*) 2>&1 | tee build/lint/slang.$*.log
	@echo "lint: $*-channel build is clean"

test:
	bash dv/run_tests.sh

# Run the top-level tests of the 1024-channel build, whose testbench takes
# longer to build than a CI run should
test-full:
	TEST_LIST=dv/tests_full.list OUT=build/tests_full FIGURES=build/figures_full.txt bash dv/run_tests.sh

elab:
	DEFINES="$(SHIPPED)" bash syn/elab.sh

mutants:
	bash dv/mutants/run.sh

model:
	@test -f dv/protocol/run_models.sh || { echo "model: dv/protocol/run_models.sh not found"; exit 1; }
	bash dv/protocol/run_models.sh

clean:
	rm -rf build

include syn/synth.mk
include syn/pnr.mk
include dv/formal/formal.mk
