-- =============================================================================
-- preempt.m: functional read preemption on one macro
-- =============================================================================
--
-- One rule is one clock cycle. The inputs of the cycle (an AHB address phase,
-- an abort, a top or link reset, a queue entry and the kind of the next op)
-- are chosen freely. The macro pins of the cycle follow from the flops, and
-- every flop takes its next value at the edge. T_ACC and T_HV are chosen in
-- the start state. Addresses are abstracted to two test addresses, which a
-- new test access always swaps, and the functional port's address. Verify
-- reads pass or fail freely. An erase verifies a sweep of SWEEP_WORDS words,
-- each read issued before the word ahead of it is judged.

const
  N_OPS       : 3;
  PROG_W      : 2;
  ERASE_W     : 3;
  PULSE_MAX   : 2;
  SWEEP_WORDS : 2;
  TARGET      : 4;   -- added read latency target, L_idle + 4
  PORT_ADDR   : 2;

type
  kind_t   : enum { K_READ, K_PROG, K_ERASE, K_END };
  state_t  : enum { S_IDLE, S_WAIT, S_READ, S_CHECK, S_PULSE, S_END, S_ABORT };
  action_t : enum { ACT_READ, ACT_PULSE, ACT_RESUME };
  reset_t  : enum { R_NONE, R_TOP, R_LINK };
  addr_t   : 0..2;
  acc_t    : 0..4;
  timer_t  : 0..ERASE_W;
  time_t   : 0..ERASE_W+1;
  word_t   : 0..SWEEP_WORDS-1;
  wait_t   : 0..7;

var
  -- configuration
  t_acc          : 2..4;
  t_hv           : 2..3;

  -- sequencer flops
  state          : state_t;
  action         : action_t;
  kind           : kind_t;
  access         : acc_t;
  timer          : timer_t;
  pulses         : 0..PULSE_MAX;
  word           : word_t;
  verified       : boolean;
  check_r        : boolean;
  held_check_r   : boolean;
  discard_r      : boolean;
  check_word     : word_t;
  element        : boolean;
  abort_r        : boolean;
  seq_preempt_r  : boolean;
  yield_r        : boolean;
  seq_read       : boolean;
  seq_prog       : boolean;
  seq_erase      : boolean;
  seq_suspend    : boolean;
  seq_addr       : addr_t;
  started        : 0..N_OPS+1;
  completed      : 0..N_OPS;
  finished       : boolean;

  -- functional port flops
  pending        : boolean;
  active         : boolean;
  port_acc       : acc_t;
  port_preempt_r : boolean;
  port_read      : boolean;
  own            : boolean;
  park           : boolean;
  erase_hold     : boolean;
  suspend_hold   : boolean;
  data_wait      : boolean;
  waited         : wait_t;

  -- macro state
  prev_read      : boolean;
  prev_addr      : addr_t;
  prev_erase     : boolean;
  prev_prog      : boolean;
  prev_suspend   : boolean;
  prev_busy      : boolean;
  recover        : 0..3;
  macro_acc      : acc_t;
  erase_addr     : addr_t;
  pulse_time     : time_t;

  -- environment
  reset_kind     : reset_t;
  reset_cycles   : 0..2;
  reset_used     : boolean;
  abort_used     : boolean;

-- -----------------------------------------------------------------------------
-- Start state, one per T_ACC and T_HV
-- -----------------------------------------------------------------------------
ruleset access_time : 2..4; recovery_time : 2..3 do
startstate "command started"
begin
  t_acc := access_time;
  t_hv := recovery_time;

  state := S_IDLE;
  undefine action;
  undefine kind;
  undefine access;
  undefine timer;
  undefine pulses;
  undefine word;
  undefine verified;
  check_r := false;
  held_check_r := false;
  discard_r := false;
  undefine check_word;
  element := true;
  abort_r := false;
  seq_preempt_r := false;
  yield_r := true;
  seq_read := false;
  seq_prog := false;
  seq_erase := false;
  seq_suspend := false;
  seq_addr := 0;
  started := 0;
  completed := 0;
  finished := false;

  pending := false;
  active := false;
  undefine port_acc;
  port_preempt_r := false;
  port_read := false;
  own := false;
  park := false;
  erase_hold := false;
  suspend_hold := false;
  data_wait := false;
  undefine waited;

  prev_read := false;
  prev_addr := 0;
  prev_erase := false;
  prev_prog := false;
  prev_suspend := false;
  prev_busy := false;
  recover := 0;
  macro_acc := 0;
  undefine erase_addr;
  pulse_time := 0;

  reset_kind := R_NONE;
  reset_cycles := 0;
  reset_used := false;
  abort_used := false;
endstartstate;
endruleset;

-- -----------------------------------------------------------------------------
-- One clock cycle
-- -----------------------------------------------------------------------------
ruleset request : boolean; abort_in : boolean; reset_in : reset_t; op_valid : boolean;
        next_kind : kind_t; verify_ok : boolean do
rule "cycle"
  -- no address phase during a wait state or in top reset
  (!request | (!data_wait & reset_in != R_TOP))
  -- a top reset holds for at least two cycles and a link reset for exactly
  -- two, and one reset is taken per run
  & (reset_cycles != 1 | reset_in = reset_kind)
  & (reset_cycles != 2 | reset_kind != R_LINK | reset_in = R_NONE)
  & (reset_kind != R_NONE | reset_in = R_NONE | !reset_used)
  & (reset_kind = R_NONE | reset_in = reset_kind | reset_in = R_NONE)
  -- one abort, while the command runs
  & (!abort_in | (element & !abort_used & reset_in = R_NONE))
  & (next_kind != K_END)
==>
var
  top_reset        : boolean;
  wrapper_reset       : boolean;

  pin_read       : boolean;
  pin_addr       : addr_t;
  pin_prog       : boolean;
  pin_erase      : boolean;
  pin_suspend    : boolean;
  applied        : boolean;
  dropped        : boolean;
  busy           : boolean;
  read_start     : boolean;
  in_access      : boolean;
  acc_now        : acc_t;

  read_hit       : boolean;
  macro_free     : boolean;
  start_hit      : boolean;
  start_pending  : boolean;
  start          : boolean;
  capture        : boolean;
  preempt        : boolean;
  read_next      : boolean;
  lowering       : boolean;

  aborting       : boolean;
  pulse_on       : boolean;
  access_last    : boolean;
  op_ready       : boolean;
  take_op        : boolean;
  load_op        : boolean;
  next_read      : boolean;
  enter_wait     : boolean;
  yield_live     : boolean;
  read_held      : boolean;
  width          : timer_t;
  load_kind      : kind_t;
  fresh_addr     : addr_t;
  op_done        : boolean;
  discard        : boolean;
  n_check        : boolean;
  n_discard      : boolean;
  n_pulses       : 0..PULSE_MAX;
  n_word         : word_t;
  n_verified     : boolean;
  n_check_word   : word_t;

  n_state        : state_t;
  n_action       : action_t;
  n_kind         : kind_t;
  n_access       : acc_t;
  n_timer        : timer_t;
  n_element      : boolean;
  n_abort_r      : boolean;
  n_yield        : boolean;
  n_read         : boolean;
  n_prog         : boolean;
  n_erase        : boolean;
  n_suspend      : boolean;
  n_addr         : addr_t;
  n_started      : 0..N_OPS+1;
  n_completed    : 0..N_OPS;
  n_finished     : boolean;

  n_own          : boolean;
  n_park         : boolean;
  n_erase_hold   : boolean;
  n_suspend_hold : boolean;
begin
  top_reset  := reset_in = R_TOP;
  wrapper_reset := reset_in != R_NONE;

  -- ===========================================================================
  -- Macro pins of this cycle
  -- ===========================================================================
  pin_read    := own ? port_read : seq_read;
  pin_addr    := own ? PORT_ADDR : seq_addr;
  pin_prog    := seq_prog;
  pin_erase   := park ? erase_hold : seq_erase;
  pin_suspend := park ? suspend_hold : seq_suspend;

  -- busy: pulse, T_HV cycles after it, T_HV cycles after a suspended erase drops
  applied := pin_prog | (pin_erase & !pin_suspend);
  dropped := prev_erase & prev_suspend & !pin_erase;
  busy    := applied | dropped | recover > 0;

  read_start := pin_read & (!prev_read | macro_acc = t_acc);
  in_access  := prev_read & macro_acc >= 1 & macro_acc < t_acc;
  if read_start then acc_now := 1;
  elsif pin_read & macro_acc < t_acc then acc_now := macro_acc + 1;
  else acc_now := 0;
  endif;

  -- ===========================================================================
  -- Macro protocol
  -- ===========================================================================
  assert !(read_start & prev_busy) "read started while busy";
  assert !(pin_read & applied) "read during a pulse";
  assert !(pin_prog & pin_erase) "program during an erase";
  assert !(pin_prog & !prev_prog & prev_busy) "program raised while busy";
  assert !(pin_erase & !prev_erase & prev_busy) "erase raised while busy";
  assert !(prev_suspend & !pin_suspend & prev_busy) "suspend lowered while busy";
  assert !(pin_addr != prev_addr & (prev_busy | (in_access & pin_read)))
    "address changed while busy or in an access";
  -- only a reset lowers read inside an access
  assert !(in_access & !pin_read & reset_kind = R_NONE) "access cut short";
  if pin_erase & prev_erase & prev_suspend & !pin_suspend then
    assert pin_addr = erase_addr "erase resumed on another address";
  endif;

  -- ===========================================================================
  -- Functional port, combinational
  -- ===========================================================================
  read_hit      := request & !top_reset;
  macro_free    := yield_r & !busy;
  start_hit     := read_hit & macro_free;
  start_pending := !top_reset & pending & macro_free;
  start         := start_hit | start_pending;
  capture       := active ? port_acc = t_acc - 1 : false;
  preempt       := (!top_reset & port_preempt_r) | read_hit;
  read_next     := start | (port_read & !capture);
  lowering      := park & !erase_hold;

  assert !(own & !yield_r & !lowering) "functional port owns a macro the test has not yielded";
  assert !(port_read & prev_erase & !pin_erase & !top_reset) "erase fell under a functional read";

  -- a functional read returns the data of one whole access on its own address
  if capture & !top_reset then
    assert pin_read & pin_addr = PORT_ADDR & acc_now = t_acc "functional read data not from a whole access";
  endif;

  -- added latency of a functional read
  if start_pending then
    assert waited <= TARGET "functional read latency above L_idle + 4";
    assert waited <= t_acc | waited <= t_hv + 1 "functional read latency above max(T_ACC, T_HV + 1)";
  endif;

  -- ===========================================================================
  -- Sequencer
  -- ===========================================================================
  aborting    := abort_r | (abort_in & element);
  pulse_on    := seq_prog | (seq_erase & !seq_suspend);
  access_last := (state = S_READ) ? access = t_acc - 1 : false;
  discard     := discard_r | (check_r ? !verified : false);

  -- op ends with the checked word
  op_done := false;
  if state = S_CHECK then
    if kind = K_PROG then
      op_done := verified | pulses >= PULSE_MAX;
    elsif kind = K_ERASE then
      op_done := verified ? word = SWEEP_WORDS - 1 : pulses >= PULSE_MAX;
    endif;
  endif;

  switch state
  case S_IDLE:  op_ready := element -> !aborting;
  case S_READ:  op_ready := access_last & kind = K_READ & !aborting & element;
  case S_CHECK: op_ready := op_done & !aborting & element;
  else          op_ready := false;
  endswitch;
  take_op := op_ready & op_valid;
  fresh_addr := 1 - seq_addr;

  -- idle fields read as zero
  n_action := isundefined(action) ? ACT_READ : action;
  n_kind   := isundefined(kind) ? K_READ : kind;
  n_access := isundefined(access) ? 0 : access;
  n_timer  := isundefined(timer) ? 0 : timer;
  n_pulses := isundefined(pulses) ? 0 : pulses;
  n_word   := isundefined(word) ? 0 : word;
  n_verified   := isundefined(verified) ? false : verified;
  n_check_word := isundefined(check_word) ? 0 : check_word;
  n_check := false; n_discard := false;
  n_state := state; n_element := element; n_abort_r := aborting; n_yield := yield_r;
  n_read := seq_read; n_prog := seq_prog; n_erase := seq_erase; n_suspend := seq_suspend;
  n_addr := seq_addr; n_started := started; n_completed := completed; n_finished := finished;
  load_op := false; next_read := false; enter_wait := false; yield_live := false;

  -- suspend left from an ended erase
  if seq_suspend & !seq_erase & !busy then
    n_suspend := false;
  endif;

  switch state
  case S_IDLE:
    n_yield := true;
    if aborting then
      n_state := S_ABORT;
    elsif take_op & element then
      load_op := true;
    endif;

  case S_WAIT:
    if aborting then
      if seq_erase then
        -- lowered only without a preempt, so a read never meets its recovery
        yield_live := true;
        n_erase := preempt;
      else
        n_state := S_ABORT;
      endif;
    elsif yield_r then
      yield_live := true;
    elsif seq_preempt_r then
      n_yield := true;
    elsif !busy then
      switch action
      case ACT_READ:
        n_read := true; n_addr := fresh_addr; n_access := 0; n_state := S_READ;
      case ACT_PULSE:
        n_state := S_PULSE; n_addr := fresh_addr; n_pulses := n_pulses + 1;
        if kind = K_ERASE then n_erase := true; else n_prog := true; endif;
      case ACT_RESUME:
        -- also starts an erase whose first cycle was held off
        n_state := S_PULSE;
        if kind = K_ERASE then n_erase := true; n_suspend := false; else n_prog := true; endif;
      endswitch;
    endif;

  case S_READ:
    n_discard := discard;
    if !seq_read then
      -- access held off by the preempt, a failing sweep word goes back to its check
      if aborting then
        n_state := S_ABORT;
      elsif held_check_r & !verified then
        n_word := check_word; n_yield := seq_preempt_r; n_state := S_CHECK;
      else
        n_action := ACT_READ; enter_wait := true;
      endif;
    elsif !access_last then
      n_access := access + 1;
    else
      n_read := false; n_discard := false;
      if aborting then
        n_state := S_ABORT;
      elsif discard then
        -- a read issued behind a failing word ends unused
        n_word := check_word; n_yield := seq_preempt_r; n_state := S_CHECK;
      else
        if !wrapper_reset then
          assert !own & pin_read & pin_addr = seq_addr & acc_now = t_acc "test read data not from a whole access";
        endif;
        n_verified := verify_ok; n_check_word := n_word;
        if kind = K_READ then
          n_completed := completed + 1;
          if take_op then
            load_op := true;
          else
            n_yield := true; n_state := S_IDLE;
          endif;
        elsif kind = K_ERASE & n_word < SWEEP_WORDS - 1 & !busy & !seq_preempt_r then
          -- the next sweep read goes out before this word is judged
          n_check := true; n_word := n_word + 1;
          n_read := true; n_addr := fresh_addr; n_access := 0;
        else
          n_yield := seq_preempt_r; n_state := S_CHECK;
        endif;
      endif;
    endif;

  case S_CHECK:
    if aborting then
      n_state := S_ABORT;
    elsif op_done then
      n_completed := completed + 1;
      if take_op then
        load_op := true;
      else
        n_yield := true; n_state := S_IDLE;
      endif;
    elsif verified then
      n_word := n_word + 1; next_read := true;
    else
      n_action := ACT_PULSE; enter_wait := true;
    endif;

  case S_PULSE:
    -- an erase suspended for the port is parked ahead of an abort
    if aborting & !(seq_preempt_r & seq_erase) then
      n_prog := false; n_erase := false; n_state := S_ABORT;
    elsif timer = 0 & pulse_on then
      -- a preempt in the last cycle lets the pulse end normally
      width := (kind = K_ERASE) ? ERASE_W : PROG_W;
      assert applied & pulse_time = width - 1 "time under pulse differs from the width";
      n_prog := false; n_erase := false;
      n_action := ACT_READ; enter_wait := true;
    elsif seq_preempt_r then
      n_prog := false;
      if seq_erase then n_suspend := true; endif;
      n_action := ACT_RESUME; n_yield := true; n_state := S_WAIT;
    endif;
    if pulse_on & timer > 0 then
      n_timer := timer - 1;
    endif;

  case S_END:
    n_yield := true;
    if aborting then
      n_state := S_ABORT;
    else
      assert completed = N_OPS & started = N_OPS + 1 "command ended with an op lost";
      n_element := false; n_abort_r := false; n_finished := true; n_state := S_IDLE;
    endif;

  case S_ABORT:
    if seq_preempt_r & !seq_erase then
      n_yield := true;
    endif;
    if !busy & !seq_suspend then
      n_element := false; n_abort_r := false; n_finished := true;
      n_yield := true; n_state := S_IDLE;
    endif;
  endswitch;

  -- an abort that leaves the pins idle yields to a registered preempt at once
  if n_state = S_ABORT & state != S_ABORT & !n_erase then
    n_yield := yield_r | seq_preempt_r;
  endif;

  -- next op from the queue, the end entry after the last op
  if load_op then
    load_kind := (started = N_OPS) ? K_END : next_kind;
    n_kind := load_kind;
    n_started := started + 1;
    n_pulses := 0; n_word := 0;
    switch load_kind
    case K_READ:
      if state = S_IDLE then
        n_action := ACT_READ; enter_wait := true;
      else
        next_read := true;
      endif;
    case K_PROG, K_ERASE:
      n_action := ACT_PULSE; enter_wait := true;
    case K_END:
      n_yield := true; n_state := S_END;
    endswitch;
  endif;

  -- next read, back to back when possible
  if next_read then
    n_action := ACT_READ;
    if !busy & !seq_preempt_r & !yield_r then
      n_read := true; n_addr := fresh_addr; n_access := 0; n_state := S_READ;
    else
      enter_wait := true;
    endif;
  endif;

  if enter_wait then
    yield_live := yield_r;
    n_yield := seq_preempt_r;
    n_state := S_WAIT;
  endif;

  -- pulse timer, reloaded while waiting for a new pulse
  if n_state = S_WAIT & n_action = ACT_PULSE then
    n_timer := ((n_kind = K_ERASE) ? ERASE_W : PROG_W) - 1;
  endif;

  -- live preempt: program drops, a running erase is suspended, a new one waits
  if preempt & (state = S_WAIT | state = S_PULSE) then
    n_prog := false;
    if !seq_erase then
      n_erase := false;
    elsif n_erase then
      n_suspend := true;
    endif;
  endif;

  -- an abort takes a suspended erase only once the port has let go
  assert !(seq_erase & seq_suspend & preempt & !n_erase & !wrapper_reset)
    "suspended erase lowered under a live preempt";

  -- live preempt: a new access is held off in the last gate of read
  read_held := preempt & n_read & (state != S_READ | access_last);

  -- ===========================================================================
  -- Functional port pin ownership
  -- ===========================================================================
  n_own := own; n_park := park; n_erase_hold := erase_hold; n_suspend_hold := suspend_hold;
  if top_reset then
    n_erase_hold := false;
    if !busy & !(park & erase_hold) then
      n_own := false; n_park := false; n_suspend_hold := false;
    endif;
  elsif start & !own then
    n_own := true;
    if !(park & erase_hold) then
      n_park := seq_erase; n_erase_hold := seq_erase; n_suspend_hold := seq_suspend;
    endif;
  elsif park & !erase_hold then
    if !busy then
      n_own := start; n_park := false;
    endif;
  elsif !own & !park & preempt & seq_erase & seq_suspend then
    n_park := true; n_erase_hold := true; n_suspend_hold := true;
  elsif park & !seq_erase & !read_next & (own | !preempt) then
    n_erase_hold := false;
  elsif (own | park) & !preempt then
    n_own := false; n_park := false;
  endif;

  -- ===========================================================================
  -- Macro state at the edge
  -- ===========================================================================
  if pin_erase & !prev_erase then
    erase_addr := pin_addr;
  endif;
  if applied then
    recover := t_hv;
    if pulse_time <= ERASE_W then pulse_time := pulse_time + 1; endif;
  else
    if recover > 0 then recover := recover - 1; endif;
    if dropped & recover < t_hv - 1 then recover := t_hv - 1; endif;
  endif;
  macro_acc := acc_now;
  prev_read := pin_read; prev_addr := pin_addr; prev_erase := pin_erase;
  prev_prog := pin_prog; prev_suspend := pin_suspend; prev_busy := busy;
  -- the time of a pulse restarts after its normal end, an abort or a reset
  if (state = S_PULSE & n_state = S_WAIT & n_action = ACT_READ)
     | (state != S_ABORT & n_state = S_ABORT) | wrapper_reset then
    pulse_time := 0;
  endif;

  -- ===========================================================================
  -- Edge
  -- ===========================================================================
  if wrapper_reset then
    state := S_IDLE; element := false; abort_r := false; seq_preempt_r := false;
    check_r := false; held_check_r := false; discard_r := false;
    seq_read := false; seq_prog := false; seq_erase := false; yield_r := true;
    if !busy then
      seq_suspend := false; seq_addr := 0;
    endif;
    finished := true;
  else
    state := n_state; action := n_action; kind := n_kind; access := n_access;
    timer := n_timer; element := n_element; abort_r := n_abort_r;
    pulses := n_pulses; word := n_word; verified := n_verified; check_word := n_check_word;
    check_r := n_check & !read_held; held_check_r := n_check & read_held;
    discard_r := n_discard;
    seq_preempt_r := preempt;
    seq_read := n_read & !read_held; seq_prog := n_prog; seq_erase := n_erase;
    seq_suspend := n_suspend; seq_addr := n_addr;
    yield_r := yield_live ? preempt : n_yield;
    started := n_started; completed := n_completed; finished := n_finished;
  endif;

  if top_reset then
    pending := false; active := false; port_preempt_r := false; port_read := false;
    data_wait := false;
  else
    if read_hit then
      waited := 1;
    elsif pending & !start_pending then
      if waited < 7 then waited := waited + 1; endif;
    endif;
    pending := (read_hit & !start_hit) | (pending & !start_pending);
    if active then port_acc := port_acc + 1; else port_acc := 0; endif;
    active := start | (active & !capture);
    port_preempt_r := read_hit | (port_preempt_r & !capture);
    port_read := start | (port_read & !capture);
    data_wait := read_hit | (data_wait & !capture);
  endif;
  own := n_own; park := n_park; erase_hold := n_erase_hold; suspend_hold := n_suspend_hold;

  -- environment
  if reset_in != R_NONE then
    reset_kind := reset_in; reset_used := true;
    if reset_cycles < 2 then reset_cycles := reset_cycles + 1; endif;
  else
    reset_kind := R_NONE; reset_cycles := 0;
  endif;
  if abort_in then abort_used := true; endif;

  -- ===========================================================================
  -- Idle fields
  -- ===========================================================================
  if state != S_READ then undefine access; endif;
  if state != S_WAIT & state != S_PULSE then undefine action; endif;
  if state != S_PULSE & !(state = S_WAIT & action != ACT_READ) then undefine timer; endif;
  if state = S_IDLE | state = S_ABORT then undefine kind; endif;
  if state = S_IDLE | state = S_ABORT | state = S_END | kind = K_READ then
    undefine pulses; undefine word;
  endif;
  if state != S_CHECK & !check_r & !held_check_r then undefine verified; endif;
  if !check_r & !held_check_r & !discard_r & state != S_CHECK then undefine check_word; endif;
  if !active then undefine port_acc; endif;
  if !pending then undefine waited; endif;
  if !prev_erase then undefine erase_addr; endif;
endrule;
endruleset;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
invariant "no op completes twice"
  completed <= started;

invariant "a yielded test drives no access and no pulse"
  yield_r -> (!seq_read & !seq_prog & (!seq_erase | seq_suspend));

invariant "the port holds an erase only while it is suspended"
  (park & erase_hold) -> suspend_hold;

liveness "the command can always end"
  finished;

liveness "a waiting functional read can always be served"
  !data_wait;
