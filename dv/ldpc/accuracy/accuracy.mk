# kpd_ldpc accuracy at 1 % TB error rate, outside make check

LDPC_ACCURACY_DIR     := $(ROOT)/dv/ldpc/accuracy
LDPC_ACCURACY_BUILD   := $(ROOT)/build/ldpc_accuracy
LDPC_ACCURACY_WORKERS ?= 4
LDPC_ACCURACY_SEED    ?= 1
LDPC_ACCURACY_CAP     ?= 1000
LDPC_ACCURACY_ENV     := OMP_NUM_THREADS=1 OPENBLAS_NUM_THREADS=1

.PHONY: ldpc-accuracy ldpc-accuracy-smoke

# The model's rule comes from a fragment read after this one, so the binary is reached through its phony
# target and named only inside the recipes.
ldpc-accuracy: ldpc-model
	@mkdir -p $(LDPC_ACCURACY_BUILD)
	$(LDPC_ACCURACY_ENV) $(PYTHON) $(LDPC_ACCURACY_DIR)/accuracy.py $(LDPC_MODEL_BIN) \
	  --workers $(LDPC_ACCURACY_WORKERS) --seed $(LDPC_ACCURACY_SEED) --cap $(LDPC_ACCURACY_CAP) \
	  --store $(LDPC_ACCURACY_BUILD)/chunks --results $(LDPC_ACCURACY_BUILD)/results.txt > $(LDPC_ACCURACY_BUILD)/accuracy.log 2>&1; \
	  status=$$?; cat $(LDPC_ACCURACY_BUILD)/accuracy.log; exit $$status

ldpc-accuracy-smoke: ldpc-model
	@mkdir -p $(LDPC_ACCURACY_BUILD)
	$(LDPC_ACCURACY_ENV) $(PYTHON) $(LDPC_ACCURACY_DIR)/accuracy.py $(LDPC_MODEL_BIN) --smoke --workers 2 \
	  --seed $(LDPC_ACCURACY_SEED) --results $(LDPC_ACCURACY_BUILD)/smoke.txt
