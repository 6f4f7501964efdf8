# Rate-recovery unit tests

RR_BUILD := $(ROOT)/build/rr
RR_RTL := $(wildcard $(ROOT)/rtl/rr/*.v)
RR_TB := $(ROOT)/dv/unit/rr/tb_rr.sv $(ROOT)/dv/sva/kpd_rr_checker.sv

.PHONY: test-rr
test-rr:
	mkdir -p $(RR_BUILD)
	python3 $(ROOT)/dv/unit/rr/rr_ref.py --out $(RR_BUILD)/vectors
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  -I$(ROOT)/rtl/common -I$(ROOT)/rtl/tables --top-module tb_rr \
	  -Mdir $(RR_BUILD)/obj -o tb_rr $(RR_TB) $(RR_RTL)
	python3 $(ROOT)/dv/unit/rr/run_tests.py --sim $(RR_BUILD)/obj/tb_rr --vectors $(RR_BUILD)/vectors
