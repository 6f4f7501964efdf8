# Line, branch and cover-point coverage of the LDPC decoder's RTL over its
# unit benches and its top-level testbench

LDPC_COV_BUILD     = $(BUILD)/ldpc_coverage
LDPC_COV_DAT       = $(LDPC_COV_BUILD)/dat
LDPC_COV_LOGS      = $(LDPC_COV_BUILD)/logs
LDPC_COV_JOBS     ?= 4
LDPC_COV_UNITS     = ldpc_top ldpc_core_model ldpc_core ldpc_rx ldpc_harq ldpc_out ldpc_job ldpc_cfg
LDPC_COV_COVER     = $(ROOT)/dv/sva/kpd_ldpc_cover.sv
LDPC_COV_TESTPLAN ?= $(ROOT)/doc/ldpc_testplan.rst
LDPC_COV_OPT       = -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
LDPC_COV_BENCH     = $(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
                     --timescale 1ns/1ps --coverage-line --coverage-user \
                     -I$(ROOT)/rtl/ldpc -I$(ROOT)/rtl/ldpc/tables -I$(ROOT)/rtl/common

LDPC_COV_REPORT    = $(PYTHON) $(COV_SCRIPT) report \
                     --exclusions $(ROOT)/dv/ldpc/cov/exclusions.txt --testplan $(LDPC_COV_TESTPLAN) \
                     --root $(ROOT) --rtl rtl/ldpc/ --cover-file dv/sva/kpd_ldpc_cover.sv

# $(call LDPC_COV_BUILD_BENCH,unit,top module,sources,optimization)
LDPC_COV_BUILD_BENCH = mkdir -p $(LDPC_COV_BUILD)/$(1) && \
                       $(LDPC_COV_BENCH) $(4) --top-module $(2) -Mdir $(LDPC_COV_BUILD)/$(1)/obj -o $(2)_cov $(3) \
                       > $(LDPC_COV_BUILD)/$(1)/build.log 2>&1 || (tail -40 $(LDPC_COV_BUILD)/$(1)/build.log; exit 1)

# $(call LDPC_COV_WRAP,wrapper,data folder,data name,command): a wrapper giving every run
# its own data file. COV_WRAP of the shared flow writes into the folder of make coverage.
LDPC_COV_WRAP      = mkdir -p $(dir $(1)) && \
                     printf '$(COV_HASH)!/bin/sh\nexec $(PYTHON) $(COV_SCRIPT) wrap --out $(2) --name $(3) -- $(4) "$$@"\n' \
                     > $(1) && chmod +x $(1)

# $(call LDPC_COV_RUNNER,unit,top module)
LDPC_COV_RUNNER    = $(call LDPC_COV_WRAP,$(LDPC_COV_BUILD)/$(1)/run,$(LDPC_COV_DAT),$(1),$(LDPC_COV_BUILD)/$(1)/obj/$(2)_cov)

.PHONY: coverage-ldpc coverage-ldpc-report regress-ldpc-cov $(addprefix cov-,$(LDPC_COV_UNITS))

# The benches are listed longest first, so that they start first. The RTL's
# difference from the last commit is printed with the report.
coverage-ldpc:
	@rm -rf $(LDPC_COV_DAT) $(LDPC_COV_LOGS)
	@mkdir -p $(LDPC_COV_DAT) $(LDPC_COV_LOGS)
	@git -C $(ROOT) diff --stat -- rtl/ldpc rtl/common > $(LDPC_COV_BUILD)/rtl_state.txt 2>&1 || true
	@start=$$(date +%s); \
	$(COV_MAKE) -k -j $(LDPC_COV_JOBS) $(addprefix cov-ldpc-run-,$(LDPC_COV_UNITS)); \
	echo "coverage-ldpc: benches done in $$(( $$(date +%s) - start )) s on $(LDPC_COV_JOBS) jobs"
	@echo "RTL against the last commit at the start:"; cat $(LDPC_COV_BUILD)/rtl_state.txt
	@$(COV_MAKE) coverage-ldpc-report

coverage-ldpc-report:
	$(LDPC_COV_REPORT) --dat $(LDPC_COV_DAT) --logs $(LDPC_COV_LOGS) --units "$(LDPC_COV_UNITS)" \
	  --out $(LDPC_COV_BUILD)

cov-ldpc-run-%:
	@mkdir -p $(LDPC_COV_LOGS)
	@echo "== coverage $*"
	@start=$$(date +%s); \
	( $(COV_MAKE) cov-$* > $(LDPC_COV_LOGS)/$*.log 2>&1; echo $$? > $(LDPC_COV_LOGS)/$*.rc ); \
	echo "== coverage $*: exit $$(cat $(LDPC_COV_LOGS)/$*.rc) after $$(( $$(date +%s) - start )) s"

cov-ldpc_cfg:
	@$(call LDPC_COV_BUILD_BENCH,ldpc_cfg,tb_kpd_ldpc_cfg,$(LDPC_CFG_RTL) $(LDPC_CFG_DV),$(LDPC_COV_OPT))
	@$(call LDPC_COV_RUNNER,ldpc_cfg,tb_kpd_ldpc_cfg)
	cd $(LDPC_COV_BUILD)/ldpc_cfg && status=0; \
	for seed in $(LDPC_CFG_SEEDS); do ./run +seed=$$seed || status=1; done; exit $$status

cov-ldpc_job:
	@$(call LDPC_COV_BUILD_BENCH,ldpc_job,tb_kpd_ldpc_job,$(LDPC_JOB_RTL) $(LDPC_JOB_DV),$(LDPC_COV_OPT))
	@$(call LDPC_COV_RUNNER,ldpc_job,tb_kpd_ldpc_job)
	cd $(LDPC_COV_BUILD)/ldpc_job && status=0; \
	for seed in $(LDPC_JOB_SEEDS); do \
	  $(PYTHON) $(LDPC_JOB_GEN) --defs $(ROOT)/rtl/ldpc/kpd_ldpc_defs.vh --out vectors_$$seed \
	    --seed $$seed --jobs $(LDPC_JOB_COUNT) || { status=1; continue; }; \
	  ./run +seed=$$seed +vectors=vectors_$$seed || status=1; \
	done; exit $$status

cov-ldpc_rx:
	@$(call LDPC_COV_BUILD_BENCH,ldpc_rx,tb_kpd_ldpc_rx,$(LDPC_RX_RTL) $(LDPC_RX_DV),$(LDPC_COV_OPT))
	@$(call LDPC_COV_RUNNER,ldpc_rx,tb_kpd_ldpc_rx)
	cd $(LDPC_COV_BUILD)/ldpc_rx && status=0; \
	for seed in $(LDPC_RX_SEEDS); do \
	  $(PYTHON) $(LDPC_RX_GEN) cases/random_$$seed --seed $$seed --jobs 24 || status=1; \
	  ./run +case=cases/random_$$seed +name=ldpc_rx_random_$$seed +seed=$$seed || status=1; \
	  $(PYTHON) $(LDPC_RX_GEN) cases/small_$$seed --seed $$seed --jobs 40 --small || status=1; \
	  ./run +case=cases/small_$$seed +name=ldpc_rx_small_$$seed +seed=$$seed || status=1; \
	  ./run +case=cases/random_$$seed +name=ldpc_rx_reset_$$seed +seed=$$seed \
	    +reset_at=$$((1500 + 700 * seed)) || status=1; \
	done; exit $$status

# The bench ends in $fatal on its listed known failure, so its data are written at exit.
cov-ldpc_harq:
	@$(call LDPC_COV_BUILD_BENCH,ldpc_harq,tb_kpd_ldpc_harq,$(LDPC_HARQ_RTL) $(LDPC_HARQ_DV) \
	  $(ROOT)/dv/ldpc/cov/kpd_ldpc_cov_exit.sv,$(LDPC_COV_OPT))
	@$(call LDPC_COV_RUNNER,ldpc_harq,tb_kpd_ldpc_harq)
	cd $(LDPC_COV_BUILD)/ldpc_harq && status=0; \
	for seed in $(LDPC_HARQ_SEEDS); do ./run +seed=$$seed || status=1; done; exit $$status

cov-ldpc_out:
	@$(call LDPC_COV_BUILD_BENCH,ldpc_out,tb_kpd_ldpc_out,$(LDPC_OUT_RTL) $(LDPC_OUT_DV),$(LDPC_COV_OPT))
	@$(call LDPC_COV_RUNNER,ldpc_out,tb_kpd_ldpc_out)
	cd $(LDPC_COV_BUILD)/ldpc_out && status=0; \
	for seed in $(LDPC_OUT_SEEDS); do \
	  $(PYTHON) $(LDPC_OUT_GEN) --seed $$seed --out case_$$seed || status=1; \
	  ./run +seed=$$seed +case=case_$$seed || status=1; \
	done; \
	$(PYTHON) $(LDPC_OUT_GEN) --mode perf --seed 1 --out case_perf || status=1; \
	./run +perf +seed=1 +case=case_perf || status=1; \
	exit $$status

# core smoke bench: its script builds the bench itself unless the binary is
# newer than the sources, so the wrapper takes the binary's place
LDPC_COV_CORE_SOURCES = $(shell cd $(ROOT)/dv/unit/ldpc_core && $(PYTHON) -B -c \
                        'import run_ldpc_core as r; print(" ".join(["rtl/ldpc/" + f for f in r.RTL]))') \
                        rtl/common/kpd_ram_1r1w.v dv/sva/kpd_ldpc_core_checker.sv dv/unit/ldpc_core/tb_kpd_ldpc_core.sv

cov-ldpc_core:
	@$(call LDPC_COV_BUILD_BENCH,ldpc_core,tb_kpd_ldpc_core,$(addprefix $(ROOT)/,$(LDPC_COV_CORE_SOURCES)),$(LDPC_COV_OPT))
	@$(call LDPC_COV_WRAP,$(LDPC_COV_BUILD)/ldpc_core/obj/Vtb_kpd_ldpc_core,$(LDPC_COV_DAT),ldpc_core,$(LDPC_COV_BUILD)/ldpc_core/obj/tb_kpd_ldpc_core_cov)
	$(PYTHON) $(ROOT)/dv/unit/ldpc_core/run_ldpc_core.py --build $(LDPC_COV_BUILD)/ldpc_core --kind test --seed $(SEED)

# core against the bit-true model, on the CI vectors
cov-ldpc_core_model:
	@$(MAKE) --no-print-directory ldpc-model
	@mkdir -p $(LDPC_COV_BUILD)/ldpc_core_model
	$(PYTHON) $(LDPC_CORE_MODEL_GEN) --set ci --seed $(LDPC_CORE_MODEL_VSEED) --model $(LDPC_CORE_MODEL_REF) \
	  --row-order $(LDPC_CORE_MODEL_ORDER) --out $(LDPC_COV_BUILD)/ldpc_core_model/ci.vec \
	  --listing $(LDPC_COV_BUILD)/ldpc_core_model/ci.txt
	@$(VERILATOR) $(LDPC_CORE_MODEL_VFLAGS) --coverage-line --coverage-user \
	  -Mdir $(LDPC_COV_BUILD)/ldpc_core_model/obj -o tb_ldpc_core_model_cov \
	  $(ROOT)/rtl/ldpc/kpd_ldpc_core.v $(LDPC_CORE_MODEL_SVA) $(LDPC_CORE_MODEL_TB) \
	  > $(LDPC_COV_BUILD)/ldpc_core_model/build.log 2>&1 || (tail -40 $(LDPC_COV_BUILD)/ldpc_core_model/build.log; exit 1)
	@$(call LDPC_COV_RUNNER,ldpc_core_model,tb_ldpc_core_model)
	cd $(LDPC_COV_BUILD)/ldpc_core_model && ./run +vectors=ci.vec $(LDPC_CORE_MODEL_RUN) > ci.log 2>&1; \
	status=$$?; grep -E '^(PASS|FAIL)|MISMATCH|%Error|Assertion' ci.log; \
	for group in $$(awk 'NR > 1 { print $$1 }' ci.txt | uniq); do \
	  grep -qx "PASS $$group" ci.log || { echo "FAIL ldpc_core_model: group $$group did not pass"; status=1; }; \
	done; exit $$status

# top-level testbench: the directed scenarios and the random seeds of CI, on
# a build of its own with the cover points bound in
LDPC_COV_TOP       = $(LDPC_COV_BUILD)/ldpc_top
LDPC_COV_TOP_BIN   = $(LDPC_COV_TOP)/obj/Vtb_ldpc_top
# The testbench's own flags, except that its start-up code is compiled
# without optimization: with the coverage counters of 384 lanes it takes
# the C++ compiler many minutes at -O1.
LDPC_COV_TOP_FLAGS = --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                     --top-module tb_ldpc_top -j 4 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
                     --x-initial unique --x-assign unique \
                     $(addprefix -I,$(LDPC_TB_INC)) $(addprefix -y ,$(LDPC_TB_INC)) \
                     -f $(LDPC_TB_RTL_F) $(LDPC_TB_SV) --coverage-line --coverage-user $(LDPC_COV_COVER)
LDPC_COV_RUN       = $(PYTHON) $(LDPC_TB_SCRIPTS)/run_ldpc_cases.py --model $(LDPC_TB_MODEL) \
                     --row-order $(LDPC_TB_ROW_ORDER) --timeout $(LDPC_TB_TIMEOUT)

# This file is read before the testbench's, so its sources are listed here.
LDPC_COV_TOP_DEPS  = $(wildcard $(ROOT)/rtl/ldpc/*.v $(ROOT)/rtl/ldpc/*.vh $(ROOT)/rtl/ldpc/tables/*.vh \
                     $(ROOT)/rtl/common/*.v $(ROOT)/rtl/kpd_ldpc.f) \
                     $(ROOT)/dv/ldpc/tb/tb_ldpc_top.sv $(LDPC_COV_COVER)

# The RTL's difference from the last commit is kept with the binary.
$(LDPC_COV_TOP_BIN): $(LDPC_COV_TOP_DEPS)
	@mkdir -p $(LDPC_COV_TOP)
	@$(MAKE) --no-print-directory $(LDPC_TB_RTL_F)
	@git -C $(ROOT) diff --stat -- rtl/ldpc rtl/common > $(LDPC_COV_TOP)/rtl_state.txt 2>&1 || true
	@$(VERILATOR) $(LDPC_COV_TOP_FLAGS) --Mdir $(LDPC_COV_TOP)/obj -o Vtb_ldpc_top \
	  > $(LDPC_COV_TOP)/build.log 2>&1 || (tail -40 $(LDPC_COV_TOP)/build.log; exit 1)

# regress-ldpc-cov builds the same binary, so the build is taken under a lock.
cov-ldpc_top:
	@mkdir -p $(LDPC_COV_TOP) && flock $(LDPC_COV_TOP)/build.lock $(MAKE) --no-print-directory $(LDPC_COV_TOP_BIN)
	@$(MAKE) --no-print-directory ldpc-model
	@$(call LDPC_COV_WRAP,$(LDPC_COV_TOP)/run,$(LDPC_COV_DAT),ldpc_top,$(LDPC_COV_TOP_BIN))
	@mkdir -p $(LDPC_COV_TOP)/random
	@for s in $(LDPC_TB_CI_SEEDS); do \
	  $(PYTHON) $(LDPC_TB_SCRIPTS)/gen_ldpc_random.py --seed $$s -o $(LDPC_COV_TOP)/random/random_$$s.json \
	  || { echo "FAIL cov-ldpc_top: no scenario for seed $$s"; exit 1; }; done
	$(LDPC_COV_RUN) --jobs $(LDPC_COV_JOBS) --label cov-ldpc_top --out $(LDPC_COV_TOP)/runs \
	  --cmd "$(LDPC_COV_TOP)/run $(LDPC_TB_RUNFLAGS)" \
	  $(LDPC_TB_SCENARIOS) $(foreach s,$(LDPC_TB_CI_SEEDS),$(LDPC_COV_TOP)/random/random_$(s).json)

# Random seeds 1 to SEEDS on the coverage build of the top-level testbench,
# every output checked against the model as in regress-ldpc, and their data
# merged alone. Outside CI. The seeds run on a copy of the binary, so that a
# rebuild for coverage-ldpc during the run does not mix two RTL states.
LDPC_RCOV_BUILD    = $(BUILD)/ldpc_regress_cov
LDPC_RCOV_JOBS    ?= 4
LDPC_RCOV_SEEDS    = $(shell seq 1 $(or $(SEEDS),500))

regress-ldpc-cov:
	@rm -rf $(LDPC_RCOV_BUILD)
	@mkdir -p $(LDPC_RCOV_BUILD)/scenarios $(LDPC_RCOV_BUILD)/dat $(LDPC_RCOV_BUILD)/logs
	@$(PYTHON) $(ROOT)/dv/ldpc/cov/ldpc_seeds.py --seeds $(words $(LDPC_RCOV_SEEDS)) \
	  --out $(LDPC_RCOV_BUILD)/scenarios --settings $(LDPC_RCOV_BUILD)/settings.txt \
	  || { echo "FAIL regress-ldpc-cov: scenarios"; exit 1; }
	@cat $(LDPC_RCOV_BUILD)/settings.txt
	@mkdir -p $(LDPC_COV_TOP) && flock $(LDPC_COV_TOP)/build.lock $(MAKE) --no-print-directory $(LDPC_COV_TOP_BIN) \
	  || { echo "FAIL regress-ldpc-cov: build"; exit 1; }
	@$(MAKE) --no-print-directory ldpc-model || { echo "FAIL regress-ldpc-cov: model build"; exit 1; }
	@cp $(LDPC_COV_TOP_BIN) $(LDPC_RCOV_BUILD)/Vtb_ldpc_top
	@cp $(LDPC_COV_TOP)/rtl_state.txt $(LDPC_RCOV_BUILD)/rtl_state.txt; \
	echo "RTL built against the last commit:"; cat $(LDPC_RCOV_BUILD)/rtl_state.txt
	@$(call LDPC_COV_WRAP,$(LDPC_RCOV_BUILD)/run,$(LDPC_RCOV_BUILD)/dat,regress,$(LDPC_RCOV_BUILD)/Vtb_ldpc_top)
	@start=$$(date +%s); \
	$(LDPC_COV_RUN) --jobs $(LDPC_RCOV_JOBS) --label regress-ldpc-cov --out $(LDPC_RCOV_BUILD)/runs \
	  --cmd "$(LDPC_RCOV_BUILD)/run $(LDPC_TB_RUNFLAGS)" \
	  $(foreach s,$(LDPC_RCOV_SEEDS),$(LDPC_RCOV_BUILD)/scenarios/random_$(s).json) \
	  > $(LDPC_RCOV_BUILD)/logs/regress.log 2>&1; \
	echo $$? > $(LDPC_RCOV_BUILD)/logs/regress.rc; \
	grep '^FAIL \|passed,' $(LDPC_RCOV_BUILD)/logs/regress.log; \
	echo "regress-ldpc-cov: $(words $(LDPC_RCOV_SEEDS)) seeds in $$(( $$(date +%s) - start )) s on $(LDPC_RCOV_JOBS) jobs"
	@$(LDPC_COV_REPORT) --dat $(LDPC_RCOV_BUILD)/dat --logs $(LDPC_RCOV_BUILD)/logs --units regress \
	  --out $(LDPC_RCOV_BUILD)
