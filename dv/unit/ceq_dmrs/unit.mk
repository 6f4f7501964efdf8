# kpd_ceq_dmrs unit test: py3gpp vectors, Verilator build and, where the
# simulator's command is defined, the simulator's run of the same testbench
CEQ_DMRS_BUILD := $(ROOT)/build/ceq_dmrs
CEQ_DMRS_RTL   := $(ROOT)/rtl/ceq/kpd_ceq_dmrs.v
CEQ_DMRS_DV    := $(ROOT)/dv/sva/kpd_ceq_dmrs_checker.sv $(ROOT)/dv/unit/ceq_dmrs/tb_ceq_dmrs.sv
CEQ_DMRS_INC   := $(ROOT)/rtl/ceq
CEQ_DMRS_SEED  ?= 1

.PHONY: test-ceq_dmrs lint-ceq_dmrs test-ceq_dmrs-sim

lint-ceq_dmrs:
	verilator --lint-only -Wall -I$(CEQ_DMRS_INC) --top-module kpd_ceq_dmrs $(CEQ_DMRS_RTL)
	slang -I$(CEQ_DMRS_INC) --top kpd_ceq_dmrs $(CEQ_DMRS_RTL)

$(CEQ_DMRS_BUILD)/vectors.txt: $(ROOT)/dv/unit/ceq_dmrs/dmrs_vectors.py
	mkdir -p $(CEQ_DMRS_BUILD)
	python3 $< --out $@ --seed $(CEQ_DMRS_SEED)

test-ceq_dmrs: lint-ceq_dmrs $(CEQ_DMRS_BUILD)/vectors.txt
	verilator --binary --timing --assert -j 4 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	  -I$(CEQ_DMRS_INC) --top-module tb_ceq_dmrs -Mdir $(CEQ_DMRS_BUILD)/obj -o tb_ceq_dmrs \
	  $(CEQ_DMRS_RTL) $(CEQ_DMRS_DV) > $(CEQ_DMRS_BUILD)/build.log 2>&1 \
	  || (cat $(CEQ_DMRS_BUILD)/build.log; exit 1)
	cd $(CEQ_DMRS_BUILD) && ./obj/tb_ceq_dmrs +vectors=vectors.txt
ifneq ($(SIM),)
	$(MAKE) --no-print-directory test-ceq_dmrs-sim
endif

test-ceq_dmrs-sim: $(CEQ_DMRS_BUILD)/vectors.txt
	cd $(CEQ_DMRS_BUILD) && $(call SIM_TB,$(CEQ_DMRS_INC),$(CEQ_DMRS_RTL) $(CEQ_DMRS_DV) +vectors=vectors.txt,tb_ceq_dmrs,$(CEQ_DMRS_SEED))
