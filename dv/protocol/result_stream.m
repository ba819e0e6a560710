-- =============================================================================
-- result_stream.m: op queue, result stream and fail log
-- =============================================================================
--
-- One rule is one clock cycle. The decoder fills a two-entry op queue, the
-- sequencer takes one op at a time and may be stalled (functional reads,
-- busy), each op gives one result record that passes or fails, and the two
-- diagnosis stages log fails and halt. The only stalls are those of the
-- design: a full queue stalls the decoder, a stall input or halt mode stalls
-- the sequencer, and diagnosis never stalls. The fail log is cut down to
-- LOG_DEPTH records in LOG_DEPTH + 1 slots with a saturating overflow
-- counter, and the register port pops and clears it freely. A reference
-- queue beside it takes a clear first, then a pop, then the push.

const
  N_OPS        : 4;
  QUEUE_DEPTH  : 2;
  LOG_DEPTH    : 2;
  SLOTS        : LOG_DEPTH + 1;
  OVERFLOW_MAX : 1;

type
  op_t    : 0..N_OPS;        -- op N_OPS is the end record
  slot_t  : 0..QUEUE_DEPTH;
  ptr_t   : 0..SLOTS-1;
  count_t : 0..LOG_DEPTH;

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

  -- fail log
  slot        : array [ptr_t] of op_t;
  read_ptr    : ptr_t;
  write_ptr   : ptr_t;
  count       : count_t;
  overflow    : 0..OVERFLOW_MAX;
  saturated   : boolean;

  -- reference
  fails       : 0..N_OPS;
  last_failed : boolean;
  ref_log     : array [1..LOG_DEPTH] of op_t;
  ref_count   : count_t;
  ref_overflow: 0..OVERFLOW_MAX;
  ref_lost    : boolean;
  read_out    : 0..N_OPS;    -- records popped by the register port
  cleared     : 0..N_OPS;    -- records removed by a clear
  counted     : 0..N_OPS;    -- fails counted in the overflow counter

-- -----------------------------------------------------------------------------
-- Start states
-- -----------------------------------------------------------------------------
ruleset mode : boolean do
startstate "element started"
begin
  halt_mode := mode; issued := 0; fill := 0;
  for i : 1..QUEUE_DEPTH do undefine queue[i]; endfor;
  busy_op := false; undefine current; record_valid := false; undefine record_op;
  undefine record_fail; started := 0;
  stage1_valid := false; undefine stage1_op; undefine stage1_fail;
  stage2_valid := false; undefine stage2_op; undefine stage2_fail;
  halted := false; logged := 0; done := false;
  for s : ptr_t do undefine slot[s]; endfor;
  read_ptr := 0; write_ptr := 0; count := 0; overflow := 0; saturated := false;
  fails := 0; last_failed := false;
  for i : 1..LOG_DEPTH do undefine ref_log[i]; endfor;
  ref_count := 0; ref_overflow := 0; ref_lost := false;
  read_out := 0; cleared := 0; counted := 0;
endstartstate;
endruleset;

-- -----------------------------------------------------------------------------
-- Fail log, one cycle of the register port and the push
-- -----------------------------------------------------------------------------
procedure log_cycle(push : boolean; failed_op : op_t; pop : boolean; clear_in : boolean);
var
  pop_taken      : boolean;
  full_after_pop : boolean;
  store          : boolean;
  n_count        : count_t;
  shifted        : boolean;
begin
  -- the register port sees the head before the push of its cycle
  if pop & !clear_in & count > 0 then
    assert slot[read_ptr] = ref_log[1] "popped record differs from the oldest fail";
  endif;

  -- design: the slot under the write pointer takes every push
  pop_taken      := pop & !clear_in & count != 0;
  full_after_pop := !clear_in & count = LOG_DEPTH & !pop_taken;
  store          := push & !full_after_pop;
  if push then slot[write_ptr] := failed_op; endif;
  if clear_in then
    read_ptr := write_ptr;
    n_count := store ? 1 : 0;
    overflow := 0; saturated := false;
  else
    if pop_taken then read_ptr := (read_ptr = SLOTS - 1) ? 0 : read_ptr + 1; endif;
    n_count := count;
    if pop_taken then n_count := n_count - 1; endif;
    if store then n_count := n_count + 1; endif;
    if push & full_after_pop then
      if overflow = OVERFLOW_MAX then saturated := true; else overflow := overflow + 1; endif;
    endif;
  endif;
  if store then write_ptr := (write_ptr = SLOTS - 1) ? 0 : write_ptr + 1; endif;
  count := n_count;

  -- reference: clear first, then pop, then push
  shifted := false;
  if clear_in then
    cleared := cleared + ref_count;
    for i : 1..LOG_DEPTH do undefine ref_log[i]; endfor;
    ref_count := 0; ref_overflow := 0; ref_lost := false;
  elsif pop & ref_count > 0 then
    read_out := read_out + 1;
    for i := 1 to LOG_DEPTH - 1 do
      if isundefined(ref_log[i+1]) then undefine ref_log[i]; else ref_log[i] := ref_log[i+1]; endif;
    endfor;
    undefine ref_log[LOG_DEPTH];
    ref_count := ref_count - 1;
  endif;
  if push then
    if ref_count < LOG_DEPTH then
      ref_count := ref_count + 1;
      ref_log[ref_count] := failed_op;
    elsif ref_overflow < OVERFLOW_MAX then
      ref_overflow := ref_overflow + 1;
      counted := counted + 1;
    else
      ref_lost := true;
      counted := counted + 1;
    endif;
  endif;

  -- log against reference
  assert count = ref_count "log count differs from the reference";
  assert overflow = ref_overflow & saturated = ref_lost "overflow differs from the reference";
  if count > 0 then
    assert slot[read_ptr] = ref_log[1] "log head differs from the oldest fail";
  endif;
  if count = LOG_DEPTH then
    assert slot[(read_ptr = SLOTS - 1) ? 0 : read_ptr + 1] = ref_log[2] "second record differs";
  endif;

  -- slots outside the log hold nothing
  for s : ptr_t do
    if (s + SLOTS - read_ptr) % SLOTS >= count then undefine slot[s]; endif;
  endfor;
end;

-- -----------------------------------------------------------------------------
-- One clock cycle
-- -----------------------------------------------------------------------------
ruleset stall : boolean; finish_op : boolean; fail : boolean; continue_in : boolean;
        pop : boolean; clear_in : boolean do
rule "cycle"
  !done & (!continue_in | halted)
==>
var
  diag_idle  : boolean;
  may_start  : boolean;
  take       : boolean;
  push       : boolean;
  n_fill     : slot_t;
  n_halted   : boolean;
begin
  diag_idle := !record_valid & !stage1_valid & !stage2_valid;
  may_start := !busy_op & fill > 0 & !stall & (!halt_mode | (diag_idle & !halted));
  take := may_start;
  push := issued <= N_OPS & (fill < QUEUE_DEPTH | take);

  -- the decoder keeps the queue ahead of the sequencer
  if !busy_op & fill = 0 & started > 0 & issued <= N_OPS then
    error "op queue ran empty while ops remain";
  endif;

  -- halt point: in halt mode no op starts after a failing op before continue
  if take & halt_mode & last_failed then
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
  if stage2_valid & stage2_op != N_OPS & stage2_fail then
    log_cycle(true, stage2_op, pop, clear_in);
  else
    log_cycle(false, 0, pop, clear_in);
  endif;
  if continue_in then last_failed := false; endif;
  stage2_valid := stage1_valid;
  if stage1_valid then stage2_op := stage1_op; stage2_fail := stage1_fail; endif;

  -- diagnosis, stage 1: compare
  stage1_valid := record_valid;
  if record_valid then stage1_op := record_op; stage1_fail := record_fail; endif;

  -- sequencer: record out, op execution
  record_valid := false;
  if busy_op & (finish_op | current = N_OPS) then
    record_valid := true;
    record_op := current;
    record_fail := fail & current < N_OPS;
    if record_fail then fails := fails + 1; last_failed := true; endif;
    busy_op := false;
  endif;

  -- queue pop and push
  n_fill := fill;
  if take then
    assert queue[1] = started "ops out of order";
    current := queue[1];
    busy_op := true;
    started := started + 1;
    for i := 1 to QUEUE_DEPTH - 1 do
      if isundefined(queue[i+1]) then undefine queue[i]; else queue[i] := queue[i+1]; endif;
    endfor;
    undefine queue[QUEUE_DEPTH];
    n_fill := fill - 1;
  endif;
  if push then
    queue[n_fill + 1] := issued;
    issued := issued + 1;
    n_fill := n_fill + 1;
  endif;
  fill := n_fill;
  halted := n_halted;

  -- idle fields
  if !busy_op then undefine current; endif;
  if !record_valid then undefine record_op; undefine record_fail; endif;
  if !stage1_valid then undefine stage1_op; undefine stage1_fail; endif;
  if !stage2_valid then undefine stage2_op; undefine stage2_fail; endif;
endrule;
endruleset;

-- the register port keeps reading after the end record
ruleset pop : boolean; clear_in : boolean do
rule "read after the end"
  done & (pop | clear_in)
==>
begin
  log_cycle(false, 0, pop, clear_in);
endrule;
endruleset;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
invariant "log never holds more than the fails"
  logged <= fails;

invariant "halted only in halt mode"
  halted -> halt_mode;

invariant "the end record is the last"
  done -> (started = N_OPS + 1 & logged = fails);

invariant "every fail is read, cleared, held or counted exactly once"
  read_out + cleared + count + counted = logged;

liveness "every command ends"
  done;

liveness "the log can always be read empty"
  count = 0;
