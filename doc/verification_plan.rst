..
   ============================================================================
   verification_plan.rst: how the block is verified
   ============================================================================

===============================
Zarautz-MBIST verification plan
===============================

1 Approach
==========

The block is verified against the interface specification by a testbench
written from that document and the top's ports alone. Expected values come
from a transaction-level model of the engine and from a flash macro model,
never from the design. The hardest units (decoder with address and background
generators, sequencer, diagnosis, functional arbiter, wrapper and APB block)
also have testbenches of their own. The simulator of record runs every test,
and the tests stay compatible with Verilator so that line and branch coverage
can be measured there.

A test passes when the simulator exits 0, its log holds no ``TEST FAILED``
line, and it holds the line ``TEST PASSED (N checks)``. N is the number of
comparisons of a seen value against an expected one that the testbench made,
and it must be above 0, so a testbench that ends early cannot pass. Every
test carries a cycle watchdog. ``make test`` runs all tests listed in the
``tests.list`` files beside the testbenches and prints one line a test and a
closing count. Tests listed in ``dv/known_issues.list`` still run, and their
failures are reported there instead of failing the target.

2 Testbench
===========

2.1 Flash macro model
---------------------

The macro model (``dv/model``) keeps a threshold state per cell, the four read
references, T_ACC and T_HV timing, pulse time counted in units of the
configured width, and the injectable fault kinds. It checks the macro
protocol of the interface specification, section 2, on every cycle and
counts each violation as an error. Its physics and fault parameter ranges
are given in the flash model section of this documentation.

2.2 Top-level testbench
-----------------------

The top-level testbench (``dv/tb``) contains an APB4 agent, an AHB-Lite agent
with random functional read traffic, a monitor per macro that rebuilds the
macro operations from the pins (split pulses merged), the transaction-level
engine model, and a scoreboard. For the element, the configuration and the
responses the monitor observed, the model predicts every macro operation in
order and every result: fail log, overflow, ERR registers, histogram and
STATUS at finish.

Stimulus is drawn once per transaction from constrained classes that both
top-level testbenches share (``dv/tb/zmb_stim_pkg.sv``): March element, test
range, wrapper settings, macro fault, AHB transfer, APB access, system
command and reset. Each class holds its legal and error mix as weights, with
one named constraint block per kind, and 72-bit payloads are filled after the
draw. The seeds are fixed. The shared tests run at T_ACC 2, 3 and 4, and the
dedicated tests at 2 and 4. The fault campaign draws its faults from a class
of the same kind whose constraints hold the fault parameter ranges and
placement rules of the flash model.

The dedicated testbench (``dv/tb_dedicated``) drives the system port and
checks every wrapper through its own macro model and op monitor. Its random
tests add two kinds of run. dedicated_random_program runs drawn RAM programs
(selects, loops, forward jumps, fail branches, illegal words, refused and
accepted elements) under functional reads of a sector outside the test range,
with a link reset at a drawn cycle, against a run of the program from the
specification for every placement of the reset. dedicated_random_halt runs a
halt-mode March on drawn stuck-at cells once quiet and once under traffic,
answers each halt with the same drawn continue, abort or link reset, and
compares the ops, halts and results of every wrapper.

2.3 Invariants
--------------

The invariants below are checked throughout every top-level test.

===================================== ============================================
Invariant                             Where it is checked
===================================== ============================================
One macro operation outstanding       Macro model protocol checks and assertions
The WIR never changes while locked    Wrapper assertion, ELEMENT reads while locked
No fail lost or duplicated            Diagnosis assertion, scoreboard count of log
                                      pops plus overflow against predicted fails
Functional read within L_idle + 4     Read latency checker bound into both tops
Every output known outside reset      Checker bound into both tops, from the
                                      second cycle after the first reset
===================================== ============================================

2.4 Register headers
--------------------

The register headers (``sw/zmb_regs.h`` for the APB block, ``sw/zmb_sys.h``
for the system port of the dedicated variant) are checked by two top-level
tests in which a C driver, written against the headers alone, is called
through DPI-C and each of its bus accesses is performed by the testbench. In
top_driver the driver reads the reset values on the shared top, configures
range, macro, mode, pulse widths, pulse maximums and spare map, composes each
element from the header's field macros, starts it, polls STATUS and sends
continue after reading ERR at each halt. At the end of each element it reads
STATUS, ELEMENT, ERR, OVERFLOW, the whole fail log and the histogram, and
clears log and histogram. Its decoded fields are compared with the engine
model over 17 elements, which give READ, PROGRAM, ERASE, OVER_ERASE_REPAIRED
and OVER_ERASE records, a full log with overflow, two halts and every refusal
code. Every constant and field macro of both headers is compared with a
transcription of the register tables of the interface specification kept in
the testbench. In dedicated_driver the driver loads a RAM program built from
the system port header, runs it and reads every wrapper back over the system
port, and the macro operations are compared with the prediction.
``make test`` first builds the driver as C99 and as C++11 with warnings as
errors (``make sw-check``).

3 Protocol models
=================

The preemption protocol and the result stream are model-checked with Rumur.
``make model`` generates each verifier, compiles it and runs it on one thread
with a limit of five minutes. It fails on a translation or compile error, a
time-out, an error found or a result it cannot parse. It is not part of CI.

``dv/protocol/preempt.m`` models one macro, its sequencer and the functional
port cycle by cycle. In each cycle it chooses freely an AHB address phase, an
abort, a top or link reset, a queue entry, the kind of the next op and the
verify result of a read. The start states take T_ACC from 2 to 4 and T_HV 2
and 3. Program pulses last 2 cycles and erase pulses 3, with verify retries
up to two pulses. Erase sweeps cover two words, and each sweep read is issued
before the word ahead of it is judged. The port owns the pins as the design
does, copies a suspended erase, and releases the macro after the first cycle
without a preempt. Top resets last two or more cycles and link resets
exactly two.

The preempt model checks the following:

- the macro protocol of the interface specification, section 2;
- every read returns the data of one whole access on its own address;
- the port drives only a yielded macro or an erase it is lowering;
- no erase falls under a functional read, and no suspended erase is lowered
  under a live preempt outside reset;
- the time under every pulse equals its width;
- a command that ends normally has completed every op;
- every functional read waits at most max(T_ACC, T_HV + 1) cycles more than
  an idle read, and at most L_idle + 4 in all, with one abort and one top or
  link reset per run;
- the command and every waiting read can always end.

It leaves out several macros and the macro switch, mass erase, the over-erase
sweep and soft program, halt mode, the busy watchdog and ERROR responses. It
takes at most one abort and one reset per run, and no link reset longer than
two cycles. Unknown power-up state is left to the gate-level reset run.
Addresses are reduced to two test addresses and the port's address, and
every new test access moves to the other test address.

``dv/protocol/result_stream.m`` models the op queue with two entries, the
sequencer with free stalls and free pass or fail of four ops, the two
diagnosis stages in halt and continue mode, and the fail log cut down to two
records in three slots with a one-bit overflow counter and the saturated
flag. The register port pops and clears the log in any cycle, also after the
end record. A reference queue that follows the meeting rules of the interface
specification, section 10, is compared with the log every cycle. The model
checks that the queue never runs empty while ops remain, that in halt mode no
op starts after a failing op until continue, that pops return the fails in
order, that every fail is read, cleared, held or counted exactly once, and
that every command ends and the log can always be read empty. It leaves out
abort, reset, the histogram and ERR.

The runs of ``make model`` on one thread are listed below.

============== ========= ============ ============
Model          States    Rules fired  Run time
============== ========= ============ ============
preempt        48,540    2,093,580    35 s
result_stream  2,133     66,848       1 s
============== ========= ============ ============

Writing and running the models settled the points below, which the interface
specification states. A reset may cut a functional read short, so lowering
read ends an access without data. The port takes the address pins only at
the edge where it starts its read, with busy low. An abort does not lengthen
a waiting functional read (sections 8.3 and 10): the abort state yields to a
registered preempt on entry, whatever the suspend, and a wrapper in reset
yields at its first edge. Before the sequencer was changed to do so, the model
found three cases of L_idle + 5, which are now sequencer tests (the design
review, section 5).

4 Targets
=========

The targets of the requirements are measured inside ``make test``. Each
measuring test prints a line starting with ``TARGET``, and the runner collects
them in ``build/test/targets.txt``.

================================== ========================================
Target                             Limit
================================== ========================================
Functional read under test         L_idle + 4 cycles
Compare miss to error              8 cycles, ERR captured
Read-only element issue rate       One read every T_ACC cycles
ROM March run time                 1.02 x model pulse, recovery and read time
Fault detection                    98% of 2,000 seeded single faults
================================== ========================================

The read latency is measured at T_ACC 2, 3 and 4 (top_read_latency and its
T_ACC variants, dedicated_ahb_traffic). The ROM March run time is measured by
campaign_rom_run_time (one macro) and dedicated_rom_run_time (four macros),
and fault detection by campaign_shared in ``make test`` and by the full
campaign of ``make campaign`` on the dedicated build. campaign_gpd_pairs
programs a gate program disturb on every ordered bit pair of one word.

The ROM program's pulse settings are checked by dedicated_rom_nominal. A RAM
program and system writes leave other widths and maximums in the wrappers,
and the ROM run that follows must apply every program pulse for 512 cycles
and every erase pulse for 65,536 cycles, give 16 program pulses a word and 4
sector and 11 mass erases a macro, and leave the nominal values of the
interface specification in the registers. The dedicated campaign
(dedicated_campaign_share, dedicated_gpd_pairs, ``make campaign``) runs the
ROM's words without NOMINAL from the instruction RAM at the scaled widths,
and the shared replay writes the run's widths at NOMINAL.

5 Cover points
==============

The cover points below must each be hit by at least one test.

=== ===================================================================
#   Cover point
=== ===================================================================
1   Every op code, count mode, direction and fast order in an element
2   Every refusal class, and two refusal causes at once
3   Program passing after 1 pulse and after several, and exhausting
4   Erase re-pulse resuming at the failing word, and erase exhaustion
5   Over-erase repaired, and over-erase exhaustion
6   Mass erase
7   Fail log full in continue mode, with overflow counting
8   Fail log push and pop in one cycle, clear and push in one cycle
9   ERR_ADDR read in the cycle of a fail
10  Halt on a fail, on the last op of an element, then continue
11  Abort while running, while halted, and during a suspended erase
12  Busy watchdog timeout
13  Functional read during a test read, program pulse, soft program,
    erase pulse, recovery and verify sweep
14  Functional read in the final cycle of an erase pulse
15  Functional read to a spare sector of a locked macro (ERROR)
16  Reset during a pulse, a suspended erase and an AHB data phase
17  Access in the first cycle after reset on every port
18  A 72-bit background with all patterns and inverses
19  A fail on the last address of a down element
=== ===================================================================

6 Formal proofs
===============

``make formal`` proves properties of the units at small sizes with
SymbiYosys. Every property is also a concurrent assertion at the end of its
RTL module, so every simulation checks it too. A failed, undecided or
timed-out job fails the target. The jobs are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 30 36 16

   * - Job
     - Sizes
     - Properties
     - Proof
   * - op_queue
     - DEPTH 3
     - Order, no loss or duplication, no push when full or pop when empty
     - Full (k-induction)
   * - fail_log
     - Package sizes (16 records, 24-bit counter)
     - Every fail logged or counted once, count bound, clear rules, order
     - Full (k-induction)
   * - wrapper
     - 1 macro, 1-bit fields, T_ACC 2, watchdog 4
     - WIR and configuration stable while locked, refusal exactly when locked
     - Full (k-induction)
   * - func_arbiter
     - 2 macros, 1-bit fields, T_ACC 2, watchdog 4
     - Access only after preempt, yield and busy low, pins stable after busy, one grant
     - Full (PDR)
   * - flash_sequencer
     - 1-bit fields, T_ACC 2, widths up to 2
     - One operation outstanding, no start or pin change after busy, read held for the access, yield means nothing applied
     - Full (PDR)
   * - flash_sequencer_progress
     - 2-word macro, widths 1, at most 2 pulses
     - Every op taken ends within 48 cycles without preempt, abort or halt
     - Full (k-induction, depth 52)
   * - read_latency, read_latency_tacc3, read_latency_tacc4, read_latency_thv3
     - Shared top, 2 macros of 8 words, T_ACC 2, 3 and 4, T_HV 2 and 3
     - Every accepted functional read ends with OKAY within L_idle + 4 cycles
     - Full (PDR)
   * - read_latency_abort
     - As above, with aborts
     - As above
     - Full (PDR)
   * - busy_watchdog
     - Shared top, watchdog 4, busy unconstrained
     - A read starts within WATCHDOG_LIMIT cycles or gets ERROR at that cycle. A test wait ends at its WATCHDOG_LIMIT-th busy cycle with a TIMEOUT record and then the TIMEOUT end record
     - Full (PDR)
   * - read_latency_thv3_abort
     - Shared top, 2 macros of 8 words, T_ACC 2, T_HV 3, with aborts
     - Every accepted functional read ends with OKAY within L_idle + 4 cycles
     - Full (PDR)
   * - dedicated_read_latency, dedicated_read_latency_tacc3
     - Dedicated top, 2 macros of 8 words, T_ACC 2 and 3, T_HV 2, with aborts and link resets
     - As read_latency
     - Full (PDR)
   * - dedicated_read_latency_tacc4, dedicated_read_latency_link_thv3
     - As above at T_ACC 4, and at T_ACC 2 with T_HV 3, link resets of any length
     - As read_latency
     - Full (PDR)
   * - dedicated_read_latency_abort_tacc4, dedicated_read_latency_abort_thv3, dedicated_read_latency_tacc4_thv3
     - As above with aborts and link resets, at T_ACC 4, at T_HV 3, and at T_ACC 4 with T_HV 3
     - As read_latency
     - Full (PDR)
   * - dedicated_read_added_latency, dedicated_read_added_latency_tacc3
     - As above, T_ACC 2 and 3, T_HV 2, with aborts and link resets
     - Every accepted functional read ends within L_idle + 3 cycles, the added latency max(T_ACC, T_HV + 1)
     - Full (PDR)
   * - dedicated_busy_watchdog
     - Dedicated top, watchdog 4, busy unconstrained, with aborts and link resets
     - As busy_watchdog, for each wrapper
     - Full (PDR)

The shared latency and watchdog jobs run the shared top with the wrapper
replaced by the real sequencer under free ops and configuration, and the APB
block by free spare maps. The dedicated jobs run the dedicated top with the
serial front end and the real sequencer of each wrapper, under free ops,
configuration, start and abort. The controller and the link master are
replaced by free spare maps and free link resets of any length, and the
system port is left free. A timed macro is busy exactly in its pulses and the T_HV
cycles after them. AHB reads are free under AHB-Lite rules. The same
properties run in simulation as assertions at the end of the arbiter and the
sequencer, and as a read latency checker (``dv/tb/tb_read_latency_checks.sv``)
bound into both tops, so every top-level test checks the same bound. On the
dedicated top the checker also takes reads that meet an abort or a link
reset. On the shared top it leaves out reads that meet an abort, which the
shared jobs with aborts prove. A job on the known-issues list
that ends with a counterexample is reported as KNOWN-FAIL.

7 Coverage
==========

``make coverage`` builds every testbench under Verilator with line, branch
and user coverage and runs every registered test on its seed. Only a test
that passes by the runner's rule gives data. A failing test on the
known-issues list is reported and does not fail the target. The
configuration ``dv/coverage.vlt`` turns line and branch coverage off in the
testbenches and models, so only the RTL is measured, and their cover
statements stay counted. The data are merged with verilator_coverage, with
the instances of each module folded together, so an RTL line or branch
counts as covered when any instance reached it. The figures are the tool's
own summary of line points (statement blocks and case items) and branch
points (the arms of if and ?:). The target passes when both reach 90% and
every cover point of section 5 is hit.

Six items are excluded in the RTL by Verilator's coverage_off and
coverage_on pragmas, each with its reason on the line of the pragma: two
functions that run only at elaboration and four defaults that no valid state
reaches. The summary lists them, and a pragma without a reason or without
its closing pragma fails the target. The sequencer's margin function sets
its result in each case item and returns once, because case items that end
in a return are not counted.

A pragma that no longer hides an unreachable item would go unnoticed, because
Verilator builds no point for the lines it excludes. ``make coverage``
therefore also runs an exclusion check. It copies the repository into the
build folder with every pragma blanked to spaces, so that lines and columns
stay in place, builds the unit testbench of each unit that holds an
exclusion (address generator, background generator, controller, decoder and
diagnosis) from that copy, and runs their tests again. Every line
and branch point between a pair of pragmas must exist in that build and have
no hit. A pair that hides no point, a failed build or test, or a hit fails
the target. The check takes the unit testbenches only, because a second pass
over every test would double the run time. ``make coverage
COVERAGE_CHECK=all`` runs it over every test.

Each cover point is one or more cover statements, which
``dv/coverage_points.list`` names by file and label. Points 1, 2, 5 to 7, 10
to 15, 18 and 19 are taken from the decoder, sequencer, diagnosis and
arbiter state by a module bound into the shared top
(``dv/cover/tb_shared_state_cover.sv``). Points 16 and 17 are taken at the
ports of the shared top, and points 3, 4, 5, 8 and 9 in the sequencer and
diagnosis unit testbenches. A failed build, a failing test, a missing data
file, an unparsed data line, a failed call of verilator_coverage or a cover
statement that no test counted fails the target.

The figures of the release run are given in section 11.

8 Mutants
=========

``make mutants`` applies each row of the engine's table
(``dv/mutants/mutants.tsv``) and of the scan and repair block's table
(``dv/mutants/scan_repair.tsv``) to a copy of the repository and runs the
test that the row names. A mutant is killed when the test fails, an
assertion fires or the cycle watchdog ends the run. A build error or a
wall-clock time-out is no kill. The target prints the counts of each table
and of both.

Rows M01 to M30 were drawn once by ``dv/mutants/draw_mutants.py`` with seed
1, half on control lines. Later draws only add rows. ``make
mutants-draw-more`` draws such rows over units already drawn. ``shuf`` picks
each line and then its fault, reading a byte stream made from the seed, and
lines that a row already names are left out. M31 was drawn by ``shuf`` with
seed 2 over the control lines of the 17 drawn units, after the line of M03
was removed.

No fault of either table has been rewritten and no row has been drawn
again. Rows followed their lines when code moved, with their old and new
text unchanged, and the test column of M01, M03, M06, M11, M13, M15, M19,
M20, M22, M25, M26, M28 and M30 in this table, and of S02, S09, S12, S20 and
S28 in the block's table, was changed to a test that reaches the fault.

A row whose line is gone, or that no longer builds, fails the run unless
``dv/mutants/carried.list`` names the row that carries its fault on the line
now doing its job, or gives the reason its logic has left the design. Two
rows of this table are carried. The line of M03, which lowered the mass
erase flag in the abort branch of the wait state, was removed when an abort
that meets a preempted erase was made to park the erase first. Every raised
erase now leaves that branch through the release strobe of the pin block,
and M32 holds the mass erase flag on that line. The line of M23, the margin
of a sweep read started ahead of the check, was merged into the line that
sets the margin of every new read when the sequencer was split into three
modules. M33 puts the fault of M23 on that line with the test of M23, so it
is the fault of M30 with another test. M03 and M23 were run again at the
last commits that held their lines, and both were killed by their tests
(``erase_mass without erase`` and ``record of a finished command``), so
neither was a survivor when its line went.

When the sequencer was split, four of the lines that rows follow came to
stand for several old ones: M05 and M13 raise program and erase for every
pulse on the pin side, M26 returns every failing sweep word to its check, and
M30 sets the margin of every new read.

M13 and M28 are caught by sweep tests that step an abort or preempt from 6
cycles before to 3 after a point measured in an undisturbed run. M11 is
caught by the preempt test at T_ACC 4, M19 by the arbiter test at T_ACC 4,
and M31 (the wrapper's refused flag set in every locked cycle) by the wrapper
test. M29, the controller's link reset counter counting up, is the one waived
row of this table. It is proved equivalent by eqy for N_MACROS 1 to 4 as part
of ``make mutants``, and its waiver lapses when a proof does not pass. At
most two rows of each table may be waived, each with its reason and a proof
in ``dv/mutants/proofs.list``. A row that has a proof there but is not waived
is proved in the same run, and a proof that does not pass fails the target.

9 Netlist sign-off
==================

Before a release, ``make pnr`` lays out the shared build at full size and the
dedicated build reduced to one macro port at full geometry, at the slow and
fast corners. ``pnr/summary.py`` fails on a missing report, an unrouted net,
a wiring fault, a router or final DRC violation, or negative setup or hold
slack. ``make pnr-equiv`` proves the synthesized and the routed netlist of
each build equal to the RTL of that build, with the same top parameters. A
difference, an undecided run or a missing netlist fails the target.
``make pnr-gate`` simulates each netlist with the kit's cell models, without
timing and with every register unknown at the start, on the tests below.

The gate-level tests are listed below.

========= ========= ==============================================================
Test      Build     Checks
========= ========= ==============================================================
reset_x   both      Reset held for two cycles from unknown state. Every control
                    output is known in each of 32 idle cycles after it, no strobe
                    is high, the held pins are cleared, and the first transfers
                    after reset are known.
march     shared    Register reset values, writes and PSLVERR cases. An erase
                    element and a read-1, program, read-0 element over one spare
                    sector with a preempting functional read, finish without
                    error, the histogram, the model's words and AHB reads at
                    L_idle.
element   dedicated The same two elements from a RAM program loaded over the
                    system port, refused commands, done without fail, the
                    wrapper's registers and AHB reads including ERROR for a
                    missing macro.
========= ========= ==============================================================

10 Soak
=======

``make soak`` runs the random top-level tests of both variants on new seeds,
outside CI. It takes the tests of the two top-level test lists whose names
match SOAK_TESTS (every shared top-level test, and the dedicated traffic,
halt, system port, random program and random halt tests) and the longer runs
and further T_ACC variants of ``dv/soak/soak.list``. Each runs once on each
of SOAK_SEEDS seeds from SOAK_FIRST (40 from 1000 by default) instead of its
registered seed, and tests that differ only in their seed run once. A run
fails by the rules of section 1, on a TARGET line that reports FAIL, or on
the time-out, and every failing run fails the target. The target prints one
line per failing run and a table of runs and failing seeds per test.

The soak runs are listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 14 52

   * - Design and seeds
     - Runs
     - Result
   * - Before the sequencer and controller fixes of this release, seeds 1003 to 1039 (86 tests) and 1040 to 1069 (18 dedicated tests)
     - 3,182 and 540
     - Every run passed, except four that had compiled an unfinished testbench edit and pass on rerun. It found the START from the halted state fault and the left-out sweep read (design review, section 4)
   * - Release RTL, seeds 2000 to 2004 (90 tests)
     - 450
     - Every run passed

11 Release 1.0 sign-off
=======================

Every sign-off check of the requirements was run once for release 1.0 from a
clean clone of the release's RTL. The CI targets ran through ``.ci/run``
with an empty home folder and took 18 minutes. The table gives each check and
its outcome.

================== =========== =================================================
Check              Where       Outcome
================== =========== =================================================
``make lint``      CI          Passed. Both builds clean
``make test``      CI          Passed. 270 tests, 0 failed, no known failure
``make elab``      CI          Passed. Both builds clean
``make mutants``   CI          Passed. 29 of the 30 rows that run killed, M29 proved equivalent for N_MACROS 1 to 4
``make formal``    CI          Passed. 23 of 23 jobs full proofs
``make coverage``  CI          Passed. 270 tests, 99.3% of line points, 99.6% of branch points, 19 of 19 cover points, the 24 points behind the seven exclusions present and unhit
``make synth``     Outside CI  Passed. Shared +1.400 ns, dedicated +1.410 ns of
                               worst setup slack at the slow corner
``make pnr``       Outside CI  Passed. Every net routed with no DRC and no
                               negative setup or hold slack at either corner
                               on both builds, 4 of 4 netlists proved equal to
                               the RTL, 8 of 8 gate-level tests passed
``make model``     Outside CI  Passed. Both models without error
``make campaign``  Outside CI  Passed. 2,000 faults on the dedicated build,
                               100.00% detected in every class
``make soak``      Outside CI  Passed. 90 tests on seeds 2000 to 2004, 450 runs, 0 failed
================== =========== =================================================

The following were not run for the release. The full-size dedicated build
was synthesized and timed but not laid out, because past 40,000 cells it is
laid out with one macro port. The gate-level tests run without back-annotated
delays, and timing is signed off by the router's static timing analysis at
two corners. The formal proofs run at the small sizes of section 6, and the
protocol models leave out what section 3 lists. No test ran on silicon or on
a real flash macro. The fault campaign draws 2,000 single faults. It does
not try fault pairs, and it does not sweep the fault parameters beyond the
ranges of the flash model.

Scan and repair block
=====================

12 Approach
===========

The scan and repair block is verified against part two of the interface
specification by a top-level testbench written from that document and the
top's ports alone. One transaction-level model predicts every output bus
word and the error line, the chains and strobes of every core, the repair
chain and the repair pins, and the controller's registers. Its network part
runs cycle by cycle over every node, and its repair part walks the fuse list,
encodes sessions and predicts the outcome of each command from the eFuse
model's contents at the command's start. The parser, the two nodes, the fuse
port and the repair controller also have testbenches of their own, each with
an independent model in the testbench. The pass rule of section 1 holds for
every test.

13 Testbench
============

13.1 Models
-----------

The testbench models are listed below.

=================== ==========================================================
Model               Behaviour
=================== ==========================================================
zmb_core_model      Chains of given lengths that shift on the shift enable, a
                    capture function of the chain state with scan enable low,
                    update registers, and counts of strobes given with the
                    wrong scan enable
zmb_sram_model      512 rows of 64 cells, two spare rows and one spare column
                    behind the repair pins, stuck-at faults on cells, rows and
                    columns (spares included), a March self check and the
                    tester's repair analysis
zmb_efuse_model     Per-fuse blow state and faults (pre-blown, unblowable,
                    weak, margin-weak and flaky), busy during a pulse and its
                    recovery, and a count of every pin protocol error of the
                    specification's section 18
=================== ==========================================================

The fuse contents survive every reset of the design, so a test can program,
reset the block and check the autoload.

13.2 Invariants
---------------

These invariants are checked in every top-level test, as assertions bound
into the top or as checks of the scoreboard: every enabled node shifts
exactly once per frame, and the register node, the repair chain node and
the first core node agree on every packet boundary one cycle apart; chain
controls are low while a reset is low, and the error line stays high until a
reset; the repair chain has one owner, and while the tester holds access the
chain follows the repair chain node; no pulse runs without the program
enable, outside PROGRAM or outside the session's fuses; no fuse address
reaches FUSE_BITS; o_repair_valid rises only after the update of the applied
session; the eFuse model counts no protocol error.

13.3 Tests
----------

The top-level tests run on five tops: BUS_WIDTH 8, 16 and 32 with two or
three cores, a smallest top of one chain and 64 fuses, and a wide top of
five cores of 32 chains. Repair tests also run on a top of 1,024 fuses and 12
SRAMs, and the autoload bound tests on the reference sizes with T_FUSE_ACC 1
and 2. They cover each packet type at every bus width with counts of 0 and
more, back-to-back packets of every type, random valid gaps, frames of 1 to
255 words, slots at the last lane, every single and double header bit error
and every reserved type, each reset alone at every word position of seven
packet kinds and in random traffic, the tests found by the protocol model of
the framing, each review row of the plan (design review, section 6), every
command result and refusal, commands during commands and during the
autoload, both resets during commands, pulses and each autoload pass, and a
full SRAM repair flow from injected faults to the autoload after a reset.
The unit testbench of the repair controller also fills the array with the
session shapes that cost the check pass most for their fuses (shortest
passing sessions, sessions of the most tokens the encoder gives, long and
8-fuse failing sessions, each with and without a passing newest session) at
full size with T_FUSE_ACC 1, 2 and 4 (repair_ctrl_*check_pass).

A faulty repair chain is made by forcing one link between two repair
registers stuck at 0, stuck at 1 or inverting, right after the last shift of
the size or the program rotation of a PROGRAM (shifts are counted from the
capture). The model rotates the captured image with the same fault, encodes
the image of each pass against the payload length of the size pass and
compares its image signature with the size pass's at the CRC. Each case is
checked for its result, FAIL_ADDR, FUSE_END and the pulse count of every
fuse, no fuse at or past the sized session's end may be pulsed, and the chain
must have made whole rotations. A PROGRAM whose chain gave another image must
not end OK. A LOAD after the fault is released must skip the partial session
and apply the older session with FALLBACK, or no session. It must never apply
an image that the tester did not load, and a sound PROGRAM must follow it.
The tests are listed below.

========================= ====================================================
Test                      Case
========================= ====================================================
sr_rep_link_stuck_past    Stuck at 1 from the program rotation over zeros, so
                          the stream runs past the sized payload
sr_rep_link_stuck_short   Stuck at 0 from the program rotation over repairs,
                          so the CRC would start early
sr_rep_link_flip_past     Inverting from the program rotation over zeros
sr_rep_link_flip_short    Inverting from the program rotation over ones
sr_rep_link_verify_stuck  Stuck from the verify rotation: a stream that ends
                          short after two further pulses, the same with
                          MAX_PULSES 0 and 1 (FUSE_NOT_BLOWN), a stuck value
                          that changes nothing (OK), and two that keep the
                          payload length and end at the CRC by the signature,
                          one of them with a CRC that also covers the blown
                          fuses (SRAMs 9 to 11 at 7f80000, 50351d1 and
                          230222f, stuck at 1 on link 10)
sr_rep_link_verify_flip   Inverting from the verify rotation, which fails its
                          compare (FUSE_UNEXPECTED) before the length shows
sr_rep_link_signature     From the program rotation with the payload length
                          kept, so the signature ends the pass at the CRC:
                          stuck at 1 over sparse literals and inverting over
                          literals of seven ones at three links, and stuck at
                          0 over a run of 256 and a last 1
========================= ====================================================

Each of the first four runs the fault at a link near the tail, in the middle
and at the head of the chain of 12 repair registers.

The watchdog sweeps (sr_rep_timeout_sweep*) run on tops with a fuse watchdog
of 2, 3, 4 and 256 cycles. A clean PROGRAM gives the timing of the fuse pins,
and busy is then held high from each cycle of three windows in turn: the
last three pulses of the program pass to the fourth verify read, the re-pulse
of a weak fuse, and the last strobe of the command. Busy is released in the
cycle after the program enable falls. The model expects BUSY_TIMEOUT when a
strobe of the clean run falls after the first stuck cycle and OK otherwise.
Each point checks the result, FUSE_END, the pulses given, the fall of the
program enable, that no strobe follows the first stuck cycle, and the LOAD
that follows. The points of the first window are run again with the LOAD
written as soon as STATUS reads idle. The sweeps run every pulse width from the macro's shortest and
every recovery below the watchdog on a session whose CRC is zero, so that
the program pass ends waiting for its encoder, and one width on an ordinary
session.

14 Targets
==========

The targets of the block are measured in ``make test`` and printed as
``TARGET`` lines: bus throughput and latency and shifts per frame
(sr_net_targets_*), autoload time (sr_rep_autoload_time*,
sr_rep_autoload_bound_*, repair_ctrl_*_list, repair_ctrl_*check_pass) and
PROGRAM time at one pulse, many pulses, a dense image and the reset pulse
width (sr_rep_program_time*, repair_ctrl_*program). The autoload bound tests
fill the array with the shortest sessions, with literal sessions, or with
one session of as many tokens as fit. That session mixes literals with runs
of a few zeros, which the encoder never writes but the decode rules accept.
The tests run each layout with a passing newest session, with a newest
session that fails its CRC, and with no passing session, most ending with
fewer than 32 fuses left, and add 16 random mixes. Each layout's bound is
computed from the read strobes counted at the pins and the apply passes in
STATUS.
``make campaign`` runs the repair campaign of 1,169 single faults, 167 in
each of seven classes, and prints its misses by class. The classes are a
pre-blown, unblowable, weak, margin-weak or flaky fuse in the new session,
stuck SRAM cells that the tester's repair analysis must cover, and a repair
chain link that is stuck or inverting from the program or the verify
rotation and released after the PROGRAM. After a chain link fault the
autoload must apply the new repair, the older one or a cleared chain, whatever
the PROGRAM reported. sr_rep_campaign_small runs a fixed-seed subset of four
faults of each class in ``make test``.

15 Formal proofs and mutants
============================

``make formal`` proves six properties of the block at small sizes, each a
full proof by k-induction: two chained parsers at BUS_WIDTH 8 agree on every
word's meaning one cycle apart under any stream, gaps, failing headers and
resets (sr_framing); a scan node shifts exactly once per frame and never
outside a SCAN payload (sr_scan_shift); the repair chain follows the repair
chain node exactly while access is held and no strobe reaches it otherwise
(sr_chain_owner); pulses come only with the program enable and inside a
PROGRAM (sr_program_pulse); the fuse stream is off and no stream read is
open while no LOAD or PROGRAM pass runs and in the last cycle of one
(sr_stream_idle); and every pulse request and pin pulse lies at or above
FUSE_END and below the session end fixed by the size pass, whatever image
the chain returns in the later rotations (sr_pulse_address). The last two
are also bound as assertions into every top-level test. The autoload time
bound is not in the proof set. The mutant table of the block has 30 rows
drawn by shuf over its units, half in control logic, and ``make mutants``
runs them with the engine's rows. S04, which sets the margin select of the
register file's fuse request to 1 while that request is low, is waived. The
controller's request mux passes that margin only with the request, so eqy
proves the controller equal to its mutant, with every register matched, at
CHAIN_BITS and FUSE_BITS of 6 and 64, 864 and 2048, and 65,535 and 65,535.

S14 and S19 sit in the encoder's flush, which sends a token still held when
the last image bit has been taken. The last image bit always closes an open
run, and a one-bit literal is left over only when that bit ends a run, whose
token goes out in the same cycle. The flush therefore never finds a run (the
branch of S19, which keeps the zero count, is never entered), and it runs
only once that token is taken, with the output valid already set (S14 holds
the valid instead of setting it). Two proofs of each row run in ``make
mutants``. eqy proves the encoder equal to its mutant, with the run, literal
and valid registers unmatched so that PDR closes the loop between them. A
harness bound to the unmutated encoder proves both facts by k-induction from
reset under any inputs, so neither line ever changes a value the design
reaches. Both take CHAIN_BITS of 1, 2, 7, 8, 9, 255, 256, 257, 864 and
65,535, on both sides of the lengths where the state that the last bit can
meet changes. S14 is the block's second waived row. S19 is proved in the
same run but listed as a known issue, because a table may waive at most two
rows. The directed test repair_codec_flush drives every ending of the image
at eight chain lengths with back-pressure, session segments, starts and
resets around the last bit. It passes on the design and on both mutants. It
holds o_done and o_session_done to two cycles after the last take, a bound of
the test, not of the specification.
