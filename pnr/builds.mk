# =============================================================================
# builds.mk: builds taken through layout
# =============================================================================

# Each build names its top, its file list and the top parameters that differ
# from the shipped defaults, as NAME=VALUE words. The shared build is laid out
# at full size. At full size the dedicated build is past the 40,000 cells at
# which a block is laid out reduced, so it keeps one macro port and the full
# macro geometry. Every unit is present, and only the per-macro wrappers and
# links are fewer.
PNR_BUILDS := shared dedicated

PNR_TOP_shared        := zmb_shared_top
PNR_FILES_shared      := rtl/shared.f
PNR_PARAMETERS_shared :=

PNR_TOP_dedicated        := zmb_dedicated_top
PNR_FILES_dedicated      := rtl/dedicated.f
PNR_PARAMETERS_dedicated := N_MACROS=1

# Every build is signed off at the specification's clock
PNR_CLOCK_MHZ := 64
