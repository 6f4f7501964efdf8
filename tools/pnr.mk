# Layout sign-off: gatesyn for each unit, then laypnr under the stock
# OpenROAD-flow-scripts, from the settings in syn/pnr/

include syn/pnr/units.mk

PNR_BUILD      := $(BUILD)/pnr
PNR_CORES      ?= 4
PNR_REPORT     ?= $(PNR_BUILD)/report.txt
PNR_CONFIG     := $(ROOT)/syn/pnr/config.mk
PNR_SDC        := $(ROOT)/syn/pnr/kpd_pnr.sdc
PNR_FLOW       := $(FLOW_HOME)/Makefile
PNR_ROUTER_EXE := $(shell command -v $(ROUTER))

PNR_RTL        := $(shell sed -e 's://.*::' -e 's:#.*::' $(RTL_F)) $(wildcard $(addsuffix /*.vh,$(RTL_INC)))
PNR_CEQ_RTL    := $(shell sed -e 's://.*::' -e 's:#.*::' $(CEQ_RTL_F)) $(wildcard $(addsuffix /*.vh,$(CEQ_RTL_INC)))
PNR_SETTINGS   := $(PNR_CONFIG) $(PNR_SDC) $(ROOT)/syn/pnr/post_cts.tcl $(ROOT)/syn/pnr/final_report.tcl

pnr_resets  = $(or $(PNR_RESETS_$(1)),$(PNR_RESETS))
pnr_results = $(PNR_BUILD)/$(1)/flow/results/asap7/$(1)/base

# kpd_ceq units take the channel estimator's file list, includes and memory limit
pnr_is_ceq  = $(filter kpd_ceq_%,$(1))
pnr_rtl_f   = $(if $(call pnr_is_ceq,$(1)),$(CEQ_RTL_F),$(RTL_F))
pnr_rtl_inc = $(if $(call pnr_is_ceq,$(1)),$(CEQ_RTL_INC),$(RTL_INC))
pnr_memory  = $(if $(call pnr_is_ceq,$(1)),--mem-max-bits $(SYNTH_CEQ_MEMORY_BITS))

# one unit's synthesis; --stages and --same-polarity serve the equivalence check
pnr_synth_cmd = $(SYNTH) --top $(1) \
  $(addprefix --lib ,$(SYNTH_STD_LIBS) $(KPD_MACRO_LIBS)) \
  $(addprefix --lef ,$(SYNTH_LEFS)) \
  $(foreach pattern,$(SYNTH_DONT_USE),--dont-use '$(pattern)') \
  --sdc $(PNR_SDC) \
  $(addprefix --reset ,$(call pnr_resets,$(1))) \
  --same-polarity --threads $(PNR_CORES) $(call pnr_memory,$(1)) \
  $(addprefix -I ,$(addprefix $(ROOT)/,$(call pnr_rtl_inc,$(1)))) \
  $(addprefix -D ,$(PNR_DEFINES) $(PNR_DEFINES_$(1))) \
  $(addprefix -G ,$(PNR_PARAMS_$(1))) \
  --stages $(PNR_BUILD)/$(1)/stages \
  -o $(PNR_BUILD)/$(1)/synth.tmp.v \
  -f $(ROOT)/$(call pnr_rtl_f,$(1))

# the stock flow on gatesyn's netlist, with the unit's own settings from
# units.mk; -o keeps it from synthesizing again
pnr_flow_cmd = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) --no-print-directory -f $(PNR_FLOW) \
  DESIGN_CONFIG=$(PNR_CONFIG) DESIGN_NAME=$(1) WORK_HOME=$(PNR_BUILD)/$(1)/flow \
  OPENROAD_EXE=$(PNR_ROUTER_EXE) SYNTH_NETLIST_FILES=$(PNR_BUILD)/$(1)/synth.v NUM_CORES=$(PNR_CORES) \
  $(PNR_FLOW_$(1)) \
  -o $(call pnr_results,$(1))/1_2_yosys.v -o $(call pnr_results,$(1))/1_2_yosys.sdc

.PHONY: pnr pnr-report pnr-ceq pnr-ceq-report

# the synthesized netlists stay for the equivalence check
.PRECIOUS: $(PNR_BUILD)/%/synth.v $(PNR_BUILD)/kpd_ceq_%/synth.v

pnr:
	@test -f "$(PNR_FLOW)" || { echo "pnr: no flow at '$(PNR_FLOW)' (FLOW_HOME unset?)"; exit 2; }
	@test -n "$(PNR_ROUTER_EXE)" || { echo "pnr: '$(ROUTER)' not found"; exit 2; }
	@mkdir -p $(PNR_BUILD)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k $(foreach unit,$(PNR_UNITS),$(PNR_BUILD)/$(unit)/final.v); \
	echo "== make pnr: $$(( $$(date +%s) - start )) s for $(PNR_UNITS)"
	@$(MAKE) --no-print-directory pnr-report

pnr-report:
	@$(PYTHON) syn/pnr/pnr_report.py --build $(PNR_BUILD) --report $(PNR_REPORT) $(PNR_UNITS)

# the channel estimator's units, with a report of their own
pnr-ceq:
	@$(MAKE) --no-print-directory pnr PNR_UNITS="$(PNR_CEQ_UNITS)" PNR_REPORT=$(PNR_BUILD)/report-ceq.txt

pnr-ceq-report:
	@$(MAKE) --no-print-directory pnr-report PNR_UNITS="$(PNR_CEQ_UNITS)" PNR_REPORT=$(PNR_BUILD)/report-ceq.txt

# one unit's synthesis recipe, shared by the engine's and the channel estimator's units
define pnr_synth_recipe
@rm -rf $(@D); mkdir -p $(@D)
@echo "== synthesis of $(1)"
@echo "cd $(ROOT) && TMPDIR=/tmp $(call pnr_synth_cmd,$(1))" > $(@D)/synth.cmd
@echo "$(PNR_DEFINES_$(1))" > $(@D)/defines
@start=$$(date +%s); \
cd $(ROOT) && TMPDIR=/tmp $(call pnr_synth_cmd,$(1)) > $(@D)/synth.log 2>&1; \
rc=$$?; echo $$(( $$(date +%s) - start )) > $(@D)/synth.seconds; \
if [ $$rc -ne 0 ]; then echo "pnr: synthesis of $(1) failed, see $(@D)/synth.log"; exit 1; fi
@mv $(@D)/synth.tmp.v $@
endef

$(PNR_BUILD)/%/synth.v: $(PNR_RTL) $(ROOT)/syn/pnr/units.mk $(PNR_SDC)
	$(call pnr_synth_recipe,$*)

# The shorter stem wins, so kpd_ceq units take this rule and its own sources.
$(PNR_BUILD)/kpd_ceq_%/synth.v: $(PNR_CEQ_RTL) $(ROOT)/syn/pnr/units.mk $(PNR_SDC)
	$(call pnr_synth_recipe,kpd_ceq_$*)

$(PNR_BUILD)/%/final.v: $(PNR_BUILD)/%/synth.v $(PNR_SETTINGS)
	@rm -rf $(@D)/flow $@; mkdir -p $(call pnr_results,$*)
	@cp $< $(call pnr_results,$*)/1_2_yosys.v
	@cp $(PNR_SDC) $(call pnr_results,$*)/1_2_yosys.sdc
	@echo "== layout of $*"
	@start=$$(date +%s); \
	cd $(@D) && $(call pnr_flow_cmd,$*) finish > $(@D)/flow.log 2>&1; \
	rc=$$?; echo $$(( $$(date +%s) - start )) > $(@D)/flow.seconds; \
	if [ $$rc -ne 0 ]; then echo "pnr: layout of $* failed, see $(@D)/flow.log"; exit 1; fi
	@cp $(call pnr_results,$*)/6_final.v $@
