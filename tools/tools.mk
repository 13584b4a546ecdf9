# =============================================================================
# tools.mk : commands of the team's simulator and synthesis tool
# =============================================================================

# Simulator: compiles and runs at once, exits 1 on $error or a failed assertion.
# It takes several threads by default, and every make job is held to one. At
# --build-threads 1 a second thread still runs beside the simulation, busy for
# most of the run, so the cap is 0: the logs are the same and the CPU time
# drops by about a fifth.
SIM          ?= poppy
SIM_THREADS  ?= --threads 1 --build-threads 0
SIM_RUN       = $(SIM) sim $(SIM_THREADS)
SIM_SEED      = --seed
SIM_TOP       = --top
SIM_RAND_INIT = --two-state=random:$(1) --two-state-module $(2)

# Synthesis tool: structural checks of the whole design
SYNTH        ?= gatesyn
SYNTH_ELAB    = $(SYNTH) lint --rules chip --no-latches --portable --threads 1

TOOL_CHECK    = command -v $(SIM) >/dev/null && command -v $(SYNTH) >/dev/null

# Gate-level runs: cell timing off, since the netlist runs from X at zero delay
SIM_GATE      = -nospecify

# Equivalence of a netlist with its RTL, by gatesyn's reference and eqcheck
EQUIV_BLOCK   = $(HRM_ROOT)/tools/equiv.sh
