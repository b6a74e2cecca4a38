# Hamadan-MIMO build

BUILD_DIR ?= build

# Coverage builds
# Every build and test of a coverage run goes to a folder of its own, so that
# the instrumented builds never replace the plain ones. The runner's steps see
# COVERAGE in their environment.
ifneq ($(filter coverage,$(MAKECMDGOALS)),)
export COVERAGE := 1
endif
ifeq ($(COVERAGE),1)
override BUILD_DIR := $(BUILD_DIR)/coverage
endif

PYTHON    ?= python3
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

# RTL files listed in rtl/hmd.f that exist
RTL_LIST        := rtl/hmd.f
RTL_LISTED      := $(filter %.v,$(shell sed -e 's://.*$$::' $(RTL_LIST)))
RTL_FILES       := $(foreach file,$(RTL_LISTED),$(wildcard $(file)))
RTL_MODULES     := $(basename $(notdir $(RTL_FILES)))
RTL_INCDIR      := rtl
LINT_WAIVERS    := rtl/lint_waivers.vlt
CHECKER_FILES   := $(sort $(wildcard dv/checkers/*.sv))
COVER_FILES     := $(sort $(wildcard dv/checkers/cover/*.sv))
LINT_CHECKERS   := $(CHECKER_FILES) $(COVER_FILES)
CHECKER_MODULES := $(basename $(notdir $(LINT_CHECKERS)))

# Builds
# Each module is linted and elaborated as a top of its own at its default
# parameters. The top level is built at the sizes named in TOP_SIZES instead.
TOP_MODULE         := hmd_top
TOP_PARAMS_full    := $(shell grep -e '^-G' rtl/hmd_full.f)
TOP_PARAMS_reduced := $(shell grep -e '^-G' rtl/hmd_reduced.f)
TOP_PARAMS_smallest := $(shell grep -e '^-G' rtl/hmd_smallest.f)
TOP_SIZES          ?= full reduced
ELAB_TOP_SIZES     ?= $(TOP_SIZES)
LINT_TOPS          ?= $(RTL_MODULES)
ELAB_TOPS          ?= $(LINT_TOPS)

builds_of    = $(foreach top,$(1),$(if $(filter $(TOP_MODULE),$(top)),$(addprefix $(top).,$(2)),$(top)))
build_top    = $(firstword $(subst ., ,$(1)))
build_params = $(TOP_PARAMS_$(word 2,$(subst ., ,$(1))))

LINT_BUILDS := $(call builds_of,$(LINT_TOPS),$(TOP_SIZES))
ELAB_BUILDS := $(call builds_of,$(ELAB_TOPS),$(ELAB_TOP_SIZES))

VERILATOR_LANG := --default-language 1364-2005 +systemverilogext+sv -I$(RTL_INCDIR)
VERILATOR_LINT := --lint-only --quiet -Wall $(VERILATOR_LANG) $(LINT_WAIVERS)
SLANG_LINT     := -q --std 1364-2005 -Wextra --error-limit 0 -I $(RTL_INCDIR)

.PHONY: all lint test elab coverage formal mutants clean lint-rtl lint-checkers suite

all: lint test elab

# Run lint, elab and mutants inside the test runner when test, coverage or
# formal is also a goal
SUITE_GOALS := $(filter test coverage formal,$(MAKECMDGOALS))
ifneq ($(SUITE_GOALS),)
SUITE_EXTRA := $(filter lint elab mutants,$(MAKECMDGOALS))
else
SUITE_GOALS := test
endif

# Lint and elaborate the builds on BUILD_JOBS cores
BUILD_JOBS ?= 2

ifneq ($(filter lint,$(SUITE_EXTRA)),)
lint:
	@:
else
lint:
	@$(MAKE) --no-print-directory -j$(BUILD_JOBS) lint-rtl lint-checkers
endif

# The top-level builds elaborate as steps of their own, because they take far
# longer than the units
ELAB_TOP_BUILDS  := $(filter $(TOP_MODULE).%,$(ELAB_BUILDS))
ELAB_UNIT_BUILDS := $(filter-out $(TOP_MODULE).%,$(ELAB_BUILDS))

ifneq ($(filter elab,$(SUITE_EXTRA)),)
elab:
	@:
else
elab:
	@$(MAKE) --no-print-directory -j$(BUILD_JOBS) $(addprefix elab-,$(ELAB_BUILDS))
endif

.PHONY: elab-units
elab-units:
	@$(MAKE) --no-print-directory -j$(BUILD_JOBS) $(addprefix elab-,$(ELAB_UNIT_BUILDS))

# Mutants
# Each row of the table is a deliberate fault, applied to a copy of the
# repository and run against its test, which must fail.
ifneq ($(filter mutants,$(SUITE_EXTRA)),)
mutants:
	@:
else
mutants: run-mutants
endif

MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_IDS   := $(shell sed -e '/^\#/d' -e 's/\t.*//' $(MUTANT_TABLE))
MUTANT_WORK  := $(BUILD_DIR)/mutants

# Lint
lint-rtl: $(addprefix lint-rtl-,$(LINT_BUILDS))

lint-checkers: $(addprefix lint-chk-,$(LINT_BUILDS) $(CHECKER_MODULES))

lint-rtl-%:
	@echo "lint $*"
	@$(VERILATOR) $(VERILATOR_LINT) --top-module $(call build_top,$*) $(call build_params,$*) $(RTL_FILES)
	@$(SLANG) $(SLANG_LINT) --top $(call build_top,$*) $(call build_params,$*) $(RTL_FILES)

lint-chk-%:
	@echo "lint checkers $*"
	@$(VERILATOR) $(VERILATOR_LINT) --assert --top-module $(call build_top,$*) $(call build_params,$*) $(RTL_FILES) $(LINT_CHECKERS)

# Elaboration
elab-%:
	@echo "elab $*"
	@mkdir -p $(BUILD_DIR)/elab
	@$(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log -p "read_slang --std 1364-2005 -I $(RTL_INCDIR) --top $(call build_top,$*) $(call build_params,$*) $(RTL_FILES); script syn/elab.ys"

include syn/syn.mk
include syn/pnr.mk
include dv/eqy/eqy.mk

# Tests
TESTS :=

include mk/verilator_test.mk
include mk/coverage.mk

# A new test goes in a test.mk in a folder of its own under dv/tests/ (see
# mk/verilator_test.mk)
include $(sort $(wildcard dv/tests/*/test.mk))
include mk/formal.mk
include dv/gate/gate.mk

# Suite
# The runner starts the steps in the order listed as cores and memory allow,
# so the long ones come first. A step carries the cores and memory that its
# own rules booked (STEP_<name>) and gets fewer cores when fewer are free. A
# top-level test waits for the build of its size. Each mutant is a step of its
# own, and the mutant summary waits for all of them. The coverage report waits
# for every test that writes a coverage file, whatever its result.
SUITE_JOBS   ?= 0
SUITE_MEM_GB ?= 20

# On a shared machine, SUITE_LOCK names a file that every step above 4 GB
# locks while it runs
SUITE_LOCK   ?=

TOP_BUILD_CORES := 6
TOP_BUILD_MEM   := $(if $(filter 1,$(COVERAGE)),$(COVERAGE_TOP_MEM),6)
TOP_BUILD_STEPS := $(foreach size,full reduced smallest,$(if $(filter $(TOP_TESTS_$(size)),$(TESTS)),top-build-$(size)))
TOP_BUILD_STEPS += $(if $(filter top-build-full,$(TOP_BUILD_STEPS)),,$(if $(filter top_%,$(TESTS)),top-build-full))
$(foreach step,$(TOP_BUILD_STEPS),$(eval STEP_$(step) := :cores=$(TOP_BUILD_CORES):mem=$(TOP_BUILD_MEM)))
STEP_runtime    := :cores=2:mem=1
STEP_lint       := :cores=3:mem=2
STEP_elab-units := :cores=2:mem=2
$(foreach build,$(ELAB_TOP_BUILDS),$(eval STEP_elab-$(build) := :cores=1:mem=2))

# Long tests, started first
SUITE_LEAD_TESTS ?= control apply_out chol gram chol_64x8 apply_out_16x4 control_built \
    top_accuracy wbuf chol_16x4 chol_32x2 gram_32x8 ingest ingest_32

# A mutant books what its test books
MUTANT_ROWS := $(shell sed -e '/^\#/d' $(MUTANT_TABLE) | cut -f 1,7 | tr '\t' '=')
$(foreach row,$(MUTANT_ROWS),$(eval STEP_mutant-$(firstword $(subst =, ,$(row))) := \
    :after=runtime$(RESOURCES_$(lastword $(subst =, ,$(row))))))

# A top-level test that runs the shared build through its own rules rather
# than hmd_top_test still waits for the build, by its name
$(foreach name,$(filter top_%,$(TESTS)),$(if $(STEP_$(name)),,$(eval STEP_$(name) := \
    $(if $(filter top-build-full,$(TOP_BUILD_STEPS)),:after=top-build-full))))

# The proofs are steps of make formal, not of make test
SUITE_FORMAL := $(filter $(FORMAL_TESTS),$(TESTS))
SUITE_LEAD   := $(foreach name,$(SUITE_LEAD_TESTS),$(filter $(name),$(TESTS)))
SUITE_TESTS  := $(filter-out $(SUITE_FORMAL),$(SUITE_LEAD) $(filter-out $(SUITE_LEAD),$(TESTS)))
SUITE_ELAB   := $(if $(filter elab,$(SUITE_EXTRA)),$(addprefix elab-,$(ELAB_TOP_BUILDS)) elab-units)
SUITE_TEST_GOAL := $(firstword $(filter test coverage,$(SUITE_GOALS)))

steps_of = $(foreach step,$(1),$(step)$(STEP_$(step)):goal=$(2))
tests_of = $(foreach name,$(1),test-$(name)$(STEP_$(name)):goal=$(2))

SUITE_STEPS   = \
    $(if $(SUITE_TEST_GOAL),$(call steps_of,$(TOP_BUILD_STEPS) runtime,$(SUITE_TEST_GOAL))) \
    $(if $(filter formal,$(SUITE_GOALS)),$(call tests_of,$(SUITE_FORMAL),formal) $(FORMAL_EXTRA_STEPS)) \
    $(call steps_of,$(filter elab-$(TOP_MODULE).%,$(SUITE_ELAB)),elab) \
    $(if $(SUITE_TEST_GOAL),$(call tests_of,$(SUITE_TESTS),$(SUITE_TEST_GOAL))) \
    $(foreach name,$(filter lint,$(SUITE_EXTRA)),$(name)$(STEP_$(name)):goal=lint) \
    $(call steps_of,$(filter elab-units,$(SUITE_ELAB)),elab) \
    $(if $(filter mutants,$(SUITE_EXTRA)),$(foreach id,$(MUTANT_IDS),mutant-$(id)$(STEP_mutant-$(id)):goal=mutants) \
        mutant-summary:after=$(subst $(space),$(comma),$(addprefix mutant-,$(MUTANT_IDS))):goal=mutants) \
    $(if $(filter coverage,$(SUITE_GOALS)),coverage-report$(STEP_coverage-report):goal=coverage)

empty :=
space := $(empty) $(empty)
comma := ,

# make test, make coverage and make formal all run the one suite
test coverage formal: suite
	@:

# Known failures are listed in dv/tests/known_failing.txt, one test a line
# with the failure it may end on, its largest figure and a reason (the
# file's header gives the format). Such a test is still built and run, and a
# failure on that alone is reported as a known issue without failing the
# run. Set VERBOSE=1 to see the output of each test as it runs.
suite:
	$(if $(filter 1,$(COVERAGE)),@$(COVERAGE_CLEAN))
	@$(PYTHON) dv/scripts/run_tests.py --make "$(MAKE)" --log-dir $(BUILD_DIR)/logs \
	    --known dv/tests/known_failing.txt $(if $(VERBOSE),--verbose) \
	    --jobs $(SUITE_JOBS) --mem-gb $(SUITE_MEM_GB) $(if $(SUITE_LOCK),--lock $(SUITE_LOCK)) $(SUITE_STEPS)

# Mutants
# make mutants runs the whole table on every core, make mutant-M07 one row.
.PHONY: run-mutants mutant-summary
run-mutants: $(RUNTIME_STAMP)
	@COVERAGE= $(PYTHON) dv/scripts/run_mutants.py --table $(MUTANT_TABLE) --work $(MUTANT_WORK) \
	    --runtime $(RUNTIME_DIR) --jobs $(if $(filter-out 0,$(SUITE_JOBS)),$(SUITE_JOBS),$(shell nproc)) \
	    --build-jobs 1

# A mutant is never built with coverage counters, so its copy's build runs
# without COVERAGE.
mutant-%: $(RUNTIME_STAMP)
	@COVERAGE= $(PYTHON) dv/scripts/run_mutants.py --table $(MUTANT_TABLE) --work $(MUTANT_WORK) \
	    --runtime $(RUNTIME_DIR) --only $* --build-jobs $(BUILD_JOBS)

mutant-summary:
	@$(PYTHON) dv/scripts/run_mutants.py --table $(MUTANT_TABLE) --work $(MUTANT_WORK) --summary

clean:
	rm -rf $(BUILD_DIR)
