# =============================================================================
# Makefile: lint, tests, elaboration check, mutants and synthesis
# =============================================================================

include tools/tools.mk

SHELL         := bash
.SHELLFLAGS   := -eu -o pipefail -c
.DEFAULT_GOAL := help

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
BUILD_DIR      := build
PYTHON         ?= python3
JOBS           ?= $(shell nproc 2>/dev/null || echo 1)
TEST_TIMEOUT   ?= 600
MUTANT_TIMEOUT ?= 300
TESTS          ?=
MUTANT_SEED    ?= 1
MUTANT_COUNT   ?= 30
MUTANT_KIND    ?=
UNITS          ?=
MUTANT_TESTS   ?=
MUTANT_TABLE   ?=
MUTANT_PREFIX  ?=
MUTANT_SHUF    ?=
SOAK_FIRST     ?= 1000
SOAK_SEEDS     ?= 40
SOAK_TIMEOUT   ?= 1800
SOAK_TESTS     ?= ^(top_|soak_|dedicated_(ahb_traffic|halt_|system_port|ram_program_rinit|random_))

LINT_WAIVERS   := rtl/lint_waivers.vlt

# Shipped builds
SHARED_F       := rtl/shared.f
SHARED_TOP     := zmb_shared_top
DEDICATED_F    := rtl/dedicated.f
DEDICATED_TOP  := zmb_dedicated_top
SCAN_REPAIR_F   := rtl/scan_repair.f
SCAN_REPAIR_TOP := zmb_scan_repair_top

export PYTHONDONTWRITEBYTECODE := 1

# The test scripts take the simulator command from the environment
export SIM
export SIM_RUN
export SIM_BUILD
export SIM_CHECK_EXIT
export SIM_RANDOM_INIT

# Full-size synthesis, run outside CI
include tools/synth.mk

# Layout of the builds at two corners, run outside CI
include tools/pnr.mk

# Equivalence and gate-level runs of the layout netlists, outside CI
include dv/gate/gate.mk
include tools/signoff.mk

# Formal proofs of the units at small sizes
include formal/formal.mk

# Line and branch coverage
include tools/coverage.mk

.PHONY: help lint test sw-check elab mutants mutants-proofs mutants-draw mutants-draw-more clean

# -----------------------------------------------------------------------------
# Help
# -----------------------------------------------------------------------------
help:
	@echo "make lint          lint every shipped build (fails on any warning)"
	@echo "make test          run every registered test, $(JOBS) at a time"
	@echo "make test TESTS=re run the tests whose name matches re"
	@echo "make sw-check      build the register driver as C and C++ (part of make test)"
	@echo "make elab          synthesis elaboration check of every shipped build"
	@echo "make mutants       run the mutant table rows of the enabled units"
	@echo "make mutants-proofs equivalence proofs of the waived and proved mutant rows only"
	@echo "make mutants-draw UNITS='a b' [MUTANT_TESTS='a=test']"
	@echo "                   draw mutant rows for units not yet drawn; MUTANT_TABLE,"
	@echo "                   MUTANT_PREFIX and MUTANT_SHUF=1 start a table drawn by shuf"
	@echo "make mutants-draw-more UNITS='a b' MUTANT_COUNT=n [MUTANT_KIND=control]"
	@echo "                   add rows over units already drawn, lines picked by shuf"
	@echo "make synth         synthesis and timing of every shipped build (not in CI)"
	@echo "make pnr           layout of every build at both corners and its checks (not in CI)"
	@echo "make pnr-layout    synthesis and layout of every build; pnr-layout-BUILD for one"
	@echo "make pnr-report    figures and pass criteria of the layouts"
	@echo "make pnr-equiv     equivalence of the synthesized and routed netlists (not in CI)"
	@echo "make pnr-gate      gate-level tests of the synthesized and routed netlists (not in CI)"
	@echo "make formal        formal proofs of the units at small sizes"
	@echo "make coverage      line and branch coverage of the RTL, cover points, exclusion check"
	@echo "make model         protocol models, needs the rumur package (not in CI)"
	@echo "make campaign      both fault campaigns (not in CI): campaign-flash on the dedicated"
	@echo "                   build, campaign-repair on the scan and repair top"
	@echo "make soak          random top-level tests on SOAK_SEEDS new seeds from SOAK_FIRST (not in CI)"
	@echo "make clean         remove $(BUILD_DIR)/"

# -----------------------------------------------------------------------------
# Lint and elaboration per shipped build
# -----------------------------------------------------------------------------
# Both builds are shipped, so a missing file list fails every target that
# reads it instead of skipping the build.
$(SHARED_F) $(DEDICATED_F) $(SCAN_REPAIR_F):
	@echo "file list $@ of a shipped build is missing" >&2
	@exit 1

# $(1) build name, $(2) file list, $(3) top module
define SHIPPED_BUILD
.PHONY: lint-$(1) elab-$(1)
lint-$(1): $(2)
	@echo "lint: $(1) build, top $(3)"
	$$(call LINT_VERILATOR,$(3),$(2),$(LINT_WAIVERS))
	$$(call LINT_SLANG,$(3),$(2))
	@echo "lint: $(1) build clean"

elab-$(1): $(2)
	@mkdir -p $(BUILD_DIR)/elab
	@echo "elab: $(1) build, top $(3)"
	@$$(call ELAB_CHECK,$(3),$(2),$(BUILD_DIR)/elab/$(1).log)
	@echo "elab: $(1) build clean"
endef

$(eval $(call SHIPPED_BUILD,shared,$(SHARED_F),$(SHARED_TOP)))
$(eval $(call SHIPPED_BUILD,dedicated,$(DEDICATED_F),$(DEDICATED_TOP)))
$(eval $(call SHIPPED_BUILD,scan_repair,$(SCAN_REPAIR_F),$(SCAN_REPAIR_TOP)))

lint: lint-shared lint-dedicated lint-scan_repair

elab: elab-shared elab-dedicated elab-scan_repair

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test: sw-check
	$(PYTHON) dv/scripts/run_tests.py --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
	  --log-dir $(BUILD_DIR)/test $(if $(TESTS),--filter '$(TESTS)')

# -----------------------------------------------------------------------------
# Register headers
# -----------------------------------------------------------------------------
# The driver of the top-level driver test includes both headers and expands
# every macro, so it is built as C and as C++ with warnings as errors. The
# scan and repair header's test program is built the same way and run.
SW_CHECK_SOURCE := dv/tb/tb_driver.c
SW_CHECK_FLAGS  := -O2 -Wall -Wextra -Werror -pedantic
SW_HEADER_TEST  := dv/unit/sn_reg_node/header_check.c

sw-check:
	@mkdir -p $(BUILD_DIR)/sw
	$(CC) -std=c99 $(SW_CHECK_FLAGS) -c $(SW_CHECK_SOURCE) -o $(BUILD_DIR)/sw/driver_c99.o
	$(CXX) -std=c++11 $(SW_CHECK_FLAGS) -x c++ -c $(SW_CHECK_SOURCE) -o $(BUILD_DIR)/sw/driver_cxx.o
	$(CC) -std=c99 $(SW_CHECK_FLAGS) $(SW_HEADER_TEST) -o $(BUILD_DIR)/sw/header_check_c99
	$(CXX) -std=c++11 $(SW_CHECK_FLAGS) -x c++ $(SW_HEADER_TEST) -o $(BUILD_DIR)/sw/header_check_cxx
	$(BUILD_DIR)/sw/header_check_c99
	$(BUILD_DIR)/sw/header_check_cxx

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
mutants:
	$(PYTHON) dv/mutants/run_mutants.py --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT) \
	  --log-dir $(BUILD_DIR)/mutants

# Also run by make mutants, which accepts a waiver only with its proof passed
mutants-proofs:
	$(PYTHON) dv/mutants/prove_waivers.py --jobs $(JOBS) --log-dir $(BUILD_DIR)/mutants/proofs

# Drawn once per unit, then committed. The script refuses to redraw a unit.
mutants-draw:
	@test -n "$(UNITS)" || { echo "name the units: make mutants-draw UNITS='unit ...'" >&2; exit 1; }
	$(PYTHON) dv/mutants/draw_mutants.py --seed $(MUTANT_SEED) --count $(MUTANT_COUNT) \
	  $(if $(MUTANT_TABLE),--table $(MUTANT_TABLE)) $(if $(MUTANT_PREFIX),--prefix $(MUTANT_PREFIX)) \
	  $(if $(MUTANT_SHUF),--shuf) $(addprefix --test ,$(MUTANT_TESTS)) $(UNITS)

# A later draw appends rows and leaves every earlier row as it is. Its lines
# and faults are picked by shuf from a byte stream made from the seed.
mutants-draw-more:
	@test -n "$(UNITS)" || { echo "name the units: make mutants-draw-more UNITS='unit ...'" >&2; exit 1; }
	$(PYTHON) dv/mutants/draw_mutants.py --later --seed $(MUTANT_SEED) --count $(MUTANT_COUNT) \
	  $(if $(MUTANT_KIND),--kind $(MUTANT_KIND)) $(addprefix --test ,$(MUTANT_TESTS)) $(UNITS)

# -----------------------------------------------------------------------------
# Clean
# -----------------------------------------------------------------------------
# -----------------------------------------------------------------------------
# Outside CI: protocol models, the full fault campaign and the soak
# -----------------------------------------------------------------------------
.PHONY: model campaign campaign-flash campaign-repair soak
model:
	dv/protocol/run_models.sh $(BUILD_DIR)/model

campaign: campaign-flash campaign-repair

campaign-flash:
	$(PYTHON) dv/campaign/run_campaign.py --jobs $(JOBS) --log-dir $(BUILD_DIR)/campaign

# 1,000 single faults of the fuses and SRAMs through the scan and repair top
campaign-repair:
	$(PYTHON) dv/campaign/repair_campaign/run_repair_campaign.py --jobs $(JOBS) \
	  --log-dir $(BUILD_DIR)/repair_campaign

# The registered random tests and dv/soak/soak.list on a range of new seeds.
# The seeds of the test lists stay as they are.
soak:
	$(PYTHON) dv/scripts/run_tests.py --jobs $(JOBS) --timeout $(SOAK_TIMEOUT) \
	  --log-dir $(BUILD_DIR)/soak --lists dv/tb/tests.list dv/tb_dedicated/tests.list \
	  dv/soak/soak.list --filter '$(SOAK_TESTS)' --seeds $(SOAK_FIRST):$(SOAK_SEEDS)

clean:
	rm -rf $(BUILD_DIR)
