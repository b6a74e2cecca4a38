# Gate-level checks

include dv/harness/harness.mk

IVERILOG ?= iverilog
VVP      ?= vvp

# Sizes
# GATE_SIZE is smallest (16 antennas, 2 layers, the smallest top the datapath
# supports) or reduced (16 antennas, 4 layers, as in rtl/hmd_reduced.f). The
# smallest top is the default because both checks fit in 10 GB there, while
# Icarus Verilog alone passes 12 GB compiling the reduced netlist. The
# smallest netlist has 1,004,107 cells and 32 memory macros, and gate-reset
# holds 9.5 GB on it for 4 minutes.
GATE_SIZE            ?= smallest
GATE_PARAMS_reduced   = $(TOP_PARAMS_reduced)
GATE_PARAMS_smallest  = -GNUM_ANT=16 -GNUM_LAYERS=2
GATE_PARAMS           = $(GATE_PARAMS_$(GATE_SIZE))
gate_param            = $(patsubst -G$(1)=%,%,$(filter -G$(1)=%,$(GATE_PARAMS)))

# Netlist and runs of each size
GATE_DIR         = $(BUILD_DIR)/gate/$(GATE_SIZE)
GATE_NETLIST     = $(GATE_DIR)/hmd_top.v
GATE_SYN_JOBS   ?= 1
GATE_SYN_GB     ?= 3
GATE_SIM_JOBS   ?= 1
GATE_CELL_MODELS = $(BUILD_DIR)/gate/cells.v
GATE_BLOCKS      = $(GATE_DIR)/blocks.vlt
GATE_MACROS      = dv/gate/hmd_gate_macros.v
GATE_CELLS       = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
    $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_SIM_OBJ     = $(GATE_DIR)/smoke/obj
GATE_SIM_BIN     = $(GATE_SIM_OBJ)/hmd_top_gate_tb

# Checks outside make test
.PHONY: gate-netlist gate-smoke gate-reset

# Synthesize module by module
# The netlist is made by `make synth`, whose module by module synthesis fits
# a reduced top in a few GB, where a flat run does not. The timing of the top
# at this size is left to `make synth` itself, so only the synthesis steps
# decide here.
$(GATE_NETLIST): $(RTL_FILES) $(RTL_INCDIR)/hmd_defs.vh rtl/hmd_reduced.f syn/hmd.sdc
	@test -n "$(GATE_PARAMS)" || { echo "FAIL gate-netlist: GATE_SIZE is reduced or smallest"; exit 1; }
	@mkdir -p $(GATE_DIR)
	@echo "[gate] synthesizing $(TOP_MODULE) at the $(GATE_SIZE) size ($(GATE_PARAMS)), log in $(GATE_DIR)/synth.log"
	@$(MAKE) --no-print-directory synth SYNTH_TOP=$(TOP_MODULE) SYNTH_PARAMS="$(GATE_PARAMS)" \
	    SYNTH_DIR=$(GATE_DIR)/synth SYNTH_JOBS=$(GATE_SYN_JOBS) SYNTH_MEM_GB=$(GATE_SYN_GB) \
	    > $(GATE_DIR)/synth.log 2>&1 || true
	@grep -q "synthesis done" $(GATE_DIR)/synth.log && test -s $(GATE_DIR)/synth/netlist.v \
	    || { tail -n 20 $(GATE_DIR)/synth.log; echo "FAIL gate-netlist (synthesis)"; exit 1; }
	@cp $(GATE_DIR)/synth/netlist.v $@

gate-netlist: $(GATE_NETLIST)
	@echo "PASS gate-netlist: $(GATE_NETLIST)"

# Write every cell as its Liberty function, for Verilator
$(GATE_CELL_MODELS): $(SYN_LIBS)
	@mkdir -p $(dir $@)
	@echo "[gate] writing the Liberty functions of the cells"
	@TMPDIR=/tmp TERM=xterm $(YOSYS) -q -l $(basename $@).log -p \
	    "read_liberty -ignore_miss_func $(SYN_LIBS); write_verilog -noattr $@" \
	    || { tail -n 20 $(basename $@).log; echo "FAIL gate-smoke (cell functions)"; exit 1; }

# Choose the modules that Verilator builds apart
# The netlist keeps its hierarchy, and every large or repeated module is a
# hierarchical block of its own. Flattening the reduced top took Yosys past
# 12 GB, and Verilator needs about 20 kB for each cell it elaborates. The
# first Verilator run stays resident while the blocks are built (6.0 GB on the
# smallest top, 8.7 GB on the reduced one), and every block run reads the whole
# netlist again, which takes about 3 GB more for each of GATE_SIM_JOBS. One job
# keeps the smallest top at 9 GB and builds it in about 90 minutes, and two
# jobs reach 12 GB.
$(GATE_BLOCKS): $(GATE_NETLIST) dv/gate/hier_blocks.py
	@$(PYTHON) dv/gate/hier_blocks.py --netlist $(GATE_NETLIST) --top $(TOP_MODULE) --out $@

# The harness at the size of the netlist, without the bound checkers, which look
# inside the RTL units. The netlist is compiled at -O0, because its compile
# takes far longer than the short run.
$(GATE_SIM_BIN): $(GATE_NETLIST) $(GATE_CELL_MODELS) $(GATE_BLOCKS) $(GATE_MACROS) $(HARNESS_SRCS) $(HARNESS_HDRS)
	@echo "[gate] building the harness on the netlist"
	@mkdir -p $(GATE_SIM_OBJ)
	@$(VERILATOR) --cc --exe --build --hierarchical -j $(GATE_SIM_JOBS) -Wno-fatal -Wno-lint -Wno-style \
	    --x-assign unique --x-initial unique -Mdir $(GATE_SIM_OBJ) -o hmd_top_gate_tb \
	    --top-module $(TOP_MODULE) -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O2 \
	    -CFLAGS "-std=c++17 -I$(abspath $(HMD_MODEL_DIR)) \
	    -DTB_NUM_ANT=$(call gate_param,NUM_ANT) \
	    -DTB_NUM_LAYERS=$(call gate_param,NUM_LAYERS)" \
	    $(GATE_BLOCKS) $(GATE_CELL_MODELS) $(GATE_NETLIST) $(GATE_MACROS) $(abspath $(HARNESS_SRCS)) \
	    > $(GATE_DIR)/smoke/build.log 2>&1 \
	    || { tail -n 40 $(GATE_DIR)/smoke/build.log; echo "FAIL gate-smoke (build)"; exit 1; }

gate-smoke: $(GATE_SIM_BIN)
	@echo "[gate_smoke] running"
	@cd $(GATE_DIR)/smoke && $(abspath $(GATE_SIM_BIN)) +verilator+rand+reset+2 \
	    +test=smoke +seed=1 +verilator+seed+1 && echo "PASS gate_smoke" \
	    || { echo "FAIL gate_smoke"; exit 1; }

# Simulate from unknown values with the ASAP7 cell models, and check that
# every control output is known from reset on
gate-reset: $(GATE_NETLIST) $(GATE_MACROS) dv/gate/hmd_gate_reset_tb.v
	@test -n "$(GATE_CELLS)" || { echo "FAIL gate-reset: no ASAP7 cell models"; exit 1; }
	@mkdir -p $(GATE_DIR)/reset
	@echo "[gate_reset] compiling the netlist with the ASAP7 cell models"
	@$(IVERILOG) -g2012 -o $(GATE_DIR)/reset/sim.vvp -I $(RTL_INCDIR) -s hmd_gate_reset_tb \
	    dv/gate/hmd_gate_reset_tb.v $(GATE_NETLIST) $(GATE_MACROS) $(GATE_CELLS) \
	    > $(GATE_DIR)/reset/build.log 2>&1 \
	    || { tail -n 20 $(GATE_DIR)/reset/build.log; echo "FAIL gate_reset (build)"; exit 1; }
	@echo "[gate_reset] running"
	@$(VVP) -n $(GATE_DIR)/reset/sim.vvp | tee $(GATE_DIR)/reset/run.log
	@grep -q "^PASS gate_reset" $(GATE_DIR)/reset/run.log || { echo "FAIL gate_reset"; exit 1; }
