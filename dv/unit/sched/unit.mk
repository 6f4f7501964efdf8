# Scheduler unit tests, built into build/sched
SCHED_BUILD := $(ROOT)/build/sched
SCHED_SEEDS ?= 1 2 3
SCHED_SRCS := $(ROOT)/rtl/common/kpd_ram_sp.v $(wildcard $(ROOT)/rtl/sched/*.v) \
	$(ROOT)/dv/sva/kpd_sched_checker.sv $(ROOT)/dv/unit/sched/tb_sched.sv

$(SCHED_BUILD)/obj/tb_sched: $(SCHED_SRCS)
	mkdir -p $(SCHED_BUILD)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
		-I$(ROOT)/rtl/common -I$(ROOT)/rtl/tables --top-module tb_sched \
		-Mdir $(SCHED_BUILD)/obj -o tb_sched $(SCHED_SRCS)

.PHONY: test-sched
test-sched: $(SCHED_BUILD)/obj/tb_sched
	set -e; for seed in $(SCHED_SEEDS); do \
		echo "seed $$seed"; $(SCHED_BUILD)/obj/tb_sched +seed=$$seed; done
