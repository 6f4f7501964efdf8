# kpd_ldpc_rx unit tests: random jobs against the Python model, and the input rate
LDPC_RX_BUILD := $(ROOT)/build/ldpc_rx
LDPC_RX_RTL   := $(ROOT)/rtl/common/kpd_fifo.v $(ROOT)/rtl/common/kpd_ram_sp.v \
                 $(ROOT)/rtl/ldpc/kpd_ldpc_rx_buffer.v $(ROOT)/rtl/ldpc/kpd_ldpc_rx_bank.v \
                 $(ROOT)/rtl/ldpc/kpd_ldpc_rx_merge.v $(ROOT)/rtl/ldpc/kpd_ldpc_rx_stream.v \
                 $(ROOT)/rtl/ldpc/kpd_ldpc_rx_split.v $(ROOT)/rtl/ldpc/kpd_ldpc_rx_pass.v \
                 $(ROOT)/rtl/ldpc/kpd_ldpc_rx_load.v $(ROOT)/rtl/ldpc/kpd_ldpc_rx.v
LDPC_RX_DV    := $(ROOT)/dv/sva/kpd_ldpc_rx_checker.sv $(ROOT)/dv/unit/ldpc_rx/tb_kpd_ldpc_rx.sv
LDPC_RX_GEN   := $(ROOT)/dv/unit/ldpc_rx/gen_cases.py
LDPC_RX_INC   := -I$(ROOT)/rtl/ldpc -I$(ROOT)/rtl/common
LDPC_RX_SEEDS ?= 1 2 3 4
LDPC_RX_BIN   := $(LDPC_RX_BUILD)/obj/Vtb_kpd_ldpc_rx
VERILATOR     ?= verilator
SLANG         ?= slang
PYTHON        ?= python3

.PHONY: test-ldpc_rx lint-ldpc_rx perf-ldpc-input test-ldpc_rx-sim

lint-ldpc_rx:
	$(VERILATOR) --lint-only -Wall $(LDPC_RX_INC) --top-module kpd_ldpc_rx $(LDPC_RX_RTL)
	$(SLANG) $(LDPC_RX_INC) --top kpd_ldpc_rx $(LDPC_RX_RTL)

$(LDPC_RX_BIN): $(LDPC_RX_RTL) $(LDPC_RX_DV) $(ROOT)/rtl/ldpc/kpd_ldpc_defs.vh
	@mkdir -p $(LDPC_RX_BUILD)
	$(VERILATOR) --binary --timing --assert -j 2 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	  $(LDPC_RX_INC) --top-module tb_kpd_ldpc_rx -Mdir $(LDPC_RX_BUILD)/obj \
	  $(LDPC_RX_RTL) $(LDPC_RX_DV) > $(LDPC_RX_BUILD)/build.log 2>&1 || \
	  (cat $(LDPC_RX_BUILD)/build.log; exit 1)

# Every case runs, and the target fails at the end when any of them failed.
test-ldpc_rx: lint-ldpc_rx $(LDPC_RX_BIN)
	@cd $(LDPC_RX_BUILD) && status=0; \
	for seed in $(LDPC_RX_SEEDS); do \
	  $(PYTHON) $(LDPC_RX_GEN) cases/random_$$seed --seed $$seed --jobs 24 || status=1; \
	  ./obj/Vtb_kpd_ldpc_rx +case=cases/random_$$seed +name=ldpc_rx_random_$$seed +seed=$$seed || status=1; \
	  $(PYTHON) $(LDPC_RX_GEN) cases/small_$$seed --seed $$seed --jobs 40 --small || status=1; \
	  ./obj/Vtb_kpd_ldpc_rx +case=cases/small_$$seed +name=ldpc_rx_small_$$seed +seed=$$seed || status=1; \
	  ./obj/Vtb_kpd_ldpc_rx +case=cases/random_$$seed +name=ldpc_rx_reset_$$seed +seed=$$seed \
	    +reset_at=$$((1500 + 700 * seed)) || status=1; \
	done; exit $$status
ifneq ($(SIM),)
	$(MAKE) --no-print-directory test-ldpc_rx-sim
endif

# one random case and one mid-traffic reset in the simulator, which runs 4-state
test-ldpc_rx-sim:
	@mkdir -p $(LDPC_RX_BUILD)/cases
	cd $(LDPC_RX_BUILD) && $(PYTHON) $(LDPC_RX_GEN) cases/sim_1 --seed 1 --jobs 24
	cd $(LDPC_RX_BUILD) && $(call SIM_TB,$(ROOT)/rtl/ldpc $(ROOT)/rtl/common,$(LDPC_RX_RTL) $(LDPC_RX_DV) \
	  +case=cases/sim_1 +name=ldpc_rx_sim_1 +seed=1,tb_kpd_ldpc_rx,1)
	cd $(LDPC_RX_BUILD) && $(call SIM_TB,$(ROOT)/rtl/ldpc $(ROOT)/rtl/common,$(LDPC_RX_RTL) $(LDPC_RX_DV) \
	  +case=cases/sim_1 +name=ldpc_rx_sim_reset_1 +seed=1 +reset_at=2200,tb_kpd_ldpc_rx,1)

perf-ldpc-input: $(LDPC_RX_BIN)
	@cd $(LDPC_RX_BUILD) && $(PYTHON) $(LDPC_RX_GEN) cases/perf --perf && \
	./obj/Vtb_kpd_ldpc_rx +case=cases/perf +name=ldpc_rx_perf +perf
