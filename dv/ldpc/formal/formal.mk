# Formal proofs of kpd_ldpc's job order, output framing, buffer ownership,
# column scoreboard and AXI rules, and the same properties as concurrent
# assertions in the simulator and under Verilator
LDPC_FORMAL_BUILD := $(ROOT)/build/ldpc_formal
LDPC_FORMAL_PY    := $(ROOT)/dv/ldpc/formal/run_ldpc_formal.py
# The rx runs take about two minutes on a quiet machine and near fifteen
# under heavy load, so the limit of a single sby run leaves room.
LDPC_FORMAL_TIMEOUT ?= 1500
LDPC_FORMAL_JOBS    ?= 3
LDPC_FORMAL_INC     := $(ROOT)/rtl/ldpc $(ROOT)/rtl/ldpc/tables $(ROOT)/rtl/common
VERILATOR           ?= verilator

.PHONY: formal-ldpc formal-ldpc-sim

formal-ldpc:
	@mkdir -p $(LDPC_FORMAL_BUILD)
	TMPDIR=/tmp $(PYTHON) $(LDPC_FORMAL_PY) --build $(LDPC_FORMAL_BUILD) \
	  --timeout $(LDPC_FORMAL_TIMEOUT) --jobs $(LDPC_FORMAL_JOBS)

# Every bench runs in the simulator and under Verilator. A clean run must end
# without an assertion failure and with its activity line. Every planted
# fault runs in the simulator only, where the property that the proof names
# for it must fire, because a Verilator build of each copy would take longer
# than the whole target.
formal-ldpc-sim:
	@mkdir -p $(LDPC_FORMAL_BUILD)/sim
	@$(PYTHON) $(LDPC_FORMAL_PY) --build $(LDPC_FORMAL_BUILD) --sim-plan > $(LDPC_FORMAL_BUILD)/sim/plan.txt
	@pass=0; fail=0; \
	while IFS='|' read -r name top expect words; do \
	  if [ "$$expect" = "missing" ]; then \
	    echo "FAIL sim $$name: fault text not found in the product"; fail=$$((fail + 1)); continue; \
	  fi; \
	  defines=""; files=""; vdefines=""; \
	  for word in $$words; do \
	    case $$word in \
	      -D*) defines="$$defines +define+$${word#-D}"; vdefines="$$vdefines $$word";; \
	      *) files="$$files $$word";; \
	    esac; \
	  done; \
	  log=$(LDPC_FORMAL_BUILD)/sim/$$name.log; \
	  ( cd $(LDPC_FORMAL_BUILD)/sim && $(call SIM_TB,$(LDPC_FORMAL_INC),$$defines $$files,$$top,$(SEED)) ) \
	    > $$log 2>&1 < /dev/null; rc=$$?; \
	  tools=simulator; vrc=1; vlog=$(LDPC_FORMAL_BUILD)/sim/$$name.verilator.log; \
	  if [ "$$expect" = "-" ]; then \
	    tools="simulator verilator"; vdir=$(LDPC_FORMAL_BUILD)/verilator/$$name; rm -rf $$vdir; mkdir -p $$vdir; \
	    $(VERILATOR) --binary --timing --assert -j 2 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	      --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style $(addprefix -I,$(LDPC_FORMAL_INC)) $$vdefines \
	      --top-module $$top -Mdir $$vdir $$files > $$vlog 2>&1 < /dev/null \
	      && $$vdir/V$$top +verilator+seed+$(SEED) >> $$vlog 2>&1 < /dev/null; vrc=$$?; \
	  fi; \
	  for tool in $$tools; do \
	    if [ $$tool = simulator ]; then out=$$log; code=$$rc; else out=$$vlog; code=$$vrc; fi; \
	    if [ "$$expect" = "-" ]; then \
	      if [ $$code -eq 0 ] && grep -q " cycles" $$out && ! grep -q "%Error\|ERROR" $$out; then \
	        echo "PASS $$tool $$name: no assertion failed ($$(grep -h ' cycles' $$out | head -1))"; pass=$$((pass + 1)); \
	      else \
	        echo "FAIL $$tool $$name: exit $$code, see $$out"; fail=$$((fail + 1)); \
	      fi; \
	    elif grep -q "Scope: .*\.$$expect\$$" $$out; then \
	      echo "PASS $$tool fault $$name: caught by $$expect"; pass=$$((pass + 1)); \
	    else \
	      echo "FAIL $$tool fault $$name: $$expect did not fire (exit $$code)"; fail=$$((fail + 1)); \
	    fi; \
	  done; \
	done < $(LDPC_FORMAL_BUILD)/sim/plan.txt; \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]
