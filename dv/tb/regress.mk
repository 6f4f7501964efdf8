# Constrained-random regression of the top-level harness: one generated scenario per seed

REGRESS_DIR      := $(ROOT)/build/regress
REGRESS_SCRIPT   := $(ROOT)/dv/scripts/run_regress.py
SEEDS            ?= 20
SEED0            ?= 1
REGRESS_SEEDS    := $(shell seq $(SEED0) $$(($(SEED0) + $(SEEDS) - 1)))
REGRESS_BIN      := $(TB_BUILD)/obj/Vtb_top
REGRESS_COV_DIR  := $(REGRESS_DIR)/coverage
REGRESS_COV_BIN  := $(REGRESS_COV_DIR)/obj/Vtb_top

# fixed seeds of the CI run, about three minutes of one core in all
REGRESS_CI_SEEDS := $(shell seq 1 60)

.PHONY: regress regress-ci regress-coverage regress-cov-runs

# Each seed is its own target, so make -jN runs N at a time.
regress: $(addprefix $(REGRESS_DIR)/run-,$(REGRESS_SEEDS))
	@$(PYTHON) $(REGRESS_SCRIPT) --summary --out $(REGRESS_DIR) $(REGRESS_SEEDS)

$(REGRESS_DIR)/run-%: $(REGRESS_BIN) FORCE
	@$(PYTHON) $(REGRESS_SCRIPT) --out $(REGRESS_DIR) --bin $(REGRESS_BIN) $* || true

regress-ci: $(REGRESS_BIN)
	@rm -f $(addprefix $(REGRESS_DIR)/ci/results/regress_,$(addsuffix .txt,$(REGRESS_CI_SEEDS)))
	@$(PYTHON) $(REGRESS_SCRIPT) --out $(REGRESS_DIR)/ci --bin $(REGRESS_BIN) $(REGRESS_CI_SEEDS) || true
	@$(PYTHON) $(REGRESS_SCRIPT) --summary --out $(REGRESS_DIR)/ci $(REGRESS_CI_SEEDS)

# the harness built with line, branch and cover-point coverage, merged over the seeds
$(REGRESS_COV_BIN): $(TB_RTL_F) $(TB_RTL_SRC) $(TB_SV) $(TB_CPP) $(wildcard $(TB_DIR)/*.h) $(ROOT)/sw/kpd_regs.h $(COV_COVER)
	@mkdir -p $(REGRESS_COV_DIR)
	@$(VERILATOR) $(TB_VFLAGS) $(COV_FLAGS) $(COV_COVER) --Mdir $(REGRESS_COV_DIR)/obj -o Vtb_top \
	  > $(REGRESS_COV_DIR)/build.log 2>&1 \
	  || { tail -40 $(REGRESS_COV_DIR)/build.log; echo "FAIL regress_cov_build: see $(REGRESS_COV_DIR)/build.log"; exit 1; }

$(REGRESS_COV_DIR)/run-%: $(REGRESS_COV_BIN) FORCE
	@$(PYTHON) $(REGRESS_SCRIPT) --out $(REGRESS_COV_DIR) --bin $(REGRESS_COV_BIN) \
	  --coverage $(REGRESS_COV_DIR)/dat $* || true

regress-cov-runs: $(addprefix $(REGRESS_COV_DIR)/run-,$(REGRESS_SEEDS))

regress-coverage: $(REGRESS_COV_BIN)
	@rm -rf $(REGRESS_COV_DIR)/dat $(REGRESS_COV_DIR)/results $(REGRESS_COV_DIR)/logs
	@mkdir -p $(REGRESS_COV_DIR)/logs
	@$(MAKE) --no-print-directory regress-cov-runs | tee $(REGRESS_COV_DIR)/logs/regress.log
	@$(PYTHON) $(REGRESS_SCRIPT) --summary --out $(REGRESS_COV_DIR) $(REGRESS_SEEDS) \
	  >> $(REGRESS_COV_DIR)/logs/regress.log; echo $$? > $(REGRESS_COV_DIR)/logs/regress.rc
	@tail -2 $(REGRESS_COV_DIR)/logs/regress.log
	$(PYTHON) $(COV_SCRIPT) report --dat $(REGRESS_COV_DIR)/dat --logs $(REGRESS_COV_DIR)/logs --units regress \
	  --exclusions $(COV_EXCLUSIONS) --testplan $(COV_TESTPLAN) --root $(ROOT) --out $(REGRESS_COV_DIR) \
	  --rtl-skip rtl/ceq/

FORCE:
