# Equivalence of each routed unit netlist with its RTL, by eqcheck

PNR_BUILD     ?= $(BUILD)/pnr
EQUIV_BUILD   := $(BUILD)/equiv
EQUIV_UNITS   ?= kpd_cfg kpd_plan kpd_llrbuf kpd_sched kpd_gather kpd_rr kpd_scl kpd_crc
EQUIV_CEQ_UNITS ?= kpd_ceq_cfg kpd_ceq_in kpd_ceq_dmrs kpd_ceq_est kpd_ceq_noise kpd_ceq_eq kpd_ceq_pack
EQUIV_NETLIST ?= final.v
EQUIV_WALL    ?= 3600
EQUIV_MEMORY  ?= 10
EQUIV_THREADS ?= 2
EQUIV_LIBS    := $(SYNTH_STD_LIBS) $(KPD_MACRO_LIBS)
# The RTL of the reference; another checkout may stand in while the layout's
# RTL has not been merged.
EQUIV_RTL     ?= $(ROOT)

# kpd_ceq units take the channel estimator's file list and includes
equiv_rtl_f   = $(if $(filter kpd_ceq_%,$(1)),$(CEQ_RTL_F),$(RTL_F))
equiv_rtl_inc = $(if $(filter kpd_ceq_%,$(1)),$(CEQ_RTL_INC),$(RTL_INC))
equiv_sources = $(addprefix $(EQUIV_RTL)/,$(shell cat $(call equiv_rtl_f,$(1))))

# One unit: the reference from our RTL with the defines that its layout was built
# with, the netlist and the synthesis stages one folder below the job, and one
# PASS or FAIL line. Only exit 0 of the checker passes.
define equiv_unit
	unit=$(1); source=$(PNR_BUILD)/$$unit; dir=$(EQUIV_BUILD)/$$unit; \
	for need in $$source/$(EQUIV_NETLIST) $$source/synth.cmd $$source/stages; do \
	  if [ ! -e $$need ]; then echo "FAIL equiv_$$unit: $$need is missing"; exit 1; fi; \
	done; \
	rm -rf $$dir; mkdir -p $$dir/in; \
	defines=$$(awk '{ for (i = 1; i <= NF; i++) { \
	    if (($$i == "-D" || $$i == "-U" || $$i == "-G") && i < NF) { print $$i, $$(i + 1); i++ } \
	    else if ($$i ~ /^-[DUG]./) print $$i } }' $$source/synth.cmd | tr '\n' ' '); \
	echo "$$defines" > $$dir/defines.txt; \
	start=$$(date +%s); \
	$(SYNTH) ref --top $$unit $(addprefix --lib ,$(KPD_MACRO_LIBS)) $$defines \
	  $(addprefix -I $(EQUIV_RTL)/,$(call equiv_rtl_inc,$(1))) --findings $$dir/in/findings.txt -o $$dir/in/ref.v \
	  $(call equiv_sources,$(1)) > $$dir/ref.log 2>&1 \
	  || { echo "FAIL equiv_$$unit: the reference was not written (see $$dir/ref.log)"; exit 1; }; \
	if grep -q "again, otherwise than the command line" $$dir/ref.log; then \
	  echo "FAIL equiv_$$unit: the RTL overrides a define of the layout's build (see $$dir/ref.log)"; exit 1; fi; \
	$(PYTHON) tools/equiv_netlist.py $$source/$(EQUIV_NETLIST) $$dir/in/net.v > $$dir/netlist.log 2>&1 \
	  || { echo "FAIL equiv_$$unit: the netlist could not be prepared (see $$dir/netlist.log)"; exit 1; }; \
	cp -r $$source/stages $$dir/in/stages; \
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$$unit'"; \
	  echo "verilog_design2_top: '$$unit'"; \
	  echo "liberty_files: [$$(echo $(EQUIV_LIBS) | sed -e "s/\([^ ]*\)/'\1'/g" -e 's/ /, /g')]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "threads: $(EQUIV_THREADS)"; \
	  echo "budget_wall_s: $(EQUIV_WALL)"; \
	  echo "budget_rss_gb: $(EQUIV_MEMORY)"; \
	  echo "report_json: report.json"; \
	  echo "log_file: eqcheck.log"; } > $$dir/job.yaml; \
	cd $$dir && /usr/bin/time -f "%e s, %M kB" -o run.time $(EQUIV) --config job.yaml > run.log 2>&1; \
	status=$$?; cd $(ROOT); \
	verdict=$$(grep -o "Verdict: .*" $$dir/run.log | tail -1 | cut -c1-160); \
	cells=$$(grep -c "_ASAP7_75t_R " $$dir/in/net.v); \
	if [ $$status -eq 0 ]; then \
	  echo "PASS equiv_$$unit: $$cells cells, $$(tail -1 $$dir/run.time), defines: $${defines:-none}"; \
	else \
	  echo "FAIL equiv_$$unit: exit $$status after $$(tail -1 $$dir/run.time): $${verdict:-no verdict, see $$dir/run.log}"; \
	  exit 1; \
	fi
endef

.PHONY: equiv equiv-ceq $(addprefix equiv-,$(sort $(EQUIV_UNITS) $(EQUIV_CEQ_UNITS)))

$(addprefix equiv-,$(sort $(EQUIV_UNITS) $(EQUIV_CEQ_UNITS))): equiv-%:
	@$(call equiv_unit,$*)

# Every unit runs; the target fails if any of them did.
equiv:
	@mkdir -p $(EQUIV_BUILD)
	@echo "== equivalence of the routed units in $(PNR_BUILD)"
	@failed=0; for unit in $(EQUIV_UNITS); do \
	  $(MAKE) --no-print-directory equiv-$$unit || failed=$$((failed + 1)); \
	done; \
	echo "equivalence: $$failed of $(words $(EQUIV_UNITS)) units failed"; \
	[ $$failed -eq 0 ]

# the same for the channel estimator's units
equiv-ceq:
	@$(MAKE) --no-print-directory equiv EQUIV_UNITS="$(EQUIV_CEQ_UNITS)"
