# =============================================================================
# gate.mk: builds and testbenches of the gate-level runs
# =============================================================================

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
# The layout's list of builds gives each build's top, file list and top
# parameters.
include pnr/builds.mk

# -----------------------------------------------------------------------------
# Testbenches
# -----------------------------------------------------------------------------
# Each testbench takes the top parameters of its build. The reset_x test
# starts the netlist from unknown state, holds reset and checks every control
# output after it. The other test is a short top-level run.
GATE_BENCH_shared    := tb_gate_shared
GATE_FILES_shared    := dv/gate/shared.f
GATE_TESTS_shared    := reset_x march

GATE_BENCH_dedicated := tb_gate_dedicated
GATE_FILES_dedicated := dv/gate/dedicated.f
GATE_TESTS_dedicated := reset_x element
