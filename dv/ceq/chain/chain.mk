# Chain test: kpd_ceq feeding the engine, from transmitted PDCCHs to found DCIs

CEQ_CHAIN_DIR       := $(ROOT)/dv/ceq/chain
CEQ_CHAIN_BUILD     := $(ROOT)/build/ceq_chain
CEQ_CHAIN_SCENARIOS := $(sort $(wildcard $(ROOT)/dv/tests/cases/ceq_chain/*.json))
CEQ_CHAIN_STIMS     := $(patsubst $(ROOT)/dv/tests/cases/ceq_chain/%.json,$(CEQ_CHAIN_BUILD)/cases/%.stim,$(CEQ_CHAIN_SCENARIOS))
CEQ_CHAIN_RTL_F     := $(CEQ_CHAIN_BUILD)/rtl.f
CEQ_CHAIN_BIN       := $(CEQ_CHAIN_BUILD)/obj/Vtb_chain
CEQ_CHAIN_JOBS      ?= 2
CEQ_CHAIN_SEED      ?= 1
CEQ_CHAIN_UNIT_DIRS := common tables top cfg plan llrbuf sched gather rr scl crc ceq
CEQ_CHAIN_INC       := rtl/common rtl/tables rtl/ceq
CEQ_CHAIN_RTL_SRC   := $(wildcard $(ROOT)/rtl/*/*.v $(ROOT)/rtl/*/*.vh) $(wildcard $(ROOT)/rtl/*.f)

# -O1 halves the C++ build of the engine, and the runs take seconds either way.
CEQ_CHAIN_VFLAGS := --binary --timing --timescale 1ns/1ps -j $(CEQ_CHAIN_JOBS) --top-module tb_chain --assert -Wno-fatal \
                    -Wno-lint -Wno-style --x-initial unique --x-assign unique \
                    $(addprefix -I$(ROOT)/,$(CEQ_CHAIN_INC)) \
                    $(addprefix -y $(ROOT)/rtl/,$(CEQ_CHAIN_UNIT_DIRS)) \
                    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
                    -f $(CEQ_CHAIN_RTL_F) $(CEQ_CHAIN_DIR)/tb_chain.sv

.PHONY: test-ceq-chain ceq-chain-build ceq-chain-stims

# Both file lists in one, each file once (the RAM wrapper is in both).
$(CEQ_CHAIN_RTL_F): $(wildcard $(ROOT)/rtl/kpd.f $(ROOT)/rtl/kpd_ceq.f)
	@mkdir -p $(CEQ_CHAIN_BUILD)
	@cat $(ROOT)/rtl/kpd.f $(ROOT)/rtl/kpd_ceq.f | sed -e '/^\s*$$/d' -e 's|^\([^/+-]\)|$(ROOT)/\1|' \
	  | awk '!seen[$$0]++' > $@

$(CEQ_CHAIN_BUILD)/cases/%.stim: $(ROOT)/dv/tests/cases/ceq_chain/%.json $(CEQ_CHAIN_DIR)/gen_chain.py \
                                 $(ROOT)/dv/scripts/gen_case.py
	@mkdir -p $(CEQ_CHAIN_BUILD)/cases
	$(PYTHON) $(CEQ_CHAIN_DIR)/gen_chain.py -o $(CEQ_CHAIN_BUILD)/cases $<

ceq-chain-stims: $(CEQ_CHAIN_STIMS)

$(CEQ_CHAIN_BIN): $(CEQ_CHAIN_RTL_F) $(CEQ_CHAIN_RTL_SRC) $(CEQ_CHAIN_DIR)/tb_chain.sv
	@mkdir -p $(CEQ_CHAIN_BUILD)
	@$(VERILATOR) $(CEQ_CHAIN_VFLAGS) --Mdir $(CEQ_CHAIN_BUILD)/obj -o Vtb_chain > $(CEQ_CHAIN_BUILD)/verilate.log 2>&1 \
	  || { tail -40 $(CEQ_CHAIN_BUILD)/verilate.log; echo "FAIL ceq_chain_build: see $(CEQ_CHAIN_BUILD)/verilate.log"; exit 1; }

ceq-chain-build: $(CEQ_CHAIN_BIN)

# Every scenario runs, each from the one binary, and the LLR beats that crossed
# are then compared with the kpd_ceq model. A run without its PASS line fails.
test-ceq-chain: $(CEQ_CHAIN_STIMS) $(CEQ_CHAIN_BIN)
	@passed=0; failed=0; \
	for s in $(CEQ_CHAIN_STIMS); do \
	  name=$$(basename $$s .stim); \
	  rm -f $(CEQ_CHAIN_BUILD)/$$name.llr; \
	  $(CEQ_CHAIN_BIN) +case=$$s +llr_dump=$(CEQ_CHAIN_BUILD)/$$name.llr \
	    +verilator+rand+reset+2 +verilator+seed+$(CEQ_CHAIN_SEED) > $(CEQ_CHAIN_BUILD)/$$name.log 2>&1; \
	  grep -E '^(PASS|FAIL|ERROR|tb_chain)' $(CEQ_CHAIN_BUILD)/$$name.log; \
	  if grep -q "^PASS tb_chain $$name:" $(CEQ_CHAIN_BUILD)/$$name.log; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); grep -q '^FAIL' $(CEQ_CHAIN_BUILD)/$$name.log \
	    || echo "FAIL tb_chain $$name: the run ended without its result, see $(CEQ_CHAIN_BUILD)/$$name.log"; fi; \
	  if [ -f $(CEQ_CHAIN_BUILD)/$$name.llr ] && \
	     $(PYTHON) $(CEQ_CHAIN_DIR)/check_chain_llr.py $$s $(CEQ_CHAIN_BUILD)/$$name.llr; \
	  then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); [ -f $(CEQ_CHAIN_BUILD)/$$name.llr ] \
	    || echo "FAIL check_chain_llr $$name: no LLR dump"; fi; \
	done; \
	echo "test-ceq-chain: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]
