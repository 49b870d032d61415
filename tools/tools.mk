# EDA tool commands. Only this folder names the synthesis, simulation,
# layout and equivalence tools; the rest of the project uses these variables.

SYNTH        ?= gatesyn
SIM          ?= poppy
ROUTER       ?= laypnr
EQUIV        ?= eqcheck

# Simulator: run a SystemVerilog testbench, or build a C++ harness with
# Verilator's options (one harness serves both simulators)
SIM_RUN      := $(SIM) sim
SIM_VERILATE := $(SIM) verilate

# Extra options of the simulator's Verilator-compatible build, which is two-state like
# Verilator: the runner's --x-initial unique and +verilator+rand+reset+2 give its random start
SIM_VERILATE_FLAGS :=

# Synthesis lint: $(ELAB) TOP FILE_LIST MACRO_LIST OUTPUT_DIR
ELAB         := tools/elab.sh

# Synthesis and timing: $(SYNTH_SCRIPT) TOP FILE_LIST SDC OUTPUT_DIR
SYNTH_SCRIPT := tools/synth.sh

# Simulator: compile and run a SystemVerilog testbench in one step, four-state; SIM_DUT
# names a module that starts from a random state of the run's seed
SIM_SV       := tools/sim_sv.sh

# Layout of the units of a layout list: $(PNR_SCRIPT) LAYOUT_LIST OUTPUT_DIR [NAME..]
PNR_SCRIPT   := tools/pnr.sh

# Gate-level tests of the synthesized netlist: $(GATE_SCRIPT) NETLIST OUTPUT_DIR TEST
GATE_SCRIPT  := tools/gate.sh
