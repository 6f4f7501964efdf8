# Kenton-PDCCH build and check targets

ROOT    := $(abspath .)
BUILD   := $(ROOT)/build
RTL_F   := rtl/kpd.f
RTL_INC := rtl/common rtl/tables
CEQ_RTL_F   := rtl/kpd_ceq.f
CEQ_RTL_INC := rtl/ceq rtl/common
SEED    ?= 1

include tools/tools.mk

VERILATOR ?= verilator
SLANG     ?= slang
PYTHON    ?= python3

# unit and top-level test fragments
-include dv/unit/*/unit.mk
-include dv/tb/tb.mk
-include dv/tb/perf.mk
include dv/scripts/mutants.mk
-include dv/scripts/coverage.mk
-include dv/tb/regress.mk
-include dv/unit/model/bler.mk
-include dv/formal/formal.mk

# kpd_ceq top-level, chain, performance and proof fragments
-include $(sort $(wildcard dv/ceq/*/*.mk))

# gate-level and equivalence release checks, outside make check
include tools/gls.mk tools/equiv.mk

UNIT_TESTS := $(sort $(patsubst dv/unit/%/unit.mk,%,$(wildcard dv/unit/*/unit.mk)))
TESTS      := test-tables $(addprefix test-,$(filter-out ceq_%,$(UNIT_TESTS))) test-top test-top-sim \
              regress-ci perf-decoder perf-occasion perf-plan perf-occupancy
CEQ_TESTS  := $(addprefix test-,$(filter ceq_%,$(UNIT_TESTS))) test-ceq-model test-ceq-top \
              test-ceq-top-sim regress-ceq-ci test-ceq-chain perf-ceq-throughput perf-ceq-latency \
              perf-ceq-load

.PHONY: all lint lint-verilator lint-slang lint-ceq test elab tables test-tables clean

all: lint test elab

lint: lint-verilator lint-slang lint-ceq

lint-verilator:
	$(VERILATOR) --lint-only -Wall $(addprefix -I,$(RTL_INC)) --top-module kpd_top -f $(RTL_F)

lint-slang:
	$(SLANG) $(addprefix -I,$(RTL_INC)) --top kpd_top -f $(RTL_F)

lint-ceq:
	$(VERILATOR) --lint-only -Wall $(addprefix -I,$(CEQ_RTL_INC)) --top-module kpd_ceq_top -f $(CEQ_RTL_F)
	$(SLANG) $(addprefix -I,$(CEQ_RTL_INC)) --top kpd_ceq_top -f $(CEQ_RTL_F)

elab:
	$(SYNTH_ELAB)
	$(SYNTH_ELAB_CEQ)

tables:
	$(PYTHON) rtl/tables/gen_tables.py rtl/tables

test-tables:
	$(PYTHON) dv/scripts/check_tables.py

# Every test target runs even when an earlier one fails; the summary then
# fails the run on any failure that the known-issues list does not name.
LOGS         := $(BUILD)/logs
CHECK_GROUPS := check-tests check-tests-ceq check-coverage check-formal check-mutants
MUTANT_UNITS := cfg plan llrbuf sched gather rr scl crc \
                ceq_cfg ceq_in ceq_dmrs ceq_est ceq_noise ceq_eq ceq_pack

run_logged = ( $(MAKE) --no-print-directory $(1) > $(LOGS)/$(1).log 2>&1; \
               echo $$? > $(LOGS)/$(1).rc; echo "== $(1): exit $$(cat $(LOGS)/$(1).rc)" )

.PHONY: check check-tests check-tests-ceq check-coverage check-formal check-mutants

test:
	@mkdir -p $(LOGS)
	@rm -f $(LOGS)/*.log $(LOGS)/*.rc
	@$(MAKE) --no-print-directory -k -j2 check-tests check-tests-ceq
	@$(PYTHON) dv/scripts/summarize.py $(LOGS) doc/known_issues.rst

check-tests:
	@for t in $(TESTS); do $(call run_logged,$$t); done

check-tests-ceq:
	@for t in $(CEQ_TESTS); do $(call run_logged,$$t); done

check-coverage:
	@$(call run_logged,coverage); $(call run_logged,coverage-ceq)

check-formal:
	@$(call run_logged,formal); $(call run_logged,formal-sim); $(call run_logged,mutants-proofs)
	@$(call run_logged,formal-ceq); $(call run_logged,formal-ceq-sim)

check-mutants:
	@$(call run_logged,mutants-ci)

# The whole sign-off set of one landing: lint and the design rule check must
# pass outright, the rest runs in parallel groups and is summed at the end.
check: lint elab
	@mkdir -p $(LOGS)
	@rm -f $(LOGS)/*.log $(LOGS)/*.rc
	@$(MAKE) --no-print-directory -k -j5 $(CHECK_GROUPS)
	@$(PYTHON) dv/scripts/summarize.py $(LOGS) doc/known_issues.rst

clean:
	rm -rf $(BUILD)
