..
   ============================================================================
   flash_model.rst: embedded NOR flash macro model for the testbenches
   ============================================================================

=========================
Flash macro model
=========================

1 Cell array
============

The flash macro is a testbench model (``zmb_flash_model`` with the package
``zmb_flash_pkg``) behind the digital pins of the macro port. It keeps one
integer threshold level per cell and derives every read from it, so program,
erase, disturb and over-erase act on the same state that the engine reads.
The array has 2^SECTOR_BITS sectors of 2^ROW_BITS rows (word lines) of
2^COL_BITS words of 72 cells. A cell shares its word line with every cell of
its row and its bit line with the same bit of the same column in the other
rows of its sector. The whole array is erased at time 0.

Words are stored only once they are written, so a full-size macro
(64 sectors of 128 rows of 16 words) costs memory in proportion to the words
that a test touches. A word that an erase returns to the erased level with no
fault on it is dropped again.

The threshold levels below are fixed. They are integers without a physical
unit.

================== ===== ===============================================
Level              Value Meaning
================== ===== ===============================================
VT_ERASED          20    Erase floor of a healthy cell
VT_PROGRAMMED      80    Erased cell after one full program width
VT_MAX             90    Program saturation
================== ===== ===============================================

2 Read references
=================

Each margin compares the threshold with its own reference. The table gives
the value that a bit reads at each margin.

====== ================== ========= ================================
Margin Reference          Value     Bit reads
====== ================== ========= ================================
0      Normal read        50        1 when vt < 50
1      Program verify     70        0 only when vt >= 70
2      Erase verify       30        1 only when vt < 30
3      Over-erase check   10        0 when vt < 10, else 1
====== ================== ========= ================================

The references are ordered over-erase check < erase verify < normal read <
program verify, so a fully programmed cell reads 0 at margins 0 to 2 and a
healthy erased cell reads 1 at every margin. At margin 3 an all-ones word has
no over-erased cell, and a 0 bit marks a cell to soft-program.

3 Pins and timing
=================

The model has the macro side of the flash port. Every input is sampled at the
rising edge of ``i_clk``, so the engine must drive the pins from flops. The
pins are listed below.

============= ====== =====================================================
Signal        Dir    Meaning
============= ====== =====================================================
i_clk         in     Clock
i_addr[16:0]  in     Word address {sector, row, column}
i_wdata[71:0] in     Program data, a 0 bit is programmed
i_read        in     Read strobe
i_margin[1:0] in     Read reference (section 2)
i_prog        in     Program pulse
i_erase       in     Erase pulse on the sector of i_addr
i_erase_mass  in     With i_erase, erase the whole macro
i_suspend     in     Erase suspend
o_rdata[71:0] out    Read data, valid in the last cycle of an access
o_busy        out    Pulse or high-voltage recovery in progress
============= ====== =====================================================

The model takes the parameters below.

=========== ======= ==================================================
Parameter   Default Meaning
=========== ======= ==================================================
SECTOR_BITS 6       Sector address bits
ROW_BITS    7       Row address bits per sector
COL_BITS    4       Column address bits per row
T_ACC       2       Read access time in cycles, at least 2
T_HV        2       Recovery after a pulse in cycles, at least 1
MACRO_ID    0       Index of the macro, 0 to 3
=========== ======= ==================================================

A read access starts in cycle n when ``i_read`` is high in cycle n and was
low in cycle n-1, or when T_ACC cycles have passed since the last start.
Holding ``i_read`` high gives one access every T_ACC cycles. The access
covers cycles n to n+T_ACC-1, and ``o_rdata`` holds the data in cycle
n+T_ACC-1 only. In every other cycle ``o_rdata`` is X, or a random word when
the testbench asks for scrambled idle data. A read lowered before the end of
its access is abandoned with a warning, because a reset can cut a read short.

``o_busy`` is high in every cycle with ``i_prog`` high, or ``i_erase`` high
and ``i_suspend`` low. When ``i_prog`` or ``i_erase`` falls at edge m, or
``i_suspend`` rises at edge m while ``i_erase`` is high, ``o_busy`` stays high
for the T_HV recovery cycles m to m+T_HV-1. This recovery also follows an
erase that is lowered while suspended.
``o_busy`` is low during reads and while an erase is parked.

4 Program and erase
===================

Every pulse moves the threshold of its cells by a fixed step per full
configured width. The testbench gives the model the widths that the
configuration uses, and the time under a pulse is counted in units of that
width. A run at scaled widths therefore leaves the same thresholds as a run
at the nominal widths, with the same fraction of each width applied. The
nominal width and the step of each pulse are given below.

============== ============== ======== =============================================
Pulse          Nominal width  Step     Cells
============== ============== ======== =============================================
Program        512 cycles     +60      Cells whose wdata bit is 0, up to VT_MAX
Soft program   128 cycles     +15      Cells whose wdata bit is 0, up to VT_MAX
Erase          65,536 cycles  -100     Every cell of the sector or macro, down to
                                       the cell's floor
============== ============== ======== =============================================

One program width takes an erased cell (20) to 80, past the program verify
reference (70), and one erase width takes a saturated cell (90) to its
floor. A second program pulse on a programmed cell saturates it at 90. An
erase never raises a cell. The step of a pulse that has run t cycles of a
width w is floor(step x t / w), taken on the total time of the operation, so
a pulse applied in parts gives the same result as one pulse.

A program pulse is a soft program when its data is exactly the result of
the last over-erase check read (margin 3) of its word, that read returned at
least one 0 bit, and no pulse has started since. Reads of other words in
between do not matter, because the sequencer may read the next word of the
sweep before it checks the failing one. The sequencer's soft-program pulses
always meet this rule, and an ordinary program with the same data after an
over-erase check with a 0 bit is not expected.

4.1 Split, suspended and aborted pulses
---------------------------------------

A program pulse whose total time is below its width when ``i_prog`` falls
stays open. When ``i_prog`` rises again with the same address and data, the
pulse continues. The pulse is aborted when another pulse starts, when the
word is read, or when the testbench closes it. An erase is counted only in
cycles with ``i_erase`` high and ``i_suspend`` low. It resumes when
``i_suspend`` falls with the address back at the erase address. An erase that
falls before its width is aborted at once. The part of an aborted pulse that
was applied stays applied.

4.2 Operation log and counters
------------------------------

Each completed macro operation is appended to the log of its macro. A split
program or a suspended erase appears once, with its number of splits. Each
entry holds the fields below.

============= ===================================================
Field         Content
============= ===================================================
kind          Read, program, soft program, erase or mass erase
addr          Word address (erase: the address at the erase rise)
data          Read data, or program data
margin        Read margin
start_cycle   First cycle of the access or pulse
end_cycle     Last cycle of the access or of the pulse
pulse_cycles  Time under the pulse in cycles
splits        Program re-raises, or erase suspends
aborted       The pulse ended below its width and was not resumed
============= ===================================================

The model also counts reads (with their cycles, per margin), pulses and
cycles under each kind of pulse, recovery cycles, aborted operations and
protocol violations. Cycle n is the cycle after rising edge n of ``i_clk``.

5 Faults
========

Faults are injected one at a time or several at once, and each acts on one
victim cell. Disturbs act while a program pulse programs the aggressor cell
(its wdata bit is 0) and scale with the time under the pulse in program
widths. Soft programs do not disturb, because their bias is too low. The
gate disturbs act on the aggressor's word line and the drain disturbs on its
bit line. The table gives each kind with its victim and its parameter range.

===== ===================================== ============================ ==============
Kind  Victim                                Effect                       Range
===== ===================================== ============================ ==============
GPD   Any other cell of the word line       Raised per aggressor width   30 to 60
GED   Word line cell outside the aggressor  Lowered per aggressor width  41 to 70
      word
DPD   Same bit in another row               Raised per aggressor width   30 to 60
DED   Same bit in another row               Lowered per aggressor width  41 to 70
RD    One cell                              Raised after each read of    8 to 15
                                            its word, at any margin
OE    One cell                              Erase floor                  -40 to 5
SA    One cell                              Held at 80 (SA0) or 20 (SA1) 0 or 1
===== ===================================== ============================ ==============

The ranges follow from the levels in section 1 and were fixed before any
March was measured. The program disturb range starts where one aggressor
pulse takes an erased victim to the normal read reference (50 - 20) and ends
at the program step, since a disturb never exceeds programming itself. The
erase disturb range starts where one aggressor pulse takes even a saturated
victim below the read reference (90 - 50 + 1) and ends where it reaches the
erased level (90 - 20). A read-disturbed victim must survive at least two
reads, so the largest shift is half of 50 - 20. Its smallest shift makes the
fifth read of an erased victim return 0. An over-erased victim stays below
the over-erase reference after any full erase, and four soft-program pulses
(the reset maximum) repair even the deepest floor. The victim is drawn
uniformly within these rules and within the sectors that a test allows.

Erase-disturb victims (GED, DED) are always programmed cells outside the
word being programmed. A legal program never makes a 0-to-1 transition, so
it either pulses a programmed cell of its word again or finds the cell
erased, and an erase disturb on a cell of the aggressor word cannot be
observed. Program-disturb victims may share the aggressor word when the data
leaves them at 1. The program verify checks only the bits that the data
programs, so such a victim is found by the next read.

A stuck-busy fault is armed on a macro by the testbench and takes effect when
the next program pulse falls. From then on ``o_busy`` stays high until the
testbench releases it, so the busy watchdog of the engine can be exercised.
The protocol checks stay active while busy is stuck.

A gate or drain disturb is sensitized only when the aggressor is programmed
while the victim is in the opposite state, and found only when the victim is
read before it is programmed or erased again. An over-erase is sensitized by
any erase and found only by the over-erase check. A stuck-at cell fails the
program verify (SA1) or the erase verify (SA0).

6 Protocol checks
=================

The model checks the macro protocol at every clock edge with concurrent
assertions. Each violation increments a counter and is reported with
``$error``, which fails the test. A negative test can ask the model to count
violations without ``$error``. The checks are listed below.

================================ ===================================================
Check                            Violation
================================ ===================================================
One pulse                        ``i_prog`` and ``i_erase`` high together
Read during busy                 ``i_read`` high in a cycle with ``o_busy`` high
Read start                       Access starts with ``o_busy`` high in the cycle before
Program start                    ``i_prog`` rises with ``o_busy`` high in the cycle before
Erase start                      ``i_erase`` rises with ``o_busy`` high in the cycle before
Suspend release                  ``i_suspend`` falls with ``o_busy`` high in the cycle before
Resume address                   Erase resumes with ``i_addr`` not at the erase address
Access stability                 ``i_addr``, ``i_wdata`` or ``i_margin`` changes during a read access
Busy hold                        ``i_addr``, ``i_wdata`` or ``i_margin`` changes after a cycle with ``o_busy`` high
Program stability                ``i_addr``, ``i_wdata`` or ``i_margin`` changes during a program pulse
Erase stability                  ``i_addr`` or ``i_margin`` changes during an active erase
Erase kind                       ``i_erase_mass`` changes while ``i_erase`` is high
Address range                    An access or pulse starts with address bits above the macro set
Known strobes                    ``i_read``, ``i_prog``, ``i_erase`` or ``i_suspend`` is X or Z
================================ ===================================================

The checks start once the strobes are known. A testbench whose design starts
from random state clears ``checks_armed`` at time 0 and sets it after the
first clock edge with ``i_rst_n`` low, and until then the model ignores its
pins and holds ``o_busy`` low.

A parked erase is not an outstanding operation, so reads and address changes
are legal while ``i_erase`` and ``i_suspend`` are high and ``o_busy`` is low.
Raising ``i_prog`` on a parked erase is a second pulse and a violation.

The busy hold applies in every cycle after a busy cycle, in recovery and
during a reset of the block as well. The checks are never relaxed around a
reset. A read lowered before the end of its access only gives a warning,
because a reset may end an access without data.

7 Backdoor
==========

The testbench reaches the cell array of each macro through the package
handle of its index. The backdoor loads a word (0 bits at the programmed
level, 1 bits at the cell's floor), reads a word at any margin without
disturb or counting, and erases the whole array to every cell's floor. It
neither logs nor counts, and a stuck-at cell keeps its value.
