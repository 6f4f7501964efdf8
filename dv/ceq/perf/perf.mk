# kpd_ceq budgets: throughput, run latency and the four-cell load

CEQ_PERF_DIR    := $(ROOT)/dv/ceq/perf
CEQ_PERF_BUILD  := $(ROOT)/build/ceq_perf
CEQ_PERF_RTL_F  := $(CEQ_PERF_BUILD)/rtl.f
CEQ_PERF_BIN    := $(CEQ_PERF_BUILD)/obj/Vtb_ceq_perf
CEQ_PERF_JOBS   ?= 2
CEQ_PERF_SEED   ?= 1
CEQ_PERF_GEN    := $(CEQ_PERF_DIR)/gen_perf.py $(wildcard $(ROOT)/dv/ceq/model/ceq_model.py)
CEQ_PERF_RTL    := $(wildcard $(ROOT)/rtl/ceq/*.v $(ROOT)/rtl/ceq/*.vh $(ROOT)/rtl/common/*.v $(ROOT)/rtl/kpd_ceq.f)

CEQ_PERF_VFLAGS := --binary --timing --timescale 1ns/1ps -j $(CEQ_PERF_JOBS) --top-module tb_ceq_perf --assert -Wno-fatal \
                   -Wno-lint -Wno-style --x-initial unique --x-assign unique \
                   -I$(ROOT)/rtl/ceq -I$(ROOT)/rtl/common -y $(ROOT)/rtl/ceq -y $(ROOT)/rtl/common \
                   -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2" \
                   -f $(CEQ_PERF_RTL_F) $(CEQ_PERF_DIR)/tb_ceq_perf.sv

.PHONY: perf-ceq-throughput perf-ceq-latency perf-ceq-load ceq-perf-build

$(CEQ_PERF_RTL_F): $(wildcard $(ROOT)/rtl/kpd_ceq.f)
	@mkdir -p $(CEQ_PERF_BUILD)
	@sed -e '/^\s*$$/d' -e 's|^\([^/+-]\)|$(ROOT)/\1|' $(ROOT)/rtl/kpd_ceq.f > $@

$(CEQ_PERF_BUILD)/cases/%.stim: $(CEQ_PERF_GEN)
	@mkdir -p $(CEQ_PERF_BUILD)/cases
	$(PYTHON) $(CEQ_PERF_DIR)/gen_perf.py $* --seed $(CEQ_PERF_SEED) -o $(CEQ_PERF_BUILD)/cases

$(CEQ_PERF_BIN): $(CEQ_PERF_RTL_F) $(CEQ_PERF_RTL) $(CEQ_PERF_DIR)/tb_ceq_perf.sv
	@$(VERILATOR) $(CEQ_PERF_VFLAGS) --Mdir $(CEQ_PERF_BUILD)/obj -o Vtb_ceq_perf > $(CEQ_PERF_BUILD)/verilate.log 2>&1 \
	  || { tail -40 $(CEQ_PERF_BUILD)/verilate.log; echo "FAIL ceq_perf_build: see $(CEQ_PERF_BUILD)/verilate.log"; exit 1; }

ceq-perf-build: $(CEQ_PERF_BIN)

# A run that ends without its PASS line (a crash, the watchdog) fails.
define ceq_perf_run
	@$(CEQ_PERF_BIN) +case=$(CEQ_PERF_BUILD)/cases/$(1).stim +measure=$(1) \
	  +verilator+rand+reset+2 +verilator+seed+$(CEQ_PERF_SEED) > $(CEQ_PERF_BUILD)/$(1).log 2>&1; \
	grep -E '^(PASS|FAIL|ERROR|perf-ceq|tb_ceq_perf)' $(CEQ_PERF_BUILD)/$(1).log; \
	grep -q '^PASS tb_ceq_perf $(1)$$' $(CEQ_PERF_BUILD)/$(1).log \
	  || { grep -q '^FAIL' $(CEQ_PERF_BUILD)/$(1).log \
	       || echo "FAIL tb_ceq_perf $(1): the run ended without its result, see $(CEQ_PERF_BUILD)/$(1).log"; exit 1; }
endef

perf-ceq-throughput: $(CEQ_PERF_BUILD)/cases/throughput.stim $(CEQ_PERF_BIN)
	$(call ceq_perf_run,throughput)

perf-ceq-latency: $(CEQ_PERF_BUILD)/cases/latency.stim $(CEQ_PERF_BIN)
	$(call ceq_perf_run,latency)

perf-ceq-load: $(CEQ_PERF_BUILD)/cases/load.stim $(CEQ_PERF_BIN)
	$(call ceq_perf_run,load)
