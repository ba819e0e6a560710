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
fail, the fix that was made, and the test or run that covers it. Tests are
named as they are registered, proofs by their formal job, and protocol models
by name.

The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Dedicated variant in halt mode: a wrapper halts, finish stays low, and the controller waits forever while the system port cannot reach the link
     - High
     - A halted line per wrapper. The controller's wait ends in a halted state, the system port reads the wrapper and sends continue or abort over the link, and RESUME returns to the wait
     - dedicated_halt_continue and dedicated_halt_continue_tacc4 (fail on wrapper 2 of four: the controller halts, ERR is read over the link, continue and RESUME, the program completes), dedicated_halt_abort (the same with abort), controller_halt, controller_top_halt
   * - 2
     - A refused element produces no result record, so the lock is never released and finish never rises, which hangs the controller too
     - High
     - A refusal pushes one end record with its code, so finish and error rise and the lock is released
     - top_refusals (each of the seven classes in the shared variant), dedicated_refusal_classes (each class through the controller: finish and error on every wrapper, the end code, no macro access, BRANCH_FAIL taken, the next element runs), dedicated_refused_broadcast (an element refused by one wrapper of four), march_decoder_refusal_* (each class and their priority), controller_refused
   * - 3
     - In halt mode the point where an element stops, and whether the program after a failing read runs, depends on functional traffic
     - High
     - In halt mode an op is issued only after the verdict of the op before it, and a fail on the last op halts before finish
     - top_traffic_compare and top_traffic_compare_s2 (the same faults with and without AHB traffic, continue and halt mode: identical test op stream, ERR registers at each halt, end status, log and histogram), top_halt_traffic and top_halt_traffic_s2 (identical op stream and ERR_ADDR at each halt), top_down_last_fail (a fail on the last op of a down element halts before finish), protocol model result_stream (make model)
   * - 4
     - Served functional reads add read stress to test cells, so read-disturb results depend on traffic
     - Medium
     - AHB ERROR for reads of spare sectors of a macro whose WIR is locked, running or halted. Other sectors are served
     - top_spare_reads (reads of spare and other sectors during erase, read-program, program, read and mass erase elements and during two halts), top_halt (spare and other sectors of a halted macro), dedicated_halt_continue (spare sector of the halted macro), func_arbiter_spare
   * - 5
     - The macro protocol rule makes every pulse end and every suspend an error, and a read during a suspend looks like two outstanding operations
     - Medium
     - Legal transitions listed. A suspended erase is parked and is not outstanding, and a preempt in the last cycle of a pulse lets the pulse end
     - flash_model_protocol, the macro model's protocol assertions in every test with a macro, top_erase_last_cycle and top_erase_last_cycle_tacc4 (read address phase from three cycles before to two after the last erase pulse cycle), top_pulse_end_reads and top_pulse_end_reads_tacc4 (program, soft-program and erase: time under pulse equals the width), func_arbiter_final_pulse_cycle, pulse time checks in top_traffic_compare and top_read_latency
   * - 6
     - Back-to-back reads have no pin protocol, so read held high with a new address gives stale data or an error
     - Medium
     - A read starts on each edge with read high after a low cycle or after T_ACC cycles
     - top_read_rate, top_read_rate_tacc3 and top_read_rate_tacc4 (read-only element on alternating data: one read every T_ACC cycles, no false fail, then fails exactly on the inverted words), sequencer_read_back_to_back, flash_model_read_timing
   * - 7
     - Abort, timeout or link reset leave busy high while the wrapper looks idle, so the next AHB read, or an abort during a functional read, breaks the macro protocol
     - High
     - Every access waits for busy low, the sequencer changes pins only while it owns the macro, finish after an abort waits for busy low, and the link reset is defined
     - top_abort_held_erase and top_abort_held_erase_s2, top_stuck_busy, dedicated_stuck_busy, top_timeout, sequencer_watchdog, dedicated_link_reset (link reset in a program pulse, AHB read in the first cycle after it), wrapper_serial_link_reset_pulse
   * - 8
     - A reset in mid-transfer completes an AHB read or an APB write as OKAY with nothing behind it
     - High
     - Transfers that meet the reset end in AHB ERROR or PSLVERR. The flops that track them are loaded every cycle
     - top_reset_ports, top_reset_ports_tacc4 and top_reset_ports_rinit (AHB data phase meeting reset, address phase in the last reset cycle, APB writes in reset, APB and AHB accesses in the first cycle after it), top_reset_traffic, dedicated_reset_traffic, dedicated_reset_traffic_s2 and dedicated_reset_traffic_tacc4 (the dedicated top: reads under a reset, both edges of the reset, a system port command in the first cycle after it), dedicated_link_reset (AHB read in the first cycle after a link reset), wrapper_serial_link_reset (link access in the first cycle after a link reset), func_arbiter_reset_address_phase, func_arbiter_reset_data_phase, func_arbiter_first_cycle_after_reset, apb_regs_directed_rand
   * - 9
     - Full log in continue mode: ERR_ADDR and ERR_DATA are overwritten between APB reads, and a saturating overflow counter contradicts the no-lost-fail count
     - Medium
     - ERR snapshot on an ERR_ADDR read, a 24-bit overflow counter cleared with the log, and a sticky saturated flag
     - top_full_log and top_full_log_s2 (stuck bit line in continue mode, 64 fails with the log full and ERR read during the fails: log pushes plus overflow equal the predicted fails), result_diag_full_log, result_diag_saturation
   * - 10
     - A repaired over-erase leaves only an informational record, so over-erase faults are never detected, which caps detection near 86%
     - High
     - OVER_ERASE_REPAIRED is logged like a fail and counts as a detection, and raises neither error nor halt
     - top_over_erase (one over-erased cell in halt mode: one REPAIRED record, no error, no halt), campaign_shared (any record counts as a detection)
   * - 11
     - Gate erase disturb with victim and aggressor in one word cannot be sensitized under the 0-to-1 refusal
     - Medium
     - None in the design, because a legal program either pulses a programmed cell again or finds it erased, so such a victim cannot exist. The fault model draws erase-disturb victims outside the aggressor word, and the Flash macro model document says why (section 5, Faults)
     - flash_model_fault_draw (no gate erase-disturb victim in the aggressor word over 500 draws), campaign_shared
   * - 12
     - Dedicated halt: the locked WIR leaves only the status register on the link, so the failing address and data cannot be read
     - Medium
     - The control WDR carries a read address that chooses the register of the next capture while locked
     - dedicated_halt_continue (STATUS, ELEMENT, ERR_ADDR, ERR_DATA0 to 2 and the log head read over the link while halted, WIR unchanged), wrapper_serial_control_locked, controller_top_halt
   * - 13
     - 2,000 campaign runs at nominal erase widths take hours, far past CI
     - Medium
     - The model counts pulse time in units of the configured width, the campaign runs at scaled widths, and the run-time target uses nominal widths
     - campaign_width_scaling and campaign_width_scaling_sa (one fault run at nominal and at scaled widths gives the same records), flash_model_width_scaling
   * - 14
     - The program verify compares bits meant to stay 1, so a disturbed 1 bit burns every pulse
     - Low
     - Only the bits that D programs are verified, and the March reads check the rest
     - top_prog_disturb (program disturb on an inhibited bit of the programmed word: every program passes on one pulse, the next read finds the fail), sequencer_program_multi

2 Second review
===============

A second reading of the plan against the requirements gave the cases below.
Each was checked against the design as it stands.

The cases are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A macro with busy stuck high hangs the command that the watchdog should end
     - High
     - Fixed. A timeout ends the command at once with end code TIMEOUT, and the next access to the macro waits for busy low
     - top_stuck_busy (the command ends within the watchdog, the next command on that macro times out with no pin activity), dedicated_stuck_busy, sequencer_watchdog
   * - 2
     - A link reset during a parked erase corrupts a functional read
     - High
     - Fixed. A functional read on a parked erase drives its own copies of erase, mass erase and suspend, and after a link reset the port ends the erase itself and waits for busy low before it returns the pins
     - func_arbiter_link_reset_read_in_flight, func_arbiter_link_reset_read_start, func_arbiter_link_reset_random and their other builds, dedicated_link_reset_parked (read data checked against the macro model)
   * - 3
     - A control access that meets the end of an element overwrites a configuration register
     - High
     - Fixed. The control WDR has its own select line, independent of the lock, held from capture to update
     - wrapper_serial_control_meets_end (element ends swept across control accesses, no configuration write)
   * - 4
     - The spare map can change under a running destructive element
     - High
     - Fixed. A spare map write for a locked macro, halted included, is refused with PSLVERR or an error response
     - top_spare_locked (running program, running erase and halted), dedicated_spare_lock, controller_sys_port
   * - 5
     - A link reset leaves the controller waiting for a command that no longer exists
     - High
     - Fixed. A link reset removes the wrapper from the selected set, ends the wait and sets incomplete and fail
     - controller_link_reset, controller_top_link_reset, dedicated_link_reset, dedicated_link_reset_sweep (link reset swept over a whole program)
   * - 6
     - Reset changes the macro address and data while high voltage is still discharging
     - Medium
     - Fixed. Reset lowers read, program and erase at once and holds suspend, address, data and margin until busy is low
     - top_reset_recovery (reset in every cycle of a program pulse, its recovery and a suspend recovery), top_reset_pulses and top_reset_pulses_s2, sequencer_reset, the pin checks of both top-level testbenches in every reset

3 Changes found during design
=============================

Writing the protocol models and the tests showed the faults below in the
design as planned. Each was fixed, and its test stays in the suite.

The faults are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A yield at the end of a pulse would move the macro address to the functional port during high-voltage recovery
     - Medium
     - The functional port's address and margin flops follow the test channel while the test owns the macro
     - top_read_latency (every test state under reads, with the macro model's protocol assertions), protocol model preempt (make model)
   * - 2
     - Reset cuts a functional read short, which the protocol called an error
     - Low
     - Lowering read ends an access without data and is legal
     - top_reset_ports, dedicated_reset_traffic, protocol model preempt (make model)
   * - 3
     - Changing MACRO moved the wrapper's pins onto a macro that was busy or being read
     - High
     - The channel moves to a new macro only after a cycle with its busy and preempt low, and a macro it leaves keeps its pins
     - top_macro_switch (twelve moves under back-to-back reads), top_stuck_busy (move away from a macro with busy stuck high)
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
same way by a reader who had no part in them. Rows 1 to 7 below are what that
review showed, with the outcome of each. Rows 8 and 9 come from checking the
tests of every row in this document and the reset cases of the requirements
against the specification. Rows 10 to 12 come from checking the
specification against the design and from the NOMINAL instruction. Rows 13
to 15 come from the review of the NOMINAL instruction, of data updates sent
to unlocked wrappers only and of WRAPPER_WRITE of CONTROL. Rows 16 and 17
come from the soak runs of the random tests on new seeds.

The cases are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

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
     - No fault, because PSLVERR already follows the reset in the same cycle and the write is blocked. The specification now says so
     - apb_regs_directed_rand, top_reset_ports (access phase in the first and in the last reset cycle)
   * - 3
     - The WIR lock changes between the setup and access phases of a configuration write, NEW_COMMAND or spare map write
     - Low
     - Specification: the lock of the access phase decides. PSLVERR and the effect agree, and so does the refused flag for configuration writes and NEW_COMMAND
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
     - func_arbiter_link_reset_suspend_recovery, func_arbiter_wide_link_reset_suspend_recovery and func_arbiter_t_acc_4_link_reset_suspend_recovery (T_ACC 2, 3 and 4), formal func_arbiter and read_latency
   * - 7
     - Backgrounds D6 and D7 with their inverses would need more elements than the 64-word ROM holds
     - High
     - No fault in the program as built. Programs are chained where the content rule allows (~D6 then D7, ~D7 then D6 and D0), and one NOMINAL word writes the nominal pulse settings, so 28 elements fit in 62 words
     - controller_top_rom, dedicated_rom_run_time, dedicated_campaign_share, make campaign
   * - 8
     - The dedicated top had no test of the block reset under functional reads, of AHB transfers meeting either edge of that reset, or of a system port command in the first cycle after it, and the refusal classes other than NOT_SPARE were not run through the controller
     - Medium
     - Tests added. No design fault was found
     - dedicated_reset_traffic, dedicated_reset_traffic_s2, dedicated_reset_traffic_tacc4, dedicated_refusal_classes
   * - 9
     - A wrapper of the dedicated variant refuses MACRO 1 with BAD_MACRO, although the top has four macros and the specification refuses only MACRO at or above N_MACROS
     - Low
     - Specification: each wrapper of the dedicated variant sees its own macro as macro 0, so its MACRO register must hold 0 (interface specification, section 11)
     - dedicated_refusal_classes
   * - 10
     - A ROM run after a RAM program or a system write that left other pulse settings runs at those settings
     - Medium
     - Fixed. The NOMINAL instruction writes the nominal pulse settings to every selected wrapper, and the ROM program uses it
     - dedicated_rom_nominal, controller_nominal
   * - 11
     - A register write to a locked wrapper whose last SELECT was CONTROL: the refused SELECT lets the data act as CONTROL, so the 255 of NOMINAL would continue, abort and clear a halted wrapper
     - High
     - Fixed. The controller sends the data update only to unlocked wrappers, for WRITE_REG, NOMINAL and WRAPPER_WRITE
     - dedicated_rom_nominal_locked, controller_nominal_locked, controller_halt_exit
   * - 12
     - A WRAPPER_WRITE of CONTROL to a halted wrapper is refused, although CONTROL writes are never refused, and before the fix of row 11 a configuration write could land on CONTROL
     - High
     - Fixed. WRAPPER_WRITE of CONTROL is sent over the control WDR, as WRAPPER_CONTROL is
     - dedicated_halted_wrapper_write
   * - 13
     - Dedicated variant: a locked wrapper refuses the SELECT of a register write and unlocks at the next edge. The data update then lands on the register it selected before the lock, and with CONTROL selected the MAX_PULSES value of NOMINAL clears the fail log (16 records and 496 counted fails lost)
     - High
     - Fixed. A SELECT refused by a locked wrapper closes the wrapper's data path until the next accepted SELECT or reset. The controller still sends register data only to unlocked wrappers
     - dedicated_unlock_select_data, controller_nominal_unlock, wrapper_serial_locked_refusal
   * - 14
     - START from the halted state while another selected wrapper still runs its element. That wrapper refuses the ROM's writes and first element, the controller takes the end of its old element for the end of the new one, and later elements run with leftover settings, ending done without fail
     - Medium
     - Fixed. START is refused while the controller runs or any present wrapper is locked, halted included. The halted state is left by continue or abort and RESUME, or by START once every locked wrapper has ended
     - dedicated_rom_after_running, dedicated_rom_nominal_locked, controller_halt_exit, controller_nominal_locked, controller_nominal_unlock
   * - 15
     - WRITE_SPARE is refused for a wrapper that has ended its element while the controller is halted on another wrapper, which the specification did not say
     - Low
     - Specification: WRITE_SPARE is also refused for a wrapper selected for the element that the controller waits on or is halted in, until that wait ends
     - dedicated_spare_finished, dedicated_spare_lock
   * - 16
     - START of the ROM program from the halted state while the other wrappers still run: the healthy wrappers log false READ fails and halt at every word
     - High
     - Fixed as row 14
     - dedicated_start_from_halted, dedicated_start_from_halted_idle, make soak
   * - 17
     - The sweep read issued behind a failing erase-verify word is left out when a preempt holds it off, so under traffic the macro sees one read fewer than in a quiet run, against the rule that test ops do not depend on traffic
     - Low
     - Specification: a preempt may leave out that read, whose data is discarded in any case. Results do not change
     - dedicated_random_halt, top_traffic_compare

The review also worked the cases below and found that they hold: back-to-back
APB transfers with no idle cycle, a pop, clear or continue followed at once by
a read of the registers it changes, ERR snapshot reads, the fail log with its
spare slot under push, pop and clear in one cycle, the latency of a pulse in
its last cycle and of an erase suspend at every T_ACC from 2 to 4, compare
miss to error at every T_ACC, the content rule for every program of the
extended ROM March, and the detection argument for every fault class.

5 Faults found by proofs and netlist runs
=========================================

The read latency proofs, the protocol models and the gate-level runs showed
the faults below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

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
   * - 3
     - At T_ACC 4, an abort in a test read that a functional read waits for enters the abort state without yielding, and the read takes L_idle + 5
     - Medium
     - Fixed. The abort state is entered with the grant given to a registered preempt
     - sequencer_t_acc_4_abort_read_preempt_latency, sequencer_abort_read_preempt_latency, make model (preempt)
   * - 4
     - An abort around the port's release of a suspended erase lowers the erase, and the abort state yields only once suspend has dropped. A read that follows waits T_HV + 2 cycles (L_idle + 5 at T_HV 3)
     - Medium
     - Fixed. The abort state yields to a registered preempt whatever the suspend
     - sequencer_abort_release_latency, sequencer_t_acc_4_abort_release_latency, make model (preempt)
   * - 5
     - At T_HV 3, an abort in the cycle after a preempt lowered a program pulse, then a two-cycle link reset, holds the yield until the reset ends, giving L_idle + 5
     - Medium
     - Fixed by row 3, and a reset gives the grant at its first edge
     - sequencer_t_hv_3_abort_pulse_link_reset, formal dedicated_read_latency_abort_thv3
   * - 6
     - Dedicated top, T_ACC 4: a test read starts at edge n, a functional read has its address phase in cycle n, and an abort is registered before the read's last access cycle. The port gets the macro at n + 5, not n + 4
     - Medium
     - Fixed as row 3
     - formal dedicated_read_latency_abort_tacc4
   * - 7
     - Dedicated top, T_HV 3: a link reset longer than the recovery of a program pulse lowered for a functional read holds the yield until the edge after busy falls, so OKAY comes one cycle late
     - Low
     - Fixed. A reset yields at its first edge. The controller gives two-cycle link resets only
     - formal dedicated_read_latency_link_thv3 and dedicated_read_added_latency, sequencer_pulse_long_link_reset, sequencer_t_hv_3_pulse_long_link_reset
   * - 8
     - Shared top, T_HV 3 with aborts: an abort while the port holds a parked erase, the port's release, and a new read in the cycle the erase falls give L_idle + 5
     - Medium
     - Fixed as row 4
     - formal read_latency_thv3_abort and dedicated_read_latency_abort_thv3

6 Scan and repair block
=======================

The plan of the scan and repair block was reviewed against the requirements
by one reader who had no part in it, working concrete cases across the
units. Each row below is a case shown to fail on the plan, the fix that was
made to it, and the tests that cover it.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - The autoload ORed every good session into the chain. A repair that moved from spare 0 to spare 1, with a new row put on spare 0, ORs two row addresses into spare 0 and repairs neither while o_repair_valid is high. A trial image left in the shift stages without an update is ORed in by the next LOAD
     - High
     - The autoload and LOAD clear the shift stages and apply only the last session that passes its checks, without a merge. With no good session the cleared chain is applied and NO_SESSION is set
     - sr_rep_moved_spare (two sessions with a spare moved between them), sr_rep_load_trial_image (LOAD after a trial image shifted in without update), sr_rep_fallback (newest session corrupted, the one before is applied with FALLBACK), repair_ctrl_moved_spare, repair_ctrl_fallback
   * - R2
     - The PROGRAM time bound left out the three chain rotations and the verify reads, so a small repair could never meet it
     - High
     - The bound counts 3 x CHAIN_BITS and every fuse word read, with the same 5% and 64-cycle margins
     - sr_rep_program_time and sr_rep_program_time_f1024 (PROGRAM time against the bound at one pulse, at many pulses, with a dense image and at the reset pulse width)
   * - R3
     - With a full fuse array the list ends only at an all-zero header, so the autoload reads past the last fuse, wraps to fuse 0 and loops, and o_repair_valid never rises
     - High
     - The list also ends, without error, where fewer fuses than a header remain. A header whose session runs past FUSE_BITS fails its check. Fuse addresses never wrap (assertion). PROGRAM's fit check counts header, payload and CRC
     - sr_rep_array_full (array filled exactly and with 1 to 31 fuses left, autoload of each, PROGRAM refused for one fuse too many), repair_ctrl_list_full, repair_ctrl_no_room, a_fuse_address_in_range of the top in every test
   * - R4
     - A part-blown fuse (reset in a re-pulse, or a weak fuse) reads 1 in the check pass and 0 in the apply pass, so a wrong or shifted image is updated and reported as good
     - Medium
     - The apply pass recomputes CRC and length, stops at exactly CHAIN_BITS, reruns once on a mismatch, and otherwise applies the cleared chain with o_repair_error and APPLY_FAILED
     - sr_rep_flaky (a fuse that reads differently between reads, in a literal and in a run token), sr_rep_reset_in_repulse (block reset during a re-pulse, then autoload), repair_ctrl_flaky, the flaky class of the repair campaign (make campaign, and sr_rep_campaign_small)
   * - R5
     - The register node sat after the repair chain node, so a SCAN, UPDATE or CAPTURE packet sent right after the CHAIN_ACCESS write reached the chain node before the command took effect. Its shifts were dropped and the image rotated, and PROGRAM could burn it
     - Medium
     - The register node is first on the bus, and a command takes effect in the cycle after the last word of its write. PROGRAM is refused while the dropped-strobe bit is set
     - sr_net_chain_access_w32 (CHAIN_ACCESS then SCAN, UPDATE and CAPTURE with no gap at BUS_WIDTH 32 and FRAME_WORDS 1), sr_net_chain_access_w8, sr_rep_dropped (PROGRAM refused after a dropped strobe), the packet_framing protocol model (make model)

The faults below were found in the block by its top-level tests and proofs
during design, and fixed.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R6
     - RESULT read OK while a PROGRAM or LOAD still ran, so a tester that polled RESULT saw a command end before it did
     - Medium
     - RESULT takes a result only when its command ends, and keeps the last ended command's result while one runs
     - sr_rep_cmd_during_cmd, sr_net_model_commands_w16
   * - R7
     - PROGRAM spent two to three cycles per pulse beyond its width and recovery, which missed the time bound with many short pulses
     - Medium
     - The next pulse request waits ready while a pulse runs, the fuse port takes it in the cycle busy reads low, and a re-pulse goes out in the cycle of its verify compare. One cycle per pulse remains, so 450 pulses of 6 cycles still miss the bound by 58 cycles (known issue)
     - sr_rep_program_time, sr_rep_program_time_f1024
   * - R8
     - The faster re-pulse decision missed 64 MHz by 1.47 ns at the slow corner, from the segment length through a 32-bit mask to the fuse port
     - Medium
     - The segment mask is kept in flops and the first failing fuse is found by a prefix OR, so the worst path has +0.703 ns
     - make synth (synth-scan_repair), and the assertions a_retry_hit and a_segment_mask in every repair test

A code review of the block as it landed found the first three faults below,
and the tests written for the second found the fourth. Each was fixed.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R9
     - The last pulse of the program pass times out in the cycle in which the encoder's last segment is done (WATCHDOG_LIMIT 4, a session CRC of zero, busy stuck high from that pulse on). The restart of the verify reads wins over the timeout, three fuse reads go out after BUSY_TIMEOUT, and the fuse stream stays on into the next command, where a stale word can meet the next LOAD
     - High
     - The timeout wins over a stream restart in the same cycle, in the load and the program passes, and stops the stream. No pass leaves the stream on or a read in flight when it goes idle, and no read or pulse follows a timeout
     - repair_ctrl_timeout_at_verify (fails on the RTL before the fix), sr_rep_timeout_sweep_wd2 and sr_rep_timeout_sweep_wd4 (busy stuck from every cycle around the end of the program pass and a re-pulse, fail on the RTL before the fix), sr_rep_timeout_sweep_wd3 and sr_rep_timeout_sweep, sr_stream_idle (make formal, full proof), a_stream_idle bound into every top-level test
   * - R10
     - A repair chain link that turns stuck or inverting after the size rotation gives the program rotation a longer token stream. The program pass pulsed every fuse of it, past the end of the sized session (up to 338 pulses where 53 were due), so the next LOAD met a broken header and every later PROGRAM was refused
     - High
     - A token at or past the sized payload end, or a CRC before it, ends PROGRAM with IMAGE_CHANGED before its pulses, after the earlier segments' pulses or compares. FAIL_ADDR holds where it would start, the enable falls after its hold, and FUSE_END moves past the sized session
     - sr_rep_link_stuck_past, sr_rep_link_stuck_short, sr_rep_link_flip_past, sr_rep_link_flip_short, sr_rep_link_verify_stuck, sr_rep_link_verify_flip, repair_ctrl_image_changed_program, repair_ctrl_image_changed_verify, the chain link class of the repair campaign, sr_pulse_address (make formal, full proof with the chain data free)
   * - R11
     - The check pass took one 9-fuse token a cycle while reads at T_FUSE_ACC 1 deliver 16 fuses a cycle. At the reference sizes one failing session of 222 tokens took 233 cycles against an autoload bound of 198, and 36 failing sessions of 8 payload fuses took 369 against 198 at T_FUSE_ACC 1 and 372 against 266 at T_FUSE_ACC 2
     - Medium
     - The check pass takes two tokens a cycle while 18 payload fuses are left, and the odd fuses of a length that is not a multiple of 9 leave with the CRC. A session of n tokens costs 2 + ceil(n / 2) cycles, so the pass waits on the reads at every T_FUSE_ACC
     - sr_rep_autoload_bound_acc1 and sr_rep_autoload_bound_acc2 (worst layouts at the reference sizes), repair_ctrl_check_pass, repair_ctrl_fast_check_pass, repair_ctrl_medium_check_pass, repair_ctrl_full_check_pass
   * - R12
     - An image that changes between rotations without changing the payload length passed every check. With a link stuck at 1 from the verify rotation, the verify pass's extra pulses turned the fuses into a valid session of an image that was never loaded, PROGRAM ended OK, and the next autoload applied it (46 of 4,000 such images in the reference model)
     - High
     - Each rotation folds its image into a CRC-16 signature, and the CRC segment of the program and verify passes is taken only when its signature equals the size pass's. Otherwise IMAGE_CHANGED ends the command before the CRC, so the session fails its CRC at the next autoload
     - sr_rep_link_verify_stuck (the case above), sr_rep_link_signature (same-length changes in the program rotation), repair_ctrl_image_changed_program and repair_ctrl_image_changed_verify with their second seeds, the chain link class of the repair campaign, which also fails any autoload that applies an image the tester never loaded
