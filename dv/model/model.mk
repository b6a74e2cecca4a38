# Reference model build rules

ifndef HMD_MODEL_MK
HMD_MODEL_MK := 1

CXX            ?= g++
HMD_MODEL_DIR  := dv/model
HMD_MODEL_SRCS := $(HMD_MODEL_DIR)/hmd_arith.cpp $(wildcard $(HMD_MODEL_DIR)/hmd_model.cpp)
HMD_MODEL_CXXFLAGS := -std=c++17 -O2 -g -Wall -Wextra -pedantic -I$(HMD_MODEL_DIR)

# A model self-test is a plain C++ program built against the model sources.
#
#   $(eval $(call hmd_model_test,NAME,SOURCES,ARGS))
define hmd_model_test
TESTS += $(1)

.PHONY: test-$(1)
test-$(1):
	@echo "[$(1)] building"
	@mkdir -p $(BUILD_DIR)/$(1)
	@$(CXX) $(HMD_MODEL_CXXFLAGS) -o $(BUILD_DIR)/$(1)/$(1) $(2) $(HMD_MODEL_SRCS) \
	    > $(BUILD_DIR)/$(1)/build.log 2>&1 \
	    || { tail -n 40 $(BUILD_DIR)/$(1)/build.log; echo "FAIL $(1) (build)"; exit 1; }
	@echo "[$(1)] running"
	@cd $(BUILD_DIR)/$(1) && ./$(1) $(3) \
	    && echo "PASS $(1)" || { echo "FAIL $(1)"; exit 1; }
endef

# Bit-exact K-best run of an uplink groups file, for the accuracy scripts
#
#   make kbest-run, then $(BUILD_DIR)/kbest_run/kbest_run GROUPS LLRS
KBEST_RUN := $(BUILD_DIR)/kbest_run/kbest_run

$(KBEST_RUN): $(HMD_MODEL_DIR)/kbest_run.cpp $(HMD_MODEL_DIR)/groups_file.h $(HMD_MODEL_DIR)/hmd_arith.cpp \
              $(HMD_MODEL_DIR)/hmd_arith.h
	@mkdir -p $(@D)
	@$(CXX) $(HMD_MODEL_CXXFLAGS) -o $@ $(HMD_MODEL_DIR)/kbest_run.cpp $(HMD_MODEL_DIR)/hmd_arith.cpp

.PHONY: kbest-run
kbest-run: $(KBEST_RUN)
	@echo "PASS kbest-run"

endif
