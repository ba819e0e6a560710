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
  resumes exactly where it stopped.
- Shared variant: APB4 register block, one wrapper for up to four macros,
  C register header in `sw/zmb_regs.h`.
- Dedicated variant: controller with the ROM March and a 64-word instruction
  RAM, one serial wrapper per macro, system port with valid and ready.
- Synchronous active-low reset that ends every pulse within the macro
  protocol, and ERROR or PSLVERR for any transfer that meets it.

## Measured results

Every figure below was measured by the make target named with it, on the
small test geometry (4 sectors of 8 rows of 4 words) unless stated.

| Target | Limit | Measured | Make target |
|---|---|---|---|
| Functional read under test (L_idle = 3) | L_idle + 4 = 7 cycles | 6 cycles worst, shared and dedicated | `make test` (top_read_latency, dedicated_ahb_traffic) |
| Compare miss to error, ERR captured | 8 cycles | 3 cycles | `make test` (top_full_log) |
| Read-only element | one read every T_ACC | one read every 2 cycles | `make test` (top_read_rate) |
| ROM March run time, one macro | 1.02 x model time | 1.0030 | `make test` (campaign_rom_run_time) |
| ROM March run time, four macros, slowest per element | 1.02 x model time | 1.0039 | `make test` (dedicated_rom_run_time) |
| Fault detection, 2,000 single faults | 98% | 99.95% (one GPD miss) | `make test` (campaign_shared), `make campaign` |
| Line and branch coverage of the RTL | 90% | 99.6% of lines, 99.4% of branches, 19 of 19 cover points | `make coverage` |
| Clock, full-size shared build | 64 MHz, slow corner | +0.030 ns worst setup slack, 29,914 cells, 5,943 flops, 502,830 um2 | `make synth` |
| Clock, full-size dedicated build | 64 MHz, slow corner | +0.581 ns worst setup slack, 115,074 cells, 23,678 flops, 1,969,363 um2 | `make synth` |

The synthesis figures are for the full-size builds (four macros of 131,072
words) with the slow-corner library (1.08 V, 125 C), and the slack is the
worse of the ideal-clock figure and synthesis's layout estimate. Layout has
not been run.

The worst functional read latency by test state at the address phase
(`make test`, top_read_latency) is 6 cycles in a test read, a program pulse, a
soft-program pulse, an erase pulse and a verify sweep, 5 in a recovery and
with a parked erase, and 6 when the test is between ops ("idle" in the log).

## Known issues

Each item below is also listed, with its reason, in `dv/known_issues.list`.
No test fails in `make test`.

| Item | State |
|---|---|
| Cover points | Some of the 19 cover points are measured from the ports and are wider than the point they stand for. |
| Layout | `make pnr` (place and route at both corners, equivalence of the routed netlist, gate-level reset test) is not set up. A release needs it. |
| Hold timing | Not checked, because synthesis times setup only. |
| Fault campaign | One GPD fault of 2,000 is missed (bits of one word that differ only in index bit 5). |
| T_ACC | Only 2 and 3 are simulated. |
| Formal | Sequencer progress is bounded (depth 80). Arbiter latency and watchdog are not proved. |
| Timing margin | The shared build meets 64 MHz with 0.030 ns of estimated slack. |
| Controller testbench | Runs in the simulator of record only. |
| Mutants | Three catching tests reach their line in a one-cycle window. Two rows are waived as equivalent (M19, M29). |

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
| `syn/` | Timing constraints and synthesis report reader |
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
| `make mutants` | The committed mutant table against its tests |
| `make formal` | Formal proofs of the units at small sizes |
| `make coverage` | Line and branch coverage of the RTL over every test, and the cover points |
| `make synth` | Full-size synthesis and timing of each shipped build (not in CI) |
| `make model` | Protocol models (not in CI, needs the Debian package rumur) |
| `make campaign` | The full fault campaign on the dedicated build (not in CI) |
