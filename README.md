# Zarautz-MBIST

Zarautz-MBIST is a programmable built-in self-test engine for embedded NOR
flash. It tests up to four macros of 131,072 words of 72 bits with flash March
elements, times program and erase pulses with verify loops, repairs
over-erased cells, logs failing addresses and data, and lets functional
AHB-Lite reads preempt a running test within a fixed cycle bound. It is
written in SystemVerilog for IHP SG13G2 at 64 MHz.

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
               ─> zmb_flash_sequencer (zmb_pulse_timer) ─> zmb_result_diag
                  (zmb_fail_log, zmb_histogram)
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
- Shared variant: APB4 register block, one wrapper for up to four macros,
  C register header in `sw/zmb_regs.h`.
- Dedicated variant: controller with the ROM March and a 64-word instruction
  RAM, one serial wrapper per macro, system port with valid and ready. The
  ROM March programs every background of the 72-bit word and its inverse, so
  every ordered pair of bits in a word is given opposite values.
- Synchronous active-low reset of at least two cycles that ends every pulse
  within the macro protocol, and ERROR or PSLVERR for any transfer that meets
  it, an APB transfer whose setup phase met it included.

## Measured results

Every figure below was measured by the make target named with it, on the
small test geometry (4 sectors of 8 rows of 4 words) unless stated. L_idle is
the idle functional read latency, T_ACC + 1 cycles.

| Target | Limit | Measured | Make target |
|---|---|---|---|
| Functional read under test, T_ACC 2 (L_idle = 3) | L_idle + 4 = 7 cycles | 6 cycles worst, shared and dedicated | `make test` (top_read_latency, dedicated_ahb_traffic) |
| Functional read under test, T_ACC 3 (L_idle = 4) | 8 cycles | 7 cycles worst | `make test` (top_read_latency_tacc3) |
| Functional read under test, T_ACC 4 (L_idle = 5) | 9 cycles | 9 cycles worst, shared and dedicated | `make test` (top_read_latency_tacc4, dedicated_ahb_traffic_tacc4) |
| Functional read bound, proof on the shared top | L_idle + 4 | proved at T_ACC 2, 3 and 4, at T_HV 3, and with aborts | `make formal` (read_latency jobs) |
| Functional read meeting a link reset (arbiter) | L_idle + 4 | 7, 8 and 9 cycles at T_ACC 2, 3 and 4 | `make test` (func_arbiter_link_reset_suspend_recovery) |
| Compare miss to error, ERR captured | 8 cycles | 3 cycles | `make test` (top_full_log) |
| Read-only element | one read every T_ACC | one read every T_ACC at 2, 3 and 4 | `make test` (top_read_rate and its T_ACC variants) |
| ROM March run time, one macro | 1.02 x model time | 1.0033 | `make test` (campaign_rom_run_time) |
| ROM March run time, four macros, slowest per element | 1.02 x model time | 1.0039 | `make test` (dedicated_rom_run_time) |
| Fault detection, 2,000 single faults | 98% | 100.00% in every class, shared and dedicated | `make test` (campaign_shared), `make campaign` |
| Gate program disturb inside one word | every ordered bit pair | 5,112 of 5,112 pairs detected | `make test` (campaign_gpd_pairs) |
| Line and branch coverage of the RTL | 90% | 99.1% of line points, 99.3% of branch points, 19 of 19 cover points | `make coverage` |
| Mutants | every row killed or proved equivalent | 28 of 29 run rows killed, M29 proved equivalent, M03's line gone | `make mutants` |
| Clock, full-size shared build | 64 MHz, slow corner | +0.615 ns worst setup slack, 31,173 cells, 6,170 flops, 525,829 um2 | `make synth` |
| Clock, full-size dedicated build | 64 MHz, slow corner | +1.070 ns worst setup slack, 119,108 cells, 24,405 flops, 2,036,535 um2 | `make synth` |
| Layout, shared build (full size), slow and fast corners | 64 MHz, setup and hold slack at least 0, every net routed, no DRC | setup +2.435 and +2.660 ns, hold +0.290 and +0.181 ns, 41,493 cells, 629,152 um2, 41,859 of 41,859 nets routed, 0 DRC | `make pnr` |
| Layout, dedicated build (one macro port), slow and fast corners | as above | setup +3.273 and +3.922 ns, hold +0.311 and +0.177 ns, 50,224 cells, 791,282 um2, 50,367 of 50,367 nets routed, 0 DRC | `make pnr` |
| Netlists equal to the RTL | every synthesized and routed netlist | 4 of 4 proved | `make pnr` (pnr-equiv) |
| Gate-level test and reset from unknown state | every netlist | 8 of 8 passed | `make pnr` (pnr-gate) |

The synthesis figures are for the full-size builds (four macros of 131,072
words) with the slow-corner library (1.08 V, 125 C), and the slack is the
worse of the ideal-clock figure and synthesis's layout estimate. Layout uses
the slow (1.08 V, 125 C) and fast (1.32 V, -40 C) corners.

The worst functional read latency by test state at the address phase
(`make test`, top_read_latency, T_ACC 2) is 6 cycles in a test read, a
program pulse, a soft-program pulse, an erase pulse and a verify sweep, and 5
in a recovery, with a parked erase and between ops ("idle" in the log).

## Layout

`make pnr` synthesizes each build and places and routes it with the OpenROAD
flow on IHP SG13G2 at 64 MHz, at the slow and fast corners, from one
configuration (`pnr/config.mk`) and the constraints of `syn/zmb.sdc`. It then
proves the synthesized and routed netlists equal to the RTL and runs the
gate-level tests on both. The shared build is laid out whole at full size.
The dedicated build has 119,108 cells at full size, past the 40,000 at which
a block is laid out reduced, so it is laid out with one macro port
(N_MACROS = 1) at the full macro geometry, 38,284 cells at synthesis. Every
unit is present, and only the per-macro wrappers and links are fewer. The
builds are listed in `pnr/builds.mk`. Layout runs outside CI.

## Known issues

Each item below is also listed, with its reason, in `dv/known_issues.list`.
No test fails in `make test`.

| Item | State |
|---|---|
| ROM pulse settings | The ROM March runs with the pulse widths and maximums held in each wrapper, which reset to the nominal values, because the 64-word ROM has no room for their writes. |
| Full-size dedicated timing | The full-size dedicated build is timed by synthesis only (+1.070 ns). Layout runs it with one macro port. |
| Formal | The read latency and watchdog proofs take the shared top only. The dedicated top is checked by simulation. |
| Coverage exclusions | A coverage pragma in the RTL that no longer hides an unreachable item goes unnoticed. The summary lists the seven exclusions with their reasons. |
| Reset length | The specification requires a reset of at least two cycles. A one-cycle reset from unknown power-up state leaves held macro pins unknown. |
| Mutant draw | The mutant lines were drawn by the draw script from a fixed seed, not with shuf. |
| Mutant M03 | Its line was removed by the abort fix, so 29 of the 30 rows run. |

## Directory layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, one module a file, and the file lists `shared.f` and `dedicated.f` |
| `sw/` | C register header of the shared variant |
| `dv/unit/` | Unit testbenches |
| `dv/tb/` | Top-level testbench of the shared variant and its reference model |
| `dv/campaign/` | ROM March run time and fault campaign |
| `dv/model/` | Flash macro model |
| `dv/protocol/` | Protocol models (Murphi) |
| `dv/mutants/` | Mutant table and scripts |
| `doc/` | Specification, design notes, verification plan, review table |
| `dv/gate/` | Gate-level testbenches of the layout builds |
| `syn/` | Timing constraints and synthesis report reader |
| `pnr/` | Layout builds, settings and report |
| `tools/` | Every tool-specific command, and the tool versions |

## Use

The test command is `make lint test elab mutants formal coverage`, which
`.ci/run` runs from a fresh clone. `make help` lists every target. The design tools and their
versions, and which tool runs each step, are listed in `tools/README.rst`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make test` | Every unit and top-level test, with the targets measured |
| `make elab` | Synthesis elaboration check: no latch, loop, undriven or multiply driven net |
| `make mutants` | The committed mutant table against its tests, and the equivalence proof of the waived row |
| `make formal` | Formal proofs of the units at small sizes |
| `make coverage` | Line and branch coverage of the RTL over every test, and the cover points |
| `make synth` | Full-size synthesis and timing of each shipped build (not in CI) |
| `make pnr` | Layout of both builds at two corners, equivalence and gate-level tests (not in CI); `pnr-layout`, `pnr-report`, `pnr-equiv` and `pnr-gate` run the steps |
| `make model` | Protocol models (not in CI, needs the Debian package rumur) |
| `make campaign` | The full fault campaign on the dedicated build (not in CI) |
