# =============================================================================
# S19.eqy: encoder flush holding the run length
# =============================================================================
# A flush of a pending run clears zeros_r, and the mutant keeps it instead.
# That branch is never taken. The last image bit always closes the run it
# meets, because a 0 sends the run with one more zero and a 1 sends it and
# holds back a one-bit literal. zeros_r is therefore 0 whenever position_r
# reaches END_POS, and a flush only ever sends the held literal.
#
# The run and literal registers are left unmatched, with their next values
# and the nets between them. The loop then falls into one partition, where
# PDR has to find that zeros_r is 0 at END_POS. The argument does not depend
# on the token slot, so out_valid_r stays matched and enters as a cut input.
# o_bit_ready and o_done are bound into the loop partition, because as cut
# points they would let the position run past END_POS. The position counter
# stays matched and is amended into the loop from the gold side, and its own
# partition proves the two counters equal. Left unmatched, the counter pair
# made the proof at 864 bits take 213 seconds instead of 18.
# Every other partition closes by induction.
#
# CHAIN_BITS sets the width of the position counter and the values of
# LAST_POS and END_POS. Between sizes, only the run and literal state that the
# last bit can meet changes, and a fault can be equivalent at one size and
# not at another. A run can meet a closing 1 on the last bit from 2 bits, a
# literal can fill on the last bit from 8, a whole literal can close before
# it from 9, the run limit can fall on the last bit from 256, and a full run
# can close before it from 257. The sets take both sides of each of these
# limits, with 864 as the reference size and 65,535 as the largest. END_POS is
# all ones at 1, 7, 255 and 65,535, and a power of two at 2, 8 and 256.

[match zmb_repair_encoder]
gold-nomatch zeros_*
gold-nomatch lit_fill_*
gold-nomatch take
gold-nomatch last
gold-nomatch slot_free
gold-nomatch token_taken
gold-nomatch flush

[collect zmb_repair_encoder]
bind o_bit_ready
bind o_done

[partition zmb_repair_encoder]
amend position_r
name token_loop o_bit_ready

[strategy induction]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
