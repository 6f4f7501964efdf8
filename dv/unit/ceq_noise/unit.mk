# kpd_ceq_noise unit tests: the testbench with the bound checkers, built by
# Verilator and run again in the simulator
CEQ_NOISE_BUILD := $(ROOT)/build/ceq_noise
CEQ_NOISE_RTL   := $(ROOT)/rtl/ceq/kpd_ceq_noise_div.v $(ROOT)/rtl/ceq/kpd_ceq_noise_scale.v \
                   $(ROOT)/rtl/ceq/kpd_ceq_noise_cell.v $(ROOT)/rtl/ceq/kpd_ceq_noise.v
CEQ_NOISE_DV    := $(ROOT)/dv/sva/kpd_ceq_noise_checker.sv \
                   $(ROOT)/dv/unit/ceq_noise/tb_kpd_ceq_noise.sv
CEQ_NOISE_INC   := $(ROOT)/rtl/ceq
CEQ_NOISE_SEEDS ?= 1 2 3

.PHONY: test-ceq_noise lint-ceq_noise test-ceq_noise-sim

lint-ceq_noise:
	$(VERILATOR) --lint-only -Wall -I$(CEQ_NOISE_INC) --top-module kpd_ceq_noise $(CEQ_NOISE_RTL)
	$(SLANG) -I$(CEQ_NOISE_INC) --top kpd_ceq_noise $(CEQ_NOISE_RTL)

$(CEQ_NOISE_BUILD)/obj/Vtb_kpd_ceq_noise: $(CEQ_NOISE_RTL) $(CEQ_NOISE_DV)
	@mkdir -p $(CEQ_NOISE_BUILD)
	$(VERILATOR) --binary --timing --assert -j 4 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	  -I$(CEQ_NOISE_INC) --top-module tb_kpd_ceq_noise -Mdir $(CEQ_NOISE_BUILD)/obj \
	  $(CEQ_NOISE_RTL) $(CEQ_NOISE_DV) > $(CEQ_NOISE_BUILD)/build.log 2>&1 || \
	  (cat $(CEQ_NOISE_BUILD)/build.log; exit 1)

test-ceq_noise: lint-ceq_noise $(CEQ_NOISE_BUILD)/obj/Vtb_kpd_ceq_noise
	set -e; cd $(CEQ_NOISE_BUILD) && for seed in $(CEQ_NOISE_SEEDS); do \
	  echo "seed $$seed"; ./obj/Vtb_kpd_ceq_noise +seed=$$seed; done
	$(MAKE) --no-print-directory test-ceq_noise-sim

test-ceq_noise-sim:
	@mkdir -p $(CEQ_NOISE_BUILD)/sim
	cd $(CEQ_NOISE_BUILD)/sim && \
	  $(call SIM_TB,$(CEQ_NOISE_INC),$(CEQ_NOISE_RTL) $(CEQ_NOISE_DV),tb_kpd_ceq_noise,1)
