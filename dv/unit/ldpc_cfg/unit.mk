# kpd_ldpc_cfg unit tests: the testbench with the bound checker, built by
# Verilator and run by the simulator as well where its command is defined,
# and the C check of the register header
LDPC_CFG_BUILD := $(ROOT)/build/ldpc_cfg
LDPC_CFG_RTL   := $(ROOT)/rtl/ldpc/kpd_ldpc_cfg_count.v $(ROOT)/rtl/ldpc/kpd_ldpc_cfg_fifo.v \
                  $(ROOT)/rtl/ldpc/kpd_ldpc_cfg.v
LDPC_CFG_DV    := $(ROOT)/dv/sva/kpd_ldpc_cfg_checker.sv $(ROOT)/dv/unit/ldpc_cfg/tb_kpd_ldpc_cfg.sv
LDPC_CFG_INC   := -I$(ROOT)/rtl/ldpc
LDPC_CFG_SEEDS ?= 1 2 3
LDPC_CFG_SEED  ?= 1
VERILATOR      ?= verilator
SLANG          ?= slang
CC             ?= cc

.PHONY: test-ldpc_cfg lint-ldpc_cfg test-ldpc_cfg-sim

lint-ldpc_cfg:
	$(VERILATOR) --lint-only -Wall $(LDPC_CFG_INC) --top-module kpd_ldpc_cfg $(LDPC_CFG_RTL)
	$(SLANG) $(LDPC_CFG_INC) --top kpd_ldpc_cfg $(LDPC_CFG_RTL)

$(LDPC_CFG_BUILD)/obj/Vtb_kpd_ldpc_cfg: $(LDPC_CFG_RTL) $(LDPC_CFG_DV) $(ROOT)/rtl/ldpc/kpd_ldpc_defs.vh
	@mkdir -p $(LDPC_CFG_BUILD)
	$(VERILATOR) --binary --timing --assert -j 2 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	  $(LDPC_CFG_INC) --top-module tb_kpd_ldpc_cfg -Mdir $(LDPC_CFG_BUILD)/obj \
	  $(LDPC_CFG_RTL) $(LDPC_CFG_DV) > $(LDPC_CFG_BUILD)/build.log 2>&1 || \
	  (cat $(LDPC_CFG_BUILD)/build.log; exit 1)

test-ldpc_cfg: lint-ldpc_cfg $(LDPC_CFG_BUILD)/obj/Vtb_kpd_ldpc_cfg
	$(CC) -std=c99 -Wall -Wextra -pedantic -Werror -I$(ROOT)/sw \
	  $(ROOT)/dv/unit/ldpc_cfg/test_ldpc_regs_header.c -o $(LDPC_CFG_BUILD)/test_ldpc_regs_header
	cd $(LDPC_CFG_BUILD) && status=0; \
	for seed in $(LDPC_CFG_SEEDS); do echo "seed $$seed"; ./obj/Vtb_kpd_ldpc_cfg +seed=$$seed || status=1; done; \
	./test_ldpc_regs_header || status=1; \
	if [ -n "$(SIM)" ]; then $(MAKE) -C $(ROOT) --no-print-directory test-ldpc_cfg-sim || status=1; fi; \
	exit $$status

test-ldpc_cfg-sim:
	@mkdir -p $(LDPC_CFG_BUILD)
	cd $(LDPC_CFG_BUILD) && $(call SIM_TB,$(ROOT)/rtl/ldpc,$(LDPC_CFG_RTL) $(LDPC_CFG_DV) +seed=$(LDPC_CFG_SEED),tb_kpd_ldpc_cfg,$(LDPC_CFG_SEED))
