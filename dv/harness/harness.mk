# Top-level testbench build rules
#
# Every top-level test runs the same Verilator build of hmd_top at the full
# size, so the build is one file target that the tests share:
#
#   $(eval $(call hmd_top_test,NAME,ARGS,INPUTS))        test NAME, run by make test
#   $(eval $(call hmd_top_run,TARGET,NAME,ARGS,INPUTS))  longer run, own target
#
#   ARGS    run-time arguments, such as +test=bitexact +seed=3 +groups=40
#   INPUTS  files the run reads, made first by the test's own rules, such as
#           the groups that the NumPy scripts write into $(BUILD_DIR)/NAME

ifndef HMD_HARNESS_MK
HMD_HARNESS_MK := 1

include dv/model/model.mk

HARNESS_DIR     := dv/harness
HARNESS_SRCS    := $(addprefix $(HARNESS_DIR)/,main.cpp bench.cpp axil_master.cpp axis_bfm.cpp \
    host.cpp monitors.cpp scoreboard.cpp stimulus.cpp tests.cpp) $(HMD_MODEL_SRCS)
HARNESS_SRCS    += $(HARNESS_DIR)/tests_downlink.cpp
HARNESS_HDRS    := $(wildcard $(HARNESS_DIR)/*.h) $(wildcard $(HMD_MODEL_DIR)/*.h)
HARNESS_TOP     := rtl/hmd_top.v
HARNESS_OBJ     := $(BUILD_DIR)/top/obj
HARNESS_BIN     := $(HARNESS_OBJ)/hmd_top_tb
HARNESS_SOURCES := $(RTL_FILES) $(CHECKER_FILES)
HARNESS_SIZE    := -GNUM_ANT=64 -GNUM_LAYERS=16
HARNESS_CFLAGS  := -std=c++17 -I$(abspath $(HMD_MODEL_DIR)) -DTB_NUM_ANT=64 -DTB_NUM_LAYERS=16

# Verilator compiles its own files at -Os; keep everything at -O2 or below
HARNESS_MAKEFLAGS := -MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_SLOW=-O1 -MAKEFLAGS OPT_GLOBAL=-O2

$(HARNESS_BIN): $(HARNESS_SOURCES) $(HARNESS_SRCS) $(HARNESS_HDRS) $(RTL_INCDIR)/hmd_defs.vh $(RTL_LIST)
	@echo "[top] building hmd_top with the bound checkers"
	@test -n "$(filter $(HARNESS_TOP),$(RTL_FILES))" \
	    || { echo "FAIL top (build): $(HARNESS_TOP) is not listed in $(RTL_LIST) or does not exist"; exit 1; }
	@mkdir -p $(HARNESS_OBJ)
	@$(VERILATOR) $(VERILATOR_TEST) -Mdir $(HARNESS_OBJ) -o hmd_top_tb --top-module hmd_top \
	    $(HARNESS_SIZE) -CFLAGS "$(HARNESS_CFLAGS)" $(HARNESS_MAKEFLAGS) \
	    $(HARNESS_SOURCES) $(abspath $(HARNESS_SRCS)) > $(BUILD_DIR)/top/build.log 2>&1 \
	    || { tail -n 40 $(BUILD_DIR)/top/build.log; echo "FAIL top (build)"; exit 1; }

.PHONY: top-build
top-build: $(HARNESS_BIN)

define hmd_top_body
	@mkdir -p $(BUILD_DIR)/$(1)
	@echo "[$(1)] running"
	@cd $(BUILD_DIR)/$(1) && $(abspath $(HARNESS_BIN)) +verilator+rand+reset+2 $(2) \
	    && echo "PASS $(1)" || { echo "FAIL $(1)"; exit 1; }
endef

define hmd_top_test
TESTS += $(1)

.PHONY: test-$(1)
test-$(1): $(HARNESS_BIN) $(3)
$(call hmd_top_body,$(1),$(2))
endef

define hmd_top_run
.PHONY: $(1)
$(1): $(HARNESS_BIN) $(4)
$(call hmd_top_body,$(2),$(3))
endef

endif
