-- Ordering of two ports through one channel queue, exchanged as messages.

const
  PORTS: 2;
  IDS: 2;  -- AXI IDs per port
  ADDRS: 2;  -- 32-byte bursts
  TX_PER_PORT: 2;
  READ_PORT: 0;  -- the other port only writes
  QUEUE_DEPTH: 3;
  ROB_SLOTS: 2;  -- per port, bank of the modelled channel
  SWITCHES: 1;
  TXS: PORTS * TX_PER_PORT;

  -- RULES OF THE ORDERING, ALL ON IN THE DESIGN
  B_AT_ADMISSION: true;
  READ_HELD_TO_RETRY: true;
  SWITCH_WAITS_FOR_READS: true;
  DEP_READ_AFTER_WRITE: true;
  DEP_WRITE_AFTER_READ: true;
  DEP_WRITE_AFTER_WRITE: true;
  ROB_ID_ORDER: true;

  -- STIMULUS LIMITS
  ERRORS_ONLY_IN_HOLD: false;  -- read errors only while a hold-mode switch waits

type
  port_t: 0 .. PORTS - 1;
  id_t: 0 .. IDS - 1;
  addr_t: scalarset(ADDRS);
  entry_t: 0 .. QUEUE_DEPTH - 1;
  slot_t: 0 .. ROB_SLOTS - 1;
  tx_t: 1 .. TXS;
  data_t: 0 .. TXS;  -- a write's data is its transaction number, 0 the reset contents
  attempt_t: 0 .. 1;
  txcount_t: 0 .. TX_PER_PORT;
  qcount_t: 0 .. QUEUE_DEPTH;
  slotcount_t: 0 .. ROB_SLOTS;
  order_t: 0 .. TXS;
  switch_mode_t: enum { DRAIN, HOLD };
  resp_t: enum { OKAY, SLVERR };

  -- TRANSACTIONS, SEEN FROM THE MASTERS
  tx_rec_t: record
    started: boolean;
    done: boolean;
    write: boolean;
    id: id_t;
    addr: addr_t;
    admitted: boolean;  -- writes: request placed in the queue
    order: order_t;  -- writes: rank among admitted writes
    b_given: boolean;  -- writes
    acked_before: array [tx_t] of boolean;  -- reads: writes whose B came before the AR
    expect: data_t;  -- reads: latest write admitted ahead of the read
  end;

  tx_fifo_t: record
    count: txcount_t;
    item: array [0 .. TX_PER_PORT - 1] of tx_t;
  end;

  -- CHANNEL QUEUE
  entry_rec_t: record
    valid: boolean;
    write: boolean;
    addr: addr_t;
    port: port_t;
    slot: slot_t;  -- reads
    data: data_t;  -- writes, the WDB
    issued: boolean;
    retried: boolean;
    gone: boolean;  -- left but kept for its retry, only with READ_HELD_TO_RETRY off
    dep: array [entry_t] of boolean;
  end;

  tag_t: record
    entry: entry_t;
    port: port_t;
    slot: slot_t;
    attempt: attempt_t;
  end;

  -- ROB OF ONE PORT
  rob_slot_t: record
    used: boolean;
    tx: tx_t;
    id: id_t;
    filled: boolean;
    resp: resp_t;
    data: data_t;
  end;

  slot_fifo_t: record
    count: slotcount_t;
    item: array [0 .. ROB_SLOTS - 1] of slot_t;
  end;

var
  tx: array [tx_t] of tx_rec_t;
  sent: array [port_t] of txcount_t;
  admitted_writes: order_t;
  last_admitted: array [addr_t] of data_t;

  -- MASTERS
  master_writes: array [port_t] of tx_fifo_t;  -- AW order
  master_reads: array [port_t] of array [id_t] of tx_fifo_t;
  newest_seen: array [id_t] of array [addr_t] of order_t;  -- read port, model only

  -- PORTS
  port_aw: array [port_t] of tx_fifo_t;  -- waiting for admission
  port_ar: array [port_t] of tx_fifo_t;
  port_b: array [port_t] of tx_fifo_t;  -- B order
  rob: array [port_t] of array [slot_t] of rob_slot_t;
  rob_order: array [port_t] of array [id_t] of slot_fifo_t;

  -- CHANNEL
  queue: array [entry_t] of entry_rec_t;
  tags: array [entry_t] of tag_t;
  tag_count: qcount_t;
  phy: array [entry_t] of data_t;  -- read data in command order
  phy_count: qcount_t;
  mem: array [addr_t] of data_t;

  -- FREQUENCY SWITCH
  switching: boolean;
  switch_mode: switch_mode_t;
  switches_done: 0 .. SWITCHES;

-- FIFO HELPERS
procedure TxPush(var f: tx_fifo_t; t: tx_t);
begin
  if f.count = TX_PER_PORT then
    error "transaction FIFO overflow";
  end;
  f.item[f.count] := t;
  f.count := f.count + 1;
end;

procedure TxPop(var f: tx_fifo_t);
begin
  if f.count = 0 then
    error "transaction FIFO underflow";
  end;
  for i: 0 .. TX_PER_PORT - 2 do
    if i + 1 < f.count then
      f.item[i] := f.item[i + 1];
    end;
  end;
  f.count := f.count - 1;
  undefine f.item[f.count];
end;

procedure SlotPush(var f: slot_fifo_t; s: slot_t);
begin
  if f.count = ROB_SLOTS then
    error "ROB order FIFO overflow";
  end;
  f.item[f.count] := s;
  f.count := f.count + 1;
end;

procedure SlotRemove(var f: slot_fifo_t; s: slot_t);
var
  found: boolean;
begin
  found := false;
  for i: 0 .. ROB_SLOTS - 1 do
    if i < f.count then
      if f.item[i] = s then
        found := true;
      end;
      if found & i + 1 < f.count then
        f.item[i] := f.item[i + 1];
      end;
    end;
  end;
  if !found then
    error "ROB order FIFO lost a slot";
  end;
  f.count := f.count - 1;
  undefine f.item[f.count];
end;

-- QUEUE
function FreeEntries(): qcount_t;
var
  n: qcount_t;
begin
  n := 0;
  for e: entry_t do
    if !queue[e].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function Matched(e: entry_t): boolean;
begin
  return queue[e].valid & !queue[e].gone;
end;

procedure ClearEntry(e: entry_t);
begin
  undefine queue[e];
  queue[e].valid := false;
end;

-- A leaving entry releases every entry that waits on it.
procedure LeaveEvent(e: entry_t);
begin
  for i: entry_t do
    if queue[i].valid then
      queue[i].dep[e] := false;
    end;
  end;
end;

procedure Leave(e: entry_t);
begin
  if !queue[e].gone then
    LeaveEvent(e);
  end;
  ClearEntry(e);
end;

function Eligible(e: entry_t): boolean;
begin
  return queue[e].valid & !queue[e].issued
         & forall j: entry_t do !queue[e].dep[j] end;
end;

function QueueEmpty(): boolean;
begin
  return forall e: entry_t do !queue[e].valid end;
end;

-- ROB
procedure RobWrite(p: port_t; s: slot_t; r: resp_t; d: data_t);
begin
  if !rob[p][s].used | rob[p][s].filled then
    error "read return to a slot not waiting for data";
  end;
  rob[p][s].filled := true;
  rob[p][s].resp := r;
  if r = OKAY then
    rob[p][s].data := d;
  end;
end;

-- GUARDS
function CanAccept(p: port_t): boolean;
begin
  return sent[p] < TX_PER_PORT;
end;

function FreeSlot(p: port_t): boolean;
begin
  return exists s: slot_t do !rob[p][s].used end;
end;

function CanAdmit(p: port_t; w: boolean): boolean;
begin
  return !switching & FreeEntries() > 0
         & (w -> port_aw[p].count > 0) & (!w -> port_ar[p].count > 0);
end;

function CanB(p: port_t): boolean;
var
  t: tx_t;
begin
  if port_b[p].count = 0 then
    return false;
  end;
  t := port_b[p].item[0];
  return !B_AT_ADMISSION | tx[t].admitted;
end;

function CanPick(e: entry_t): boolean;
begin
  return Eligible(e) & !(switching & switch_mode = HOLD);
end;

function CanReturn(): boolean;
begin
  return phy_count > 0;
end;

function CanFail(): boolean;
begin
  return !ERRORS_ONLY_IN_HOLD | (switching & switch_mode = HOLD);
end;

function ReleaseHead(p: port_t; i: id_t): boolean;
var
  s: slot_t;
begin
  if rob_order[p][i].count = 0 then
    return false;
  end;
  s := rob_order[p][i].item[0];
  return rob[p][s].filled;
end;

function ReleaseAny(p: port_t; s: slot_t): boolean;
begin
  return rob[p][s].used & rob[p][s].filled;
end;

function CanRelease(p: port_t): boolean;
begin
  if ROB_ID_ORDER then
    return exists i: id_t do ReleaseHead(p, i) end;
  else
    return exists s: slot_t do ReleaseAny(p, s) end;
  end;
end;

function CanClockChange(): boolean;
begin
  return switching
         & (!SWITCH_WAITS_FOR_READS | tag_count = 0)
         & (switch_mode = DRAIN -> QueueEmpty());
end;

function WorkRemains(): boolean;
begin
  return exists t: tx_t do tx[t].started & !tx[t].done end | switching;
end;

function AllDone(): boolean;
begin
  return forall p: port_t do sent[p] = TX_PER_PORT end & !WorkRemains();
end;

-- Rules that move work already accepted, excluding new requests and a switch start.
function Progress(): boolean;
begin
  return exists p: port_t do
           CanAdmit(p, true) | CanAdmit(p, false) | CanB(p) | CanRelease(p)
         end
         | exists e: entry_t do CanPick(e) end
         | CanReturn() | CanClockChange();
end;

-- DATA RULES
-- A read may return the latest write acknowledged before its AR, or a later
-- write to its address.
procedure CheckAxiData(t: tx_t; v: data_t);
begin
  if v != 0 then
    assert "read returned another address" tx[v].addr = tx[t].addr;
  end;
  for w: tx_t do
    if tx[t].acked_before[w] then
      assert "read missed an acknowledged write"
        v != 0 & tx[w].admitted & tx[v].order >= tx[w].order;
    end;
  end;
end;

-- Reads of one ID to one address never go back to an older write.
procedure CheckIdCoherence(t: tx_t; v: data_t);
var
  rank: order_t;
begin
  rank := v = 0 ? 0 : tx[v].order;
  assert "read of an ID returned an older write than the read before it"
    rank >= newest_seen[tx[t].id][tx[t].addr];
  newest_seen[tx[t].id][tx[t].addr] := rank;
end;

-- START
startstate
begin
  for t: tx_t do
    undefine tx[t];
    tx[t].started := false;
    tx[t].done := false;
  end;
  admitted_writes := 0;
  for a: addr_t do
    last_admitted[a] := 0;
    mem[a] := 0;
    for i: id_t do
      newest_seen[i][a] := 0;
    end;
  end;
  for p: port_t do
    sent[p] := 0;
    undefine master_writes[p];
    master_writes[p].count := 0;
    undefine port_aw[p];
    port_aw[p].count := 0;
    undefine port_ar[p];
    port_ar[p].count := 0;
    undefine port_b[p];
    port_b[p].count := 0;
    for i: id_t do
      undefine master_reads[p][i];
      master_reads[p][i].count := 0;
      undefine rob_order[p][i];
      rob_order[p][i].count := 0;
    end;
    for s: slot_t do
      undefine rob[p][s];
      rob[p][s].used := false;
    end;
  end;
  for e: entry_t do
    ClearEntry(e);
  end;
  undefine tags;
  tag_count := 0;
  undefine phy;
  phy_count := 0;
  switching := false;
  undefine switch_mode;
  switches_done := 0;
end;

-- AXI ACCEPT
-- B follows AW order whatever the ID, so writes carry no ID here.
ruleset p: port_t; a: addr_t do
  rule "AW accepted"
    CanAccept(p)
  ==>
  var
    t: tx_t;
  begin
    t := p * TX_PER_PORT + sent[p] + 1;
    sent[p] := sent[p] + 1;
    tx[t].started := true;
    tx[t].write := true;
    tx[t].addr := a;
    tx[t].admitted := false;
    tx[t].b_given := false;
    TxPush(master_writes[p], t);
    TxPush(port_aw[p], t);
    TxPush(port_b[p], t);
  end;
end;

ruleset p: port_t; i: id_t; a: addr_t do
  -- The slot is reserved at the AR so that a read is never issued without one.
  rule "AR accepted"
    p = READ_PORT & CanAccept(p) & FreeSlot(p)
  ==>
  var
    t: tx_t;
    s: slot_t;
  begin
    t := p * TX_PER_PORT + sent[p] + 1;
    sent[p] := sent[p] + 1;
    tx[t].started := true;
    tx[t].write := false;
    tx[t].id := i;
    tx[t].addr := a;
    for w: tx_t do
      tx[t].acked_before[w] := tx[w].started & tx[w].write & tx[w].b_given
                               & tx[w].addr = a;
    end;
    TxPush(master_reads[p][i], t);
    TxPush(port_ar[p], t);
    s := 0;
    for k: slot_t do
      if !rob[p][k].used then
        s := k;
      end;
    end;
    rob[p][s].used := true;
    rob[p][s].tx := t;
    rob[p][s].id := i;
    rob[p][s].filled := false;
    SlotPush(rob_order[p][i], s);
  end;
end;

-- ADMISSION
ruleset p: port_t; w: boolean do
  rule "request admitted"
    CanAdmit(p, w)
  ==>
  var
    t: tx_t;
    e: entry_t;
    a: addr_t;
  begin
    if w then
      t := port_aw[p].item[0];
      TxPop(port_aw[p]);
    else
      t := port_ar[p].item[0];
      TxPop(port_ar[p]);
    end;
    a := tx[t].addr;
    for k: entry_t do
      if !queue[k].valid then
        e := k;
      end;
    end;

    -- dependency vector
    for j: entry_t do
      queue[e].dep[j] := false;
    end;
    for j: entry_t do
      if Matched(j) then
        if queue[j].addr = a then
          if w & queue[j].write & DEP_WRITE_AFTER_WRITE then
            queue[e].dep[j] := true;
          end;
          if w & !queue[j].write & DEP_WRITE_AFTER_READ then
            queue[e].dep[j] := true;
          end;
          if !w & queue[j].write & DEP_READ_AFTER_WRITE then
            queue[e].dep[j] := true;
          end;
        end;
      end;
    end;

    queue[e].valid := true;
    queue[e].write := w;
    queue[e].addr := a;
    queue[e].port := p;
    queue[e].issued := false;
    queue[e].retried := false;
    queue[e].gone := false;
    if w then
      queue[e].data := t;
      admitted_writes := admitted_writes + 1;
      tx[t].order := admitted_writes;
      tx[t].admitted := true;
      last_admitted[a] := t;
    else
      tx[t].expect := last_admitted[a];
      for k: slot_t do
        if rob[p][k].used & rob[p][k].tx = t then
          queue[e].slot := k;
        end;
      end;
    end;
  end;
end;

-- B RESPONSE
ruleset p: port_t do
  rule "B to master"
    CanB(p)
  ==>
  var
    t: tx_t;
  begin
    t := port_b[p].item[0];
    TxPop(port_b[p]);
    if master_writes[p].count = 0 then
      error "B with no write outstanding";
    end;
    if master_writes[p].item[0] != t then
      error "B out of AW order";
    end;
    TxPop(master_writes[p]);
    tx[t].b_given := true;
    if tx[t].admitted & !exists e: entry_t do
                           queue[e].valid & queue[e].write & queue[e].data = t
                         end then
      tx[t].done := true;
    end;
  end;
end;

-- COLUMN COMMAND
ruleset e: entry_t do
  rule "column command"
    CanPick(e)
  ==>
  var
    t: tx_t;
  begin
    if queue[e].write then
      -- WDB is read in the pick cycle, so the entry can be reused at once.
      t := queue[e].data;
      mem[queue[e].addr] := t;
      if tx[t].b_given then
        tx[t].done := true;
      end;
      Leave(e);
    else
      cover "read retried while a drain-mode switch waits"
        queue[e].retried & switching & switch_mode = DRAIN;
      if tag_count = QUEUE_DEPTH then
        error "tag FIFO overflow";
      end;
      queue[e].issued := true;
      tags[tag_count].entry := e;
      tags[tag_count].port := queue[e].port;
      tags[tag_count].slot := queue[e].slot;
      tags[tag_count].attempt := queue[e].retried ? 1 : 0;
      tag_count := tag_count + 1;
      phy[phy_count] := mem[queue[e].addr];
      phy_count := phy_count + 1;
    end;
  end;
end;

-- READ RETURN
ruleset err: boolean do
  rule "read return"
    CanReturn() & (err -> CanFail())
  ==>
  var
    d: data_t;
    g: tag_t;
    e: entry_t;
  begin
    d := phy[0];
    for k: 0 .. QUEUE_DEPTH - 2 do
      if k + 1 < phy_count then
        phy[k] := phy[k + 1];
      end;
    end;
    phy_count := phy_count - 1;
    undefine phy[phy_count];

    if tag_count = 0 then
      error "read return with no tag";
    end;
    g := tags[0];
    for k: 0 .. QUEUE_DEPTH - 2 do
      if k + 1 < tag_count then
        tags[k] := tags[k + 1];
      end;
    end;
    tag_count := tag_count - 1;
    undefine tags[tag_count];

    e := g.entry;
    if !queue[e].valid | queue[e].write | !queue[e].issued then
      error "read return for an entry not waiting for data";
    end;
    if (queue[e].retried ? 1 : 0) != g.attempt then
      error "read return with a stale attempt";
    end;

    if !err then
      RobWrite(g.port, g.slot, OKAY, d);
      Leave(e);
    elsif g.attempt = 0 then
      -- Re-armed in place, still matched by later admissions until its retry.
      queue[e].issued := false;
      queue[e].retried := true;
      if !READ_HELD_TO_RETRY then
        LeaveEvent(e);
        queue[e].gone := true;
      end;
    else
      RobWrite(g.port, g.slot, SLVERR, 0);
      Leave(e);
    end;
  end;
end;

-- R RELEASE
ruleset p: port_t; s: slot_t do
  rule "R to master"
    rob[p][s].used & rob[p][s].filled
    & (ROB_ID_ORDER -> ReleaseHead(p, rob[p][s].id)
                       & rob_order[p][rob[p][s].id].item[0] = s)
  ==>
  var
    t: tx_t;
    i: id_t;
  begin
    t := rob[p][s].tx;
    i := rob[p][s].id;
    if master_reads[p][i].count = 0 then
      error "R with no read outstanding";
    end;
    if master_reads[p][i].item[0] != t then
      error "R out of order within its ID";
    end;
    if rob[p][s].resp = OKAY then
      assert "read did not see the write ahead of it in the queue"
        rob[p][s].data = tx[t].expect;
      CheckAxiData(t, rob[p][s].data);
      CheckIdCoherence(t, rob[p][s].data);
    end;
    TxPop(master_reads[p][i]);
    SlotRemove(rob_order[p][i], s);
    undefine rob[p][s];
    rob[p][s].used := false;
    undefine tx[t];
    tx[t].started := true;
    tx[t].done := true;
    tx[t].write := false;
  end;
end;

-- FREQUENCY SWITCH
ruleset m: switch_mode_t do
  rule "switch starts"
    !switching & switches_done < SWITCHES
  ==>
  begin
    switching := true;
    switch_mode := m;
  end;
end;

rule "clock changes"
  CanClockChange()
==>
begin
  cover "failed read held across a hold-mode clock change"
    switch_mode = HOLD
    & exists e: entry_t do queue[e].valid & queue[e].retried & !queue[e].issued end;

  -- Reads still in the PHY are lost at the clock change.
  undefine phy;
  phy_count := 0;
  switching := false;
  undefine switch_mode;
  switches_done := switches_done + 1;
end;

rule "idle when done"
  AllDone()
==>
begin
end;

-- PROPERTIES
invariant "some rule moves accepted work"
  WorkRemains() -> Progress();

invariant "B only for a write in the queue"
  forall t: tx_t do
    tx[t].started & tx[t].write & tx[t].b_given -> tx[t].admitted
  end;

invariant "every entry waits only on valid entries"
  forall e: entry_t do
    queue[e].valid -> forall j: entry_t do queue[e].dep[j] -> queue[j].valid end
  end;

invariant "tag and PHY FIFOs agree"
  tag_count = phy_count;

liveness "all transactions complete"
  AllDone();

-- COVERS
cover "read retried"
  exists e: entry_t do queue[e].valid & queue[e].retried & !queue[e].issued end;

cover "retry pending behind a later write to its address"
  exists e: entry_t do
    exists j: entry_t do
      queue[e].valid & !queue[e].write & queue[e].retried
      & queue[j].valid & queue[j].write & queue[j].dep[e]
    end
  end;

cover "admission waits for a free entry"
  FreeEntries() = 0 & exists p: port_t do port_aw[p].count + port_ar[p].count > 0 end;

cover "B given while its write waits in the queue"
  exists t: tx_t do
    tx[t].started & tx[t].write & tx[t].b_given & !tx[t].done
  end;

cover "later read of an ID filled ahead of an earlier one"
  exists p: port_t do
    exists i: id_t do
      master_reads[p][i].count = 2
      & rob[p][rob_order[p][i].item[1]].filled
      & !rob[p][rob_order[p][i].item[0]].filled
    end
  end;

cover "SLVERR after two failures"
  exists p: port_t do
    exists s: slot_t do rob[p][s].used & rob[p][s].filled & rob[p][s].resp = SLVERR end
  end;
