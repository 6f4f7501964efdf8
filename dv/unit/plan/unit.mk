# Planner: directed and random cases against the planning model
PLAN_BUILD := $(BUILD)/plan
PLAN_RTL   := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/dv/unit/plan/files.f))

.PHONY: test-plan

test-plan:
	@mkdir -p $(PLAN_BUILD)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
	  -I$(ROOT)/rtl/common -I$(ROOT)/rtl/tables --top-module tb_plan -Mdir $(PLAN_BUILD)/obj \
	  $(PLAN_RTL) $(ROOT)/dv/unit/plan/tb_plan.sv > $(PLAN_BUILD)/build.log 2>&1 \
	  || (cat $(PLAN_BUILD)/build.log; exit 1)
	$(PYTHON) $(ROOT)/dv/unit/plan/run_plan.py $(PLAN_BUILD)
