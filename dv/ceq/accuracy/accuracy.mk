# kpd_ceq accuracy at 1 % BLER, outside make check

CEQ_ACCURACY_DIR     := $(ROOT)/dv/ceq/accuracy
CEQ_ACCURACY_BUILD   := $(ROOT)/build/ceq_accuracy
CEQ_ACCURACY_CLI     := $(CEQ_ACCURACY_BUILD)/kpd_model_cli
CEQ_ACCURACY_SOURCES := $(addprefix $(ROOT)/dv/model/,kpd_model_fields.cpp kpd_model_decode.cpp kpd_model_plan.cpp \
                        kpd_model_fsscl.cpp kpd_model_cli.cpp)
CEQ_ACCURACY_CXX     ?= g++
ACCURACY_FRAMES      ?= 2000
ACCURACY_WORKERS     ?= 4
ACCURACY_SEED        ?= 1

.PHONY: ceq-accuracy

$(CEQ_ACCURACY_CLI): $(CEQ_ACCURACY_SOURCES) $(ROOT)/dv/model/kpd_model.h $(ROOT)/dv/model/kpd_model_tables.inc
	@mkdir -p $(CEQ_ACCURACY_BUILD)
	$(CEQ_ACCURACY_CXX) -std=c++17 -O2 -Wall -Wextra -Werror -I$(ROOT)/dv/model $(CEQ_ACCURACY_SOURCES) -o $@

# 2,901 s at the default 2,000 frames a point with 4 workers, on a machine loaded to two or three
# times its core count
ceq-accuracy: $(CEQ_ACCURACY_CLI)
	CEQ_GOLD_CACHE=$(CEQ_ACCURACY_BUILD)/gold OMP_NUM_THREADS=1 $(PYTHON) $(CEQ_ACCURACY_DIR)/accuracy.py $< \
	  --frames $(ACCURACY_FRAMES) --workers $(ACCURACY_WORKERS) --seed $(ACCURACY_SEED) \
	  --results $(CEQ_ACCURACY_BUILD)/results.txt > $(CEQ_ACCURACY_BUILD)/accuracy.log 2>&1; \
	  status=$$?; cat $(CEQ_ACCURACY_BUILD)/accuracy.log; exit $$status
