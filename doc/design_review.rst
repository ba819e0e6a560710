..
   ============================================================================
   design_review.rst: review findings and the tests that cover them
   ============================================================================

===========================
Zarautz-MBIST design review
===========================

1 Findings
==========

The plan was reviewed before design work by readers who had no part in it.
Each row below is a case that they worked through the plan and showed to
fail, the fix that was made, and the test or run that covers it.

The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Dedicated variant in halt mode: a wrapper halts, finish stays low, and the controller waits forever while the system port cannot reach the link
     - High
     - Per-wrapper halted line. The controller's wait ends in a halted state, the system port reads the wrapper and sends continue or abort, and RESUME returns to the wait
     - controller_halt, controller_top_halt, dedicated_halt_continue, dedicated_halt_abort
   * - 2
     - A refused element produces no result record, so the lock is never released and finish never rises
     - High
     - A refusal pushes one end record with its code, and finish and error rise
     - march_decoder_refusal_* (each class), top_refusals, controller_refused, dedicated_refused_broadcast (broadcast refused by one wrapper)
   * - 3
     - In halt mode the stopping point depends on functional traffic
     - High
     - In halt mode an op is issued only after the verdict of the op before it
     - top_traffic_compare (continue and halt, with and without traffic), top_halt_traffic, protocol model result_stream
   * - 4
     - Served functional reads add read stress to test cells
     - Medium
     - AHB ERROR for reads of spare sectors of a macro whose WIR is locked
     - top_spare_reads, top_spare_locked, func_arbiter_spare
   * - 5
     - The macro protocol makes every pulse end an error, and a read during a suspend looks like two outstanding operations
     - Medium
     - Legal transitions listed, a suspended erase is parked, a preempt in the last pulse cycle ends the pulse
     - flash_model_protocol, top_erase_last_cycle, top_pulse_end_reads, func_arbiter_final_pulse_cycle, pulse time checks in top_traffic_compare and top_read_latency
   * - 6
     - Back-to-back reads have no pin protocol
     - Medium
     - A read starts on each edge with read high after a low cycle or after T_ACC cycles
     - flash_model_read_timing, sequencer_read_back_to_back, top_read_rate
   * - 7
     - Abort, timeout or link reset leave busy high while the wrapper looks idle
     - High
     - Every access waits for busy low, the sequencer changes pins only while it owns the macro, and abort waits for busy low
     - top_abort_held_erase, top_stuck_busy, top_timeout, sequencer_watchdog, wrapper_serial_link_reset
   * - 8
     - A reset in mid-transfer completes an AHB read or an APB write as OKAY
     - High
     - Transfers that meet reset end in AHB ERROR or PSLVERR
     - top_reset_ports, top_reset_traffic, func_arbiter_reset_address_phase, func_arbiter_reset_data_phase, func_arbiter_first_cycle_after_reset, apb_regs_directed_rand
   * - 9
     - Full log in continue mode: ERR is overwritten between reads, and a saturating counter contradicts the no-lost-fail count
     - Medium
     - ERR snapshot on an ERR_ADDR read, 24-bit overflow counter cleared with the log, sticky saturated flag
     - top_full_log, result_diag_full_log, result_diag_saturation
   * - 10
     - A repaired over-erase leaves only information, so over-erase faults are never detected
     - High
     - OVER_ERASE_REPAIRED is logged like a fail and counts as a detection, without error or halt
     - top_over_erase, campaign_shared
   * - 11
     - Gate erase disturb with victim and aggressor in one word cannot be sensitized under the 0-to-1 refusal
     - Medium
     - None in the design. The fault model draws erase-disturb victims outside the aggressor word, and the flash model section says why
     - flash_model_fault_draw, campaign_shared
   * - 12
     - Dedicated halt: the locked WIR leaves only status on the link
     - Medium
     - Control WDR with a read address chooses the register of the next capture while locked
     - wrapper_serial_control_locked, controller_top_halt
   * - 13
     - 2,000 campaign runs at nominal erase widths take hours
     - Medium
     - Pulse time counted in units of the configured width, campaign at scaled widths
     - flash_model_width_scaling, campaign_width_scaling, campaign_width_scaling_sa
   * - 14
     - The program verify compares bits meant to stay 1
     - Low
     - Only the bits that D programs are verified
     - top_prog_disturb, sequencer_program_multi

2 Second review
===============

A second reading of the plan against the requirements gave the cases below.
Each was checked against the design as it stands.

The cases are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A macro with busy stuck high hangs the command that the watchdog should end
     - High
     - Fixed. A timeout ends the command at once with end code TIMEOUT, and the next access to the macro waits for busy low
     - top_stuck_busy, sequencer_watchdog, dedicated_stuck_busy
   * - 2
     - A link reset during a parked erase corrupts a functional read
     - High
     - Fixed. A functional read on a parked erase drives its own copies of erase, mass erase and suspend, and after a link reset the port ends the erase itself and waits for busy low before it returns the pins
     - func_arbiter_link_reset_read_in_flight, func_arbiter_link_reset_read_start, func_arbiter_link_reset_random, dedicated_link_reset_parked
   * - 3
     - A control access that meets the end of an element overwrites a configuration register
     - High
     - Fixed. The control WDR has its own select line, independent of the lock, held from capture to update
     - wrapper_serial_control_meets_end
   * - 4
     - The spare map can change under a running destructive element
     - High
     - Fixed. A spare map write for a locked macro, halted included, is refused with PSLVERR or an error response
     - top_spare_locked, controller_sys_port, dedicated_spare_lock
   * - 5
     - A link reset leaves the controller waiting for a command that no longer exists
     - High
     - Fixed. A link reset removes the wrapper from the selected set, ends the wait and sets incomplete and fail
     - controller_link_reset, controller_top_link_reset, dedicated_link_reset, dedicated_link_reset_sweep
   * - 6
     - Reset changes the macro address and data while high voltage is still discharging
     - Medium
     - Fixed. Reset lowers read, program and erase at once and holds suspend, address, data and margin until busy is low
     - top_reset_recovery, top_reset_pulses, sequencer_reset

3 Changes found during design
=============================

Writing the protocol models and the tests showed the faults below in the
design as planned. Each was fixed, and its test stays in the suite.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A yield at the end of a pulse would move the macro address to the functional port during high-voltage recovery
     - Medium
     - The functional port's address and margin flops follow the test channel while the test owns the macro
     - top_read_latency, protocol model preempt
   * - 2
     - Reset cuts a functional read short, which the protocol called an error
     - Low
     - Lowering read ends an access without data and is legal
     - top_reset_ports, protocol model preempt
   * - 3
     - Changing MACRO moved the wrapper's pins onto a macro that was busy or being read
     - High
     - The channel moves to a new macro only after a cycle with its busy and preempt low, and a macro it leaves keeps its pins
     - top_macro_switch, top_stuck_busy
   * - 4
     - A LOG_ADDR read right after a pop returned the popped record
     - Medium
     - Log pop, log clear and continue act in the cycle of the write, and histogram reads show the bins after the cycle
     - campaign_log_pop, result_diag_random_1
   * - 5
     - The read data path through the 72-bit verify checks missed 64 MHz
     - High
     - Read data is registered and sweep words are judged one cycle later, with the next read already issued
     - sequencer_sweep_edges, make synth

4 Review of later changes
=========================

The APB setup-phase decode, the range of T_ACC, the ROM March over every
background and the reduced layout of the dedicated build were reviewed in the
same way by a reader who had no part in them. The cases below are what that
review showed, with the outcome of each.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - An APB transfer whose setup phase meets reset and whose access phase follows it was accepted, and a register read went to the wrapper while it was in reset and returned OKAY with stale data
     - High
     - Fixed. A flop loaded every cycle records a setup phase taken out of reset. Without it the access phase ends with PSLVERR and no effect, and no wrapper read is issued in reset
     - apb_regs_directed_rand, apb_regs_seed_2, apb_regs_seed_3
   * - 2
     - An APB access phase meets reset after a setup phase out of reset
     - Medium
     - No fault: PSLVERR already follows the reset in the same cycle and the write is blocked. The specification now says so
     - apb_regs_directed_rand, top_reset_ports
   * - 3
     - The WIR lock changes between the setup and access phases of a configuration write, NEW_COMMAND or spare map write
     - Low
     - Specification: the lock of the access phase decides, and PSLVERR, the refused flag and the effect agree
     - apb_regs_directed_rand
   * - 4
     - A read of the log head, the log count or OVERFLOW meets a push
     - Low
     - Specification: the read returns the state before the push of its setup cycle, as ERR_ADDR does
     - result_diag_random_1, apb_regs_directed_rand
   * - 5
     - At T_ACC 4 a test read decided in the functional read's address phase holds the macro T_ACC more cycles, giving L_idle + 5
     - Medium
     - Fixed. The live preempt also holds off a new test access, so the added latency is at most max(T_ACC, T_HV + 1)
     - formal read_latency_tacc4, top_read_latency_tacc4, top_ahb_traffic_tacc4, dedicated_ahb_traffic_tacc4, sequencer_t_acc_4_preempt_random_1
   * - 6
     - Dedicated variant: a link reset during the recovery of an erase suspend lowers the erase again, and the waiting read takes L_idle + 5
     - Medium
     - Fixed. The functional port copies erase, mass erase and suspend from the edge after the preempt finds the erase suspended, keeps them through its reads, and lowers a dropped erase after its own reads or when its claim ends
     - func_arbiter_link_reset_suspend_recovery (T_ACC 2, 3 and 4), formal func_arbiter and read_latency
   * - 7
     - Backgrounds D6 and D7 with their inverses would need more elements than the 64-word ROM holds
     - High
     - No fault in the program as built: programs are chained where the content rule allows (~D6 then D7, ~D7 then D6 and D0), and the ROM runs with the pulse settings held in each wrapper, so 28 elements fit in 61 words
     - controller_top_rom, dedicated_rom_run_time, dedicated_campaign_share, make campaign

The review also worked the cases below and found that they hold: back-to-back
APB transfers with no idle cycle, a pop, clear or continue followed at once by
a read of the registers it changes, ERR snapshot reads, the fail log with its
spare slot under push, pop and clear in one cycle, the latency of a pulse in
its last cycle and of an erase suspend at every T_ACC from 2 to 4, compare
miss to error at every T_ACC, the content rule for every program of the
extended ROM March, and the detection argument for every fault class.

5 Faults found by proofs and netlist runs
=========================================

The read latency proofs and the gate-level runs showed the faults below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - An abort in the cycle after a preempt has suspended an erase lowers the suspended erase at once, and the waiting read takes L_idle + 6
     - Medium
     - Fixed. The preempt is taken before the abort, so the erase is parked and yielded to the port, and the abort ends it when the port releases the macro
     - formal read_latency_abort, sequencer_abort_preempt_latency
   * - 2
     - A reset of one cycle from unknown power-up state leaves suspend, address, write data and margin unknown after it ends
     - Low
     - Specification: a reset holds for at least two cycles
     - make pnr-gate (reset_x)
