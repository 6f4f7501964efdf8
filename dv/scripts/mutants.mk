# Mutant runs of the RTL units against their own tests

MUTANT_TABLE   ?= $(ROOT)/doc/mutants.rst
MUTANT_BUILD   ?= $(BUILD)/mutants
MUTANT_UNITS   ?=
MUTANT_JOBS    ?= 0
MUTANT_TIMEOUT ?= 1800
MUTANT_RUN      = $(PYTHON) $(ROOT)/dv/scripts/mutants.py --table $(MUTANT_TABLE) --build $(MUTANT_BUILD) \
                  run --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT)

.PHONY: mutants mutants-ci mutants-proofs

mutants:
	$(MUTANT_RUN)

mutants-ci:
	$(MUTANT_RUN) --units "$(strip $(MUTANT_UNITS))"

# equivalence proofs of surviving mutants, each on its own copy
MUTANT_PROOFS = $(MUTANT_BUILD)/proofs

mutants-proofs:
	rm -rf $(MUTANT_PROOFS)/M28
	mkdir -p $(MUTANT_PROOFS)/M28/mutant $(MUTANT_PROOFS)/M28/rtl
	cp -r $(ROOT)/rtl/common $(ROOT)/rtl/scl $(MUTANT_PROOFS)/M28/rtl/
	cp $(ROOT)/dv/mutants/M28_wrap.v $(MUTANT_PROOFS)/M28/wrap.v
	cp $(ROOT)/dv/mutants/M28.eqy $(MUTANT_PROOFS)/M28/
	sed '143s/root_spc   = 1.b0;/root_spc   = 1'"'"'b1;/' $(ROOT)/rtl/scl/kpd_scl_node.v > $(MUTANT_PROOFS)/M28/mutant/kpd_scl_node.v
	grep -q "root_spc   = 1'b1;" $(MUTANT_PROOFS)/M28/mutant/kpd_scl_node.v
	cd $(MUTANT_PROOFS)/M28 && eqy -f -j 6 M28.eqy
