..
   ============================================================================
   interface.rst: ports, registers and behaviour at the block boundary
   ============================================================================

=====================================
Zarautz-MBIST interface specification
=====================================

1 Overview
==========

Zarautz-MBIST tests up to four embedded NOR flash macros of 131,072 words of
72 bits with flash March elements. A command is one March element. The engine
walks the element over a sector-aligned range, issues reads, programs and
erases to the macro, compares the read data, and logs failing words. A
functional AHB-Lite read port shares every macro with the test and preempts
it. The block is delivered in two variants built on the same wrapper: the
shared variant is driven by a CPU over APB4, and the dedicated variant
(section 11) has its own controller.

One clock (``i_clk``, 64 MHz nominal) runs the whole block. There is one
synchronous, active-low reset (``i_rst_n``). In this document cycle *n* is the
interval after rising edge *n*, and a signal sampled at edge *e* has its value
of cycle *e-1*.

1.1 Parameters
--------------

The tops take the parameters below. The shipped builds use the defaults.
Tests use small macros, for example 4 sectors of 8 rows of 4 words.

============== ======= ======================================================
Parameter      Default Meaning
============== ======= ======================================================
N_MACROS       4       Number of flash macros (1 to 4)
SECTOR_BITS    6       Sector address bits (1 to 6, 64 sectors)
ROW_BITS       7       Row (word line) address bits per sector
COL_BITS       4       Column address bits per row
T_ACC          2       Macro read access time in cycles (2 to 4)
WATCHDOG_LIMIT 1024    Busy watchdog limit in cycles (at least 2)
============== ======= ======================================================

Both tops refuse a T_ACC outside its range at elaboration, because the
functional read latency of section 8.3 holds only up to 4 cycles and the
macro needs at least 2.

A word address is {sector, row, column} in the low
SECTOR_BITS + ROW_BITS + COL_BITS bits of the 17-bit address. Unused high bits
are zero. The offset of a word inside its sector has n = ROW_BITS + COL_BITS
bits. ROW_BITS and COL_BITS are at least 1, and n must be 2 to 11. A cell
shares its word line with the other words of its row, and its bit line with
the same bit of the same column in the other rows of its sector.

2 Flash macro port
==================

Each macro port carries the signals below, all synchronous to ``i_clk``. Both
tops present them as packed arrays indexed by macro
(``o_flash_addr[m]`` and so on).

===================== === ======================================================
Signal                Dir Meaning
===================== === ======================================================
o_flash_addr[16:0]    out Word address
o_flash_wdata[71:0]   out Program data, a 0 bit is programmed
o_flash_read          out Read strobe
o_flash_margin[1:0]   out Read reference (table below)
o_flash_prog          out Program pulse, applied while high
o_flash_erase         out Erase pulse on the sector of o_flash_addr
o_flash_erase_mass    out With o_flash_erase, the pulse erases the whole macro
o_flash_suspend       out Erase suspend while o_flash_erase is high
i_flash_rdata[71:0]   in  Read data
i_flash_busy          in  Macro busy (pulse or high-voltage recovery)
===================== === ======================================================

The margin codes select these read references.

==== ================ ========================================================
Code Reference        A bit reads
==== ================ ========================================================
0    Normal           1 when erased, 0 when programmed
1    Program verify   0 only when the cell is fully programmed
2    Erase verify     1 only when the cell is fully erased
3    Over-erase check 0 when the cell is over-erased, 1 otherwise
==== ================ ========================================================

An over-erase read of a healthy word is all ones, and the word read in this
mode is directly the soft-program data for its over-erased bits.

2.1 Timing
----------

A read drives ``o_flash_read`` high in cycle *n* with a stable address and
margin. An access starts in every cycle where read is high and either read
was low in the cycle before or T_ACC cycles have passed since the last start.
The access covers cycles *n* to *n* + T_ACC - 1. Read data is valid in its
last cycle and is sampled at edge *n* + T_ACC. Holding read high therefore
gives back-to-back accesses, one every T_ACC cycles. Read is held for the
whole access. Lowering it earlier, which the block does only at reset, ends
the access without data and is not a protocol error.

A program pulse is applied in every cycle that ``o_flash_prog`` is high, and
programs the cells whose ``o_flash_wdata`` bit is 0. An erase pulse is applied
in every cycle that ``o_flash_erase`` is high and ``o_flash_suspend`` is low.
Program and soft-program widths are counted in cycles. The erase width is
counted in prescaler ticks, so an erase pulse lasts
ERASE_WIDTH x (ERASE_PRESCALE + 1) cycles of applied pulse.

A pulse is applied in a cycle when program is high, or erase is high and
suspend is low. ``i_flash_busy`` is high in every cycle in which a pulse is
applied, and in the T_HV cycles that follow the last such cycle (T_HV is 2 in
the model). Lowering erase while it is suspended also gives T_HV cycles of
busy. So when program falls at edge *m*, busy is high in cycles *m* to
*m* + T_HV - 1, and the engine can start the next access at edge
*m* + T_HV + 1. Busy is low during reads.

2.2 Protocol
------------

Lowering program or erase, and raising suspend while erase is high, are legal
at any time. Starting a read, raising program or erase, or lowering suspend
is a protocol error when busy was high in the cycle before. Changing the
address, write data or margin is a protocol error when busy was high in the
cycle before, and during an access.

An erase with erase and suspend high and busy low is parked. It is not an
outstanding operation, reads are allowed and the address may change. The
erase resumes when suspend is lowered with the address back at the value it
had when erase rose. A program pulse that is lowered early and raised again
with the same address and data continues the same pulse. The macro adds up
the time each cell spends under a pulse in units of the configured width.

At most one macro operation is outstanding per macro. A read is never
started during a pulse or recovery, and two pulses never overlap.

Every output of the block on the macro port is driven from flops, through
multiplexers whose selects are decoded from flops (the test channel routing
of section 7.4 and the functional pin mux of section 8.3). No input of the
block reaches a macro pin in the same cycle.

3 March elements
================

3.1 Element layout
------------------

A command is one March element of 32 bits. It is written into the wrapper
instruction register (WIR). The fields are listed below.

====== ============ =========================================================
Bits   Field        Meaning
====== ============ =========================================================
0      down         0 walks up, 1 walks down
2:1    op_count_m1  Number of ops minus one (1 to 4 ops)
5:3    op0          First op: 0 read-0, 1 read-1, 2 program, 3 erase,
                    4 to 7 reserved
8:6    op1          Second op, same codes
11:9   op2          Third op
14:12  op3          Fourth op
18:15  background   Background pattern index, 0 to 7
19     invert       Use the inverse of the pattern
21:20  count_mode   0 binary, 1 Gray, 2 LFSR, 3 reserved
22     column_fast  0 row-fast, 1 column-fast
23     mass_erase   The erase op erases the whole macro
31:24  elem_id      Copied into fail records
====== ============ =========================================================

The data word D is the selected background pattern, inverted when invert is
set. A program writes D. A read-0 expects D. A read-1 expects the erased word
(all ones). An erase leaves all ones. At each address of the walk the ops
op0 up to op[op_count_m1] are applied in order. Unused op fields are not
checked.

3.2 Background patterns
-----------------------

For a word of W bits there are ceil(log2 W) + 1 patterns. Pattern 0 is all
zeros. Pattern k (1 to ceil(log2 W)) has bit i equal to bit k-1 of the number
i. For W = 72 there are 8 patterns, and every pair of bit positions differs in
at least one pattern. Pattern 7 has ones only in bits 64 to 71.

3.3 Address walk
----------------

An element walks the sectors of its range in ascending order when up, and
in descending order when down. Inside each sector it visits the 2^n offsets
k(0), k(1), ... k(2^n - 1) of the counting mode when up, and exactly the
reverse sequence when down. The offset sequence of each mode is given below.

=========== ===============================================================
Mode        Offset sequence
=========== ===============================================================
Binary      k(i) = i
Gray        k(i) = i XOR (i >> 1)
LFSR        k(0) = 0 and k(i+1) = f(k(i)) with the step f below
=========== ===============================================================

The LFSR step on the n-bit state s is computed as follows. The feedback fb is
the XOR of s[t-1] over the taps t of n, fb' = fb XOR (s[n-2:0] == 0), and
f(s) = {s[n-2:0], fb'}. The sequence includes the all-zero offset and has a
period of 2^n. The taps are given in the table below.

== ========= == ========= == ===========
n  Taps      n  Taps      n  Taps
== ========= == ========= == ===========
2  2, 1      5  5, 3      8  8, 6, 5, 4
3  3, 2      6  6, 5      9  9, 5
4  4, 3      7  7, 6      10 10, 7
\            \            11 11, 9
== ========= == ========= == ===========

In row-fast order the row is k[ROW_BITS-1:0] and the column is
k[ROW_BITS +: COL_BITS]. In column-fast order the column is k[COL_BITS-1:0]
and the row is k[COL_BITS +: ROW_BITS]. The address is {sector, row, column}.

An erase element visits only the base address {sector, 0, 0} of each sector
of the range, in the sector order of its direction. A mass erase element is
a single erase at address 0 with erase_mass set. Its range is still checked
(section 3.4).

3.4 Refusals
------------

The element is checked before any op is issued. It is refused, with no macro
access, when one of the conditions below holds. The first condition in the
table that holds gives the end code.

=== ==================== ===================================================
#   End code             Condition
=== ==================== ===================================================
1   RESERVED_OP          A used op code is 4 to 7, or count_mode is 3
2   ERASE_MIXED          An erase op in an element with more than one op
3   BACKGROUND_RANGE     background is above ceil(log2 72) = 7
4   BAD_MACRO            MACRO is not below N_MACROS
5   BAD_RANGE            SIZE is 0, START_ADDR is not on a sector boundary,
                         START_ADDR has bits set above the macro's address
                         width, or the first sector plus SIZE exceeds the
                         sector count
6   NOT_SPARE            The element programs or erases and a sector of the
                         range is not spare, or it is a mass erase and a
                         sector of the macro is not spare
7   ZERO_TO_ONE          A program op whose D is illegal on the content it
                         meets (section 3.5)
=== ==================== ===================================================

A refused element still ends normally. The lock is released, finish and
error rise, and STATUS holds the end code.

3.5 Content state
-----------------

The engine keeps one content state for the range of the last element: unknown,
erased, or a data word C. Reset, an element that ends aborted or timed out,
and a command whose macro, start address or size differ from the stored ones
make it unknown. The range is compared and stored when an element starts,
refused elements included. The ops of an element are checked in order
against a running value. An erase makes it erased. A program of D is legal on erased content,
or on C when D has no 1 where C has a 0, and the running value becomes D. A
program on unknown content is refused, because it could need a 0-to-1
transition. Reads leave the value unchanged. When the element ends with code
OK, whatever fails it logged, the stored state takes the running value. A
refused element leaves the content unchanged apart from the range rule above.

4 Operations
============

4.1 Read
--------

A read op reads one word with the normal reference and passes the word to
diagnosis, which compares it with the expected word. The reads of verify
sweeps, apart from the re-read of a soft-programmed word (section 4.3), and
in continue mode the reads of an element (section 5.4), are issued back to
back, one every T_ACC cycles.

4.2 Program
-----------

A program op applies a pulse of PROG_WIDTH cycles with write data D, waits
for busy low, and reads the word with the program-verify reference. The bits
that D programs and that still read 1 are the unverified bits U. When U is
empty the op passes. Otherwise, when the pulse count has reached the program
maximum, the op fails. Otherwise a new pulse is applied with write data ~U,
which programs only the unverified bits. Bits that D leaves at 1 are not
verified; the March reads check them. Unless it is cut short (section 4.4),
the op produces one program record with the pulse count.

4.3 Erase
---------

An erase op applies a pulse of the erase width to the sector (or to the
macro for a mass erase), waits for busy low, and sweeps every word of the
sector (of the macro for a mass erase) in binary address order with the
erase-verify reference. A word that is not all ones causes another pulse
when the erase pulse count is below its maximum, and the sweep resumes at
that word. Otherwise the op ends with an ERASE fail for that word, and no
over-erase sweep is made. Sweep reads go out back to back, and a word is
judged one cycle after its data arrives. So when a word fails, the read of
the next word has already started. That read is completed and its data is
discarded. A preempt that holds that read off before it starts leaves it out,
because its data would be discarded anyway.

After a clean erase-verify sweep, the same words are swept with the
over-erase reference. A word that is not all ones is logged as
OVER_ERASE_REPAIRED and soft-programmed on its over-erased bits for
SOFT_WIDTH cycles, then read again with the over-erase reference. The
re-read of a soft-programmed word is judged before the next read starts. The
write data of each soft-program pulse is the latest over-erase read of the
word. This repeats until the word reads all ones or the soft-program count
reaches its maximum, which gives an OVER_ERASE fail. The sweep then
continues with the next word.

4.4 Access rules
----------------

Every access and pulse waits for busy low, the first op of a command
included. The busy watchdog ends a wait in the WATCHDOG_LIMIT-th consecutive
cycle with busy high: the op fails with TIMEOUT, the strobes are lowered, the
remaining ops are dropped, and the command ends at once with end code
TIMEOUT, without waiting for busy. The count restarts whenever the test
channel yields to the functional port. The next command's first access
waits for busy low again.

Abort (CONTROL) ends the command. A pulse in progress is lowered, a
suspended erase keeps suspend high until busy is low, a test read in flight
completes, and the command ends with end code ABORTED once busy is low. The
wait for busy low is under the busy watchdog too, and when it expires the
abort ends with a TIMEOUT fail and end code TIMEOUT instead. An op cut short
by the abort gives no record, so a program whose verify read meets the abort
is not counted in the histogram. When the functional port holds the macro
during a suspended erase, the abort takes effect when the functional port
releases it.

5 Results and diagnosis
=======================

5.1 Fail records
----------------

Each fail produces one record with the fields below.

============= =====================================================
Field         Meaning
============= =====================================================
macro         Macro index
addr          Word address
elem_id       Element id
op index      Position of the op in the element (0 to 3)
fail type     Table below
pulses        Pulse count of the op, where it applies
read data     Word read (72 bits)
expected      Expected word (72 bits)
============= =====================================================

The fail types are listed below. Every type except OVER_ERASE_REPAIRED
raises error, and in halt mode halts the element.

==== ==================== ========================================================
Code Fail type            Cause
==== ==================== ========================================================
0    READ                 Read word differs from the expected word
1    PROGRAM              Program maximum reached with unverified bits
2    ERASE                Erase maximum reached with a word not erased
3    OVER_ERASE           Soft-program maximum reached with over-erased bits
4    OVER_ERASE_REPAIRED  Over-erased word found and repaired (information)
5    TIMEOUT              Busy watchdog expired
==== ==================== ========================================================

Pulses is 0 in READ, OVER_ERASE_REPAIRED and TIMEOUT records. A TIMEOUT
record carries the address and expected word of its op and read data 0.
A PROGRAM record carries the last program-verify read and D as its expected
word.

5.2 Fail log, overflow and ERR
------------------------------

A fail is written to the 16-deep fail log. When the log is full the fail is
counted in the 24-bit overflow counter instead. A fail that finds the
counter at its maximum leaves it there and sets the sticky saturated flag, so
the flag means that at least one fail was not counted. Every fail is logged
or counted exactly once, so log pushes plus overflow increments equal fails
while the flag is clear. The LOG registers read 0 while the log is empty.
ERR_ADDR and ERR_DATA hold the most recent fail, also one that was only
counted or that found the counter saturated. Error rises at most 8 cycles
after the failing data is valid at the macro pins, with ERR_ADDR and
ERR_DATA already updated.

5.3 Histogram
-------------

The histogram has 16 bins of saturating 24-bit counters. A program op that
passes after k pulses increments bin k. A program op that fails increments
bin 0.

5.4 Halt and continue
---------------------

In continue mode an element runs at full rate whatever it logs. In halt mode
the engine starts an op only once the verdict of the op before it is known,
so the element stops exactly after the failing op, the last op included, and
before finish. The wrapper then reports halted with the WIR locked.
Continue resumes at the next op. A verdict takes effect at an op boundary, so
an erase op runs to its end.

6 Wrapper registers
===================

The wrapper holds the WIR, its lock and the registers below. The shared
variant maps them at APB word index 0x00 to 0x2F (section 7). Registers are
32 bits wide, and unused bits read 0.

6.1 Configuration
-----------------

The configuration registers are listed below. A write while the WIR is
locked is refused: nothing changes and the sticky refused flag is set. A
width of 0 acts as 1, and a maximum pulse count of 0 acts as 1.

====== ============== ============================================ ==========
Index  Name           Fields                                       Reset
====== ============== ============================================ ==========
0x00   START_ADDR     [16:0] start word address                    0
0x01   SIZE           [6:0] range size in sectors                  1
0x02   MACRO          [1:0] macro index                            0
0x03   MODE           [0] halt mode                                0
0x04   PROG_WIDTH     [15:0] program pulse, cycles                 512
0x05   SOFT_WIDTH     [15:0] soft-program pulse, cycles            128
0x06   ERASE_WIDTH    [15:0] erase pulse, prescaler ticks          256
0x07   ERASE_PRESCALE [15:0] cycles per tick minus one             255
0x08   MAX_PULSES     [3:0] program, [7:4] erase, [11:8] soft      8, 8, 4
====== ============== ============================================ ==========

6.2 Control and status
----------------------

The other wrapper registers are listed below.

=========== ============== ====== ===========================================
Index       Name           Access Content
=========== ============== ====== ===========================================
0x0C        ELEMENT        R      The WIR (last element loaded)
0x10        CONTROL        W      [0] continue, [1] abort, [2] log pop,
                                  [3] log clear, [4] histogram clear,
                                  [5] clear refused. Reads 0.
0x11        STATUS         R      [0] finish, [1] error, [2] halted,
                                  [3] busy, [4] refused, [5] aborted,
                                  [6] timeout, [7] overflow saturated,
                                  [11:8] end code, [16:12] log count
0x12        ERR_ADDR       R      [16:0] address, [18:17] macro,
                                  [20:19] op index, [23:21] fail type,
                                  [27:24] pulses, [31] valid
0x13        ERR_DATA0      R      Read data [31:0]
0x14        ERR_DATA1      R      Read data [63:32]
0x15        ERR_DATA2      R      [7:0] read data [71:64], [15:8] element id
0x16        OVERFLOW       R      [23:0] overflow count, [31] saturated
0x18        LOG_ADDR       R      Log head in the ERR_ADDR layout,
                                  [31] log not empty
0x19-0x1B   LOG_DATA0-2    R      Log head read data, ERR_DATA layout
0x1C-0x1E   LOG_EXP0-2     R      Log head expected word, [31:0], [63:32],
                                  and [7:0] for bits 71:64
0x20-0x2F   HIST0-15       R      [23:0] histogram bin
=========== ============== ====== ===========================================

Every register of this table reads 0 after reset.

The CONTROL bits are one-cycle actions and are never refused. Continue and
abort are ignored unless the WIR is locked. Log pop, log clear and continue
act in the cycle of the write, so a read that follows at once sees their
effect. Histogram clear and abort act one cycle later. A HIST read returns
the bin after the increment or clear of the cycle in which it is taken, so a
read that follows a histogram clear at once sees the cleared bins. Log clear
also clears the overflow counter, the saturated flag and the ERR valid bit.

The end codes in STATUS are OK (0), RESERVED_OP (1), ERASE_MIXED (2),
BACKGROUND_RANGE (3), BAD_MACRO (4), BAD_RANGE (5), NOT_SPARE (6),
ZERO_TO_ONE (7), ABORTED (8) and TIMEOUT (9).

6.3 Command sequence
--------------------

Loading an element into the WIR locks it, clears finish, error, halted,
aborted, timeout and the end code, and starts the element. A load while the
WIR is locked is ignored and sets the sticky refused flag. The element ends
when diagnosis has processed its last result. Then the lock is released,
finish is set and the end code is stored. Error is set when the element
met an error-raising fail, was refused, or timed out. Aborted
is set for ABORTED and timeout for TIMEOUT. Halted is set in halt mode when
an error-raising fail is processed, and is cleared by continue or at the end
of the element.

Busy in STATUS is the lock. Finish, error, aborted and timeout stay set until
the next element is loaded.

6.4 ERR snapshot
----------------

A read of ERR_ADDR returns the live value and, in the same cycle, copies the
live ERR_DATA0 to ERR_DATA2 into a snapshot. Reads of ERR_DATA0 to ERR_DATA2
return the snapshot, so a read of ERR_ADDR followed by the three data words
gives one consistent fail even while fails keep arriving. The snapshot is 0
until the first read of ERR_ADDR. Log clear drops the ERR valid bit and keeps
the other ERR fields.

7 APB4 register block (shared variant)
======================================

7.1 Ports
---------

The APB4 slave is 32 bits wide and has no wait states, so PREADY is always
high. Its ports are listed below.

============== === =================================
Signal         Dir Meaning
============== === =================================
i_psel         in  Select
i_penable      in  Access phase
i_pwrite       in  Write
i_paddr[11:0]  in  Byte address, word index in [8:2]
i_pwdata[31:0] in  Write data
i_pstrb[3:0]   in  Write strobes
i_pprot[2:0]   in  Protection (ignored)
o_prdata[31:0] out Read data
o_pready       out Always high
o_pslverr      out Transfer error
o_irq          out Interrupt, level
============== === =================================

7.2 Register map
----------------

Word indices 0x00 to 0x2F reach the wrapper registers of section 6. The
registers of the APB block itself are listed below.

=========== ============== ====== ===========================================
Index       Name           Access Content
=========== ============== ====== ===========================================
0x30        ELEMENT_STAGE  R/W    Element for the next command
0x31        COMMAND        W      [0] NEW_COMMAND loads ELEMENT_STAGE into
                                  the WIR. Reads 0.
0x32        IRQ_ENABLE     R/W    [0] finish, [1] error, [2] halted
0x33        INFO           R      [2:0] N_MACROS, [11:8] SECTOR_BITS,
                                  [15:12] ROW_BITS, [19:16] COL_BITS,
                                  [31:24] version (1)
0x38+2m     SPARE_LO[m]    R/W    Spare map of macro m, sectors 31 to 0
0x39+2m     SPARE_HI[m]    R/W    Spare map of macro m, sectors 63 to 32
=========== ============== ====== ===========================================

``o_irq`` is a flop holding the OR of the enabled STATUS bits finish, error
and halted. ELEMENT_STAGE, IRQ_ENABLE and the spare maps reset to 0 (no
sector spare).

7.3 Transfers and errors
------------------------

A read is taken from the register in the setup phase and returned in the
access phase. A write takes effect in the access phase. Address, write,
strobes and write data are sampled in the setup phase, so the master must hold
them through the access phase as APB4 requires. PSLVERR is raised,
and the transfer has no effect, in the cases below.

* A configuration write while the WIR is locked (sets refused).
* NEW_COMMAND while the WIR is locked (sets refused).
* A spare map write for the macro the locked WIR is working on (the refused
  flag is not set).
* A write with PSTRB other than 4'hF.
* A write to a read-only or unmapped address, or with PADDR[11:9] not zero.
* Any transfer whose setup phase or access phase meets reset (``i_rst_n``
  low).

The bus master need not be reset with the block, so a transfer can straddle
either edge of the reset. PSLVERR follows ``i_rst_n`` in the same cycle, as
HRESP does, so an access phase that meets reset, the last reset cycle
included, ends with PSLVERR. A transfer whose setup phase met reset is
refused even when its access phase comes after the reset, and its read is
never issued to the wrapper. The first transfer accepted after a reset is one
whose setup phase is in the first cycle with ``i_rst_n`` high or later.

The lock that decides a refusal is the one of the access phase. A
configuration write, NEW_COMMAND or spare map write whose setup phase sees
the WIR locked and whose access phase sees it unlocked is accepted, and in the
reverse case it is refused. PSLVERR and the effect always agree, and for
configuration writes and NEW_COMMAND the refused flag agrees with them too.

Reads of unmapped addresses return 0 without error. PRDATA is not valid in
an access phase with PSLVERR high.

7.4 Macro selection
-------------------

The shared variant has one wrapper, and its test channel serves the macro in
MACRO. When MACRO changes, the channel moves to the new macro only after a
cycle in which that macro had busy low and no functional read pending. A
macro that the channel leaves keeps its address, write data, margin and
suspend, with read, program and erase low, so its pins never change while it
is busy or being read. Until the move is complete the engine sees the new
macro as busy, so a command loaded at once waits for it, under the busy
watchdog.

8 Functional read port
======================

8.1 Ports and addressing
------------------------

The AHB-Lite slave port has a 64-bit read data bus and an 8-bit side output
for the check bits. Its ports are listed below.

=================== === ==================================
Signal              Dir Meaning
=================== === ==================================
i_hsel              in  Select
i_haddr[31:0]       in  Address
i_htrans[1:0]       in  Transfer type
i_hwrite            in  Write
i_hsize[2:0]        in  Size (ignored)
i_hburst[2:0]       in  Burst (ignored)
i_hprot[3:0]        in  Protection (ignored)
i_hwdata[63:0]      in  Write data (ignored)
i_hready            in  Bus ready
o_hreadyout         out Slave ready
o_hresp             out Error response
o_hrdata[63:0]      out Read data, bits 63:0 of the word
o_hrdata_check[7:0] out Check bits, bits 71:64 of the word
=================== === ==================================

HADDR[2:0] is the byte lane and is ignored, because the whole word is
returned. HADDR[19:3] is the word address, HADDR[21:20] the macro index, and
HADDR[31:22] is ignored. A transfer is accepted when HSEL and HREADY are high
and HTRANS is NONSEQ or SEQ.

8.2 Responses
-------------

A read of an idle macro is issued at the edge after its address phase when
busy is low, and completes with OKAY after T_ACC + 1 data-phase cycles. This
is the idle read latency L_idle (3 cycles at T_ACC = 2).

The two-cycle ERROR response is given for the transfers below.

* A write.
* A macro index at or above N_MACROS.
* A word address with bits set above the macro's address width.
* A read of a spare sector of a macro whose WIR is locked, running or
  halted, because functional reads would add read stress to test data.
* A read whose macro does not have busy low, with the test yielded, in any
  of the WATCHDOG_LIMIT cycles from its address phase on (the address phase
  included). Its ERROR response takes data-phase cycles WATCHDOG_LIMIT and
  WATCHDOG_LIMIT + 1.
* A transfer whose address phase or data phase meets reset. HREADYOUT and
  HRESP follow ``i_rst_n`` in the same cycle, so a data phase that meets
  reset, its last cycle included, becomes the first cycle of the ERROR
  response.

Reads of the other sectors of a macro under test are served, during an erase
suspend included.

8.3 Preemption
--------------

A read to a macro whose test is running preempts the test. A test read in
flight completes, a program or soft-program pulse is lowered, and an erase
pulse is suspended. The functional read is issued once busy is low, and the
port keeps the macro while accepted transfers keep targeting it. When it
releases the macro the test resumes the same op: the pulse is raised again
for its remaining width, or the suspend is lowered, so the time under pulse
always equals the programmed width. A preempt that meets the last cycle of a
pulse lets the pulse end normally. No test op is dropped or repeated, so for
the same macro responses the test ops and all results are the same with and
without functional traffic. The one exception is the sweep read behind a
failing sweep word (section 4), which a preempt may leave out and
whose data is discarded in any case.

A functional read to a macro under test completes within L_idle + 4 cycles.
The preempt acts in the address phase, and the test channel gives way in one
of the three ways below.

* A pulse is lowered, or an erase suspended, at the next edge. The read is
  issued after T_HV cycles of recovery, which adds T_HV + 1 cycles.
* A test read in flight runs to its end, which adds up to T_ACC cycles.
* A test access that would start at the next edge is held off by the
  preempt, and the test yields one cycle later, which adds 2 cycles.

The added latency is therefore max(T_ACC, T_HV + 1) cycles, 3 at T_ACC = 2
and T_HV = 2 and 4 at T_ACC = 4 or T_HV = 3, so the bound holds for T_ACC 2
to 4 and T_HV 2 and 3. A link reset of the wrapper of the macro (dedicated
variant) adds nothing to it, whatever its length. The wrapper yields at the
first edge of its reset, where read, program and erase also go low, and the
read is issued once busy is low. The port holds a suspended erase from the
edge after its preempt finds it suspended, so the reset adds no second
recovery.

An abort does not lengthen the wait. A test read in flight that ends for an
abort, and a pulse that an abort lowers, yield to a registered preempt at
the same edge as they would without the abort. A suspended erase that an
abort lowers after the port has released the macro costs a read that
follows only the T_HV cycles of its recovery, as a lowered pulse does, and
the test yields before its suspend has dropped.

The port takes the address, read, margin and write data pins of the macro
at the edge where it starts its read, which needs busy low, and returns them
at the edge where it releases the macro. Write data is driven low while the
port owns the macro. Program comes from the test channel. Erase, mass erase
and suspend come from the test channel too, except that the port copies a
suspended erase, before its read starts or at that edge, and drives the
copies until it releases the macro (section 11.5), so a suspended erase
stays parked and the test's address is back on the pins before the test
resumes.

9 Reset
=======

``i_rst_n`` resets all control state. While it is low, read, program, erase
and mass erase go low at the first edge, and the test channel yields to the
functional port there. Suspend, address, write data and margin are held
until busy is low, so a pulse ends within the macro protocol. They are
cleared on the edge after busy is seen low while the reset lasts. After a
reset that ends earlier, each keeps its held value or is cleared, with read,
program and erase low, until the next operation on that macro or, in the
shared variant, until the test channel moves to that macro (section 7.4).
The macro model records an aborted erase or program and the engine never
resumes it.
After reset no operation and no functional read is issued until busy is low.

A reset must hold ``i_rst_n`` low for at least two rising edges. The held
pins are cleared only on an edge of the reset after busy is seen low, so a
reset of one edge from power-up, when no value is known yet, can leave
suspend, address, write data and margin unknown after it ends.

No port accepts a transfer while the logic behind it is in reset. An AHB
transfer whose address or data phase meets the reset ends with the ERROR
response, never OKAY. An APB transfer whose setup or access phase meets the
reset completes with PSLVERR and has no effect (section 7.3).

10 Meeting rules
================

Where two requests meet on one resource in the same cycle, the outcome is
defined in the table below.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Requests in one cycle
     - Outcome
   * - WIR load while locked
     - Ignored, refused flag set, PSLVERR
   * - Configuration write while locked
     - Ignored, refused flag set, PSLVERR
   * - Fail log push and pop
     - Both happen. When full, the pop frees the slot and the push is logged,
       not counted. When empty, the pop does nothing.
   * - Fail log clear and push
     - Clear first, the push is kept
   * - Fail log clear, pop and push
     - Clear first, the pop finds the log empty, the push is kept
   * - Fail and continue (or a new element)
     - The fail wins, so error is set, and halted in halt mode
   * - Histogram clear and increment
     - The clear acts in the cycle after the CONTROL write. An increment in
       that cycle is kept, and one in the cycle of the write is cleared
   * - ERR_ADDR read while a fail updates ERR
     - The read and the snapshot take the values before the update
   * - Read of a LOG register, STATUS or OVERFLOW while a fail is pushed
     - The read takes the log head, log count and overflow before the push of
       the cycle in which it is taken (the APB setup phase, or the capture of
       a link read)
   * - Functional read to a macro in the cycle its pulse ends
     - The pulse ends normally, the read is issued once busy is low
   * - Abort while the functional port holds a suspended erase
     - Takes effect when the port releases the macro
   * - Abort while a functional read waits for the macro
     - The read waits no longer than without the abort (section 8.3)
   * - Continue or abort while the WIR is unlocked
     - Ignored
   * - Spare map write for the macro under test
     - Refused with PSLVERR
   * - Refusal and clear refused
     - The refusal wins, the flag stays set
   * - APB write whose lock changes between its setup and access phase
     - The lock in the access phase decides. PSLVERR and the effect agree,
       and so does the refused flag for configuration writes and NEW_COMMAND
       (section 7.3)
   * - AHB address or data phase, or APB setup or access phase, meeting reset
     - AHB ERROR, APB PSLVERR, no effect

11 Dedicated variant
====================

The dedicated variant has its own controller. It fetches instructions from a
ROM that holds the ROM March, or from a 64-word instruction RAM loaded over
the system port, and reaches one wrapper per macro over a serial link. An
element is shifted to every selected wrapper at once, so the macros are
tested in parallel. Wrapper k tests macro k, and its fail records carry
macro index k. Each wrapper sees its own macro as macro 0, so its MACRO
register must hold 0, and any other value refuses the element with
BAD_MACRO. The functional read port, the macro ports and their rules are
those of the shared variant (sections 2, 8 and 9).

The ROM program sets the range, macro and mode of every present wrapper and
writes the nominal pulse widths and pulse maximums to it (NOMINAL, section
11.3). A ROM run therefore uses the same settings whatever a RAM program or
the system port left in the wrappers.

11.1 Top ports
--------------

The dedicated top has the clock, the reset, the AHB-Lite port of section 8
and the macro ports of section 2, with the same parameters as the shared top.
Its other ports are listed below.

==================== === ===================================================
Signal               Dir Meaning
==================== === ===================================================
i_sys_valid          in  Command valid
o_sys_ready          out Command accepted when high with valid, low in reset
i_sys_cmd[3:0]       in  Command (section 11.4)
i_sys_wrapper[1:0]   in  Wrapper index
i_sys_addr[7:0]      in  Address field of the command
i_sys_wdata[31:0]    in  Write data
o_sys_rsp_valid      out One cycle a response, one response a command
o_sys_rsp_error      out The command was refused
o_sys_rdata[31:0]    out Read data of the response
o_done               out Program ended
o_fail               out A program ended with a fail, or a wrapper was link
                         reset, since START
o_halted             out Controller halted on a halted wrapper
==================== === ===================================================

11.2 Serial link
----------------

Each wrapper has its own serial link on ``i_clk``. Data is shifted LSB first,
one bit per shift enable. The signals are listed below from the controller's
side.

==================== === ===================================================
Signal               Dir Meaning
==================== === ===================================================
wsi                  out Serial data into the wrapper
wso                  in  Serial data out of the wrapper
select_wir           out Shift and update act on the WIR shift register
select_control       out Capture, shift and update act on the control WDR
capture              out Load the selected shift register
shift                out Shift the selected register by one bit
update               out Apply the selected register
link_rst_n           out Link reset, synchronous, active low
finish, error,       in  Status lines of the wrapper, from flops
halted
==================== === ===================================================

At most one of capture, shift and update is high in a cycle. The selects
lead the first enable of an access by one cycle and stay stable until its
update, or until the selects name another path in a cycle without enables.
The control select wins when both selects are high. The wrapper holds three
shift registers.

* The WIR shift register (36 bits) holds an opcode in bits 35:32 and a
  payload. Opcode 1 (ELEMENT) loads the payload into the WIR as an element
  and locks it. Opcode 2 (SELECT) sets the wrapper register used by later
  data accesses to payload bits 5:0 (START_ADDR after reset). Other opcodes
  are ignored. An update while the WIR is locked is ignored and sets the
  sticky refused flag, whatever its opcode. A capture loads the current WIR
  with opcode 0.
* The data WDR (32 bits) reaches the wrapper register chosen by SELECT. A
  capture reads it, side effects included, and an update writes it under the
  refusal rules of section 6. A SELECT refused by a locked wrapper closes the
  data path to updates until the next accepted SELECT or reset. An update in
  that time writes no register and changes no flag, even when the wrapper
  has unlocked meanwhile. A capture still reads the register selected
  before.
* The control WDR (32 bits) works locked or unlocked. An update applies bits
  5:0 as CONTROL actions and stores bits 13:8 as a read address, and a
  capture loads the register at the stored read address (STATUS after
  reset). So a halted wrapper can be read (STATUS, ERR_ADDR and then
  ERR_DATA0 to ERR_DATA2, the log head) and sent continue or abort.

The control WDR has its own select, independent of the lock, so an access
to it that meets the end of an element never reaches a configuration
register. The status lines finish, error and halted follow the STATUS bits
of the same names one cycle later, and fall at the edge that accepts an
ELEMENT update. A link reset acts on one wrapper as ``i_rst_n`` acts on the
block. Its serial path, WIR, lock, status, configuration and fail log return to
their reset values, its command ends, and its macro pins follow section 9.
The spare maps are held by the controller and are kept. The controller, the
functional port and the other wrappers are not affected.

11.3 Instructions
-----------------

Instructions are 32 bits wide, with the opcode in bits 31:28. The ROM
program and the RAM program use the instruction set below.

====== =========== ============================ ================================================
Opcode Name        Fields                       Action
====== =========== ============================ ================================================
0      END                                      The program ends
1      SELECT      [3:0] mask                   Selects the wrappers in the mask that are
                                                present and not incomplete
2      WRITE_REG   [27:22] register, [21:0]     Writes the value to the register of every
                   value                        selected wrapper
3      ELEMENT     next word is the element     Loads the element into every selected wrapper
                                                and waits until each has finished or halted
4      LOAD_COUNT  [15:0] count                 Loads the loop counter
5      LOOP        [5:0] target                 When the counter is not 0, decrements it and
                                                jumps to the target
6      JUMP        [5:0] target                 Jumps to the target
7      BRANCH_FAIL [5:0] target                 Jumps when the error line of a wrapper selected
                                                for the last ELEMENT was high at its end
8      NOMINAL     [27:0] ignored               Writes the nominal pulse settings (table below)
                                                to every selected wrapper
others                                          Illegal: the program ends with fail
====== =========== ============================ ================================================

NOMINAL makes the five register writes below, in the order listed, each as a
WRITE_REG of that register and value would. The values are the reset values
of section 6.1.

===== ============== ======== ===============================================
Order Register       Value    Setting
===== ============== ======== ===============================================
1     PROG_WIDTH     512      Program pulse of 512 cycles
2     SOFT_WIDTH     128      Soft-program pulse of 128 cycles
3     ERASE_WIDTH    256      Erase pulse of 256 ticks
4     ERASE_PRESCALE 255      Tick of 256 cycles
5     MAX_PULSES     0x488    At most 8 program, 8 erase and 4 soft-program
                              pulses
===== ============== ======== ===============================================

A register write of WRITE_REG or NOMINAL reaches a wrapper as a SELECT of the
register followed by a data WDR update. A wrapper that is locked refuses the
SELECT and sets its refused flag, and the controller sends the data update
only to the selected wrappers that are unlocked. A wrapper that refused the
SELECT and has unlocked by the time of the data update drops that update
(section 11.2). So a locked wrapper keeps every register, and the data never
reaches the register that it selected before it was locked (CONTROL, for
example). The same holds for WRAPPER_WRITE of any register other than
CONTROL (section 11.4).

A wrapper that ends an element with error sets the sticky fail flag. A
refused element ends with finish and error like any other end, so the wait
always ends. When a selected wrapper halts, the controller halts. The system
port then reads that wrapper over the link, sends it continue or abort, and
resumes the wait with RESUME. No instruction writes a spare map.

11.4 System port
----------------

A command is accepted when valid and ready are high, and gets exactly one
response. Ready is low while ``i_rst_n`` is low and can be high from the
first cycle after it rises. After it accepts a wrapper access that is not
refused, or a LINK_RESET of a present wrapper, ready stays low until the
cycle of the response. Every other command is answered in the cycle after
it is accepted. Wrapper accesses are
allowed only while the controller is idle, done or halted. The commands are
listed below.

=== =============== ====================================================== ==========================================
Cmd Name            Action                                                 Refused (error response) when
=== =============== ====================================================== ==========================================
0   STATUS          Returns the status word below                          Never
1   LOAD_RAM        Writes wdata to RAM word addr[5:0]                     The controller is running or halted
2   WRITE_SPARE     Writes the spare map of the wrapper, addr[0] selects   The wrapper is locked, halted included,
                    sectors 31:0 (0) or 63:32 (1)                          or is selected for the element that the
                                                                           controller waits on or is halted in, or
                                                                           is not present
3   READ_SPARE      Returns a spare map word, addr[0] selects as for       Never
                    WRITE_SPARE
4   START           Starts the ROM (addr[0] = 0) or RAM (1) program at     The controller is running, or a present
                    word 0, clears done, fail and incomplete. START        wrapper is locked, halted included
                    begins with no wrapper selected, the loop counter at
                    0, and BRANCH_FAIL not taken before the first ELEMENT
                    of the program ends
5   RESUME          Leaves the halted state and resumes the wait           The controller is not halted
6   WRAPPER_READ    Reads wrapper register addr[5:0]; a locked wrapper is  The controller is running, or the
                    read through the control WDR                           wrapper is not present
7   WRAPPER_WRITE   Writes wrapper register addr[5:0]. CONTROL is sent     As WRAPPER_READ
                    as WRAPPER_CONTROL, so it also acts on a locked
                    wrapper. A locked wrapper refuses any other register
                    and sets its refused flag
8   WRAPPER_CONTROL Sends wdata[5:0] as CONTROL actions (read address 0)   As WRAPPER_READ
9   LINK_RESET      Holds the wrapper's link reset low for 2 cycles, and   Never
                    does nothing for a wrapper that is not present
10  (reserved)      None                                                   Always, codes 10 to 15
=== =============== ====================================================== ==========================================

The status word has the fields below.

======= ==========================================================
Bits    Field
======= ==========================================================
0       Busy (program running)
1       Done
2       Fail (sticky)
3       Halted
7:4     Halted lines of the wrappers
11:8    Incomplete wrappers (link reset since START)
15:12   Error lines of the wrappers
======= ==========================================================

A LINK_RESET removes the wrapper from the selected set, ends the
controller's wait on it, and sets its incomplete bit and the fail flag. Only
START makes it selectable again. A link reset that meets a link access is
held back until that access has ended, so a wrapper never takes a
half-shifted WIR. The longest access, a WIR update, occupies the link for 38
cycles. The instruction RAM has no reset, so a RAM program must be loaded
before it is started.

The halted state is left by continue or abort of the halted wrapper and
RESUME. It can also be left by a new START once no present wrapper is
locked, because START is refused while any present wrapper is locked. A
halted wrapper must then be sent abort (WRAPPER_CONTROL) or a LINK_RESET
first, and a wrapper that still runs its element must end it or be aborted
in the same way. A wrapper reports its lock in the busy bit of its STATUS
register. WRITE_SPARE to a wrapper that was
selected for the element is refused until the wait on that element has
ended, even when the wrapper has already finished it. The wait on an element
begins once its element word has been read, before the element is shifted to
the wrappers.

11.5 Rules shared with the functional port
------------------------------------------

* When a preempt of the functional port finds the erase of its macro
  suspended (erase and suspend high, in recovery or parked), the port copies
  erase, mass erase and suspend from the test channel at the next edge. A
  read that starts on a parked erase copies them at its start. The port
  drives the copies, through its reads, until it releases the macro, which
  happens after the first cycle without a preempt. A link reset while the
  read waits or runs therefore never lowers the erase at the macro. If the
  test channel's erase has dropped meanwhile, the port lowers erase and mass
  erase at the first edge with no read of its own on the pins, once its read
  has started or its preempt has ended (a busy watchdog ERROR included). It
  holds suspend and the pins it owns until busy is low, and only then
  returns them. A read of that macro in the meantime waits for busy low.
* A busy watchdog timeout ends the command at once with end code TIMEOUT,
  without waiting for busy low, so the controller's wait on that wrapper
  ends. The next access to that macro waits for busy low.

Scan and repair block
=====================

12 Overview
===========

The scan and repair block gives a tester access to the scan chains of
several cores and to the repair registers of the chip's SRAMs through one
packet bus, and keeps SRAM repairs in an eFuse array. Packets enter at
``i_sn_valid`` and ``i_sn_data``, pass a daisy chain of nodes, and leave at
``o_sn_valid`` and ``o_sn_data``. The reference top
``zmb_scan_repair_top`` places the nodes in this order:

============== ============ ================================================
Position       Node address Node
============== ============ ================================================
1              0            Register node of the repair controller
2              1            Repair chain node (scan node of one chain)
3 to N_CORES+2 2 + i        Scan node of core i
============== ============ ================================================

Every node registers the bus, so the top adds N_CORES + 2 cycles from input
to output. The repair controller loads the repair chain from the fuses after
the block reset (autoload) and writes new repairs into the fuses (PROGRAM).
The cores, the SRAMs and the eFuse macro are outside the block.

One clock ``i_clk`` runs the block. There are two synchronous active-low
resets: ``i_rst_n``, the block reset, and ``i_sn_rst_n``, the network reset.
The flash BIST engine and this block share no port. Cycle conventions are
those of section 1: a word is *at the input* of a node in the cycle in which
it is on the node's ``i_sn_data`` with ``i_sn_valid`` high, and *at the
output* in the cycle in which it is on ``o_sn_data`` with ``o_sn_valid``
high. A word at the input in cycle *n* is at the output in cycle *n + 1*.

12.1 Parameters
---------------

The top takes the parameters below. The full-size build uses the defaults.

================ ======= ====================================================
Parameter        Default Meaning
================ ======= ====================================================
BUS_WIDTH        16      Bus lanes: 8, 16 or 32
N_CORES          4       Core scan nodes, 1 to 61
MAX_CHAINS       16      Chains of each core node, 1 to 32
N_SRAMS          32      Repair registers on the chain, at least 1
SRAM_REPAIR_BITS 27      Bits of one repair register
FUSE_BITS        2048    Fuses of the eFuse macro, 64 to 65,535
T_FUSE_ACC       4       Fuse read access time in cycles, 1 to 8
WATCHDOG_LIMIT   1024    Busy watchdog of the fuse port in cycles, at least 2
================ ======= ====================================================

CHAIN_BITS, the repair chain length, is N_SRAMS x SRAM_REPAIR_BITS and must
be below 65,536. HW = 32 / BUS_WIDTH is the number of bus words of a 32-bit
word.

12.2 Ports
----------

The top has the ports below. Core ports are packed arrays indexed by core.

=============================== === =============================================
Port                            Dir Meaning
=============================== === =============================================
i_clk                           in  Clock
i_rst_n                         in  Block reset, active low
i_sn_rst_n                      in  Network reset, active low
i_sn_valid                      in  Bus word valid
i_sn_data[BUS_WIDTH-1:0]        in  Bus word
o_sn_valid                      out Bus word valid, N_CORES + 2 cycles later
o_sn_data[BUS_WIDTH-1:0]        out Bus word
o_sn_error                      out Network error state (section 13.3)
o_core_scan_enable[N_CORES-1:0] out Scan enable of each core
o_core_shift[N_CORES-1:0]       out Shift enable, one cycle per shift
o_core_capture[N_CORES-1:0]     out Capture strobe, one cycle
o_core_update[N_CORES-1:0]      out Update strobe, one cycle
o_core_scan_in[i][c]            out Scan-in bit of chain c of core i
i_core_scan_out[i][c]           in  Scan-out bit (chain tail) of chain c of core i
o_sram_repair[s][26:0]          out Repair pins of SRAM s (section 17.1)
o_fuse_addr[15:0]               out Fuse address (section 18)
o_fuse_read                     out Fuse word read strobe
o_fuse_margin                   out Margin read select
i_fuse_rdata[31:0]              in  Fuse word read data
o_fuse_prog_en                  out Program enable
o_fuse_pulse                    out Program pulse
i_fuse_busy                     in  Fuse macro busy
o_repair_valid                  out The autoload or LOAD has ended and applied its repair
o_repair_error                  out The autoload ended without a usable repair
=============================== === =============================================

A core shifts all its chains by one bit at each rising edge at which its
shift enable is high: the chain takes ``o_core_scan_in`` at its head and
shows its new tail on ``i_core_scan_out`` after that edge. Capture and
update are clock enables of the core's own capture and update registers.

12.3 Nodes as units
-------------------

An integrator may place nodes on its own. Both nodes take BUS_WIDTH and
NODE_ADDRESS (0 to 62) and the bus ports ``i_sn_valid``, ``i_sn_data``,
``i_sn_error``, ``o_sn_valid``, ``o_sn_data`` and ``o_sn_error``, with one
reset ``i_rst_n`` that the top drives with the AND of its two resets.
``i_sn_error`` of the first node is tied low.

``zmb_sn_scan_node`` also takes MAX_CHAINS and has the chain ports
``o_scan_enable``, ``o_shift``, ``o_capture``, ``o_update``,
``o_scan_in[MAX_CHAINS-1:0]`` and ``i_scan_out[MAX_CHAINS-1:0]`` of one core.

``zmb_sn_reg_node`` has a register port to one instrument. The instrument's
read data must be combinational from its flops, because it is taken in the
cycle of the read.

==================== === ======================================================
Port                 Dir Meaning
==================== === ======================================================
o_reg_write          out Write strobe, one cycle
o_reg_read           out Read strobe, one cycle
o_reg_addr[7:0]      out Register offset from 0x0100
o_reg_wdata[31:0]    out Write data, with o_reg_write
i_reg_rdata[31:0]    in  Read data of o_reg_addr, combinational
i_reg_hit            in  o_reg_addr is a register that allows the access
==================== === ======================================================

13 Packets
==========

The bus carries bus words qualified by valid. The tester may lower valid
anywhere, also inside a packet, and the words of a packet need not be
consecutive. No node ever stalls the bus. After either reset the first valid
word is the first word of a header, and every packet is a header followed by
its payload. A 32-bit value (header, address word, data word) is sent as HW
bus words, least significant part first.

13.1 Header
-----------

A header is one 32-bit value with the fields below.

===== ====== ================================================================
Bits  Field  Meaning
===== ====== ================================================================
3:0   type   Packet type (table below)
9:4   addr   Node address, 63 is broadcast
25:10 count  Count, meaning by type
31:26 check  Header check
===== ====== ================================================================

The check is a CRC-6 with polynomial x^6 + x + 1. Its register starts at
zero and takes header bits 0 to 25 in that order, and its final value is
stored with its most significant bit in header bit 26. It detects every
single and double bit error of the header.

The packet types and their payload lengths in bus words are listed below.
FRAME_WORDS is the node register of section 15.

==== ======= ========================= ======================================
Code Type    Payload bus words         Payload
==== ======= ========================= ======================================
1    WRITE   (count + 1) x HW          Address word, then count data words
2    READ    (count + 1) x HW          Address word, then count placeholders
3    SCAN    count x FRAME_WORDS       count frames
4    CAPTURE count                     Filler words that time the window
5    UPDATE  count                     Filler words
==== ======= ========================= ======================================

Codes 0 and 6 to 15 are reserved. The address word of WRITE and READ holds
the register address in bits 15:0 and the increment flag in bit 16. Bits
31:17 are ignored. With the increment flag set the address grows by one
after each data word, modulo 65,536, and otherwise every data word goes to
the same register. The address field of a SCAN header is ignored, and
tester software sends 63.

13.2 Framing
------------

Every node tracks the packets of its own copy of the stream, so all nodes
agree on every boundary. A node decodes the header in the cycle in which the
header's last bus word is at its input, and the first payload word may
follow in the next cycle. The payload length is fixed by the header and, for
SCAN, by the node's FRAME_WORDS. A packet of zero payload words is followed
directly by the next header. A node that is not addressed by a packet
forwards it unchanged and still counts its words.

13.3 Error state
----------------

A header with a wrong check or a reserved type puts the node into its error
state. Every node decodes the same header, so all nodes enter the state at
the same word of the stream. In the error state a node forwards every word
unchanged, interprets nothing, drives its chain controls low (scan enable
included, from the cycle in which the failing header's last word is at its
output) and writes and reads no register. The state is left only by a
reset. ``o_sn_error`` of a node is a register that takes the OR of its
``i_sn_error``, its error state and a failing header in that cycle, so at
the top ``o_sn_error`` rises in the cycle in which the failing header's last
word is at ``o_sn_data``, and stays high until a reset.

14 Register access
==================

A WRITE or READ addressed to a node (or a WRITE sent to 63) acts on that
node's registers. A data word is written at the edge that ends the cycle in
which its last bus word is at the node's input, so the register holds the
new value from the next cycle on. A READ takes the register value in the
cycle in which the first bus word of a placeholder is at the node's input
and replaces the placeholder's bus words with that value as they pass, so a
register read returns within the packet that asks for it. Reads have no
side effect.

A write is refused, changes nothing, and sets WRITE_REFUSED in the node's
STATUS when the address is unmapped, the register is read-only, or the
value breaks a rule of section 15. A read of an unmapped address returns 0
and is not refused. A READ sent to 63 is passed unchanged by every node and
sets READ_REFUSED in every node as its header is decoded, also with a count
of 0.

In the register node, addresses 0x0100 to 0x01FF belong to the instrument.
The node presents offset ``addr - 0x0100`` on ``o_reg_addr``. A write gives
``o_reg_write`` in the cycle in which the data word's last bus word is at the
node's input, with the whole word on ``o_reg_wdata``. A read gives
``o_reg_read`` in the cycle in which the placeholder's first bus word is at
the input and takes ``i_reg_rdata`` in that cycle. ``i_reg_hit`` low
refuses a write (WRITE_REFUSED) and makes a read return 0. The strobes are
given for every instrument address, so an instrument must not act on a
write for which it drives ``i_reg_hit`` low. Addresses from 0x0200 up are
unmapped.

15 Node registers
=================

Every node has the registers below at 0x0000 to 0x00FF. Scan-node
registers are unmapped in a register node. Bits above a field are ignored on
write and read as 0. All registers are cleared to their reset values by
either reset.

====== =========== ==== ======= ==================================================
Addr   Name        Node Access  Meaning
====== =========== ==== ======= ==================================================
0x0000 ID          all  RO      Kind, node address, MAX_CHAINS, BUS_WIDTH
0x0001 STATUS      all  RW1C    Sticky status bits
0x0002 FRAME_WORDS all  RW      Bus words of a SCAN frame, 1 to 255, reset 1
0x0003 ENABLE      scan RW      Bit 0: the node takes part in SCAN, CAPTURE and
                                UPDATE, reset 0
0x0004 SLOT        scan RW      Slot word, lane and chain count, reset word 0,
                                lane 0, 1 chain
0x0005 CAPTURE_AT  scan RW      Payload word of the capture strobe, bits 15:0,
                                reset 0
====== =========== ==== ======= ==================================================

ID holds the kind in bits 7:0 (1 register node, 2 scan node), the node
address in bits 13:8, MAX_CHAINS in bits 23:16 (0 in a register node) and
BUS_WIDTH in bits 31:24.

SLOT holds the slot word (bits 7:0), the slot lane (bits 15:8) and the chain
count CHAINS (bits 23:16). A SLOT write is refused when CHAINS is 0 or above
MAX_CHAINS, or when lane + CHAINS is above BUS_WIDTH. A FRAME_WORDS write
whose bits 7:0 are 0 is refused, because the field rule applies before the
check. The slot word is not checked against FRAME_WORDS when either is
written, because the two are often written in separate packets.

STATUS has these bits, each set by its event and cleared by writing 1 to it.
A write to STATUS is never refused.

=== ============== ============================================================
Bit Name           Set when
=== ============== ============================================================
0   WRITE_REFUSED  A write to this node was refused
1   READ_REFUSED   A READ was sent to the broadcast address
2   CAPTURE_SHORT  A CAPTURE for this enabled node had fewer than
                   CAPTURE_AT + 2 payload words, count 0 included
3   SLOT_OUTSIDE   A SCAN of one frame or more found this enabled node's slot
                   word not below FRAME_WORDS
=== ============== ============================================================

16 Scan, capture and update
===========================

16.1 Scan
---------

FRAME_WORDS must be equal in every node, so it is written by broadcast. A
SCAN packet of count frames has count x FRAME_WORDS payload words, and the
position of a word in its frame counts its valid payload words modulo
FRAME_WORDS. An enabled scan node owns lanes SLOT_LANE to
SLOT_LANE + CHAINS - 1 of word SLOT_WORD of every frame. Chain c uses lane
SLOT_LANE + c.

In the cycle in which its slot word is at its input, the node raises
``o_shift`` for that cycle only and drives ``o_scan_in[c]`` with the word's
lane for each chain c below CHAINS, and with 0 for the other chains. In
every other cycle ``o_scan_in`` is 0. At the
end of the same cycle it registers the word for its output with each of its
lanes replaced by ``i_scan_out[c]`` of that cycle, which is the chain's tail
before this shift. So the bit returned in frame k is the bit that the
frame's own shift moves out of the chain, and a load of L frames into a
chain of L flops returns its previous content, tail first. Every enabled
node shifts exactly once per frame of every SCAN packet and never at any
other time. Lanes outside the slot pass unchanged. Chains keep their state
between packets, so a long load can span several SCAN packets.

``o_shift`` is the only chain control that is combinational from the bus
input, because a shift must act on the tail that is returned in the same
frame. An enabled node whose slot word is not below FRAME_WORDS takes no
part in a SCAN packet and sets SLOT_OUTSIDE.

16.2 Capture
------------

A CAPTURE or UPDATE packet is for a node when its header addresses that
node or 63. ENABLE acts on scan enable from the cycle after its write.

Scan enable is high in an enabled node outside its capture window, and low
in a node that is not enabled. A CAPTURE packet for an enabled node lowers
``o_scan_enable`` in the cycle in which payload word 0 is at the node's
output, raises ``o_capture`` for one cycle while payload word CAPTURE_AT is
at the output, and raises ``o_scan_enable`` again in the cycle in which the
last payload word is at the output. Stall cycles widen the window and never
repeat the strobe. With fewer than CAPTURE_AT + 2 payload words the window
opens and closes but no strobe is given, and CAPTURE_SHORT is set. A packet
of 0 or 1 words has no window.

16.3 Update
-----------

An UPDATE packet for an enabled node raises ``o_update`` for one cycle while
payload word 0 is at the node's output. An UPDATE of count 0 gives no
strobe.

17 Repair chain
===============

17.1 Repair registers
---------------------

Each SRAM has a repair register of SRAM_REPAIR_BITS bits with a shift stage
and an update stage. The update stage drives the SRAM's repair pins, laid
out as below, and both stages reset to zero, which repairs nothing.

===== ======= ==============================================================
Bits  Field   Meaning
===== ======= ==============================================================
0     row0_en Spare row 0 replaces row0
9:1   row0    Row address
10    row1_en Spare row 1 replaces row1
19:11 row1    Row address
20    col_en  The spare column replaces col
26:21 col     Column address
===== ======= ==============================================================

The shift stages form one chain. Bits enter at bit SRAM_REPAIR_BITS - 1 of
SRAM N_SRAMS - 1, move toward bit 0, pass from SRAM s to SRAM s - 1, and
leave at bit 0 of SRAM 0, the tail. The chain image is numbered in the order
in which bits leave the tail, so image bit i is bit i mod SRAM_REPAIR_BITS of
SRAM i / SRAM_REPAIR_BITS. A load shifts image bit 0 in first. Capture
copies every update stage into its shift stage, update copies every shift
stage into its update stage, and clear zeroes every shift stage. Each acts
at the edge that ends the cycle of its strobe, so the repair pins change in
the cycle after an update strobe. Only an update changes the repair pins, so the chain can be shifted while the SRAMs
are in use.

17.2 Ownership
--------------

The chain has one owner at a time. The repair chain node (address 1, one
chain, lane as set in its SLOT) owns it while the tester holds access, and
the controller owns it at every other time, also while no command runs.
With n the cycle in which the last bus word of the CHAIN_ACCESS write is at
the register node's input, the tester holds access from cycle n + 1, the
cycle in which the command takes effect. With m that cycle of the
CHAIN_RELEASE write, access ends after cycle m. A
CHAIN_ACCESS written during the autoload or LOAD is ignored (section 20.3),
so the tester reads CHAIN_ACCESS in STATUS before it relies on access. While the tester holds access the node's
shift, capture and update act on the chain and its scan-out is the chain's
tail. At any other time they are dropped, the node's scan-out reads 0, and
a dropped shift, capture or update sets DROPPED in the controller's STATUS.
The register node is first on the bus, so a packet sent right after the
command's write already meets the new owner.

18 Fuse port
============

The eFuse macro holds FUSE_BITS fuses. It is read as 32-bit words, word w
holding fuses 32w to 32w + 31 with fuse 32w in bit 0, and fuses above
FUSE_BITS - 1 read 0. An unblown fuse reads 0. A read with the margin select
reads a fuse as 1 only when it is fully blown. A fuse is blown by program
pulses, one fuse at a time.

The controller keeps to these rules, and the testbench macro model reports
any break of them as a protocol error.

* A read raises ``o_fuse_read`` for one cycle, with the word's first fuse
  address on ``o_fuse_addr`` (bits 4:0 zero) and the margin select on
  ``o_fuse_margin``. The data is valid on ``i_fuse_rdata`` T_FUSE_ACC cycles
  after the strobe's cycle. Address and margin are held until then, and the
  next strobe comes no earlier than the cycle after, so words can be read one
  every T_FUSE_ACC + 1 cycles.
* A pulse raises ``o_fuse_pulse`` for PULSE_WIDTH cycles with the fuse
  address on ``o_fuse_addr``, held through the pulse. ``o_fuse_prog_en``
  must have been high for at least PROG_SETUP cycles before the pulse's first
  cycle, and it falls no earlier than PROG_HOLD cycles after the last pulse
  and never during one. Reads are allowed while the program enable is high.
* The macro holds ``i_fuse_busy`` high during a pulse and for its recovery
  after it. A read or pulse starts only after a cycle with busy low, so a
  busy that rises without a pulse can meet a strobe in its first cycle. If
  busy stays high for WATCHDOG_LIMIT cycles of a wait, the watchdog ends the
  command with BUSY_TIMEOUT and lowers the program enable at once. The
  command gives no read or pulse after its timeout, and BUSY falls once it
  has completed its chain rotation (section 20.2).
* Every fuse address is below FUSE_BITS, and no address ever wraps.
  ``o_fuse_addr`` and ``o_fuse_margin`` have a meaning only while a read
  strobe, its access time or a pulse runs. They are not reset.
* No read strobe is given in the first T_FUSE_ACC cycles after the block
  reset, because the macro may still finish an access that the reset cut.
* The block reset may end a pulse, or lower the program enable during the
  recovery. The macro takes either as an aborted program of that fuse, which
  leaves it part-blown.

19 Fuse sessions
================

The fuses hold a list of sessions packed from fuse 0 upward without gaps. A
session is a 32-bit header, a payload of length fuses, and a 16-bit CRC.
Each session holds one complete chain image.

19.1 Header
-----------

Header bit i is fuse start + i.

===== ====== ===============================================================
Bits  Field  Meaning
===== ====== ===============================================================
7:0   marker 0xA5
23:8  length Payload fuses
31:24 check  CRC-8 of bits 23:0
===== ====== ===============================================================

The check is a CRC-8 with polynomial x^8 + x^2 + x + 1, register starting at
zero, fed with header bits 0 to 23 in order and stored with its most
significant bit in bit 24. A header passes when its marker and check are
right and the whole session, start + 48 + length, fits in FUSE_BITS.

The CRC-16 has polynomial x^16 + x^12 + x^5 + 1 and a register that starts
at all ones. It takes the header and payload fuses in address order and is
stored with its most significant bit in the first of the 16 fuses after the
payload, so the register is zero after the whole session.

19.2 Payload
------------

The payload is a list of 9-fuse tokens. The first fuse of a token is its
kind and the next 8 hold a value, least significant bit first.

==== ======= ==============================================================
Kind Token   Value
==== ======= ==============================================================
1    Run     n - 1 for a run of n zero image bits, n from 1 to 256
0    Literal The next image bits in order, 8 of them, or the bits left at
             the end of the image with the unused value fuses 0
==== ======= ==============================================================

The encoder starts at image bit 0 and repeats: at a 0 bit it writes a run
of every zero up to the next 1, the end of the image or 256 bits, and at a 1
bit it writes a literal. A payload decodes correctly when its length is a
multiple of 9, no run passes the end of the image, and its tokens give
exactly CHAIN_BITS image bits. The unused value fuses of the last literal
are not checked by the decoder, but the session CRC covers them.

19.3 List end
-------------

The list ends without error at a header that reads all zero, or where fewer
than 32 fuses remain (LIST_FULL). A header that fails its check also ends
the list, because the start of the next session is not known; this is a
header error. The end of the programmed fuses (FUSE_END) is the start of the
header that ended the list, or FUSE_BITS minus the fuses left.

20 Repair controller
====================

20.1 Autoload and LOAD
----------------------

After the block reset ends, the controller runs the autoload without a
command. LOAD runs the same sequence. ``o_repair_valid`` is low from the
start of either until its end.

1. The check pass reads the list in order. A session passes when its header
   passes, its CRC register ends at zero and its payload decodes correctly.
   The pass keeps the start of the last session that passes and counts the
   sessions that pass and fail.
2. The apply pass clears the shift stages, reads the last passing session
   again and shifts its image into the chain, one bit a cycle, exactly
   CHAIN_BITS bits. It checks the CRC and the decode again. If either fails,
   it clears the shift stages and runs once more (APPLY_RERUN). With no
   passing session there is no apply pass and the chain stays cleared.
3. The controller gives one update, sets FUSE_END and raises
   ``o_repair_valid``.

The outcome is given in the table below. Earlier sessions are never merged
with the applied one. The chain is not read back before the update, so a
repair register whose shift path is defective is found by a chain test
through the repair chain node, not by the autoload.

========================================= ============ ============== ======================
Case                                      RESULT       o_repair_error STATUS bits
========================================= ============ ============== ======================
Last passing session applied              OK           0              FALLBACK when a later
                                                                      session failed
No passing session                        OK           0              NO_SESSION
Apply pass failed twice                   APPLY_FAILED 1              APPLY_RERUN; cleared
                                                                      chain applied
Watchdog                                  BUSY_TIMEOUT 1              cleared chain applied
========================================= ============ ============== ======================

A header that fails its check counts as a failed session, so FALLBACK is
set when such a header follows the applied session. SESSIONS bits 31:16
read 0 when no session was applied (APPLY_FAILED and a timeout included),
and the session counters stop at 255.
HEADER_ERROR and LIST_FULL report how the list ended. LOADED is set when the
autoload or LOAD reached the end of the list without a header error and
ended without a timeout, and PROGRAM needs it. After a timeout FUSE_END
keeps its value. NO_SESSION and FALLBACK are then clear, and the session
counts, HEADER_ERROR and LIST_FULL give what the check pass met before the
timeout. A LOAD start clears DROPPED.

A session cut by a reset before its CRC is complete fails its CRC and is
skipped. A session cut inside its header fails its header check, so every
later autoload ends the list there and PROGRAM is refused from then on.

20.2 PROGRAM
------------

PROGRAM writes the repair that the update stages hold as a new session at
FUSE_END. It is refused before any pulse, with the first reason that applies
in this order: the tester holds chain access (REFUSED_CHAIN_HELD), KEY does
not hold 0xF05EC0DE (REFUSED_KEY), LOADED is clear (REFUSED_NOT_LOADED),
DROPPED is set (REFUSED_DROPPED). KEY is cleared by every PROGRAM write,
also by one that is ignored because another command runs.

When none of these applies, the controller captures the update stages into
the shift stages and rotates the chain three times, feeding its tail back to
its head:

1. The size pass encodes the image to find the payload length. An all-zero
   image is refused (REFUSED_EMPTY), and so is a session that does not fit in
   FUSE_BITS - FUSE_END fuses (REFUSED_NO_ROOM).
2. The program pass raises the program enable and gives one pulse to every
   fuse that holds a 1, header first, then payload, then CRC, in address
   order. The chain rotates on while the pulses run.
3. The verify pass reads the session back at margin and compares every fuse.
   A fuse that reads 0 where the session has a 1 gets another pulse and is
   read again, up to MAX_PULSES pulses in all. A fuse still 0 ends the
   command with FUSE_NOT_BLOWN, and a fuse that reads 1 where the session has
   a 0 ends it with FUSE_UNEXPECTED. Either way FAIL_ADDR holds the fuse
   address. Fuses are verified in address order, so the first failing fuse
   ends the command. The program pass counts as the first pulse of every
   fuse, so the verify pass gives a fuse at most MAX_PULSES - 1 pulses.

The size pass fixes the payload length L, and with it the session's end at
FUSE_END + 48 + L. The program and verify passes encode the image that the
chain gives in their own rotation, and its tokens must fill exactly L
payload fuses. A token that would start at or past FUSE_END + 32 + L, or a
CRC that would start before it, ends the command with IMAGE_CHANGED, and
FAIL_ADDR holds the fuse at which that token or CRC would start. That
segment and every later one get no pulse and no compare. The header and
tokens ahead of it have had their pulses (program pass) or their compare
and any further pulses (verify pass), and a failing compare among them ends
the command first. So no fuse at or past the session's end is ever pulsed.

Each rotation also folds its image bits, in the order in which they leave
the tail, into an image signature: a CRC-16 with the session CRC's
polynomial and a register that starts at all ones. When the CRC segment of
the program or verify pass is due, the signature of that pass's rotation is
compared with the size pass's. A difference ends the command with
IMAGE_CHANGED, and FAIL_ADDR holds the CRC's first fuse. The CRC then gets
no pulse and no compare, so a session whose image changed in the program
rotation has an unwritten CRC, and a change in the verify rotation leaves
the CRC of the program rotation, which does not cover fuses blown by the
verify pass's extra pulses. Either way the next autoload skips the session
by its CRC, unless the CRC register happens to end at zero (about one
session in 65,536). A change that keeps both L and the signature is not
detected.

At the end the program enable falls and FUSE_END moves past the session
whether or not it passed, because its fuses can no longer be used. This
holds for every PROGRAM that passes the size pass, also for BUSY_TIMEOUT
before the first pulse. A watchdog expiry in the cycle of a failing compare
or of IMAGE_CHANGED gives BUSY_TIMEOUT, and FAIL_ADDR then holds the fuse of
that failure. The session is not applied to the chain, because the update
stages already hold it. A rotation that a failure cuts short is completed,
so a sound chain holds the captured image when the command ends.

20.3 Other commands
-------------------

The command codes are listed below. Every other code, 0 included, is
refused with REFUSED_UNKNOWN.

==== =============
Code Command
==== =============
1    LOAD
2    PROGRAM
3    READ_FUSE
4    CHAIN_ACCESS
5    CHAIN_RELEASE
==== =============

READ_FUSE reads the word given in COMMAND bits 31:16, at margin when bit 4
is set, into FUSE_DATA; a word past the last one is refused
(REFUSED_ADDRESS). CHAIN_ACCESS and CHAIN_RELEASE give and take back the
tester's chain access (section 17.2) and end at once with OK. A code not in
the table is refused (REFUSED_UNKNOWN).

A command takes effect in the cycle after its write. One command runs at a
time. CHAIN_ACCESS and CHAIN_RELEASE end in the cycle in which they take
effect, so a command written in that cycle is accepted. A command written
while the controller is idle is accepted, even when it is then refused for a
reason of its own: COMMAND reads it and CMD_REFUSED is cleared. A command written while another runs, or during the autoload, is
ignored: it sets CMD_REFUSED and leaves RESULT and the running command as
they are. LOAD and PROGRAM are refused while the tester holds chain access.

20.4 Registers
--------------

The controller's registers are at 0x0100 + offset in the register node.
Writes to read-only registers are refused by the node. Bits above a field
are ignored on write and read as 0. Writes to PULSE_WIDTH, PROG_TIMING and
MAX_PULSES act at once, also during a PROGRAM, and a pulse in progress keeps
the width it started with. Tester software therefore writes them before the
command.

====== =========== ====== ======================================================
Offset Name        Access Meaning
====== =========== ====== ======================================================
0x00   COMMAND     RW     Bits 3:0 code, bit 4 margin, bits 31:16 word address;
                          reads the last command accepted
0x01   STATUS      RO     Status bits (table below)
0x02   RESULT      RO     Bits 7:0 result of the last command or autoload
                          that has ended, bits 11:8 its command code (0
                          for the autoload)
0x03   SESSIONS    RO     Bits 7:0 sessions passed, 15:8 failed, 31:16 start
                          of the applied session
0x04   FUSE_END    RO     Bits 15:0 end of the programmed fuses
0x05   FAIL_ADDR   RO     Bits 15:0 failing fuse of the last PROGRAM
0x06   FUSE_DATA   RO     Word of the last READ_FUSE
0x07   KEY         WO     Program key, reads 0
0x08   PULSE_WIDTH RW     Bits 15:0 pulse width in cycles, reset 320. A 0 is
                          kept and acts as 1
0x09   PROG_TIMING RW     Bits 15:0 PROG_SETUP, 31:16 PROG_HOLD, reset 16 each
0x0A   MAX_PULSES  RW     Bits 3:0, 1 to 15, reset 8. A 0 is kept and counts
                          as 1
====== =========== ====== ======================================================

The STATUS bits are listed below. DROPPED and CMD_REFUSED are sticky.
CMD_REFUSED is cleared when a command is accepted.

========= ============ ==========================================================
Bit       Name         Meaning
========= ============ ==========================================================
0         BUSY         A command or the autoload runs
1         REPAIR_VALID Copy of o_repair_valid
2         REPAIR_ERROR Copy of o_repair_error
3         CHAIN_ACCESS The tester holds chain access
4         DROPPED      A strobe of the repair chain node was dropped
5         NO_SESSION   The last autoload found no passing session
6         FALLBACK     A session after the applied one failed
7         HEADER_ERROR The list ended at a failing header
8         APPLY_RERUN  The apply pass ran twice
9         CMD_REFUSED  A command was written while another ran
10        LIST_FULL    The list ended with fewer than 32 fuses left
11        LOADED       FUSE_END is known, PROGRAM can run
15:12     COMMAND      Code of the running or last command, 0 until the first
                       command after the block reset
========= ============ ==========================================================

The result codes are listed below.

==== ===================== ===================================================
Code Name                  Meaning
==== ===================== ===================================================
0    NONE                  No command has ended since reset
1    OK                    Ended normally
2    REFUSED_KEY           PROGRAM without the key
3    REFUSED_NOT_LOADED    PROGRAM without LOADED
4    REFUSED_DROPPED       PROGRAM with DROPPED set
5    REFUSED_EMPTY         PROGRAM of an all-zero image
6    REFUSED_NO_ROOM       The session does not fit in the fuses left
7    REFUSED_CHAIN_HELD    LOAD or PROGRAM while the tester holds access
8    REFUSED_UNKNOWN       Unknown command code
9    REFUSED_ADDRESS       READ_FUSE past the last word
10   FUSE_NOT_BLOWN        A fuse stayed 0 after MAX_PULSES pulses
11   FUSE_UNEXPECTED       A fuse read 1 where the session has 0
12   APPLY_FAILED          The apply pass failed twice
13   BUSY_TIMEOUT          The fuse busy watchdog expired
14   IMAGE_CHANGED         The chain gave another payload length or image
                           signature than in the size pass
==== ===================== ===================================================

20.5 Time bounds
----------------

The autoload ends within 1.05 x (CHAIN_BITS x apply passes + fuse words read
x (T_FUSE_ACC + 1)) + 64 cycles of the end of the block reset. PROGRAM ends
within 1.05 x (pulses x (PULSE_WIDTH + recovery) + PROG_SETUP + 3 x
CHAIN_BITS + fuse words read x (T_FUSE_ACC + 1)) + 64 cycles of its write,
where recovery is the cycles for which the macro holds busy after a pulse
and fuse words read counts the read strobes given.
The chain moves one bit a cycle whenever the decoder has a bit, and fuse
reads run ahead of the decoder.

21 Reset
========

The block reset clears every node, the controller and both stages of every
repair register, ends a program pulse and lowers the program enable in the
cycle in which it is first low, and starts the autoload when it ends. The
network reset clears only the nodes: their registers, their error state and
their chain controls, which are low in every cycle in which the reset is
low. It does not touch the controller, the fuses or the repair registers,
and a command or autoload in progress runs to its end, including chain
access held by the tester. A register write cut by either reset before its
last bus word changes nothing. Bus words at the input while a reset is low
are dropped, and words in the network are lost. In the first cycle of a
reset a node still shows the word that it registered before, and from the
next cycle its ``o_sn_valid`` and ``o_sn_error`` are low until the reset
ends. A command whose write's last bus word was at the register node's input
takes effect even if a network reset begins in the next cycle. Chain access
is kept over the network reset, but the repair chain node's ENABLE and SLOT
are cleared, so the tester writes them again before it scans. Each reset is
at least two cycles long, and after each the first valid bus word is a
header.

22 Meeting rules
================

The outcome where two requests meet is given below.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Requests
     - Outcome
   * - A command while another command or the autoload runs
     - Ignored, CMD_REFUSED set, the running command is not disturbed
   * - CHAIN_ACCESS during the autoload or LOAD
     - Ignored as above, access is not given
   * - Network reset during a command or the autoload
     - The command runs to its end, the repair chain node's strobes are
       dropped while the reset is low
   * - Block reset during a program pulse
     - The pulse and program enable end in the first cycle of the reset, the
       session is skipped or ends the list at the next autoload (section 20.1)
   * - Repair chain node strobe while the controller owns the chain
     - Dropped, DROPPED set
   * - Repair chain node strobe and a LOAD start in one cycle
     - The strobe is dropped and DROPPED stays set. With the register node
       first on the bus this cannot happen
   * - CHAIN_ACCESS and CHAIN_RELEASE in consecutive data words
     - Both are accepted, and a strobe after the release is dropped
   * - SCAN right after a CAPTURE
     - Scan enable is high again from the cycle the CAPTURE's last word is at
       the output, so the first frame shifts
   * - Write to ENABLE, SLOT, CAPTURE_AT or FRAME_WORDS
     - Acts from the next packet, because packets never overlap
   * - STATUS write of 1 and a status event in one cycle
     - The event wins, the bit stays set
   * - Two nodes with different FRAME_WORDS
     - Framing differs and the network's behaviour is not defined; FRAME_WORDS
       is written by broadcast and checked by reading each node
