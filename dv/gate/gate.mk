# =============================================================================
# gate.mk: builds and testbenches of the gate-level runs
# =============================================================================

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
# The layout's list of builds gives each build's top, file list and top
# parameters. The same list is repeated below for a tree that lacks it.
-include pnr/builds.mk

ifndef PNR_BUILDS
PNR_BUILDS := shared dedicated

PNR_TOP_shared        := zmb_shared_top
PNR_FILES_shared      := rtl/shared.f
PNR_PARAMETERS_shared :=

PNR_TOP_dedicated        := zmb_dedicated_top
PNR_FILES_dedicated      := rtl/dedicated.f
PNR_PARAMETERS_dedicated := N_MACROS=1
endif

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
