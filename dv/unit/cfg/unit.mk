# kpd_cfg unit tests: the testbench with the bound checker, built by Verilator
# and, where the simulator's command is defined, run there as well
CFG_BUILD := $(ROOT)/build/cfg
CFG_RTL   := $(ROOT)/rtl/common/kpd_ram_sp.v $(ROOT)/rtl/common/kpd_fifo.v \
             $(ROOT)/rtl/cfg/kpd_cfg_apb.v $(ROOT)/rtl/cfg/kpd_cfg_status.v \
             $(ROOT)/rtl/cfg/kpd_cfg_copy.v $(ROOT)/rtl/cfg/kpd_cfg_tick.v \
             $(ROOT)/rtl/cfg/kpd_cfg.v
CFG_DV    := $(ROOT)/dv/sva/kpd_cfg_checker.sv $(ROOT)/dv/unit/cfg/tb_kpd_cfg.sv
CFG_INC   := -I$(ROOT)/rtl/common -I$(ROOT)/rtl/tables
CFG_SEED  ?= 1
VERILATOR ?= verilator
CC        ?= cc

.PHONY: test-cfg lint-cfg test-cfg-sim

lint-cfg:
	$(VERILATOR) --lint-only -Wall $(CFG_INC) --top-module kpd_cfg $(CFG_RTL)
	slang $(CFG_INC) --top kpd_cfg $(CFG_RTL)

test-cfg: lint-cfg
	@mkdir -p $(CFG_BUILD)
	$(VERILATOR) --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	  $(CFG_INC) --top-module tb_kpd_cfg -Mdir $(CFG_BUILD)/obj $(CFG_RTL) $(CFG_DV) \
	  > $(CFG_BUILD)/build.log 2>&1 || (cat $(CFG_BUILD)/build.log; exit 1)
	cd $(CFG_BUILD) && ./obj/Vtb_kpd_cfg
	$(CC) -std=c99 -Wall -Wextra -pedantic -Werror -I$(ROOT)/sw \
	  $(ROOT)/dv/unit/cfg/test_regs_header.c -o $(CFG_BUILD)/test_regs_header
	$(CFG_BUILD)/test_regs_header
ifneq ($(SIM),)
	$(MAKE) --no-print-directory test-cfg-sim
endif

test-cfg-sim:
	@mkdir -p $(CFG_BUILD)
	cd $(CFG_BUILD) && $(call SIM_TB,$(ROOT)/rtl/common $(ROOT)/rtl/tables,$(CFG_RTL) $(CFG_DV),tb_kpd_cfg,$(CFG_SEED))
