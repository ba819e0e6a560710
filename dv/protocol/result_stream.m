-- =============================================================================
-- result_stream.m: op queue and result stream with halt and continue
-- =============================================================================
--
-- One rule is one clock cycle. The decoder fills a two-entry op queue, the
-- sequencer takes one op at a time and may be stalled (functional reads,
-- busy), each op gives one result record that passes or fails, and the two
-- diagnosis stages log fails and halt. The only stalls are the ones the plan
-- states: a full queue stalls the decoder, a stall input or halt mode stalls
-- the sequencer, and diagnosis never stalls.

const
  N_OPS       : 3;
  QUEUE_DEPTH : 2;

type
  op_t    : 0..N_OPS;        -- op N_OPS is the end record
  slot_t  : 0..QUEUE_DEPTH;

var
  halt_mode   : boolean;

  -- decoder and queue
  issued      : 0..N_OPS+1;
  queue       : array [1..QUEUE_DEPTH] of op_t;
  fill        : slot_t;

  -- sequencer
  busy_op     : boolean;
  current     : op_t;
  record_valid: boolean;
  record_op   : op_t;
  record_fail : boolean;
  started     : 0..N_OPS+1;

  -- diagnosis
  stage1_valid: boolean;
  stage1_op   : op_t;
  stage1_fail : boolean;
  stage2_valid: boolean;
  stage2_op   : op_t;
  stage2_fail : boolean;
  halted      : boolean;
  logged      : 0..N_OPS;
  done        : boolean;

  -- reference
  fails       : 0..N_OPS;
  failed_op   : 0..N_OPS;
  last_failed : boolean;

startstate "halt mode" begin
  halt_mode := true; issued := 0; fill := 0;
  for i : 1..QUEUE_DEPTH do queue[i] := 0; endfor;
  busy_op := false; current := 0; record_valid := false; record_op := 0; record_fail := false;
  started := 0; stage1_valid := false; stage1_op := 0; stage1_fail := false;
  stage2_valid := false; stage2_op := 0; stage2_fail := false; halted := false;
  logged := 0; done := false; fails := 0; failed_op := 0; last_failed := false;
endstartstate;

startstate "continue mode" begin
  halt_mode := false; issued := 0; fill := 0;
  for i : 1..QUEUE_DEPTH do queue[i] := 0; endfor;
  busy_op := false; current := 0; record_valid := false; record_op := 0; record_fail := false;
  started := 0; stage1_valid := false; stage1_op := 0; stage1_fail := false;
  stage2_valid := false; stage2_op := 0; stage2_fail := false; halted := false;
  logged := 0; done := false; fails := 0; failed_op := 0; last_failed := false;
endstartstate;

ruleset stall : boolean; finish_op : boolean; fail : boolean; continue_in : boolean do
rule "cycle"
  !done & (!continue_in | halted)
==>
var
  diag_idle  : boolean;
  may_start  : boolean;
  pop        : boolean;
  push       : boolean;
  n_fill     : slot_t;
  n_halted   : boolean;
begin
  diag_idle := !record_valid & !stage1_valid & !stage2_valid;
  may_start := !busy_op & fill > 0 & !stall & (!halt_mode | (diag_idle & !halted));
  pop := may_start;
  push := issued <= N_OPS & (fill < QUEUE_DEPTH | pop);

  -- the decoder keeps the queue ahead of the sequencer
  if !busy_op & fill = 0 & started > 0 & issued <= N_OPS then
    error "op queue ran empty while ops remain";
  endif;

  -- halt point: in halt mode no op starts after a failing op before continue
  if pop & halt_mode & last_failed then
    error "op started after a fail in halt mode";
  endif;

  -- diagnosis, stage 2: log, halt, done
  n_halted := halted & !continue_in;
  if stage2_valid then
    if stage2_op = N_OPS then
      assert logged = fails "end record before every fail was logged";
      done := true;
      n_halted := false;
    elsif stage2_fail then
      logged := logged + 1;
      if halt_mode then n_halted := true; endif;
    endif;
  endif;
  if continue_in then last_failed := false; endif;
  stage2_valid := stage1_valid; stage2_op := stage1_op; stage2_fail := stage1_fail;

  -- diagnosis, stage 1: compare
  stage1_valid := record_valid; stage1_op := record_op; stage1_fail := record_fail;

  -- sequencer: record out, op execution
  record_valid := false;
  if busy_op & (finish_op | current = N_OPS) then
    record_valid := true;
    record_op := current;
    record_fail := fail & current < N_OPS;
    if record_fail then fails := fails + 1; failed_op := current; last_failed := true; endif;
    busy_op := false;
  endif;

  -- queue pop and push
  n_fill := fill;
  if pop then
    assert queue[1] = started "ops out of order";
    current := queue[1];
    busy_op := true;
    started := started + 1;
    for i := 1 to QUEUE_DEPTH - 1 do queue[i] := queue[i+1]; endfor;
    queue[QUEUE_DEPTH] := 0;
    n_fill := fill - 1;
  endif;
  if push then
    queue[n_fill + 1] := issued;
    issued := issued + 1;
    n_fill := n_fill + 1;
  endif;
  fill := n_fill;
  halted := n_halted;
endrule;
endruleset;

rule "ended"
  done
==>
begin
endrule;

invariant "log never holds more than the fails"
  logged <= fails;

invariant "halted only in halt mode"
  halted -> halt_mode;


invariant "the end record is the last"
  done -> (started = N_OPS + 1 & logged = fails);

liveness "every command ends"
  done;
