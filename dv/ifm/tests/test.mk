TESTS += ifm-model

IFM_MODEL_DIR      := $(ROOT)/dv/ifm/model
IFM_MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -I$(IFM_MODEL_DIR)

# host compiler only, no simulator involved
.PHONY: test-ifm-model
test-ifm-model:
	rm -rf $(BUILD)/ifm-model && mkdir -p $(BUILD)/ifm-model
	$(CXX) $(IFM_MODEL_CXXFLAGS) $(IFM_MODEL_DIR)/lao_ifm_model.cpp \
	  $(ROOT)/dv/ifm/tests/model/lao_ifm_model_check.cpp -o $(BUILD)/ifm-model/check
	cd $(BUILD)/ifm-model && timeout $(SIM_TIMEOUT) ./check 2>&1 | tee check.log
	grep -q '^PASSED$$' $(BUILD)/ifm-model/check.log
