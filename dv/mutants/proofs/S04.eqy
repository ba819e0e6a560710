# =============================================================================
# S04.eqy: idle margin of the register-port fuse request
# =============================================================================
# The register file's own margin output differs while its request is low, so
# the proof is taken at the repair controller, whose request mux passes that
# margin only with the request. The front end reads the controller flat.
#
# The request and margin nets between the register file and the mux are left
# unmatched. Cut there, the request and the read state would be free apart,
# and the output partition would fail on a pair that no state gives. Unmatched,
# the partition reaches back to the read state and command registers.
# Every register stays matched, so each partition closes in one step.
#
# CHAIN_BITS and FUSE_BITS set only constants and counter widths below the
# controller, and no generate block depends on them. The read state decode,
# the mux and the faulty line are the same logic at every size, and a proof
# with every register matched needs no reachable-state argument that a size
# could break. The smallest formal size, the reference size and the largest
# size the specification allows are therefore proved.

[script]
flatten

[match *]
gold-nomatch u_regs.o_req_valid
gold-nomatch u_regs.o_req_margin
gold-nomatch read_valid
gold-nomatch read_margin

[strategy induction]
use sat
depth 1
