# Synthesis with gatesyn and its timing at the slow corner

include syn/macros.mk

SYNTH_TOPS     ?= kpd_top
SYNTH_THREADS  ?= 8
SYNTH_BUILD    := $(BUILD)/synth
SYNTH_SDC      := syn/kpd.sdc
SYNTH_DEFINES  := KPD_MACROS

# unit module and its instance in kpd_top
SYNTH_UNITS    := kpd_cfg=u_cfg kpd_plan=u_plan kpd_llrbuf=u_llrbuf kpd_sched=u_sched \
                  kpd_gather=u_gather kpd_rr=u_rr kpd_scl=u_scl kpd_crc=u_crc

# resets of each top, named to the tool as reset inputs
SYNTH_RESETS          = rst_n
SYNTH_RESETS_kpd_crc  = rst_n dp_rst_n

# ASAP7 RVT cells at the slow corner (SS), the macros after them
ASAP7_NLDM     := $(ASAP7_PLATFORM)/lib/NLDM
SYNTH_STD_LIBS := $(ASAP7_NLDM)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  $(ASAP7_NLDM)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  $(ASAP7_NLDM)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                  $(ASAP7_NLDM)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                  $(ASAP7_NLDM)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_LEFS     := $(ASAP7_PLATFORM)/lef/asap7_tech_1x_201209.lef \
                  $(ASAP7_PLATFORM)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
                  $(KPD_MACRO_LEFS)

# the platform's own list of cells kept out of synthesis
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

.PHONY: synth

synth:
	@test -d "$(ASAP7_PLATFORM)" || { echo "synth: no ASAP7 platform at '$(ASAP7_PLATFORM)' (FLOW_HOME unset?)"; exit 2; }
	@mkdir -p $(SYNTH_BUILD)
	@for top in $(SYNTH_TOPS); do \
	  dir=$(SYNTH_BUILD)/$$top; \
	  rm -rf $$dir; mkdir -p $$dir; \
	  if [ $$top = kpd_top ]; then units="$(SYNTH_UNITS)"; else units="$$top="; fi; \
	  case $$top in kpd_crc) resets="$(SYNTH_RESETS_kpd_crc)";; *) resets="$(SYNTH_RESETS)";; esac; \
	  echo "== synthesis of $$top"; \
	  start=$$(date +%s); \
	  $(SYNTH) tools/synth.tcl top=$$top out=$$dir filelist=$(RTL_F) sdc=$(SYNTH_SDC) \
	    "libs=$(SYNTH_STD_LIBS)" "macro_libs=$(KPD_MACRO_LIBS)" "lefs=$(SYNTH_LEFS)" \
	    "dont_use=$(SYNTH_DONT_USE)" "includes=$(RTL_INC)" "defines=$(SYNTH_DEFINES)" \
	    "resets=$$resets" threads=$(SYNTH_THREADS) "units=$$units" \
	    > $$dir/reports.txt 2> $$dir/synth.log; \
	  echo $$? > $$dir/rc; \
	  echo $$(( $$(date +%s) - start )) > $$dir/seconds; \
	done
	@$(PYTHON) tools/synth_report.py --build $(SYNTH_BUILD) --sdc $(SYNTH_SDC) \
	  --units "$(SYNTH_UNITS)" --report $(SYNTH_BUILD)/report.txt $(SYNTH_TOPS)
