-- Tile and controller messages

const
  DEPTH : 3;
  LAST_STEP : 9;
  CMD_SLOTS : 2;
  EVT_SLOTS : 2;

  -- Design switch, true in the design. False lets the scheduler start the
  -- array before its RESTORING has arrived.
  SETTLE_WINDOW : true;

type
  addr_t : 0..DEPTH-1;
  bound_t : 0..DEPTH;
  bit_t : 0..1;
  step_t : 0..LAST_STEP;
  sig_t : 0..(1 << DEPTH) - 1;
  cmd_slot_t : 0..CMD_SLOTS;
  evt_slot_t : 0..EVT_SLOTS;
  cmd_e : enum {C_START, C_ABORT};
  evt_e : enum {E_RESTORING, E_DONE, E_ABORTED, E_PARKED};
  cause_e : enum {CAUSE_NONE, CAUSE_MISSION_WRITE, CAUSE_SOFT, CAUSE_STALLED,
                  CAUSE_MISSION_RESET, CAUSE_BIST_RESET};
  tile_e : enum {T_IDLE, T_BOOT, T_RUN, T_REORG};
  sub_e : enum {OP_READ, OP_XREAD, OP_FETCH, OP_WB};

  cmd_t : record
    kind : cmd_e;
    extended : boolean;
  end;

  evt_t : record
    kind : evt_e;
    cause : cause_e;
    fail : boolean;
  end;

var
  -- wrapper: RAM, map, outstanding fetch, mission reset
  ram : array [addr_t] of bit_t;
  truth : array [addr_t] of bit_t;
  b : bound_t;
  p_low : bit_t;
  p_high : bit_t;
  f_live : boolean;
  f_addr : addr_t;
  f_data : bit_t;
  in_mrst : boolean;

  -- sequencer and signature unit
  tile : tile_e;
  extended : boolean;
  step : step_t;
  pos : addr_t;
  sub : sub_e;
  active : boolean;
  sig : sig_t;
  ref : sig_t;
  fail : boolean;
  cause : cause_e;
  start_wait : boolean;

  -- test network
  cmd_q : array [0..CMD_SLOTS-1] of cmd_t;
  cmd_n : cmd_slot_t;
  evt_q : array [0..EVT_SLOTS-1] of evt_t;
  evt_n : evt_slot_t;

  -- controller view of the array
  ctl_inflight : boolean;
  ctl_due : boolean;
  ctl_enable : boolean;
  ctl_abort_sent : boolean;
  ctl_settling : boolean;

-- Bit and map helpers
function bxor(x : bit_t; y : bit_t) : bit_t;
begin
  if x = y then return 0; else return 1; endif;
end;

function pol(a : addr_t) : bit_t;
begin
  if a < b then return p_low; else return p_high; endif;
end;

function dirty() : boolean;
begin
  return (b > 0 & p_low = 1) | (b < DEPTH & p_high = 1);
end;

function edge_down() : boolean;
begin
  return b > 0 & p_low = 1;
end;

function edge_pos() : bound_t;
begin
  if edge_down() then return b - 1; else return b; endif;
end;

function uniform() : boolean;
begin
  return b = 0 | b = DEPTH;
end;

function legal_step(a : addr_t; down : boolean) : boolean;
begin
  if down then
    return (a + 1 = b & b > 0 & b < DEPTH) | (uniform() & a = DEPTH - 1);
  else
    return (a = b & b > 0 & b < DEPTH) | (uniform() & a = 0);
  endif;
end;

procedure map_step(a : addr_t; down : boolean);
var
  old : bit_t;
begin
  old := pol(a);
  if down then
    if uniform() then p_low := old; endif;
    b := a;
    p_high := 1 - old;
  else
    if uniform() then p_high := old; endif;
    b := a + 1;
    p_low := 1 - old;
  endif;
  if b = DEPTH then p_high := p_low; endif;
  if b = 0 then p_low := p_high; endif;
end;

-- Run shape
function is_scan2(s : step_t) : boolean;
begin
  return s = 1 | s = 3 | s = 6 | s = 8;
end;

function step_down(s : step_t) : boolean;
begin
  return s >= 5;
end;

function inverted(s : step_t) : boolean;
begin
  return s = 2 | s = 3 | s = 7 | s = 8;
end;

function loads_ref(s : step_t) : boolean;
begin
  return s = 0 | s = 2 | s = 4 | s = 5 | s = 7 | s = 9;
end;

function compares(s : step_t) : boolean;
begin
  return s != 0 & s != 5;
end;

function first_sub(s : step_t) : sub_e;
begin
  if !is_scan2(s) then return OP_READ; endif;
  if extended then return OP_XREAD; endif;
  return OP_FETCH;
end;

function run_addr() : addr_t;
begin
  if step_down(step) then return DEPTH - 1 - pos; else return pos; endif;
end;

-- Channel helpers
function queued(kind : evt_e) : boolean;
begin
  for i : 0..EVT_SLOTS-1 do
    if i < evt_n then
      if evt_q[i].kind = kind then return true; endif;
    endif;
  endfor;
  return false;
end;

function terminal_queued() : boolean;
begin
  return queued(E_DONE) | queued(E_ABORTED) | queued(E_PARKED);
end;

function start_queued() : boolean;
begin
  for i : 0..CMD_SLOTS-1 do
    if i < cmd_n then
      if cmd_q[i].kind = C_START then return true; endif;
    endif;
  endfor;
  return false;
end;

procedure send(kind : evt_e; why : cause_e; failed : boolean);
begin
  assert evt_n < EVT_SLOTS "more events than one in-flight period allows";
  evt_q[evt_n].kind := kind;
  evt_q[evt_n].cause := why;
  evt_q[evt_n].fail := failed;
  evt_n := evt_n + 1;
end;

procedure pop_cmd();
begin
  for i : 0..CMD_SLOTS-2 do
    cmd_q[i] := cmd_q[i + 1];
  endfor;
  undefine cmd_q[CMD_SLOTS - 1];
  cmd_n := cmd_n - 1;
end;

procedure pop_evt();
begin
  for i : 0..EVT_SLOTS-2 do
    evt_q[i] := evt_q[i + 1];
  endfor;
  undefine evt_q[EVT_SLOTS - 1];
  evt_n := evt_n - 1;
end;

-- Sequencer state changes
procedure clear_run();
begin
  undefine step;
  undefine pos;
  undefine active;
  undefine sig;
  undefine ref;
end;

procedure go_idle();
begin
  tile := T_IDLE;
  undefine extended;
  undefine sub;
  undefine fail;
  undefine cause;
  undefine start_wait;
  clear_run();
end;

procedure start_run();
begin
  tile := T_RUN;
  step := 0;
  pos := 0;
  sub := OP_READ;
  active := false;
  sig := 0;
  undefine ref;
  fail := false;
  undefine cause;
  undefine start_wait;
end;

procedure start_reorg(why : cause_e; waiting : boolean);
begin
  tile := T_REORG;
  sub := OP_FETCH;
  cause := why;
  start_wait := waiting;
  if !waiting then undefine extended; endif;
  clear_run();
end;

procedure check_clean_and_true();
begin
  assert !dirty() "terminal event with a dirty map";
  for a : addr_t do
    assert ram[a] = truth[a] "terminal event with a complemented word";
  endfor;
end;

procedure abort_run(why : cause_e);
var
  failed : boolean;
begin
  failed := fail;
  start_reorg(why, false);
  fail := failed;
end;

-- Close the signature of a finished element
procedure close_signature();
begin
  if compares(step) then
    if sig != ref then fail := true; endif;
  endif;
  if loads_ref(step) then ref := sig; endif;
  sig := 0;
end;

procedure compress(data : bit_t);
var
  d : bit_t;
begin
  d := data;
  if inverted(step) then d := 1 - d; endif;
  sig := sig + d * (1 << pos);
end;

-- Advance past a finished word, closing scan1 or read-only elements
procedure next_word();
begin
  if pos < DEPTH - 1 then
    pos := pos + 1;
    sub := first_sub(step);
    return;
  endif;
  if step = LAST_STEP then
    assert !fail "fault-free array failed";
    check_clean_and_true();
    send(E_DONE, CAUSE_NONE, fail);
    go_idle();
    return;
  endif;
  step := step + 1;
  pos := 0;
  sub := first_sub(step);
  if is_scan2(step) & !extended then
    sig := 0;
  endif;
end;

-- Initial contents are arbitrary, the map starts clean after a mission reset
ruleset init : 0..(1 << DEPTH) - 1 do
  startstate "reset"
    for a : addr_t do
      ram[a] := (init >> a) & 1;
      truth[a] := ram[a];
    endfor;
    b := 0;
    p_low := 0;
    p_high := 0;
    f_live := false;
    undefine f_addr;
    undefine f_data;
    in_mrst := false;
    go_idle();
    cmd_n := 0;
    undefine cmd_q;
    evt_n := 0;
    undefine evt_q;
    ctl_inflight := false;
    ctl_due := false;
    ctl_enable := false;
    ctl_abort_sent := false;
    ctl_settling := false;
  end;
end;

-- Mission read returns the true word
ruleset a : addr_t do
  rule "mission read"
    !in_mrst
  ==>
  begin
    assert bxor(ram[a], pol(a)) = truth[a] "mission read returned a wrong value";
  end;
end;

-- Mission write, with the edge step during a restore and the abort of a run
ruleset a : addr_t do
ruleset d : bit_t do
  rule "mission write"
    !in_mrst
  ==>
  begin
    if tile = T_REORG & dirty() & a = edge_pos() then
      ram[a] := d;
      map_step(a, edge_down());
      if f_live & f_addr = a then
        sub := OP_FETCH;
      endif;
    else
      ram[a] := bxor(d, pol(a));
    endif;
    truth[a] := d;
    if f_live & f_addr = a then
      f_live := false;
      undefine f_addr;
      undefine f_data;
    endif;
    if tile = T_RUN & active then
      abort_run(CAUSE_MISSION_WRITE);
    endif;
  end;
end;
end;

-- Mission reset clears the map and ends any in-flight period at once
rule "mission reset asserted"
  !in_mrst
==>
begin
  in_mrst := true;
  b := 0;
  p_low := 0;
  p_high := 0;
  f_live := false;
  undefine f_addr;
  undefine f_data;
  for a : addr_t do
    truth[a] := ram[a];
  endfor;
  if tile = T_RUN | tile = T_REORG then
    send(E_ABORTED, CAUSE_MISSION_RESET, fail);
    go_idle();
  endif;
end;

rule "mission reset released"
  in_mrst
==>
begin
  in_mrst := false;
end;

-- Bist reset clears the test side and leaves the wrapper alone
rule "bist reset"
  true
==>
begin
  tile := T_BOOT;
  undefine extended;
  undefine sub;
  undefine fail;
  undefine cause;
  undefine start_wait;
  clear_run();
  cmd_n := 0;
  undefine cmd_q;
  evt_n := 0;
  undefine evt_q;
  ctl_inflight := false;
  ctl_due := false;
  ctl_enable := false;
  ctl_abort_sent := false;
  ctl_settling := true;
end;

rule "tile leaves bist reset"
  tile = T_BOOT
==>
begin
  if dirty() then
    send(E_RESTORING, CAUSE_NONE, false);
    start_reorg(CAUSE_BIST_RESET, false);
    fail := false;
  else
    go_idle();
  endif;
end;

-- Tile takes a command
rule "tile takes a command"
  cmd_n > 0 & tile != T_BOOT
==>
var
  c : cmd_t;
begin
  c := cmd_q[0];
  pop_cmd();
  switch c.kind
    case C_START:
      switch tile
        case T_IDLE:
          if in_mrst then
            send(E_ABORTED, CAUSE_MISSION_RESET, false);
          elsif dirty() then
            start_reorg(CAUSE_NONE, true);
            extended := c.extended;
            fail := false;
          else
            start_run();
            extended := c.extended;
          endif;
        case T_REORG:
          assert cause = CAUSE_BIST_RESET & !start_wait "START to an array in flight";
          start_wait := true;
          extended := c.extended;
        else
          error "START to a running array";
      endswitch;
    case C_ABORT:
      switch tile
        case T_RUN:
          abort_run(CAUSE_SOFT);
        case T_REORG:
          if start_wait then
            cover "ABORT cancels a waiting START" true;
            start_wait := false;
            undefine extended;
            cause := CAUSE_SOFT;
          endif;
        else
      endswitch;
  endswitch;
end;

-- Run operations, one granted test operation each
rule "run operation"
  tile = T_RUN & !in_mrst
==>
var
  a : addr_t;
begin
  a := run_addr();
  active := true;
  switch sub
    case OP_READ:
      compress(ram[a]);
      if pos = DEPTH - 1 then
        close_signature();
      endif;
      next_word();
    case OP_XREAD:
      compress(ram[a]);
      if pos = DEPTH - 1 then
        close_signature();
      endif;
      sub := OP_FETCH;
    case OP_FETCH:
      f_live := true;
      f_addr := a;
      f_data := ram[a];
      sub := OP_WB;
    case OP_WB:
      assert f_live & f_addr = a & legal_step(a, step_down(step)) "write-back refused";
      ram[a] := 1 - f_data;
      map_step(a, step_down(step));
      f_live := false;
      undefine f_addr;
      undefine f_data;
      next_word();
  endswitch;
end;

-- Restore operations at the edge
rule "restore operation"
  tile = T_REORG & !in_mrst & dirty()
==>
var
  a : addr_t;
begin
  switch sub
    case OP_FETCH:
      a := edge_pos();
      f_live := true;
      f_addr := a;
      f_data := ram[a];
      sub := OP_WB;
    case OP_WB:
      if f_live then
        a := f_addr;
        assert legal_step(a, edge_down()) "write-back refused";
        ram[a] := 1 - f_data;
        map_step(a, edge_down());
        f_live := false;
        undefine f_addr;
        undefine f_data;
      endif;
      sub := OP_FETCH;
    else
      error "restore in a run state";
  endswitch;
end;

rule "restore ends"
  tile = T_REORG & !dirty()
==>
begin
  check_clean_and_true();
  if start_wait then
    start_run();
  else
    assert !fail "fault-free array failed before its abort";
    send(E_ABORTED, cause, fail);
    go_idle();
  endif;
end;

-- STALL_LIMIT reached without a grant
rule "stall limit"
  (tile = T_RUN | (tile = T_REORG & dirty())) & !in_mrst
==>
begin
  if tile = T_RUN then
    abort_run(CAUSE_STALLED);
  else
    send(E_PARKED, CAUSE_STALLED, fail);
    go_idle();
  endif;
end;

-- Controller
rule "period expiry or software due"
  !ctl_due
==>
begin
  ctl_due := true;
end;

rule "software toggles the enable"
  true
==>
begin
  ctl_enable := !ctl_enable;
end;

rule "settle window ends"
  ctl_settling & (!SETTLE_WINDOW | (tile != T_BOOT & !queued(E_RESTORING)))
==>
begin
  ctl_settling := false;
end;

ruleset mode : boolean do
  rule "scheduler issues START"
    ctl_due & ctl_enable & !ctl_inflight & !ctl_settling & cmd_n < CMD_SLOTS
  ==>
  begin
    cmd_q[cmd_n].kind := C_START;
    cmd_q[cmd_n].extended := mode;
    cmd_n := cmd_n + 1;
    ctl_inflight := true;
    ctl_due := false;
    ctl_abort_sent := false;
  end;
end;

rule "scheduler sends ABORT"
  ctl_inflight & !ctl_enable & !ctl_abort_sent & cmd_n < CMD_SLOTS
==>
begin
  cmd_q[cmd_n].kind := C_ABORT;
  cmd_q[cmd_n].extended := false;
  cmd_n := cmd_n + 1;
  ctl_abort_sent := true;
end;

rule "controller takes an event"
  evt_n > 0
==>
var
  e : evt_t;
begin
  e := evt_q[0];
  pop_evt();
  if e.kind = E_RESTORING then
    if !ctl_inflight then
      ctl_inflight := true;
      ctl_abort_sent := false;
    endif;
  else
    assert ctl_inflight "terminal event for an array not in flight";
    assert !e.fail "fault-free array reported a fail";
    ctl_inflight := false;
    ctl_abort_sent := false;
    if e.kind = E_PARKED | (e.kind = E_ABORTED
       & (e.cause = CAUSE_MISSION_WRITE | e.cause = CAUSE_STALLED)) then
      ctl_due := true;
    endif;
  endif;
end;

-- Data
invariant "memory true through the map"
  forall a : addr_t do bxor(ram[a], pol(a)) = truth[a] endforall;

invariant "canonical map"
  ((b > 0 & b < DEPTH) -> p_low != p_high) & ((b = 0 | b = DEPTH) -> p_low = p_high);

invariant "live fetch holds the current raw word"
  f_live -> f_data = ram[f_addr];

-- In-flight bookkeeping on both sides
invariant "tile in flight is counted"
  ((tile = T_RUN | tile = T_REORG) & !queued(E_RESTORING)) -> ctl_inflight;

invariant "counted array has its terminal event coming"
  ctl_inflight -> (tile = T_RUN | tile = T_REORG | start_queued() | terminal_queued());

invariant "one terminal event at a time"
  terminal_queued() -> !(tile = T_RUN | tile = T_REORG);

invariant "only a parked array is idle with a dirty map"
  (tile = T_IDLE & dirty()) -> (!ctl_inflight | start_queued() | queued(E_PARKED));

-- Progress
liveness "array leaves flight" !ctl_inflight;
liveness "map clean again" !dirty();

cover "run done" tile = T_RUN & step = LAST_STEP & pos = DEPTH - 1;
cover "extended run in scan2" tile = T_RUN & extended & sub = OP_XREAD;
cover "waiting START" tile = T_REORG & start_wait;
cover "parked" tile = T_IDLE & dirty();
cover "restore after bist reset" tile = T_REORG & cause = CAUSE_BIST_RESET;
