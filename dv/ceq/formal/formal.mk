# Formal proofs of the kpd_ceq input framing, credits and output order, and
# the same properties as concurrent assertions in the simulator
CEQ_FORMAL_BUILD := $(ROOT)/build/ceq_formal
CEQ_FORMAL_PY    := $(ROOT)/dv/ceq/formal/run_ceq_formal.py
# The bounded runs need under 2 minutes alone, but a loaded machine can
# stretch them past 5, so the wall-clock limit leaves room.
CEQ_FORMAL_TIMEOUT ?= 900
CEQ_FORMAL_JOBS    ?= 2

.PHONY: formal-ceq formal-ceq-sim

formal-ceq:
	@mkdir -p $(CEQ_FORMAL_BUILD)
	TMPDIR=/tmp $(PYTHON) $(CEQ_FORMAL_PY) --build $(CEQ_FORMAL_BUILD) --timeout $(CEQ_FORMAL_TIMEOUT) --jobs $(CEQ_FORMAL_JOBS)

# A clean run must finish without an assertion failure, and every planted
# fault must stop the simulator on the property that the proof names for it.
formal-ceq-sim:
	@mkdir -p $(CEQ_FORMAL_BUILD)/sim
	@$(PYTHON) $(CEQ_FORMAL_PY) --build $(CEQ_FORMAL_BUILD) --sim-plan > $(CEQ_FORMAL_BUILD)/sim/plan.txt
	@pass=0; fail=0; \
	while IFS='|' read -r name top expect files; do \
	  log=$(CEQ_FORMAL_BUILD)/sim/$$name.log; \
	  if [ "$$expect" = "missing" ]; then \
	    echo "FAIL sim $$name: fault text not found in the product"; fail=$$((fail + 1)); continue; \
	  fi; \
	  ( cd $(CEQ_FORMAL_BUILD)/sim && $(call SIM_TB,$(ROOT)/rtl/ceq $(ROOT)/rtl/common,$$files,$$top,$(SEED)) ) \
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
	done < $(CEQ_FORMAL_BUILD)/sim/plan.txt; \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]
