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
disturb (RD), over-erase (OE) and stuck-at (SA). The program configures every
present wrapper for the whole of its macro, runs 26 elements in continue mode
and ends. It fills 62 of the 64 words. The last two words hold END.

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
5       WRITE_REG PROG_WIDTH 512          Program pulse, cycles
6       WRITE_REG SOFT_WIDTH 128          Soft-program pulse, cycles
7       WRITE_REG ERASE_WIDTH 256         Erase pulse, prescaler ticks
8       WRITE_REG ERASE_PRESCALE 255      256 cycles a tick
9       WRITE_REG MAX_PULSES 0x488        Program 8, erase 8, soft program 4
10..61  ELEMENT, element word (26 times)  Section 2
62, 63  END                               Program done
======= ================================= ====================================

The program writes no spare map. Every sector of every macro must be marked
spare through the system port before START, or the first element is refused
with END_NOT_SPARE.

2 Elements
==========

The notation below follows the usual March form. ⇑ walks the addresses up,
⇓ walks them down and ⇕ marks an erase element, which visits sectors only.
r1 reads the erased word, r0 reads D, p programs D and e erases. D0 is
background 0 (all zeros), Dk is background k (bit i of the word is bit k-1 of
i) and ~Dk is its inverse. Every walk is binary and row-fast. Element ids are
copied into the fail records, so a record names the element that found it.

The table lists the elements in program order with the fault classes that
each one sensitizes or observes. Below and above refer to the position of the
aggressor word relative to the victim word in the up walk.

=== ======================== ======== ====================================================
Id  Element                  Erase    Targets
=== ======================== ======== ====================================================
1   ⇕(e)                     Sectors  OE by the over-erase sweep, SA0 by the erase verify
2   ⇑(r1, r1, r1, p D0)               RD, GPD and DPD with the aggressor below, SA1
3   ⇓(r0, p D0)                       GED and DED with the aggressor above
4   ⇑(r0 D0)                          GED and DED with the aggressor below
5   ⇕(e)                     Mass     Erased start state
6   ⇓(r1, p D0)                       GPD and DPD with the aggressor above
7   ⇕(e)                     Mass     Erased start state
8   ⇑(r1, p D1, r0 D1)                GPD inside the aggressor word
9   ⇕(e)                     Mass     Erased start state
10  ⇓(r1, p ~D1, r0 ~D1)              GPD inside the aggressor word
11  ⇕(e)                     Mass     Erased start state
12  ⇑(r1, p D2, r0 D2)                GPD inside the aggressor word
13  ⇕(e)                     Mass     Erased start state
14  ⇓(r1, p ~D2, r0 ~D2)              GPD inside the aggressor word
15  ⇕(e)                     Mass     Erased start state
16  ⇑(r1, p D3, r0 D3)                GPD inside the aggressor word
17  ⇕(e)                     Mass     Erased start state
18  ⇓(r1, p ~D3, r0 ~D3)              GPD inside the aggressor word
19  ⇕(e)                     Mass     Erased start state
20  ⇑(r1, p D4, r0 D4)                GPD inside the aggressor word
21  ⇕(e)                     Mass     Erased start state
22  ⇓(r1, p ~D4, r0 ~D4)              GPD inside the aggressor word
23  ⇕(e)                     Mass     Erased start state
24  ⇑(r1, p D5, r0 D5)                GPD inside the aggressor word
25  ⇕(e)                     Mass     Erased start state
26  ⇓(r1, p ~D5, r0 ~D5)              GPD inside the aggressor word
=== ======================== ======== ====================================================

Every erase after the first is a mass erase, which takes one pulse for the
whole macro instead of one per sector. The first erase is done sector by
sector so that each sector's erase is tested once.

3 Detection
===========

3.1 Disturbs between words
--------------------------

A program disturb raises an erased victim past the read reference, and it is
seen by the first read that expects the erased level. With the solid
background D0 every aggressor bit is programmed, and in elements 2 and 6 the
victim word is read as erased before its own program. Element 2 therefore
finds every victim that lies after its aggressor in the up walk, and element 6
finds every victim that lies after it in the down walk. A drain-disturb
victim sits in the same bit position as its aggressor, so every background
gives both cells the same data, and the victim is only seen when a walk reads
it before programming it.

An erase disturb lowers a programmed victim below the read reference and is
seen by a later read-0. After element 2 every word is programmed. A victim
below its aggressor was programmed before the aggressor pulse of element 2,
and element 3 reads it before programming it again. A victim above its
aggressor is programmed again by element 3 before the aggressor, and element 4
reads it. Note that the victim is saturated by then, and the smallest erase
disturb still takes it below the read reference.

3.2 Disturbs inside a word
--------------------------

A program disturb victim in the aggressor word is only seen when D leaves it
erased while D programs the aggressor bit. Elements 8 to 26 program D1 to D5
and their inverses and read each word right after its program. Bit positions
b and c that differ in one of the index bits 0 to 4 are separated by one of
these backgrounds, which covers 98.1% of the ordered bit pairs of a 72-bit
word. The remaining pairs differ only in index bits 5 or 6 (for example bits
4 and 36). Erase-disturb victims are never in the aggressor word.

3.3 Read disturb, over-erase and stuck-at
-----------------------------------------

Every read of a word, at any margin, raises a read-disturb victim. After
element 1 the victim has taken the erase-verify and the over-erase reads,
and the three reads of element 2 see it while it is still erased. The
smallest read disturb turns the bit to 0 by the fifth read, so the third
r1 of element 2 finds every read-disturb victim.

An over-erased cell stays below the over-erase reference after any full
erase, so the sweep of element 1 records OVER_ERASE_REPAIRED and soft-programs
it. A stuck-at-0 cell never passes the erase verify of element 1, and a
stuck-at-1 cell never passes the program verify of element 2, whose D0
programs every bit.

4 Operation count
=================

The table gives the macro operations of one fault-free run per word of the
macro. A program pulse is followed by one program-verify read, and every erase
is followed by one erase-verify and one over-erase read of each word.

=============================== ============ =========================
Operation                       Per word     Time per operation
=============================== ============ =========================
Read, normal margin             26           T_ACC
Program pulse                   13           PROG_WIDTH + T_HV
Program-verify read             13           T_ACC
Erase-verify read               12           T_ACC
Over-erase read                 12           T_ACC
=============================== ============ =========================

The macro also takes 2^SECTOR_BITS sector erase pulses and 11 mass erase
pulses, each of ERASE_WIDTH x (ERASE_PRESCALE + 1) + T_HV cycles. For a full
macro (131,072 words) at nominal timing this adds up to 897,253,526 cycles,
14.0 s at 64 MHz. The figure is computed from the counts and was not
simulated at full size.

5 Measured results
==================

The ROM program was run on the small geometry of the top-level tests
(4 sectors of 8 rows of 4 words). The table gives the results.

======================================= ========= ======= ===== ============================================
Measurement                             Build     Result  Limit Make target
======================================= ========= ======= ===== ============================================
Run time, nominal widths, one macro     Shared    1.0030  1.02  ``make test`` (campaign_rom_run_time)
Run time, nominal widths, four macros   Dedicated 1.0039  1.02  ``make test`` (dedicated_rom_run_time)
Fault detection, 2,000 faults           Dedicated 99.95%  98%   ``make campaign``
Fault detection, 2,000 faults           Shared    99.95%  98%   ``make test`` (campaign_shared)
Records of the fault-free run           Both      0       0     ``make test`` (campaign_control)
======================================= ========= ======= ===== ============================================

The run time is counted from the first element (START on the dedicated
build) to the end of the last element and divided by the sum of the model's
time under pulse, T_HV per pulse and T_ACC per read. With four macros each
element is charged with its slowest macro.

The campaign draws one fault per run with the model's draw function, the
kinds in turn (286 disturb and read-disturb faults of each kind, 285 OE and
285 SA). A run detects its fault when it logs any record, OVER_ERASE_REPAIRED
included. The campaign runs at scaled widths (program 8, soft program 4,
erase 4 ticks of 2 cycles), which the model counts in units of the configured
width. Two fault runs (OE and SA1) at both nominal and scaled widths gave
the same records.
Fault i of campaign seed s is drawn after the drawing thread is seeded with
s x 1,000,003 + i, so both builds draw the same faults. The dedicated build
runs the ROM's words from the instruction RAM with only
the four width values replaced, one fault per macro and run. The shared build
replays the ROM's instructions as APB accesses from the testbench.

The detection per class is given below.

===== ======== ======== =========
Class Faults   Detected Percent
===== ======== ======== =========
GPD   286      285      99.65
GED   286      286      100.00
DPD   286      286      100.00
DED   286      286      100.00
RD    286      286      100.00
OE    285      285      100.00
SA    285      285      100.00
===== ======== ======== =========

The one miss is a gate program disturb inside one word (aggressor 0x00033
bit 36, victim bit 4), a pair that differs only in index bit 5 (section 3.2).
On the shared build, campaign seeds 2 and 3 gave 100.00% and 99.95%, the
miss again of that kind.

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
campaign_width_scaling_sa  Shared    SA1 fault, same records at nominal and scaled widths
campaign_rom_run_time      Shared    Run-time target, one macro
campaign_log_pop           Shared    LOG_ADDR read right after a pop write
dedicated_rom_run_time     Dedicated Run-time target from START ROM, four macros,
                                     fault-free, nothing logged
dedicated_campaign_share   Dedicated Faults 0 to 399 of the campaign
========================== ========= ================================================
