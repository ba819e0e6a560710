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

A test passes when the simulator exits 0 and its log holds ``TEST PASSED``.
Every test carries a cycle watchdog. ``make test`` runs all tests listed in the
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
===================================== ============================================

3 Protocol models
=================

The preemption protocol and the result stream were model-checked with Rumur
before their RTL was fixed. ``make model`` builds and runs both. It is not
part of CI.

``dv/protocol/preempt.m`` models one macro, one sequencer and the functional
port cycle by cycle, with a free choice each cycle of an AHB address phase,
an abort, a reset and the kind of the next test op. It checks that no read,
pulse or suspend change starts while busy, that the address never changes
while busy or during an access, that the functional port drives only a
yielded macro, that the time under every pulse equals its width, that no op
completes twice or is lost, that the added functional read latency stays at
or below 3 cycles, and that the command and every waiting read can always
end. It leaves out the watchdog, abort during recovery of an aborted pulse
after reset, several macros, and widths above 3 cycles.

``dv/protocol/result_stream.m`` models the op queue, the sequencer with free
stalls and free pass or fail of each op, and the two diagnosis stages, in
halt and continue mode. It checks that the queue never runs empty while ops
remain, that in halt mode no op starts after a failing op until continue,
that every fail is logged exactly once before the end record, and that every
command can end. It leaves out abort, the overflow counter and the
histogram.

Writing the models settled two points of the specification. A reset may cut
a functional read short, so lowering read ends an access without data and is
not a protocol error. The functional port takes the address pins only at the
edge where it starts its read, with busy low, instead of when the test
yields, because a yield at the end of a pulse would otherwise move the
address during high-voltage recovery.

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

The ROM March run time and the fault campaign belong to the dedicated
variant, which is not built yet.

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

================== ============================================ ========================== ======================
Job                Sizes                                        Properties                 Proof
================== ============================================ ========================== ======================
op_queue           DEPTH 3                                      Order, no loss or          Full (k-induction)
                                                                duplication, no push when
                                                                full or pop when empty
fail_log           Package sizes (16 entries, 24-bit counter)   Every fail logged or       Full (k-induction)
                                                                counted once, count bound,
                                                                clear rules, order
wrapper            1 macro, 1-bit fields, T_ACC 2, watchdog 4   WIR and configuration      Full (k-induction)
                                                                stable while locked,
                                                                refusal exactly when
                                                                locked
func_arbiter       2 macros, 1-bit fields, T_ACC 2, watchdog 4  Access only after preempt, Full (PDR)
                                                                yield and busy low, pins
                                                                stable after busy, one
                                                                grant
flash_sequencer    1-bit fields, T_ACC 2, widths up to 2        One operation outstanding, Full (PDR)
                                                                no start or pin change
                                                                after busy, read held for
                                                                the access, yield means
                                                                nothing applied
flash_sequencer    2-word macro, widths 1                       Every op taken ends within Bounded, depth 80
_progress                                                       48 cycles without preempt,
                                                                abort or halt
================== ============================================ ========================== ======================

The arbiter's read latency and its watchdog are not proved. The progress
proof is bounded and covers ops taken up to cycle 31.

7 Coverage
==========

``make coverage`` builds every testbench under Verilator with line and branch
coverage and the testbenches' cover statements, runs every registered test
on its seed, and merges the data of the passing tests. It passes when the RTL
reaches 90% of its lines and 90% of its branches and every cover point of
section 5 is hit. ``dv/coverage_points.list`` maps each point to its cover
statements, and ``dv/coverage_waivers.list`` holds the seven excluded lines,
each with its reason. A failed build, a missing data file, a failing test or
a waiver that no longer matches fails the target. The last run measured
99.6% of the lines and 99.4% of the branches, with all 19 points hit.
