# =============================================================================
# S14.eqy: encoder flush holding the token valid flag
# =============================================================================
# A flush sets out_valid_r, and the mutant keeps the old value instead. The
# flush fires only at END_POS with a literal bit held back, which happens only
# when the last image bit is a 1 after zeros. That cycle also raises
# out_valid_r. The flag falls only when its token is taken, which frees the
# slot and fires the flush in the same cycle, so the flag is already high
# whenever a flush fires.
#
# The run, literal and valid registers are left unmatched, with their next
# values and the nets between them. The whole loop then falls into one
# partition, where PDR has to find that a flush never meets out_valid_r low.
# o_bit_ready and o_done are bound into that partition, because as cut points
# they would let the position run past END_POS. The position counter stays
# matched and is amended into the loop from the gold side, and its own
# partition proves the two counters equal. Left unmatched, the counter pair
# took PDR 14 minutes at 864 bits and did not finish in 15 at 65,535.
# Every other partition closes by induction.
#
# CHAIN_BITS sets the width of the position counter and the values of
# LAST_POS and END_POS. Between sizes, only the run and literal state that the
# last bit can meet changes, and a fault can be equivalent at one size and
# not at another. The flush first occurs at 2 bits, a literal can fill on the
# last bit from 8, a whole literal can close before it from 9, the run limit
# can fall on the last bit from 256, and a full run can close before it from
# 257. The sets take both sides of each of these limits, with 864 as the
# reference size and 65,535 as the largest. END_POS is all ones at 1, 7, 255
# and 65,535, and a power of two at 2, 8 and 256.

[match zmb_repair_encoder]
gold-nomatch zeros_*
gold-nomatch lit_fill_*
gold-nomatch out_valid_*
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
