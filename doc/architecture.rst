..
   ============================================================================
   architecture.rst: microarchitecture of the engine and its variants
   ============================================================================

==========================
Zarautz-MBIST architecture
==========================

1 Structure
===========

Every macro operation is executed by one wrapper. A wrapper holds the
wrapper instruction register (WIR), the configuration and status registers,
and a datapath of three stages that run concurrently: the March element
decoder, the flash operation sequencer and diagnosis. The same wrapper RTL is
used in both variants. The shared variant puts one wrapper behind an APB4
register block and routes its test channel to the configured macro. The
dedicated variant puts one wrapper behind a serial front end on every macro
and drives them from its own controller. Both variants share the functional
arbiter, which owns the pin multiplexer of every macro.

The units and their modules are listed below.

======================== ============================================== ==================================================
Unit                     Modules                                        Role
======================== ============================================== ==================================================
Shared definitions       zmb_pkg                                        Element, records, register map, codes
March element decoder    zmb_march_decoder, zmb_op_queue                Checks the element, walks the range, issues ops
Address generator        zmb_address_gen                                Binary, Gray and LFSR order, up and down
Background generator     zmb_background_gen                             ceil(log2 W) + 1 patterns and inverses
Flash sequencer          zmb_flash_sequencer, zmb_flash_verify,         One macro operation at a time, verify loops
                         zmb_flash_pins, zmb_pulse_timer
Diagnosis                zmb_result_diag, zmb_fail_log, zmb_histogram   Compare, fail log, overflow, ERR, histogram
Wrapper                  zmb_wrapper, zmb_wrapper_serial                WIR, lock, registers, serial front end
Test access              zmb_apb_regs, zmb_controller, zmb_link_master  APB4 block, or controller with serial links
Instruction memories     zmb_instr_rom, zmb_ram_1r1w                    ROM March, 64-word instruction RAM (flops)
Functional arbiter       zmb_func_arbiter                               AHB-Lite reads, preemption, pin mux, watchdog
Tops                     zmb_shared_top, zmb_dedicated_top              The two shipped builds
======================== ============================================== ==================================================

2 Wrapper datapath
==================

2.1 Decoder
-----------

The decoder checks a new element in two registered steps. The first
evaluates every refusal condition and registers it: the op codes, the
background, the macro and the range, the spare check and the check of every
program of the element against the running content value. The second picks
the end code by priority. The first op therefore reaches the queue four
cycles after the WIR is loaded. The spare check compares a 64-bit mask of the
range with the spare map, so it costs the same for every range size.

An accepted element drives the address generator. Its counter holds the
binary index in binary and Gray order, and the Gray offset is formed from
it. In LFSR order the counter is the LFSR itself, which runs forwards or,
for a down element, with the inverse step from the predecessor of zero, so a
down walk is the exact reverse of the up walk. The decoder pushes one op
a cycle into a four-entry queue, which keeps the sequencer supplied at its
fastest rate of one read every T_ACC cycles. An end entry closes every
element, refused ones included.

2.2 Sequencer
-------------

The sequencer takes one op at a time and owns the macro pins while it has
them. Its states wait for busy low, run a read, check a verify word, apply a
pulse, and send the end record. Every pin is a flop. The read data is
registered at the sample edge, and a verify word is judged one cycle later.
Sweep reads still go out back to back, so when a word fails the read of the
next word has started already. It is completed and its data dropped. The
pulse timer counts only cycles with the pulse applied, so a split program
pulse or a suspended erase keeps its remaining width.

The sequencer is built from three modules: its control, its op datapath and
its pin strobes. The table below lists what each module holds.

=================== ==============================================================
Module              Content
=================== ==============================================================
zmb_flash_sequencer State machine, grant (yield), busy watchdog, element and abort
                    flags, op hand-over, pulse timer
zmb_flash_verify    Current op, phase, sweep word, pulse counts, sampled read word
                    and its checks, result records, address, data and margin pins
zmb_flash_pins      Read, program, erase, mass erase and suspend pins, read access
                    timer, live preempt hold-off
=================== ==============================================================

In every cycle the state machine gives the op datapath its steps
(``seq_step_t``): op taken, new pulse, new read, read data taken, sweep read
ahead, return to the word still to be checked, check, and the end, abort and
timeout records. The datapath answers from its registers and the pulse
limits alone with op done, pulse again, read the next word, read ahead and
the discard of a sweep read, so its answers never depend on the steps of the
same cycle. The state machine drives the strobes through a command
(``seq_strobe_e``): new read, program or erase pulse, split, release of a
parked erase, and stop. The pin side ends a read after T_ACC cycles on its
own. In reset, the pin side holds suspend and the op datapath holds address,
data and margin until busy is low.

Preemption is handled at three points. A live preempt lowers program, raises
suspend and holds off a new erase or a new read access at once, which keeps
the functional read latency within L_idle + 4 for T_ACC up to 4. It enters
only the last gates of those pins, on the pin side. A held-off access leaves
the sequencer in its read state with read low. It then waits with the grant
given, or returns to the check of a failing sweep word. Every other decision
uses a registered copy of preempt, which keeps the 72-bit checks off the path
from the AHB address. The yield flop tells the arbiter that no read is in
flight and no pulse is applied.

2.3 Diagnosis
-------------

Diagnosis is a two-stage pipeline that never stalls. The first stage
compares and classifies a record, and the second writes the fail log or the
overflow counter, ERR, the histogram and the element status. Error is
therefore set two cycles after the record arrives, three cycles after the
failing data is valid at the macro pins. The fail log holds 16 records in a
circular buffer of 17 slots of flops. The spare slot is always free under the
write pointer, so a push is written before the late pop and clear decisions
are known, and a push that is only counted lands there unused. The overflow
increment is likewise formed apart from the pop and clear decisions. The
histogram clear from the register port is registered for timing, so it acts
one cycle after the write. A histogram read returns the bin after the update
of its own cycle, so a read right after the clear sees the cleared bins.

3 Functional arbiter
====================

The arbiter serves one AHB-Lite read at a time. Its address-phase decode
drives preempt of the addressed macro combinationally, because the latency
budget has no cycle to spare. A read starts when preempt and yield were high
and busy was low in the cycle before, so the arbiter and the sequencer never
start an access in the same cycle.

The pin multiplexer of a macro is switched by the arbiter's own flop, set
at the edge where its read starts, with busy low, and cleared when it
releases the macro. So the address, margin and write data change only while
busy is low, never during high-voltage recovery. Program always comes from
the test channel. Once a preempt finds an erase suspended, the arbiter
drives its own copies of erase, mass erase and suspend from the next edge,
so a link reset of the wrapper cannot end the erase while the read waits for
busy low or runs. The arbiter then ends the erase itself and returns the pins
once busy is low.

4 Variants
==========

4.1 Shared variant
------------------

The APB4 block has no wait states. It samples address, direction, strobes
and write data into flops in the setup phase, so the access phase decodes
and writes from flops. A read is taken from the wrapper in the setup phase
and returned in the access phase from flops. A flop loaded in every cycle
records whether the setup phase was out of reset, and an access phase
without it ends with PSLVERR and no effect, as one that meets reset does.
Log pop, log clear and continue act in the cycle of the write, so a read
that follows at once sees them. The wrapper's test channel serves the macro
in MACRO. When MACRO changes, the channel moves only after a cycle in which
the new macro had busy and preempt low, and a macro it leaves keeps its pins
with the strobes low.

4.2 Dedicated variant
---------------------

The controller fetches from the ROM or the RAM, both with registered reads,
and turns each instruction into link requests. The link master serves one
request at a time and shifts every masked link at once, so an element loads
into all selected wrappers in 38 cycles. The serial front end latches its
path select for one access, so a control access that meets the end of an
element stays on the control WDR. Link resets are delayed until the link
access in flight ends, so no wrapper takes a half-shifted WIR.

5 Changes from the plan
=======================

The design keeps every requirement and target of the plan. The points below
differ from the plan's text, and each has a test in the design review table.

* The macro pins come from multiplexers of flops whose selects are decoded
  from flops, not from one flop: the arbiter's pin multiplexer and, in the
  shared variant, the routing of the test channel. The arbiter's select is
  its own flop, set when its read starts with busy low, so a hand-over never
  changes a pin while busy is high.
* Busy is defined cycle by cycle (interface specification, section 2.1),
  and a reset may end a read access early.
* A busy watchdog timeout ends the command at once without waiting for busy
  low. The next access to that macro waits for busy low instead.
* Reset lowers read, program and erase and yields to the functional port at
  once, and holds suspend, address, write data and margin until busy is low.
* The content state is compared and stored with the range at the start of
  every element, refused ones included. A timeout makes it unknown, as an
  abort does.
* The shared top moves its test channel to a new macro only when that macro
  is idle.
* Sweep reads are judged one cycle after their data arrives, for timing.
* In the dedicated variant the control WDR has its own select line, link
  resets end the controller's wait on the wrapper, and spare map writes for
  locked wrappers are refused.
* The APB block samples address, direction, strobes and write data in the
  setup phase, so the access phase starts from flops, and refuses a transfer
  whose setup phase met reset.
* The fail log holds its 16 records in 17 slots, so a push is written before
  the pop and clear decisions of the same cycle are known.
* The live preempt holds off a new test access as well as a new pulse, so a
  functional read waits at most max(T_ACC, T_HV + 1) cycles for the macro.
  T_ACC is limited to 2 to 4 cycles, and the tops refuse other values.
* An abort that meets a preempted erase parks the erase first and ends it
  when the functional port releases the macro.
* The functional port holds a suspended erase from the edge after its
  preempt, so a link reset during the suspend's recovery cannot lower it.
* The controller has a NOMINAL instruction that writes the nominal pulse
  widths and maximums in one word, so the ROM March sets them and the
  elements of all eight backgrounds still fit the 64-word ROM.
* The controller sends the data of a register write only to unlocked
  wrappers, so a locked wrapper that refuses the SELECT never takes the data
  into the register it selected before. The serial wrapper also closes its
  data path after a SELECT that it refused for the lock, until the next
  accepted SELECT.
* A WRAPPER_WRITE of CONTROL is sent over the control WDR, as WRAPPER_CONTROL
  is, because CONTROL writes are never refused.
* START is refused while any wrapper is locked, halted included, so a new
  program never waits on the end of an element of the old one.
* The sequencer's abort state yields to a registered preempt on entry and
  does not wait for suspend to drop, so an abort does not lengthen a waiting
  functional read.
* A reset holds for at least two cycles.

6 Reference
===========

The block follows the article "SoC嵌入式flash存储器的内建自测试设计" (built-in
self-test design of embedded flash memory in an SoC), Microelectronics and
Computer, volume 22, number 4. Section 2 of the article gives the fault
classes, section 3.1 the dedicated scheme with its controller, wrapper,
background generator, address generators and locked instruction register,
and section 3.2 the shared scheme driven by a processor with start address,
macro index, command, new_command, finish, error, err_addr and err_data.

Scan and repair block
=====================

7 Structure
===========

The scan and repair block is a daisy chain of network nodes on one packet
bus, with the repair controller as the instrument of the first node. Every
node registers the bus, so the network adds one cycle per node and meets the
clock at any length. The repair controller loads the SRAM repair chain from
the eFuse macro after reset and writes new sessions into it on command.

The units and their modules are listed below.

======================== ============================================== ==================================================
Unit                     Modules                                        Role
======================== ============================================== ==================================================
Shared definitions       zmb_sn_pkg, zmb_repair_pkg                     Header, registers, session format, codes
Packet framing           zmb_sn_parser                                  One copy in every node, framing of the stream
Scan node                zmb_sn_scan_node                               Slot lanes, shift, capture and update of a core
Register node            zmb_sn_reg_node                                Register packets to an instrument port
Repair controller        zmb_repair_ctrl, zmb_repair_encoder,           Autoload, PROGRAM, commands, chain ownership
                         zmb_repair_decoder
Fuse port                zmb_fuse_sequencer                             Read accesses, program enable, pulses, watchdog
Repair register          zmb_repair_reg                                 Shift and update stage of one SRAM
Top                      zmb_scan_repair_top                            Reference integration of the block
======================== ============================================== ==================================================

8 Network
=========

8.1 Framing
-----------

The parser's flops describe the next valid word of the stream: header or
payload, its position in its unit (a header, a 32-bit word, a SCAN frame or
one filler word), and whether it is the first or last word of the packet.
So the meaning of the word at the input is a few gates from ``i_sn_valid``,
and the node can act on it in the same cycle. One position counter walks a
unit and a separate down counter counts the units, so a SCAN needs no
multiplier. The header's earlier bus words are held in a shift register,
and the check and type are decoded while the last word passes. FRAME_WORDS
is taken at the SCAN header.

8.2 Scan node
-------------

The scan node keeps a flop that says whether the next valid word is its
slot word. The shift enable is that flop ANDed with the input valid, and the
scan-in bits are the slot's lanes of the input word, so a shift acts on the
chain tail that returns in the same frame. The lane masks follow SLOT one
cycle late, which is safe because the next packet's first payload word comes
two cycles after a SLOT write at the earliest. Register reads take the
register value at the placeholder's first bus word into a hold register, and
the later bus words of the placeholder come from it.

8.3 Register node
-----------------

The register node assembles a 32-bit data word from its bus words and gives
the write strobe while the last bus word is at its input, so a command is in
effect in the next cycle, before the next packet reaches the repair chain
node. Reads take the instrument's combinational read data at the
placeholder's first bus word, as in the scan node.

9 Repair controller
===================

9.1 Fuse stream
---------------

The decoder holds a window of 96 fuses and a word reader that runs ahead of
it. A word is asked for only when the window will have room for it on
arrival, and the reader never asks past the last word of a pass, so a fuse
address never wraps. The fuse sequencer accepts a new request in the cycle
of the last one's done, so back-to-back reads run at one word every
T_FUSE_ACC + 1 cycles. An arriving word is placed above the fill before the
cycle's consume, and the window then shifts once, so the consume, which the
passes decide late in the cycle, drives a single shifter.

9.2 Passes
----------

The check pass takes the session header in one cycle, then two tokens a cycle
while 18 payload fuses are left and in the window, and one otherwise. It only
counts their image bits and advances the CRC-16 over the whole tokens. The
CRC takes one more cycle. A payload length that is not a multiple of 9 fails,
so its last fuses leave unchecked with the CRC in that cycle. A session of n
tokens thus costs 2 + ceil(n / 2) cycles, which is at least 18 fuses a cycle
for any n. Reads give at most 16 (T_FUSE_ACC 1), so the pass waits for reads
at every access time. The apply pass decodes a token into bits and shifts one
bit a cycle into the chain. The encoder turns chain bits into tokens one bit
a cycle with back-pressure, and in a session it also gives the fuses to blow
in address order as segments of up to 32 fuses with the address of the first,
so a run of zero fuses costs no cycle per fuse. PROGRAM rotates the chain
three times from the tail back to the head. The program pass stalls the
rotation while a pulse runs, and the verify pass reads each word of the
session at margin and pulses a fuse again until it reads 1 or MAX_PULSES is
reached. Each rotation also shifts its bits through a CRC-16 image signature,
and the program and verify passes compare theirs with the size pass's value
before they take the CRC segment, which the encoder offers only after the
last bit of the rotation.

9.3 Chain ownership
-------------------

The repair chain node's shift, capture and update pass to the chain through
a multiplexer selected by the access flop, which only CHAIN_ACCESS and
CHAIN_RELEASE change. While the controller owns the chain, the node's
strobes are dropped and set DROPPED, and the node's scan-out reads 0.

10 Changes from the plan
========================

The design keeps every requirement and target of the plan. The points below
differ from the plan's text.

* The header check is a CRC-6 over the 26 header field bits, with 4 type
  bits, so reserved types are caught like check errors.
* The shift enable of a scan node is combinational from the bus input, so
  the bit returned in a frame is the bit shifted out by that frame's own
  shift, whatever the gaps between frames.
* The slot word of a scan node is not checked against FRAME_WORDS when
  either is written. A node whose slot lies outside the frame takes no part
  in a SCAN and sets SLOT_OUTSIDE.
* The repair chain node's scan-out reads 0 while the tester does not hold
  access.
* LOAD and PROGRAM are refused while the tester holds chain access, so the
  chain's owner changes only through CHAIN_ACCESS and CHAIN_RELEASE.
* DROPPED is cleared only by the block reset and by LOAD, so a PROGRAM
  after a dropped strobe needs a LOAD first.
* The fuse port gives no read strobe in the first T_FUSE_ACC cycles after
  the block reset, because the macro may still end an access that the reset
  cut.
