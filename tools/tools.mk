# ============================================================================
# tools.mk : team tool commands and options for the Makefile
# ============================================================================

# ----------------------------------------------------------------------------
# Simulator
# ----------------------------------------------------------------------------
# The test runner fills in {sources}, {top} and {seed}. One thread a run,
# because the runner already starts one simulation per core.
SIM                := poppy
SIM_FLAGS          := sim --threads 1
SIM_COMMAND        := $(SIM) $(SIM_FLAGS) {sources} --top {top} --seed {seed}
SIM_RANDOM_STATE   := --two-state=random:{seed} --two-state-module {module}
SIM_BUILD_ONLY     := --lint-only
SIM_ERROR_PATTERN  := ^(ERROR|FATAL):

# Compiled designs kept in {cache}, one per source set. A source that has
# changed since is compiled again. Up to about 700 MB a source set.
SIM_CACHE          := --cache {cache}

export EBL_SIM               = $(SIM_COMMAND)
export EBL_SIM_RANDOM_STATE  = $(SIM_RANDOM_STATE)
export EBL_SIM_BUILD_ONLY    = $(SIM_BUILD_ONLY)
export EBL_SIM_ERROR_PATTERN = $(SIM_ERROR_PATTERN)
export EBL_SIM_CACHE         = $(SIM_CACHE)

# ----------------------------------------------------------------------------
# Synthesis lint
# ----------------------------------------------------------------------------
# Called as: $(ELAB_CHECK) --top TOP --filelist F --record JSON [--blackbox M]
ELAB_CHECK         := $(PYTHON) tools/elab_check.py

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# Called as: $(SYNTH_UNIT) --top TOP --filelist F --sdc SDC --out DIR, and
# $(SYNTH_UNIT) --table DIR TOPS for the summary. The cells and defines
# reach synth.tcl through the environment.
SYNTH_UNIT         := $(PYTHON) tools/synth_unit.py
SYNTH_THREADS      ?= 2

export SYNTH_LIBS        = $(SYNTH_STD_LIBS)
export SYNTH_MACRO_LIBS  = $(SYNTH_MACROS:%=$(SYNTH_LIB_DIR)/%.lib)
export SYNTH_LEFS        = $(SYNTH_TECH_LEFS) $(SYNTH_MACROS:%=$(PLATFORM_DIR)/lef/%.lef)
export SYNTH_DONT_USE    = $(SYNTH_DONT_USE_CELLS)
export SYNTH_DEFINES     = $(SYNTH_RTL_DEFINES)
export SYNTH_THREADS
export SYNTH_EFFORT      ?= medium

# The whole block misses the clock by a few picoseconds at the default
# effort. It is built at high effort, which keeps the better of two builds
# and takes about five times as long, so its limit is longer.
$(SYNTH_WHOLE:%=build/synth/%.result): export SYNTH_EFFORT = high
$(SYNTH_WHOLE:%=build/synth/%.result): SYNTH_LIMIT_S = 7200

# ----------------------------------------------------------------------------
# Versions
# ----------------------------------------------------------------------------
TOOL_VERSIONS      := poppy --version; gatesyn --version; eqcheck --version; laypnr --version

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------
# Called as: $(PNR_RUN) synth|layout|equiv|gate [options]; see pnr_run.py.
# The flow runs on laypnr in place of openroad.
PNR_RUN            := $(PYTHON) tools/pnr_run.py
export PLATFORM_DIR

# Clock tree options of laypnr, given to the flow as CTS_ARGS. Ports are
# timed against the ideal clock, so every flop that an input feeds is padded
# for hold by its own latency. The limit on skew keeps the tree balanced, so
# that padding shared by several flops costs none of them setup time.
PNR_CTS_ARGS       ?= -max_skew 40
export PNR_CTS_ARGS
