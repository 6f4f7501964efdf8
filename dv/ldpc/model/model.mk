# kpd_ldpc bit-true model, its self-tests and the case generator

LDPC_MODEL_DIR   := dv/ldpc/model
LDPC_MODEL_BUILD := $(BUILD)/ldpc_model
LDPC_MODEL_BIN   := $(LDPC_MODEL_BUILD)/ldpc_model
LDPC_MODEL_SRCS  := $(wildcard $(LDPC_MODEL_DIR)/ldpc_model_*.cpp)
LDPC_MODEL_HDRS  := $(LDPC_MODEL_DIR)/ldpc_model.h $(LDPC_MODEL_DIR)/ldpc_model_graphs.inc
LDPC_CXX         ?= g++
LDPC_CXXFLAGS    ?= -std=c++17 -O2 -Wall -Wextra

# The decoder's row order comes from the schedule generator once it exists.
LDPC_ROW_ORDER_FILE := rtl/ldpc/tables/ldpc_row_order.txt
LDPC_ROW_ORDER      ?= $(if $(wildcard $(LDPC_ROW_ORDER_FILE)),$(LDPC_ROW_ORDER_FILE),natural)

.PHONY: ldpc-model test-ldpc-model ldpc-model-graphs

ldpc-model: $(LDPC_MODEL_BIN)

$(LDPC_MODEL_BIN): $(LDPC_MODEL_SRCS) $(LDPC_MODEL_HDRS)
	@mkdir -p $(LDPC_MODEL_BUILD)
	$(LDPC_CXX) $(LDPC_CXXFLAGS) -o $@ $(LDPC_MODEL_SRCS)

ldpc-model-graphs:
	$(PYTHON) $(LDPC_MODEL_DIR)/gen_model_graphs.py

test-ldpc-model: $(LDPC_MODEL_BIN)
	$(PYTHON) $(LDPC_MODEL_DIR)/test_ldpc_model.py --model $(LDPC_MODEL_BIN) \
	  --row-order $(LDPC_ROW_ORDER) --build $(LDPC_MODEL_BUILD)
