# Line, branch and cover-point coverage of the channel estimator's RTL over its
# unit benches and its top-level testbench

CEQ_COV_BUILD   = $(BUILD)/ceq_coverage
CEQ_COV_DAT     = $(CEQ_COV_BUILD)/dat
CEQ_COV_LOGS    = $(CEQ_COV_BUILD)/logs
CEQ_COV_JOBS   ?= 4
CEQ_COV_UNITS   = ceq_in ceq_dmrs ceq_est ceq_noise ceq_eq ceq_pack ceq_cfg ceq_top
CEQ_COV_BENCH   = $(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 4 \
                  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
                  --timescale 1ns/1ps --coverage-line --coverage-user -I$(ROOT)/rtl/ceq -I$(ROOT)/rtl/common

CEQ_COV_REPORT  = $(PYTHON) $(COV_SCRIPT) report \
                  --exclusions $(ROOT)/dv/ceq/cov/exclusions.txt --testplan $(ROOT)/doc/ceq_testplan.rst \
                  --root $(ROOT) --rtl rtl/ceq/ --cover-file dv/sva/kpd_ceq_cover.sv

# $(call CEQ_COV_BUILD_BENCH,unit,top module,sources)
CEQ_COV_BUILD_BENCH = mkdir -p $(CEQ_COV_BUILD)/$(1) && \
                      $(CEQ_COV_BENCH) --top-module $(2) -Mdir $(CEQ_COV_BUILD)/$(1)/obj -o $(2)_cov $(3) \
                      > $(CEQ_COV_BUILD)/$(1)/build.log 2>&1 || (tail -40 $(CEQ_COV_BUILD)/$(1)/build.log; exit 1)

# $(call CEQ_COV_RUNNER,unit,top module): a wrapper giving every run its own data file
CEQ_COV_RUNNER  = $(call COV_WRAP,$(CEQ_COV_BUILD)/$(1)/run,$(1),$(CEQ_COV_BUILD)/$(1)/obj/$(2)_cov)

.PHONY: coverage-ceq coverage-ceq-report regress-ceq-cov $(addprefix cov-,$(CEQ_COV_UNITS))

coverage-ceq:
	@rm -rf $(CEQ_COV_DAT) $(CEQ_COV_LOGS)
	@mkdir -p $(CEQ_COV_DAT) $(CEQ_COV_LOGS)
	@$(COV_MAKE) -k -j $(CEQ_COV_JOBS) $(addprefix cov-ceq-run-,$(CEQ_COV_UNITS)); true
	@$(COV_MAKE) coverage-ceq-report

coverage-ceq-report:
	$(CEQ_COV_REPORT) --dat $(CEQ_COV_DAT) --logs $(CEQ_COV_LOGS) --units "$(CEQ_COV_UNITS)" --out $(CEQ_COV_BUILD)

cov-ceq-run-%:
	@mkdir -p $(CEQ_COV_LOGS)
	@echo "== coverage $*"
	@( $(COV_MAKE) cov-$* > $(CEQ_COV_LOGS)/$*.log 2>&1; echo $$? > $(CEQ_COV_LOGS)/$*.rc )

cov-ceq_in:
	@$(call CEQ_COV_BUILD_BENCH,ceq_in,tb_kpd_ceq_in,$(CEQ_IN_RTL) $(CEQ_IN_DV))
	@$(call CEQ_COV_RUNNER,ceq_in,tb_kpd_ceq_in)
	set -e; cd $(CEQ_COV_BUILD)/ceq_in && for seed in $(CEQ_IN_SEEDS); do ./run +seed=$$seed; done

cov-ceq_dmrs:
	@$(call CEQ_COV_BUILD_BENCH,ceq_dmrs,tb_ceq_dmrs,$(CEQ_DMRS_RTL) $(CEQ_DMRS_DV))
	@$(call CEQ_COV_RUNNER,ceq_dmrs,tb_ceq_dmrs)
	$(PYTHON) $(ROOT)/dv/unit/ceq_dmrs/dmrs_vectors.py --out $(CEQ_COV_BUILD)/ceq_dmrs/vectors.txt --seed 1
	cd $(CEQ_COV_BUILD)/ceq_dmrs && ./run +vectors=vectors.txt

cov-ceq_est:
	@$(call CEQ_COV_BUILD_BENCH,ceq_est,tb_ceq_est,$(CEQ_EST_RTL) $(CEQ_EST_DV))
	@$(call CEQ_COV_RUNNER,ceq_est,tb_ceq_est)
	set -e; for seed in $(CEQ_EST_SEEDS); do \
	  dir=$(CEQ_COV_BUILD)/ceq_est/seed$$seed; \
	  $(PYTHON) $(CEQ_EST_PY)/est_model.py --out $$dir --seed $$seed; \
	  (cd $$dir && $(CEQ_COV_BUILD)/ceq_est/run +stim=stim.txt +log=out.log); \
	  $(PYTHON) $(CEQ_EST_PY)/est_compare.py --dir $$dir; \
	done

cov-ceq_noise:
	@$(call CEQ_COV_BUILD_BENCH,ceq_noise,tb_kpd_ceq_noise,$(CEQ_NOISE_RTL) $(CEQ_NOISE_DV))
	@$(call CEQ_COV_RUNNER,ceq_noise,tb_kpd_ceq_noise)
	set -e; cd $(CEQ_COV_BUILD)/ceq_noise && for seed in $(CEQ_NOISE_SEEDS); do ./run +seed=$$seed; done

cov-ceq_eq:
	@$(call CEQ_COV_BUILD_BENCH,ceq_eq,tb_kpd_ceq_eq,$(CEQ_EQ_RTL) $(CEQ_EQ_DV))
	@$(call CEQ_COV_RUNNER,ceq_eq,tb_kpd_ceq_eq)
	set -e; cd $(CEQ_COV_BUILD)/ceq_eq && for seed in $(CEQ_EQ_SEEDS); do ./run +seed=$$seed; done

cov-ceq_pack:
	@$(call CEQ_COV_BUILD_BENCH,ceq_pack,tb_kpd_ceq_pack,$(CEQ_PACK_RTL) $(CEQ_PACK_DV))
	@$(call CEQ_COV_RUNNER,ceq_pack,tb_kpd_ceq_pack)
	set -e; cd $(CEQ_COV_BUILD)/ceq_pack && for seed in $(CEQ_PACK_SEEDS); do ./run +seed=$$seed; done

cov-ceq_cfg:
	@$(call CEQ_COV_BUILD_BENCH,ceq_cfg,tb_kpd_ceq_cfg,$(CEQ_CFG_RTL) $(CEQ_CFG_DV))
	@$(call CEQ_COV_RUNNER,ceq_cfg,tb_kpd_ceq_cfg)
	set -e; cd $(CEQ_COV_BUILD)/ceq_cfg && for seed in $(CEQ_CFG_SEEDS); do ./run +seed=$$seed; done

# top-level testbench: its own coverage build, with the cover points bound in
cov-ceq_top:
	$(MAKE) --no-print-directory cov-ceq-top
	cp $(CEQ_TB_BUILD)/cov/*.dat $(CEQ_COV_DAT)/

# Random seeds 1 to SEEDS on the top-level testbench's coverage build, every LLR
# checked against the model as in regress-ceq, and their data merged alone.
CEQ_RCOV_BUILD  = $(BUILD)/ceq_regress_cov
CEQ_RCOV_CASES  = $(CEQ_RCOV_BUILD)/cases
CEQ_RCOV_DAT    = $(CEQ_RCOV_BUILD)/dat
CEQ_RCOV_LOGS   = $(CEQ_RCOV_BUILD)/logs

# The stimulus and expected output depend only on the generator and the model,
# and take most of the time. RCOV_REUSE=1 keeps those of the last run and
# runs the seeds again on the current RTL.
regress-ceq-cov:
ifeq ($(RCOV_REUSE),1)
	@test -f $(CEQ_RCOV_BUILD)/settings.txt || { echo "FAIL regress-ceq-cov: no earlier cases to reuse"; exit 1; }
	@rm -rf $(CEQ_RCOV_DAT) $(CEQ_RCOV_LOGS) $(CEQ_RCOV_BUILD)/runs
	@mkdir -p $(CEQ_RCOV_DAT) $(CEQ_RCOV_LOGS)
else
	@rm -rf $(CEQ_RCOV_BUILD)
	@mkdir -p $(CEQ_RCOV_CASES) $(CEQ_RCOV_DAT) $(CEQ_RCOV_LOGS)
	@$(CEQ_PY) $(CEQ_SCRIPTS)/gen_ceq_case.py -j $(CEQ_JOBS) -o $(CEQ_RCOV_CASES) \
	  --settings $(CEQ_RCOV_BUILD)/settings.txt $(addprefix --seed ,$(CEQ_SEEDS))
endif
	@cat $(CEQ_RCOV_BUILD)/settings.txt
	@$(MAKE) --no-print-directory $(CEQ_TB_BUILD)/cov_obj/Vtb_ceq_top || { echo "FAIL regress-ceq-cov"; exit 1; }
	@start=$$(date +%s); \
	$(CEQ_RUN) --label regress-ceq-cov --out $(CEQ_RCOV_BUILD)/runs --coverage-dir $(CEQ_RCOV_DAT) \
	  --cmd "$(CEQ_TB_BUILD)/cov_obj/Vtb_ceq_top $(CEQ_RUNFLAGS)" \
	  $(addprefix $(CEQ_RCOV_CASES)/random_,$(addsuffix .stim,$(CEQ_SEEDS))) > $(CEQ_RCOV_LOGS)/regress.log 2>&1; \
	echo $$? > $(CEQ_RCOV_LOGS)/regress.rc; \
	grep '^FAIL \|passed,' $(CEQ_RCOV_LOGS)/regress.log; \
	grep -q '^FAIL ' $(CEQ_RCOV_LOGS)/regress.log && echo "the failures are described in $(CEQ_RCOV_LOGS)/regress.log"; \
	echo "regress-ceq-cov: $(words $(CEQ_SEEDS)) seeds in $$(( $$(date +%s) - start )) s on $(CEQ_JOBS) jobs"
	@$(CEQ_COV_REPORT) --dat $(CEQ_RCOV_DAT) --logs $(CEQ_RCOV_LOGS) --units regress --out $(CEQ_RCOV_BUILD)
