# Gate-level simulation of the synthesized kpd_top in Poppy: one top-level case, and reset from X

GLS_BUILD    := $(BUILD)/gls
GLS_NETLIST  ?= $(SYNTH_BUILD)/kpd_top/netlist.v
GLS_CELLS    := $(sort $(wildcard $(ASAP7_PLATFORM)/verilog/stdcell/*RVT*.v)) \
                $(ASAP7_PLATFORM)/verilog/stdcell/empty.v
GLS_MACROS   := $(sort $(wildcard $(ROOT)/dv/macros/*.v))
GLS_CASES    ?= main_path
GLS_SEED     ?= 1
GLS_JOBS     ?= 2
GLS_TIME     := /usr/bin/time -f "%e s, %M kB"

# port-level harness, shared by the RTL and netlist builds
GLS_CPP      := $(ROOT)/dv/gls/tb_gls_main.cpp $(TB_DIR)/tb_case.cpp $(TB_DIR)/tb_ref.cpp $(TB_MODEL_SRC)
GLS_VFLAGS   := --cc --exe --build -j $(GLS_JOBS) --top-module kpd_top --prefix Vgls -Wno-fatal \
                --x-initial unique --x-assign unique \
                -CFLAGS "$(TB_CFLAGS)" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
GLS_RUNFLAGS := --seed $(GLS_SEED) +verilator+rand+reset+2 +verilator+seed+$(GLS_SEED)
GLS_CASE_FILES = $(foreach c,$(GLS_CASES),$(TB_CASE_DIR)/$(c).case)

# reset test: cycles of reset, cycles watched after each release
GLS_RESET_HOLD   ?= 16
GLS_RESET_RUN    ?= 400
GLS_RESET_TB     := $(ROOT)/dv/gls/tb_gls_reset.sv
GLS_RESET_FLAGS  := --timescale 1ns/1ps -nospecify +define+GLS_RESET_HOLD=$(GLS_RESET_HOLD) \
                    +define+GLS_RESET_RUN=$(GLS_RESET_RUN) $(addprefix +incdir+$(ROOT)/,$(RTL_INC))

.PHONY: gls gls-rtl gls-reset gls-reset-rtl

$(GLS_NETLIST):
	@echo "FAIL gls: no netlist at $(GLS_NETLIST); run make synth first"; exit 2

# The harness on the RTL, to show that it passes before the netlist is blamed.
$(GLS_BUILD)/rtl_obj/Vgls: $(TB_RTL_F) $(GLS_CPP) $(wildcard $(TB_DIR)/*.h)
	@mkdir -p $(GLS_BUILD)
	@$(VERILATOR) $(GLS_VFLAGS) $(addprefix -I$(ROOT)/,$(RTL_INC)) $(addprefix -y $(ROOT)/rtl/,$(TB_UNIT_DIRS)) \
	  -f $(TB_RTL_F) $(GLS_CPP) --Mdir $(GLS_BUILD)/rtl_obj -o Vgls > $(GLS_BUILD)/rtl_build.log 2>&1 \
	  || { tail -30 $(GLS_BUILD)/rtl_build.log; echo "FAIL gls_rtl_build: see $(GLS_BUILD)/rtl_build.log"; exit 1; }

gls-rtl: $(GLS_CASE_FILES) $(GLS_BUILD)/rtl_obj/Vgls
	$(GLS_BUILD)/rtl_obj/Vgls $(GLS_RUNFLAGS) $(GLS_CASE_FILES)

# The netlist build takes minutes and gigabytes, so its time and memory are kept.
$(GLS_BUILD)/net_obj/Vgls: $(GLS_NETLIST) $(GLS_CPP) $(wildcard $(TB_DIR)/*.h) $(GLS_MACROS)
	@mkdir -p $(GLS_BUILD)
	@echo "== simulator build of the netlist ($(GLS_NETLIST))"
	@$(GLS_TIME) -o $(GLS_BUILD)/net_build.time $(SIM_VERILATE) $(GLS_VFLAGS) \
	  $(GLS_NETLIST) $(GLS_CELLS) $(GLS_MACROS) $(GLS_CPP) --Mdir $(GLS_BUILD)/net_obj -o Vgls \
	  > $(GLS_BUILD)/net_build.log 2>&1 \
	  || { tail -30 $(GLS_BUILD)/net_build.log; echo "FAIL gls_build: see $(GLS_BUILD)/net_build.log"; exit 1; }
	@echo "   build: $$(tail -1 $(GLS_BUILD)/net_build.time)"

gls: $(GLS_CASE_FILES) $(GLS_BUILD)/net_obj/Vgls
	@$(GLS_TIME) -o $(GLS_BUILD)/net_run.time $(GLS_BUILD)/net_obj/Vgls $(GLS_RUNFLAGS) $(GLS_CASE_FILES); \
	  status=$$?; echo "   run: $$(tail -1 $(GLS_BUILD)/net_run.time)"; exit $$status

# Reset from X in four states: the netlist with the cell models and the macro models.
gls-reset: $(GLS_NETLIST) $(GLS_RESET_TB)
	@mkdir -p $(GLS_BUILD)/reset
	@echo "== reset from X of $(GLS_NETLIST)"
	@cd $(GLS_BUILD)/reset && $(GLS_TIME) -o run.time $(SIM) sim $(GLS_RESET_FLAGS) \
	  $(GLS_NETLIST) $(GLS_CELLS) $(GLS_MACROS) $(GLS_RESET_TB) --top tb_gls_reset --seed $(GLS_SEED) \
	  > sim.log 2>&1; status=$$?; \
	  grep -E "^(PASS|FAIL|gls_reset)|Error" sim.log | head -40; echo "   run: $$(tail -1 run.time)"; \
	  if [ $$status -ne 0 ] || ! grep -q "^PASS gls_reset" sim.log; then \
	    grep -q "^FAIL gls_reset" sim.log || echo "FAIL gls_reset: the simulator exited $$status (see $(GLS_BUILD)/reset/sim.log)"; \
	    exit 1; fi

# The same test on the RTL, where the simulator also starts from X.
gls-reset-rtl: $(TB_RTL_F) $(GLS_RESET_TB)
	@mkdir -p $(GLS_BUILD)/reset_rtl
	@cd $(GLS_BUILD)/reset_rtl && $(SIM) sim $(GLS_RESET_FLAGS) +define+KPD_MACROS \
	  $(addprefix -y $(ROOT)/rtl/,$(TB_UNIT_DIRS)) -f $(TB_RTL_F) $(GLS_MACROS) $(GLS_RESET_TB) \
	  --top tb_gls_reset --seed $(GLS_SEED) > sim.log 2>&1; status=$$?; \
	  grep -E "^(PASS|FAIL|gls_reset)|Error" sim.log | head -40; \
	  if [ $$status -ne 0 ] || ! grep -q "^PASS gls_reset" sim.log; then exit 1; fi

# the same for the channel estimator
include tools/gls_ceq.mk
