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

# kpd_ceq and its units: own file list, includes and unit instances
SYNTH_CEQ_UNITS := kpd_ceq_cfg=u_cfg kpd_ceq_in=u_in kpd_ceq_dmrs=u_dmrs kpd_ceq_est=u_est \
                   kpd_ceq_noise=u_noise kpd_ceq_eq=u_eq kpd_ceq_pack=u_pack

# The 16-word ring of 512-bit groups in kpd_ceq_in_out (8,192 bits) is
# built from registers on purpose, since it is read and written in the same
# cycle and is far too shallow for a macro. The default limit is 4,096 bits.
SYNTH_CEQ_MEMORY_BITS := 8192

# units named in the report, those of the block or blocks being built
SYNTH_REPORT_UNITS = $(if $(filter-out kpd_ceq_%,$(SYNTH_TOPS)),$(SYNTH_UNITS)) \
                     $(if $(filter kpd_ceq_%,$(SYNTH_TOPS)),$(SYNTH_CEQ_UNITS))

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

.PHONY: synth synth-ceq

synth-ceq:
	@$(MAKE) --no-print-directory synth SYNTH_TOPS=kpd_ceq_top

synth:
	@test -d "$(ASAP7_PLATFORM)" || { echo "synth: no ASAP7 platform at '$(ASAP7_PLATFORM)' (FLOW_HOME unset?)"; exit 2; }
	@mkdir -p $(SYNTH_BUILD)
	@for top in $(SYNTH_TOPS); do \
	  dir=$(SYNTH_BUILD)/$$top; \
	  rm -rf $$dir; mkdir -p $$dir; \
	  case $$top in \
	    kpd_ceq_*) filelist=$(CEQ_RTL_F); includes="$(CEQ_RTL_INC)"; \
	      memory="memory_bits=$(SYNTH_CEQ_MEMORY_BITS)";; \
	    *) filelist=$(RTL_F); includes="$(RTL_INC)"; memory=;; \
	  esac; \
	  case $$top in \
	    kpd_top) units="$(SYNTH_UNITS)";; \
	    kpd_ceq_top) units="$(SYNTH_CEQ_UNITS)";; \
	    *) units="$$top=";; \
	  esac; \
	  case $$top in kpd_crc) resets="$(SYNTH_RESETS_kpd_crc)";; *) resets="$(SYNTH_RESETS)";; esac; \
	  echo "== synthesis of $$top"; \
	  start=$$(date +%s); \
	  $(SYNTH) tools/synth.tcl top=$$top out=$$dir filelist=$$filelist sdc=$(SYNTH_SDC) \
	    "libs=$(SYNTH_STD_LIBS)" "macro_libs=$(KPD_MACRO_LIBS)" "lefs=$(SYNTH_LEFS)" \
	    "dont_use=$(SYNTH_DONT_USE)" "includes=$$includes" "defines=$(SYNTH_DEFINES)" \
	    "resets=$$resets" threads=$(SYNTH_THREADS) "units=$$units" $$memory \
	    > $$dir/reports.txt 2> $$dir/synth.log; \
	  echo $$? > $$dir/rc; \
	  echo $$(( $$(date +%s) - start )) > $$dir/seconds; \
	done
	@$(PYTHON) tools/synth_report.py --build $(SYNTH_BUILD) --sdc $(SYNTH_SDC) \
	  --units "$(strip $(SYNTH_REPORT_UNITS))" --report $(SYNTH_BUILD)/report.txt $(SYNTH_TOPS)
