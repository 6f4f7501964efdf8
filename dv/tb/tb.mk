# Top-level testbench: case generation, model check, Verilator and simulator builds

TB_DIR       := $(ROOT)/dv/tb
TB_BUILD     := $(ROOT)/build/tb
TB_CASE_DIR  := $(TB_BUILD)/cases
TB_SCENARIOS := $(sort $(wildcard $(ROOT)/dv/tests/cases/*.json))
TB_CASES     := $(patsubst $(ROOT)/dv/tests/cases/%.json,$(TB_CASE_DIR)/%.case,$(TB_SCENARIOS))
TB_SEED      ?= 1
TB_JOBS      ?= $(shell n=$$(nproc); echo $$(( n < 8 ? n : 8 )))
TB_PERF_CASE := $(TB_CASE_DIR)/k164_al16.case

TB_MODEL_SRC := $(filter-out %_cli.cpp,$(wildcard $(ROOT)/dv/model/*.cpp))
TB_CPP       := $(TB_DIR)/tb_main.cpp $(TB_DIR)/tb_case.cpp $(TB_DIR)/tb_ref.cpp $(TB_MODEL_SRC)
TB_CFLAGS    := -std=c++17 -I$(ROOT)/dv/model -I$(TB_DIR) -I$(ROOT)/sw
TB_UNIT_DIRS := common tables top cfg plan llrbuf sched gather rr scl crc
TB_RTL_F     := $(TB_BUILD)/rtl.f
TB_SV        := $(ROOT)/dv/sva/kpd_top_checker.sv $(ROOT)/dv/sva/kpd_cfg_checker.sv $(TB_DIR)/tb_top.sv
TB_RTL_SRC   := $(wildcard $(ROOT)/rtl/*/*.v $(ROOT)/rtl/*/*.vh)

# The project's file list (rtl/kpd.f, copied with absolute paths) names the RTL files;
# the -y folders find any module that it leaves out.
TB_VFLAGS    := --cc --exe --build -j $(TB_JOBS) --top-module tb_top --assert -Wno-fatal \
                --x-initial unique --x-assign unique \
                $(addprefix -I$(ROOT)/,$(RTL_INC)) \
                $(addprefix -y $(ROOT)/rtl/,$(TB_UNIT_DIRS)) \
                -CFLAGS "$(TB_CFLAGS)" -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2" \
                -f $(TB_RTL_F) $(TB_SV) $(TB_CPP)
TB_RUNFLAGS  := --seed $(TB_SEED) +verilator+rand+reset+2 +verilator+seed+$(TB_SEED)

.PHONY: test-top test-top-sim cov-top perf-decoder tb-cases tb-model-check

$(TB_RTL_F): $(wildcard $(ROOT)/rtl/kpd.f)
	@mkdir -p $(TB_BUILD)
	@if [ -f $(ROOT)/rtl/kpd.f ]; then \
	  sed -e '/^\s*$$/d' -e 's|^\([^/+-]\)|$(ROOT)/\1|' $(ROOT)/rtl/kpd.f > $@; \
	else \
	  ls $(foreach d,$(TB_UNIT_DIRS),$(ROOT)/rtl/$(d)/*.v) > $@; \
	fi

$(TB_CASE_DIR)/%.case: $(ROOT)/dv/tests/cases/%.json $(ROOT)/dv/scripts/gen_case.py
	@mkdir -p $(TB_CASE_DIR)
	$(PYTHON) $(ROOT)/dv/scripts/gen_case.py -o $(TB_CASE_DIR) $<

tb-cases: $(TB_CASES)

# the model alone against the transmitted DCIs
$(TB_BUILD)/case_check: $(TB_DIR)/tb_case_check.cpp $(TB_DIR)/tb_case.cpp $(TB_DIR)/tb_ref.cpp $(TB_MODEL_SRC) \
                        $(wildcard $(TB_DIR)/*.h) $(ROOT)/dv/model/kpd_model.h
	@mkdir -p $(TB_BUILD)
	$(CXX) $(TB_CFLAGS) -O2 -Wall -Wextra -o $@ $(filter %.cpp,$^)

tb-model-check: $(TB_BUILD)/case_check $(TB_CASES)
	$(PYTHON) $(ROOT)/dv/scripts/gen_case.py --check-py3gpp -o $(TB_BUILD)/cases_check $(TB_SCENARIOS)
	$(TB_BUILD)/case_check $(TB_CASES)

$(TB_BUILD)/obj/Vtb_top: $(TB_RTL_F) $(TB_RTL_SRC) $(TB_SV) $(TB_CPP) $(wildcard $(TB_DIR)/*.h) $(ROOT)/sw/kpd_regs.h
	@$(VERILATOR) $(TB_VFLAGS) --Mdir $(TB_BUILD)/obj -o Vtb_top > $(TB_BUILD)/verilate.log 2>&1 \
	  || { tail -40 $(TB_BUILD)/verilate.log; echo "FAIL top_build: see $(TB_BUILD)/verilate.log"; exit 1; }

$(TB_BUILD)/cov_obj/Vtb_top: $(TB_RTL_F) $(TB_RTL_SRC) $(TB_SV) $(TB_CPP) $(wildcard $(TB_DIR)/*.h) $(ROOT)/sw/kpd_regs.h
	@$(VERILATOR) $(TB_VFLAGS) --coverage --Mdir $(TB_BUILD)/cov_obj -o Vtb_top > $(TB_BUILD)/verilate_cov.log 2>&1 \
	  || { tail -40 $(TB_BUILD)/verilate_cov.log; echo "FAIL top_cov_build: see $(TB_BUILD)/verilate_cov.log"; exit 1; }

$(TB_BUILD)/sim_obj/Vtb_top: $(TB_RTL_F) $(TB_RTL_SRC) $(TB_SV) $(TB_CPP) $(wildcard $(TB_DIR)/*.h) $(ROOT)/sw/kpd_regs.h
	@$(SIM_VERILATE) $(TB_VFLAGS) --Mdir $(TB_BUILD)/sim_obj -o Vtb_top > $(TB_BUILD)/sim_verilate.log 2>&1 \
	  || { tail -40 $(TB_BUILD)/sim_verilate.log; echo "FAIL top_sim_build: see $(TB_BUILD)/sim_verilate.log"; exit 1; }

# Every step runs, and the target fails if any of them did.
test-top: $(TB_CASES)
	@status=0; \
	$(MAKE) --no-print-directory tb-model-check || status=1; \
	$(MAKE) --no-print-directory $(TB_BUILD)/obj/Vtb_top && \
	  $(TB_BUILD)/obj/Vtb_top $(TB_RUNFLAGS) $(TB_CASES) || status=1; \
	exit $$status

test-top-sim: $(TB_CASES) $(TB_BUILD)/sim_obj/Vtb_top
	$(TB_BUILD)/sim_obj/Vtb_top $(TB_RUNFLAGS) $(TB_CASES)

cov-top: $(TB_CASES) $(TB_BUILD)/cov_obj/Vtb_top
	@mkdir -p $(TB_BUILD)/cov
	@rm -f $(TB_BUILD)/cov/*.dat
	@status=0; for c in $(TB_CASES); do \
	  $(TB_BUILD)/cov_obj/Vtb_top $(TB_RUNFLAGS) --coverage $(TB_BUILD)/cov/$$(basename $$c .case).dat $$c \
	    || status=1; \
	done; \
	verilator_coverage --write $(TB_BUILD)/cov/merged.dat $(TB_BUILD)/cov/*.dat && \
	verilator_coverage --annotate $(TB_BUILD)/cov/annotate $(TB_BUILD)/cov/merged.dat | tail -3; \
	exit $$status

perf-decoder: $(TB_PERF_CASE) $(TB_BUILD)/obj/Vtb_top
	$(TB_BUILD)/obj/Vtb_top $(TB_RUNFLAGS) --perf $(TB_PERF_CASE)
