# Coverage

VERILATOR_COV    ?= verilator_coverage
COVERAGE_MIN     ?= 90

# Build with Verilator's line, branch and user coverage. Split the generated
# functions, because the one that registers the coverage points of the top
# level has tens of thousands of calls, and gcc takes most of an hour over it
# in one piece. Waive VARHIDDEN, because with the writer bound into a unit's
# top Verilator reports the argument names of the unit's bound checker as
# hiding the unit's own names, which it does not in the plain build, where
# lint checks them.
COVERAGE_FLAGS   := --coverage-line --coverage-user --output-split-cfuncs 1000 -Wno-VARHIDDEN
COVERAGE_DUMP    := dv/coverage/hmd_cov_dump.sv
COVERAGE_EXCLUDE := dv/coverage/exclusions.txt
COVERAGE_DOC     := doc/coverage.rst
COVERAGE_OUT     := $(BUILD_DIR)/coverage_report
COVERAGE_BIND    := $(BUILD_DIR)/coverage_bind

# The instrumented full-size build needs more memory than the plain one
COVERAGE_TOP_MEM := 8

# Tests that simulate no RTL, and so write no coverage file
COVERAGE_NO_RTL := model_arith model_txn model_residue model_precode top_dl_loopback formal_seq \
    model_kbest model_kbest_txn model_kbest_run model_kbest_accuracy kbest_ref

# Run folders of the tests that run hmd_top under another name
COVERAGE_DIR_top_dl_accuracy      := top_dl_accuracy_sim
COVERAGE_DIR_top_dl_accuracy_64x2 := top_dl_accuracy_64x2_sim

# Cover checkers of the units among a test's sources
# The cover checker hmd_<unit>_cov of dv/checkers/cover/ binds to
# hmd_<unit>, and a unit test gets it when rtl/hmd_<unit>.v is among its
# sources. The top-level build gets them all.
cover_files_for = $(foreach file,$(COVER_FILES),$(if $(filter rtl/$(patsubst %_cov.sv,%,$(notdir $(file))).v,$(1)),$(file)))

ifeq ($(COVERAGE),1)
VERILATOR_TEST += $(COVERAGE_FLAGS)
CHECKER_FILES  += $(COVER_FILES) $(COVERAGE_DUMP) $(COVERAGE_BIND)/$(TOP_MODULE).sv
coverage_prereqs = $(COVERAGE_BIND)/$(1).sv
coverage_sources = $(call cover_files_for,$(2)) $(COVERAGE_DUMP) $(COVERAGE_BIND)/$(1).sv
COVERAGE_CLEAN   = find $(BUILD_DIR) -maxdepth 2 -name 'coverage.dat*' -delete 2> /dev/null || true
else
coverage_prereqs =
coverage_sources =
endif

# Bind the coverage writer to a build's top
# The writer puts coverage.dat into the test's run folder when the model is
# deleted or the process exits, so a failing test writes one too.
$(COVERAGE_BIND)/%.sv:
	@mkdir -p $(@D)
	@echo "bind $* hmd_cov_dump u_cov_dump ();" > $@

# Report
STEP_coverage-report = :cores=1:mem=2:wait=$(subst $(space),$(comma),$(addprefix test-,$(COVERAGE_TESTS)))
COVERAGE_TESTS ?= $(filter-out $(COVERAGE_NO_RTL),$(SUITE_TESTS))

# Write the report from the coverage files in place (make coverage-report
# runs it alone). It needs one coverage file from every test that simulates
# RTL, and fails on a missing or unreadable file, a total under COVERAGE_MIN
# percent of lines or of branches, a cover point that no test hit, an
# exclusion that matches nothing, or a cover point missing from the table in
# doc/coverage.rst.
.PHONY: coverage-report
coverage-report:
	@$(PYTHON) dv/scripts/coverage_report.py --coverage-tool $(VERILATOR_COV) --build-dir $(BUILD_DIR) \
	    --out $(COVERAGE_OUT) --min $(COVERAGE_MIN) --exclusions $(COVERAGE_EXCLUDE) --doc $(COVERAGE_DOC) \
	    --rtl $(RTL_FILES) --cover $(COVER_FILES) \
	    --tests $(foreach name,$(COVERAGE_TESTS),$(name)=$(or $(COVERAGE_DIR_$(name)),$(name))) \
	    && echo "PASS coverage" || { echo "FAIL coverage"; exit 1; }
