# kpd_ceq_cfg unit tests: the testbench with the bound checker, built by
# Verilator and run by the simulator as well where its command is defined,
# and the C check of the register header
CEQ_CFG_BUILD := $(ROOT)/build/ceq_cfg
CEQ_CFG_RTL   := $(ROOT)/rtl/ceq/kpd_ceq_cfg.v
CEQ_CFG_DV    := $(ROOT)/dv/sva/kpd_ceq_cfg_checker.sv $(ROOT)/dv/unit/ceq_cfg/tb_kpd_ceq_cfg.sv
CEQ_CFG_INC   := -I$(ROOT)/rtl/ceq
CEQ_CFG_SEEDS ?= 1 2
CEQ_CFG_SEED  ?= 1
VERILATOR     ?= verilator
SLANG         ?= slang
CC            ?= cc

.PHONY: test-ceq_cfg lint-ceq_cfg test-ceq_cfg-sim

lint-ceq_cfg:
	$(VERILATOR) --lint-only -Wall $(CEQ_CFG_INC) --top-module kpd_ceq_cfg $(CEQ_CFG_RTL)
	$(SLANG) $(CEQ_CFG_INC) --top kpd_ceq_cfg $(CEQ_CFG_RTL)

test-ceq_cfg: lint-ceq_cfg
	@mkdir -p $(CEQ_CFG_BUILD)
	$(VERILATOR) --binary --timing --assert -j 4 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	  $(CEQ_CFG_INC) --top-module tb_kpd_ceq_cfg -Mdir $(CEQ_CFG_BUILD)/obj $(CEQ_CFG_RTL) $(CEQ_CFG_DV) \
	  > $(CEQ_CFG_BUILD)/build.log 2>&1 || (cat $(CEQ_CFG_BUILD)/build.log; exit 1)
	$(CC) -std=c99 -Wall -Wextra -pedantic -Werror -I$(ROOT)/sw \
	  $(ROOT)/dv/unit/ceq_cfg/test_ceq_regs_header.c -o $(CEQ_CFG_BUILD)/test_ceq_regs_header
	cd $(CEQ_CFG_BUILD) && status=0; \
	for seed in $(CEQ_CFG_SEEDS); do echo "seed $$seed"; ./obj/Vtb_kpd_ceq_cfg +seed=$$seed || status=1; done; \
	./test_ceq_regs_header || status=1; \
	if [ -n "$(SIM)" ]; then $(MAKE) -C $(ROOT) --no-print-directory test-ceq_cfg-sim || status=1; fi; \
	exit $$status

test-ceq_cfg-sim:
	@mkdir -p $(CEQ_CFG_BUILD)
	cd $(CEQ_CFG_BUILD) && $(call SIM_TB,$(ROOT)/rtl/ceq,$(CEQ_CFG_RTL) $(CEQ_CFG_DV),tb_kpd_ceq_cfg,$(CEQ_CFG_SEED))
