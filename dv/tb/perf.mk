# Top-level performance runs: occasion latency, decode occupancy and plan time

PERF_BUILD       := $(BUILD)/perf
PERF_CASE_DIR    := $(PERF_BUILD)/cases
PERF_SCENARIOS   := $(ROOT)/dv/tests/perf
PERF_RTL_F       := $(PERF_BUILD)/rtl.f
PERF_BIN         := $(PERF_BUILD)/obj/Vtb_top
PERF_CPP         := $(TB_DIR)/tb_perf.cpp $(TB_DIR)/tb_case.cpp $(TB_DIR)/tb_ref.cpp $(TB_MODEL_SRC)
PERF_GEN         := $(ROOT)/dv/scripts/gen_perf.py $(ROOT)/dv/scripts/gen_case.py
PERF_SHORT_SLOTS ?= 8

# The RTL can be taken from another tree, such as an exported commit, while the working tree is mid-change.
PERF_RTL_ROOT    ?= $(ROOT)

PERF_VFLAGS := --cc --exe --build -j $(TB_JOBS) --top-module tb_top --assert -Wno-fatal \
               --x-initial unique --x-assign unique \
               $(addprefix -I$(PERF_RTL_ROOT)/,$(RTL_INC)) \
               $(addprefix -y $(PERF_RTL_ROOT)/rtl/,$(TB_UNIT_DIRS)) \
               -CFLAGS "$(TB_CFLAGS)" -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2" \
               -f $(PERF_RTL_F) $(TB_SV) $(PERF_CPP)

PERF_OCCUPANCY       := $(PERF_CASE_DIR)/occupancy_1win.case $(PERF_CASE_DIR)/occupancy_4win.case
PERF_OCCUPANCY_SHORT := $(PERF_CASE_DIR)/occupancy_1win_short.case $(PERF_CASE_DIR)/occupancy_4win_short.case
PERF_PLAN            := $(PERF_CASE_DIR)/plan.case $(PERF_CASE_DIR)/plan_worst.case
PERF_ALL_CASES       := $(PERF_CASE_DIR)/occasion.case $(PERF_PLAN) $(PERF_OCCUPANCY)

.PHONY: FORCE perf-occasion perf-occupancy perf-occupancy-short perf-plan perf-model

$(PERF_RTL_F): $(wildcard $(PERF_RTL_ROOT)/rtl/kpd.f) FORCE
	@mkdir -p $(PERF_BUILD)
	@if [ -f $(PERF_RTL_ROOT)/rtl/kpd.f ]; then \
	  sed -e '/^\s*$$/d' -e 's|^\([^/+-]\)|$(PERF_RTL_ROOT)/\1|' $(PERF_RTL_ROOT)/rtl/kpd.f > $@.new; \
	else \
	  ls $(foreach d,$(TB_UNIT_DIRS),$(PERF_RTL_ROOT)/rtl/$(d)/*.v) > $@.new; \
	fi
	@cmp -s $@.new $@ && rm $@.new || mv $@.new $@

$(PERF_CASE_DIR)/%.case: $(PERF_SCENARIOS)/%.json $(PERF_GEN)
	@mkdir -p $(PERF_CASE_DIR)
	$(PYTHON) $(ROOT)/dv/scripts/gen_perf.py -o $(PERF_CASE_DIR) $<

$(PERF_CASE_DIR)/%_short.case: $(PERF_SCENARIOS)/%.json $(PERF_GEN)
	@mkdir -p $(PERF_CASE_DIR)
	$(PYTHON) $(ROOT)/dv/scripts/gen_perf.py --slots $(PERF_SHORT_SLOTS) --suffix _short -o $(PERF_CASE_DIR) $<

$(PERF_BIN): $(PERF_RTL_F) $(TB_SV) $(PERF_CPP) $(wildcard $(TB_DIR)/*.h) $(ROOT)/sw/kpd_regs.h \
             $(wildcard $(PERF_RTL_ROOT)/rtl/*/*.v $(PERF_RTL_ROOT)/rtl/*/*.vh)
	@$(VERILATOR) $(PERF_VFLAGS) --Mdir $(PERF_BUILD)/obj -o Vtb_top > $(PERF_BUILD)/verilate.log 2>&1 \
	  || { tail -40 $(PERF_BUILD)/verilate.log; echo "FAIL perf_build: see $(PERF_BUILD)/verilate.log"; exit 1; }

perf-occasion: $(PERF_CASE_DIR)/occasion.case $(PERF_BIN)
	$(PERF_BIN) --measure occasion $<

perf-plan: $(PERF_PLAN) $(PERF_BIN)
	$(PERF_BIN) --measure plan $(PERF_PLAN)

# Each case runs in its own process, and the summary adds up their counts. A log without
# its count line (a crash) counts as a failure.
define perf_parallel
	@for c in $(2); do \
	  $(PERF_BIN) --measure $(1) $$c > $(PERF_BUILD)/$$(basename $$c .case).log 2>&1 & \
	done; \
	wait; \
	passed=0; failed=0; \
	for c in $(2); do \
	  log=$(PERF_BUILD)/$$(basename $$c .case).log; \
	  grep -v -E '^[0-9]+ passed, [0-9]+ failed$$' $$log; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -1); \
	  if [ -z "$$line" ]; then \
	    echo "FAIL perf_$$(basename $$c .case): the run ended without its summary"; failed=$$((failed + 1)); \
	  else \
	    passed=$$((passed + $$(echo $$line | cut -d' ' -f1))); failed=$$((failed + $$(echo $$line | cut -d' ' -f3))); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
endef

# A 64-slot run takes three to four minutes, so CI can take perf-occupancy-short with eight slots.
perf-occupancy: $(PERF_OCCUPANCY) $(PERF_BIN)
	$(call perf_parallel,occupancy,$(PERF_OCCUPANCY))

perf-occupancy-short: $(PERF_OCCUPANCY_SHORT) $(PERF_BIN)
	$(call perf_parallel,occupancy,$(PERF_OCCUPANCY_SHORT))

perf-model: $(PERF_ALL_CASES) $(PERF_BIN)
	$(PERF_BIN) --model-only $(PERF_ALL_CASES)

FORCE:
