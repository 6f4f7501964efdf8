# Reference model and its own tests

MODEL_DIR       := $(ROOT)/dv/model
MODEL_BUILD     := $(ROOT)/build/model
MODEL_CXX       ?= g++
MODEL_CXXFLAGS  ?= -std=c++17 -O2 -Wall -Wextra -Werror
MODEL_SOURCES   := $(MODEL_DIR)/kpd_model_fields.cpp $(MODEL_DIR)/kpd_model_decode.cpp $(MODEL_DIR)/kpd_model_plan.cpp \
                   $(MODEL_DIR)/kpd_model_fsscl.cpp
MODEL_HEADERS   := $(MODEL_DIR)/kpd_model.h $(MODEL_DIR)/kpd_model_tables.inc

.PHONY: test-model model-cli

$(MODEL_BUILD)/kpd_model_cli: $(MODEL_SOURCES) $(MODEL_DIR)/kpd_model_cli.cpp $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -I$(MODEL_DIR) $(MODEL_SOURCES) $(MODEL_DIR)/kpd_model_cli.cpp -o $@

$(MODEL_BUILD)/model_test: $(MODEL_SOURCES) $(ROOT)/dv/unit/model/model_test.cpp $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -I$(MODEL_DIR) $(MODEL_SOURCES) $(ROOT)/dv/unit/model/model_test.cpp -o $@

model-cli: $(MODEL_BUILD)/kpd_model_cli

test-model: $(MODEL_BUILD)/kpd_model_cli $(MODEL_BUILD)/model_test
	python3 $(ROOT)/dv/unit/model/test_model.py $(MODEL_BUILD)/kpd_model_cli \
	  --unit $(MODEL_BUILD)/model_test --seed 1 --frames 300
