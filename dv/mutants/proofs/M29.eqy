# =============================================================================
# M29.eqy: link reset counter of the controller counting up
# =============================================================================
# The counter holds other values in the mutant, so it is left unmatched, and
# so is the link state that reads it. Both copies of each then fall into the
# partitions of the link outputs, where PDR has to find that the two counts
# stay tied (the mutant's is 2 minus the design's, modulo 4, in link reset).
# Every other partition closes by induction, which is far quicker.

[match zmb_controller]
gold-nomatch reset_count_r
gold-nomatch link_state_r

[strategy induction]
use sat
depth 3

[strategy pdr]
use sby
engine abc pdr
