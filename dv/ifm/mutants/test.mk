# MUTANT TARGETS OF THE FRONT END
# The rows of dv/ifm/mutants/mutants.tsv name the notch and blanker unit tests, or this target,
# which runs every top test of the default build on one seed and stops at the first failure.
.PHONY: test-ifm-top-mut
# The prerequisite names the harness folder of dv/ifm/tests/test.mk, which is read after this file.
test-ifm-top-mut: $(BUILD)/ifm-tb-ifm_default/Vlao_ifm_top
	for t in $(IFM_TOP_TESTS); do \
	  rm -rf $(BUILD)/mut-$$t && mkdir -p $(BUILD)/mut-$$t && \
	  (cd $(BUILD)/mut-$$t && timeout $(SIM_TIMEOUT) $(call ifm_tb_dir,ifm_default)/Vlao_ifm_top \
	    +test=$$t +seed=1 +verilator+seed+1 +verilator+rand+reset+2 \
	    $(IFM_TB_PLUSARGS_ifm_default) > run.log 2>&1); \
	  grep -q "^PASS $$t " $(BUILD)/mut-$$t/run.log || { tail -5 $(BUILD)/mut-$$t/run.log; exit 1; }; \
	done
