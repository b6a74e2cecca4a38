# Hamadan-MIMO build
#
#   make lint    Verilator -Wall and slang on every build, Verilator on the checkers
#   make test    every test in TESTS, one line each, closing with "N passed, N failed"
#                (VERBOSE=1 shows the output of each test as it runs)
#   make elab    Yosys elaboration, failing on latches, loops and bad drivers
#   make clean
#
# `make lint test elab` hands lint and elab to the test runner as two more
# entries, so that the closing count covers all three.
#
# A test listed in dv/tests/known_failing.txt, one name a line with its reason
# after a '#', is still built and run. Its failure is reported as a known issue
# and does not fail the run.
#
# To add an RTL file, add its line to rtl/hmd.f. To add a test, put a test.mk
# in its own folder under dv/tests/ (see mk/verilator_test.mk).

BUILD_DIR ?= build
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
CHECKER_MODULES := $(basename $(notdir $(CHECKER_FILES)))

# Builds
# Each module is linted and elaborated as a top of its own at its default
# parameters. The top level is built at the sizes named in TOP_SIZES instead.
TOP_MODULE         := hmd_top
TOP_PARAMS_full    := $(shell grep -e '^-G' rtl/hmd_full.f)
TOP_PARAMS_reduced := $(shell grep -e '^-G' rtl/hmd_reduced.f)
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

.PHONY: all lint test elab mutants clean lint-rtl lint-checkers

all: lint test elab

# Run lint and elab inside the test runner when test is also a goal
ifneq ($(filter test,$(MAKECMDGOALS)),)
SUITE_EXTRA := $(filter lint elab mutants,$(MAKECMDGOALS))
endif

ifneq ($(filter lint,$(SUITE_EXTRA)),)
lint:
	@:
else
lint: lint-rtl lint-checkers
endif

ifneq ($(filter elab,$(SUITE_EXTRA)),)
elab:
	@:
else
elab: $(addprefix elab-,$(ELAB_BUILDS))
endif

# Mutants
# Each row of the table is a deliberate fault, applied to a copy of the
# repository and run against its test, which must fail.
ifneq ($(filter mutants,$(SUITE_EXTRA)),)
mutants:
	@:
else
mutants: run-mutants
endif

# Lint
lint-rtl: $(addprefix lint-rtl-,$(LINT_BUILDS))

lint-checkers: $(addprefix lint-chk-,$(LINT_BUILDS) $(CHECKER_MODULES))

lint-rtl-%:
	@echo "lint $*"
	@$(VERILATOR) $(VERILATOR_LINT) --top-module $(call build_top,$*) $(call build_params,$*) $(RTL_FILES)
	@$(SLANG) $(SLANG_LINT) --top $(call build_top,$*) $(call build_params,$*) $(RTL_FILES)

lint-chk-%:
	@echo "lint checkers $*"
	@$(VERILATOR) $(VERILATOR_LINT) --assert --top-module $(call build_top,$*) $(call build_params,$*) $(RTL_FILES) $(CHECKER_FILES)

# Elaboration
elab-%:
	@echo "elab $*"
	@mkdir -p $(BUILD_DIR)/elab
	@$(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log -p "read_slang --std 1364-2005 -I $(RTL_INCDIR) --top $(call build_top,$*) $(call build_params,$*) $(RTL_FILES); script syn/elab.ys"

include syn/syn.mk

# Tests
TESTS :=

include mk/verilator_test.mk
include $(sort $(wildcard dv/tests/*/test.mk))

test:
	@$(PYTHON) dv/scripts/run_tests.py --make "$(MAKE)" --log-dir $(BUILD_DIR)/logs \
	    --known dv/tests/known_failing.txt $(if $(VERBOSE),--verbose) \
	    $(filter lint,$(SUITE_EXTRA)) $(addprefix test-,$(TESTS)) $(filter elab,$(SUITE_EXTRA)) \
	    $(if $(filter mutants,$(SUITE_EXTRA)),run-mutants)

.PHONY: run-mutants
run-mutants:
	@$(PYTHON) dv/scripts/run_mutants.py --table dv/mutants/mutants.tsv --work $(BUILD_DIR)/mutants

clean:
	rm -rf $(BUILD_DIR)
