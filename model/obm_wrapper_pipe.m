-- Wrapper access pipeline, cycle by cycle

const
  DEPTH : 3;
  NUM_STEPS : 10;
  LAST_STEP : 9;
  RESTORE_BOUND : 3 * DEPTH + 1;
  NUM_MISSION_OPS : 3 * DEPTH + 1;

  -- Design switches. Both are true in the design; setting one to false
  -- reproduces the counterexample that led to it.
  EDGE_NEEDS_DIRTY : true;
  FETCH_FOLLOWS_EDGE : true;

type
  addr_t : 0..DEPTH-1;
  bound_t : 0..DEPTH;
  bit_t : 0..1;
  step_t : 0..NUM_STEPS-1;
  count_t : 0..RESTORE_BOUND;
  mission_op_t : 0..NUM_MISSION_OPS-1;
  seq_e : enum {S_IDLE, S_BOOT, S_RUN, S_REORG};
  sub_e : enum {OP_READ, OP_FETCH, OP_GAP, OP_WB};
  cmd_e : enum {CMD_NONE, CMD_START, CMD_START_EXT, CMD_ABORT, CMD_STALL};

var
  -- RAM and the value the mission last wrote
  ram : array [addr_t] of bit_t;
  truth : array [addr_t] of bit_t;

  -- polarity map
  b : bound_t;
  p_low : bit_t;
  p_high : bit_t;

  -- RAM output and mission read return
  ram_q : bit_t;
  r_valid : boolean;
  r_pol : bit_t;
  r_expect : bit_t;
  rst_q : boolean;

  -- outstanding fetch
  f_live : boolean;
  f_pending : boolean;
  f_addr : addr_t;
  f_data : bit_t;

  -- sequencer
  sq : seq_e;
  step : step_t;
  pos : addr_t;
  sub : sub_e;
  extended : boolean;
  active : boolean;
  start_wait : boolean;
  wait_mode : boolean;
  op_latched : boolean;
  op_addr : addr_t;
  op_down : boolean;
  idle_count : count_t;

-- Bit helpers
function bxor(x : bit_t; y : bit_t) : bit_t;
begin
  if x = y then return 0; else return 1; endif;
end;

function bnot(x : bit_t) : bit_t;
begin
  return 1 - x;
end;

-- Map queries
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

-- Move the map by one word, then make it canonical
procedure map_step(a : addr_t; down : boolean);
var
  old : bit_t;
begin
  old := pol(a);
  if down then
    if uniform() then p_low := old; endif;
    b := a;
    p_high := bnot(old);
  else
    if uniform() then p_high := old; endif;
    b := a + 1;
    p_low := bnot(old);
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

function first_sub(s : step_t) : sub_e;
begin
  if is_scan2(s) & !extended then return OP_FETCH; else return OP_READ; endif;
end;

function run_addr() : addr_t;
begin
  if step_down(step) then return DEPTH - 1 - pos; else return pos; endif;
end;

-- Operation presented by the sequencer in this cycle
function test_valid() : boolean;
begin
  switch sq
    case S_RUN:
      return sub != OP_GAP;
    case S_REORG:
      if sub = OP_FETCH then return dirty(); endif;
      return sub = OP_WB;
    else
      return false;
  endswitch;
end;

function test_write() : boolean;
begin
  return sub = OP_WB;
end;

function test_fetch() : boolean;
begin
  return sub = OP_FETCH;
end;

function test_addr() : addr_t;
begin
  if sq = S_RUN then return run_addr(); endif;
  if sub = OP_FETCH & (FETCH_FOLLOWS_EDGE | !op_latched) then return edge_pos(); endif;
  return op_addr;
end;

function test_down() : boolean;
begin
  if sq = S_RUN then return step_down(step); endif;
  if sub = OP_FETCH then return edge_down(); endif;
  return op_down;
end;

-- Sequencer helpers
procedure clear_run();
begin
  undefine extended;
  undefine step;
  undefine pos;
  undefine active;
end;

procedure clear_reorg();
begin
  undefine start_wait;
  undefine wait_mode;
  undefine op_latched;
  undefine op_addr;
  undefine op_down;
  undefine idle_count;
end;

procedure go_idle();
begin
  sq := S_IDLE;
  undefine sub;
  clear_run();
  clear_reorg();
end;

procedure start_run(mode : boolean);
begin
  sq := S_RUN;
  extended := mode;
  step := 0;
  pos := 0;
  sub := OP_READ;
  active := false;
  clear_reorg();
end;

procedure start_reorg(waiting : boolean; mode : boolean);
begin
  sq := S_REORG;
  sub := OP_FETCH;
  start_wait := waiting;
  if waiting then wait_mode := mode; else undefine wait_mode; endif;
  op_latched := false;
  undefine op_addr;
  undefine op_down;
  idle_count := 0;
  clear_run();
end;

procedure check_clean_and_true();
begin
  assert !dirty() "terminal event with a dirty map";
  for a : addr_t do
    assert ram[a] = truth[a] "terminal event with a complemented word";
  endfor;
end;

-- Advance a run past its granted operation
procedure run_advance();
begin
  active := true;
  if sub = OP_FETCH then
    sub := OP_GAP;
    return;
  endif;
  if sub = OP_READ & is_scan2(step) then
    sub := OP_FETCH;
    return;
  endif;
  if pos < DEPTH - 1 then
    pos := pos + 1;
    sub := first_sub(step);
    return;
  endif;
  if step = LAST_STEP then
    cover "run done" true;
    cover "extended run done" extended;
    check_clean_and_true();
    go_idle();
    return;
  endif;
  step := step + 1;
  pos := 0;
  sub := first_sub(step);
end;

-- Initial contents are arbitrary, the map starts clean after a mission reset
ruleset init : 0..(1 << DEPTH) - 1 do
  startstate "mission reset done"
    for a : addr_t do
      ram[a] := (init >> a) & 1;
      truth[a] := ram[a];
    endfor;
    b := 0;
    p_low := 0;
    p_high := 0;
    undefine ram_q;
    r_valid := false;
    undefine r_pol;
    undefine r_expect;
    rst_q := false;
    f_live := false;
    f_pending := false;
    undefine f_addr;
    undefine f_data;
    go_idle();
  end;
end;

-- One clock cycle with every choice of inputs
ruleset mop : mission_op_t do
ruleset rst_in : boolean do
ruleset brst : boolean do
ruleset forced : boolean do
ruleset cmd : cmd_e do
  rule "cycle"
    (rst_in -> mop = 0)
    & (forced -> (test_valid() & mop != 0 & !rst_in))
    & ((cmd = CMD_START | cmd = CMD_START_EXT) -> (sq = S_IDLE & !brst))
    & (cmd = CMD_ABORT -> ((sq = S_RUN | sq = S_REORG) & !brst))
    & (cmd = CMD_STALL -> ((sq = S_RUN | sq = S_REORG) & test_valid() & mop != 0 & !forced & !brst))
  ==>
  var
    m_req : boolean;
    m_we : boolean;
    m_addr : addr_t;
    m_data : bit_t;
    ready : boolean;
    m_acc : boolean;
    t_valid : boolean;
    t_write : boolean;
    t_fetch : boolean;
    t_addr : addr_t;
    t_down : boolean;
    grant : boolean;
    kill : boolean;
    was_dirty : boolean;
    was_down : boolean;
    reorg : boolean;
    read_done : boolean;
    read_data : bit_t;
    fetch_granted : boolean;
  begin
    -- decode the mission request
    m_req := mop != 0;
    m_we := mop > DEPTH;
    if mop = 0 then
      undefine m_addr;
      undefine m_data;
    elsif mop <= DEPTH then
      m_addr := mop - 1;
      undefine m_data;
    else
      m_addr := (mop - DEPTH - 1) / 2;
      m_data := (mop - DEPTH - 1) % 2;
    endif;

    -- slot arbitration, mission first
    ready := !rst_in & !rst_q & !forced;
    m_acc := m_req & ready;
    t_valid := test_valid();
    if t_valid then
      t_write := test_write();
      t_fetch := test_fetch();
      t_addr := test_addr();
      t_down := test_down();
    else
      t_write := false;
      t_fetch := false;
      undefine t_addr;
      undefine t_down;
    endif;
    grant := t_valid & !m_acc & !rst_in;
    was_dirty := dirty();
    was_down := edge_down();
    reorg := sq = S_REORG;
    kill := false;
    read_done := false;
    fetch_granted := false;
    undefine read_data;

    -- capture the fetched word one cycle after its read
    if f_pending & f_live then
      f_data := ram_q;
    endif;
    f_pending := false;

    -- RAM access of this cycle
    if m_acc & m_we then
      if reorg & (was_dirty | !EDGE_NEEDS_DIRTY) & m_addr = edge_pos() then
        cover "edge write makes the step" f_live & f_addr = m_addr;
        ram[m_addr] := m_data;
        map_step(m_addr, was_down);
      else
        ram[m_addr] := bxor(m_data, pol(m_addr));
      endif;
      truth[m_addr] := m_data;
      if f_live & f_addr = m_addr then
        cover "mission write kills a run fetch" sq = S_RUN;
        f_live := false;
        kill := true;
      endif;
    elsif m_acc then
      read_done := true;
      read_data := ram[m_addr];
      r_pol := pol(m_addr);
      r_expect := truth[m_addr];
    elsif grant & t_write then
      assert f_live & f_addr = t_addr & legal_step(t_addr, t_down) "write-back refused";
      cover "write-back in a forced slot" forced;
      ram[t_addr] := bnot(f_data);
      map_step(t_addr, t_down);
      f_live := false;
    elsif grant then
      read_done := true;
      read_data := ram[t_addr];
      if t_fetch then
        f_live := true;
        f_pending := true;
        f_addr := t_addr;
        fetch_granted := true;
      endif;
    endif;

    -- RAM output and mission read valid
    if read_done then
      ram_q := read_data;
    else
      undefine ram_q;
    endif;
    r_valid := m_acc & !m_we;
    if !r_valid then
      undefine r_pol;
      undefine r_expect;
    endif;

    -- mission reset clears the map and the fetch, the words become the truth
    if rst_in then
      b := 0;
      p_low := 0;
      p_high := 0;
      f_live := false;
      f_pending := false;
      for a : addr_t do
        truth[a] := ram[a];
      endfor;
    endif;
    rst_q := rst_in;
    if !f_live then
      f_pending := false;
      undefine f_addr;
      undefine f_data;
    elsif f_pending then
      undefine f_data;
    endif;

    -- sequencer
    if brst then
      sq := S_BOOT;
      undefine sub;
      clear_run();
      clear_reorg();
    else
      switch sq
        case S_IDLE:
          if (cmd = CMD_START | cmd = CMD_START_EXT) & !rst_in then
            if was_dirty then
              start_reorg(true, cmd = CMD_START_EXT);
            else
              start_run(cmd = CMD_START_EXT);
            endif;
          endif;

        case S_BOOT:
          if !rst_in & was_dirty then
            cover "restore after bist reset" true;
            start_reorg(false, false);
          else
            go_idle();
          endif;

        case S_RUN:
          if rst_in then
            go_idle();
          elsif (m_acc & m_we & active) | cmd = CMD_ABORT | cmd = CMD_STALL then
            start_reorg(false, false);
          elsif grant then
            run_advance();
          elsif sub = OP_GAP then
            sub := OP_WB;
          endif;

        case S_REORG:
          if rst_in | cmd = CMD_STALL then
            cover "mission reset during a restore" rst_in & was_dirty;
            go_idle();
          else
            if cmd = CMD_ABORT then
              start_wait := false;
              undefine wait_mode;
            endif;
            if m_acc then
              idle_count := 0;
            else
              assert idle_count < RESTORE_BOUND "restore does not finish on an idle port";
              idle_count := idle_count + 1;
            endif;
            switch sub
              case OP_FETCH:
                if !was_dirty then
                  check_clean_and_true();
                  if start_wait then
                    cover "waiting START runs after the restore" true;
                    start_run(wait_mode);
                  else
                    go_idle();
                  endif;
                elsif grant then
                  op_addr := t_addr;
                  if FETCH_FOLLOWS_EDGE | !op_latched then
                    op_down := was_down;
                  endif;
                  op_latched := true;
                  sub := OP_GAP;
                elsif !FETCH_FOLLOWS_EDGE & !op_latched then
                  op_addr := t_addr;
                  op_down := was_down;
                  op_latched := true;
                endif;
              case OP_GAP:
                if kill then
                  sub := OP_FETCH;
                  op_latched := false;
                else
                  sub := OP_WB;
                endif;
              case OP_WB:
                if grant | kill then
                  sub := OP_FETCH;
                  op_latched := false;
                endif;
            endswitch;
            if sq = S_REORG & sub = OP_FETCH & !op_latched then
              undefine op_addr;
              undefine op_down;
            endif;
          endif;
      endswitch;
    endif;
  end;
end;
end;
end;
end;
end;

-- Every mission read returns the last written value
invariant "mission read data"
  r_valid -> bxor(ram_q, r_pol) = r_expect;

-- The map keeps every word true
invariant "memory true through the map"
  forall a : addr_t do bxor(ram[a], pol(a)) = truth[a] endforall;

invariant "canonical map"
  ((b > 0 & b < DEPTH) -> p_low != p_high) & ((b = 0 | b = DEPTH) -> p_low = p_high);

invariant "live fetch holds the current raw word"
  (f_live & !f_pending) -> f_data = ram[f_addr];

-- Only the parked or restoring tile keeps a dirty map while idle
liveness "map clean again" !dirty();
