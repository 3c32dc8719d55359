# ============================================================================
# tools.mk : command lines of the simulator and synthesis lint
# ============================================================================

# ----------------------------------------------------------------------------
# Simulator
# ----------------------------------------------------------------------------
# Compiles and runs in one step. $(1) file-list options, $(2) C sources,
# $(3) seed, $(4) plusargs. Registers start from a seeded random state.
SIMULATOR_NAME    := poppy
SIMULATOR_VERSION := poppy --version
SIMULATOR_RUN      = poppy sim --timescale 1ns/1ps $(1) $(2) --top tb \
                     --seed $(3) -initreg random:$(3) $(4)

# ----------------------------------------------------------------------------
# Synthesis lint
# ----------------------------------------------------------------------------
# $(1) file list, $(2) top module (the canceller if empty), $(3) defines as
# -D options. Refuses latches, loops, undriven and multiply driven nets.
SYNTH_LINT_NAME    := gatesyn
SYNTH_LINT_VERSION := gatesyn --version
SYNTH_LINT          = gatesyn lint --top $(if $(2),$(2),cwk_vce) --rules chip --no-latches $(3) -f $(1)
