# Top-level testbench build rules

ifndef HMD_HARNESS_MK
HMD_HARNESS_MK := 1

include dv/model/model.mk

HARNESS_DIR     := dv/harness
HARNESS_SRCS    := $(addprefix $(HARNESS_DIR)/,main.cpp bench.cpp axil_master.cpp axis_bfm.cpp \
    host.cpp monitors.cpp scoreboard.cpp stimulus.cpp tests.cpp test_util.cpp accuracy.cpp tests_mix.cpp \
    tests_reconfig.cpp) $(HMD_MODEL_SRCS)
HARNESS_SRCS    += $(HARNESS_DIR)/tests_downlink.cpp $(HARNESS_DIR)/tests_stats.cpp
HARNESS_SRCS    += $(HARNESS_DIR)/tests_jacobi.cpp
HARNESS_SRCS    += $(HARNESS_DIR)/tests_inbuf.cpp
HARNESS_SRCS    += $(HARNESS_DIR)/tests_winclose.cpp
HARNESS_SRCS    += $(HARNESS_DIR)/tests_handover.cpp
HARNESS_SRCS    += $(HARNESS_DIR)/tests_overlap.cpp
HARNESS_SRCS    += $(HARNESS_DIR)/tests_kbest.cpp
HARNESS_SRCS    += $(HARNESS_DIR)/tests_kbest_spacing.cpp
HARNESS_SRCS    += $(HARNESS_DIR)/tests_stall.cpp
HARNESS_SRCS    += $(HARNESS_DIR)/tests_latency_gate.cpp
HARNESS_SRCS    += $(HARNESS_DIR)/tests_reset_short.cpp
HARNESS_HDRS    := $(wildcard $(HARNESS_DIR)/*.h) $(wildcard $(HMD_MODEL_DIR)/*.h)
HARNESS_TOP     := rtl/hmd_top.v
HARNESS_SOURCES := $(RTL_FILES) $(CHECKER_FILES)
HARNESS_SIZES   := full reduced smallest

# Antennas and layers of each size, from the file lists of the builds
harness_param = $(patsubst -G$(1)=%,%,$(filter -G$(1)=%,$(TOP_PARAMS_$(2))))
harness_obj   = $(BUILD_DIR)/top_$(1)/obj
harness_bin   = $(call harness_obj,$(1))/hmd_top_tb
harness_flags = -GNUM_ANT=$(call harness_param,NUM_ANT,$(1)) \
    -GNUM_LAYERS=$(call harness_param,NUM_LAYERS,$(1)) \
    -CFLAGS "-std=c++17 -I$(abspath $(HMD_MODEL_DIR)) -DTB_NUM_ANT=$(call harness_param,NUM_ANT,$(1)) \
    -DTB_NUM_LAYERS=$(call harness_param,NUM_LAYERS,$(1))"

# The full-size build, named for the rules that came before the sizes
HARNESS_OBJ := $(call harness_obj,full)
HARNESS_BIN := $(call harness_bin,full)

# Verilator compiles its own files at -Os; keep everything at -O2 or below
HARNESS_MAKEFLAGS := -MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_SLOW=-O1 -MAKEFLAGS OPT_GLOBAL=-O2

# Build hmd_top once for each size, as a file target that the tests of that
# size share. make top-build-SIZE builds one size alone.
define hmd_harness_build
$(call harness_bin,$(1)): $(HARNESS_SOURCES) $(HARNESS_SRCS) $(HARNESS_HDRS) $(RTL_INCDIR)/hmd_defs.vh $(RTL_LIST) \
    rtl/hmd_$(1).f
	@echo "[top_$(1)] building hmd_top with the bound checkers"
	@test -n "$(filter $(HARNESS_TOP),$(RTL_FILES))" \
	    || { echo "FAIL top (build): $(HARNESS_TOP) is not listed in $(RTL_LIST) or does not exist"; exit 1; }
	@mkdir -p $(call harness_obj,$(1))
	@$(VERILATOR) $(VERILATOR_TEST) -Mdir $(call harness_obj,$(1)) -o hmd_top_tb --top-module hmd_top \
	    $(call harness_flags,$(1)) $(HARNESS_MAKEFLAGS) \
	    $(HARNESS_SOURCES) $(abspath $(HARNESS_SRCS)) > $(BUILD_DIR)/top_$(1)/build.log 2>&1 \
	    || { tail -n 40 $(BUILD_DIR)/top_$(1)/build.log; echo "FAIL top (build)"; exit 1; }

.PHONY: top-build-$(1)
top-build-$(1): $(call harness_bin,$(1))
	@echo "PASS top-build-$(1)"
endef

$(foreach size,$(HARNESS_SIZES),$(eval $(call hmd_harness_build,$(size))))

.PHONY: top-build
top-build: top-build-full

define hmd_top_body
	@mkdir -p $(BUILD_DIR)/$(1)
	@echo "[$(1)] running"
	@cd $(BUILD_DIR)/$(1) && $(abspath $(call harness_bin,$(3))) +verilator+rand+reset+2 $(2) \
	    && echo "PASS $(1)" || { echo "FAIL $(1) (exit status $$$$?)"; exit 1; }
endef

# A test.mk registers a top-level test, run by make test, with:
#
#   $(eval $(call hmd_top_test,NAME,ARGS,INPUTS[,SIZE]))
#
#   ARGS    run-time arguments, such as +test=bitexact +seed=3 +groups=40
#   INPUTS  files the run reads, made first by the test's own rules, such as
#           the groups that the NumPy scripts write into $(BUILD_DIR)/NAME
#   SIZE    full (64 antennas, 16 layers, the default), reduced (16, 4) or
#           smallest (16, 2)
#
# The test runner builds each size that a test uses as a step of its own and
# starts the tests of that size only once it has passed, so that they never
# build it again.
define hmd_top_test
TESTS += $(1)
TOP_TESTS_$(or $(strip $(4)),full) += $(1)
STEP_$(1) := :after=top-build-$(or $(strip $(4)),full)

.PHONY: test-$(1)
test-$(1): $(call harness_bin,$(or $(strip $(4)),full)) $(3)
$(call hmd_top_body,$(1),$(2),$(or $(strip $(4)),full))
endef

# A longer run gets a target of its own, with the arguments of hmd_top_test:
#
#   $(eval $(call hmd_top_run,TARGET,NAME,ARGS,INPUTS[,SIZE]))
#
# A test that reaches the build through hmd_top_run and rules of its own must
# be named top_*, so that the runner holds it until the full-size build has
# passed.
define hmd_top_run
.PHONY: $(1)
$(1): $(call harness_bin,$(or $(strip $(5)),full)) $(4)
$(call hmd_top_body,$(2),$(3),$(or $(strip $(5)),full))
endef

endif
