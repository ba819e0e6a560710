-- =============================================================================
-- packet_framing.m: packet framing, resets and repair chain hand-over
-- =============================================================================
--
-- One rule is one clock cycle. The register node and the repair chain node
-- stand in a row in that order, each with its own parser, and each registers
-- the bus, so a word reaches the chain node one cycle after the register
-- node. The start state picks BUS_WIDTH 32, 16 or 8 (HW of 1, 2 or 4). The
-- tester sends packets of every type with counts 0 to MAX_COUNT, pauses
-- anywhere, sends failing headers and drives both resets at any cycle, each
-- for two cycles or more. The controller runs the autoload after the block
-- reset, and LOAD on command, for as long as it likes, and takes
-- CHAIN_ACCESS, CHAIN_RELEASE and LOAD through the register node.
--
-- A word holds only what a parser reads of it: type, address and count in
-- the first header word, the check in the last one, the register in the
-- address word and the value in the first bus word of a data word. A failing
-- header stands for a wrong check and a reserved type alike. Each WRITE goes
-- to one register without the increment flag: FRAME_WORDS (1 or 2) by
-- broadcast, ENABLE or the slot word to the chain node, COMMAND to the
-- register node. Left out are READ data, scan lanes, CAPTURE_AT (held at 0),
-- the scan enable window, PROGRAM and READ_FUSE, and every status bit but
-- DROPPED. After a failing header the tester sends words of no meaning until
-- a reset.
--
-- Every word also carries what the tester sent (header or payload, bus word,
-- frame position, last word, sent after a failing header, sent after a
-- CHAIN_ACCESS write with no CHAIN_RELEASE since) and what the node before
-- it saw. The outcome of the last CHAIN_ACCESS is kept as the tester would
-- read it from STATUS.

const
  MAX_HW       : 4;                    -- bus words of a 32-bit word
  MAX_COUNT    : 2;
  MAX_FRAME    : 2;                    -- largest FRAME_WORDS written
  MAX_PAYLOAD  : (MAX_COUNT + 1) * MAX_HW;
  MAX_SENT     : MAX_HW + MAX_PAYLOAD;
  CAPTURE_AT   : 0;

  -- order on the bus
  REG_POS      : 0;
  CHAIN_POS    : 1;
  LAST_POS     : 1;

  REG_ADDR     : 0;
  CHAIN_ADDR   : 1;
  BROADCAST    : 63;

type
  pos_t     : 0..LAST_POS;
  addr_t    : 0..63;
  count_t   : 0..MAX_COUNT;
  sub_t     : 0..MAX_HW-1;
  frame_t   : 0..MAX_FRAME-1;
  words_t   : 1..MAX_FRAME;
  value_t   : 0..MAX_FRAME;
  left_t    : 1..MAX_PAYLOAD;
  length_t  : 0..MAX_PAYLOAD;

  ptype_t   : enum { PKT_WRITE, PKT_READ, PKT_SCAN, PKT_CAPTURE, PKT_UPDATE };
  reg_t     : enum { REG_FRAME_WORDS, REG_ENABLE, REG_SLOT, REG_COMMAND };
  cmd_t     : enum { CMD_LOAD, CMD_CHAIN_ACCESS, CMD_CHAIN_RELEASE };
  kind_t    : enum { K_HEADER, K_PAYLOAD };
  view_t    : enum { V_HEADER, V_PAYLOAD, V_IGNORED };
  parse_t   : enum { P_HEADER, P_PAYLOAD, P_ERROR };
  strobe_t  : enum { S_NONE, S_CAPTURE, S_UPDATE };
  ctrl_t    : enum { C_IDLE, C_AUTOLOAD, C_LOAD };
  grant_t   : enum { G_WAIT, G_GIVEN, G_REFUSED };

  bus_t : record
    valid         : boolean;

    -- contents
    ptype         : ptype_t;
    addr          : addr_t;
    count         : count_t;
    good          : boolean;
    reg           : reg_t;
    value         : value_t;
    command       : cmd_t;

    -- as sent
    kind          : kind_t;
    sub           : sub_t;
    frame         : frame_t;
    last          : boolean;
    after_error   : boolean;
    asked         : boolean;

    -- as seen by the node before
    seen          : view_t;
    seen_sub      : sub_t;
    seen_frame    : frame_t;
    seen_last     : boolean;
    seen_error    : boolean;
  end;

  node_t : record
    -- parser
    state         : parse_t;
    sub           : sub_t;
    first_type    : ptype_t;
    first_addr    : addr_t;
    first_count   : count_t;
    ptype         : ptype_t;
    addressed     : boolean;
    left          : left_t;
    frame         : frame_t;
    first         : boolean;
    data          : boolean;
    reg           : reg_t;
    first_reg     : reg_t;
    first_value   : value_t;
    first_command : cmd_t;

    -- registers and outputs
    frame_words   : words_t;
    enable        : boolean;
    slot          : frame_t;
    error_out     : boolean;
    strobe        : strobe_t;
    strobe_asked  : boolean;
  end;

var
  hw           : 1..MAX_HW;

  node         : array [pos_t] of node_t;
  pipe         : bus_t;                 -- output register of position 0

  -- repair controller
  ctrl         : ctrl_t;
  access       : boolean;
  dropped      : boolean;
  pending      : cmd_t;

  -- tester
  t_busy       : boolean;
  t_type       : ptype_t;
  t_addr       : addr_t;
  t_good       : boolean;
  t_length     : length_t;
  t_sent       : 0..MAX_SENT;
  t_reg        : reg_t;
  t_value      : value_t;
  t_command    : cmd_t;
  t_error      : boolean;
  t_words      : words_t;               -- FRAME_WORDS as the tester wrote it
  t_asked      : boolean;               -- CHAIN_ACCESS written, no release since
  t_grant      : grant_t;               -- outcome of that CHAIN_ACCESS
  t_flight     : 0..3;                  -- CHAIN_ACCESS writes not yet taken

  -- environment
  net_cycles   : 0..2;
  block_cycles : 0..2;
  decoded      : boolean;               -- the last node decoded a header
  bus_in       : bus_t;                 -- tester word of the cycle
  asking       : boolean;               -- that word ends a CHAIN_ACCESS write

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------
function node_addr(p : pos_t) : addr_t;
begin
  if p = REG_POS then return REG_ADDR; else return CHAIN_ADDR; endif;
end;

function select_addr(select : 0..2) : addr_t;
begin
  switch select
  case 0: return REG_ADDR;
  case 1: return CHAIN_ADDR;
  else    return BROADCAST;
  endswitch;
end;

function payload_length(ptype : ptype_t; count : count_t; words : words_t) : length_t;
begin
  switch ptype
  case PKT_WRITE, PKT_READ: return (count + 1) * hw;
  case PKT_SCAN:            return count * words;
  else                      return count;
  endswitch;
end;

function resets_allowed(net_in : boolean; block_in : boolean) : boolean;
begin
  return (net_cycles != 1 | net_in) & (block_cycles != 1 | block_in);
end;

procedure clear_word(var w : bus_t);
begin
  undefine w;
  w.valid := false;
end;

procedure reset_node(p : pos_t);
begin
  undefine node[p];
  node[p].state := P_HEADER;
  node[p].sub := 0;
  node[p].frame_words := 1;
  node[p].enable := false;
  node[p].slot := 0;
  node[p].error_out := false;
  node[p].strobe := S_NONE;
end;

-- idle fields
procedure tidy_node(p : pos_t);
begin
  alias n : node[p] do
    if n.state = P_ERROR then
      undefine n.sub; undefine n.frame_words; undefine n.enable; undefine n.slot;
      undefine n.strobe_asked;
    endif;
    if n.state != P_HEADER | n.sub = 0 then
      undefine n.first_type; undefine n.first_addr; undefine n.first_count;
    endif;
    if n.state != P_PAYLOAD then
      undefine n.ptype; undefine n.addressed; undefine n.left; undefine n.frame;
      undefine n.first; undefine n.data; undefine n.reg;
      undefine n.first_reg; undefine n.first_value; undefine n.first_command;
    else
      if n.ptype != PKT_SCAN then undefine n.frame; endif;
      if n.ptype != PKT_CAPTURE & n.ptype != PKT_UPDATE then undefine n.first; endif;
      if n.ptype != PKT_WRITE & n.ptype != PKT_READ then undefine n.sub; undefine n.data; endif;
      if n.ptype != PKT_WRITE | !n.addressed then
        undefine n.reg; undefine n.first_reg; undefine n.first_value; undefine n.first_command;
      else
        if !n.data then undefine n.reg; endif;
        if n.sub = 0 | n.data then undefine n.first_reg; endif;
        if n.sub = 0 | !n.data then undefine n.first_value; undefine n.first_command; endif;
      endif;
    endif;
    if n.state != P_ERROR & n.strobe = S_NONE then undefine n.strobe_asked; endif;
  endalias;
end;

-- -----------------------------------------------------------------------------
-- One node, one cycle
-- -----------------------------------------------------------------------------
-- On entry w is the word at the node input, on return the word registered
-- for its output.
procedure node_cycle(p : pos_t; var w : bus_t; upstream_error : boolean; rst : boolean;
                     var shift : boolean; var command_write : boolean; var command : cmd_t);
var
  seen         : view_t;
  error_set    : boolean;
  was_error    : boolean;
  failing_last : boolean;
  length       : length_t;
  next_strobe  : strobe_t;
  error_next   : boolean;
begin
  shift := false;
  command_write := false;
  error_set := false;
  next_strobe := S_NONE;

  -- reset: registers cleared, words dropped, chain controls low
  if rst then
    reset_node(p);
    clear_word(w);
    return;
  endif;

  alias n : node[p] do
  was_error := n.state = P_ERROR;
  failing_last := w.valid & !w.after_error & w.kind = K_HEADER & w.sub = hw - 1 & !w.good;

  if w.valid then
    switch n.state
    case P_ERROR:   seen := V_IGNORED;
    case P_HEADER:  seen := V_HEADER;
    case P_PAYLOAD: seen := V_PAYLOAD;
    endswitch;

    -- against the tester
    if w.after_error then
      assert n.state = P_ERROR "a node interprets a word after the failing header";
    else
      assert n.state != P_ERROR "a node is in its error state before the failing header";
      if w.kind = K_HEADER then
        assert n.state = P_HEADER "a header word is taken as payload";
        assert n.sub = w.sub "header words out of step";
      else
        assert n.state = P_PAYLOAD "a payload word is taken as a header";
        assert (n.left = 1) = w.last "the packet ends at another word";
        if n.ptype = PKT_SCAN then
          assert n.frame = w.frame "frame position differs from the tester";
        endif;
        if n.ptype = PKT_WRITE | n.ptype = PKT_READ then
          assert n.sub = w.sub "bus word of a payload word differs from the tester";
        endif;
      endif;
    endif;

    -- against the node before, which saw this word one cycle earlier
    if p > 0 then
      assert seen = w.seen "the nodes disagree on header and payload";
      if seen = V_HEADER then
        assert n.sub = w.seen_sub "the nodes disagree on the header word";
      elsif seen = V_PAYLOAD then
        assert (n.left = 1) = w.seen_last "the nodes disagree on the packet end";
        assert isundefined(w.seen_frame) = (n.ptype != PKT_SCAN) "the nodes disagree on the type";
        if n.ptype = PKT_SCAN then
          assert n.frame = w.seen_frame "the nodes disagree on the frame position";
        endif;
        if n.ptype = PKT_WRITE | n.ptype = PKT_READ then
          assert n.sub = w.seen_sub "the nodes disagree on the payload word";
        endif;
      endif;
    endif;

    -- view for the next node
    w.seen := seen;
    undefine w.seen_sub; undefine w.seen_frame; undefine w.seen_last;
    if seen = V_HEADER then
      w.seen_sub := n.sub;
    elsif seen = V_PAYLOAD then
      w.seen_last := n.left = 1;
      if n.ptype = PKT_SCAN then w.seen_frame := n.frame; endif;
      if n.ptype = PKT_WRITE | n.ptype = PKT_READ then w.seen_sub := n.sub; endif;
    endif;

    -- =========================================================================
    -- Parser
    -- =========================================================================
    switch n.state
    case P_ERROR:

    case P_HEADER:
      if n.sub = 0 then
        n.first_type := w.ptype; n.first_addr := w.addr; n.first_count := w.count;
      endif;
      if n.sub < hw - 1 then
        n.sub := n.sub + 1;
      elsif !w.good then
        error_set := true;
        n.state := P_ERROR;
      else
        if p = LAST_POS then decoded := true; endif;
        n.sub := 0;
        length := payload_length(n.first_type, n.first_count, n.frame_words);
        if length > 0 then
          n.state := P_PAYLOAD;
          n.ptype := n.first_type;
          n.addressed := n.first_addr = node_addr(p) | n.first_addr = BROADCAST;
          n.left := length;
          n.frame := 0;
          n.first := true;
          n.data := false;
        endif;
      endif;

    case P_PAYLOAD:
      switch n.ptype
      case PKT_WRITE:
        if n.addressed then
          if n.sub = 0 then
            if !n.data then
              n.first_reg := w.reg;
            elsif n.reg = REG_COMMAND then
              n.first_command := w.command;
            else
              n.first_value := w.value;
            endif;
          endif;
          if n.sub = hw - 1 & !n.data then
            n.reg := n.first_reg;
          elsif n.sub = hw - 1 then
            -- data word written at the edge of its last bus word
            if p = REG_POS then
              switch n.reg
              case REG_FRAME_WORDS:
                if n.first_value > 0 then n.frame_words := n.first_value; endif;
              case REG_COMMAND:
                command_write := true;
                command := n.first_command;
              else
                -- unmapped in a register node, refused
              endswitch;
            else
              switch n.reg
              case REG_FRAME_WORDS:
                if n.first_value > 0 then n.frame_words := n.first_value; endif;
              case REG_ENABLE:
                n.enable := n.first_value = 1;
              case REG_SLOT:
                n.slot := n.first_value;
              else
                -- instrument space is unmapped in a scan node
              endswitch;
            endif;
          endif;
        endif;
        if n.sub = hw - 1 then n.data := true; endif;
        n.sub := (n.sub = hw - 1) ? 0 : n.sub + 1;

      case PKT_READ:
        n.sub := (n.sub = hw - 1) ? 0 : n.sub + 1;

      case PKT_SCAN:
        if p = CHAIN_POS & n.enable & n.frame = n.slot & n.slot < n.frame_words then
          shift := true;
        endif;
        n.frame := (n.frame + 1 = n.frame_words) ? 0 : n.frame + 1;

      case PKT_CAPTURE:
        if p = CHAIN_POS & n.addressed & n.enable & n.first & n.left >= CAPTURE_AT + 2 then
          next_strobe := S_CAPTURE;
        endif;
        n.first := false;

      case PKT_UPDATE:
        if p = CHAIN_POS & n.addressed & n.enable & n.first then
          next_strobe := S_UPDATE;
        endif;
        n.first := false;
      endswitch;

      if n.left = 1 then
        n.state := P_HEADER;
        n.sub := 0;
      else
        n.left := n.left - 1;
      endif;
    endswitch;

    if p > 0 then
      assert error_set = w.seen_error "the nodes enter the error state at different words";
    endif;
    w.seen_error := error_set;
  else
    clear_word(w);
  endif;

  -- error line: registered OR of the line before and the error state
  error_next := upstream_error | error_set | was_error;
  if error_next & !n.error_out then
    assert failing_last "the error line rises away from the failing header";
  endif;
  if failing_last then
    assert error_next & !n.error_out "the error line does not rise with the failing header";
  endif;
  n.error_out := error_next;

  -- capture and update leave with the payload word at the output
  n.strobe := next_strobe;
  if next_strobe != S_NONE then n.strobe_asked := w.asked; endif;
  endalias;
end;

-- -----------------------------------------------------------------------------
-- One clock cycle of the block
-- -----------------------------------------------------------------------------
procedure clock(net_in : boolean; block_in : boolean; done_in : boolean);
var
  rst            : boolean;
  accept_access  : boolean;
  accept_release : boolean;
  start_load     : boolean;
  strobe_given   : boolean;
  strobe_asked   : boolean;
  shift_asked    : boolean;
  drop           : boolean;
  word           : array [pos_t] of bus_t;
  shift          : array [pos_t] of boolean;
  command_write  : array [pos_t] of boolean;
  command        : array [pos_t] of cmd_t;
begin
  rst := net_in | block_in;
  decoded := false;

  -- the command written in the last cycle takes effect
  accept_access := false;
  accept_release := false;
  start_load := false;
  if !block_in & !isundefined(pending) & ctrl = C_IDLE then
    switch pending
    case CMD_CHAIN_ACCESS:  accept_access := true;
    case CMD_CHAIN_RELEASE: accept_release := true;
    case CMD_LOAD:          start_load := !access;
    endswitch;
  endif;

  -- outcome of the last CHAIN_ACCESS, as the tester would read it
  if block_in then
    t_flight := 0;
  elsif !isundefined(pending) then
    if pending = CMD_CHAIN_ACCESS & t_flight > 0 then
      t_flight := t_flight - 1;
      if t_flight = 0 & t_asked then
        t_grant := accept_access ? G_GIVEN : G_REFUSED;
      endif;
    endif;
  endif;
  if asking then
    assert t_flight < 3 "more CHAIN_ACCESS writes in flight than counted";
    t_flight := t_flight + 1;
    t_grant := G_WAIT;
  endif;
  if bus_in.valid then bus_in.asked := t_asked; endif;

  -- capture or update of the chain node, registered last cycle
  strobe_given := node[CHAIN_POS].strobe != S_NONE & !rst;
  if strobe_given then strobe_asked := node[CHAIN_POS].strobe_asked; endif;

  -- nodes, the one further down first, as it reads the old pipe register
  word[1] := pipe;
  node_cycle(1, word[1], node[0].error_out, rst, shift[1], command_write[1], command[1]);
  word[0] := bus_in;
  node_cycle(0, word[0], false, rst, shift[0], command_write[0], command[0]);
  pipe := word[0];
  if shift[CHAIN_POS] then shift_asked := word[CHAIN_POS].asked; endif;

  -- =========================================================================
  -- Chain ownership
  -- =========================================================================
  drop := false;
  if shift[CHAIN_POS] then
    if shift_asked & t_grant != G_REFUSED then
      assert access "a shift sent after CHAIN_ACCESS is dropped";
    else
      assert !access "a shift sent without access reaches the chain";
    endif;
    if ctrl != C_IDLE then
      assert !access "a shift reaches the chain while the controller owns it";
    endif;
    drop := !access;
  endif;
  if strobe_given then
    if strobe_asked & t_grant != G_REFUSED then
      assert access "a strobe sent after CHAIN_ACCESS is dropped";
    else
      assert !access "a strobe sent without access reaches the chain";
    endif;
    drop := drop | !access;
  endif;

  -- =========================================================================
  -- Controller
  -- =========================================================================
  if block_in then
    ctrl := C_AUTOLOAD;
    access := false;
    dropped := false;
    undefine pending;
    t_asked := false;
  else
    assert !(drop & start_load) "a dropped strobe meets the start of LOAD";
    if ctrl != C_IDLE & done_in then ctrl := C_IDLE; endif;
    if accept_access then access := true; endif;
    if accept_release then access := false; endif;
    if start_load then
      ctrl := C_LOAD;
      dropped := false;
    endif;
    if drop then dropped := true; endif;
    if command_write[REG_POS] then
      pending := command[REG_POS];
    else
      undefine pending;
    endif;
  endif;
  if shift[CHAIN_POS] | strobe_given then
    assert access | dropped "a dropped strobe is not flagged";
  endif;

  -- =========================================================================
  -- Environment
  -- =========================================================================
  if rst then
    t_busy := false;
    t_error := false;
    t_words := 1;
  endif;
  if !t_busy then
    undefine t_type; undefine t_addr; undefine t_good; undefine t_length; undefine t_sent;
    undefine t_reg; undefine t_value; undefine t_command;
  endif;
  if t_error then undefine t_words; endif;
  if !t_asked then undefine t_grant; endif;

  if net_in then
    if net_cycles < 2 then net_cycles := net_cycles + 1; endif;
  else
    net_cycles := 0;
  endif;
  if block_in then
    if block_cycles < 2 then block_cycles := block_cycles + 1; endif;
  else
    block_cycles := 0;
  endif;

  for p : pos_t do tidy_node(p); endfor;
  if !pipe.valid then clear_word(pipe); endif;
  clear_word(bus_in);
  asking := false;
end;

-- -----------------------------------------------------------------------------
-- Tester
-- -----------------------------------------------------------------------------
-- Next word of the current packet. The choice picks the register of an
-- address word and the value of a data word.
procedure next_word(choice : 0..2);
var
  index : 0..MAX_PAYLOAD;
  sub   : sub_t;
begin
  clear_word(bus_in);
  bus_in.valid := true;
  bus_in.after_error := false;

  if t_sent < hw then
    bus_in.kind := K_HEADER;
    bus_in.sub := t_sent;
    if t_sent = hw - 1 then
      bus_in.good := t_good;
      if !t_good then
        t_error := true;
        t_busy := false;
      elsif t_length = 0 then
        t_busy := false;
      endif;
    endif;
  else
    index := t_sent - hw;
    bus_in.kind := K_PAYLOAD;
    bus_in.last := t_sent = hw + t_length - 1;
    if t_type = PKT_SCAN then bus_in.frame := index % t_words; endif;
    if t_type = PKT_WRITE | t_type = PKT_READ then
      sub := index % hw;
      bus_in.sub := sub;
    endif;

    if t_type = PKT_WRITE then
      if index < hw then
        if sub = 0 then
          switch t_addr
          case REG_ADDR:   t_reg := REG_COMMAND;
          case CHAIN_ADDR: t_reg := (choice = 0) ? REG_ENABLE : REG_SLOT;
          else             t_reg := REG_FRAME_WORDS;
          endswitch;
          bus_in.reg := t_reg;
        endif;
      else
        if sub = 0 then
          switch t_reg
          case REG_FRAME_WORDS: t_value := choice + 1;
          case REG_ENABLE:      t_value := 1;
          case REG_SLOT:        t_value := choice;
          case REG_COMMAND:
            switch choice
            case 0:  t_command := CMD_CHAIN_ACCESS;
            case 1:  t_command := CMD_CHAIN_RELEASE;
            else     t_command := CMD_LOAD;
            endswitch;
          endswitch;
          if t_reg = REG_COMMAND then bus_in.command := t_command; else bus_in.value := t_value; endif;
        endif;
        -- the tester's view once the data word is complete
        if sub = hw - 1 then
          if t_reg = REG_FRAME_WORDS then t_words := t_value; endif;
          if t_reg = REG_COMMAND & t_command = CMD_CHAIN_ACCESS then
            t_asked := true;
            asking := true;
          endif;
          if t_reg = REG_COMMAND & t_command = CMD_CHAIN_RELEASE then t_asked := false; endif;
          undefine t_value; undefine t_command;
        endif;
      endif;
    endif;
    if bus_in.last then t_busy := false; endif;
  endif;
  if t_busy then t_sent := t_sent + 1; endif;
end;

-- number of choices for the next word
function choices() : 0..3;
var
  index : 0..MAX_PAYLOAD;
begin
  if t_sent < hw | t_type != PKT_WRITE then return 1; endif;
  index := t_sent - hw;
  if index % hw != 0 then return 1; endif;
  if index < hw then
    return (t_addr = CHAIN_ADDR) ? 2 : 1;
  endif;
  switch t_reg
  case REG_FRAME_WORDS: return MAX_FRAME;
  case REG_ENABLE:      return 1;
  case REG_SLOT:        return MAX_FRAME;
  case REG_COMMAND:     return 3;
  endswitch;
end;

-- -----------------------------------------------------------------------------
-- Start state: the first cycle after the block reset
-- -----------------------------------------------------------------------------
-- BUS_WIDTH 32, 16 and 8
ruleset width : 0..2 do
startstate "block reset ended"
begin
  switch width
  case 0: hw := 1;
  case 1: hw := 2;
  else    hw := MAX_HW;
  endswitch;
  for p : pos_t do reset_node(p); endfor;
  clear_word(pipe);
  clear_word(bus_in);
  ctrl := C_AUTOLOAD;
  access := false;
  dropped := false;
  undefine pending;
  t_busy := false;
  undefine t_type; undefine t_addr; undefine t_good; undefine t_length; undefine t_sent;
  undefine t_reg; undefine t_value; undefine t_command;
  t_error := false;
  t_words := 1;
  t_asked := false;
  undefine t_grant;
  t_flight := 0;
  net_cycles := 0;
  block_cycles := 0;
  decoded := false;
  asking := false;
endstartstate;
endruleset;

-- -----------------------------------------------------------------------------
-- Cycles
-- -----------------------------------------------------------------------------
ruleset net_in : boolean; block_in : boolean; done_in : boolean do
rule "no word, or a reset"
  resets_allowed(net_in, block_in) & (!done_in | (ctrl != C_IDLE & !block_in))
==>
begin
  clock(net_in, block_in, done_in);
endrule;
endruleset;

ruleset ptype : ptype_t; select : 0..2; count : count_t; good : boolean; done_in : boolean do
rule "first header word"
  !t_busy & !t_error & resets_allowed(false, false) & (!done_in | ctrl != C_IDLE)
  & (ptype = PKT_WRITE | select = ((ptype = PKT_READ) ? 1 : 2))
==>
begin
  t_busy := true;
  t_type := ptype;
  t_addr := select_addr(select);
  t_good := good;
  t_length := payload_length(ptype, count, t_words);
  t_sent := 0;
  next_word(0);
  bus_in.ptype := ptype;
  bus_in.addr := t_addr;
  bus_in.count := count;
  clock(false, false, done_in);
endrule;
endruleset;

ruleset choice : 0..2; done_in : boolean do
rule "next word"
  t_busy & t_sent > 0 & resets_allowed(false, false) & (!done_in | ctrl != C_IDLE)
  & choice < choices()
==>
begin
  next_word(choice);
  clock(false, false, done_in);
endrule;
endruleset;

ruleset done_in : boolean do
rule "word after a failing header"
  t_error & resets_allowed(false, false) & (!done_in | ctrl != C_IDLE)
==>
begin
  clear_word(bus_in);
  bus_in.valid := true;
  bus_in.after_error := true;
  clock(false, false, done_in);
endrule;
endruleset;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
invariant "the chain has exactly one owner"
  !(access & ctrl != C_IDLE);

-- the node further down follows one cycle later, with the failing header
invariant "the error state moves with the failing header"
  (node[0].state = P_ERROR) = t_error
  & (node[1].state = P_ERROR) = (t_error & !(pipe.valid & pipe.seen_error));

liveness "a header can always be decoded by every node"
  decoded;

liveness "the tester can always get chain access"
  access;
