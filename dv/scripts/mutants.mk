# Mutant runs of the RTL units against their own tests

MUTANT_TABLE   ?= $(ROOT)/doc/mutants.rst
MUTANT_BUILD   ?= $(BUILD)/mutants
MUTANT_UNITS   ?=
MUTANT_JOBS    ?= 0
MUTANT_TIMEOUT ?= 1800
MUTANT_RUN      = $(PYTHON) $(ROOT)/dv/scripts/mutants.py --table $(MUTANT_TABLE) --build $(MUTANT_BUILD) \
                  run --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT)

.PHONY: mutants mutants-ci mutants-proofs

mutants:
	$(MUTANT_RUN)

mutants-ci:
	$(MUTANT_RUN) --units "$(strip $(MUTANT_UNITS))"

# Equivalence proofs of surviving mutants. Every proof runs in its own folder
# on copies, with the mutant made there by sed and checked before the run.
MUTANT_PROOFS = $(MUTANT_BUILD)/proofs
MUTANT_PROOF_IDS = M08 M19 M28 M36 M38 M42 M56 M57 M65 M69
MUTANT_DIR = $(ROOT)/dv/mutants

.PHONY: $(addprefix mutants-proof-,$(MUTANT_PROOF_IDS) M09)

mutants-proofs: $(addprefix mutants-proof-,$(MUTANT_PROOF_IDS))
	@echo "mutant proofs passed: $(MUTANT_PROOF_IDS)"

# A proof only counts when every task ends as its .sby expects.
define sby_check
	cd $(1) && sby -f $(2).sby > sby.log 2>&1 || { tail -20 $(1)/sby.log; echo "FAIL mutant_proof_$(2)"; exit 1; }
	grep -q "DONE (PASS, rc=0)" $(1)/sby.log || { echo "FAIL mutant_proof_$(2): no passing task"; exit 1; }
	@echo "PASS mutant_proof_$(2)"
endef

mutants-proof-M08:
	rm -rf $(MUTANT_PROOFS)/M08
	mkdir -p $(MUTANT_PROOFS)/M08/common
	cp $(ROOT)/rtl/common/kpd_defs.vh $(MUTANT_PROOFS)/M08/common/
	cp $(ROOT)/rtl/plan/kpd_plan_coreset.v $(ROOT)/rtl/plan/kpd_plan_load.v $(MUTANT_DIR)/M08_miter.sv \
	  $(MUTANT_DIR)/M08.sby $(MUTANT_PROOFS)/M08/
	sed -e "247s/crnti_found_reg <= 1.b0;/crnti_found_reg <= 1'b1;/" \
	  -e 's/^module kpd_plan_load (/module kpd_plan_load_mutant (/' \
	  $(ROOT)/rtl/plan/kpd_plan_load.v > $(MUTANT_PROOFS)/M08/mutant.v
	sed -n 247p $(MUTANT_PROOFS)/M08/mutant.v | grep -q "crnti_found_reg <= 1'b1;"
	$(call sby_check,$(MUTANT_PROOFS)/M08,M08)

# M09 is waived, so its proof is not part of mutants-proofs. The pass-1
# miter did not finish under abc pdr, and its time limit makes this target fail.
mutants-proof-M09:
	rm -rf $(MUTANT_PROOFS)/M09
	mkdir -p $(MUTANT_PROOFS)/M09/common
	cp $(ROOT)/rtl/common/kpd_defs.vh $(MUTANT_PROOFS)/M09/common/
	cp $(ROOT)/dv/formal/kpd_ram_sp_stub.sv $(ROOT)/rtl/plan/kpd_plan_coreset.v $(ROOT)/rtl/plan/kpd_plan_load.v \
	  $(ROOT)/rtl/plan/kpd_plan_snapshot.v $(ROOT)/rtl/plan/kpd_plan_qcl.v $(ROOT)/rtl/plan/kpd_plan_window.v \
	  $(ROOT)/rtl/plan/kpd_plan_pass1.v $(MUTANT_DIR)/miter_reset.sv $(MUTANT_DIR)/M09.sby $(MUTANT_PROOFS)/M09/
	sed -e "272s/cs_qcl <= {(12 \* \`KPD_CELLS) {1.b0}};/cs_qcl <= {(12 * \`KPD_CELLS) {1'b1}};/" \
	  -e 's/^module kpd_plan_load (/module kpd_plan_load_mutant (/' \
	  $(ROOT)/rtl/plan/kpd_plan_load.v > $(MUTANT_PROOFS)/M09/mutant_load.v
	sed -n 272p $(MUTANT_PROOFS)/M09/mutant_load.v | grep -q "{1'b1}};"
	sed -e 's/^module kpd_plan_pass1 (/module kpd_plan_pass1_mutant (/' \
	  -e 's/^  kpd_plan_load u_load (/  kpd_plan_load_mutant u_load (/' \
	  $(ROOT)/rtl/plan/kpd_plan_pass1.v > $(MUTANT_PROOFS)/M09/mutant_pass1.v
	grep -q "kpd_plan_load_mutant u_load" $(MUTANT_PROOFS)/M09/mutant_pass1.v
	$(call sby_check,$(MUTANT_PROOFS)/M09,M09)

mutants-proof-M19:
	rm -rf $(MUTANT_PROOFS)/M19
	mkdir -p $(MUTANT_PROOFS)/M19/common
	cp $(ROOT)/rtl/common/kpd_defs.vh $(MUTANT_PROOFS)/M19/common/
	cp $(ROOT)/dv/formal/kpd_ram_sp_stub.sv $(ROOT)/rtl/sched/kpd_sched_age.v $(ROOT)/rtl/sched/kpd_sched.v \
	  $(MUTANT_DIR)/M19_miter.sv $(MUTANT_DIR)/M19.sby $(MUTANT_PROOFS)/M19/
	sed -e "403s/release_id_reg    <= {ID_W{1.b0}};/release_id_reg    <= {ID_W{1'b1}};/" \
	  -e 's/^module kpd_sched (/module kpd_sched_mutant (/' \
	  $(ROOT)/rtl/sched/kpd_sched.v > $(MUTANT_PROOFS)/M19/mutant.v
	sed -n 403p $(MUTANT_PROOFS)/M19/mutant.v | grep -q "{ID_W{1'b1}};"
	$(call sby_check,$(MUTANT_PROOFS)/M19,M19)

mutants-proof-M28:
	rm -rf $(MUTANT_PROOFS)/M28
	mkdir -p $(MUTANT_PROOFS)/M28/mutant $(MUTANT_PROOFS)/M28/rtl
	cp -r $(ROOT)/rtl/common $(ROOT)/rtl/scl $(MUTANT_PROOFS)/M28/rtl/
	cp $(MUTANT_DIR)/M28_wrap.v $(MUTANT_PROOFS)/M28/wrap.v
	cp $(MUTANT_DIR)/M28.eqy $(MUTANT_PROOFS)/M28/
	sed "143s/root_spc   = 1.b0;/root_spc   = 1'b1;/" $(ROOT)/rtl/scl/kpd_scl_node.v > $(MUTANT_PROOFS)/M28/mutant/kpd_scl_node.v
	sed -n 143p $(MUTANT_PROOFS)/M28/mutant/kpd_scl_node.v | grep -q "root_spc   = 1'b1;"
	cd $(MUTANT_PROOFS)/M28 && eqy -f -j 6 M28.eqy > eqy.log 2>&1 || { tail -20 $(MUTANT_PROOFS)/M28/eqy.log; echo "FAIL mutant_proof_M28"; exit 1; }
	! grep -q "Failed to prove\|Could not prove" $(MUTANT_PROOFS)/M28/eqy.log || { echo "FAIL mutant_proof_M28: unproved partitions"; exit 1; }
	grep -q "Successfully proved designs equivalent" $(MUTANT_PROOFS)/M28/eqy.log || { echo "FAIL mutant_proof_M28: no final verdict"; exit 1; }
	@echo "PASS mutant_proof_M28"

# The channel estimator's proofs. M36 and M38 share the miter of the input
# register, M56 and M57 the miter of the equalizer.
mutants-proof-M36:
	rm -rf $(MUTANT_PROOFS)/M36
	mkdir -p $(MUTANT_PROOFS)/M36/ceq
	cp $(ROOT)/rtl/ceq/kpd_ceq_defs.vh $(MUTANT_PROOFS)/M36/ceq/
	cp $(ROOT)/rtl/ceq/kpd_ceq_in_entry.v $(MUTANT_DIR)/ceq_entry_miter.sv $(MUTANT_DIR)/M36.sby $(MUTANT_PROOFS)/M36/
	sed -e "127s/last_group_reg   <= {GROUP_W{1.b0}};/last_group_reg   <= {GROUP_W{1'b1}};/" \
	  -e 's/^module kpd_ceq_in_entry (/module kpd_ceq_in_entry_mutant (/' \
	  $(ROOT)/rtl/ceq/kpd_ceq_in_entry.v > $(MUTANT_PROOFS)/M36/mutant.v
	sed -n 127p $(MUTANT_PROOFS)/M36/mutant.v | grep -q "last_group_reg   <= {GROUP_W{1'b1}};"
	$(call sby_check,$(MUTANT_PROOFS)/M36,M36)

mutants-proof-M38:
	rm -rf $(MUTANT_PROOFS)/M38
	mkdir -p $(MUTANT_PROOFS)/M38/ceq
	cp $(ROOT)/rtl/ceq/kpd_ceq_defs.vh $(MUTANT_PROOFS)/M38/ceq/
	cp $(ROOT)/rtl/ceq/kpd_ceq_in_entry.v $(MUTANT_DIR)/ceq_entry_miter.sv $(MUTANT_DIR)/M38.sby $(MUTANT_PROOFS)/M38/
	sed -e "231s/prev_slot_reg\[cell_index\] <= {SLOT_W{1.b0}};/prev_slot_reg[cell_index] <= {SLOT_W{1'b1}};/" \
	  -e 's/^module kpd_ceq_in_entry (/module kpd_ceq_in_entry_mutant (/' \
	  $(ROOT)/rtl/ceq/kpd_ceq_in_entry.v > $(MUTANT_PROOFS)/M38/mutant.v
	sed -n 231p $(MUTANT_PROOFS)/M38/mutant.v | grep -q "prev_slot_reg\[cell_index\] <= {SLOT_W{1'b1}};"
	$(call sby_check,$(MUTANT_PROOFS)/M38,M38)

mutants-proof-M42:
	rm -rf $(MUTANT_PROOFS)/M42
	mkdir -p $(MUTANT_PROOFS)/M42/ceq
	cp $(ROOT)/rtl/ceq/kpd_ceq_defs.vh $(MUTANT_PROOFS)/M42/ceq/
	cp $(ROOT)/rtl/ceq/kpd_ceq_in_out.v $(MUTANT_DIR)/M42_miter.sv $(MUTANT_DIR)/M42.sby $(MUTANT_PROOFS)/M42/
	sed -e "149s/zero_valid_reg <= 1.b0;/zero_valid_reg <= 1'b1;/" \
	  -e 's/^module kpd_ceq_in_out #(/module kpd_ceq_in_out_mutant #(/' \
	  $(ROOT)/rtl/ceq/kpd_ceq_in_out.v > $(MUTANT_PROOFS)/M42/mutant.v
	sed -n 149p $(MUTANT_PROOFS)/M42/mutant.v | grep -q "zero_valid_reg <= 1'b1;"
	$(call sby_check,$(MUTANT_PROOFS)/M42,M42)

mutants-proof-M56:
	rm -rf $(MUTANT_PROOFS)/M56
	mkdir -p $(MUTANT_PROOFS)/M56/ceq
	cp $(ROOT)/rtl/ceq/kpd_ceq_defs.vh $(MUTANT_PROOFS)/M56/ceq/
	cp $(ROOT)/rtl/ceq/kpd_ceq_eq.v $(MUTANT_DIR)/ceq_eq_miter.sv $(MUTANT_DIR)/M56.sby $(MUTANT_PROOFS)/M56/
	sed -e "439s/end else if (t_wide < T_LOW) begin/end else if (t_wide <= T_LOW) begin/" \
	  -e 's/^module kpd_ceq_eq (/module kpd_ceq_eq_mutant (/' \
	  $(ROOT)/rtl/ceq/kpd_ceq_eq.v > $(MUTANT_PROOFS)/M56/mutant.v
	sed -n 439p $(MUTANT_PROOFS)/M56/mutant.v | grep -q "end else if (t_wide <= T_LOW) begin"
	$(call sby_check,$(MUTANT_PROOFS)/M56,M56)

mutants-proof-M57:
	rm -rf $(MUTANT_PROOFS)/M57
	mkdir -p $(MUTANT_PROOFS)/M57/ceq
	cp $(ROOT)/rtl/ceq/kpd_ceq_defs.vh $(MUTANT_PROOFS)/M57/ceq/
	cp $(ROOT)/rtl/ceq/kpd_ceq_eq.v $(MUTANT_DIR)/ceq_eq_miter.sv $(MUTANT_DIR)/M57.sby $(MUTANT_PROOFS)/M57/
	sed -e "457s/if (llr_full > LLR_HIGH) llr_reg/if (llr_full >= LLR_HIGH) llr_reg/" \
	  -e 's/^module kpd_ceq_eq (/module kpd_ceq_eq_mutant (/' \
	  $(ROOT)/rtl/ceq/kpd_ceq_eq.v > $(MUTANT_PROOFS)/M57/mutant.v
	sed -n 457p $(MUTANT_PROOFS)/M57/mutant.v | grep -q "if (llr_full >= LLR_HIGH) llr_reg\[part\] <= LLR_HIGH\[LLR_W-1:0\];"
	$(call sby_check,$(MUTANT_PROOFS)/M57,M57)

# The LDPC decoder's proofs. M65 and M69 share the miter of the job unit,
# which takes the derive stage, the divider and the lifting table along.
LDPC_JOB_PROOF_RTL = $(addprefix $(ROOT)/rtl/ldpc/,kpd_ldpc_job_div.v kpd_ldpc_job_lift.v \
                     kpd_ldpc_job_derive.v kpd_ldpc_job.v)

define ldpc_job_proof
	rm -rf $(MUTANT_PROOFS)/$(1)
	mkdir -p $(MUTANT_PROOFS)/$(1)/ldpc/tables
	cp $(ROOT)/rtl/ldpc/kpd_ldpc_defs.vh $(MUTANT_PROOFS)/$(1)/ldpc/
	cp $(ROOT)/rtl/ldpc/tables/kpd_ldpc_lift_table.vh $(MUTANT_PROOFS)/$(1)/ldpc/tables/
	cp $(LDPC_JOB_PROOF_RTL) $(MUTANT_DIR)/ldpc_job_miter.sv $(MUTANT_DIR)/$(1).sby $(MUTANT_PROOFS)/$(1)/
endef

mutants-proof-M65:
	$(call ldpc_job_proof,M65)
	sed -e "224s/job_words_reg <= {JOB_WORDS_W{1.b0}};/job_words_reg <= {JOB_WORDS_W{1'b1}};/" \
	  -e 's/^module kpd_ldpc_job (/module kpd_ldpc_job_mutant (/' \
	  $(ROOT)/rtl/ldpc/kpd_ldpc_job.v > $(MUTANT_PROOFS)/M65/mutant.v
	sed -n 224p $(MUTANT_PROOFS)/M65/mutant.v | grep -q "job_words_reg <= {JOB_WORDS_W{1'b1}};"
	$(call sby_check,$(MUTANT_PROOFS)/M65,M65)

mutants-proof-M69:
	$(call ldpc_job_proof,M69)
	sed -e "342s/job_seq_reg <= {SEQ_W{1.b0}};/job_seq_reg <= {SEQ_W{1'b1}};/" \
	  -e 's/^module kpd_ldpc_job (/module kpd_ldpc_job_mutant (/' \
	  $(ROOT)/rtl/ldpc/kpd_ldpc_job.v > $(MUTANT_PROOFS)/M69/mutant.v
	sed -n 342p $(MUTANT_PROOFS)/M69/mutant.v | grep -q "job_seq_reg <= {SEQ_W{1'b1}};"
	$(call sby_check,$(MUTANT_PROOFS)/M69,M69)
