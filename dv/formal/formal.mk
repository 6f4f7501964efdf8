# Formal proofs of the FIFO, the list-decoder dispatcher, the scheduler, the
# LLR buffers, the planner's limits and the CRC check, and the same properties
# as concurrent assertions in the simulator
FORMAL_BUILD := $(ROOT)/build/formal
FORMAL_PY    := $(ROOT)/dv/formal/run_formal.py

# The planner proof takes two to three minutes alone and several times that
# while the other check groups load the machine.
FORMAL_TIMEOUT ?= 2400

# Every harness runs in its own process and folder, the longest first, and
# FORMAL_JOBS of them at a time. The harness list comes from the runner, so a
# new harness is never left out, and the total must match the runner's count
# of proofs and faults.
FORMAL_JOBS  ?= $(shell n=$$(nproc); echo $$(( n < 4 ? n : 4 )))
FORMAL_FIRST := plan sched crc llrbuf
FORMAL_UNITS  = $(shell cd $(ROOT)/dv/formal && $(PYTHON) -B -c \
                'import run_formal; print(" ".join(p[0] for p in run_formal.PROOFS))')
FORMAL_CHECKS = $(shell cd $(ROOT)/dv/formal && $(PYTHON) -B -c \
                'import run_formal as r; print(sum(len(p[4]) for p in r.PROOFS) + len(r.FAULTS))')

.PHONY: formal formal-sim

formal:
	@mkdir -p $(FORMAL_BUILD)
	@units="$(filter $(FORMAL_UNITS),$(FORMAL_FIRST)) $(filter-out $(FORMAL_FIRST),$(FORMAL_UNITS))"; \
	echo "harnesses: $$units, $(FORMAL_JOBS) at a time"; \
	for unit in $$units; do rm -rf $(FORMAL_BUILD)/$$unit; mkdir -p $(FORMAL_BUILD)/$$unit; done; \
	printf '%s\n' $$units | TMPDIR=/tmp xargs -P $(FORMAL_JOBS) -I{} sh -c \
	  '$(PYTHON) $(FORMAL_PY) --build $(FORMAL_BUILD)/{} --timeout $(FORMAL_TIMEOUT) --unit {} \
	   > $(FORMAL_BUILD)/{}/run.log 2>&1; echo $$? > $(FORMAL_BUILD)/{}/run.rc'; \
	status=0; passed=0; failed=0; : > $(FORMAL_BUILD)/results.txt; \
	for unit in $$units; do \
	  grep -v -E '^[0-9]+ passed, [0-9]+ failed$$' $(FORMAL_BUILD)/$$unit/run.log; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(FORMAL_BUILD)/$$unit/run.log | tail -1); \
	  rc=$$(cat $(FORMAL_BUILD)/$$unit/run.rc 2>/dev/null); \
	  if [ -z "$$line" ] || [ "$$rc" != 0 -a "$$rc" != 1 ]; then \
	    echo "FAIL formal_$$unit: the runner ended without its count (exit $$rc)"; failed=$$((failed + 1)); status=1; \
	  else \
	    passed=$$((passed + $${line%% *})); failed=$$((failed + $$(echo $$line | cut -d' ' -f3))); \
	    [ "$$rc" = 0 ] || status=1; \
	  fi; \
	  cat $(FORMAL_BUILD)/$$unit/results.txt >> $(FORMAL_BUILD)/results.txt 2>/dev/null; \
	done; \
	if [ $$((passed + failed)) -lt $(FORMAL_CHECKS) ]; then \
	  echo "FAIL formal_count: $$((passed + failed)) results, the runner holds $(FORMAL_CHECKS) checks"; \
	  failed=$$((failed + 1)); status=1; \
	fi; \
	echo "$$passed passed, $$failed failed"; exit $$status

# A clean run must finish without an assertion failure, and every planted
# fault must stop the simulator on the property that the proof names for it.
formal-sim:
	@mkdir -p $(FORMAL_BUILD)/sim
	@$(PYTHON) $(FORMAL_PY) --build $(FORMAL_BUILD) --sim-plan > $(FORMAL_BUILD)/sim/plan.txt
	@pass=0; fail=0; \
	while IFS='|' read -r name top expect files; do \
	  log=$(FORMAL_BUILD)/sim/$$name.log; \
	  if [ "$$expect" = "missing" ]; then \
	    echo "FAIL sim $$name: fault text not found in the product"; fail=$$((fail + 1)); continue; \
	  fi; \
	  ( cd $(FORMAL_BUILD)/sim && $(call SIM_TB,$(ROOT)/rtl/common $(ROOT)/rtl/tables,$$files,$$top,$(SEED)) ) \
	    > $$log 2>&1 < /dev/null; rc=$$?; \
	  if [ "$$expect" = "-" ]; then \
	    if [ $$rc -eq 0 ] && grep -q "cycles" $$log && ! grep -q "ERROR" $$log; then \
	      echo "PASS sim $$name: no assertion failed ($$(grep cycles $$log))"; pass=$$((pass + 1)); \
	    else \
	      echo "FAIL sim $$name: exit $$rc, see $$log"; fail=$$((fail + 1)); \
	    fi; \
	  elif [ $$rc -ne 0 ] && grep -q "Scope: .*\.$$expect\$$" $$log; then \
	    echo "PASS sim fault $$name: caught by $$expect"; pass=$$((pass + 1)); \
	  else \
	    echo "FAIL sim fault $$name: $$expect did not fire (exit $$rc)"; fail=$$((fail + 1)); \
	  fi; \
	done < $(FORMAL_BUILD)/sim/plan.txt; \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]
