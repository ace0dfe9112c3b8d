# Tool commands

SIMULATOR := poppy
SYNTHESIS := gatesyn
ROUTER := laypnr
EQUIVALENCE := eqcheck

# Simulation hook used by dv/run_tests.py
CHD_SIM_RUN := $(abspath tools/sim_run.sh)
export CHD_SIM_RUN

# Elaboration check: no latch, loop, undriven or multiply driven net
ELAB_CHECK = $(SYNTHESIS) lint --top chd_top --rules chip --no-latches \
  $(addprefix --ours ,$(wildcard dv/macros/*.sv)) -F rtl/chd_top.f -G SymbolsPerBeat=

TOOL_VERSIONS = $(SIMULATOR) --version; $(SYNTHESIS) --version; $(ROUTER) -version; $(EQUIVALENCE) --version

# Synthesis of one unit: top module, symbols per beat, output folder
SYNTH_UNIT = bash tools/synth.sh

# Reset check of one netlist: testbench, netlist, build folder
GATE_SIM = bash tools/gate_sim.sh

# Top-level test on the unit netlists: test folder, netlist folder, size, hierarchy, build folder
GATE_TOP = bash tools/gate_top.sh

# Layout of one unit: unit name, symbols per beat, build folder
PNR_THREADS ?= 4
PNR_UNIT = NUM_CORES=$(PNR_THREADS) bash tools/pnr.sh
