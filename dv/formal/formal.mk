# FORMAL PROOFS
# Each .sby file has a prove task, closed by k-induction or by PDR, and a cover task that shows the
# harness reaches the states its properties are about. A failed, undecided or timed-out task fails.
# A bounded proof has a bmc task in place of the prove task, which passes only when no assertion
# fails up to the depth that its .sby file states, and a reach task in place of the cover task,
# a bounded check of the negated cover that must fail, which the solver expects, so its run ends
# with exit code 0 and a FAIL status.
FORMAL_DIR     := $(ROOT)/dv/formal
FORMAL_BUILD   := $(BUILD)/formal
FORMAL_PROOFS  := fifo_flops fifo_ram corr_arb ctl_cmdq ctl_eval nco_rsp nco_seq rep_axi trk_queue \
                  trk_cordic ifm_in
FORMAL_BOUNDED := trk_bound
SBY            ?= sby
FORMAL_TIMEOUT ?= 3000

# formal_task(PROOF,TASK) runs one task in $(FORMAL_BUILD)/PROOF_TASK. A prove task passes only on
# an unbounded proof, a cover task only when every cover statement is reached.
define formal_task
	rm -rf $(FORMAL_BUILD)/$(1)_$(2)
	mkdir -p $(FORMAL_BUILD)
	cd $(FORMAL_DIR) && timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_BUILD)/$(1)_$(2) $(1).sby $(2) \
	  > $(FORMAL_BUILD)/$(1)_$(2).log 2>&1 || \
	  { tail -20 $(FORMAL_BUILD)/$(1)_$(2).log; echo "formal $(1) $(2): FAIL"; exit 1; }
	grep -q '^$(if $(filter reach,$(2)),FAIL,PASS)' $(FORMAL_BUILD)/$(1)_$(2)/status || \
	  { echo "formal $(1) $(2): wrong status"; exit 1; }
	$(if $(filter reach,$(2)),grep -q 'returned FAIL' $(FORMAL_BUILD)/$(1)_$(2)/logfile.txt || \
	  { echo "formal $(1) $(2): no trace reached"; exit 1; })
	$(if $(filter bmc,$(2)),grep -E 'Checking assertions in step|bmc3|[Dd]epth' $(FORMAL_BUILD)/$(1)_$(2)/logfile.txt | tail -1)
	$(if $(filter prove,$(2)),grep -Eq 'successful proof by k-induction|\(abc pdr\) returned PASS' \
	  $(FORMAL_BUILD)/$(1)_$(2)/logfile.txt || { echo "formal $(1) $(2): no unbounded proof"; exit 1; })
	$(if $(filter cover,$(2)),! grep -q 'unreached cover statement' $(FORMAL_BUILD)/$(1)_$(2)/logfile.txt || \
	  { echo "formal $(1) $(2): cover statement not reached"; exit 1; })
	@echo "formal $(1) $(2): PASS"
endef

define formal_proof
.PHONY: formal-$(1)
formal-$(1):
	$$(call formal_task,$(1),prove)
	$$(call formal_task,$(1),cover)
endef

define formal_bounded
.PHONY: formal-$(1)
formal-$(1):
	$$(call formal_task,$(1),bmc)
	$$(call formal_task,$(1),reach)
endef

$(foreach p,$(FORMAL_PROOFS),$(eval $(call formal_proof,$(p))))
$(foreach p,$(FORMAL_BOUNDED),$(eval $(call formal_bounded,$(p))))

.PHONY: formal
# Every proof is a job of the make, the bounded one first because it runs longest. A failed proof
# fails its own target, so this recipe is reached only when all of them passed.
formal: $(addprefix formal-,$(FORMAL_BOUNDED) $(FORMAL_PROOFS))
	@echo "formal: $(words $(FORMAL_BOUNDED) $(FORMAL_PROOFS)) passed, 0 failed"
