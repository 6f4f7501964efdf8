# kpd_ldpc_job unit tests: vectors from the TS 38.212 formulas, checked against
# py3gpp, and the testbench with the bound checker, built by Verilator and,
# where the simulator's command is defined, run there as well
LDPC_JOB_BUILD := $(ROOT)/build/ldpc_job
LDPC_JOB_RTL   := $(ROOT)/rtl/ldpc/kpd_ldpc_job_div.v $(ROOT)/rtl/ldpc/kpd_ldpc_job_lift.v \
                  $(ROOT)/rtl/ldpc/kpd_ldpc_job_derive.v $(ROOT)/rtl/ldpc/kpd_ldpc_job.v
LDPC_JOB_DV    := $(ROOT)/dv/sva/kpd_ldpc_job_checker.sv $(ROOT)/dv/unit/ldpc_job/tb_kpd_ldpc_job.sv
LDPC_JOB_INC   := -I$(ROOT)/rtl/ldpc -I$(ROOT)/rtl/ldpc/tables
LDPC_JOB_GEN   := $(ROOT)/dv/unit/ldpc_job/gen_job_vectors.py
LDPC_JOB_SEEDS ?= 1 2 3
LDPC_JOB_SEED  ?= 1
LDPC_JOB_COUNT ?= 600
VERILATOR      ?= verilator
SLANG          ?= slang
PYTHON         ?= python3

.PHONY: test-ldpc_job lint-ldpc_job test-ldpc_job-sim

lint-ldpc_job:
	$(VERILATOR) --lint-only -Wall $(LDPC_JOB_INC) --top-module kpd_ldpc_job $(LDPC_JOB_RTL)
	$(SLANG) $(LDPC_JOB_INC) --top kpd_ldpc_job $(LDPC_JOB_RTL)

$(LDPC_JOB_BUILD)/obj/Vtb_kpd_ldpc_job: $(LDPC_JOB_RTL) $(LDPC_JOB_DV) $(ROOT)/rtl/ldpc/kpd_ldpc_defs.vh $(ROOT)/rtl/ldpc/tables/kpd_ldpc_lift_table.vh
	@mkdir -p $(LDPC_JOB_BUILD)
	$(VERILATOR) --binary --timing --assert -j 2 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	  $(LDPC_JOB_INC) --top-module tb_kpd_ldpc_job -Mdir $(LDPC_JOB_BUILD)/obj \
	  $(LDPC_JOB_RTL) $(LDPC_JOB_DV) > $(LDPC_JOB_BUILD)/build.log 2>&1 || \
	  (cat $(LDPC_JOB_BUILD)/build.log; exit 1)

test-ldpc_job: lint-ldpc_job $(LDPC_JOB_BUILD)/obj/Vtb_kpd_ldpc_job
	cd $(LDPC_JOB_BUILD) && status=0; \
	for seed in $(LDPC_JOB_SEEDS); do \
	  echo "seed $$seed"; \
	  $(PYTHON) $(LDPC_JOB_GEN) --defs $(ROOT)/rtl/ldpc/kpd_ldpc_defs.vh --out vectors_$$seed \
	    --seed $$seed --jobs $(LDPC_JOB_COUNT) || { echo "FAIL ldpc_job_vectors seed $$seed"; status=1; continue; }; \
	  ./obj/Vtb_kpd_ldpc_job +seed=$$seed +vectors=vectors_$$seed || status=1; \
	done; \
	if [ -n "$(SIM)" ]; then $(MAKE) -C $(ROOT) --no-print-directory test-ldpc_job-sim || status=1; fi; \
	exit $$status

test-ldpc_job-sim:
	@mkdir -p $(LDPC_JOB_BUILD)
	cd $(LDPC_JOB_BUILD) && $(PYTHON) $(LDPC_JOB_GEN) --defs $(ROOT)/rtl/ldpc/kpd_ldpc_defs.vh \
	  --out vectors_$(LDPC_JOB_SEED) --seed $(LDPC_JOB_SEED) --jobs $(LDPC_JOB_COUNT) && \
	  $(call SIM_TB,$(ROOT)/rtl/ldpc $(ROOT)/rtl/ldpc/tables,$(LDPC_JOB_RTL) $(LDPC_JOB_DV) +seed=$(LDPC_JOB_SEED) +vectors=vectors_$(LDPC_JOB_SEED),tb_kpd_ldpc_job,$(LDPC_JOB_SEED))
