# kpd_ceq_in unit tests: the testbench with the bound checker, built by Verilator
# and, where the simulator's command is defined, run there as well
CEQ_IN_BUILD := $(ROOT)/build/ceq_in
CEQ_IN_RTL   := $(ROOT)/rtl/ceq/kpd_ceq_in_entry.v $(ROOT)/rtl/ceq/kpd_ceq_in_check.v \
                $(ROOT)/rtl/ceq/kpd_ceq_in_bitmap.v $(ROOT)/rtl/ceq/kpd_ceq_in_frame.v \
                $(ROOT)/rtl/ceq/kpd_ceq_in_out.v $(ROOT)/rtl/ceq/kpd_ceq_in.v
CEQ_IN_DV    := $(ROOT)/dv/sva/kpd_ceq_in_checker.sv $(ROOT)/dv/unit/ceq_in/tb_kpd_ceq_in.sv
CEQ_IN_INC   := -I$(ROOT)/rtl/ceq
CEQ_IN_SEEDS ?= 1 2 3
CEQ_IN_SEED  ?= 1
VERILATOR    ?= verilator
SLANG        ?= slang

.PHONY: test-ceq_in lint-ceq_in test-ceq_in-sim

lint-ceq_in:
	$(VERILATOR) --lint-only -Wall $(CEQ_IN_INC) --top-module kpd_ceq_in $(CEQ_IN_RTL)
	$(SLANG) $(CEQ_IN_INC) --top kpd_ceq_in $(CEQ_IN_RTL)

$(CEQ_IN_BUILD)/obj/Vtb_kpd_ceq_in: $(CEQ_IN_RTL) $(CEQ_IN_DV) $(ROOT)/rtl/ceq/kpd_ceq_defs.vh
	@mkdir -p $(CEQ_IN_BUILD)
	$(VERILATOR) --binary --timing --assert -j 4 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	  $(CEQ_IN_INC) --top-module tb_kpd_ceq_in -Mdir $(CEQ_IN_BUILD)/obj \
	  $(CEQ_IN_RTL) $(CEQ_IN_DV) > $(CEQ_IN_BUILD)/build.log 2>&1 || \
	  (cat $(CEQ_IN_BUILD)/build.log; exit 1)

test-ceq_in: lint-ceq_in $(CEQ_IN_BUILD)/obj/Vtb_kpd_ceq_in
	set -e; cd $(CEQ_IN_BUILD) && for seed in $(CEQ_IN_SEEDS); do \
	  echo "seed $$seed"; ./obj/Vtb_kpd_ceq_in +seed=$$seed; done
ifneq ($(SIM),)
	$(MAKE) --no-print-directory test-ceq_in-sim
endif

test-ceq_in-sim:
	@mkdir -p $(CEQ_IN_BUILD)
	cd $(CEQ_IN_BUILD) && $(call SIM_TB,$(ROOT)/rtl/ceq,$(CEQ_IN_RTL) $(CEQ_IN_DV) +seed=$(CEQ_IN_SEED),tb_kpd_ceq_in,$(CEQ_IN_SEED))
