# =============================================================================
# synth.mk: full-size synthesis and timing of the shipped builds
# =============================================================================

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
# Defaults for the names that the Makefile also sets, so that this file can
# be included before or after its settings.
BUILD_DIR      ?= build
PYTHON         ?= python3
SHARED_F       ?= rtl/shared.f
SHARED_TOP     ?= zmb_shared_top
DEDICATED_F    ?= rtl/dedicated.f
DEDICATED_TOP  ?= zmb_dedicated_top
SCAN_REPAIR_F   ?= rtl/scan_repair.f
SCAN_REPAIR_TOP ?= zmb_scan_repair_top

SYNTH_PDK      ?= $(or $(PDK_ROOT),/opt/pdk)/ihp-sg13g2
SYNTH_CELLS     = $(SYNTH_PDK)/libs.ref/sg13g2_stdcell
SYNTH_LIBERTY   = $(SYNTH_CELLS)/lib/sg13g2_stdcell_slow_1p08V_125C.lib
SYNTH_CORNER    = slow (1.08 V, 125 C)
SYNTH_TECH_LEF  = $(SYNTH_CELLS)/lef/sg13g2_tech.lef
SYNTH_CELL_LEF  = $(SYNTH_CELLS)/lef/sg13g2_stdcell.lef
SYNTH_SDC      ?= syn/zmb.sdc
SYNTH_THREADS  ?= $(shell nproc 2>/dev/null || echo 1)
SYNTH_DIR       = $(BUILD_DIR)/synth

# The platform's own list of barred cells and its tie cells
SYNTH_DONT_USE := sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2
SYNTH_TIE_HIGH := sg13g2_tiehi L_HI
SYNTH_TIE_LOW  := sg13g2_tielo L_LO

# -----------------------------------------------------------------------------
# Synthesis of one build
# -----------------------------------------------------------------------------
# $(1) build name, $(2) variable of its file list, $(3) variable of its top.
# Both builds are shipped, so a missing file list fails the target.
# A constraint line that synthesis could not run fails the build, because
# synthesis only warns about it (SDC-nnn). The slack of the layout estimate
# is read from the FLOW-040 note, because the estimate report of a design
# with modules built apart times each module alone.
define SYNTH_BUILD
.PHONY: synth-$(1)
synth-$(1):
	@files='$$($(2))'; top='$$($(3))'; out='$$(SYNTH_DIR)/'"$$$$top"; \
	if [ ! -f "$$$$files" ]; then \
	  echo "synth: file list $$$$files of the $(1) build is missing" >&2; exit 1; \
	fi; \
	rm -rf "$$$$out"; mkdir -p "$$$$out"; \
	echo "synth: $(1) build, top $$$$top, $$(SYNTH_CORNER) corner"; \
	start=$$$$(date +%s%N); status=0; \
	gatesyn tools/synth.tcl top="$$$$top" files="$$$$files" sdc='$$(SYNTH_SDC)' \
	  liberty='$$(SYNTH_LIBERTY)' tech_lef='$$(SYNTH_TECH_LEF)' cell_lef='$$(SYNTH_CELL_LEF)' \
	  dont_use='$$(SYNTH_DONT_USE)' tie_high='$$(SYNTH_TIE_HIGH)' tie_low='$$(SYNTH_TIE_LOW)' \
	  reset=i_rst_n threads='$$(SYNTH_THREADS)' out="$$$$out" \
	  > "$$$$out/synth.log" 2>&1 || status=$$$$?; \
	end=$$$$(date +%s%N); \
	if [ $$$$status -ne 0 ]; then \
	  tail -n 30 "$$$$out/synth.log" >&2; \
	  echo "synth: synthesis of $$$$top failed (exit $$$$status), log in $$$$out/synth.log" >&2; exit 1; \
	fi; \
	if grep -E '\[SDC-[0-9]+\]' "$$$$out/synth.log" >&2; then \
	  echo "synth: constraint lines of $$(SYNTH_SDC) failed for $$$$top" >&2; exit 1; \
	fi; \
	estimate=$$$$(sed -n -E -e 's/.*\[FLOW-040\].* met with ([0-9.]+) ns to spare.*/\1/p' \
	  -e 's/.*\[FLOW-040\].* missed by ([0-9.]+) ns.*/-\1/p' "$$$$out/synth.log"); \
	if [ -z "$$$$estimate" ]; then \
	  echo "synth: no slack of the layout estimate in $$$$out/synth.log" >&2; exit 1; \
	fi; \
	$$(PYTHON) syn/synth_summary.py --top "$$$$top" --corner '$$(SYNTH_CORNER)' \
	  --results "$$$$out/results.rpt" --endpoints "$$$$out/setup_ends.rpt" \
	  --estimate-slack "$$$$estimate" \
	  --milliseconds $$$$(( (end - start) / 1000000 )) --output "$$$$out/summary.txt"
endef

$(eval $(call SYNTH_BUILD,shared,SHARED_F,SHARED_TOP))
$(eval $(call SYNTH_BUILD,dedicated,DEDICATED_F,DEDICATED_TOP))
$(eval $(call SYNTH_BUILD,scan_repair,SCAN_REPAIR_F,SCAN_REPAIR_TOP))

.PHONY: synth
synth: synth-shared synth-dedicated synth-scan_repair
