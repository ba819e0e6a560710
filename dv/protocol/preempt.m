-- =============================================================================
-- preempt.m: functional-read preemption protocol, one macro
-- =============================================================================
--
-- One rule is one clock cycle. The inputs of the cycle (an AHB address phase,
-- an abort, a reset and the kind of the next test op) are chosen freely, the
-- macro pins of the cycle follow from the flops, and every flop takes its next
-- value at the edge. Address values are abstracted to "the test's address" and
-- "the functional port's address", which is the worst case for every rule on
-- address changes.

const
  T_ACC     : 2;
  T_HV      : 2;
  PROG_W    : 3;
  ERASE_W   : 3;
  N_OPS     : 3;
  EXTRA_MAX : 3;  -- design bound on the added read latency, in cycles

type
  kind_t  : enum { K_READ, K_PROG, K_ERASE };
  seq_t   : enum { SQ_NEXT, SQ_READ, SQ_PULSE, SQ_RECOVER, SQ_HELD, SQ_ABORT, SQ_END };
  arb_t   : enum { AR_IDLE, AR_WAIT, AR_READ, AR_RESP };
  count_t : 0..7;
  wait_t  : 0..15;

var
  -- sequencer flops
  seq          : seq_t;
  kind         : kind_t;
  remaining    : count_t;
  seq_acc      : count_t;
  seq_read     : boolean;
  seq_prog     : boolean;
  seq_erase    : boolean;
  seq_suspend  : boolean;
  yield        : boolean;
  aborting     : boolean;
  started      : 0..N_OPS;
  completed    : 0..N_OPS;

  -- arbiter flops
  arb          : arb_t;
  arb_read     : boolean;
  own          : boolean;
  arb_acc      : count_t;
  waited       : wait_t;
  served       : boolean;

  -- macro state
  history      : array [1..T_HV] of boolean;
  prev_read    : boolean;
  prev_test_addr : boolean;
  prev_prog    : boolean;
  prev_erase   : boolean;
  prev_suspend : boolean;
  prev_busy    : boolean;
  macro_acc    : count_t;
  pulse_time   : count_t;

  -- environment
  resets       : 0..1;
  aborts       : 0..1;

-- -----------------------------------------------------------------------------
-- Reset state
-- -----------------------------------------------------------------------------
startstate "reset"
begin
  seq := SQ_NEXT;
  kind := K_READ;
  remaining := 0;
  seq_acc := 0;
  seq_read := false;
  seq_prog := false;
  seq_erase := false;
  seq_suspend := false;
  yield := true;
  aborting := false;
  started := 0;
  completed := 0;
  arb := AR_IDLE;
  arb_read := false;
  own := false;
  arb_acc := 0;
  waited := 0;
  served := false;
  for i : 1..T_HV do history[i] := false; endfor;
  prev_read := false;
  prev_test_addr := true;
  prev_prog := false;
  prev_erase := false;
  prev_suspend := false;
  prev_busy := false;
  macro_acc := 0;
  pulse_time := 0;
  resets := 0;
  aborts := 0;
endstartstate;

-- -----------------------------------------------------------------------------
-- One clock cycle
-- -----------------------------------------------------------------------------
ruleset request : boolean; abort_in : boolean; reset_in : boolean; next_kind : kind_t do
rule "cycle"
  (!reset_in | resets = 0) & (!abort_in | (aborts = 0 & seq != SQ_END & resets = 0))
==>
var
  pin_read       : boolean;
  pin_test_addr  : boolean;
  pin_prog       : boolean;
  pin_erase      : boolean;
  pin_suspend    : boolean;
  applied        : boolean;
  busy           : boolean;
  preempt        : boolean;
  read_start     : boolean;
  in_access      : boolean;
  width          : count_t;
  n_seq          : seq_t;
  n_kind         : kind_t;
  n_remaining    : count_t;
  n_seq_acc      : count_t;
  n_seq_read     : boolean;
  n_seq_prog     : boolean;
  n_seq_erase    : boolean;
  n_seq_suspend  : boolean;
  n_yield        : boolean;
  n_aborting     : boolean;
  n_started      : 0..N_OPS;
  n_completed    : 0..N_OPS;
  n_arb          : arb_t;
  n_arb_read     : boolean;
  n_own          : boolean;
  n_arb_acc      : count_t;
  n_waited       : wait_t;
  n_served       : boolean;
  can_start      : boolean;
begin
  -- pins of this cycle
  pin_read      := own ? arb_read : seq_read;
  pin_test_addr := !own;
  pin_prog      := seq_prog;
  pin_erase     := seq_erase;
  pin_suspend   := seq_suspend;
  applied       := pin_prog | (pin_erase & !pin_suspend);
  busy          := applied;
  for i : 1..T_HV do busy := busy | history[i]; endfor;
  preempt       := (request | arb != AR_IDLE) & !reset_in;

  -- macro protocol checks
  read_start := pin_read & (!prev_read | macro_acc = T_ACC);
  in_access  := prev_read & macro_acc >= 1 & macro_acc < T_ACC;
  assert !(read_start & prev_busy) "read started while busy";
  assert !(pin_read & applied) "read during a pulse";
  assert !(pin_prog & !prev_prog & prev_busy) "program raised while busy";
  assert !(pin_erase & !prev_erase & prev_busy) "erase raised while busy";
  assert !(pin_erase & prev_suspend & !pin_suspend & prev_busy) "suspend lowered while busy";
  -- reset may cut a read short: lowering read ends the access without data
  assert !(pin_test_addr != prev_test_addr & (prev_busy | (in_access & pin_read))) "address changed while busy or in an access";
  assert !(in_access & !pin_read & resets = 0) "access cut short";
  assert !(own & !yield) "functional port drives a macro the test has not yielded";

  -- defaults
  n_seq := seq; n_kind := kind; n_remaining := remaining; n_seq_acc := seq_acc;
  n_seq_read := seq_read; n_seq_prog := seq_prog; n_seq_erase := seq_erase;
  n_seq_suspend := seq_suspend; n_yield := yield; n_aborting := aborting | abort_in;
  n_started := started; n_completed := completed;
  n_arb := arb; n_arb_read := arb_read; n_own := own; n_arb_acc := arb_acc;
  n_waited := waited; n_served := served;

  width := (kind = K_PROG) ? PROG_W : ERASE_W;

  -- sequencer
  switch seq
  case SQ_NEXT:
    if n_aborting then
      n_seq := SQ_ABORT;
    elsif started = N_OPS then
      n_seq := SQ_END;
    elsif !preempt & !busy then
      n_kind := next_kind;
      n_started := started + 1;
      n_yield := false;
      if next_kind = K_READ then
        n_seq := SQ_READ; n_seq_read := true; n_seq_acc := 1;
      else
        n_seq := SQ_PULSE;
        n_remaining := (next_kind = K_PROG) ? PROG_W : ERASE_W;
        if next_kind = K_PROG then n_seq_prog := true; else n_seq_erase := true; endif;
      endif;
    endif;

  case SQ_READ:
    if seq_acc = T_ACC then
      n_completed := completed + 1;
      if !preempt & !n_aborting & started < N_OPS & next_kind = K_READ then
        n_kind := K_READ; n_started := started + 1; n_seq_acc := 1;
      else
        n_seq_read := false; n_yield := true;
        n_seq := n_aborting ? SQ_ABORT : SQ_NEXT;
      endif;
    else
      n_seq_acc := seq_acc + 1;
    endif;

  case SQ_PULSE:
    if remaining = 1 then
      -- the last cycle of a pulse always ends it normally
      n_remaining := 0;
      n_seq_prog := false; n_seq_erase := false; n_yield := true;
      n_seq := SQ_RECOVER;
    elsif n_aborting then
      n_remaining := remaining - 1;
      n_seq_prog := false; n_seq_erase := false; n_yield := true;
      n_seq := SQ_ABORT;
    elsif preempt then
      n_remaining := remaining - 1;
      n_yield := true;
      if kind = K_PROG then n_seq_prog := false; else n_seq_suspend := true; endif;
      n_seq := SQ_HELD;
    else
      n_remaining := remaining - 1;
    endif;

  case SQ_RECOVER:
    if !busy then
      n_completed := completed + 1;
      n_seq := n_aborting ? SQ_ABORT : SQ_NEXT;
    endif;

  case SQ_HELD:
    if !preempt & !own then
      if n_aborting then
        n_seq_erase := false;
        n_seq := SQ_ABORT;
      elsif !busy then
        n_yield := false;
        if kind = K_PROG then n_seq_prog := true; else n_seq_suspend := false; endif;
        n_seq := SQ_PULSE;
      endif;
    endif;

  case SQ_ABORT:
    if !busy then
      n_seq_suspend := false;
      n_seq := SQ_END;
    endif;

  case SQ_END:
  endswitch;

  -- arbiter: a read starts only when preempt and yield were high and busy low
  can_start := preempt & yield & !busy;
  switch arb
  case AR_IDLE:
    if request & !reset_in then
      if can_start then
        n_arb := AR_READ; n_arb_read := true; n_own := true; n_arb_acc := 1; n_waited := 1;
      else
        n_arb := AR_WAIT; n_waited := 1;
      endif;
    endif;
  case AR_WAIT:
    if can_start then
      n_arb := AR_READ; n_arb_read := true; n_own := true; n_arb_acc := 1;
    endif;
    if waited < 15 then n_waited := waited + 1; endif;
  case AR_READ:
    if arb_acc = T_ACC then
      n_arb_read := false; n_arb := AR_RESP; n_served := true;
    else
      n_arb_acc := arb_acc + 1;
    endif;
  case AR_RESP:
    -- the data phase ends in this cycle; a new address phase may meet it
    if request then
      if can_start then
        n_arb := AR_READ; n_arb_read := true; n_arb_acc := 1; n_waited := 1;
      else
        n_arb := AR_WAIT; n_waited := 1;
      endif;
    else
      n_arb := AR_IDLE; n_own := false;
    endif;
  endswitch;

  -- added latency of a functional read
  if arb = AR_WAIT & n_arb = AR_READ & resets = 0 then
    assert waited <= EXTRA_MAX "functional read latency above the design bound";
  endif;

  -- time under pulse
  if applied & (seq = SQ_PULSE) then
    pulse_time := pulse_time + 1;
  endif;
  if seq = SQ_PULSE & n_seq = SQ_RECOVER then
    assert pulse_time = width "time under pulse differs from the width";
    pulse_time := 0;
  endif;
  if n_seq = SQ_ABORT then
    pulse_time := 0;
  endif;

  -- reset: strobes low at once, suspend held until busy is low
  if reset_in then
    resets := 1;
    n_seq := SQ_END; n_seq_read := false; n_seq_prog := false; n_seq_erase := false;
    if !busy then n_seq_suspend := false; endif;
    n_yield := true;
    n_arb := AR_IDLE; n_arb_read := false; n_own := false; n_waited := 0;
    pulse_time := 0;
  elsif resets = 1 & seq = SQ_END & !busy then
    n_seq_suspend := false;
  endif;
  if abort_in then aborts := 1; endif;

  -- macro history
  for i := T_HV to 2 by -1 do history[i] := history[i-1]; endfor;
  history[1] := applied;
  if read_start then macro_acc := 1;
  elsif pin_read & macro_acc < T_ACC then macro_acc := macro_acc + 1;
  elsif !pin_read then macro_acc := 0;
  endif;
  prev_read := pin_read; prev_test_addr := pin_test_addr; prev_prog := pin_prog;
  prev_erase := pin_erase; prev_suspend := pin_suspend; prev_busy := busy;

  -- edge
  seq := n_seq; kind := n_kind; remaining := n_remaining; seq_acc := n_seq_acc;
  seq_read := n_seq_read; seq_prog := n_seq_prog; seq_erase := n_seq_erase;
  seq_suspend := n_seq_suspend; yield := n_yield; aborting := n_aborting;
  started := n_started; completed := n_completed;
  arb := n_arb; arb_read := n_arb_read; own := n_own; arb_acc := n_arb_acc;
  waited := n_waited; served := n_served;
endrule;
endruleset;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
invariant "no op completes twice"
  completed <= started;

invariant "every op completes when the command ends normally"
  (seq = SQ_END & resets = 0 & !aborting) -> completed = N_OPS;

invariant "suspend only with erase or while it discharges"
  seq_suspend -> (seq_erase | seq = SQ_ABORT | seq = SQ_END);

liveness "the command can always end"
  seq = SQ_END;

liveness "a waiting functional read can always be served"
  arb = AR_IDLE;
