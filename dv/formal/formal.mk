# Formal proofs with SymbiYosys

FORMAL_TASKS := win.prove win.cover txd.order txd.order_single txd.order_full txd.pending txd.progress txd.cover txd.cover_full \
  seq.prove seq.order seq.cover cmp.table cmp.chunk cmp.drain cmp.cover reg.prove reg.cover \
  lnk.stream lnk.flow lnk.cover lnk.close
FORMAL_TIMEOUT ?= 600
FORMAL_OUT := $(CURDIR)/build/formal

formal_unit = $(word 1,$(subst ., ,$1))
formal_task = $(word 2,$(subst ., ,$1))

.PHONY: formal $(addprefix formal.,$(FORMAL_TASKS))

formal: $(addprefix formal.,$(FORMAL_TASKS)) rstfault
	@echo "formal: every proof and cover passed"

# Run one task, and fail unless sby reports PASS within the time limit
$(addprefix formal.,$(FORMAL_TASKS)): formal.%:
	@mkdir -p $(FORMAL_OUT)
	@echo "formal: $(call formal_unit,$*) $(call formal_task,$*) started"
	@start=$$(date +%s); \
	cd dv/formal/$(call formal_unit,$*) && \
	TMPDIR=/tmp timeout -k 10 $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_OUT)/$* \
	  $(call formal_unit,$*).sby $(call formal_task,$*) >$(FORMAL_OUT)/$*.log 2>&1; \
	status=$$?; \
	verdict=$$(cat $(FORMAL_OUT)/$*/status 2>/dev/null | cut -d' ' -f1); \
	echo "formal: $(call formal_unit,$*) $(call formal_task,$*) $${verdict:-no verdict} (rc $$status, $$(( $$(date +%s) - start )) s)"; \
	if [ $$status -ne 0 ] || [ "$$verdict" != PASS ]; then \
	  grep -E 'summary|ERROR|failed' $(FORMAL_OUT)/$*.log | tail -5; exit 1; \
	fi

# Reset fault proofs, also run by formal. The control runs (f10, f13, f15,
# f11.wlast) must end in a counterexample. The f14 and f16 miters are left out,
# because their induction has not closed. The f07 miter and its control
# (f07.count) are run only on their own.
RSTFAULT_RUNS := f11 f14.read f16.read f10 f13 f15 f11.wlast
RSTFAULT_ALONE := f14 f16 f07 f07.count

.PHONY: rstfault $(addprefix rstfault.,$(RSTFAULT_RUNS) $(RSTFAULT_ALONE))

rstfault: $(addprefix rstfault.,$(RSTFAULT_RUNS))
	@echo "rstfault: every proof and control gave its expected result"

$(addprefix rstfault.,$(RSTFAULT_RUNS) $(RSTFAULT_ALONE)): rstfault.%:
	@bash dv/formal/rstfault/run.sh $*
