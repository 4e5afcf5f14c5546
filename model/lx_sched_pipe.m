-- =============================================================================
-- lx_sched_pipe.m
-- Scheduler pipeline, cycle by cycle
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------

const
  QUEUE    : 3;
  BANKS    : 2;
  BLOCKS   : 2;
  PORTS    : 2;
  AGE_CAP  : 3;
  HIGH_WM  : 2;
  LOW_WM   : 1;
  WB_SLOTS : 1;
  RANK_MAX  : 7;
  LATE_MAX   : 8;
  STALL_MAX  : 16;
  PASS_LIMIT : 2;

-- -----------------------------------------------------------------------------
-- Types
-- -----------------------------------------------------------------------------

type
  entry_t : scalarset(QUEUE);
  bank_t  : scalarset(BANKS);
  block_t : scalarset(BLOCKS);
  port_t  : scalarset(PORTS);

  kind_t : enum { RD, WR };
  cmd_t  : enum { CMD_NONE, CMD_ACT, CMD_PRE, CMD_COL };
  rank_t : 0 .. RANK_MAX;

  entry_rec_t : record
    valid  : boolean;
    kind   : kind_t;
    bank   : bank_t;
    blk    : block_t;
    port   : port_t;
    wait   : 0 .. AGE_CAP;
    flight : boolean;
    rank   : rank_t;
  end;

  win_t : record
    valid : boolean;
    entry : entry_t;
  end;

  cand_t : record
    valid : boolean;
    entry : entry_t;
    kind  : kind_t;
    blk   : block_t;
    port  : port_t;
  end;

  row_t : record
    open : boolean;
    blk  : block_t;
  end;

  -- chunk offered to admission and the urgent port of the cycle
  adm_t : record
    valid : boolean;
    kind  : kind_t;
    bank  : bank_t;
    blk   : block_t;
    port  : port_t;
  end;

  urg_t : record
    on   : boolean;
    port : port_t;
  end;

  -- a bank whose timing counters block its command in this cycle
  hold_t : record
    on   : boolean;
    bank : bank_t;
  end;

  queue_t  : array [entry_t] of entry_rec_t;
  matrix_t : array [entry_t] of array [entry_t] of boolean;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------

var
  queue     : queue_t;
  older     : matrix_t;
  dep       : matrix_t;
  mode      : kind_t;
  win       : array [bank_t] of win_t;
  cand      : array [bank_t] of cand_t;
  open_row  : array [bank_t] of row_t;
  passed    : array [bank_t] of 0 .. PASS_LIMIT;
  turn_on   : boolean;
  turn_bank : bank_t;
  -- checker state
  full_read : array [port_t] of 0 .. 2;
  late      : 0 .. LATE_MAX + 1;
  stall     : array [bank_t] of 0 .. STALL_MAX + 1;

-- -----------------------------------------------------------------------------
-- Combinational terms of the registered state
-- -----------------------------------------------------------------------------

function ready(e : entry_t) : boolean;
begin
  if !queue[e].valid then
    return false;
  end;
  for i : entry_t do
    if dep[e][i] then
      return false;
    end;
  end;
  return true;
end;

function any_ready(k : kind_t) : boolean;
begin
  for e : entry_t do
    if ready(e) & queue[e].kind = k then
      return true;
    end;
  end;
  return false;
end;

function writes() : 0 .. QUEUE;
var n : 0 .. QUEUE;
begin
  n := 0;
  for e : entry_t do
    if queue[e].valid & queue[e].kind = WR then
      n := n + 1;
    end;
  end;
  return n;
end;

function port_writes(p : port_t) : 0 .. QUEUE;
var n : 0 .. QUEUE;
begin
  n := 0;
  for e : entry_t do
    if queue[e].valid & queue[e].kind = WR & queue[e].port = p then
      n := n + 1;
    end;
  end;
  return n;
end;

function wbuf_full() : boolean;
begin
  for p : port_t do
    if port_writes(p) >= WB_SLOTS then
      return true;
    end;
  end;
  return false;
end;

function row_hit(e : entry_t) : boolean;
begin
  return open_row[queue[e].bank].open &
         open_row[queue[e].bank].blk = queue[e].blk;
end;

-- A queued entry of the other direction waits on e.
function hazard_waiter(e : entry_t) : boolean;
begin
  for j : entry_t do
    if queue[j].valid & dep[j][e] & queue[j].kind != queue[e].kind then
      return true;
    end;
  end;
  return false;
end;

-- The bank proposes a four-CK command, whether or not it is held
function long_want(b : bank_t) : boolean;
begin
  return cand[b].valid &
         !(open_row[b].open & open_row[b].blk != cand[b].blk);
end;

function own_rank(e : entry_t; var u : urg_t) : rank_t;
var r : rank_t;
begin
  r := 0;
  if u.on & queue[e].port = u.port then
    r := r + 4;
  end;
  -- Row hit is not compared between entries over the age cap. With it, two
  -- such entries of one bank on different rows can make the bank precharge
  -- and activate forever.
  if queue[e].wait = AGE_CAP then
    r := r + 2;
  elsif row_hit(e) then
    r := r + 1;
  end;
  return r;
end;

-- The oldest ready entry over the age cap is of kind k
function aged_oldest(k : kind_t) : boolean;
begin
  for e : entry_t do
    if ready(e) & queue[e].wait = AGE_CAP & queue[e].kind = k &
       !exists i : entry_t do
         ready(i) & queue[i].wait = AGE_CAP & older[i][e]
       end then
      return true;
    end;
  end;
  return false;
end;

function candidate(e : entry_t; var u : urg_t) : boolean;
begin
  if !ready(e) then
    return false;
  end;
  -- While the oldest aged entry holds the mode, only its direction
  if aged_oldest(RD) then
    return queue[e].kind = RD;
  end;
  if aged_oldest(WR) then
    return queue[e].kind = WR;
  end;
  return queue[e].kind = mode |
         (u.on & queue[e].port = u.port) |
         queue[e].wait = AGE_CAP |
         hazard_waiter(e);
end;

-- A hazard candidate takes the registered rank of the entry waiting on it.
function eff_rank(e : entry_t; var u : urg_t) : rank_t;
var r : rank_t;
begin
  r := own_rank(e, u);
  if queue[e].kind != mode then
    for j : entry_t do
      if queue[j].valid & dep[j][e] & queue[j].kind != queue[e].kind &
         queue[j].rank > r then
        r := queue[j].rank;
      end;
    end;
  end;
  return r;
end;

-- -----------------------------------------------------------------------------
-- One controller cycle
-- -----------------------------------------------------------------------------

procedure cycle(var a : adm_t; f : entry_t; var u : urg_t; var h : hold_t);
var
  cmd       : array [bank_t] of cmd_t;
  go        : array [bank_t] of boolean;
  issued    : array [bank_t] of boolean;
  retire    : array [entry_t] of boolean;
  n_queue   : queue_t;
  n_older   : matrix_t;
  n_dep     : matrix_t;
  n_win     : array [bank_t] of win_t;
  n_cand    : array [bank_t] of cand_t;
  n_row     : array [bank_t] of row_t;
  n_mode    : kind_t;
  best      : win_t;
  best_rank : rank_t;
  r         : rank_t;
  c         : entry_t;
  w         : entry_t;
  pass_cmd  : array [0 .. 2] of cmd_t;
  four_ck   : boolean;
  two_ck    : boolean;
  first     : boolean;
  kept      : boolean;
  n_passed    : array [bank_t] of 0 .. PASS_LIMIT;
  n_turn_on   : boolean;
  n_turn_bank : bank_t;
begin
  n_passed    := passed;
  n_turn_on   := turn_on;
  undefine n_turn_bank;
  if turn_on then
    n_turn_bank := turn_bank;
  end;
  n_queue := queue;
  n_older := older;
  n_dep   := dep;
  n_win   := win;
  n_cand  := cand;
  n_row   := open_row;
  n_mode  := mode;
  for e : entry_t do
    retire[e] := false;
  end;
  pass_cmd[0] := CMD_COL;
  pass_cmd[1] := CMD_ACT;
  pass_cmd[2] := CMD_PRE;

  -- Bank stage
  for b : bank_t do
    cmd[b] := CMD_NONE;
    go[b] := false;
    issued[b] := false;
    if cand[b].valid & !(h.on & h.bank = b) then
      if open_row[b].open & open_row[b].blk = cand[b].blk then
        cmd[b] := CMD_COL;
      elsif open_row[b].open then
        cmd[b] := CMD_PRE;
      else
        cmd[b] := CMD_ACT;
      end;
    end;
  end;

  -- Slot arbiter: one four-CK command and one two-CK command. The bank
  -- holding the pass turn goes first, then column commands before ACT, then
  -- the older candidate within a class.
  four_ck := false;
  two_ck := false;
  if turn_on & (cmd[turn_bank] = CMD_COL | cmd[turn_bank] = CMD_ACT) then
    go[turn_bank] := true;
    four_ck := true;
  end;
  for pass : 0 .. 2 do
    for b : bank_t do
      if cmd[b] = pass_cmd[pass] & !(pass < 2 & four_ck) &
         !(pass = 2 & two_ck) then
        first := true;
        for o : bank_t do
          if o != b & cmd[o] = pass_cmd[pass] &
             older[cand[o].entry][cand[b].entry] then
            first := false;
          end;
        end;
        if first then
          go[b] := true;
          if pass < 2 then
            four_ck := true;
          else
            two_ck := true;
          end;
        end;
      end;
    end;
  end;

  -- Pass counts and turn
  for b : bank_t do
    if !long_want(b) | (go[b] & cmd[b] != CMD_PRE) then
      n_passed[b] := 0;
    elsif (cmd[b] = CMD_COL | cmd[b] = CMD_ACT) & !go[b] &
          passed[b] < PASS_LIMIT then
      n_passed[b] := passed[b] + 1;
    end;
  end;
  -- Both banks passed over at once take the turn older candidate first. A
  -- bank whose command goes in the step it is chosen takes no turn, which
  -- would otherwise stay with its next command.
  if turn_on then
    if !long_want(turn_bank) | go[turn_bank] then
      n_turn_on := false;
    end;
  else
    for b : bank_t do
      if passed[b] = PASS_LIMIT & long_want(b) & !go[b] &
         !exists o : bank_t do
           o != b & passed[o] = PASS_LIMIT & long_want(o) &
           older[cand[o].entry][cand[b].entry]
         end then
        n_turn_on := true;
        n_turn_bank := b;
      end;
    end;
  end;

  for b : bank_t do
    if go[b] then
      switch cmd[b]
      case CMD_ACT:
        n_row[b].open := true;
        n_row[b].blk := cand[b].blk;
      case CMD_PRE:
        undefine n_row[b];
        n_row[b].open := false;
      case CMD_COL:
        c := cand[b].entry;
        assert "no double issue" queue[c].valid & queue[c].flight;
        assert "issued fields are the entry's"
          queue[c].kind = cand[b].kind & queue[c].bank = b &
          queue[c].blk = cand[b].blk & queue[c].port = cand[b].port;
        for i : entry_t do
          assert "issue order equals admission order for overlapping pairs"
            !(queue[i].valid & older[i][c] & queue[i].bank = b &
              queue[i].blk = queue[c].blk &
              (queue[i].kind = WR | queue[c].kind = WR));
        end;
        issued[b] := true;
        retire[c] := true;
      end;
    end;
  end;

  -- Select stage. A candidate is kept while its bank is closed or open on
  -- its row, until its column command, unless the oldest aged entry is of
  -- the other direction.
  for b : bank_t do
    kept := cand[b].valid & !issued[b] &
            !(cand[b].kind = RD & aged_oldest(WR)) &
            !(cand[b].kind = WR & aged_oldest(RD)) &
            (!open_row[b].open | open_row[b].blk = cand[b].blk);
    if kept then
      n_queue[cand[b].entry].flight := true;
    elsif win[b].valid & queue[win[b].entry].valid &
       !queue[win[b].entry].flight then
      w := win[b].entry;
      if cand[b].valid & !issued[b] then
        n_queue[cand[b].entry].flight := false;
      end;
      n_cand[b].valid := true;
      n_cand[b].entry := w;
      n_cand[b].kind  := queue[w].kind;
      n_cand[b].blk   := queue[w].blk;
      n_cand[b].port  := queue[w].port;
      n_queue[w].flight := true;
    elsif issued[b] then
      undefine n_cand[b];
      n_cand[b].valid := false;
    end;
  end;

  -- Rank stage, one winner per bank from the registered state
  for b : bank_t do
    undefine best;
    best.valid := false;
    best_rank := 0;
    for e : entry_t do
      if queue[e].valid & queue[e].bank = b & candidate(e, u) then
        r := eff_rank(e, u);
        if !best.valid | r > best_rank |
           (r = best_rank & older[e][best.entry]) then
          best.valid := true;
          best.entry := e;
          best_rank := r;
        end;
      end;
    end;
    n_win[b] := best;
  end;

  -- Read-write mode. A turn needs a ready entry in the new direction, and a
  -- full write buffer holds write mode below the low watermark, so the mode
  -- does not flip every cycle. The oldest aged entry sets the mode unless a
  -- write buffer is full.
  if mode = RD then
    if any_ready(WR) &
       (aged_oldest(WR) | wbuf_full() |
        (!aged_oldest(RD) & (writes() >= HIGH_WM | !any_ready(RD)))) then
      n_mode := WR;
    end;
  else
    if any_ready(RD) &
       (!any_ready(WR) |
        (!wbuf_full() &
         (aged_oldest(RD) | (!aged_oldest(WR) & writes() <= LOW_WM)))) then
      n_mode := RD;
    end;
  end;

  -- Registered ranks, wait counters and the progress check. A rank is only
  -- read through a hazard, so it is left undefined in the model elsewhere.
  for e : entry_t do
    if queue[e].valid then
      if exists i : entry_t do
           dep[e][i] & !retire[i] & queue[i].kind != queue[e].kind
         end then
        n_queue[e].rank := own_rank(e, u);
      else
        undefine n_queue[e].rank;
      end;
      if queue[e].wait < AGE_CAP then
        n_queue[e].wait := queue[e].wait + 1;
      end;
    end;
  end;
  -- Checker: cycles the oldest entry has spent over the age cap since the
  -- last cycle with an urgent port or a held bank
  for e : entry_t do
    if queue[e].valid & !exists i : entry_t do older[i][e] end then
      if retire[e] | u.on | h.on then
        late := 0;
      elsif queue[e].wait = AGE_CAP & late <= LATE_MAX then
        late := late + 1;
      end;
    end;
  end;

  -- Checker: cycles each bank has shown a candidate since its last column
  -- command, leaving out the cycles in which it is held
  for b : bank_t do
    if issued[b] then
      stall[b] := 0;
    elsif cand[b].valid & !(h.on & h.bank = b) & stall[b] <= STALL_MAX then
      stall[b] := stall[b] + 1;
    end;
  end;

  -- Retire at column issue
  for e : entry_t do
    if retire[e] then
      undefine n_queue[e];
      n_queue[e].valid := false;
      for j : entry_t do
        n_dep[j][e] := false;
        n_dep[e][j] := false;
        n_older[j][e] := false;
        n_older[e][j] := false;
      end;
    end;
  end;

  -- Admission. The compare leaves out the entry issuing in this cycle, and
  -- column f is cleared.
  if a.valid then
    for j : entry_t do
      n_dep[j][f] := false;
      n_older[j][f] := false;
    end;
    for i : entry_t do
      n_dep[f][i] := queue[i].valid & !retire[i] & queue[i].bank = a.bank &
                     queue[i].blk = a.blk & (queue[i].kind = WR | a.kind = WR);
      n_older[i][f] := queue[i].valid & !retire[i];
      n_older[f][i] := false;
    end;
    n_queue[f].valid  := true;
    n_queue[f].kind   := a.kind;
    n_queue[f].bank   := a.bank;
    n_queue[f].blk    := a.blk;
    n_queue[f].port   := a.port;
    n_queue[f].wait   := 0;
    n_queue[f].flight := false;
    if exists i : entry_t do n_dep[f][i] & queue[i].kind != a.kind end then
      n_queue[f].rank := 0;
    else
      undefine n_queue[f].rank;
    end;
  end;

  -- Full write buffer watch
  for p : port_t do
    if port_writes(p) >= WB_SLOTS & mode = RD &
       exists e : entry_t do
         ready(e) & queue[e].kind = WR & queue[e].port = p
       end then
      if full_read[p] < 2 then
        full_read[p] := full_read[p] + 1;
      end;
    else
      full_read[p] := 0;
    end;
  end;

  queue    := n_queue;
  older    := n_older;
  dep      := n_dep;
  win      := n_win;
  cand     := n_cand;
  open_row := n_row;
  mode     := n_mode;
  passed   := n_passed;
  turn_on  := n_turn_on;
  undefine turn_bank;
  if turn_on then
    turn_bank := n_turn_bank;
  end;
end;

-- -----------------------------------------------------------------------------
-- Start
-- -----------------------------------------------------------------------------

startstate "reset"
begin
  undefine queue;
  undefine win;
  undefine cand;
  undefine open_row;
  for e : entry_t do
    queue[e].valid := false;
    for i : entry_t do
      older[e][i] := false;
      dep[e][i] := false;
    end;
  end;
  for b : bank_t do
    win[b].valid := false;
    cand[b].valid := false;
    open_row[b].open := false;
  end;
  for p : port_t do
    full_read[p] := 0;
  end;
  for b : bank_t do
    passed[b] := 0;
  end;
  turn_on := false;
  undefine turn_bank;
  for b : bank_t do
    stall[b] := 0;
  end;
  late := 0;
  mode := RD;
end;

-- -----------------------------------------------------------------------------
-- Cycles: an admission or none, and one port urgent, one bank held or neither
-- -----------------------------------------------------------------------------

procedure idle(var a : adm_t; var u : urg_t; var h : hold_t);
begin
  undefine a;
  undefine u;
  undefine h;
  a.valid := false;
  u.on := false;
  h.on := false;
end;

procedure offer(var a : adm_t; k : kind_t; b : bank_t; x : block_t;
                p : port_t);
begin
  a.valid := true;
  a.kind := k;
  a.bank := b;
  a.blk := x;
  a.port := p;
end;

function admissible(f : entry_t; k : kind_t; p : port_t) : boolean;
begin
  return !queue[f].valid & (k = RD | port_writes(p) < WB_SLOTS);
end;

rule "cycle"
  true
==>
var a : adm_t; u : urg_t; h : hold_t; f : entry_t;
begin
  idle(a, u, h);
  undefine f;
  cycle(a, f, u, h);
end;

ruleset up : port_t do
  rule "cycle, port urgent"
    true
  ==>
  var a : adm_t; u : urg_t; h : hold_t; f : entry_t;
  begin
    idle(a, u, h);
    undefine f;
    u.on := true;
    u.port := up;
    cycle(a, f, u, h);
  end;
end;

ruleset hb : bank_t do
  rule "cycle, bank held"
    true
  ==>
  var a : adm_t; u : urg_t; h : hold_t; f : entry_t;
  begin
    idle(a, u, h);
    undefine f;
    h.on := true;
    h.bank := hb;
    cycle(a, f, u, h);
  end;
end;

ruleset f : entry_t; k : kind_t; b : bank_t; x : block_t; p : port_t do
  rule "cycle, admission"
    admissible(f, k, p)
  ==>
  var a : adm_t; u : urg_t; h : hold_t;
  begin
    idle(a, u, h);
    offer(a, k, b, x, p);
    cycle(a, f, u, h);
  end;

  ruleset up : port_t do
    rule "cycle, admission, port urgent"
      admissible(f, k, p)
    ==>
    var a : adm_t; u : urg_t; h : hold_t;
    begin
      idle(a, u, h);
      offer(a, k, b, x, p);
      u.on := true;
      u.port := up;
      cycle(a, f, u, h);
    end;
  end;

  ruleset hb : bank_t do
    rule "cycle, admission, bank held"
      admissible(f, k, p)
    ==>
    var a : adm_t; u : urg_t; h : hold_t;
    begin
      idle(a, u, h);
      offer(a, k, b, x, p);
      h.on := true;
      h.bank := hb;
      cycle(a, f, u, h);
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

invariant "no dependency on a freed entry"
  forall j : entry_t do
    forall i : entry_t do
      dep[j][i] -> (queue[i].valid & queue[j].valid & older[i][j])
    end
  end;

invariant "age matrix orders the valid entries"
  forall j : entry_t do
    forall i : entry_t do
      (older[i][j] -> (queue[i].valid & queue[j].valid & !older[j][i])) &
      ((queue[i].valid & queue[j].valid & i != j) ->
         (older[i][j] | older[j][i]))
    end
  end;

invariant "an entry is in flight exactly while it is its bank's candidate"
  forall e : entry_t do
    (queue[e].valid & queue[e].flight) =
      exists b : bank_t do cand[b].valid & cand[b].entry = e end
  end;

invariant "a candidate names a valid entry of its bank"
  forall b : bank_t do
    cand[b].valid -> (queue[cand[b].entry].valid &
                      queue[cand[b].entry].bank = b)
  end;

invariant "progress: the oldest entry issues within the bound"
  late <= LATE_MAX;

invariant "progress: a bank with a candidate issues within the bound"
  forall b : bank_t do
    stall[b] <= STALL_MAX
  end;

invariant "a full write buffer turns the mode to write"
  forall p : port_t do
    full_read[p] <= 1
  end;
