# kpd_ceq_est unit test: model streams, the testbench with the bound
# checkers built by Verilator and, where the simulator's command is defined,
# run in the simulator as well; est_compare.py judges every run
CEQ_EST_BUILD := $(ROOT)/build/ceq_est
CEQ_EST_RTL   := $(ROOT)/rtl/ceq/kpd_ceq_est_ls.v $(ROOT)/rtl/ceq/kpd_ceq_est_queue.v \
                 $(ROOT)/rtl/ceq/kpd_ceq_est_smooth.v $(ROOT)/rtl/ceq/kpd_ceq_est_interp.v \
                 $(ROOT)/rtl/ceq/kpd_ceq_est.v
CEQ_EST_DV    := $(ROOT)/dv/sva/kpd_ceq_est_checker.sv $(ROOT)/dv/unit/ceq_est/tb_ceq_est.sv
CEQ_EST_INC   := $(ROOT)/rtl/ceq
CEQ_EST_SEEDS ?= 1 2 3
CEQ_EST_SIM_SEED ?= 1
CEQ_EST_PY    := $(ROOT)/dv/unit/ceq_est

.PHONY: test-ceq_est lint-ceq_est test-ceq_est-sim

lint-ceq_est:
	verilator --lint-only -Wall -I$(CEQ_EST_INC) --top-module kpd_ceq_est $(CEQ_EST_RTL)
	slang -I$(CEQ_EST_INC) --top kpd_ceq_est $(CEQ_EST_RTL)

$(CEQ_EST_BUILD)/obj/tb_ceq_est: $(CEQ_EST_RTL) $(CEQ_EST_DV)
	mkdir -p $(CEQ_EST_BUILD)
	verilator --binary --timing --assert -j 4 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --timescale 1ns/1ps -Wno-fatal -Wno-lint \
	  -Wno-style -I$(CEQ_EST_INC) --top-module tb_ceq_est -Mdir $(CEQ_EST_BUILD)/obj -o tb_ceq_est \
	  $(CEQ_EST_RTL) $(CEQ_EST_DV) > $(CEQ_EST_BUILD)/build.log 2>&1 \
	  || (cat $(CEQ_EST_BUILD)/build.log; exit 1)

test-ceq_est: lint-ceq_est $(CEQ_EST_BUILD)/obj/tb_ceq_est
	set -e; for seed in $(CEQ_EST_SEEDS); do \
	  dir=$(CEQ_EST_BUILD)/seed$$seed; \
	  python3 $(CEQ_EST_PY)/est_model.py --out $$dir --seed $$seed; \
	  (cd $$dir && $(CEQ_EST_BUILD)/obj/tb_ceq_est +stim=stim.txt +log=out.log); \
	  python3 $(CEQ_EST_PY)/est_compare.py --dir $$dir; \
	done
ifneq ($(SIM),)
	$(MAKE) --no-print-directory test-ceq_est-sim
endif

test-ceq_est-sim:
	dir=$(CEQ_EST_BUILD)/sim$(CEQ_EST_SIM_SEED); \
	python3 $(CEQ_EST_PY)/est_model.py --out $$dir --seed $(CEQ_EST_SIM_SEED) && \
	cd $$dir && $(call SIM_TB,$(CEQ_EST_INC),$(CEQ_EST_RTL) $(CEQ_EST_DV) +stim=stim.txt +log=out.log,tb_ceq_est,$(CEQ_EST_SIM_SEED)) && \
	python3 $(CEQ_EST_PY)/est_compare.py --dir $$dir
