# Formal proofs of the FIFO, the list-decoder dispatcher, the scheduler, the
# LLR buffers, the planner's limits and the CRC check, and the same properties
# as concurrent assertions in the simulator
FORMAL_BUILD := $(ROOT)/build/formal
FORMAL_PY    := $(ROOT)/dv/formal/run_formal.py

# The planner proof takes two to three minutes alone and several times that
# while the other check groups load the machine.
FORMAL_TIMEOUT ?= 2400

.PHONY: formal formal-sim

formal:
	@mkdir -p $(FORMAL_BUILD)
	TMPDIR=/tmp $(PYTHON) $(FORMAL_PY) --build $(FORMAL_BUILD) --timeout $(FORMAL_TIMEOUT)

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
