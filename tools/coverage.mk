# =============================================================================
# coverage.mk: line, branch and cover point coverage under Verilator
# =============================================================================

# -----------------------------------------------------------------------------
# Command lines
# -----------------------------------------------------------------------------
# The script fills in {files}, {top}, {dir}, {jobs}, {opt}, {binary}, {seed},
# {data} and {plusargs}, and calls verilator_coverage itself. Testbench
# warnings do not stop a build, because the RTL is linted on its own by make
# lint. dv/coverage.vlt keeps line and branch points to the RTL, and user
# coverage counts the cover statements that the cover point list names. The
# time unit is set as in the simulator of record, because Verilator's own
# default of 1 ps makes every logged time 1,000 times shorter.
COVERAGE_LIMIT   ?= 90
COVERAGE_TIMEOUT ?= 900

# Blocks whose RTL is also reported and held to the limit on its own, as
# name=file list
COVERAGE_BLOCKS  ?= scan_repair=rtl/scan_repair.f

# C++ optimization of each build. At -O0 the testbenches build several times
# faster but run four to five times slower, so the testbenches whose tests run
# for minutes are built at -O1.
COVERAGE_OPT     ?= -O0
COVERAGE_OPT_FOR ?= tb_campaign=-O1 tb_dedicated_campaign=-O1 tb_dedicated_top=-O1 \
                    tb_dedicated_tacc4=-O1 tb_controller_top=-O1 tb_result_diag=-O1 \
                    tb_repair_codec_flush=-O1

# Solver of randomize() in the coverage builds. Verilator hands every call with
# constraints to an external solver, and Yices answers the testbench's calls
# several times faster than Z3, the default.
VERILATOR_SOLVER ?= yices-smt2 --incremental
export VERILATOR_SOLVER

COVERAGE_BUILD := verilator --binary --timing --timescale 1ns/1ps --assert --coverage-line --coverage-user \
  -Wno-fatal -Wno-lint -Wno-style \
  -MAKEFLAGS "OPT_FAST={opt} OPT_SLOW={opt} OPT_GLOBAL={opt}" \
  dv/coverage.vlt -f {files} --top-module {top} --Mdir {dir} -j {jobs} -o sim
COVERAGE_RUN   := {binary} +verilator+seed+{seed} +verilator+coverage+file+{data} {plusargs}

export COVERAGE_BUILD
export COVERAGE_RUN

# -----------------------------------------------------------------------------
# Target
# -----------------------------------------------------------------------------
.PHONY: coverage

# The exclusion check builds the RTL once more with its coverage pragmas
# blanked and requires no hit on any point that they hide. It runs the tests
# of the unit testbench of each unit that holds an exclusion, because a second
# pass over every test would double the run time. COVERAGE_CHECK=all runs it
# over every test instead.
COVERAGE_CHECK   ?= units

coverage:
	$(PYTHON) dv/scripts/coverage.py --jobs $(JOBS) --timeout $(COVERAGE_TIMEOUT) \
	  --limit $(COVERAGE_LIMIT) --out-dir $(BUILD_DIR)/coverage \
	  --opt=$(COVERAGE_OPT) --opt-for $(COVERAGE_OPT_FOR) $(if $(TESTS),--filter '$(TESTS)') \
	  --check-scope $(COVERAGE_CHECK) --block $(COVERAGE_BLOCKS)
