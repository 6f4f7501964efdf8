# kpd_ceq top-level testbench: model self-tests, directed scenarios, random seeds, coverage

CEQ_TB_DIR      := $(ROOT)/dv/ceq/tb
CEQ_SCRIPTS     := $(ROOT)/dv/ceq/scripts
CEQ_MODEL_DIR   := $(ROOT)/dv/ceq/model
CEQ_TB_BUILD    := $(ROOT)/build/ceq_tb
CEQ_MODEL_BUILD := $(ROOT)/build/ceq_model
CEQ_SCENARIOS   := $(sort $(wildcard $(ROOT)/dv/tests/cases/ceq/*.json))
CEQ_CASE_DIR    := $(CEQ_TB_BUILD)/cases
CEQ_CASES       := $(patsubst $(ROOT)/dv/tests/cases/ceq/%.json,$(CEQ_CASE_DIR)/%.stim,$(CEQ_SCENARIOS))
CEQ_TB_RTL_F       := $(CEQ_TB_BUILD)/rtl.f
CEQ_TB_INC     := $(ROOT)/rtl/ceq $(ROOT)/rtl/common
CEQ_SVA         := $(sort $(wildcard $(ROOT)/dv/sva/kpd_ceq_*_checker.sv))
CEQ_TB_SV       := $(CEQ_TB_DIR)/tb_ceq_top.sv
CEQ_RTL_SRC     := $(wildcard $(ROOT)/rtl/ceq/*.v $(ROOT)/rtl/ceq/*.vh $(ROOT)/rtl/common/*.v) \
                   $(wildcard $(ROOT)/rtl/kpd_ceq.f)
CEQ_GEN_SRC     := $(CEQ_SCRIPTS)/gen_ceq_case.py $(CEQ_MODEL_DIR)/ceq_model.py
CEQ_JOBS        ?= 2
CEQ_SEED        ?= 1
CEQ_CI_SEEDS    := $(shell seq 1 20)
CEQ_SEEDS       := $(shell seq 1 $(or $(SEEDS),20))

CEQ_VFLAGS      := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                   --top-module tb_ceq_top -j $(CEQ_JOBS) \
                   --x-initial unique --x-assign unique \
                   $(addprefix -I,$(CEQ_TB_INC)) -y $(ROOT)/rtl/ceq -y $(ROOT)/rtl/common \
                   -f $(CEQ_TB_RTL_F) $(CEQ_SVA) $(CEQ_TB_SV)
CEQ_RUNFLAGS    := +verilator+rand+reset+2 +verilator+seed+$(CEQ_SEED)
CEQ_SIM_CMD     := $(call SIM_TB,$(CEQ_TB_INC),-f $(CEQ_TB_RTL_F) -y $(ROOT)/rtl/ceq \
                   -y $(ROOT)/rtl/common $(CEQ_SVA) $(CEQ_TB_SV),tb_ceq_top,$(CEQ_SEED))
CEQ_PY          := CEQ_GOLD_CACHE=$(CEQ_MODEL_BUILD)/gold $(PYTHON)
CEQ_RUN         := $(CEQ_PY) $(CEQ_SCRIPTS)/run_ceq_cases.py --jobs $(CEQ_JOBS)

.PHONY: test-ceq-model test-ceq-top test-ceq-top-sim regress-ceq-ci regress-ceq cov-ceq-top \
        ceq-cases

# Files of the list that are missing are left out here, so that the build
# reports the missing modules by name.
$(CEQ_TB_RTL_F): $(wildcard $(ROOT)/rtl/kpd_ceq.f) FORCE
	@mkdir -p $(CEQ_TB_BUILD)
	@sed -e '/^\s*$$/d' -e '/^#/d' $(ROOT)/rtl/kpd_ceq.f | while read f; do \
	  if [ -f $(ROOT)/$$f ]; then echo $(ROOT)/$$f; else echo "missing RTL file $$f" >&2; fi; \
	done > $@.new
	@cmp -s $@.new $@ || mv $@.new $@; rm -f $@.new

ceq-cases: $(CEQ_SCENARIOS) $(CEQ_GEN_SRC)
	@mkdir -p $(CEQ_CASE_DIR)
	@$(CEQ_PY) $(CEQ_SCRIPTS)/gen_ceq_case.py -j $(CEQ_JOBS) -o $(CEQ_CASE_DIR) $(CEQ_SCENARIOS)

test-ceq-model:
	@mkdir -p $(CEQ_MODEL_BUILD)/cases
	@status=0; \
	$(CEQ_PY) $(CEQ_MODEL_DIR)/test_ceq_model.py || status=1; \
	$(CEQ_PY) $(CEQ_SCRIPTS)/gen_ceq_case.py -j $(CEQ_JOBS) -o $(CEQ_MODEL_BUILD)/cases $(CEQ_SCENARIOS) \
	  --seed 1 --seed 2 --seed 3 && \
	$(CEQ_RUN) --ideal --label test-ceq-model --out $(CEQ_MODEL_BUILD)/runs \
	  $(patsubst $(CEQ_CASE_DIR)/%,$(CEQ_MODEL_BUILD)/cases/%,$(CEQ_CASES)) \
	  $(addprefix $(CEQ_MODEL_BUILD)/cases/random_,1.stim 2.stim 3.stim) || status=1; \
	if [ $$status = 0 ]; then echo "PASS test-ceq-model"; else echo "FAIL test-ceq-model"; fi; \
	exit $$status

$(CEQ_TB_BUILD)/obj/Vtb_ceq_top: $(CEQ_TB_RTL_F) $(CEQ_RTL_SRC) $(CEQ_SVA) $(CEQ_TB_SV)
	@mkdir -p $(CEQ_TB_BUILD)
	@$(VERILATOR) $(CEQ_VFLAGS) --Mdir $(CEQ_TB_BUILD)/obj -o Vtb_ceq_top \
	  > $(CEQ_TB_BUILD)/verilate.log 2>&1 \
	  || { grep -m 20 '%Error' $(CEQ_TB_BUILD)/verilate.log; \
	       echo "FAIL ceq_top_build: see $(CEQ_TB_BUILD)/verilate.log"; exit 1; }

$(CEQ_TB_BUILD)/cov_obj/Vtb_ceq_top: $(CEQ_TB_RTL_F) $(CEQ_RTL_SRC) $(CEQ_SVA) $(CEQ_TB_SV) $(ROOT)/dv/sva/kpd_ceq_cover.sv
	@mkdir -p $(CEQ_TB_BUILD)
	@$(VERILATOR) $(CEQ_VFLAGS) --coverage-line --coverage-user $(ROOT)/dv/sva/kpd_ceq_cover.sv --Mdir $(CEQ_TB_BUILD)/cov_obj -o Vtb_ceq_top \
	  > $(CEQ_TB_BUILD)/verilate_cov.log 2>&1 \
	  || { grep -m 20 '%Error' $(CEQ_TB_BUILD)/verilate_cov.log; \
	       echo "FAIL ceq_top_cov_build: see $(CEQ_TB_BUILD)/verilate_cov.log"; exit 1; }

test-ceq-top: ceq-cases
	@$(MAKE) --no-print-directory $(CEQ_TB_BUILD)/obj/Vtb_ceq_top || { echo "FAIL test-ceq-top"; exit 1; }
	@$(CEQ_RUN) --label test-ceq-top --out $(CEQ_TB_BUILD)/runs \
	  --cmd "$(CEQ_TB_BUILD)/obj/Vtb_ceq_top $(CEQ_RUNFLAGS)" $(CEQ_CASES) \
	  && echo "PASS test-ceq-top" || { echo "FAIL test-ceq-top"; exit 1; }

test-ceq-top-sim: ceq-cases $(CEQ_TB_RTL_F)
	@$(CEQ_RUN) --label test-ceq-top-sim --out $(CEQ_TB_BUILD)/sim_runs \
	  --cmd "$(CEQ_SIM_CMD)" $(CEQ_CASES) \
	  && echo "PASS test-ceq-top-sim" || { echo "FAIL test-ceq-top-sim"; exit 1; }

# one constrained-random scenario per seed
regress-ceq-ci: $(CEQ_GEN_SRC)
	@mkdir -p $(CEQ_TB_BUILD)/regress_ci
	@$(CEQ_PY) $(CEQ_SCRIPTS)/gen_ceq_case.py -j $(CEQ_JOBS) -o $(CEQ_TB_BUILD)/regress_ci \
	  $(addprefix --seed ,$(CEQ_CI_SEEDS))
	@$(MAKE) --no-print-directory $(CEQ_TB_BUILD)/obj/Vtb_ceq_top || { echo "FAIL regress-ceq-ci"; exit 1; }
	@$(CEQ_RUN) --label regress-ceq-ci --out $(CEQ_TB_BUILD)/regress_ci/runs \
	  --cmd "$(CEQ_TB_BUILD)/obj/Vtb_ceq_top $(CEQ_RUNFLAGS)" \
	  $(addprefix $(CEQ_TB_BUILD)/regress_ci/random_,$(addsuffix .stim,$(CEQ_CI_SEEDS))) \
	  && echo "PASS regress-ceq-ci" || { echo "FAIL regress-ceq-ci"; exit 1; }

regress-ceq: $(CEQ_GEN_SRC)
	@mkdir -p $(CEQ_TB_BUILD)/regress
	@$(CEQ_PY) $(CEQ_SCRIPTS)/gen_ceq_case.py -j $(CEQ_JOBS) -o $(CEQ_TB_BUILD)/regress \
	  --settings $(CEQ_TB_BUILD)/regress/settings.txt $(addprefix --seed ,$(CEQ_SEEDS))
	@cat $(CEQ_TB_BUILD)/regress/settings.txt
	@$(MAKE) --no-print-directory $(CEQ_TB_BUILD)/obj/Vtb_ceq_top || { echo "FAIL regress-ceq"; exit 1; }
	@$(CEQ_RUN) --label regress-ceq --out $(CEQ_TB_BUILD)/regress/runs \
	  --cmd "$(CEQ_TB_BUILD)/obj/Vtb_ceq_top $(CEQ_RUNFLAGS)" \
	  $(addprefix $(CEQ_TB_BUILD)/regress/random_,$(addsuffix .stim,$(CEQ_SEEDS))) \
	  && echo "PASS regress-ceq" || { echo "FAIL regress-ceq"; exit 1; }

# coverage.dat of every directed scenario, for the merge of the coverage target
cov-ceq-top: ceq-cases
	@$(MAKE) --no-print-directory $(CEQ_TB_BUILD)/cov_obj/Vtb_ceq_top || { echo "FAIL cov-ceq-top"; exit 1; }
	@rm -f $(CEQ_TB_BUILD)/cov/*.dat
	@$(CEQ_RUN) --label cov-ceq-top --out $(CEQ_TB_BUILD)/cov_runs --coverage-dir $(CEQ_TB_BUILD)/cov \
	  --cmd "$(CEQ_TB_BUILD)/cov_obj/Vtb_ceq_top $(CEQ_RUNFLAGS)" $(CEQ_CASES) \
	  && echo "PASS cov-ceq-top" || { echo "FAIL cov-ceq-top"; exit 1; }
