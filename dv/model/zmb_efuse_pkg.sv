// =============================================================================
// zmb_efuse_pkg.sv: fault kinds of the eFuse macro model
// =============================================================================

package zmb_efuse_pkg;

  typedef enum int {
    NO_FAULT,
    PRE_BLOWN,
    UNBLOWABLE,
    WEAK,
    MARGIN_WEAK,
    FLAKY
  } fuse_fault_e;

endpackage
