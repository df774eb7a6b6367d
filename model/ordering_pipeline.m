-- Channel queue admission, dependency tracking and read return, one rule per cycle.

const
  DEPTH: 4;  -- queue entries
  ADDRS: 2;  -- 32-byte bursts

  -- RULES OF THE PIPELINE, ALL AS BUILT
  MASK_LEAVING: true;  -- admission does not match an entry leaving in its cycle
  READ_HELD_TO_RETRY: true;
  WDB_READ_DELAY: 0;  -- cycles from the WR pick to the WDB read
  WDB_STAGES: 2;  -- WR picks remembered, at least 2 and at least WDB_READ_DELAY

type
  entry_t: scalarset(DEPTH);
  addr_t: scalarset(ADDRS);
  count_t: 0 .. DEPTH;
  version_t: -DEPTH .. DEPTH;  -- data, counted in writes from the memory contents
  attempt_t: 0 .. 1;
  kind_t: enum { RD, WR };
  return_t: enum { NO_RETURN, GOOD, BAD };

  entry_rec_t: record
    valid: boolean;
    write: boolean;
    addr: addr_t;
    issued: boolean;
    retried: boolean;
    gone: boolean;  -- left but kept for its retry, only with READ_HELD_TO_RETRY off
    expect: version_t;  -- reads, model only
    beside_leave: boolean;  -- read admitted last cycle as a write to its address left, model only
  end;

  tag_t: record
    entry: entry_t;
    attempt: attempt_t;
  end;

  sample_t: record
    addr: addr_t;  -- model only
    data: version_t;
  end;

  stage_t: record
    valid: boolean;
    entry: entry_t;
    addr: addr_t;  -- model only
  end;

var
  queue: array [entry_t] of entry_rec_t;
  dep: array [entry_t] of array [entry_t] of boolean;  -- row waits on column
  older: array [entry_t] of array [entry_t] of boolean;  -- age, row younger than column
  wdb: array [entry_t] of version_t;
  tags: array [0 .. DEPTH - 1] of tag_t;
  tag_count: count_t;
  phy: array [0 .. DEPTH - 1] of sample_t;
  phy_count: count_t;
  wr_stage: array [0 .. WDB_STAGES - 1] of stage_t;  -- WR picks, newest first
  last_write: array [addr_t] of version_t;  -- model only

-- QUEUE STATE
function Eligible(e: entry_t): boolean;
begin
  return queue[e].valid & !queue[e].issued
         & forall j: entry_t do !dep[e][j] end;
end;

function Occupied(): count_t;
var
  n: count_t;
begin
  n := 0;
  for e: entry_t do
    if queue[e].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

procedure FreeEntry(e: entry_t);
begin
  undefine queue[e];
  queue[e].valid := false;
  undefine dep[e];
  undefine older[e];
  undefine wdb[e];
  for i: entry_t do
    if queue[i].valid then
      older[i][e] := false;
    end;
  end;
end;

-- Every value of one address moves down by one when a write reaches memory.
procedure WriteReachesMemory(a: addr_t);
begin
  for i: entry_t do
    if queue[i].valid & queue[i].addr = a then
      if queue[i].write then
        wdb[i] := wdb[i] - 1;
      else
        queue[i].expect := queue[i].expect - 1;
      end;
    end;
  end;
  for k: 0 .. DEPTH - 1 do
    if k < phy_count then
      if phy[k].addr = a then
        phy[k].data := phy[k].data - 1;
      end;
    end;
  end;
  last_write[a] := last_write[a] - 1;
end;

-- ONE CYCLE
procedure Cycle(admit: boolean; k: kind_t; a: addr_t; f: entry_t;
                pick: boolean; p: entry_t; r: return_t);
var
  leave: array [entry_t] of boolean;  -- leave events of this cycle
  freed: array [entry_t] of boolean;
  g: tag_t;
  s: sample_t;
  e: entry_t;
  pa: addr_t;
begin
  for i: entry_t do
    leave[i] := false;
    freed[i] := false;
  end;

  -- read return
  if r != NO_RETURN then
    if phy_count = 0 | tag_count = 0 then
      error "read return with nothing in flight";
    end;
    s := phy[0];
    g := tags[0];
    for i: 0 .. DEPTH - 2 do
      if i + 1 < phy_count then
        phy[i] := phy[i + 1];
        tags[i] := tags[i + 1];
      end;
    end;
    phy_count := phy_count - 1;
    tag_count := tag_count - 1;
    undefine phy[phy_count];
    undefine tags[tag_count];

    e := g.entry;
    if !queue[e].valid | queue[e].write | !queue[e].issued then
      error "tag names an entry not waiting for data";
    end;
    if (queue[e].retried ? 1 : 0) != g.attempt then
      error "tag attempt does not match the entry";
    end;
    if r = GOOD then
      assert "read data is not the latest older write" s.data = queue[e].expect;
      freed[e] := true;
      if !queue[e].gone then
        leave[e] := true;
      end;
    elsif g.attempt = 0 then
      queue[e].issued := false;
      queue[e].retried := true;
      if !READ_HELD_TO_RETRY then
        leave[e] := true;
        queue[e].gone := true;
      end;
    else
      freed[e] := true;
      if !queue[e].gone then
        leave[e] := true;
      end;
    end;
  end;

  -- column command
  if pick then
    pa := queue[p].addr;
    if queue[p].write then
      assert "writes to one address reach memory out of order" wdb[p] = 1;
      for i: entry_t do
        if queue[i].valid & !queue[i].write & queue[i].addr = pa & !freed[i] then
          assert "write passes an older read of its address" queue[i].expect >= 1;
        end;
      end;
      WriteReachesMemory(pa);
      leave[p] := true;
      freed[p] := true;
    else
      if tag_count = DEPTH then
        error "tag FIFO overflow";
      end;
      queue[p].issued := true;
      tags[tag_count].entry := p;
      tags[tag_count].attempt := queue[p].retried ? 1 : 0;
      tag_count := tag_count + 1;
      phy[phy_count].addr := pa;
      phy[phy_count].data := 0;
      phy_count := phy_count + 1;
    end;
  end;

  -- WDB read of earlier WR picks, wr_stage[i] picked i + 1 cycles ago
  if admit then
    if wr_stage[0].valid & wr_stage[0].entry = f then
      cover "entry reused in the cycle after its WR pick" true;
      if k = WR & wr_stage[0].addr = a
         & exists j: entry_t do
             queue[j].valid & !queue[j].write & queue[j].addr = a & queue[j].beside_leave
           end then
        cover "write to an address reuses the entry its last write left" true;
      end;
    end;
  end;
  if admit & k = WR then
    for i: 0 .. WDB_STAGES - 1 do
      if i < WDB_READ_DELAY then
        if wr_stage[i].valid & wr_stage[i].entry = f then
          if i + 1 = WDB_READ_DELAY then
            error "WDB read collides with the write of a new entry";
          else
            error "WDB entry rewritten before its read";
          end;
        end;
      end;
    end;
  end;
  for i: 0 .. WDB_STAGES - 2 do
    wr_stage[WDB_STAGES - 1 - i] := wr_stage[WDB_STAGES - 2 - i];
  end;
  undefine wr_stage[0];
  wr_stage[0].valid := false;
  if pick then
    if queue[p].write then
      wr_stage[0].valid := true;
      wr_stage[0].entry := p;
      wr_stage[0].addr := pa;
    end;
  end;
  for i: 1 .. WDB_STAGES - 1 do
    if i >= WDB_READ_DELAY then
      undefine wr_stage[i];
      wr_stage[i].valid := false;
    end;
  end;

  -- admission
  if admit then
    if queue[f].valid then
      error "admission into an entry in use";
    end;
    if exists j: entry_t do leave[j] & queue[j].write & queue[j].addr = a end then
      cover "admission while a write to its address leaves" true;
      queue[f].beside_leave := k = RD;
    else
      queue[f].beside_leave := false;
    end;
    for j: entry_t do
      dep[f][j] := queue[j].valid & !queue[j].gone & queue[j].addr = a
                   & (k = WR | queue[j].write)
                   & (MASK_LEAVING -> !leave[j]);
      older[f][j] := queue[j].valid & !freed[j];
      if queue[j].valid then
        older[j][f] := false;
      end;
    end;
    queue[f].valid := true;
    queue[f].write := k = WR;
    queue[f].addr := a;
    queue[f].issued := false;
    queue[f].retried := false;
    queue[f].gone := false;
    if k = WR then
      last_write[a] := last_write[a] + 1;
      wdb[f] := last_write[a];
      if exists j: entry_t do
           queue[j].valid & !queue[j].write & queue[j].addr = a & queue[j].retried
         end then
        cover "write admitted behind a read waiting for its retry" true;
      end;
    else
      queue[f].expect := last_write[a];
    end;
  end;

  -- dependency clearing
  for i: entry_t do
    if queue[i].valid & !(admit & i = f) then
      queue[i].beside_leave := false;
      for j: entry_t do
        if leave[j] then
          dep[i][j] := false;
        end;
      end;
    end;
  end;
  for j: entry_t do
    if freed[j] then
      FreeEntry(j);
    end;
  end;
end;

function DependencyCycle(): boolean;
var
  reach: array [entry_t] of array [entry_t] of boolean;
begin
  for i: entry_t do
    for j: entry_t do
      reach[i][j] := queue[i].valid & queue[j].valid & dep[i][j];
    end;
  end;
  for m: entry_t do
    for i: entry_t do
      for j: entry_t do
        if reach[i][m] & reach[m][j] then
          reach[i][j] := true;
        end;
      end;
    end;
  end;
  return exists i: entry_t do reach[i][i] end;
end;

-- GUARDS
function CanReturn(r: return_t): boolean;
begin
  return r = NO_RETURN | phy_count > 0;
end;

function CanAdmit(f: entry_t): boolean;
begin
  return !queue[f].valid;
end;

-- START
startstate
begin
  for e: entry_t do
    undefine queue[e];
    queue[e].valid := false;
  end;
  undefine dep;
  undefine older;
  undefine wdb;
  undefine tags;
  tag_count := 0;
  undefine phy;
  phy_count := 0;
  for i: 0 .. WDB_STAGES - 1 do
    undefine wr_stage[i];
    wr_stage[i].valid := false;
  end;
  for a: addr_t do
    last_write[a] := 0;
  end;
end;

-- CYCLES
-- The cycle is split by which inputs are present, to avoid firing one cycle
-- many times over unused choices.
ruleset r: return_t do
  rule "cycle, no admission, no pick"
    CanReturn(r)
  ==>
  var
    e: entry_t;
    a: addr_t;
  begin
    undefine e;
    undefine a;
    Cycle(false, RD, a, e, false, e, r);
  end;

  ruleset p: entry_t do
    rule "cycle, pick"
      CanReturn(r) & Eligible(p)
    ==>
    var
      a: addr_t;
    begin
      undefine a;
      Cycle(false, RD, a, p, true, p, r);
    end;
  end;

  ruleset k: kind_t; a: addr_t; f: entry_t do
    rule "cycle, admission"
      CanReturn(r) & CanAdmit(f)
    ==>
    begin
      Cycle(true, k, a, f, false, f, r);
    end;

    ruleset p: entry_t do
      rule "cycle, admission and pick"
        CanReturn(r) & CanAdmit(f) & Eligible(p)
      ==>
      begin
        Cycle(true, k, a, f, true, p, r);
      end;
    end;
  end;
end;

-- PROPERTIES
invariant "an entry waits only on valid entries"
  forall i: entry_t do
    queue[i].valid -> forall j: entry_t do dep[i][j] -> queue[j].valid end
  end;

invariant "an entry waits only on older entries"
  forall i: entry_t do
    queue[i].valid -> forall j: entry_t do dep[i][j] -> older[i][j] end
  end;

invariant "age is a strict order over valid entries"
  forall i: entry_t do
    queue[i].valid ->
      !older[i][i]
      & forall j: entry_t do
          queue[j].valid & i != j -> (older[i][j] != older[j][i])
        end
  end;

invariant "no cycle of dependencies"
  !DependencyCycle();

invariant "one tag for every read in flight"
  tag_count = phy_count
  & forall e: entry_t do
      (queue[e].valid & !queue[e].write & queue[e].issued)
      = exists i: 0 .. DEPTH - 1 do i < tag_count & tags[i].entry = e end
    end;

invariant "a waiting entry can always move"
  Occupied() > 0 -> (tag_count > 0 | exists e: entry_t do Eligible(e) end);

liveness "the queue can always drain"
  Occupied() = 0;

-- COVERS
cover "queue full"
  Occupied() = DEPTH;

cover "read re-armed"
  exists e: entry_t do queue[e].valid & queue[e].retried & !queue[e].issued end;

cover "read retried with a later write to its address waiting"
  exists e: entry_t do
    exists j: entry_t do
      queue[e].valid & !queue[e].write & queue[e].retried & queue[e].issued
      & queue[j].valid & queue[j].write & queue[j].addr = queue[e].addr
    end
  end;
