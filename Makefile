# Gabardine-BF build and check targets

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

JOBS ?= $(shell nproc)
TESTS ?=
export JOBS TESTS

# Share one object cache between the regression and the mutant copies
CCACHE_DIR ?= $(CURDIR)/build/ccache
export CCACHE_DIR

TOP := gbf_top
FILELIST := rtl/gbf.f
MACROS := $(sort $(wildcard rtl/common/macros/*.v))
WAIVERS := dv/lint/waivers.vlt
SLANG_WAIVERS := dv/lint/slang.f
SHIPPED := GBF_ASAP7_MACROS
DEFINES.1024 := $(addprefix +define+,$(SHIPPED))
DEFINES.64 := $(DEFINES.1024) +define+GBF_ARRAY_ROWS=1 +define+GBF_ARRAY_COLS=64

.PHONY: ci lint lint.1024 lint.64 lint.format test test-full coverage elab mutants model gate equiv clean

# Run the CI targets in order and print the wall and CPU time of each. The lint
# builds and the proofs run JOBS at a time, with each log kept in one piece.
CI_TARGETS := lint test coverage elab formal mutants
ci:
	@command -v /usr/bin/time >/dev/null || { echo "FAIL ci: /usr/bin/time not found (Debian package time)"; exit 1; }
	@mkdir -p build
	@: >build/ci_times.txt
	@status=0; \
	for target in $(CI_TARGETS); do \
	  flags=; case $$target in lint | formal) flags="-j$(JOBS) --output-sync=target" ;; esac; \
	  coverage=$${COVERAGE:-1}; [ $$target = mutants ] && coverage=0; \
	  echo "ci: make $$target"; \
	  COVERAGE=$$coverage /usr/bin/time -a -o build/ci_times.txt -f "$$target %e %U %S" \
	    $(MAKE) $$flags $$target || { status=1; echo "FAIL ci: make $$target"; break; }; \
	done; \
	echo; \
	echo "ci: time of each target (s)"; \
	grep -v '^Command' build/ci_times.txt | awk '{ printf "  %-9s wall %6.0f  CPU %6.0f\n", $$1, $$2, $$3 + $$4; wall += $$2; cpu += $$3 + $$4 } \
	  END { printf "  %-9s wall %6.0f  CPU %6.0f\n", "all", wall, cpu }'; \
	exit $$status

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

# Merge the coverage data of the last make test and check it against the targets
coverage:
	python3 dv/coverage/report.py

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

# Run the synthesized 64-channel top through one top-level test and the
# reset test from unknown state, outside CI
GATE_NETLIST ?=
GATE_CHECKS ?= siri reset
gate:
	GATE_NETLIST="$(GATE_NETLIST)" GATE_CHECKS="$(GATE_CHECKS)" bash dv/gate/run.sh

# Prove the refactors of dv/equiv/proofs.list equivalent, outside CI
equiv:
	bash dv/equiv/run.sh

clean:
	rm -rf build

include syn/synth.mk
include syn/pnr.mk
include dv/formal/formal.mk
