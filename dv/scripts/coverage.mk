# Line, branch and cover-point coverage of the RTL over the unit benches and the top-level harness

COV_BUILD       = $(BUILD)/coverage
COV_DAT         = $(COV_BUILD)/dat
COV_LOGS        = $(COV_BUILD)/logs
COV_SCRIPT      = $(ROOT)/dv/scripts/coverage.py
COV_COVER       = $(ROOT)/dv/sva/kpd_cover.sv
COV_EXCLUSIONS  = $(ROOT)/dv/coverage_exclusions.txt
COV_TESTPLAN    = $(ROOT)/doc/testplan.rst
COV_JOBS       ?= $(shell n=$$(nproc); echo $$(( n < 8 ? n : 8 )))
COV_SEED       ?= $(SEED)
COV_UNITS       = cfg plan llrbuf sched gather rr scl crc ram top
COV_MAKE        = $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST))

COV_INC         = -I$(ROOT)/rtl/common -I$(ROOT)/rtl/tables
COV_FLAGS       = --coverage-line --coverage-user
COV_BENCH       = $(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 4 \
                  $(COV_FLAGS) $(COV_INC)
COV_HASH        = \#

# Every run of a coverage binary goes through a wrapper that gives it its own data file.
# $(call COV_WRAP,wrapper,data name,command)
COV_WRAP = mkdir -p $(dir $(1)) && \
           printf '$(COV_HASH)!/bin/sh\nexec $(PYTHON) $(COV_SCRIPT) wrap --out $(COV_DAT) --name $(2) -- $(3) "$$@"\n' > $(1) && \
           chmod +x $(1)

# $(call COV_BUILD_BENCH,unit,top module,sources)
COV_BUILD_BENCH = mkdir -p $(COV_BUILD)/$(1) && \
                  $(COV_BENCH) --top-module $(2) -Mdir $(COV_BUILD)/$(1)/obj -o $(2)_cov $(3) $(COV_COVER) \
                  > $(COV_BUILD)/$(1)/build.log 2>&1 || (tail -40 $(COV_BUILD)/$(1)/build.log; exit 1)

.PHONY: coverage coverage-report $(addprefix cov-,$(filter-out top,$(COV_UNITS))) cov-top-harness

# Every bench runs even when another fails, and the report reads each one's log and status.
coverage:
	@rm -rf $(COV_DAT) $(COV_LOGS)
	@mkdir -p $(COV_DAT) $(COV_LOGS)
	@$(COV_MAKE) -k -j $(COV_JOBS) $(addprefix cov-run-,$(COV_UNITS)); true
	@$(COV_MAKE) coverage-report

coverage-report:
	$(PYTHON) $(COV_SCRIPT) report --dat $(COV_DAT) --logs $(COV_LOGS) --units "$(COV_UNITS)" \
	  --exclusions $(COV_EXCLUSIONS) --testplan $(COV_TESTPLAN) --root $(ROOT) --out $(COV_BUILD) \
	  --rtl-skip rtl/ceq/

cov-run-%:
	@mkdir -p $(COV_LOGS)
	@echo "== coverage $*"
	@( $(COV_MAKE) $(if $(filter top,$*),cov-top-harness,cov-$*) > $(COV_LOGS)/$*.log 2>&1; \
	   echo $$? > $(COV_LOGS)/$*.rc )

# configuration
cov-cfg:
	@$(call COV_BUILD_BENCH,cfg,tb_kpd_cfg,--timescale 1ns/1ps $(CFG_RTL) $(CFG_DV))
	@$(call COV_WRAP,$(COV_BUILD)/cfg/run,cfg,$(COV_BUILD)/cfg/obj/tb_kpd_cfg_cov)
	cd $(COV_BUILD)/cfg && ./run

# planner: its script runs <build>/obj/Vtb_plan, which is the wrapper here
cov-plan:
	@$(call COV_BUILD_BENCH,plan,tb_plan,-Wno-TIMESCALEMOD $(PLAN_RTL) $(ROOT)/dv/unit/plan/tb_plan.sv)
	@$(call COV_WRAP,$(COV_BUILD)/plan/obj/Vtb_plan,plan,$(COV_BUILD)/plan/obj/tb_plan_cov)
	$(PYTHON) $(ROOT)/dv/unit/plan/run_plan.py $(COV_BUILD)/plan

# LLR buffers
cov-llrbuf:
	@$(call COV_BUILD_BENCH,llrbuf,tb_llrbuf,$(LLRBUF_SRCS))
	@$(call COV_WRAP,$(COV_BUILD)/llrbuf/run,llrbuf,$(COV_BUILD)/llrbuf/obj/tb_llrbuf_cov)
	set -e; for seed in $(LLRBUF_SEEDS); do echo "seed $$seed"; $(COV_BUILD)/llrbuf/run +seed=$$seed; done

# scheduler
cov-sched:
	@$(call COV_BUILD_BENCH,sched,tb_sched,$(SCHED_SRCS))
	@$(call COV_WRAP,$(COV_BUILD)/sched/run,sched,$(COV_BUILD)/sched/obj/tb_sched_cov)
	set -e; for seed in $(SCHED_SEEDS); do echo "seed $$seed"; $(COV_BUILD)/sched/run +seed=$$seed; done

# gather
cov-gather:
	@$(call COV_BUILD_BENCH,gather,tb_gather,$(GATHER_TB) $(GATHER_RTL))
	@$(call COV_WRAP,$(COV_BUILD)/gather/run,gather,$(COV_BUILD)/gather/obj/tb_gather_cov)
	$(PYTHON) $(ROOT)/dv/unit/gather/gather_ref.py --out $(COV_BUILD)/gather/vectors
	$(PYTHON) $(ROOT)/dv/unit/gather/run_tests.py --sim $(COV_BUILD)/gather/run --vectors $(COV_BUILD)/gather/vectors

# rate recovery
cov-rr:
	@$(call COV_BUILD_BENCH,rr,tb_rr,$(RR_TB) $(RR_RTL))
	@$(call COV_WRAP,$(COV_BUILD)/rr/run,rr,$(COV_BUILD)/rr/obj/tb_rr_cov)
	$(PYTHON) $(ROOT)/dv/unit/rr/rr_ref.py --out $(COV_BUILD)/rr/vectors
	$(PYTHON) $(ROOT)/dv/unit/rr/run_tests.py --sim $(COV_BUILD)/rr/run --vectors $(COV_BUILD)/rr/vectors

# CRC check: the script builds its own bench, so the coverage bench goes in as its second-simulator command
COV_CRC_SOURCES = $(addprefix $(ROOT)/,$(shell cd $(ROOT)/dv/unit/crc && $(PYTHON) -B -c \
                  'import run_tests; print(" ".join(run_tests.SOURCES))'))

cov-crc:
	@$(call COV_BUILD_BENCH,crc,tb_kpd_crc,$(COV_CRC_SOURCES))
	@$(call COV_WRAP,$(COV_BUILD)/crc/run,crc,$(COV_BUILD)/crc/obj/tb_kpd_crc_cov +verilator+seed+$(COV_SEED))
	$(PYTHON) $(ROOT)/dv/unit/crc/run_tests.py --build $(COV_BUILD)/crc/cases --seed $(COV_SEED) \
	  --simulator second --sim-command '$(COV_BUILD)/crc/run'

# RAM wrapper in its macro form
cov-ram:
	@$(call COV_BUILD_BENCH,ram,tb_ram,-DKPD_MACROS $(ROOT)/rtl/common/kpd_ram_sp.v $(ROOT)/dv/macros/*.v \
	  $(ROOT)/dv/unit/ram/tb_ram.sv)
	@$(call COV_WRAP,$(COV_BUILD)/ram/run,ram,$(COV_BUILD)/ram/obj/tb_ram_cov)
	$(COV_BUILD)/ram/run

# list decoder: a C++ bench, so the cover module writes the data from its final block
COV_SCL_FLAGS = --cc --exe --build --assert -j 4 -O2 $(COV_FLAGS) +define+KPD_COVER_SAVE --top-module kpd_scl \
                $(COV_INC) -CFLAGS "-std=c++17 -I$(ROOT)/dv/model" $(SCL_OPT) \
                $(SCL_RTL) $(SCL_CHECKER) $(COV_COVER) $(ROOT)/dv/unit/scl/tb_scl.cpp $(SCL_MODEL)

cov-scl:
	@mkdir -p $(COV_BUILD)/scl
	$(PYTHON) $(ROOT)/dv/unit/scl/gen_encoded.py $(COV_BUILD)/scl/encoded.txt --seed 1
	@$(SCL_VERILATOR) $(COV_SCL_FLAGS) -Mdir $(COV_BUILD)/scl/obj1 > $(COV_BUILD)/scl/build1.log 2>&1 \
	  || (tail -40 $(COV_BUILD)/scl/build1.log; exit 1)
	@$(SCL_VERILATOR) $(COV_SCL_FLAGS) -GDECODERS=2 -Mdir $(COV_BUILD)/scl/obj2 > $(COV_BUILD)/scl/build2.log 2>&1 \
	  || (tail -40 $(COV_BUILD)/scl/build2.log; exit 1)
	status=0; \
	$(COV_BUILD)/scl/obj1/Vkpd_scl $(COV_BUILD)/scl/encoded.txt 1 +verilator+coverage+file+$(COV_DAT)/scl-decoders1.dat \
	  || status=1; \
	$(COV_BUILD)/scl/obj2/Vkpd_scl $(COV_BUILD)/scl/encoded.txt 2 +verilator+coverage+file+$(COV_DAT)/scl-decoders2.dat \
	  || status=1; \
	exit $$status

# top-level harness: the harness's own flags, with the cover module and line coverage only
COV_TOP_CASES  = $(patsubst $(ROOT)/dv/tests/cases/%.json,$(COV_BUILD)/top/cases/%.case,$(TB_SCENARIOS))
COV_TOP_FLAGS  = $(subst -f $(TB_RTL_F),-f $(COV_BUILD)/top/rtl.f,$(TB_VFLAGS)) $(COV_FLAGS) $(COV_COVER)

$(COV_BUILD)/top/cases/%.case: $(ROOT)/dv/tests/cases/%.json $(ROOT)/dv/scripts/gen_case.py
	@mkdir -p $(COV_BUILD)/top/cases
	$(PYTHON) $(ROOT)/dv/scripts/gen_case.py -o $(COV_BUILD)/top/cases $<

cov-top-harness: $(COV_TOP_CASES)
	@mkdir -p $(COV_BUILD)/top
	@sed -e '/^\s*$$/d' -e 's|^\([^/+-]\)|$(ROOT)/\1|' $(ROOT)/$(RTL_F) > $(COV_BUILD)/top/rtl.f
	@$(VERILATOR) $(COV_TOP_FLAGS) --Mdir $(COV_BUILD)/top/obj -o Vtb_top > $(COV_BUILD)/top/build.log 2>&1 \
	  || (tail -40 $(COV_BUILD)/top/build.log; exit 1)
	printf '%s\n' $(COV_TOP_CASES) | xargs -P $(COV_JOBS) -I{} sh -c \
	  '$(COV_BUILD)/top/obj/Vtb_top $(TB_RUNFLAGS) --coverage $(COV_DAT)/top-$$(basename {} .case).dat {} \
	   > {}.log 2>&1; rc=$$?; cat {}.log; exit $$rc'
