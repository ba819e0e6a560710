# =============================================================================
# formal.mk: property proofs of the units at small sizes
# =============================================================================

FORMAL_DIR     := $(BUILD_DIR)/formal
FORMAL_TIMEOUT ?= 420
FORMAL_JOBS    ?=
FORMAL_RTL     := $(wildcard rtl/zmb_*.sv)

.PHONY: formal

# make formal [FORMAL_JOBS='op_queue fail_log']
formal:
	$(PYTHON) formal/run_formal.py --jobs $(JOBS) --timeout $(FORMAL_TIMEOUT) \
	  --build-dir $(FORMAL_DIR) $(addprefix --job ,$(FORMAL_JOBS)) --rtl $(FORMAL_RTL)
