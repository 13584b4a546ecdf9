# =============================================================================
# synth.mk : synthesis and timing runs by gatesyn
# =============================================================================

# One block a run: output folder, block name, top, file list, constraints,
# then NAME=VALUE parameters of the top. SYNTH_MEMORY_LIMIT (bits) lets an
# array that is not behind a RAM wrapper be built from registers, and
# SYNTH_EFFORT (low, medium, high, max) sets the effort. SYNTH_THREADS is
# the thread count of one run.
SYNTH_MEMORY_LIMIT ?=
SYNTH_EFFORT       ?= high
SYNTH_STAGES       ?=
SYNTH_THREADS      ?= 2
SYNTH_BLOCK         = SYNTH=$(SYNTH) SYNTH_MEMORY_LIMIT=$(SYNTH_MEMORY_LIMIT) \
                      SYNTH_EFFORT=$(SYNTH_EFFORT) SYNTH_STAGES=$(SYNTH_STAGES) \
                      SYNTH_THREADS=$(SYNTH_THREADS) $(HRM_ROOT)/tools/synth.sh

# Columns of the summary lines that the runs write
SYNTH_HEADER = block            top                  cells registers macros       area   time  slack (ps), worst path by the estimate
