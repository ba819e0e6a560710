# =============================================================================
# tools.mk: command lines of the simulator, lint and synthesis
# =============================================================================

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------
# SIM is the plain command for scripts that add their own file list, top and
# seed. The runner fills in {files}, {top}, {seed} and {plusargs} of SIM_RUN.
# Tests run in parallel, one per core, so each simulation keeps to one thread.
SIM       := poppy sim --timescale 1ns/1ps
SIM_RUN   := $(SIM) --threads 1 --build-threads 1 -f {files} --top {top} --seed {seed} {plusargs}

# Exit code of a run in which an assertion failed or $error was called
SIM_CHECK_EXIT := 1

# Random start state of one module and all below it. The runner adds this to
# SIM_RUN for a test that asks for it, with {dut} and {seed} filled in.
SIM_RANDOM_INIT := --two-state=random:{seed} --two-state-module {dut}

# Compile only, to tell a mutant that does not build from one that fails
SIM_BUILD := $(SIM) --lint-only --threads 1 --build-threads 1 -f {files} --top {top} --seed {seed}

# -----------------------------------------------------------------------------
# RTL lint
# -----------------------------------------------------------------------------
# $(1) top module, $(2) file list, $(3) waiver file
LINT_VERILATOR = verilator --lint-only --quiet -Wall -Irtl --top-module $(1) $(3) -f $(2)
LINT_SLANG     = slang --quiet -Werror --top $(1) -f $(2)

# -----------------------------------------------------------------------------
# Elaboration check by synthesis
# -----------------------------------------------------------------------------
# $(1) top module, $(2) file list, $(3) log. Chip rules refuse undriven nets,
# several drivers and combinational loops, and the latch option refuses
# latches. The portable read applies the same rules to logic that drives no
# output. A warning fails the check too, because some findings are only
# warned about.
ELAB_CHECK = status=0; \
  gatesyn lint --top $(1) --rules chip --no-latches --portable -f $(2) > $(3) 2>&1 || status=$$?; \
  cat $(3); \
  if [ $$status -ne 0 ]; then exit $$status; fi; \
  if grep -q -E '^(Warning|ERROR)' $(3); then echo "elab: findings in $(3)" >&2; exit 1; fi

# -----------------------------------------------------------------------------
# Versions
# -----------------------------------------------------------------------------
TOOL_VERSIONS := poppy --version; gatesyn --version; laypnr --version; eqcheck --version; verilator --version; slang --version
TOOL_COMMANDS := poppy gatesyn verilator slang
