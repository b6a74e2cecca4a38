# Verilator tests

# Compile each build on BUILD_JOBS cores
BUILD_JOBS ?= 2

# Turn assertions on and start every register from a random value
VERILATOR_TEST = --cc --exe --build -j $(BUILD_JOBS) -Wall --assert --x-assign unique --x-initial unique \
    $(VERILATOR_LANG) $(LINT_WAIVERS)

# Verilator run-time library
# Every test links the run-time objects compiled here once, with the makefile
# that Verilator writes for a small model, instead of compiling them again in
# each of its own builds. A mutant's copy links those of the repository.
RUNTIME_DIR   ?= $(abspath $(BUILD_DIR)/runtime)
RUNTIME_STAMP := $(RUNTIME_DIR)/built
RUNTIME_NAMES := verilated verilated_threads $(if $(filter 1,$(COVERAGE)),verilated_cov verilated_covergroup)
RUNTIME_OBJS  := $(addprefix $(RUNTIME_DIR)/,$(addsuffix .o,$(RUNTIME_NAMES)))
RUNTIME_LINK  := -MAKEFLAGS VM_GLOBAL_FAST= -MAKEFLAGS VM_GLOBAL_SLOW= -LDFLAGS "$(RUNTIME_OBJS)"

$(RUNTIME_STAMP):
	@echo "[runtime] compiling the Verilator run-time library"
	@rm -rf $(RUNTIME_DIR) && mkdir -p $(RUNTIME_DIR)
	@$(VERILATOR) --cc -Mdir $(RUNTIME_DIR) --prefix Vruntime --top-module hmd_skid \
	    $(if $(filter 1,$(COVERAGE)),$(COVERAGE_FLAGS)) $(VERILATOR_LANG) rtl/hmd_skid.v > $(RUNTIME_DIR)/build.log 2>&1 \
	    && $(MAKE) --no-print-directory -C $(RUNTIME_DIR) -f Vruntime.mk -j $(BUILD_JOBS) OPT_GLOBAL=-O2 \
	    $(addsuffix .o,$(RUNTIME_NAMES)) >> $(RUNTIME_DIR)/build.log 2>&1 \
	    || { tail -n 40 $(RUNTIME_DIR)/build.log; echo "FAIL runtime (build)"; exit 1; }
	@touch $@

.PHONY: runtime
runtime: $(RUNTIME_STAMP)
	@echo "PASS runtime"

# Compile the model at -O1 unless the test's flags set OPT_FAST, because the
# compile takes far longer than the run. At 64 antennas and 16 layers, the
# W slot build takes 32 s of compile and 3 s of run at -O1, against 57 s and
# 3 s at Verilator's -Os, and 20 s and 24 s at -O0.
test_opt = $(if $(findstring OPT_FAST,$(1)),,-MAKEFLAGS OPT_FAST=-O1)

# The test runner books two cores and 2 GB for a build at 64 antennas and one
# core and 1 GB for any other, which covers the measured peak of about 0.8 GB
# for each compiler process.
test_size_full = $(findstring -GNUM_ANT=64,$(1))

# A test.mk registers each of its tests with one line:
#
#   $(eval $(call hmd_verilator_test,NAME,TOP,SOURCES,TESTBENCH,FLAGS,ARGS))
#
#   NAME       test name, run by `make test-NAME` in $(BUILD_DIR)/NAME
#   TOP        top module
#   SOURCES    Verilog files and the checker files to bind
#   TESTBENCH  C++ files, one of them with main()
#   FLAGS      more Verilator options, such as -GDEPTH=8 or -CFLAGS -DTB_DEPTH=8
#   ARGS       run-time arguments, such as +verilator+seed+7 +seed=7
#
# The testbench must exit non-zero on any mismatch. Give testbench macros a
# prefix such as TB_, because the Verilator headers use short template names
# (N, T). In a coverage build (COVERAGE=1) the test also gets coverage
# counters, the cover checkers of its RTL and the coverage writer bound to its
# top, and it writes coverage.dat into its run folder.
define hmd_verilator_test
TESTS += $(1)
SIM_TESTS += $(1)
RESOURCES_$(1) := $(if $(call test_size_full,$(5)),:cores=2:mem=2,:cores=1:mem=1)
STEP_$(1) := :after=runtime$$(RESOURCES_$(1))

.PHONY: test-$(1)
test-$(1): $(RUNTIME_STAMP) $(call coverage_prereqs,$(2))
	@echo "[$(1)] building"
	@mkdir -p $(BUILD_DIR)/$(1)
	@$(VERILATOR) $(VERILATOR_TEST) -Mdir $(BUILD_DIR)/$(1)/obj -o $(1) --top-module $(2) \
	    $(call test_opt,$(5)) $(RUNTIME_LINK) $(5) $(3) $(call coverage_sources,$(2),$(3)) $(abspath $(4)) \
	    > $(BUILD_DIR)/$(1)/build.log 2>&1 \
	    || { tail -n 40 $(BUILD_DIR)/$(1)/build.log; echo "FAIL $(1) (build)"; exit 1; }
	@echo "[$(1)] running"
	@rm -f $(BUILD_DIR)/$(1)/coverage.dat*
	@cd $(BUILD_DIR)/$(1) && ./obj/$(1) +verilator+rand+reset+2 $(6) \
	    && echo "PASS $(1)" || { echo "FAIL $(1)"; exit 1; }
endef
