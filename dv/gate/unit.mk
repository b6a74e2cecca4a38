# Gate-level unit checks

# Units and their testbenches
# Each unit is synthesized by `make syn-unit` at the parameters of one of its
# own tests, and that test's testbench runs on the netlist. For each unit,
# GATE_UNIT_TEST names the test, GATE_UNIT_BENCH its testbench sources,
# GATE_UNIT_PARAMS the parameters, GATE_UNIT_CFLAGS the testbench macros and
# GATE_UNIT_ARGS the run-time arguments. GATE_UNIT_RAM_BITS, where given,
# replaces the size above which a RAM becomes macros.
GATE_UNITS := hmd_egress hmd_gram

GATE_UNIT_TEST_hmd_egress   := egress
GATE_UNIT_BENCH_hmd_egress   = $(egress_bench)
GATE_UNIT_PARAMS_hmd_egress :=
GATE_UNIT_CFLAGS_hmd_egress :=
GATE_UNIT_ARGS_hmd_egress   := +seed=71

# The estimate buffers of hmd_gram hold 1,024 bits each at 16 antennas and
# 2 layers, so they are built from macros here, as they are at the full size.
GATE_UNIT_TEST_hmd_gram     := gram_16x2
GATE_UNIT_BENCH_hmd_gram     = $(gram_bench)
GATE_UNIT_PARAMS_hmd_gram   := -GNUM_ANT=16 -GNUM_LAYERS=2
GATE_UNIT_CFLAGS_hmd_gram   := -DTB_NUM_ANT=16 -DTB_NUM_LAYERS=2
GATE_UNIT_ARGS_hmd_gram     := +seed=43
GATE_UNIT_RAM_BITS_hmd_gram := 512

# Seed of the random values that stand for unknown ones
GATE_UNIT_SEED ?= 1
GATE_UNIT_JOBS ?= 2

GATE_UNIT_DIR     = $(BUILD_DIR)/gate/unit/$(UNIT)
GATE_UNIT_NETLIST = $(GATE_UNIT_DIR)/netlist.v
GATE_UNIT_BENCH   = $(GATE_UNIT_BENCH_$(UNIT))
GATE_UNIT_BIN     = $(GATE_UNIT_DIR)/obj/$(UNIT)_gate_tb

.PHONY: gate-unit gate-unit-check

gate-unit-check:
	@test -n "$(filter $(UNIT),$(GATE_UNITS))" \
	    || { echo "FAIL gate-unit: UNIT is one of $(GATE_UNITS)"; exit 1; }
	@test -n "$(GATE_UNIT_BENCH)" \
	    || { echo "FAIL gate-unit: no testbench for test $(GATE_UNIT_TEST_$(UNIT))"; exit 1; }

# Synthesize the unit as the layout does
# Only the synthesis decides here, because the unit's timing is checked by
# `make syn-unit` itself. Every RAM wrapper above the size limit must have
# become macros, so the count of macro instances must match the mapping
# table that the synthesis writes.
$(GATE_UNIT_NETLIST): $(RTL_FILES) $(RTL_INCDIR)/hmd_defs.vh syn/syn_unit.tcl syn/ram_macros.tcl \
    syn/ram_macros.py | gate-unit-check
	@mkdir -p $(GATE_UNIT_DIR)
	@echo "[gate $(UNIT)] synthesizing, log in $(GATE_UNIT_DIR)/syn.log"
	@$(MAKE) --no-print-directory syn-unit UNIT=$(UNIT) SYN_PARAMS="$(GATE_UNIT_PARAMS_$(UNIT))" \
	    $(if $(GATE_UNIT_RAM_BITS_$(UNIT)),SYN_RAM_MAX_BITS=$(GATE_UNIT_RAM_BITS_$(UNIT))) \
	    > $(GATE_UNIT_DIR)/syn.log 2>&1 || true
	@cat $(GATE_UNIT_DIR)/syn.log
	@! grep -q "FAIL syn $(UNIT) (synthesis)" $(GATE_UNIT_DIR)/syn.log && test -s $(SYN_DIR)/$(UNIT)/netlist.v \
	    || { echo "FAIL gate-unit $(UNIT) (synthesis)"; exit 1; }
	@mapped=$$(awk '{ split($$6, size, "x"); total += size[1] * size[2] } END { print total + 0 }' \
	    $(SYN_DIR)/$(UNIT)/ram_macros.txt); \
	    placed=$$(grep -cE '^ +fake(ram|regfile)[0-9a-z_]* ' $(SYN_DIR)/$(UNIT)/netlist.v); \
	    echo "[gate $(UNIT)] $$placed memory macros in the netlist, $$mapped in the mapping table"; \
	    test "$$placed" -gt 0 -a "$$placed" -eq "$$mapped" \
	    || { echo "FAIL gate-unit $(UNIT) (memory macros)"; exit 1; }
	@cp $(SYN_DIR)/$(UNIT)/netlist.v $@

# Build the unit's testbench on the netlist
# The cells are their Liberty functions and the macros the models of
# $(GATE_MACROS), whose read data is unknown after a cycle without a read.
# Verilator has no unknown value, so each unknown of the models becomes a
# random word drawn at the start of the run from GATE_UNIT_SEED, and data
# taken from a macro in a cycle after no read differs from what the
# testbench expects. The bound checkers look inside the RTL and are
# left out.
$(GATE_UNIT_BIN): $(GATE_UNIT_NETLIST) $(GATE_CELL_MODELS) $(GATE_MACROS) $(GATE_UNIT_BENCH) \
    dv/tests/prim_common/prim_tb.h
	@echo "[gate $(UNIT)] building the $(GATE_UNIT_TEST_$(UNIT)) testbench on the netlist"
	@rm -rf $(GATE_UNIT_DIR)/obj && mkdir -p $(GATE_UNIT_DIR)/obj
	@$(VERILATOR) --cc --exe --build -j $(GATE_UNIT_JOBS) -Wno-fatal -Wno-lint -Wno-style \
	    --x-assign unique --x-initial unique -Mdir $(GATE_UNIT_DIR)/obj -o $(notdir $@) \
	    --top-module $(UNIT) -MAKEFLAGS OPT_FAST=-O1 \
	    -CFLAGS "-std=c++17 -I$(abspath $(HMD_MODEL_DIR)) $(GATE_UNIT_CFLAGS_$(UNIT))" \
	    $(GATE_CELL_MODELS) $(GATE_UNIT_NETLIST) $(GATE_MACROS) $(abspath $(GATE_UNIT_BENCH)) \
	    > $(GATE_UNIT_DIR)/build.log 2>&1 \
	    || { tail -n 40 $(GATE_UNIT_DIR)/build.log; echo "FAIL gate-unit $(UNIT) (build)"; exit 1; }

# Run the testbench with random values for every unknown
gate-unit: gate-unit-check $(GATE_UNIT_BIN)
	@echo "[gate $(UNIT)] running the $(GATE_UNIT_TEST_$(UNIT)) testbench, unknown values from seed $(GATE_UNIT_SEED)"
	@cd $(GATE_UNIT_DIR) && ./obj/$(notdir $(GATE_UNIT_BIN)) +verilator+rand+reset+2 \
	    +verilator+seed+$(GATE_UNIT_SEED) $(GATE_UNIT_ARGS_$(UNIT)) \
	    && echo "PASS gate-unit $(UNIT)" || { echo "FAIL gate-unit $(UNIT)"; exit 1; }
