# kpd_ldpc_out unit tests: CRC tables against py3gpp, lint, and the testbench
# with the bound checker on random cases and on the throughput case
LDPC_OUT_BUILD := $(ROOT)/build/ldpc_out
LDPC_OUT_RTL   := $(ROOT)/rtl/common/kpd_fifo.v $(ROOT)/rtl/ldpc/kpd_ldpc_out_crc.v \
                  $(ROOT)/rtl/ldpc/kpd_ldpc_out_gear.v $(ROOT)/rtl/ldpc/kpd_ldpc_out_issue.v \
                  $(ROOT)/rtl/ldpc/kpd_ldpc_out_pack.v $(ROOT)/rtl/ldpc/kpd_ldpc_out_status.v \
                  $(ROOT)/rtl/ldpc/kpd_ldpc_out.v
LDPC_OUT_DV    := $(ROOT)/dv/sva/kpd_ldpc_out_checker.sv $(ROOT)/dv/unit/ldpc_out/tb_kpd_ldpc_out.sv
LDPC_OUT_INC   := -I$(ROOT)/rtl/ldpc -I$(ROOT)/rtl/ldpc/tables -I$(ROOT)/rtl/common
LDPC_OUT_HDR   := $(ROOT)/rtl/ldpc/kpd_ldpc_defs.vh $(wildcard $(ROOT)/rtl/ldpc/tables/kpd_ldpc_crc_*.vh)
LDPC_OUT_GEN   := $(ROOT)/dv/unit/ldpc_out/gen_ldpc_out_case.py
LDPC_OUT_SEEDS ?= 1 2 3 4 5 6 7 8
LDPC_OUT_SEED  ?= 1
LDPC_OUT_BIN   := $(LDPC_OUT_BUILD)/obj/Vtb_kpd_ldpc_out
PYTHON         ?= python3
VERILATOR      ?= verilator
SLANG          ?= slang

.PHONY: test-ldpc_out lint-ldpc_out tables-ldpc_out test-ldpc_out-sim

tables-ldpc_out:
	$(PYTHON) $(ROOT)/rtl/ldpc/tables/gen_ldpc_crc.py --check

lint-ldpc_out:
	$(VERILATOR) --lint-only -Wall $(LDPC_OUT_INC) --top-module kpd_ldpc_out $(LDPC_OUT_RTL)
	$(SLANG) $(LDPC_OUT_INC) --top kpd_ldpc_out $(LDPC_OUT_RTL)

$(LDPC_OUT_BIN): $(LDPC_OUT_RTL) $(LDPC_OUT_DV) $(LDPC_OUT_HDR)
	@mkdir -p $(LDPC_OUT_BUILD)
	$(VERILATOR) --binary --timing --assert -j 2 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	  $(LDPC_OUT_INC) --top-module tb_kpd_ldpc_out -Mdir $(LDPC_OUT_BUILD)/obj \
	  $(LDPC_OUT_RTL) $(LDPC_OUT_DV) > $(LDPC_OUT_BUILD)/build.log 2>&1 || \
	  (cat $(LDPC_OUT_BUILD)/build.log; exit 1)

# Every seed runs even when an earlier one fails, and the target fails after them.
test-ldpc_out: tables-ldpc_out lint-ldpc_out $(LDPC_OUT_BIN)
	@cd $(LDPC_OUT_BUILD) && status=0; \
	for seed in $(LDPC_OUT_SEEDS); do \
	  $(PYTHON) $(LDPC_OUT_GEN) --seed $$seed --out case_$$seed || status=1; \
	  ./obj/Vtb_kpd_ldpc_out +seed=$$seed +case=case_$$seed || status=1; \
	done; \
	$(PYTHON) $(LDPC_OUT_GEN) --mode perf --seed 1 --out case_perf || status=1; \
	./obj/Vtb_kpd_ldpc_out +perf +seed=1 +case=case_perf || status=1; \
	if [ $$status -ne 0 ]; then echo "FAIL test-ldpc_out"; exit 1; fi; \
	echo "PASS test-ldpc_out"
ifneq ($(SIM),)
	$(MAKE) --no-print-directory test-ldpc_out-sim
endif

test-ldpc_out-sim:
	@mkdir -p $(LDPC_OUT_BUILD)/sim
	$(PYTHON) $(LDPC_OUT_GEN) --seed $(LDPC_OUT_SEED) --out $(LDPC_OUT_BUILD)/sim/case
	cd $(LDPC_OUT_BUILD)/sim && $(call SIM_TB,$(ROOT)/rtl/ldpc $(ROOT)/rtl/ldpc/tables $(ROOT)/rtl/common,$(LDPC_OUT_RTL) $(LDPC_OUT_DV) +seed=$(LDPC_OUT_SEED) +case=case,tb_kpd_ldpc_out,$(LDPC_OUT_SEED))

# planted faults on copies of the RTL, run on the cases that test-ldpc_out wrote
.PHONY: mutants-ldpc_out
mutants-ldpc_out: test-ldpc_out
	$(ROOT)/dv/unit/ldpc_out/run_mutants.sh
