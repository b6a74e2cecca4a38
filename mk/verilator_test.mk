# Verilator tests
#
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
# The testbench exits non-zero on any mismatch. Assertions are on, and every
# register starts from a random value. Give testbench macros a prefix such as
# TB_, because the Verilator headers use short template names (N, T).

VERILATOR_TEST := --cc --exe --build -j 2 -Wall --assert --x-assign unique --x-initial unique \
    $(VERILATOR_LANG) $(LINT_WAIVERS)

define hmd_verilator_test
TESTS += $(1)

.PHONY: test-$(1)
test-$(1):
	@echo "[$(1)] building"
	@mkdir -p $(BUILD_DIR)/$(1)
	@$(VERILATOR) $(VERILATOR_TEST) -Mdir $(BUILD_DIR)/$(1)/obj -o $(1) --top-module $(2) \
	    $(5) $(3) $(abspath $(4)) > $(BUILD_DIR)/$(1)/build.log 2>&1 \
	    || { tail -n 40 $(BUILD_DIR)/$(1)/build.log; echo "FAIL $(1) (build)"; exit 1; }
	@echo "[$(1)] running"
	@cd $(BUILD_DIR)/$(1) && ./obj/$(1) +verilator+rand+reset+2 $(6) \
	    && echo "PASS $(1)" || { echo "FAIL $(1)"; exit 1; }
endef
