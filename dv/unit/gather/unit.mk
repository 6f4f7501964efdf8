# Gather unit tests

GATHER_BUILD := $(ROOT)/build/gather
GATHER_RTL := $(wildcard $(ROOT)/rtl/gather/*.v) $(ROOT)/rtl/common/kpd_fifo.v
GATHER_TB := $(ROOT)/dv/unit/gather/tb_gather.sv $(ROOT)/dv/sva/kpd_gather_checker.sv

.PHONY: test-gather
test-gather:
	mkdir -p $(GATHER_BUILD)
	python3 $(ROOT)/dv/unit/gather/gather_ref.py --out $(GATHER_BUILD)/vectors
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  -I$(ROOT)/rtl/common -I$(ROOT)/rtl/tables --top-module tb_gather \
	  -Mdir $(GATHER_BUILD)/obj -o tb_gather $(GATHER_TB) $(GATHER_RTL)
	python3 $(ROOT)/dv/unit/gather/run_tests.py --sim $(GATHER_BUILD)/obj/tb_gather \
	  --vectors $(GATHER_BUILD)/vectors
