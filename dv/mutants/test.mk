# MUTANT TARGETS
# One simulator seed of each unit test from a random start state, without the coverage build. The
# rows of mutants.tsv name these targets, and run.py runs them on a mutated copy of rtl/.
MUTANT_UNITS := nco rep corr trk acq ctl

.PHONY: $(foreach u,$(MUTANT_UNITS),test-$(u)-mut) test-acq-wrap-mut test-acq-tracker-mut

# mutant_run(NAME,SOURCES,TOP,DUT_MODULE,PASS_PATTERN)
define mutant_run
	rm -rf $(BUILD)/$(1)
	$(call sim_sv_rand,$(BUILD)/$(1),$(2),$(3),1,$(4))
	grep -q '$(5)' $(BUILD)/$(1)/sim_1.log
endef

test-nco-mut:
	$(call mutant_run,nco-mut,$(NCO_SOURCES),tb_nco,lao_nco,^PASS)

test-rep-mut:
	$(call mutant_run,rep-mut,$(REP_SOURCES),tb,lao_rep,^test-rep passed$$)

test-corr-mut:
	$(call mutant_run,corr-mut,$(CORR_SOURCES),tb,lao_corr,^PASS)

test-trk-mut:
	$(call mutant_run,trk-mut,$(TRK_SOURCES),tb_trk,lao_trk,^PASS)

test-acq-mut:
	$(call mutant_run,acq-mut,$(ACQ_SOURCES) +scenario=search,tb_acq,lao_acq,^PASS)

test-acq-wrap-mut:
	$(call mutant_run,acq-wrap-mut,$(ACQ_SOURCES) +scenario=wrap,tb_acq,lao_acq,^PASS)

test-acq-tracker-mut:
	$(call mutant_run,acq-tracker-mut,$(ACQ_SOURCES) +scenario=tracker,tb_acq,lao_acq,^PASS)

test-ctl-mut:
	$(call mutant_run,ctl-mut,$(CTL_SOURCES),tb,lao_ctl,^PASS)

# EQUIVALENCE PROOFS
# eqy proves one module of the mutated copy equal to the same module of rtl/, with registers paired
# by name. A proof target only means something on a mutated copy, so it refuses to run on rtl/
# itself.
EQY_JOBS ?= 1

eqy_read = read_slang --allow-toplevel-iface-ports -Wno-index-oob $(wildcard $(1)/macros/*.sv) \
  -F $(1)/common/common.f -F $(1)/$(2)/$(2).f $(4) --top $(3)

# mutation_check(NAME)
define mutation_check
	@if diff -rq $(ROOT)/rtl $(RTL_DIR) > /dev/null; then \
	  echo "$(1): RTL_DIR holds no mutation, run it through dv/mutants/run.py" >&2; exit 1; fi
endef

# eqy_run(NAME,TOP,UNIT[,EXTRA_FILES]), with EXTRA_FILES read on both sides
define eqy_run
	$(call mutation_check,$(1))
	rm -rf $(BUILD)/$(1) && mkdir -p $(BUILD)/$(1)
	printf '%s\n' '[gold]' '$(call eqy_read,$(ROOT)/rtl,$(3),$(2),$(4))' 'prep -top $(2)' '' \
	  '[gate]' '$(call eqy_read,$(RTL_DIR),$(3),$(2),$(4))' 'prep -top $(2)' '' \
	  '[strategy sat]' 'use sat' 'depth 5' > $(BUILD)/$(1)/$(1).eqy
	cd $(BUILD)/$(1) && eqy -j $(EQY_JOBS) -f $(1).eqy -d work > eqy.log 2>&1 || \
	  { tail -20 eqy.log; exit 1; }
	grep -q 'Successfully proved designs equivalent' $(BUILD)/$(1)/eqy.log
endef

.PHONY: eqy-rep-002
eqy-rep-002:
	$(call eqy_run,eqy-rep-002,lao_rep_engine,rep)

.PHONY: eqy-ctl-001
eqy-ctl-001:
	$(call eqy_run,eqy-ctl-001,lao_ctl_pick,ctl)

# The magnitude bit that trk-001 drops is never set, which takes two proofs. The CORDIC bound proof
# of dv/formal runs on the mutated copy, and eqy then proves the discriminator equal to the original
# on every magnitude within that bound.
.PHONY: eqy-trk-001
eqy-trk-001:
	$(call mutation_check,eqy-trk-001)
	rm -rf $(BUILD)/eqy-trk-001-bound && mkdir -p $(BUILD)/eqy-trk-001-bound/dv/formal
	ln -s $(RTL_DIR) $(BUILD)/eqy-trk-001-bound/rtl
	cp $(ROOT)/dv/formal/trk_cordic.sby $(ROOT)/dv/formal/lao_trk_cordic_fv.sv \
	  $(BUILD)/eqy-trk-001-bound/dv/formal/
	$(MAKE) --no-print-directory formal-trk_cordic FORMAL_DIR=$(BUILD)/eqy-trk-001-bound/dv/formal \
	  FORMAL_BUILD=$(BUILD)/eqy-trk-001-bound
	$(call eqy_run,eqy-trk-001,lao_trk_disc_bounded,trk,$(ROOT)/dv/formal/lao_trk_disc_bounded.sv)
