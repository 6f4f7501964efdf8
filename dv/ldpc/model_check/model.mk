# kpd_ldpc protocol models (Murphi, checked with rumur), outside CI.
# doc/ldpc_model_check.rst describes the models, their sizes and results.
#
# make model-ldpc translates each model with rumur, compiles the verifier
# with -O2 -mcx16 and runs it. The two product models must end with
# "No error found": every invariant, assertion and cover, the deadlock check
# and the progress rank.
# Each planted fault must be found, with the error named for it.
# A planted fault runs on one thread, so its counterexample (in run.log) is
# the shortest one and the same from run to run. Each run prints one PASS or
# FAIL line; any FAIL, a timeout included, makes the target exit non-zero.
# Everything is built in build/ldpc_model/model_check/<run>.

ROOT             ?= $(abspath .)
RUMUR            ?= rumur
LDPC_MC_CC       ?= cc
LDPC_MC_DIR      := $(ROOT)/dv/ldpc/model_check
LDPC_MC_BUILD    := $(ROOT)/build/ldpc_model/model_check
# a model must finish in five minutes; 0 threads = one a hardware thread
LDPC_MC_TIMEOUT  ?= 300
LDPC_MC_THREADS  ?= 0
# an extended regex: only the runs whose names match (all if empty)
LDPC_MC_ONLY     ?=

# One run a line: name, model, deadlock mode, one constant set to another
# value (- for none), expected result (pass, or an extended regex of the
# error that the planted fault must produce).
define LDPC_MC_RUNS
harq_order        harq_order  stuck      -                pass
cb_pipeline       cb_pipeline stuttering -                pass
harq_order_gate1  harq_order  stuck      GATE=1           data:|no read and write of one word
harq_order_gate2  harq_order  stuck      GATE=2           data:|no read and write of one word
harq_order_gate3  harq_order  stuck      GATE=3           data:|no read and write of one word
harq_order_issuer harq_order  stuck      ONE_ISSUER=true  deadlock
cb_pipeline_mut1  cb_pipeline stuttering MUTANT=1         deadlock|liveness
cb_pipeline_mut2  cb_pipeline stuttering MUTANT=2         buffer not owned|owns its buffer|one owner
endef
export LDPC_MC_RUNS

.PHONY: model-ldpc

model-ldpc:
	@mkdir -p $(LDPC_MC_BUILD)
	@command -v $(RUMUR) > /dev/null || { echo "FAIL model_ldpc: $(RUMUR) not found (apt-get install rumur)"; exit 1; }
	@status=0; passed=0; failed=0; \
	run() { \
	  name=$$1; model=$$2; dl=$$3; edit=$$4; expect=$$5; d=$(LDPC_MC_BUILD)/$$name; \
	  rm -rf $$d; mkdir -p $$d; \
	  if [ "$$edit" = - ]; then \
	    cp $(LDPC_MC_DIR)/$$model.m $$d/$$name.m; \
	  else \
	    sed -E "s/^(  $${edit%%=*} +: )[^;]+;/\1$${edit#*=};/" $(LDPC_MC_DIR)/$$model.m > $$d/$$name.m; \
	    if [ $$(diff $(LDPC_MC_DIR)/$$model.m $$d/$$name.m | grep -c '^>') != 1 ]; then \
	      echo "FAIL model_$$name: setting $$edit did not change exactly one line of $$model.m"; return 1; fi; \
	  fi; \
	  threads=$(LDPC_MC_THREADS); [ "$$expect" = pass ] || threads=1; \
	  $(RUMUR) --threads $$threads --deadlock-detection $$dl --colour off \
	    --output $$d/$$name.c $$d/$$name.m > $$d/rumur.log 2>&1 \
	    || { echo "FAIL model_$$name: rumur did not translate the model, see $$d/rumur.log"; return 1; }; \
	  $(LDPC_MC_CC) -O2 -mcx16 -o $$d/$$name $$d/$$name.c -lpthread > $$d/cc.log 2>&1 \
	    || { echo "FAIL model_$$name: the verifier did not compile, see $$d/cc.log"; return 1; }; \
	  start=$$(date +%s); \
	  timeout $(LDPC_MC_TIMEOUT) $$d/$$name > $$d/run.log 2>&1; rc=$$?; \
	  secs=$$(( $$(date +%s) - start )); \
	  size=$$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' $$d/run.log | tail -1); \
	  why=$$(awk '/error trace for the error/ { t = 1; next } t && NF { print; exit }' $$d/run.log); \
	  [ -n "$$why" ] || why=$$(grep -E 'not hit|failed|deadlock' $$d/run.log | head -1); \
	  why=$$(echo "$$why" | sed -e 's/^[[:space:]]*//' -e 's/^Assertion failed: [^ ]*: /assertion: /'); \
	  if [ $$rc = 124 ]; then \
	    echo "FAIL model_$$name: still running after $(LDPC_MC_TIMEOUT) s, see $$d/run.log"; return 1; fi; \
	  if [ "$$expect" = pass ]; then \
	    if [ $$rc = 0 ] && grep -q 'No error found' $$d/run.log && ! grep -q 'error(s) found' $$d/run.log; then \
	      echo "PASS model_$$name ($$size, $$secs s)"; return 0; fi; \
	    echo "FAIL model_$$name: $${why:-exit $$rc without its result}, see $$d/run.log"; return 1; \
	  fi; \
	  if [ $$rc != 0 ] && grep -q 'error(s) found' $$d/run.log && echo "$$why" | grep -Eq "$$expect"; then \
	    echo "PASS model_$$name (planted fault found: $$why)"; return 0; fi; \
	  echo "FAIL model_$$name: expected an error matching '$$expect', got: $${why:-none (exit $$rc)}, see $$d/run.log"; \
	  return 1; \
	}; \
	printf '%s\n' "$$LDPC_MC_RUNS" > $(LDPC_MC_BUILD)/runs.txt; \
	while read -r name model dl edit expect; do \
	  [ -n "$$name" ] || continue; \
	  if [ -n '$(LDPC_MC_ONLY)' ] && ! echo "$$name" | grep -Eq '$(LDPC_MC_ONLY)'; then continue; fi; \
	  if run "$$name" "$$model" "$$dl" "$$edit" "$$expect" < /dev/null; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); status=1; fi; \
	done < $(LDPC_MC_BUILD)/runs.txt; \
	echo "model-ldpc: $$passed passed, $$failed failed"; \
	exit $$status
