# kpd_ldpc top-level testbench: directed scenarios, random seeds and performance figures

LDPC_TB_DIR        := $(ROOT)/dv/ldpc/tb
LDPC_TB_SCRIPTS    := $(ROOT)/dv/ldpc/scripts
LDPC_TB_BUILD      := $(ROOT)/build/ldpc_tb
LDPC_TB_CASES      := $(ROOT)/dv/tests/cases/ldpc
LDPC_TB_SCENARIOS  := $(sort $(wildcard $(LDPC_TB_CASES)/*.json))
LDPC_TB_RTL_F      := $(LDPC_TB_BUILD)/rtl.f
LDPC_TB_INC        := $(addprefix $(ROOT)/,$(or $(LDPC_RTL_INC),rtl/ldpc rtl/ldpc/tables rtl/common))
LDPC_TB_SV         := $(LDPC_TB_DIR)/tb_ldpc_top.sv
LDPC_TB_RTL_SRC    := $(wildcard $(ROOT)/rtl/ldpc/*.v $(ROOT)/rtl/ldpc/*.vh $(ROOT)/rtl/ldpc/tables/*) \
                      $(wildcard $(ROOT)/rtl/common/*.v $(ROOT)/rtl/kpd_ldpc.f)
LDPC_TB_MODEL      := $(or $(LDPC_MODEL_BIN),$(BUILD)/ldpc_model/ldpc_model)
LDPC_TB_ROW_ORDER  := $(patsubst $(ROOT)/natural,natural,$(abspath $(or $(LDPC_ROW_ORDER),natural)))
LDPC_TB_JOBS       ?= 2
LDPC_TB_SEED       ?= 1
LDPC_TB_TIMEOUT    ?= 3600

# The simulator's run in four states takes the base, error and reset
# scenarios. The corner-case and design-review scenarios run under Verilator
# only, because in the simulator they took half an hour on a loaded machine.
LDPC_TB_SIM_SCENARIOS ?= $(filter-out $(LDPC_TB_CASES)/cc_% $(LDPC_TB_CASES)/dr_%,$(LDPC_TB_SCENARIOS)) \
                         $(LDPC_TB_CASES)/dr_l11_reset_sinks.json

# constrained-random seeds of CI
LDPC_TB_CI_SEEDS   := $(shell seq 1 10)
LDPC_TB_SEEDS      := $(shell seq 1 $(or $(SEEDS),40))

LDPC_TB_VFLAGS     := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                      --top-module tb_ldpc_top -j $(LDPC_TB_JOBS) -CFLAGS -O1 \
                      --x-initial unique --x-assign unique \
                      $(addprefix -I,$(LDPC_TB_INC)) $(addprefix -y ,$(LDPC_TB_INC)) \
                      -f $(LDPC_TB_RTL_F) $(LDPC_TB_SV)
LDPC_TB_RUNFLAGS   := +verilator+rand+reset+2 +verilator+seed+$(LDPC_TB_SEED)
LDPC_TB_BIN        := $(LDPC_TB_BUILD)/obj/Vtb_ldpc_top
LDPC_TB_SIM_CMD    := $(call SIM_TB,$(LDPC_TB_INC),-f $(LDPC_TB_RTL_F) $(addprefix -y ,$(LDPC_TB_INC)) \
                      $(LDPC_TB_SV),tb_ldpc_top,$(LDPC_TB_SEED))
LDPC_TB_RUN        := $(PYTHON) $(LDPC_TB_SCRIPTS)/run_ldpc_cases.py --jobs $(LDPC_TB_JOBS) \
                      --model $(LDPC_TB_MODEL) --row-order $(LDPC_TB_ROW_ORDER) --timeout $(LDPC_TB_TIMEOUT)

# Targets that run side by side share one build, so they take it under a lock.
LDPC_TB_MAKE_BIN   := mkdir -p $(LDPC_TB_BUILD) && flock $(LDPC_TB_BUILD)/build.lock \
                      $(MAKE) --no-print-directory $(LDPC_TB_BIN)

# scenarios too slow for CI, such as the largest C
LDPC_TB_LONG_CASES := $(sort $(wildcard $(LDPC_TB_CASES)/long/*.json))

# performance scenarios and the limits of the specification's budgets
LDPC_PERF_CASES    := $(LDPC_TB_CASES)/perf

.PHONY: test-ldpc-top test-ldpc-top-sim regress-ldpc-ci regress-ldpc perf-ldpc-load-new \
        perf-ldpc-load-retx perf-ldpc-latency ldpc-tb-build

# Files of the list that are missing are left out here, so that the build
# reports the missing modules by name.
$(LDPC_TB_RTL_F): $(wildcard $(ROOT)/rtl/kpd_ldpc.f) FORCE
	@mkdir -p $(LDPC_TB_BUILD)
	@sed -e '/^\s*$$/d' -e '/^#/d' $(ROOT)/rtl/kpd_ldpc.f | while read f; do \
	  if [ -f $(ROOT)/$$f ]; then echo $(ROOT)/$$f; else echo "missing RTL file $$f" >&2; fi; \
	done > $@.$$$$; cmp -s $@.$$$$ $@ || mv $@.$$$$ $@; rm -f $@.$$$$

$(LDPC_TB_BIN): $(LDPC_TB_RTL_F) $(LDPC_TB_RTL_SRC) $(LDPC_TB_SV)
	@mkdir -p $(LDPC_TB_BUILD)
	@$(VERILATOR) $(LDPC_TB_VFLAGS) --Mdir $(LDPC_TB_BUILD)/obj -o Vtb_ldpc_top \
	  > $(LDPC_TB_BUILD)/verilate.log 2>&1 \
	  || { grep -m 20 '%Error' $(LDPC_TB_BUILD)/verilate.log; \
	       echo "FAIL ldpc_top_build: see $(LDPC_TB_BUILD)/verilate.log"; exit 1; }

ldpc-tb-build: $(LDPC_TB_BIN)

# $(1) label, $(2) output folder, $(3) command, $(4) scenarios, $(5) limits
define LDPC_TB_RUN_CASES
	@$(MAKE) --no-print-directory ldpc-model || { echo "FAIL $(1): model build"; exit 1; }
	@$(LDPC_TB_RUN) --label $(1) --out $(2) --cmd "$(3)" $(5) $(4) \
	  && echo "PASS $(1)" || { echo "FAIL $(1)"; exit 1; }
endef

test-ldpc-top:
	@$(LDPC_TB_MAKE_BIN) || { echo "FAIL test-ldpc-top"; exit 1; }
	$(call LDPC_TB_RUN_CASES,test-ldpc-top,$(LDPC_TB_BUILD)/runs,$(LDPC_TB_BIN) $(LDPC_TB_RUNFLAGS),$(LDPC_TB_SCENARIOS))

.PHONY: test-ldpc-top-long

test-ldpc-top-long:
	@$(LDPC_TB_MAKE_BIN) || { echo "FAIL test-ldpc-top-long"; exit 1; }
	$(call LDPC_TB_RUN_CASES,test-ldpc-top-long,$(LDPC_TB_BUILD)/long_runs,$(LDPC_TB_BIN) $(LDPC_TB_RUNFLAGS),$(LDPC_TB_LONG_CASES))

test-ldpc-top-sim: $(LDPC_TB_RTL_F)
	$(call LDPC_TB_RUN_CASES,test-ldpc-top-sim,$(LDPC_TB_BUILD)/sim_runs,$(LDPC_TB_SIM_CMD),$(LDPC_TB_SIM_SCENARIOS))

# one constrained-random scenario per seed
regress-ldpc-ci:
	@mkdir -p $(LDPC_TB_BUILD)/regress_ci
	@for s in $(LDPC_TB_CI_SEEDS); do \
	  $(PYTHON) $(LDPC_TB_SCRIPTS)/gen_ldpc_random.py --seed $$s -o $(LDPC_TB_BUILD)/regress_ci/random_$$s.json \
	  || { echo "FAIL regress-ldpc-ci: no scenario for seed $$s"; exit 1; }; done
	@$(LDPC_TB_MAKE_BIN) || { echo "FAIL regress-ldpc-ci"; exit 1; }
	$(call LDPC_TB_RUN_CASES,regress-ldpc-ci,$(LDPC_TB_BUILD)/regress_ci/runs,$(LDPC_TB_BIN) $(LDPC_TB_RUNFLAGS),$(foreach s,$(LDPC_TB_CI_SEEDS),$(LDPC_TB_BUILD)/regress_ci/random_$(s).json))

regress-ldpc:
	@mkdir -p $(LDPC_TB_BUILD)/regress
	@for s in $(LDPC_TB_SEEDS); do \
	  $(PYTHON) $(LDPC_TB_SCRIPTS)/gen_ldpc_random.py --seed $$s -o $(LDPC_TB_BUILD)/regress/random_$$s.json \
	  || { echo "FAIL regress-ldpc: no scenario for seed $$s"; exit 1; }; done
	@$(LDPC_TB_MAKE_BIN) || { echo "FAIL regress-ldpc"; exit 1; }
	$(call LDPC_TB_RUN_CASES,regress-ldpc,$(LDPC_TB_BUILD)/regress/runs,$(LDPC_TB_BIN) $(LDPC_TB_RUNFLAGS),$(foreach s,$(LDPC_TB_SEEDS),$(LDPC_TB_BUILD)/regress/random_$(s).json))

# Budgets: the load slot's four statuses from its first LLR beat, and one
# TB's status from its last LLR beat, with the memory at 100 cycles.
perf-ldpc-load-new:
	@$(LDPC_TB_MAKE_BIN) || { echo "FAIL perf-ldpc-load-new"; exit 1; }
	$(call LDPC_TB_RUN_CASES,perf-ldpc-load-new,$(LDPC_TB_BUILD)/perf,$(LDPC_TB_BIN) $(LDPC_TB_RUNFLAGS),$(LDPC_PERF_CASES)/tb_perf_load_new.json,--limit "total<=33750")

perf-ldpc-load-retx:
	@$(LDPC_TB_MAKE_BIN) || { echo "FAIL perf-ldpc-load-retx"; exit 1; }
	$(call LDPC_TB_RUN_CASES,perf-ldpc-load-retx,$(LDPC_TB_BUILD)/perf,$(LDPC_TB_BIN) $(LDPC_TB_RUNFLAGS),$(LDPC_PERF_CASES)/tb_perf_load_retx.json,--limit "total<=56250")

perf-ldpc-latency:
	@$(LDPC_TB_MAKE_BIN) || { echo "FAIL perf-ldpc-latency"; exit 1; }
	$(call LDPC_TB_RUN_CASES,perf-ldpc-latency,$(LDPC_TB_BUILD)/perf,$(LDPC_TB_BIN) $(LDPC_TB_RUNFLAGS),$(LDPC_PERF_CASES)/tb_perf_latency_rv0.json $(LDPC_PERF_CASES)/tb_perf_latency_rv2.json,--limit "tb_perf_latency_rv0:latency_max<=3600" --limit "tb_perf_latency_rv2:latency_max<=4400")
