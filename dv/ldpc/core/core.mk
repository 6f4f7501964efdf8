# kpd_ldpc_core against the bit-true model: CI set and long set

LDPC_CORE_MODEL_DIR    := $(ROOT)/dv/ldpc/core
LDPC_CORE_MODEL_BUILD  := $(ROOT)/build/ldpc_core_model
LDPC_CORE_MODEL_BIN    := $(LDPC_CORE_MODEL_BUILD)/obj/Vtb_ldpc_core_model
LDPC_CORE_MODEL_TB     := $(LDPC_CORE_MODEL_DIR)/tb_ldpc_core_model.sv
LDPC_CORE_MODEL_GEN    := $(LDPC_CORE_MODEL_DIR)/gen_core_vectors.py
LDPC_CORE_MODEL_REF    := $(ROOT)/build/ldpc_model/ldpc_model
LDPC_CORE_MODEL_ORDER  := $(ROOT)/rtl/ldpc/tables/ldpc_row_order.txt
LDPC_CORE_MODEL_SVA    := $(wildcard $(ROOT)/dv/sva/kpd_ldpc_core_checker.sv)
LDPC_CORE_MODEL_RTL    := $(wildcard $(ROOT)/rtl/ldpc/kpd_ldpc_core*.v)
LDPC_CORE_MODEL_DEPS   := $(LDPC_CORE_MODEL_RTL) $(wildcard $(ROOT)/rtl/common/*.v) \
                          $(ROOT)/rtl/ldpc/kpd_ldpc_defs.vh $(wildcard $(ROOT)/rtl/ldpc/tables/*.vh) \
                          $(LDPC_CORE_MODEL_SVA) $(LDPC_CORE_MODEL_TB)
LDPC_CORE_MODEL_JOBS   ?= 2
LDPC_CORE_MODEL_SEED   ?= $(SEED)
LDPC_CORE_MODEL_VSEED  ?= 1
LDPC_CORE_MODEL_LSEED  ?= 2

# The core's own modules and the RAM wrappers are found by name in their folders.
LDPC_CORE_MODEL_VFLAGS := --binary --timing --assert -j $(LDPC_CORE_MODEL_JOBS) \
                          -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
                          --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
                          --x-initial unique --x-assign unique \
                          -I$(ROOT)/rtl/ldpc -I$(ROOT)/rtl/ldpc/tables -I$(ROOT)/rtl/common \
                          -y $(ROOT)/rtl/ldpc -y $(ROOT)/rtl/common \
                          --top-module tb_ldpc_core_model
LDPC_CORE_MODEL_RUN    := +verilator+seed+$(LDPC_CORE_MODEL_SEED) +verilator+rand+reset+2

.PHONY: test-ldpc-core-model test-ldpc-core-model-long ldpc-core-model-build

$(LDPC_CORE_MODEL_BIN): $(LDPC_CORE_MODEL_DEPS)
	@mkdir -p $(LDPC_CORE_MODEL_BUILD)
	@$(VERILATOR) $(LDPC_CORE_MODEL_VFLAGS) -Mdir $(LDPC_CORE_MODEL_BUILD)/obj -o Vtb_ldpc_core_model \
	  $(ROOT)/rtl/ldpc/kpd_ldpc_core.v $(LDPC_CORE_MODEL_SVA) $(LDPC_CORE_MODEL_TB) \
	  > $(LDPC_CORE_MODEL_BUILD)/build.log 2>&1 \
	  || { grep -m 20 '%Error' $(LDPC_CORE_MODEL_BUILD)/build.log; \
	       echo "FAIL ldpc_core_model_build: see $(LDPC_CORE_MODEL_BUILD)/build.log"; exit 1; }

ldpc-core-model-build: $(LDPC_CORE_MODEL_BIN)

# $(1) set, $(2) vector seed
define LDPC_CORE_MODEL_VECTORS
$(LDPC_CORE_MODEL_BUILD)/$(1).vec: $(LDPC_CORE_MODEL_GEN) $(LDPC_CORE_MODEL_ORDER) $(LDPC_CORE_MODEL_REF) \
                                   $(ROOT)/dv/ldpc/scripts/gen_ldpc_case.py
	@mkdir -p $(LDPC_CORE_MODEL_BUILD)
	$(PYTHON) $(LDPC_CORE_MODEL_GEN) --set $(1) --seed $(2) --model $(LDPC_CORE_MODEL_REF) \
	  --row-order $(LDPC_CORE_MODEL_ORDER) --out $$@.new --listing $(LDPC_CORE_MODEL_BUILD)/$(1).txt
	@mv $$@.new $$@
endef

$(eval $(call LDPC_CORE_MODEL_VECTORS,ci,$(LDPC_CORE_MODEL_VSEED)))
$(eval $(call LDPC_CORE_MODEL_VECTORS,long,$(LDPC_CORE_MODEL_LSEED)))

# Every group of the vectors must print its PASS line, so a run that stops early fails too.
# $(1) target, $(2) set
define LDPC_CORE_MODEL_TEST
	@$(MAKE) --no-print-directory ldpc-model || { echo "FAIL $(1): model build"; exit 1; }
	@$(MAKE) --no-print-directory $(LDPC_CORE_MODEL_BUILD)/$(2).vec || { echo "FAIL $(1): vectors"; exit 1; }
	@$(MAKE) --no-print-directory $(LDPC_CORE_MODEL_BIN) || { echo "FAIL $(1): build"; exit 1; }
	@cd $(LDPC_CORE_MODEL_BUILD) && status=0; \
	$(LDPC_CORE_MODEL_BIN) +vectors=$(LDPC_CORE_MODEL_BUILD)/$(2).vec $(LDPC_CORE_MODEL_RUN) \
	  > $(LDPC_CORE_MODEL_BUILD)/$(2).log 2>&1 || status=1; \
	grep -E '^(PASS|FAIL|CYCLES|OVERLAP|ERROR)|MISMATCH|^  |%Error|Assertion' $(LDPC_CORE_MODEL_BUILD)/$(2).log; \
	groups=$$(awk 'NR > 1 { print $$1 }' $(LDPC_CORE_MODEL_BUILD)/$(2).txt | uniq); \
	[ -n "$$groups" ] || { echo "FAIL $(1): no groups in $(2).txt"; status=1; }; \
	for group in $$groups; do \
	  grep -qx "PASS $$group" $(LDPC_CORE_MODEL_BUILD)/$(2).log || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS $(1)"; \
	else echo "FAIL $(1): see $(LDPC_CORE_MODEL_BUILD)/$(2).log"; exit 1; fi
endef

test-ldpc-core-model:
	$(call LDPC_CORE_MODEL_TEST,test-ldpc-core-model,ci)

test-ldpc-core-model-long:
	$(call LDPC_CORE_MODEL_TEST,test-ldpc-core-model-long,long)
