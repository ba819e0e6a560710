..
   ============================================================================
   rom_march.rst: ROM March program of the dedicated variant
   ============================================================================

===========================
Zarautz-MBIST ROM March
===========================

1 Program
=========

The instruction ROM (``zmb_instr_rom``) holds one March test written for the
fault classes that section 2 of the article "SoC嵌入式flash存储器的内建自测试设计"
lists for embedded NOR flash, with stuck-at faults added: gate program disturb (GPD), gate erase
disturb (GED), drain program disturb (DPD), drain erase disturb (DED), read
disturb (RD), over-erase (OE) and stuck-at (SA). The program sets the range of
every present wrapper to the whole of its macro, writes the nominal pulse
settings, runs 28 elements in continue mode and ends. It fills 62 of the 64
words, and the last two words hold END.

The ROM has the ports below.

========= ====== ===== ==============================================
Port      Dir    Width Meaning
========= ====== ===== ==============================================
i_clk     in     1     Clock
i_read    in     1     Read strobe
i_addr    in     6     Word address
o_data    out    32    Instruction word, registered
========= ====== ===== ==============================================

The ROM has one parameter, SECTOR_BITS (default 6). It sets the SIZE value
that the program writes, 2^SECTOR_BITS sectors, so that a build with a small
macro runs the same program over its whole array. Every other word is
independent of the geometry. The read port is registered: the word addressed
in the cycle of ``i_read`` is on ``o_data`` in the next cycle and held until
the next read.

The words below make up the program.

======= ================================= ====================================
Address Instruction                       Effect
======= ================================= ====================================
0       SELECT 0xF                        Every present wrapper
1       WRITE_REG START_ADDR 0            Range starts at sector 0
2       WRITE_REG SIZE 2^SECTOR_BITS      Range is the whole macro
3       WRITE_REG MACRO 0                 The wrapper's own macro
4       WRITE_REG MODE 0                  Continue mode
5       NOMINAL                           Nominal pulse widths and maximums
6..61   ELEMENT, element word (28 times)  Section 2
62..63  END                               Program done
======= ================================= ====================================

The NOMINAL word writes PROG_WIDTH, SOFT_WIDTH, ERASE_WIDTH, ERASE_PRESCALE
and MAX_PULSES of every selected wrapper with the nominal settings of the
macro (program 512 cycles, soft program 128 cycles, erase 256 ticks of 256
cycles, at most 8 program, 8 erase and 4 soft-program pulses). So a ROM run
does not depend on values that a RAM program or WRAPPER_WRITE left in the
wrappers. One word is used instead of five WRITE_REG words because the 28
elements take 56 of the 64 words. A loop cannot shorten the program, because
the background of an element is a constant of its word and a loop body can
only repeat the same elements.

The program writes no spare map. Every sector of every macro must be marked
spare through the system port before START, or the first element is refused
with NOT_SPARE.

2 Elements
==========

The notation below follows the usual March form. ⇑ walks the addresses up,
⇓ walks them down and ⇕ marks an erase element, which visits sectors only.
r1 reads the erased word, r0 reads D, p programs D and e erases. D0 is
background 0 (all zeros), Dk is background k (bit i of the word is bit k-1 of
i) and ~Dk is its inverse. A program sets the bits where D is 0. Every walk is
binary and row-fast. Element ids are copied into the fail records, so a record
names the element that found it.

The table lists the elements in program order with the fault classes that
each one sensitizes or observes. Below and above give the address of the
aggressor word relative to the victim word.

=== ======================== ======== ====================================================
Id  Element                  Erase    Targets
=== ======================== ======== ====================================================
1   ⇕(e)                     Sectors  OE by the over-erase sweep, SA0 by the erase verify
2   ⇑(r1, p D1, r0 D1)                GPD and DPD with the aggressor below, GPD in the
                                      word, RD, SA1
3   ⇕(e)                     Mass     Erased start state
4   ⇑(r1, p ~D1, r0 ~D1)              As element 2 for the other half of the bits
5   ⇕(e)                     Mass     Erased start state
6   ⇓(r1, p D2, r0 D2)                GPD and DPD with the aggressor above, GPD in the word
7   ⇕(e)                     Mass     Erased start state
8   ⇓(r1, p ~D2, r0 ~D2)              As element 6 for the other half of the bits
9   ⇕(e)                     Mass     Erased start state
10  ⇑(r1, p D3, r0 D3)                GPD in the word
11  ⇕(e)                     Mass     Erased start state
12  ⇓(r1, p ~D3, r0 ~D3)              GPD in the word
13  ⇕(e)                     Mass     Erased start state
14  ⇑(r1, p D4, r0 D4)                GPD in the word
15  ⇕(e)                     Mass     Erased start state
16  ⇓(r1, p ~D4, r0 ~D4)              GPD in the word
17  ⇕(e)                     Mass     Erased start state
18  ⇑(r1, p D5, r0 D5)                GPD in the word
19  ⇕(e)                     Mass     Erased start state
20  ⇓(r1, p ~D5, r0 ~D5)              GPD in the word
21  ⇕(e)                     Mass     Erased start state
22  ⇑(r1, p ~D6, r0 ~D6)              GPD in the word
23  ⇓(p D7, r0 D7)                    GPD in the word
24  ⇕(e)                     Mass     Erased start state
25  ⇓(r1, p ~D7, r0 ~D7)              GPD in the word
26  ⇑(p D6, r0 D6)                    GPD in the word
27  ⇑(p D0)                           GED and DED with the aggressor above
28  ⇑(r0, p D0)                       GED and DED with the aggressor below, and read-back
                                      of element 27
=== ======================== ======== ====================================================

Every erase after the first is a mass erase, which takes one pulse for the
whole macro instead of one per sector. The first erase is done sector by
sector so that each sector's erase is tested once. The sector erase of
element 1 walks the sectors up.

Elements 23, 26 and 27 program over the pattern before them without an
erase. The content rule of the decoder allows this because the programmed
bits of the earlier pattern are a subset of those of the later one: ~D6
programs bits 32 to 63 and D7 bits 0 to 63, ~D7 programs bits 64 to 71 and D6
bits 0 to 31 and 64 to 71, and D0 programs every bit. Each such chain saves an
erase element, which the 64-word ROM needs.

3 Detection
===========

3.1 Disturbs between words
--------------------------

A program disturb raises an erased victim past the read reference, and it is
seen by the first read that expects the erased level. Elements 2, 4, 6, 8,
10, 12, 14, 16, 18, 20, 22 and 25 start on an erased macro and read each word
as erased before programming it. A victim that the walk reaches after its
aggressor is therefore found when D programs the aggressor bit. The up walks
include D1 and ~D1, which together program every bit, and the down walks
include D2 and ~D2. Every aggressor bit is thus programmed in an up walk and
in a down walk over erased victims, whichever side of the aggressor the victim
lies on. This holds for a drain-disturb victim, which sits in the same bit
position as its aggressor, and for a gate-disturb victim in any bit of
another word of the row.

An erase disturb lowers a programmed victim below the read reference and is
seen by a later read-0. Elements 27 and 28 pulse every bit of every word
twice, with the macro programmed. In element 27 a victim that the walk has
passed is already programmed when its aggressor pulses, and element 28 reads
it before programming it again. A victim that the walk has not reached in
element 28 is programmed when its aggressor pulses in element 28, and the
same walk reads it later. The smallest erase disturb (41) takes even a
saturated victim (90) below the read reference (50).

3.2 Disturbs inside a word
--------------------------

A program disturb victim in the aggressor word is only seen when D leaves it
erased while D programs the aggressor bit. Each program element reads the
word right after programming it. Dk programs the bit positions whose index
has bit k-1 clear, and ~Dk those with bit k-1 set. Two bit positions of the
72-bit word differ in at least one of the index bits 0 to 6, so one of the 14
patterns D1 to D7 and ~D1 to ~D7 programs the aggressor and leaves the victim
erased. In the chained elements 23 and 26 the victim is still erased, because
the pattern before programs a subset of the bits.

The table below gives the ordered bit pairs (aggressor, victim) that are
separated in this way. The figure is computed by counting, for all
72 x 71 = 5,112 ordered pairs of distinct positions, those whose indices
differ in an index bit of a pattern the program uses.

======================================= =============== ================
Patterns                                Pairs separated Share
======================================= =============== ================
D1 to D7 and inverses (this program)    5,112 of 5,112  100.00%
D1 to D5 and inverses                   5,016 of 5,112  98.12%
======================================= =============== ================

The 96 pairs that D6, D7 and their inverses add are those whose positions
differ only in index bits 5 or 6, for example bits 4 and 36 or bits 4 and 68.
Test ``campaign_gpd_pairs`` injects each of the 5,112 pairs into a word at the
smallest program disturb (30), four pairs a run in four words, and finds
every one (section 5).
Erase-disturb victims are never in the aggressor word.

3.3 Read disturb, over-erase and stuck-at
-----------------------------------------

Every read of a word, at any margin, raises a read-disturb victim. After each
erase a word takes the erase-verify read, the over-erase read, the r1 and the
program-verify read of the next element, and its r0 is the fifth read. The
smallest read disturb (8) takes an erased victim from 20 to 52 by then, so the
r0 reads 0 wherever D leaves the victim erased. D1 and ~D1 leave complementary
halves of the word erased, so element 2 or element 4 finds every read-disturb
victim.

An over-erased cell stays below the over-erase reference after any full
erase, so the sweep of element 1 records OVER_ERASE_REPAIRED and soft-programs
it. A stuck-at-0 cell never passes the erase verify of element 1, and a
stuck-at-1 cell never passes the program verify of element 2 or element 4,
which between them program every bit.

4 Operation count
=================

The table gives the macro operations of one fault-free run per word of the
macro. A program pulse is followed by one program-verify read, and every erase
is followed by one erase-verify and one over-erase read of each word.

=============================== ============ =========================
Operation                       Per word     Time per operation
=============================== ============ =========================
Read, normal margin             27           T_ACC
Program pulse                   16           PROG_WIDTH + T_HV
Program-verify read             16           T_ACC
Erase-verify read               12           T_ACC
Over-erase read                 12           T_ACC
=============================== ============ =========================

The macro also takes 2^SECTOR_BITS sector erase pulses and 11 mass erase
pulses, each of ERASE_WIDTH x (ERASE_PRESCALE + 1) + T_HV cycles. For a full
macro (131,072 words) at nominal timing and T_ACC = 2 this adds up to
1,100,415,126 cycles, 17.2 s at 64 MHz. The figure is computed from the counts
and was not simulated at full size.

5 Measured results
==================

The ROM program was run on the small geometry of the top-level tests
(4 sectors of 8 rows of 4 words, T_ACC = 2). The table gives the results.

======================================= ========= ============== ====== ============================================
Measurement                             Build     Result         Limit  Make target
======================================= ========= ============== ====== ============================================
Run time, nominal widths, one macro     Shared    1.0033         1.02   ``make test`` (campaign_rom_run_time)
Run time, nominal widths, four macros   Dedicated 1.0041         1.02   ``make test`` (dedicated_rom_run_time)
Fault detection, 2,000 faults           Dedicated 100.00%        98%    ``make campaign``
Fault detection, 2,000 faults           Shared    100.00%        98%    ``make test`` (campaign_shared)
GPD in one word, every bit pair         Shared    5,112 of 5,112 All    ``make test`` (campaign_gpd_pairs)
Records of the fault-free run           Both      0              0      ``make test`` (campaign_control, dedicated_rom_run_time)
======================================= ========= ============== ====== ============================================

The run time is counted from the first element (START on the dedicated
build) to the end of the last element and divided by the sum of the model's
time under pulse, T_HV per pulse and T_ACC per read. With four macros each
element is charged with its slowest macro.

The campaign draws one fault per run, the kinds in turn (286 disturb and
read-disturb faults of each kind, 285 OE and 285 SA). A run detects its fault
when it logs any record, OVER_ERASE_REPAIRED included. The campaign runs at
scaled widths (program 8, soft program 4, erase 4 ticks of 2 cycles), which
the model counts in units of the configured width. Two fault runs (OE and
SA0) at both nominal and scaled widths gave the same records (``make test``,
campaign_width_scaling and campaign_width_scaling_sa). The NOMINAL word of
the ROM would restore the nominal widths, so the dedicated build runs the
ROM's other words from the instruction RAM, one fault per macro and run,
after the scaled widths are written over the system port. The shared build
replays the ROM's instructions as APB accesses from the testbench, and its
NOMINAL word as writes of the run's widths. The ROM program itself, NOMINAL
included, runs from START at nominal widths in dedicated_rom_run_time and in
the dedicated top tests dedicated_rom_faults and dedicated_rom_nominal.

Each fault is a randomized transaction (``fault_draw`` in
``dv/campaign/tb_campaign_pkg.sv``) with the kind, the aggressor cell, the
victim cell and the parameters as random fields. Named constraints hold the
placement rules and the parameter ranges of the flash model: a gate-disturb
victim on the aggressor's word line, a gate erase-disturb victim outside the
aggressor word, a drain-disturb victim in the same bit and column of another
row, and the ranges 30 to 60, 41 to 70, 8 to 15 and -40 to 5. Fault i of
campaign seed s is drawn by one call of randomize() after the object is
seeded with s x 1,000,003 + i, so both builds draw the same faults. The
solver of Verilator, which runs the tests for coverage only, draws other
faults from the same seeds.

The detection per class is given below for campaign seed 1, on both builds.

===== ======== ======== =========
Class Faults   Detected Percent
===== ======== ======== =========
GPD   286      286      100.00
GED   286      286      100.00
DPD   286      286      100.00
DED   286      286      100.00
RD    286      286      100.00
OE    285      285      100.00
SA    285      285      100.00
===== ======== ======== =========

6 Tests
=======

The testbenches are in ``dv/campaign``. The tests below are registered in its
``tests.list``. The full campaign on the dedicated build runs in parallel
processes through ``dv/campaign/run_campaign.py``, which splits the 2,000
faults into one share a core and prints the same summary.

========================== ========= ================================================
Test                       Build     Checks
========================== ========= ================================================
campaign_control           Shared    Fault-free run at scaled widths logs nothing
campaign_shared            Shared    2,000 faults, detection target
campaign_width_scaling     Shared    OE fault, same records at nominal and scaled widths
campaign_width_scaling_sa  Shared    SA0 fault, same records at nominal and scaled widths
campaign_rom_run_time      Shared    Run-time target, one macro
campaign_log_pop           Shared    LOG_ADDR read right after a pop write
campaign_gpd_pairs         Shared    GPD in one word at every ordered bit pair, first
                                     victim bit 4 with aggressor bit 68, each found
                                     by a read of its word with the victim bit 0
dedicated_rom_run_time     Dedicated Run-time target from START ROM, four macros,
                                     fault-free, nothing logged
dedicated_campaign_share   Dedicated Faults 0 to 399 of the campaign, run from the RAM
dedicated_gpd_pairs        Dedicated GPD in one word, one pair a macro (aggressor and
                                     victim bits 68 and 4, 4 and 68, 36 and 4, 70 and
                                     38), first record at the victim word, run from
                                     the RAM
========================== ========= ================================================
