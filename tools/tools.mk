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

export EBL_SIM               = $(SIM_COMMAND)
export EBL_SIM_RANDOM_STATE  = $(SIM_RANDOM_STATE)
export EBL_SIM_BUILD_ONLY    = $(SIM_BUILD_ONLY)
export EBL_SIM_ERROR_PATTERN = $(SIM_ERROR_PATTERN)

# ----------------------------------------------------------------------------
# Synthesis lint
# ----------------------------------------------------------------------------
# Called as: $(ELAB_CHECK) --top TOP --filelist F --record JSON [--blackbox M]
ELAB_CHECK         := $(PYTHON) tools/elab_check.py

# ----------------------------------------------------------------------------
# Versions
# ----------------------------------------------------------------------------
TOOL_VERSIONS      := poppy --version; gatesyn --version; eqcheck --version; laypnr --version
