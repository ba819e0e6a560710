# Zarautz-MBIST

Zarautz-MBIST is a programmable built-in self-test engine for embedded NOR
flash. It tests up to four macros of 131,072 words of 72 bits with flash March
elements, times program and erase pulses with verify loops, repairs
over-erased cells, logs failing addresses and data, and lets functional
AHB-Lite reads preempt a running test within a fixed cycle bound. It is
written in SystemVerilog for IHP SG13G2 at 64 MHz.

This is release 1.0. Both variants have every feature of the requirements,
every sign-off check of the release passed from a clean clone (section
Release 1.0 below), and no known issue leads to data corruption or a hang.

The repository also holds a second block, a packetized scan network with
fuse-based SRAM repair (section Scan and repair block below). Every unit of
it runs at its top and passes its tests, but it has not been signed off: its
layout, full formal set and coverage closure are still to be done.

## Block diagram

```
  shared variant                               dedicated variant
  APB4 ──> zmb_apb_regs                        system port ──> zmb_controller
              │ parallel WIR/WDR port                  │      zmb_instr_rom, zmb_ram_1r1w
           zmb_wrapper (one, any macro)                │ zmb_link_master: WSI/WSO, one link a macro
              │ test channel                         zmb_wrapper_serial ─ zmb_wrapper  (x N_MACROS)
              │                                        │ test channel per macro
  AHB-Lite ─> zmb_func_arbiter <──────────────────────┘ <── AHB-Lite
              │ preemption, pin mux, one port a macro
           flash macro 0..N_MACROS-1

  zmb_wrapper: zmb_march_decoder (zmb_address_gen, zmb_background_gen, zmb_op_queue)
               ─> zmb_flash_sequencer (zmb_flash_verify, zmb_flash_pins, zmb_pulse_timer)
               ─> zmb_result_diag (zmb_fail_log, zmb_histogram)
```

## Features

- Flash March elements of one to four ops (read-0, read-1, program, erase) with
  up or down order, binary, Gray or LFSR address counting (the LFSR includes
  the all-zero offset), row-fast or column-fast, over sector-aligned ranges.
- Background generator with ceil(log2 W) + 1 patterns and their inverses for
  any word width, 8 patterns for the 72-bit word.
- Element check before any macro access: reserved codes, erase mixed with
  other ops, background, macro index, range, spare sectors and 0-to-1
  programs, with the range's content state kept between elements.
- Program with verify on the programmed bits and re-pulse up to 15 pulses,
  sector and mass erase with erase verify, over-erase check with soft
  program, 16-bit pulse timers with an erase prescaler, busy watchdog.
- 16-deep fail log with a saturating 24-bit overflow counter, ERR_ADDR and
  ERR_DATA read as one snapshot, 16-bin program pulse histogram, halt or
  continue on a fail.
- Functional AHB-Lite reads that preempt a running test: a test read
  completes, a program pulse is split and an erase suspended, and the test
  resumes exactly where it stopped. The bound holds for a macro read access
  time (T_ACC) of 2 to 4 cycles, also when the read meets an abort or a
  link reset.
- Shared variant: APB4 register block, one wrapper for up to four macros.
- Dedicated variant: controller with the ROM March and a 64-word instruction
  RAM, one serial wrapper per macro, system port with valid and ready. The
  ROM March programs every background of the 72-bit word and its inverse, so
  every ordered pair of bits in a word is given opposite values. It writes
  the range, mode and the nominal pulse widths and maximums of every wrapper
  itself (NOMINAL instruction), so a ROM run does not depend on earlier RAM
  programs or system writes. Register writes reach only unlocked wrappers,
  and START is refused while any wrapper is locked.
- C register headers: `sw/zmb_regs.h` for the APB block and `sw/zmb_sys.h`
  for the system port commands, status word and instructions of the
  dedicated variant.
- Synchronous active-low reset of at least two cycles that ends every pulse
  within the macro protocol, and ERROR or PSLVERR for any transfer that meets
  it, an APB transfer whose setup phase met it included.

## Measured results

Every figure below was measured by the make target named with it, in the
release run of that target, on the small test geometry (4 sectors of 8 rows
of 4 words) unless stated. L_idle is the idle functional read latency,
T_ACC + 1 cycles.

| Target | Limit | Measured | Make target |
|---|---|---|---|
| Functional read under test, T_ACC 2 (L_idle = 3) | L_idle + 4 = 7 cycles | 6 cycles worst, shared and dedicated | `make test` (top_read_latency, dedicated_ahb_traffic) |
| Functional read under test, T_ACC 3 (L_idle = 4) | 8 cycles | 7 cycles worst | `make test` (top_read_latency_tacc3) |
| Functional read under test, T_ACC 4 (L_idle = 5) | 9 cycles | 9 cycles worst, shared and dedicated | `make test` (top_read_latency_tacc4, dedicated_ahb_traffic_tacc4) |
| Functional read bound, proofs | L_idle + 4 | proved on both tops at T_ACC 2, 3 and 4, at T_HV 3 and at T_ACC 4 with T_HV 3, with aborts, and with link resets on the dedicated top. The added latency max(T_ACC, T_HV + 1) is proved at T_ACC 2 and 3 | `make formal` |
| Functional read meeting a link reset (arbiter) | L_idle + 4 | 6, 7 and 8 cycles at T_ACC 2, 3 and 4 | `make test` (func_arbiter_link_reset_suspend_recovery and its T_ACC variants) |
| Compare miss to error, ERR captured | 8 cycles | 3 cycles | `make test` (top_full_log) |
| Read-only element | one read every T_ACC | one read every T_ACC at 2, 3 and 4 | `make test` (top_read_rate and its T_ACC variants) |
| ROM March run time, one macro | 1.02 x model time | 1.0033 | `make test` (campaign_rom_run_time) |
| ROM March run time, four macros, slowest per element | 1.02 x model time | 1.0041 | `make test` (dedicated_rom_run_time) |
| Fault detection, 2,000 single faults, shared build | 98% | 100.00% in every class | `make test` (campaign_shared) |
| Fault detection, 2,000 single faults, dedicated build | 98% | 100.00% in every class | `make campaign` |
| Gate program disturb inside one word | every ordered bit pair | 5,112 of 5,112 pairs detected | `make test` (campaign_gpd_pairs) |
| Line and branch coverage of the RTL | 90% | 99.4% of line points (466 of 469), 99.6% of branch points (492 of 494), 19 of 19 cover points | `make coverage` |
| Mutants | every row killed or proved equivalent, at most two waived | 30 of the 31 rows that run killed, M29 proved equivalent and waived (33 rows, the lines of M03 and M23 gone, their faults run as M32 and M33) | `make mutants` |
| Formal proofs | every job a full proof | 23 of 23 full proofs | `make formal` |
| Protocol models | no error within five minutes | preempt 48,540 states in 36 s, result_stream 2,133 states in 1 s, no error | `make model` |
| Clock, full-size shared build | 64 MHz, slow corner | +1.490 ns worst setup slack, 31,021 cells, 6,170 flops, 523,839 um2 | `make synth` |
| Clock, full-size dedicated build | 64 MHz, slow corner | +1.490 ns worst setup slack, 119,494 cells, 24,413 flops, 2,043,002 um2 | `make synth` |
| Layout, shared build (full size), slow and fast corners | 64 MHz, setup and hold slack at least 0, every net routed, no DRC | setup +2.429 and +2.658 ns, hold +0.277 and +0.180 ns, 41,091 cells, 628,503 um2, 41,457 of 41,457 nets routed, 0 DRC | `make pnr` |
| Layout, dedicated build (one macro port), slow and fast corners | as above | setup +3.607 and +4.059 ns, hold +0.298 and +0.177 ns, 50,541 cells, 793,032 um2, 50,684 of 50,684 nets routed, 0 DRC | `make pnr` |
| Netlists equal to the RTL | every synthesized and routed netlist | 4 of 4 proved | `make pnr` (pnr-equiv) |
| Gate-level test and reset from unknown state | every netlist | 8 of 8 passed | `make pnr` (pnr-gate) |

The synthesis figures are for the full-size builds (four macros of 131,072
words) with the slow-corner library (1.08 V, 125 C), and the slack is the
worse of the ideal-clock figure and synthesis's layout estimate. Layout uses
the slow (1.08 V, 125 C) and fast (1.32 V, -40 C) corners.

After the sequencer was split into three modules, `make test` and `make
formal` were run again and gave the figures above unchanged, `make model`
gave the same state counts, and the synthesis, coverage and mutant rows were
measured again. The fault campaign and layout rows are those of the release
RTL.

## Release 1.0

The sign-off checks of the release were each run once from a clean clone of
the release's RTL. The table below lists them with their outcome.

| Check | Make target | Where it runs | Outcome |
|---|---|---|---|
| Lint, Verilator `-Wall` and slang, both builds | `make lint` | CI | Passed. Both builds clean |
| Unit, top-level and campaign tests, targets measured | `make test` | CI | Passed. 270 tests, 0 failed, no known failure |
| Elaboration check, both builds | `make elab` | CI | Passed. Both builds clean |
| Mutants and the waiver proof | `make mutants` | CI | Passed. 29 of the 30 rows that run killed, M29 proved equivalent for N_MACROS 1 to 4 |
| Formal proofs | `make formal` | CI | Passed. 23 of 23 jobs full proofs |
| Coverage, cover points and exclusion check | `make coverage` | CI | Passed. 270 tests, 99.3% of line points, 99.6% of branch points, 19 of 19 cover points, the 24 points behind the seven exclusions present and unhit |
| Full-size synthesis and timing | `make synth` | outside CI | passed, figures above |
| Layout, equivalence and gate-level tests | `make pnr` | outside CI | passed, figures above |
| Protocol models | `make model` | outside CI | passed |
| Full fault campaign, dedicated build | `make campaign` | outside CI | passed, 2,000 faults, 100.00% |
| Random top-level tests on new seeds | `make soak` | outside CI | Passed. 90 tests on seeds 2000 to 2004, 450 runs, 0 failed |

The following were not run for this release: layout of the full-size
dedicated build (past 40,000 cells it is laid out with one macro port, see
Layout), gate-level simulation with back-annotated delays (the gate-level
tests run without timing, and timing is signed off by the router's static
analysis), formal proofs at full size (the proofs run at small sizes), and
any test on silicon or on a real flash macro (the macro is the testbench
model of `doc/flash_model.rst`).

## Layout

`make pnr` synthesizes each build and places and routes it with the OpenROAD
flow on IHP SG13G2 at 64 MHz, at the slow and fast corners, from one
configuration (`pnr/config.mk`) and the constraints of `syn/zmb.sdc`. It then
proves the synthesized and routed netlists equal to the RTL and runs the
gate-level tests on both. The shared build is laid out whole at full size.
The dedicated build has 119,494 cells at full size, past the 40,000 at which
a block is laid out reduced, so it is laid out with one macro port
(N_MACROS = 1) at the full macro geometry, 38,466 cells at synthesis. Every
unit is present, and only the per-macro wrappers and links are fewer. The
builds are listed in `pnr/builds.mk`. Layout runs outside CI.

## Known issues

Each item below is also listed, with its reason, in `dv/known_issues.list`.
For the flash BIST engine no test fails in `make test`, and none of its items
is a release blocker: none corrupts data, hangs, or leaves a feature out.
The items of the scan and repair block follow the engine's.

| Item | State |
|---|---|
| Full-size dedicated timing | The full-size dedicated build is timed by synthesis only (+1.490 ns). Layout runs it with one macro port. |
| Reset length | The specification requires a reset of at least two cycles. A one-cycle reset from unknown power-up state leaves held macro pins unknown. |
| Mutant draw | The first 30 rows were drawn by the draw script from a fixed seed, not with shuf. M31 was drawn later with shuf. M32 and M33 were not drawn: they carry the faults of M03 and M23 on the lines that now do their jobs. |
| Mutant M03 | Its line was removed by the abort fix, so the row cannot run. Its fault runs as M32 on the release strobe line that now lowers the mass erase flag. M31, drawn later, took its place in the draw. |
| Mutant M23 | Its line, the margin of a sweep read, was merged into the margin line of every new read when the sequencer was split, so the row cannot run. Its fault runs there as M33, which is the fault of M30 with the test of M23. |
| Coverage exclusions | The exclusion check of `make coverage` runs only the unit testbenches of the units that hold exclusions, so a pragma whose item only another testbench reaches goes unnoticed. |
| PROGRAM time at the shortest pulses | With 450 pulses of 6 cycles PROGRAM takes 7,451 cycles against a bound of 7,393, because each pulse costs one cycle beyond its width and recovery. Longer pulses meet the bound. |
| Mutant S19 | The row survives and is proved equivalent, because the run branch of the encoder's flush where it sits is never entered, but it is not waived, because the scan and repair table already waives S04 and S14 and a table may waive two. The unreachable branch stays in the RTL. |
| Repair chain not read back | The autoload applies the decoded image without reading the chain back, so a repair register with a defective shift path during an autoload gives a wrong repair with OK. PROGRAM catches such a register (IMAGE_CHANGED). |
| CRC chance of a changed image | A session left by IMAGE_CHANGED is skipped by its CRC-16, so a changed image is applied only on a chance CRC match (about one in 65,536), and a change that keeps both length and signature is not detected. Reasoned from the widths, not seen in any test. |

## Scan and repair block

The scan and repair block gives a tester access to the scan chains of
several cores and to the repair registers of the chip's SRAMs through one
packet bus, and keeps SRAM repairs in an eFuse array. It runs on the same
clock and flow as the engine and shares no port with it. Its interface is
specified in part two of `doc/interface.rst`, and its C header is
`sw/zmb_scan_repair.h`.

```
 i_sn_valid, i_sn_data ─> zmb_sn_reg_node ─> zmb_sn_scan_node ─> zmb_sn_scan_node ... ─> o_sn_valid, o_sn_data, o_sn_error
                          (node 0)           (node 1, repair      (node 2 + i, core i)
                             │ registers      chain)  │
                          zmb_repair_ctrl <───────────┘ shift, capture, update while access is held
                          (zmb_repair_regs, zmb_repair_load, zmb_repair_program,
                           zmb_repair_encoder, zmb_repair_decoder)
                             │                     │ shift, capture, update, clear
                          zmb_fuse_sequencer    zmb_repair_reg (SRAM 0) ... zmb_repair_reg (SRAM N-1)
                             │                     │ repair pins
                          eFuse macro           SRAMs
```

Features:

- Packets of 32-bit headers with a CRC-6 check over a bus of 8, 16 or 32
  lanes, one cycle per node, with valid gaps anywhere and no stall. WRITE and
  READ of node and instrument registers with an increment flag, SCAN frames
  with a slot of up to MAX_CHAINS lanes per node, CAPTURE with a timed window
  and UPDATE. A failing or reserved header puts every node into an error
  state that forwards the stream and raises `o_sn_error`.
- Scan nodes shift exactly once per frame and return each chain's tail bit
  in the frame of its shift.
- Autoload of the SRAM repair chain after the block reset and on LOAD: check
  pass, apply pass of the last good session only, one rerun, fallback to the
  session before a bad newest one, end of list at an all-zero header or a
  full array.
- PROGRAM of the applied repair as a new session with the key, a size pass
  with fit check, a program pass and a verify pass at margin with re-pulses
  up to MAX_PULSES, and a failing fuse address. READ_FUSE, CHAIN_ACCESS and
  CHAIN_RELEASE, one command at a time.
- Every PROGRAM rotation is checked against the size pass by its payload
  length and a CRC-16 image signature, so a defective repair register ends
  the command with IMAGE_CHANGED, never pulses a fuse past the sized session
  and leaves no valid session of an image that was never loaded.
- A busy watchdog on the fuse port. After its timeout the command gives no
  further read or pulse, and the fuse stream is off between commands.
- Sessions coded as zero runs of 1 to 256 and 8-bit literals in 9 fuses, with
  a CRC-8 header check and a CRC-16 over the session.

Measured results, on the small test tops (BUS_WIDTH 8, 16 and 32, two to
five cores, four SRAMs of 27 bits, 256 or 1,024 fuses) unless stated:

| Target | Limit | Measured | Make target |
|---|---|---|---|
| Bus throughput and latency | one word a cycle, one cycle per node | 1.000 words a cycle, N_CORES + 2 cycles, at every width | `make test` (sr_net_targets_*) |
| Shifts per frame | exactly one per enabled node | exactly one in every frame of every test top | `make test` (sr_net_targets_*) |
| Autoload time | 1.05 x (CHAIN_BITS x apply passes + fuse words read x (T_FUSE_ACC + 1)) + 64 | 140 of 203 cycles, 489 of 609 at 1,024 fuses, 1,212 of 1,323 at full size. Worst layouts at the reference sizes: 1,012 of 1,111 with a passing session and 136 of 198 without one at T_FUSE_ACC 1, 1,079 of 1,185 and 201 of 265 at T_FUSE_ACC 2 | `make test` (sr_rep_autoload_time*, sr_rep_autoload_bound_acc1, sr_rep_autoload_bound_acc2, repair_ctrl_*dense_list, repair_ctrl_*check_pass) |
| PROGRAM time | 1.05 x (pulses x (PULSE_WIDTH + recovery) + PROG_SETUP + 3 x CHAIN_BITS + fuse words read x (T_FUSE_ACC + 1)) + 64 | met at one pulse, with a dense image, at the reset pulse width and at full size. Missed with 450 pulses of 6 cycles: 7,451 of 7,393 cycles (known issue) | `make test` (sr_rep_program_time*, repair_ctrl_full_program) |
| Repair campaign, 1,169 single faults in seven classes (fuse faults, SRAM cells, chain links) | no wrong repair reported as good | 0 missed: 492 repaired, 677 ended in an error status (every one of the 167 chain link faults) | `make campaign` (campaign-repair) |
| Protocol model of the framing | no error within five minutes | 150,212 states in 34 s, no error | `make model` |
| Clock, full-size build | 64 MHz, slow corner | +0.640 ns worst setup slack by the layout estimate (+1.869 ns with an ideal clock), 23,275 cells, 3,874 flops, 365,940 um2 | `make synth` (synth-scan_repair) |

The full-size build (BUS_WIDTH 16, four cores of 16 chains, 32 SRAMs of 27
bits, 2,048 fuses) is synthesized by `make synth`. The checks that run on
the block and their state are listed below. Layout, gate-level runs and
equivalence of the block's netlists have not been run.

| Check | Make target | State |
|---|---|---|
| Lint and elaboration check of the third build | `make lint`, `make elab` | clean |
| Unit and top-level tests | `make test` | every test passes but sr_rep_program_time (known issue), 502 tests in all |
| Mutants of the block's own table | `make mutants` | 27 of 30 rows killed, S04 and S14 proved equivalent and waived, S19 proved equivalent and listed as a known issue |
| Line and branch coverage of the block | `make coverage` | 98.3% of line points (235 of 239), 97.6% of branch points (332 of 340) of the block's RTL, 29 of 29 cover points (the block's 10 included), no exclusion |
| Formal proofs | `make formal` | six full proofs: packet framing of two nodes, one shift per frame, one owner of the repair chain, pulses only with the enable inside PROGRAM, pulses only inside the session sized by the first rotation whatever the chain returns, and the fuse stream off with no read open between passes. The autoload bound is not in the proof set |

## Directory layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, one module a file, and the file lists `shared.f`, `dedicated.f` and `scan_repair.f` |
| `sw/` | C register headers of both variants and of the scan and repair block |
| `dv/unit/` | Unit testbenches |
| `dv/tb/` | Top-level testbench of the shared variant, its reference model and the C driver test |
| `dv/tb_dedicated/` | Top-level testbench of the dedicated variant |
| `dv/tb_scan_repair/` | Top-level testbench of the scan and repair block and its reference model |
| `dv/campaign/` | ROM March run time, fault campaign and repair campaign |
| `dv/model/` | Flash macro, eFuse macro, SRAM and core models |
| `dv/protocol/` | Protocol models (Murphi) |
| `dv/mutants/` | Mutant tables, their proofs and scripts |
| `dv/soak/` | Longer random runs of the soak |
| `dv/gate/` | Gate-level testbenches of the layout builds |
| `doc/` | Specification, design notes, verification plan, review table |
| `syn/` | Timing constraints and synthesis report reader |
| `pnr/` | Layout builds, settings and report |
| `formal/` | Formal jobs and their property harnesses |
| `tools/` | Every tool-specific command, and the tool versions |

## Use

The test command is `make lint test elab mutants formal coverage`, which
`.ci/run` runs from a fresh clone. `make help` lists every target. The design tools and their
versions, and which tool runs each step, are listed in `tools/README.rst`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make test` | Every unit and top-level test, with the targets measured, after the header build check (`make sw-check`) |
| `make elab` | Synthesis elaboration check: no latch, loop, undriven or multiply driven net |
| `make mutants` | The committed mutant tables against their tests, and the equivalence proofs of the waived and proved rows |
| `make formal` | Formal proofs at small sizes |
| `make coverage` | Line and branch coverage of the RTL over every test, the cover points and the exclusion check |
| `make synth` | Full-size synthesis and timing of each shipped build (not in CI) |
| `make pnr` | Layout of both builds at two corners, equivalence and gate-level tests (not in CI); `pnr-layout`, `pnr-report`, `pnr-equiv` and `pnr-gate` run the steps |
| `make model` | Protocol models (not in CI, needs the Debian package rumur) |
| `make campaign` | The full fault campaign on the dedicated build (`campaign-flash`) and the repair campaign of the scan and repair block (`campaign-repair`), not in CI |
| `make soak` | The random top-level tests on SOAK_SEEDS new seeds from SOAK_FIRST (not in CI) |
