# Gate-level checks

include dv/harness/harness.mk

IVERILOG ?= iverilog
VVP      ?= vvp

# Sizes
# GATE_SIZE is smallest (16 antennas, 2 layers, the smallest top the datapath
# supports) or reduced (16 antennas, 4 layers, as in rtl/hmd_reduced.f). The
# smallest top is the default. Its netlist has 2,573,457 cells and 80 memory
# macros. The gate-smoke build of it keeps every process near 1 GB or below,
# while Icarus Verilog needs about 10 kB a cell, about 25 GB, to compile it
# for gate-reset.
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
GATE_SIM_JOBS   ?= 3
GATE_SIM_GB     ?= 9
GATE_SIM_KB      = $(shell echo $$(( $(GATE_SIM_GB) * 1048576 / $(GATE_SIM_JOBS) )))
GATE_RESET_GB   ?= $(GATE_SIM_GB)
GATE_RESET_KB    = $(shell echo $$(( $(GATE_RESET_GB) * 1048576 )))
GATE_CELL_MODELS = $(BUILD_DIR)/gate/cells.v
GATE_SPLIT       = $(GATE_DIR)/split
GATE_PLAN        = $(GATE_SPLIT)/plan.json
GATE_TOP_ARGS    = $(GATE_DIR)/smoke/top.f
GATE_VFLAGS      = -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique
GATE_OPT         = OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O2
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

# Split the netlist into the modules that Verilator builds apart
# The netlist keeps its hierarchy, and every large or repeated module is a
# block of its own. Each block is verilated from a netlist file that holds
# only its own modules and compiled into a library (--lib-create), which the
# blocks and the top above it link in. Verilator's own --hierarchical mode is
# not used, because its first run and every block run read the whole netlist,
# which passes 9 GB at the smallest size.
$(GATE_PLAN): $(GATE_NETLIST) dv/gate/hier_blocks.py
	@$(PYTHON) dv/gate/hier_blocks.py --netlist $(GATE_NETLIST) --top $(TOP_MODULE) --dir $(GATE_SPLIT)

# The harness at the size of the netlist, without the bound checkers, which look
# inside the RTL units. The netlist is compiled at -O0, because its compile
# takes far longer than the short run. The build runs GATE_SIM_JOBS blocks or
# compiles at a time, each held below its share of GATE_SIM_GB, so a build
# that outgrows it fails instead of pushing the machine out of memory.
$(GATE_SIM_BIN): $(GATE_PLAN) $(GATE_CELL_MODELS) $(GATE_MACROS) dv/gate/build_blocks.py $(HARNESS_SRCS) $(HARNESS_HDRS)
	@mkdir -p $(GATE_SIM_OBJ)
	@rm -f $@
	@$(PYTHON) dv/gate/build_blocks.py --plan $(GATE_PLAN) --obj $(GATE_DIR)/smoke/blocks \
	    --verilator $(VERILATOR) --vflags "$(GATE_VFLAGS)" --makeflags "$(GATE_OPT) VK_GLOBAL_OBJS=" \
	    --jobs $(GATE_SIM_JOBS) --mem-gb $(GATE_SIM_GB) --top-args $(GATE_TOP_ARGS) \
	    $(GATE_CELL_MODELS) $(GATE_MACROS) || { echo "FAIL gate-smoke (block build)"; exit 1; }
	@echo "[gate] building the harness on the netlist"
	@ulimit -v $(GATE_SIM_KB) && /usr/bin/time -f "[gate] top: built in %e s, peak %M kB" -o $(GATE_DIR)/smoke/top.time \
	    $(VERILATOR) --cc --exe --build -j $(GATE_SIM_JOBS) $(GATE_VFLAGS) -Mdir $(GATE_SIM_OBJ) -o hmd_top_gate_tb \
	    --top-module $(TOP_MODULE) $(addprefix -MAKEFLAGS ,$(GATE_OPT)) \
	    -CFLAGS "-std=c++17 -I$(abspath $(HMD_MODEL_DIR)) \
	    -DTB_NUM_ANT=$(call gate_param,NUM_ANT) \
	    -DTB_NUM_LAYERS=$(call gate_param,NUM_LAYERS)" \
	    -f $(GATE_TOP_ARGS) $(GATE_CELL_MODELS) $(GATE_MACROS) $(abspath $(HARNESS_SRCS)) \
	    > $(GATE_DIR)/smoke/build.log 2>&1 \
	    || { tail -n 40 $(GATE_DIR)/smoke/build.log; echo "FAIL gate-smoke (build)"; exit 1; }
	@cat $(GATE_DIR)/smoke/top.time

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
	@echo "[gate_reset] compiling the netlist with the ASAP7 cell models, held below $(GATE_RESET_GB) GB"
	@ulimit -v $(GATE_RESET_KB) && /usr/bin/time -f "[gate_reset] compiled in %e s, peak %M kB" \
	    -o $(GATE_DIR)/reset/build.time $(IVERILOG) -g2012 -o $(GATE_DIR)/reset/sim.vvp -I $(RTL_INCDIR) \
	    -s hmd_gate_reset_tb dv/gate/hmd_gate_reset_tb.v $(GATE_NETLIST) $(GATE_MACROS) $(GATE_CELLS) \
	    > $(GATE_DIR)/reset/build.log 2>&1 \
	    || { tail -n 20 $(GATE_DIR)/reset/build.log; cat $(GATE_DIR)/reset/build.time; \
	         echo "FAIL gate_reset (build)"; exit 1; }
	@cat $(GATE_DIR)/reset/build.time
	@echo "[gate_reset] running"
	@ulimit -v $(GATE_RESET_KB) && $(VVP) -n $(GATE_DIR)/reset/sim.vvp | tee $(GATE_DIR)/reset/run.log
	@grep -q "^PASS gate_reset" $(GATE_DIR)/reset/run.log || { echo "FAIL gate_reset"; exit 1; }

include dv/gate/unit.mk
