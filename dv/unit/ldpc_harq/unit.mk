# kpd_ldpc_harq unit tests: the testbench with the bound checkers, built by
# Verilator, and run by the simulator as well where its command is defined
LDPC_HARQ_BUILD := $(ROOT)/build/ldpc_harq
LDPC_HARQ_RTL   := $(ROOT)/rtl/common/kpd_fifo.v $(ROOT)/rtl/common/kpd_ram_1r1w.v \
                   $(ROOT)/rtl/ldpc/kpd_ldpc_harq_jobs.v $(ROOT)/rtl/ldpc/kpd_ldpc_harq_read.v \
                   $(ROOT)/rtl/ldpc/kpd_ldpc_harq_write.v $(ROOT)/rtl/ldpc/kpd_ldpc_harq.v
LDPC_HARQ_DV    := $(ROOT)/dv/sva/kpd_ldpc_harq_checker.sv $(ROOT)/dv/unit/ldpc_harq/tb_kpd_ldpc_harq.sv
LDPC_HARQ_INC   := -I$(ROOT)/rtl/ldpc
LDPC_HARQ_SEEDS ?= 1 2 3
LDPC_HARQ_SEED  ?= 1
VERILATOR       ?= verilator
SLANG           ?= slang

.PHONY: test-ldpc_harq lint-ldpc_harq test-ldpc_harq-sim

lint-ldpc_harq:
	$(VERILATOR) --lint-only -Wall $(LDPC_HARQ_INC) --top-module kpd_ldpc_harq $(LDPC_HARQ_RTL)
	$(SLANG) $(LDPC_HARQ_INC) --top kpd_ldpc_harq $(LDPC_HARQ_RTL)

$(LDPC_HARQ_BUILD)/obj/Vtb_kpd_ldpc_harq: $(LDPC_HARQ_RTL) $(LDPC_HARQ_DV) $(ROOT)/rtl/ldpc/kpd_ldpc_defs.vh
	@mkdir -p $(LDPC_HARQ_BUILD)
	$(VERILATOR) --binary --timing --assert -j 2 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	  $(LDPC_HARQ_INC) --top-module tb_kpd_ldpc_harq -Mdir $(LDPC_HARQ_BUILD)/obj \
	  $(LDPC_HARQ_RTL) $(LDPC_HARQ_DV) > $(LDPC_HARQ_BUILD)/build.log 2>&1 || \
	  (cat $(LDPC_HARQ_BUILD)/build.log; exit 1)

test-ldpc_harq: lint-ldpc_harq $(LDPC_HARQ_BUILD)/obj/Vtb_kpd_ldpc_harq
	cd $(LDPC_HARQ_BUILD) && status=0; \
	for seed in $(LDPC_HARQ_SEEDS); do echo "seed $$seed"; ./obj/Vtb_kpd_ldpc_harq +seed=$$seed || status=1; done; \
	if [ -n "$(SIM)" ]; then $(MAKE) -C $(ROOT) --no-print-directory test-ldpc_harq-sim || status=1; fi; \
	exit $$status

test-ldpc_harq-sim:
	@mkdir -p $(LDPC_HARQ_BUILD)
	cd $(LDPC_HARQ_BUILD) && $(call SIM_TB,$(ROOT)/rtl/ldpc,$(LDPC_HARQ_RTL) $(LDPC_HARQ_DV),tb_kpd_ldpc_harq,$(LDPC_HARQ_SEED))
