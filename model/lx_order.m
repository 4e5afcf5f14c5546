-- =============================================================================
-- lx_order.m
-- Ordering protocol across ports, queue, DRAM and reorder buffer
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------

const
  PORTS     : 2;
  BLOCKS    : 2;
  VALUES    : 2;
  IDS       : 1;
  QUEUE     : 3;
  ROB_SLOTS : 2;
  WB_SLOTS  : 1;
  B_DEPTH   : 2;
  PHY_DEPTH : 1;
  LIVE_MAX  : 4;

-- -----------------------------------------------------------------------------
-- Types
-- -----------------------------------------------------------------------------

type
  port_t  : scalarset(PORTS);
  block_t : scalarset(BLOCKS);
  value_t : scalarset(VALUES);
  id_t    : scalarset(IDS);
  entry_t : scalarset(QUEUE);
  rob_t   : scalarset(ROB_SLOTS);
  wslot_t : scalarset(WB_SLOTS);

  kind_t      : enum { RD, WR };
  rob_state_t : enum { ROB_FREE, ROB_REQ, ROB_WAIT, ROB_DONE };
  wb_state_t  : enum { WB_FREE, WB_PEND, WB_QUEUED };

  -- reorder buffer slot, ahead is checker state
  rob_slot_t : record
    state : rob_state_t;
    id    : id_t;
    blk   : block_t;
    ahead : 0 .. ROB_SLOTS - 1;
  end;

  wb_slot_t : record
    state : wb_state_t;
    blk   : block_t;
    data  : value_t;
  end;

  -- B order, one place per accepted AW
  b_place_t : record
    ready    : boolean;
    has_slot : boolean;
    slot     : wslot_t;
  end;

  -- queue entry, expect is checker state
  entry_rec_t : record
    valid  : boolean;
    kind   : kind_t;
    blk    : block_t;
    port   : port_t;
    rslot  : rob_t;
    wslot  : wslot_t;
    expect : value_t;
  end;

  queue_t : array [entry_t] of entry_rec_t;

  -- column command on its way to the DRAM, with the write data or the
  -- value its read must see
  phy_cmd_t : record
    kind   : kind_t;
    blk    : block_t;
    port   : port_t;
    rslot  : rob_t;
    data   : value_t;
    expect : value_t;
  end;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------

var
  rob       : array [port_t] of array [rob_t] of rob_slot_t;
  rob_older : array [port_t] of array [rob_t] of array [rob_t] of boolean;
  wbuf      : array [port_t] of array [wslot_t] of wb_slot_t;
  b_order   : array [port_t] of array [0 .. B_DEPTH - 1] of b_place_t;
  b_count   : array [port_t] of 0 .. B_DEPTH;
  queue     : queue_t;
  dep       : array [entry_t] of array [entry_t] of boolean;
  phy       : array [0 .. PHY_DEPTH - 1] of phy_cmd_t;
  phy_count : 0 .. PHY_DEPTH;
  mem       : array [block_t] of value_t;
  newest    : array [block_t] of value_t;

-- -----------------------------------------------------------------------------
-- Queue helpers
-- -----------------------------------------------------------------------------

function no_dep(e : entry_t) : boolean;
begin
  for i : entry_t do
    if dep[e][i] then
      return false;
    end;
  end;
  return true;
end;

function can_issue(e : entry_t) : boolean;
begin
  return queue[e].valid & no_dep(e) & phy_count < PHY_DEPTH;
end;

procedure clear_entry(e : entry_t);
begin
  undefine queue[e];
  queue[e].valid := false;
  for j : entry_t do
    dep[j][e] := false;
    dep[e][j] := false;
  end;
end;

-- Compare runs against the queue as it was at the start of the cycle. The
-- entry issuing in that cycle is left out, and column e is cleared, so no
-- dependency can point at a retired or reused entry.
procedure admit(e : entry_t; var before : queue_t; has_excl : boolean;
                excl : entry_t; kind : kind_t; blk : block_t; port : port_t);
begin
  for j : entry_t do
    dep[j][e] := false;
  end;
  for i : entry_t do
    dep[e][i] := before[i].valid & !(has_excl & i = excl) &
                 before[i].blk = blk & (before[i].kind = WR | kind = WR);
  end;
  queue[e].valid := true;
  queue[e].kind  := kind;
  queue[e].blk   := blk;
  queue[e].port  := port;
end;

function write_ready(p : port_t) : boolean;
begin
  for k : 0 .. B_DEPTH - 1 do
    if k < b_count[p] & !b_order[p][k].ready then
      return true;
    end;
  end;
  return false;
end;

-- oldest write of the port not yet admitted
function oldest_write(p : port_t) : 0 .. B_DEPTH - 1;
begin
  for k : 0 .. B_DEPTH - 1 do
    if k < b_count[p] & !b_order[p][k].ready then
      return k;
    end;
  end;
  error "no write waiting for admission";
  return 0;
end;

procedure admit_read(e : entry_t; var before : queue_t; has_excl : boolean;
                     excl : entry_t; p : port_t; s : rob_t);
begin
  if rob[p][s].state != ROB_REQ then
    error "read chunk for a slot not requesting";
  end;
  admit(e, before, has_excl, excl, RD, rob[p][s].blk, p);
  queue[e].rslot  := s;
  queue[e].expect := newest[rob[p][s].blk];
  undefine rob[p][s].blk;
  rob[p][s].state := ROB_WAIT;
end;

procedure admit_write(e : entry_t; var before : queue_t; has_excl : boolean;
                      excl : entry_t; p : port_t);
var k : 0 .. B_DEPTH - 1; s : wslot_t;
begin
  k := oldest_write(p);
  if !b_order[p][k].has_slot then
    error "zero-strobe write offered to the queue";
  end;
  s := b_order[p][k].slot;
  if wbuf[p][s].state != WB_PEND then
    error "write chunk for a slot not pending";
  end;
  admit(e, before, has_excl, excl, WR, wbuf[p][s].blk, p);
  queue[e].wslot := s;
  newest[wbuf[p][s].blk] := wbuf[p][s].data;
  wbuf[p][s].state := WB_QUEUED;
  b_order[p][k].ready := true;
  undefine b_order[p][k].slot;
end;

-- Column command. The write buffer is read and freed at issue, the entry
-- retires and its dependency column clears.
procedure issue(e : entry_t);
var c : phy_cmd_t; p : port_t; s : wslot_t;
begin
  undefine c;
  c.kind := queue[e].kind;
  c.blk  := queue[e].blk;
  c.port := queue[e].port;
  p := queue[e].port;
  if c.kind = WR then
    s := queue[e].wslot;
    if wbuf[p][s].state != WB_QUEUED then
      error "write command for a slot not queued";
    end;
    c.data := wbuf[p][s].data;
    undefine wbuf[p][s];
    wbuf[p][s].state := WB_FREE;
  else
    if rob[p][queue[e].rslot].state != ROB_WAIT then
      error "read command for a slot not waiting";
    end;
    c.rslot  := queue[e].rslot;
    c.expect := queue[e].expect;
  end;
  phy[phy_count] := c;
  phy_count := phy_count + 1;
  clear_entry(e);
end;

-- Masters keep at most LIVE_MAX reads and writes open across both ports. A
-- write counts from AW to B and again while its slot waits for issue.
function live() : 0 .. PORTS * (ROB_SLOTS + B_DEPTH + WB_SLOTS);
var n : 0 .. PORTS * (ROB_SLOTS + B_DEPTH + WB_SLOTS);
begin
  n := 0;
  for p : port_t do
    n := n + b_count[p];
    for s : rob_t do
      if rob[p][s].state != ROB_FREE then
        n := n + 1;
      end;
    end;
    for s : wslot_t do
      if wbuf[p][s].state = WB_QUEUED then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- -----------------------------------------------------------------------------
-- Start
-- -----------------------------------------------------------------------------

ruleset v : value_t do
  startstate "reset"
  begin
    undefine rob;
    undefine wbuf;
    undefine b_order;
    undefine queue;
    undefine phy;
    for p : port_t do
      for s : rob_t do
        rob[p][s].state := ROB_FREE;
        for t : rob_t do
          rob_older[p][s][t] := false;
        end;
      end;
      for s : wslot_t do
        wbuf[p][s].state := WB_FREE;
      end;
      b_count[p] := 0;
    end;
    for e : entry_t do
      queue[e].valid := false;
      for i : entry_t do
        dep[e][i] := false;
      end;
    end;
    phy_count := 0;
    for b : block_t do
      mem[b]    := v;
      newest[b] := v;
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- AXI masters
-- -----------------------------------------------------------------------------

ruleset p : port_t; s : rob_t; i : id_t; b : block_t do
  rule "AR takes a reorder slot"
    rob[p][s].state = ROB_FREE & live() < LIVE_MAX
  ==>
  var n : 0 .. ROB_SLOTS;
  begin
    n := 0;
    for t : rob_t do
      rob_older[p][t][s] := rob[p][t].state != ROB_FREE;
      rob_older[p][s][t] := false;
      if rob[p][t].state != ROB_FREE & rob[p][t].id = i then
        n := n + 1;
      end;
    end;
    rob[p][s].state := ROB_REQ;
    rob[p][s].id    := i;
    rob[p][s].blk   := b;
    rob[p][s].ahead := n;
  end;
end;

ruleset p : port_t; s : wslot_t; b : block_t; v : value_t do
  rule "AW and W with strobes"
    wbuf[p][s].state = WB_FREE & b_count[p] < B_DEPTH & live() < LIVE_MAX
  ==>
  begin
    wbuf[p][s].state := WB_PEND;
    wbuf[p][s].blk   := b;
    wbuf[p][s].data  := v;
    b_order[p][b_count[p]].ready    := false;
    b_order[p][b_count[p]].has_slot := true;
    b_order[p][b_count[p]].slot     := s;
    b_count[p] := b_count[p] + 1;
  end;
end;

-- The slot is taken at AW and freed as soon as the empty strobes are seen.
ruleset p : port_t; s : wslot_t do
  rule "AW and W with no strobe set"
    wbuf[p][s].state = WB_FREE & b_count[p] < B_DEPTH & live() < LIVE_MAX
  ==>
  begin
    b_order[p][b_count[p]].ready    := true;
    b_order[p][b_count[p]].has_slot := false;
    b_count[p] := b_count[p] + 1;
  end;
end;

ruleset p : port_t do
  rule "B in AW order"
    b_count[p] > 0 & b_order[p][0].ready
  ==>
  begin
    for k : 0 .. B_DEPTH - 1 do
      if k + 1 < B_DEPTH then
        b_order[p][k] := b_order[p][k + 1];
      end;
    end;
    undefine b_order[p][B_DEPTH - 1];
    b_count[p] := b_count[p] - 1;
  end;
end;

-- Oldest slot of its ID goes first. Ahead counts same-ID reads accepted
-- earlier, so it checks the order independently of rob_older.
ruleset p : port_t; s : rob_t do
  rule "R returns a slot"
    rob[p][s].state = ROB_DONE &
    forall t : rob_t do
      !(rob[p][t].state != ROB_FREE & rob[p][t].id = rob[p][s].id &
        rob_older[p][t][s])
    end
  ==>
  begin
    assert "per-ID read order" rob[p][s].ahead = 0;
    for t : rob_t do
      if t != s & rob[p][t].state != ROB_FREE &
         rob[p][t].id = rob[p][s].id then
        rob[p][t].ahead := rob[p][t].ahead - 1;
      end;
      rob_older[p][t][s] := false;
      rob_older[p][s][t] := false;
    end;
    undefine rob[p][s];
    rob[p][s].state := ROB_FREE;
  end;
end;

-- -----------------------------------------------------------------------------
-- Admission, one chunk a cycle
-- -----------------------------------------------------------------------------

ruleset e : entry_t; p : port_t; s : rob_t do
  rule "admit read"
    !queue[e].valid & rob[p][s].state = ROB_REQ
  ==>
  var before : queue_t;
  begin
    before := queue;
    admit_read(e, before, false, e, p, s);
  end;
end;

ruleset e : entry_t; p : port_t do
  rule "admit write"
    !queue[e].valid & write_ready(p)
  ==>
  var before : queue_t;
  begin
    before := queue;
    admit_write(e, before, false, e, p);
  end;
end;

-- -----------------------------------------------------------------------------
-- Column issue, alone or in the cycle of an admission
-- -----------------------------------------------------------------------------

ruleset x : entry_t do
  rule "issue"
    can_issue(x)
  ==>
  begin
    issue(x);
  end;
end;

ruleset x : entry_t; e : entry_t; p : port_t; s : rob_t do
  rule "issue and admit read in one cycle"
    can_issue(x) & !queue[e].valid & rob[p][s].state = ROB_REQ
  ==>
  var before : queue_t;
  begin
    before := queue;
    issue(x);
    admit_read(e, before, true, x, p, s);
  end;
end;

ruleset x : entry_t; e : entry_t; p : port_t do
  rule "issue and admit write in one cycle"
    can_issue(x) & !queue[e].valid & write_ready(p)
  ==>
  var before : queue_t;
  begin
    before := queue;
    issue(x);
    admit_write(e, before, true, x, p);
  end;
end;

-- -----------------------------------------------------------------------------
-- DRAM and read return, in command order
-- -----------------------------------------------------------------------------

rule "DRAM executes the oldest command"
  phy_count > 0
==>
var c : phy_cmd_t;
begin
  c := phy[0];
  for k : 0 .. PHY_DEPTH - 1 do
    if k + 1 < PHY_DEPTH then
      phy[k] := phy[k + 1];
    end;
  end;
  undefine phy[PHY_DEPTH - 1];
  phy_count := phy_count - 1;

  if c.kind = WR then
    mem[c.blk] := c.data;
  else
    assert "DRAM read sees the newest write admitted before the read"
      mem[c.blk] = c.expect;
    switch rob[c.port][c.rslot].state
    case ROB_WAIT:
      rob[c.port][c.rslot].state := ROB_DONE;
    else
      error "read data for a slot not waiting";
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Ownership counts
-- -----------------------------------------------------------------------------

function rob_owners(p : port_t; s : rob_t) : 0 .. QUEUE + PHY_DEPTH;
var n : 0 .. QUEUE + PHY_DEPTH;
begin
  n := 0;
  for e : entry_t do
    if queue[e].valid & queue[e].kind = RD & queue[e].port = p &
       queue[e].rslot = s then
      n := n + 1;
    end;
  end;
  for k : 0 .. PHY_DEPTH - 1 do
    if k < phy_count & phy[k].kind = RD & phy[k].port = p &
       phy[k].rslot = s then
      n := n + 1;
    end;
  end;
  return n;
end;

function wbuf_owners(p : port_t; s : wslot_t) : 0 .. QUEUE;
var n : 0 .. QUEUE;
begin
  n := 0;
  for e : entry_t do
    if queue[e].valid & queue[e].kind = WR & queue[e].port = p &
       queue[e].wslot = s then
      n := n + 1;
    end;
  end;
  return n;
end;

function b_owners(p : port_t; s : wslot_t) : 0 .. B_DEPTH;
var n : 0 .. B_DEPTH;
begin
  n := 0;
  for k : 0 .. B_DEPTH - 1 do
    if k < b_count[p] & !b_order[p][k].ready & b_order[p][k].has_slot &
       b_order[p][k].slot = s then
      n := n + 1;
    end;
  end;
  return n;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

invariant "no dependency on a freed entry"
  forall j : entry_t do
    forall i : entry_t do
      dep[j][i] -> (queue[i].valid & queue[j].valid & i != j)
    end
  end;

invariant "each waiting reorder slot is owned exactly once"
  forall p : port_t do
    forall s : rob_t do
      rob_owners(p, s) = (rob[p][s].state = ROB_WAIT ? 1 : 0)
    end
  end;

invariant "each queued write-buffer slot is owned exactly once"
  forall p : port_t do
    forall s : wslot_t do
      wbuf_owners(p, s) = (wbuf[p][s].state = WB_QUEUED ? 1 : 0)
    end
  end;

invariant "each pending write-buffer slot has one B place"
  forall p : port_t do
    forall s : wslot_t do
      b_owners(p, s) = (wbuf[p][s].state = WB_PEND ? 1 : 0)
    end
  end;

liveness "every accepted transaction can complete"
  phy_count = 0 &
  forall e : entry_t do !queue[e].valid end &
  forall p : port_t do
    b_count[p] = 0 &
    forall s : rob_t do rob[p][s].state = ROB_FREE end &
    forall s : wslot_t do wbuf[p][s].state = WB_FREE end
  end;
