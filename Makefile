# Kenton-PDCCH build and check targets

ROOT    := $(abspath .)
BUILD   := $(ROOT)/build
RTL_F   := rtl/kpd.f
RTL_INC := rtl/common rtl/tables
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
-include dv/unit/model/bler.mk
-include dv/formal/formal.mk

UNIT_TESTS := $(sort $(patsubst dv/unit/%/unit.mk,%,$(wildcard dv/unit/*/unit.mk)))
TESTS      := test-tables $(addprefix test-,$(UNIT_TESTS)) test-top test-top-sim \
              perf-decoder perf-occasion perf-plan perf-occupancy

.PHONY: all lint lint-verilator lint-slang test elab tables check-tables clean

all: lint test elab

lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall $(addprefix -I,$(RTL_INC)) --top-module kpd_top -f $(RTL_F)

lint-slang:
	$(SLANG) $(addprefix -I,$(RTL_INC)) --top kpd_top -f $(RTL_F)

elab:
	$(SYNTH_ELAB)

tables:
	$(PYTHON) rtl/tables/gen_tables.py rtl/tables

test-tables:
	$(PYTHON) dv/scripts/check_tables.py

# Every test target runs even when an earlier one fails; the summary then
# fails the run on any failure that the known-issues list does not name.
test:
	@mkdir -p $(BUILD)/logs
	@rm -f $(BUILD)/logs/*.log $(BUILD)/logs/*.rc
	@for t in $(TESTS); do \
	  echo "== $$t"; \
	  ( $(MAKE) --no-print-directory $$t 2>&1; echo $$? > $(BUILD)/logs/$$t.rc ) \
	    | tee $(BUILD)/logs/$$t.log; \
	done
	@$(PYTHON) dv/scripts/summarize.py $(BUILD)/logs doc/known_issues.rst

clean:
	rm -rf $(BUILD)
