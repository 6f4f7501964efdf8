# Kenton-PDCCH build and check targets

ROOT    := $(abspath .)
BUILD   := $(ROOT)/build
RTL_F   := rtl/kpd.f
RTL_INC := rtl/common rtl/tables
CEQ_RTL_F   := rtl/kpd_ceq.f
CEQ_RTL_INC := rtl/ceq rtl/common
LDPC_RTL_F   := rtl/kpd_ldpc.f
LDPC_RTL_INC := rtl/ldpc rtl/ldpc/tables rtl/common
SEED    ?= 1

include tools/tools.mk

VERILATOR ?= verilator
SLANG     ?= slang
PYTHON    ?= python3

# unit and top-level test fragments
-include dv/unit/*/unit.mk
-include dv/tb/tb.mk
-include dv/tb/perf.mk
include dv/scripts/mutants.mk
-include dv/scripts/coverage.mk
-include dv/tb/regress.mk
-include dv/unit/model/bler.mk
-include dv/formal/formal.mk

# kpd_ceq top-level, chain, performance and proof fragments
-include $(sort $(wildcard dv/ceq/*/*.mk))

# kpd_ldpc model, top-level, performance and proof fragments
-include $(sort $(wildcard dv/ldpc/*/*.mk))

# gate-level and equivalence release checks, outside make check
include tools/gls.mk tools/equiv.mk

UNIT_TESTS := $(sort $(patsubst dv/unit/%/unit.mk,%,$(wildcard dv/unit/*/unit.mk)))
TESTS      := test-tables $(addprefix test-,$(filter-out ceq_% ldpc_%,$(UNIT_TESTS))) test-top test-top-sim \
              regress-ci perf-decoder perf-occasion perf-plan perf-occupancy
LDPC_TESTS := $(addprefix test-,$(filter ldpc_%,$(UNIT_TESTS))) test-ldpc-tables test-ldpc-model \
              test-ldpc-core-model \
              test-ldpc-top test-ldpc-top-sim regress-ldpc-ci perf-ldpc-decoder perf-ldpc-input \
              perf-ldpc-latency perf-ldpc-load-new perf-ldpc-load-retx
CEQ_TESTS  := $(addprefix test-,$(filter ceq_%,$(UNIT_TESTS))) test-ceq-model test-ceq-top \
              test-ceq-top-sim regress-ceq-ci test-ceq-chain perf-ceq-throughput perf-ceq-latency \
              perf-ceq-load

.PHONY: all lint lint-verilator lint-slang lint-ceq lint-ldpc test elab tables test-tables model clean

all: lint test elab

lint: lint-verilator lint-slang lint-ceq lint-ldpc

lint-verilator:
	$(VERILATOR) --lint-only -Wall $(addprefix -I,$(RTL_INC)) --top-module kpd_top -f $(RTL_F)

lint-slang:
	$(SLANG) $(addprefix -I,$(RTL_INC)) --top kpd_top -f $(RTL_F)

lint-ceq:
	$(VERILATOR) --lint-only -Wall $(addprefix -I,$(CEQ_RTL_INC)) --top-module kpd_ceq_top -f $(CEQ_RTL_F)
	$(SLANG) $(addprefix -I,$(CEQ_RTL_INC)) --top kpd_ceq_top -f $(CEQ_RTL_F)

lint-ldpc:
	$(VERILATOR) --lint-only -Wall $(addprefix -I,$(LDPC_RTL_INC)) --top-module kpd_ldpc_top -f $(LDPC_RTL_F)
	$(SLANG) $(addprefix -I,$(LDPC_RTL_INC)) --top kpd_ldpc_top -f $(LDPC_RTL_F)

elab:
	$(SYNTH_ELAB)
	$(SYNTH_ELAB_CEQ)
	$(SYNTH_ELAB_LDPC)

tables:
	$(PYTHON) rtl/tables/gen_tables.py rtl/tables

# protocol models, outside make check
model: model-ldpc

test-tables:
	$(PYTHON) dv/scripts/check_tables.py

# Every test target runs even when an earlier one fails; the summary then
# fails the run on any failure that the known-issues list does not name.
LOGS         := $(BUILD)/logs
MUTANT_UNITS := cfg plan llrbuf sched gather rr scl crc \
                ceq_cfg ceq_in ceq_dmrs ceq_est ceq_noise ceq_eq ceq_pack \
                ldpc_cfg ldpc_job ldpc_rx ldpc_harq ldpc_core ldpc_out

# Targets run CHECK_JOBS at a time across all groups, and the job counts
# inside them follow the core count, so a two-core machine is not swamped.
NPROC        := $(shell nproc 2>/dev/null || echo 2)
CHECK_JOBS   ?= $(shell n=$(NPROC); echo $$(( n >= 8 ? 5 : (n >= 3 ? n - 1 : 2) )))
INNER_JOBS   := $(shell n=$(NPROC); echo $$(( n >= 8 ? 4 : 2 )))
CHECK_VARS   := CEQ_JOBS=$(INNER_JOBS) COV_JOBS=$(INNER_JOBS) CEQ_COV_JOBS=$(INNER_JOBS)

# The longest targets start first. The others follow in group order, and
# formal-ceq comes last: its runs have a wall-clock limit, and its bounded
# runs time out when it starts while the machine is at its busiest.
CHECK_FIRST  := mutants-ci coverage mutants-proofs perf-occupancy test-ceq-top test-top \
                regress-ceq-ci formal test-ceq-top-sim coverage-ceq test-ceq_cfg \
                test-ceq-model regress-ci test-scl
CHECK_LAST   := formal-ceq

CHECK_TARGETS = $(TESTS) $(CEQ_TESTS) $(LDPC_TESTS) coverage coverage-ceq formal formal-sim mutants-proofs \
                formal-ceq formal-ceq-sim mutants-ci
CHECK_ORDER   = $(CHECK_FIRST) $(filter-out $(CHECK_FIRST) $(CHECK_LAST),$(CHECK_TARGETS)) $(CHECK_LAST)

# Targets that share a build, cases or a file list run one after another.
log-perf-decoder log-regress-ci log-test-top-sim: | log-test-top
log-perf-occasion: | log-perf-occupancy
log-perf-plan: | log-perf-occasion
log-regress-ceq-ci log-test-ceq-top-sim: | log-test-ceq-top
log-coverage-ceq: | log-test-ceq-top log-test-ceq-top-sim
log-perf-ceq-latency: | log-perf-ceq-throughput
log-perf-ceq-load: | log-perf-ceq-latency
log-test-ldpc-top-sim log-regress-ldpc-ci log-perf-ldpc-latency: | log-test-ldpc-top
log-perf-ldpc-load-new: | log-perf-ldpc-latency
log-perf-ldpc-load-retx: | log-perf-ldpc-load-new

# The three mutant proofs are independent, so they run side by side.
CHECK_LEAF_FLAGS_mutants-proofs := -j3

# Object files, archives and precompiled headers of a finished target go
# away, which keeps the disk use of a whole run down. The binaries stay, so
# the targets that run them later need no rebuild.
CHECK_SCRATCH_test-cfg       := $(BUILD)/cfg
CHECK_SCRATCH_test-crc       := $(BUILD)/crc
CHECK_SCRATCH_test-gather    := $(BUILD)/gather
CHECK_SCRATCH_test-llrbuf    := $(BUILD)/llrbuf
CHECK_SCRATCH_test-plan      := $(BUILD)/plan
CHECK_SCRATCH_test-ram       := $(BUILD)/ram
CHECK_SCRATCH_test-rr        := $(BUILD)/rr
CHECK_SCRATCH_test-sched     := $(BUILD)/sched
CHECK_SCRATCH_test-scl       := $(BUILD)/scl
CHECK_SCRATCH_test-top       := $(BUILD)/tb/obj
CHECK_SCRATCH_test-top-sim   := $(BUILD)/tb/sim_obj
CHECK_SCRATCH_perf-plan      := $(BUILD)/perf
CHECK_SCRATCH_test-ceq-top   := $(BUILD)/ceq_tb/obj
CHECK_SCRATCH_test-ceq-chain := $(BUILD)/ceq_chain
CHECK_SCRATCH_perf-ceq-load  := $(BUILD)/ceq_perf
CHECK_SCRATCH_coverage       := $(BUILD)/coverage
CHECK_SCRATCH_coverage-ceq   := $(BUILD)/ceq_coverage $(BUILD)/ceq_tb/cov_obj
$(foreach unit,$(filter ceq_%,$(UNIT_TESTS)),$(eval CHECK_SCRATCH_test-$(unit) := $(BUILD)/$(unit)))
$(foreach unit,$(filter ldpc_%,$(UNIT_TESTS)),$(eval CHECK_SCRATCH_test-$(unit) := $(BUILD)/$(unit)))
CHECK_SCRATCH_perf-ldpc-decoder     := $(BUILD)/ldpc_core_perf
CHECK_SCRATCH_test-ldpc-core-model  := $(BUILD)/ldpc_core_model
CHECK_SCRATCH_perf-ldpc-load-retx   := $(BUILD)/ldpc_tb/obj

# the equivalence checker's partitions of the largest mutant proof, about 800 MB
CHECK_SCRATCH_DIRS_mutants-proofs := $(BUILD)/mutants/proofs/M28/M28/partitions \
                                     $(BUILD)/mutants/proofs/M28/M28/strategies

scratch = $(if $(CHECK_SCRATCH_$(1)),find $(CHECK_SCRATCH_$(1)) -type f \
            \( -name '*.gch' -o -name '*.o' -o -name '*.a' \) -delete 2>/dev/null;) \
          $(if $(CHECK_SCRATCH_DIRS_$(1)),rm -rf $(CHECK_SCRATCH_DIRS_$(1));) true

# A target's own make runs without the jobserver of the check, as it would alone.
LEAF_FLAGS = $(filter-out -j% --jobserver%,$(MAKEFLAGS))

# Each target's wall time and the CPU time of its processes go to <target>.time.
run_logged = ( start=$$(date +%s); \
               MAKEFLAGS='$(LEAF_FLAGS)' $(MAKE) --no-print-directory $(CHECK_LEAF_FLAGS_$(1)) $(CHECK_VARS) $(1) \
                 > $(LOGS)/$(1).log 2>&1; \
               echo $$? > $(LOGS)/$(1).rc; \
               { echo "wall $$(( $$(date +%s) - start )) s, then user and system time of the shell and of its children:"; \
                 times; } > $(LOGS)/$(1).time; \
               echo "== $(1): exit $$(cat $(LOGS)/$(1).rc)" )

.PHONY: check check-tests check-tests-ceq check-tests-ldpc check-coverage check-formal check-mutants \
        $(addprefix log-,$(CHECK_TARGETS))

$(addprefix log-,$(CHECK_TARGETS)): log-%:
	@$(call run_logged,$*)
	@$(call scratch,$*)

test:
	@mkdir -p $(LOGS)
	@rm -f $(LOGS)/*.log $(LOGS)/*.rc $(LOGS)/*.time
	@$(MAKE) --no-print-directory -k -j$(CHECK_JOBS) check-tests check-tests-ceq check-tests-ldpc
	@$(PYTHON) dv/scripts/summarize.py $(LOGS) doc/known_issues.rst

check-tests: $(addprefix log-,$(TESTS))

check-tests-ceq: $(addprefix log-,$(CEQ_TESTS))

check-tests-ldpc: $(addprefix log-,$(LDPC_TESTS))

check-coverage: log-coverage log-coverage-ceq

check-formal: log-formal log-formal-sim log-mutants-proofs log-formal-ceq log-formal-ceq-sim

check-mutants: log-mutants-ci

# The whole sign-off set of one landing: lint and the design rule check must
# pass outright, the rest runs in parallel and is summed at the end.
check: lint elab
	@mkdir -p $(LOGS)
	@rm -f $(LOGS)/*.log $(LOGS)/*.rc $(LOGS)/*.time
	@$(MAKE) --no-print-directory -k -j$(CHECK_JOBS) $(addprefix log-,$(CHECK_ORDER))
	@$(PYTHON) dv/scripts/summarize.py $(LOGS) doc/known_issues.rst

clean:
	rm -rf $(BUILD)
