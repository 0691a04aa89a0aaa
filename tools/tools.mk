# ============================================================================
# tools.mk : commands of the team's simulator and implementation tools
# ============================================================================

# ----------------------------------------------------------------------------
# Simulator
# ----------------------------------------------------------------------------
SIM_LABEL          := poppy
SIM                := poppy sim
# A run ends at its 100th error. A fault that breaks reset otherwise fails an
# assertion in every cycle and writes a log of several gigabytes.
SIM_FLAGS          := --stop-after-errors 100
# Compiled benches are kept in the build folder and used again while the
# sources and options are unchanged. The path is absolute, because the mutant
# runs start the simulator inside their own copies of the tree.
SIM_CACHE          := --cache $(abspath $(BUILD))/sim_cache
SIM_RUN             = $(SIM) $(SIM_FLAGS) $(SIM_CACHE) -f {filelist} --top {top} --seed {seed}
SIM_RANDOM          = --two-state=random:{seed} --two-state-module {module}

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
LINTSYN            := gatesyn lint
LINTSYN_FLAGS      := --rules chip --no-latches --portable
LINTSYN_RUN         = $(LINTSYN) --top $(TOP) $(LINTSYN_FLAGS) -f $(RTL_LIST)

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
SYNTH              := gatesyn
SYNTH_SCRIPT       := tools/synth.tcl
SYNTH_THREADS      ?= $(JOBS)
SYNTH_STAGES        = $(SYN_DIR)/stages
SYNTH_RUN           = $(SYNTH) $(SYNTH_SCRIPT) $(TOP) $(SYN_LIST) $(SYN_SDC) $(SYN_NETLIST) \
                      $(SYNTH_THREADS) "$(SYN_DONT_USE)" $(SYNTH_STAGES) $(SYN_LIBS)

# ----------------------------------------------------------------------------
# Equivalence check
# ----------------------------------------------------------------------------
EQCHECK            := eqcheck
EQCHECK_SCRIPT     := tools/eqcheck.sh
EQCHECK_BUDGET_S   ?= 3600
EQCHECK_THREADS    ?= $(JOBS)
# Arguments: work folder, netlist
EQCHECK_RUN         = $(EQCHECK_SCRIPT) $(1) $(2) $(SYNTH_STAGES) $(SYN_LIST) $(TOP) clk rst_n \
                      $(EQCHECK_BUDGET_S) $(EQCHECK_THREADS) $(SYN_LIBS)

# ----------------------------------------------------------------------------
# Gate-level simulation
# ----------------------------------------------------------------------------
# The netlist carries no time unit, and the cell models run without their
# specify blocks, so the run is zero-delay.
GLS_SIM_FLAGS      := -nospecify --timescale 1ns/1ps
GLS_RUN             = $(SIM) $(SIM_FLAGS) $(GLS_SIM_FLAGS) -f $(GLS_LIST) --top $(GLS_TOP) \
                      --seed $(GLS_SEED)

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------
PNR_EXE            := $(shell command -v laypnr)
PNR_FLOW_VARS       = OPENROAD_EXE=$(PNR_EXE)
