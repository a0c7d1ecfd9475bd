-- Credit loop and pair resync between two adapters over two lossy planes.

const
  NumPlanes: 2;
  ChanDepth: 1;      -- messages in flight per sender and plane
  HostCells: 2;      -- cells the host offers a flow over the whole run
  GrantUnits: 2;     -- credit of one grant, in cell charges
  GrantCap: 2;       -- outstanding grants per flow
  ForgeMax: 3;       -- forged grants one node may send, together past GrantCap
  SkipMax: 2;        -- pair serves of one node that take a sequence number
  SeqLimit: 5;
  CumMax: 12;
  CountMax: 6;
  EpochCount: 4;     -- epochs 1 to 4 in rotation, 0 for none
  ResvMax: 12;
  CreditMax: 12;
  Start: 0;          -- start state checked by this run, 0 to 4

type
  Node: 0..1;
  Plane: 0..NumPlanes-1;
  Seq: 0..SeqLimit;
  Cum: 0..CumMax;
  Count: 0..CountMax;
  Epoch: 0..EpochCount;
  Cells: 0..HostCells;
  Slot: 0..ChanDepth-1;

  Phase: enum { Synced, Quiet, Hello, Commit, Respond };
  Kind: enum { MData, MReport, MGrant, MHello, MOffer, MCommit, MAck, MClassReq, MClassAck };
  Marks: array [Node] of boolean;

  -- Unused fields stay undefined.
  Msg: record
    kind: Kind;
    seq: Seq;            -- data sequence, report next send, answer next send
    rx_next: Seq;        -- answer: responder next expected
    cum: Cum;            -- data and report credit_cum
    count: Count;        -- grant count, report applied, answer grants issued
    applied: Count;      -- answer: grants applied by the responder
    backlog: Cells;      -- report: uncredited backlog
    epoch: Epoch;        -- also the tag of a class commit and its answer
    fresh: boolean;      -- hello: requester context is unsynchronized
    gpos: Cells;         -- ghost: position of a data cell in its flow
    old: Marks;          -- ghost: in flight, or answering one in flight, at a quiet start
  end;

  Chan: record
    count: 0..ChanDepth;
    slot: array [Slot] of Msg;
  end;

  Stored: record
    present: boolean;
    cum: Cum;
    gpos: Cells;
  end;

  State: record
    phase: Phase;
    epoch: Epoch;        -- epoch committed while in Commit, else 0
    wait: boolean;       -- in Commit, the commit waits for an answer slot
    commit_old: Marks;   -- ghost: marks of the offer the waiting commit answers
    offer: Epoch;        -- latest epoch offered to the peer
    served: Epoch;       -- latest epoch served for the peer
    class_busy: boolean; -- class resync of the peer's flow under way
    class_tag: Epoch;    -- tag of the latest class resync
    class_served: Epoch; -- tag of the last class commit served for the peer

    -- INGRESS: VOQ toward the peer
    backlog: Cells;
    credit: 0..CreditMax;
    applied: Count;
    cum: Cum;
    tx_next: Seq;

    -- EGRESS: credit scheduler for the peer
    issued: Count;
    resv: 0..ResvMax;
    last_cum: Cum;
    rpt_backlog: Cells;
    rpt_applied: Count;
    pend_valid: boolean;
    pend_cum: Cum;
    pend_next: Seq;

    -- EGRESS: resequencer context for the peer
    synced: boolean;
    rx_next: Seq;
    top: Seq;            -- highest sequence seen plus one
    stored: array [Seq] of Stored;

    -- GHOST BUDGETS
    host_left: Cells;
    flush_left: 0..1;
    resync_left: 0..1;
    skip_left: 0..SkipMax;
    silenced: boolean;        -- found the peer silent, not yet adopted
    forge_left: 0..ForgeMax;  -- grants ahead of the grants issued, as if forged
    forge_ahead: 0..ForgeMax; -- forged steps sent so far
  end;

var
  chan: array [Node] of array [Plane] of Chan;
  node: array [Node] of State;
  gsent: array [Node] of Cells;     -- ghost: cells sent on the flow from a node
  gdone: array [Node] of Cells;     -- ghost: last cell delivered on that flow
  forged: boolean;                  -- ghost: a forged grant has been sent

function Peer(n: Node): Node;
begin
  return 1 - n;
end;

function NextEpoch(e: Epoch): Epoch;
begin
  return e % EpochCount + 1;
end;

function Max(a: Seq; b: Seq): Seq;
begin
  if a > b then return a; else return b; end;
end;

-- CHANNELS

procedure Post(n: Node; p: Plane; m: Msg);
begin
  -- A full plane drops the message, which is the same as a loss.
  if chan[n][p].count < ChanDepth then
    chan[n][p].slot[chan[n][p].count] := m;
    chan[n][p].count := chan[n][p].count + 1;
  end;
end;

procedure Pop(n: Node; p: Plane);
begin
  for i: Slot do
    if i + 1 < chan[n][p].count then
      chan[n][p].slot[i] := chan[n][p].slot[i + 1];
    end;
  end;
  chan[n][p].count := chan[n][p].count - 1;
  undefine chan[n][p].slot[chan[n][p].count];
end;

procedure Blank(var m: Msg; k: Kind);
begin
  undefine m;
  m.kind := k;
  for i: Node do m.old[i] := false; end;
end;

function InFlight(n: Node; k: Kind): boolean;
begin
  return exists p: Plane do exists i: Slot do
    i < chan[n][p].count & chan[n][p].slot[i].kind = k
  end end;
end;

function AnswerNeeded(k: Kind): boolean;
begin
  return k = MHello | k = MOffer | k = MCommit | k = MClassReq;
end;

function HandshakeInFlight(): boolean;
begin
  return exists n: Node do
    InFlight(n, MOffer) | InFlight(n, MCommit) | InFlight(n, MAck)
  end;
end;

function OldInFlight(n: Node): boolean;
begin
  return exists s: Node do exists p: Plane do exists i: Slot do
    i < chan[s][p].count & chan[s][p].slot[i].old[n]
  end end end;
end;

-- EGRESS RELEASE IN SEQUENCE ORDER

procedure Release(d: Node; c: Cum);
begin
  -- A count beyond the grant bytes issued is a bad release and releases nothing.
  assert forged | c <= node[d].issued * GrantUnits "release beyond the bytes granted";
  if c > node[d].last_cum & c <= node[d].issued * GrantUnits then
    assert node[d].resv >= c - node[d].last_cum "reservation released twice";
    node[d].resv := node[d].resv - (c - node[d].last_cum);
    node[d].last_cum := c;
  end;
end;

procedure Deliver(d: Node; s: Seq);
begin
  assert node[d].stored[s].gpos > gdone[Peer(d)] "cell delivered twice or out of order";
  gdone[Peer(d)] := node[d].stored[s].gpos;
  Release(d, node[d].stored[s].cum);
  node[d].stored[s].present := false;
  undefine node[d].stored[s].cum;
  undefine node[d].stored[s].gpos;
end;

procedure Settle(d: Node);
begin
  while node[d].rx_next < SeqLimit & node[d].stored[node[d].rx_next].present do
    Deliver(d, node[d].rx_next);
    node[d].rx_next := node[d].rx_next + 1;
  end;
  node[d].top := Max(node[d].top, node[d].rx_next);
  if node[d].pend_valid & node[d].rx_next >= node[d].pend_next then
    Release(d, node[d].pend_cum);
    node[d].pend_valid := false;
    undefine node[d].pend_cum;
    undefine node[d].pend_next;
  end;
end;

-- Moves a context forward to a target through skips and releases, never by overwrite.
procedure Advance(d: Node; target: Seq);
begin
  assert target >= node[d].rx_next "context moved backwards";
  while node[d].rx_next < target do
    if node[d].stored[node[d].rx_next].present then
      Deliver(d, node[d].rx_next);
    end;
    node[d].rx_next := node[d].rx_next + 1;
  end;
  Settle(d);
end;

procedure ClearEgress(d: Node; c: Cum);
begin
  node[d].resv := 0;
  node[d].last_cum := c;
  node[d].rpt_backlog := 0;
  node[d].rpt_applied := node[d].issued;
  node[d].pend_valid := false;
  undefine node[d].pend_cum;
  undefine node[d].pend_next;
end;

-- RESYNC

procedure Offer(n: Node; q: Plane; old: Marks);
var m: Msg;
begin
  if node[n].offer = node[n].served then
    node[n].offer := NextEpoch(node[n].offer);
  end;
  Blank(m, MOffer);
  m.old := old;
  m.epoch := node[n].offer;
  Post(n, q, m);
end;

procedure Answer(n: Node; q: Plane; old: Marks);
var m: Msg;
begin
  Blank(m, MAck);
  m.old := old;
  m.epoch := node[n].served;
  m.rx_next := node[n].rx_next;
  m.seq := node[n].tx_next;
  m.count := node[n].issued;
  m.applied := node[n].applied;
  Post(n, q, m);
end;

procedure Serve(n: Node);
begin
  if node[n].synced then
    Advance(n, node[n].top);
  else
    node[n].synced := true;
    node[n].top := node[n].rx_next;
  end;
  ClearEgress(n, node[n].issued * GrantUnits);
  node[n].cum := node[n].cum + node[n].credit;
  node[n].credit := 0;
  -- The serve takes a sequence number, so a context that skipped one for a silent
  -- source is not past the answer's next send.
  if node[n].skip_left > 0 then
    assert node[n].tx_next < SeqLimit "sequence space of the model used up";
    node[n].skip_left := node[n].skip_left - 1;
    node[n].tx_next := node[n].tx_next + 1;
  end;
  node[n].phase := Synced;
  node[n].wait := false;
  undefine node[n].commit_old;
  node[n].silenced := false;
end;

procedure Adopt(n: Node; m: Msg);
begin
  node[n].applied := m.count;
  node[n].credit := 0;
  node[n].cum := m.count * GrantUnits;
  node[n].tx_next := m.rx_next;
  -- The answer carries no credit_cum: the responder returned all its credit, so its
  -- credit_cum is its applied count in grant bytes.
  node[n].issued := m.applied;
  ClearEgress(n, m.applied * GrantUnits);
  if node[n].synced then
    Advance(n, m.seq);
    assert node[n].rx_next = m.seq "adoption ends beyond the answer's next send";
  else
    node[n].synced := true;
    node[n].rx_next := m.seq;
    node[n].top := m.seq;
  end;
  node[n].phase := Synced;
  node[n].epoch := 0;
  node[n].wait := false;
  undefine node[n].commit_old;
  node[n].silenced := false;
end;

-- Class resync: the source returns its credit and answers with its counts, and the
-- destination takes them for its egress side alone.
procedure ClassAnswer(n: Node; q: Plane; tag: Epoch; old: Marks);
var m: Msg;
begin
  -- A repeat of the commit served last is answered again without a second serve.
  if tag != node[n].class_served then
    node[n].cum := node[n].cum + node[n].credit;
    node[n].credit := 0;
    node[n].class_served := tag;
  end;
  Blank(m, MClassAck);
  m.old := old;
  m.epoch := tag;
  m.seq := node[n].tx_next;
  m.applied := node[n].cum / GrantUnits;
  Post(n, q, m);
end;

procedure ClassAdopt(n: Node; m: Msg);
begin
  node[n].issued := m.applied;
  ClearEgress(n, m.applied * GrantUnits);
  -- A context at or past the source's next send stays.
  if node[n].synced & m.seq > node[n].rx_next then
    Advance(n, m.seq);
  end;
  node[n].class_busy := false;
end;

procedure GoQuiet(n: Node);
begin
  node[n].phase := Quiet;
  node[n].epoch := 0;
  node[n].wait := false;
  undefine node[n].commit_old;
  node[n].class_busy := false;
  for s: Node do for p: Plane do for i: Slot do
    if i < chan[s][p].count then chan[s][p].slot[i].old[n] := true; end;
  end end end;
end;

procedure ResetNode(n: Node);
begin
  node[n].offer := 0;
  node[n].served := 0;
  node[n].class_tag := 0;
  node[n].class_served := 0;
  node[n].backlog := 0;
  node[n].credit := 0;
  node[n].applied := 0;
  node[n].cum := 0;
  node[n].tx_next := 0;
  node[n].issued := 0;
  node[n].resv := 0;
  node[n].last_cum := 0;
  node[n].rpt_backlog := 0;
  node[n].rpt_applied := 0;
  node[n].pend_valid := false;
  undefine node[n].pend_cum;
  undefine node[n].pend_next;
  node[n].synced := false;
  node[n].silenced := false;
  node[n].rx_next := 0;
  node[n].top := 0;
  for s: Seq do
    node[n].stored[s].present := false;
    undefine node[n].stored[s].cum;
    undefine node[n].stored[s].gpos;
  end;
  GoQuiet(n);
end;

-- RECEIVE

procedure Receive(d: Node; m: Msg; q: Plane);
var s: Node;
begin
  s := Peer(d);
  switch m.kind
  case MData:
    if node[d].phase = Synced & node[s].phase = Synced & node[d].synced then
      assert m.seq < node[s].tx_next "cell from beyond the sender's next sequence";
    end;
    -- Cells of a pair in resync, or of a class in class resync, are dropped before they
    -- take buffer.
    if node[d].phase != Synced | node[d].class_busy then
      return;
    end;
    if node[d].synced & m.seq >= node[d].rx_next & !node[d].stored[m.seq].present then
      -- A cell charged beyond the grant bytes issued is dropped on arrival, and its
      -- sequence number becomes a gap.
      if m.cum > node[d].issued * GrantUnits then
        assert forged "cell charged beyond the bytes granted";
        node[d].top := Max(node[d].top, m.seq + 1);
        return;
      end;
      node[d].stored[m.seq].present := true;
      node[d].stored[m.seq].cum := m.cum;
      node[d].stored[m.seq].gpos := m.gpos;
      node[d].top := Max(node[d].top, m.seq + 1);
      Settle(d);
    end;

  case MReport:
    -- Catch-up: a report ahead of the grants issued by up to the cap, with its bytes
    -- within its own count, moves issued up to it and reserves the difference.
    if node[d].phase = Synced & m.count > node[d].issued then
      assert forged "report acknowledges a grant never issued";
      if m.count - node[d].issued <= GrantCap & m.cum <= m.count * GrantUnits then
        node[d].resv := node[d].resv + (m.count - node[d].issued) * GrantUnits;
        node[d].issued := m.count;
      elsif m.count - node[d].issued > GrantCap then
        -- Too far ahead to catch up: the class resyncs, unless it already does. Nothing
        -- more is granted until a report is kept, so no grant can count beyond the
        -- source's applied count at its serve.
        if !node[d].class_busy then
          node[d].class_busy := true;
          node[d].class_tag := NextEpoch(node[d].class_tag);
        end;
        node[d].rpt_backlog := 0;
        return;
      end;
    end;
    if node[d].phase = Synced & m.count <= node[d].issued then
      node[d].rpt_backlog := m.backlog;
      node[d].rpt_applied := m.count;
      assert node[d].rpt_applied <= node[d].issued "report acknowledges a grant never issued";
      assert m.cum <= node[d].issued * GrantUnits "report returns bytes never granted";
      if node[d].pend_valid then
        if m.cum > node[d].pend_cum then node[d].pend_cum := m.cum; end;
        node[d].pend_next := Max(node[d].pend_next, m.seq);
      else
        node[d].pend_valid := true;
        node[d].pend_cum := m.cum;
        node[d].pend_next := m.seq;
      end;
      -- The next send sequence of a report opens a gap for a lost tail cell.
      node[d].top := Max(node[d].top, m.seq);
      Settle(d);
    end;

  case MGrant:
    if node[d].phase = Synced & node[s].phase = Synced & !forged then
      assert m.count <= node[s].issued "grant beyond the grants issued";
    end;
    if node[d].phase = Synced & m.count > node[d].applied
       & m.count - node[d].applied <= GrantCap then
      node[d].credit := node[d].credit + (m.count - node[d].applied) * GrantUnits;
      node[d].applied := m.count;
    end;

  case MHello:
    if node[d].phase = Synced | node[d].phase = Respond then
      Offer(d, q, m.old);
    elsif (node[d].phase = Hello | node[d].phase = Commit)
          & ((node[d].synced & m.fresh) | (node[d].synced = !m.fresh & d > s)) then
      -- Collision: the side that kept its state answers, else the higher number.
      node[d].phase := Respond;
      node[d].epoch := 0;
      node[d].wait := false;
      undefine node[d].commit_old;
      Offer(d, q, m.old);
    end;

  case MOffer:
    -- The commit is sent once the peer holds an answer slot.
    if node[d].phase = Hello then
      node[d].phase := Commit;
      node[d].epoch := m.epoch;
      node[d].wait := true;
      node[d].commit_old := m.old;
    end;

  case MCommit:
    if node[d].phase = Synced | node[d].phase = Respond then
      if m.epoch = node[d].offer & node[d].offer != node[d].served then
        Serve(d);
        node[d].served := m.epoch;
        node[d].epoch := 0;
        Answer(d, q, m.old);
      elsif m.epoch = node[d].served & node[d].served != 0 then
        Answer(d, q, m.old);
      end;
    end;

  case MAck:
    if node[d].phase = Commit & m.epoch = node[d].epoch then
      Adopt(d, m);
    end;

  case MClassReq:
    if node[d].phase = Synced then
      ClassAnswer(d, q, m.epoch, m.old);
    end;

  case MClassAck:
    if node[d].phase = Synced & node[d].class_busy & m.epoch = node[d].class_tag then
      ClassAdopt(d, m);
    end;
  end;
end;

-- RULES

ruleset n: Node do

  rule "host offers a cell"
    node[n].host_left > 0 & node[n].backlog < HostCells
  ==>
  begin
    node[n].host_left := node[n].host_left - 1;
    node[n].backlog := node[n].backlog + 1;
  end;

  rule "VOQ flush"
    node[n].phase = Synced & node[n].flush_left > 0 & node[n].tx_next < SeqLimit
  ==>
  begin
    -- A flush uses up one sequence number and leaves its credit to be returned.
    node[n].flush_left := 0;
    node[n].backlog := 0;
    node[n].tx_next := node[n].tx_next + 1;
  end;

  rule "gap skip"
    node[n].synced & node[n].rx_next < node[n].top & !node[n].stored[node[n].rx_next].present
  ==>
  begin
    node[n].rx_next := node[n].rx_next + 1;
    Settle(n);
  end;

  rule "reset"
    node[n].resync_left > 0
  ==>
  begin
    node[n].resync_left := 0;
    ResetNode(n);
  end;

  rule "software resync"
    node[n].resync_left > 0 & node[n].phase = Synced
  ==>
  begin
    node[n].resync_left := 0;
    GoQuiet(n);
  end;

  -- Nothing of the peer arrived for two silent periods while grants of it are reserved,
  -- though its last messages may still be in flight. The egress side is served with the
  -- context flushed past the highest seen and by at least one sequence number, and the
  -- pair resyncs as not fresh. The pair leaves synchronization at once, so nothing more
  -- is granted, and its hello waits a quiet time, so every grant in flight lands before
  -- the peer's serve (C6).
  rule "source found silent"
    node[n].resync_left > 0 & Start = 2 & n = 0 & node[n].phase = Synced & node[n].synced
    & node[n].resv > 0 & node[n].rx_next < SeqLimit
  ==>
  begin
    node[n].resync_left := 0;
    Advance(n, Max(node[n].top, node[n].rx_next + 1));
    ClearEgress(n, node[n].issued * GrantUnits);
    node[n].silenced := true;
    GoQuiet(n);
  end;

  rule "resync never comes"
    node[n].resync_left > 0
  ==>
  begin
    node[n].resync_left := 0;
  end;

  rule "quiet time over"
    node[n].phase = Quiet & !OldInFlight(n)
  ==>
  begin
    node[n].phase := Hello;
  end;

  -- The retry timer is longer than a round trip, so nothing of the attempt is left.
  -- A commit waiting for an answer slot is left alone.
  rule "resync attempt restarts"
    (node[n].phase = Commit | node[n].phase = Respond) & !node[n].wait
    & !HandshakeInFlight()
  ==>
  begin
    node[n].phase := Hello;
    node[n].epoch := 0;
  end;

  ruleset p: Plane do

    rule "send data"
      node[n].phase = Synced & node[n].backlog > 0 & node[n].credit > 0
      & node[n].tx_next < SeqLimit & chan[n][p].count < ChanDepth
    ==>
    var m: Msg;
    begin
      node[n].backlog := node[n].backlog - 1;
      node[n].credit := node[n].credit - 1;
      node[n].cum := node[n].cum + 1;
      gsent[n] := gsent[n] + 1;
      Blank(m, MData);
      m.seq := node[n].tx_next;
      m.cum := node[n].cum;
      m.gpos := gsent[n];
      node[n].tx_next := node[n].tx_next + 1;
      Post(n, p, m);
    end;

    -- One report in flight per flow, as if the rate limit exceeded the fabric delay.
    rule "send report"
      node[n].phase = Synced & chan[n][p].count < ChanDepth & !InFlight(n, MReport)
    ==>
    var m: Msg;
    begin
      -- Credit beyond the backlog goes back with this report.
      if node[n].credit > node[n].backlog then
        node[n].cum := node[n].cum + (node[n].credit - node[n].backlog);
        node[n].credit := node[n].backlog;
      end;
      Blank(m, MReport);
      m.backlog := node[n].backlog - node[n].credit;
      m.count := node[n].applied;
      m.cum := node[n].cum;
      m.seq := node[n].tx_next;
      Post(n, p, m);
    end;

    rule "issue grant"
      node[n].phase = Synced & chan[n][p].count < ChanDepth
      & node[n].issued - node[n].rpt_applied < GrantCap
      & node[n].rpt_backlog > (node[n].issued - node[n].rpt_applied) * GrantUnits
    ==>
    var m: Msg;
    begin
      node[n].issued := node[n].issued + 1;
      node[n].resv := node[n].resv + GrantUnits;
      Blank(m, MGrant);
      m.count := node[n].issued;
      Post(n, p, m);
    end;

    rule "credit sync"
      node[n].phase = Synced & chan[n][p].count < ChanDepth
      & node[n].issued > node[n].rpt_applied & !InFlight(n, MGrant)
    ==>
    var m: Msg;
    begin
      Blank(m, MGrant);
      m.count := node[n].issued;
      Post(n, p, m);
    end;

    rule "send hello"
      node[n].phase = Hello & chan[n][p].count < ChanDepth & !InFlight(n, MHello)
    ==>
    var m: Msg;
    begin
      Blank(m, MHello);
      m.fresh := !node[n].synced;
      Post(n, p, m);
    end;

    -- One class commit in flight at a time stands for the retry timer.
    rule "send class commit"
      node[n].class_busy & node[n].phase = Synced & chan[n][p].count < ChanDepth
      & !InFlight(n, MClassReq)
    ==>
    var m: Msg;
    begin
      Blank(m, MClassReq);
      m.epoch := node[n].class_tag;
      Post(n, p, m);
    end;

    -- With one peer a slot is always free, after any delay.
    rule "answer slot taken, commit sent"
      node[n].phase = Commit & node[n].wait & chan[n][p].count < ChanDepth
    ==>
    var m: Msg;
    begin
      Blank(m, MCommit);
      m.old := node[n].commit_old;
      m.epoch := node[n].epoch;
      node[n].wait := false;
      undefine node[n].commit_old;
      Post(n, p, m);
    end;

    rule "resend commit"
      node[n].phase = Commit & !node[n].wait & chan[n][p].count < ChanDepth
      & !InFlight(n, MCommit)
    ==>
    var m: Msg;
    begin
      Blank(m, MCommit);
      m.epoch := node[n].epoch;
      Post(n, p, m);
    end;

    -- Grants one step further ahead of the grants issued each, which pass every message
    -- check. Each is within the cap of the one before, so together they can pass it.
    rule "forged grant"
      node[n].forge_left > 0 & node[n].phase = Synced & chan[n][p].count < ChanDepth
      & node[n].issued + node[n].forge_ahead < CountMax
    ==>
    var m: Msg;
    begin
      node[n].forge_left := node[n].forge_left - 1;
      node[n].forge_ahead := node[n].forge_ahead + 1;
      forged := true;
      Blank(m, MGrant);
      m.count := node[n].issued + node[n].forge_ahead;
      Post(n, p, m);
    end;

    rule "plane loses a message"
      chan[n][p].count > 0
    ==>
    begin
      Pop(n, p);
    end;

    rule "plane delivers a message"
      chan[n][p].count > 0 & !AnswerNeeded(chan[n][p].slot[0].kind)
    ==>
    var m: Msg;
    begin
      m := chan[n][p].slot[0];
      Pop(n, p);
      Receive(Peer(n), m, p);
    end;

    ruleset q: Plane do

      -- The answer to a resync message may leave on either plane.
      rule "plane delivers a resync message"
        chan[n][p].count > 0 & AnswerNeeded(chan[n][p].slot[0].kind)
      ==>
      var m: Msg;
      begin
        m := chan[n][p].slot[0];
        Pop(n, p);
        Receive(Peer(n), m, q);
      end;

      rule "plane duplicates a message"
        chan[n][p].count > 0 & chan[n][q].count < ChanDepth
      ==>
      begin
        Post(n, q, chan[n][p].slot[0]);
      end;

    end;
  end;
end;

procedure Init();
begin
  for n: Node do
    for p: Plane do
      chan[n][p].count := 0;
      for i: Slot do undefine chan[n][p].slot[i]; end;
    end;
    node[n].phase := Synced;
    node[n].epoch := 0;
    node[n].offer := 0;
    node[n].served := 0;
    node[n].class_busy := false;
    node[n].class_tag := 0;
    node[n].class_served := 0;
    node[n].backlog := 0;
    node[n].credit := 0;
    node[n].applied := 0;
    node[n].cum := 0;
    node[n].tx_next := 0;
    node[n].issued := 0;
    node[n].resv := 0;
    node[n].last_cum := 0;
    node[n].rpt_backlog := 0;
    node[n].rpt_applied := 0;
    node[n].pend_valid := false;
    undefine node[n].pend_cum;
    undefine node[n].pend_next;
    node[n].synced := true;
    node[n].rx_next := 0;
    node[n].top := 0;
    for s: Seq do
      node[n].stored[s].present := false;
      undefine node[n].stored[s].cum;
      undefine node[n].stored[s].gpos;
    end;
    node[n].host_left := 0;
    node[n].flush_left := 0;
    node[n].resync_left := 0;
    node[n].forge_left := 0;
    node[n].forge_ahead := 0;
    node[n].skip_left := SkipMax;
    node[n].silenced := false;
    node[n].wait := false;
    undefine node[n].commit_old;
    gsent[n] := 0;
    gdone[n] := 0;
  end;
  forged := false;
end;

-- The five start states are checked in separate runs, one per value of Start, so each
-- run stays within the time limit. A state reachable from several is checked in each.
startstate "scenario"
begin
  Init();
  switch Start
  case 0:
    -- Credit loop in depth: node 0 sends, flushes and sees every loss, node 1 only grants.
    node[0].host_left := HostCells;
    node[0].flush_left := 1;
  case 1:
    -- Node 0 resyncs while its own cell, grants for it and their reports are in flight.
    node[0].host_left := 1;
    node[0].resync_left := 1;
  case 2:
    -- Node 0 resyncs, or finds node 1 silent, while cells, grants and reports of node 1's
    -- flow are in flight.
    node[1].host_left := 1;
    node[0].resync_left := 1;
  case 3:
    -- Node 1 sends up to ForgeMax forged grants, each a step further ahead of its
    -- grants issued, while node 0 sends one cell.
    node[0].host_left := 1;
    node[1].forge_left := ForgeMax;
  case 4:
    -- Both nodes may reset or resync once, so their requests can collide.
    for n: Node do node[n].resync_left := 1; end;
  else
    error "no such start state";
  end;
end;

-- PROPERTIES

-- Cells a destination will still write for the flow from s: stored, or in flight and not late.
function Pending(s: Node): 0..SeqLimit;
var d: Node; c: 0..SeqLimit;
begin
  d := Peer(s);
  c := 0;
  if node[d].synced then
    for k: Seq do
      if k >= node[d].rx_next & k < SeqLimit
         & (node[d].stored[k].present
            | exists p: Plane do exists i: Slot do
                i < chan[s][p].count & chan[s][p].slot[i].kind = MData
                & chan[s][p].slot[i].seq = k
              end end) then
        c := c + 1;
      end;
    end;
  end;
  return c;
end;

-- Credit toward a destination whose context is unsynchronized only buys cells it drops.
-- After a forged grant this holds again once the destination has caught up. A source
-- found silent may hold credit until its serve, so the check waits for the adoption.
invariant "usable credit and cells in flight are reserved"
  forall s: Node do
    (node[Peer(s)].synced & !node[Peer(s)].silenced
     & (!forged | node[s].applied <= node[Peer(s)].issued))
      -> node[Peer(s)].resv >= (node[s].phase = Synced ? node[s].credit : 0) + Pending(s)
  end;

invariant "credit plus bytes used or returned equals grant bytes applied"
  forall n: Node do node[n].credit + node[n].cum = node[n].applied * GrantUnits end;

invariant "reservation plus bytes released equals grant bytes issued"
  forall n: Node do node[n].resv + node[n].last_cum = node[n].issued * GrantUnits end;

invariant "applied grants were issued"
  forall s: Node do
    (node[s].phase = Synced & node[Peer(s)].phase = Synced & !forged)
      -> node[s].applied <= node[Peer(s)].issued
  end;

invariant "context never passes the sender"
  forall s: Node do
    (node[s].phase = Synced & node[Peer(s)].phase = Synced & node[Peer(s)].synced)
      -> node[Peer(s)].rx_next <= node[s].tx_next
  end;

-- A reset or resync clears everything, so each goal must be reachable without one.
function NoResyncLeft(): boolean;
begin
  return forall n: Node do node[n].resync_left = 0 end;
end;

liveness "reservations can return to zero"
  NoResyncLeft() -> forall n: Node do node[n].resv = 0 end;

liveness "every backlog can leave"
  NoResyncLeft() -> forall n: Node do node[n].backlog = 0 end;

liveness "every resync can finish"
  NoResyncLeft() -> forall n: Node do node[n].phase = Synced & node[n].synced end;

liveness "every class resync can finish"
  forall n: Node do !node[n].class_busy end;
