# kpd_ldpc_core unit tests: smoke bench (py3gpp-encoded CBs, bound checker),
# the decoder budget run against the generator's cycle model, and the
# generated tables' check

LDPC_CORE_BUILD := $(ROOT)/build/ldpc_core

.PHONY: test-ldpc_core perf-ldpc-decoder test-ldpc-tables lint-ldpc_core

lint-ldpc_core:
	$(VERILATOR) --lint-only -Wall -I$(ROOT)/rtl/ldpc -I$(ROOT)/rtl/common --top-module kpd_ldpc_core \
	  $(ROOT)/rtl/ldpc/kpd_ldpc_core*.v $(ROOT)/rtl/common/kpd_ram_1r1w.v
	$(SLANG) -I$(ROOT)/rtl/ldpc -I$(ROOT)/rtl/common --top kpd_ldpc_core \
	  $(ROOT)/rtl/ldpc/kpd_ldpc_core*.v $(ROOT)/rtl/common/kpd_ram_1r1w.v

test-ldpc_core:
	$(PYTHON) $(ROOT)/dv/unit/ldpc_core/run_ldpc_core.py --build $(LDPC_CORE_BUILD) --kind test --seed $(SEED)

perf-ldpc-decoder:
	$(PYTHON) $(ROOT)/dv/unit/ldpc_core/run_ldpc_core.py --build $(ROOT)/build/ldpc_core_perf --kind perf --seed $(SEED)

test-ldpc-tables:
	@status=0; \
	$(PYTHON) $(ROOT)/rtl/ldpc/tables/gen_ldpc_tables.py --check || status=1; \
	$(PYTHON) $(ROOT)/rtl/ldpc/tables/gen_ldpc_lift.py --check || status=1; \
	$(PYTHON) $(ROOT)/rtl/ldpc/tables/gen_ldpc_crc.py --check || status=1; \
	exit $$status
