# kpd_ceq_eq unit tests: the testbench with the bound checker, built by
# Verilator and run again in the simulator
CEQ_EQ_BUILD := $(ROOT)/build/ceq_eq
CEQ_EQ_RTL   := $(ROOT)/rtl/ceq/kpd_ceq_eq.v
CEQ_EQ_DV    := $(ROOT)/dv/sva/kpd_ceq_eq_checker.sv $(ROOT)/dv/unit/ceq_eq/tb_kpd_ceq_eq.sv
CEQ_EQ_INC   := $(ROOT)/rtl/ceq
CEQ_EQ_SEEDS ?= 1 2 3

.PHONY: test-ceq_eq lint-ceq_eq test-ceq_eq-sim

lint-ceq_eq:
	$(VERILATOR) --lint-only -Wall -I$(CEQ_EQ_INC) --top-module kpd_ceq_eq $(CEQ_EQ_RTL)
	$(SLANG) -I$(CEQ_EQ_INC) --top kpd_ceq_eq $(CEQ_EQ_RTL)

$(CEQ_EQ_BUILD)/obj/Vtb_kpd_ceq_eq: $(CEQ_EQ_RTL) $(CEQ_EQ_DV)
	@mkdir -p $(CEQ_EQ_BUILD)
	$(VERILATOR) --binary --timing --assert -j 4 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	  -I$(CEQ_EQ_INC) --top-module tb_kpd_ceq_eq -Mdir $(CEQ_EQ_BUILD)/obj \
	  $(CEQ_EQ_RTL) $(CEQ_EQ_DV) > $(CEQ_EQ_BUILD)/build.log 2>&1 || \
	  (cat $(CEQ_EQ_BUILD)/build.log; exit 1)

test-ceq_eq: lint-ceq_eq $(CEQ_EQ_BUILD)/obj/Vtb_kpd_ceq_eq
	set -e; cd $(CEQ_EQ_BUILD) && for seed in $(CEQ_EQ_SEEDS); do \
	  echo "seed $$seed"; ./obj/Vtb_kpd_ceq_eq +seed=$$seed; done
	$(MAKE) --no-print-directory test-ceq_eq-sim

test-ceq_eq-sim:
	@mkdir -p $(CEQ_EQ_BUILD)/sim
	cd $(CEQ_EQ_BUILD)/sim && $(call SIM_TB,$(CEQ_EQ_INC),$(CEQ_EQ_RTL) $(CEQ_EQ_DV),tb_kpd_ceq_eq,1)
