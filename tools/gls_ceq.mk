# Gate-level simulation of the synthesized kpd_ceq_top in Poppy: a top-level case in two and four states, and reset from X

GLS_CEQ_BUILD    ?= $(BUILD)/gls_ceq
GLS_CEQ_NETLIST  ?= $(SYNTH_BUILD)/kpd_ceq_top/netlist.v
GLS_CEQ_CASES    ?= backpressure_random
GLS_CEQ_SEED     ?= 1
GLS_CEQ_JOBS     ?= 2
GLS_CEQ_TIMEOUT  ?= 7200
GLS_CEQ_STIMS     = $(foreach c,$(GLS_CEQ_CASES),$(GLS_CEQ_BUILD)/cases/$(c).stim)

# The top-level testbench as it is, without the bound checkers, which reach
# into the hierarchy that synthesis flattens. The RTL build takes the macro
# models as well, so that both builds hold the same RAM.
GLS_CEQ_VFLAGS   := --binary --timing -Wno-fatal -Wno-lint -Wno-style -j $(GLS_CEQ_JOBS) \
                    --top-module tb_ceq_top --x-initial unique --x-assign unique \
                    $(addprefix -I$(ROOT)/,$(CEQ_RTL_INC)) \
                    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
GLS_CEQ_RUNFLAGS := +verilator+rand+reset+2 +verilator+seed+$(GLS_CEQ_SEED)
GLS_CEQ_RUN       = $(CEQ_PY) $(CEQ_SCRIPTS)/run_ceq_cases.py --jobs $(GLS_CEQ_JOBS) --timeout $(GLS_CEQ_TIMEOUT)

# reset test: cycles of reset, cycles watched after the release
GLS_CEQ_RESET_HOLD  ?= 16
GLS_CEQ_RESET_RUN   ?= 400
GLS_CEQ_RESET_TB    := $(ROOT)/dv/ceq/gls/tb_ceq_gls_reset.sv
GLS_CEQ_RESET_FLAGS := --timescale 1ns/1ps -nospecify +define+GLS_RESET_HOLD=$(GLS_CEQ_RESET_HOLD) \
                       +define+GLS_RESET_RUN=$(GLS_CEQ_RESET_RUN) $(addprefix +incdir+$(ROOT)/,$(CEQ_RTL_INC))

# the same testbench in the simulator's own four-state run of the netlist
GLS_CEQ_SIM_CMD   = $(SIM) sim --timescale 1ns/1ps -nospecify $(addprefix +incdir+$(ROOT)/,$(CEQ_RTL_INC)) \
                    $(GLS_CEQ_NETLIST) $(GLS_CELLS) $(GLS_MACROS) $(CEQ_TB_SV) --top tb_ceq_top --seed $(GLS_CEQ_SEED)

.PHONY: gls-ceq gls-ceq-rtl gls-ceq-sim gls-ceq-reset gls-ceq-reset-rtl

$(GLS_CEQ_NETLIST):
	@echo "FAIL gls_ceq: no netlist at $(GLS_CEQ_NETLIST); run make synth-ceq first"; exit 2

$(GLS_CEQ_BUILD)/cases/%.stim: $(ROOT)/dv/tests/cases/ceq/%.json $(CEQ_GEN_SRC)
	@mkdir -p $(GLS_CEQ_BUILD)/cases
	@$(CEQ_PY) $(CEQ_SCRIPTS)/gen_ceq_case.py -o $(GLS_CEQ_BUILD)/cases $<

# The harness on the RTL, to show that it passes before the netlist is blamed.
$(GLS_CEQ_BUILD)/rtl_obj/Vtb_ceq_gls: $(CEQ_TB_RTL_F) $(CEQ_RTL_SRC) $(CEQ_TB_SV) $(GLS_MACROS)
	@mkdir -p $(GLS_CEQ_BUILD)
	@echo "== simulator build of the RTL"
	@$(GLS_TIME) -o $(GLS_CEQ_BUILD)/rtl_build.time $(SIM_VERILATE) $(GLS_CEQ_VFLAGS) +define+KPD_MACROS \
	  -y $(ROOT)/rtl/ceq -y $(ROOT)/rtl/common -f $(CEQ_TB_RTL_F) $(GLS_MACROS) $(CEQ_TB_SV) \
	  --Mdir $(GLS_CEQ_BUILD)/rtl_obj -o Vtb_ceq_gls > $(GLS_CEQ_BUILD)/rtl_build.log 2>&1 \
	  || { tail -30 $(GLS_CEQ_BUILD)/rtl_build.log; echo "FAIL gls_ceq_rtl_build: see $(GLS_CEQ_BUILD)/rtl_build.log"; exit 1; }
	@echo "   build: $$(tail -1 $(GLS_CEQ_BUILD)/rtl_build.time)"

# The netlist build takes gigabytes, so its time and memory are kept.
$(GLS_CEQ_BUILD)/net_obj/Vtb_ceq_gls: $(GLS_CEQ_NETLIST) $(CEQ_TB_SV) $(GLS_MACROS)
	@mkdir -p $(GLS_CEQ_BUILD)
	@echo "== simulator build of the netlist ($(GLS_CEQ_NETLIST))"
	@$(GLS_TIME) -o $(GLS_CEQ_BUILD)/net_build.time $(SIM_VERILATE) $(GLS_CEQ_VFLAGS) \
	  $(GLS_CEQ_NETLIST) $(GLS_CELLS) $(GLS_MACROS) $(CEQ_TB_SV) \
	  --Mdir $(GLS_CEQ_BUILD)/net_obj -o Vtb_ceq_gls > $(GLS_CEQ_BUILD)/net_build.log 2>&1 \
	  || { tail -30 $(GLS_CEQ_BUILD)/net_build.log; echo "FAIL gls_ceq_build: see $(GLS_CEQ_BUILD)/net_build.log"; exit 1; }
	@echo "   build: $$(tail -1 $(GLS_CEQ_BUILD)/net_build.time)"

# The cases on one build: $(1) rtl, net or sim, $(2) the label, $(3) the
# command. Each trace's END line gives the cycles of its case.
define gls_ceq_cases
	@echo "== $(GLS_CEQ_CASES) on the $(if $(filter rtl,$(1)),RTL,netlist), seed $(GLS_CEQ_SEED)"
	@rm -rf $(GLS_CEQ_BUILD)/$(1)_runs
	@$(GLS_TIME) -o $(GLS_CEQ_BUILD)/$(1)_run.time env $(GLS_CEQ_RUN) --label $(2) --out $(GLS_CEQ_BUILD)/$(1)_runs \
	  --cmd "$(3)" $(GLS_CEQ_STIMS); \
	  status=$$?; \
	  for c in $(GLS_CEQ_CASES); do \
	    echo "   $$c: $$(awk '$$1 == "END" {print $$2}' $(GLS_CEQ_BUILD)/$(1)_runs/$$c.trace 2>/dev/null) cycles"; \
	  done; \
	  echo "   run: $$(tail -1 $(GLS_CEQ_BUILD)/$(1)_run.time)"; \
	  if [ $$status -eq 0 ]; then echo "PASS $(2)"; else echo "FAIL $(2)"; exit 1; fi
endef

gls-ceq-rtl: $(GLS_CEQ_STIMS) $(GLS_CEQ_BUILD)/rtl_obj/Vtb_ceq_gls
	$(call gls_ceq_cases,rtl,gls-ceq-rtl,$(GLS_CEQ_BUILD)/rtl_obj/Vtb_ceq_gls $(GLS_CEQ_RUNFLAGS))

gls-ceq: $(GLS_CEQ_STIMS) $(GLS_CEQ_BUILD)/net_obj/Vtb_ceq_gls
	$(call gls_ceq_cases,net,gls-ceq,$(GLS_CEQ_BUILD)/net_obj/Vtb_ceq_gls $(GLS_CEQ_RUNFLAGS))

# Four states from X, so an unknown value on a port that the testbench
# samples fails the case.
gls-ceq-sim: $(GLS_CEQ_STIMS) $(GLS_CEQ_NETLIST)
	$(call gls_ceq_cases,sim,gls-ceq-sim,$(GLS_CEQ_SIM_CMD))

# Reset from X in four states: the netlist with the cell models and the macro model.
gls-ceq-reset: $(GLS_CEQ_NETLIST) $(GLS_CEQ_RESET_TB)
	@mkdir -p $(GLS_CEQ_BUILD)/reset
	@echo "== reset from X of $(GLS_CEQ_NETLIST)"
	@cd $(GLS_CEQ_BUILD)/reset && $(GLS_TIME) -o run.time $(SIM) sim $(GLS_CEQ_RESET_FLAGS) \
	  $(GLS_CEQ_NETLIST) $(GLS_CELLS) $(GLS_MACROS) $(GLS_CEQ_RESET_TB) --top tb_ceq_gls_reset \
	  --seed $(GLS_CEQ_SEED) > sim.log 2>&1; status=$$?; \
	  grep -E "^(PASS|FAIL|gls_ceq_reset)|Error" sim.log | head -40; echo "   run: $$(tail -1 run.time)"; \
	  if [ $$status -ne 0 ] || ! grep -q "^PASS gls_ceq_reset" sim.log; then \
	    grep -q "^FAIL gls_ceq_reset" sim.log || echo "FAIL gls_ceq_reset: the simulator exited $$status (see $(GLS_CEQ_BUILD)/reset/sim.log)"; \
	    exit 1; fi

# The same test on the RTL, where the simulator also starts from X.
gls-ceq-reset-rtl: $(CEQ_TB_RTL_F) $(GLS_CEQ_RESET_TB)
	@mkdir -p $(GLS_CEQ_BUILD)/reset_rtl
	@echo "== reset from X of the RTL"
	@cd $(GLS_CEQ_BUILD)/reset_rtl && $(GLS_TIME) -o run.time $(SIM) sim $(GLS_CEQ_RESET_FLAGS) +define+KPD_MACROS \
	  -y $(ROOT)/rtl/ceq -y $(ROOT)/rtl/common -f $(CEQ_TB_RTL_F) $(GLS_MACROS) $(GLS_CEQ_RESET_TB) \
	  --top tb_ceq_gls_reset --seed $(GLS_CEQ_SEED) > sim.log 2>&1; status=$$?; \
	  grep -E "^(PASS|FAIL|gls_ceq_reset)|Error" sim.log | head -40; echo "   run: $$(tail -1 run.time)"; \
	  if [ $$status -ne 0 ] || ! grep -q "^PASS gls_ceq_reset" sim.log; then \
	    grep -q "^FAIL gls_ceq_reset" sim.log || echo "FAIL gls_ceq_reset: the simulator exited $$status (see $(GLS_CEQ_BUILD)/reset_rtl/sim.log)"; \
	    exit 1; fi
