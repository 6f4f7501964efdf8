# Mutant runs of the RTL units against their own tests

MUTANT_TABLE   ?= $(ROOT)/doc/mutants.rst
MUTANT_BUILD   ?= $(BUILD)/mutants
MUTANT_UNITS   ?=
MUTANT_JOBS    ?= 0
MUTANT_TIMEOUT ?= 1800
MUTANT_RUN      = $(PYTHON) $(ROOT)/dv/scripts/mutants.py --table $(MUTANT_TABLE) --build $(MUTANT_BUILD) \
                  run --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT)

.PHONY: mutants mutants-ci

mutants:
	$(MUTANT_RUN)

mutants-ci:
	$(MUTANT_RUN) --units "$(strip $(MUTANT_UNITS))"
