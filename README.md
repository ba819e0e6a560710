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

FEATURES

## Measured results

RESULTS

## Known issues

KNOWN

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

The test command is `make lint test elab mutants`, which `.ci/run` runs from a
fresh clone. `make help` lists every target. The design tools and their
versions, and which tool runs each step, are listed in `tools/README.rst`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make test` | Every unit and top-level test, with the targets measured |
| `make elab` | Synthesis elaboration check: no latch, loop, undriven or multiply driven net |
| `make mutants` | The committed mutant table against its tests |
| `make synth` | Full-size synthesis and timing of each shipped build (not in CI) |
| `make model` | Protocol models (not in CI, needs the Debian package rumur) |
| `make campaign` | The full fault campaign on the dedicated build (not in CI) |
