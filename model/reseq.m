-- Resequencer pipeline for one context, cycle by cycle, with its table and stash.

const
  SeqCount: 6;       -- sequence space, so the run wraps
  Window: 3;         -- d below Window is stored, d from SeqCount - Window is late
  Cells: 7;          -- cells the source sends over the whole run, past one wrap
  PlaneDepth: 1;
  Ways: 2;
  NumPlanes: 2;

type
  Seq: 0..SeqCount-1;
  Abs: 0..Cells;
  Plane: 0..NumPlanes-1;
  Bank: 0..1;
  Way: 0..Ways-1;
  Depth: 0..PlaneDepth-1;

  -- A slot holds nothing, an entry of another context, or one of ours.
  Owner: enum { Free, Foreign, Ours };
  Slot: record
    owner: Owner;
    seq: Seq;
    abs: Abs;        -- ghost: position of the cell in the flow
  end;

  Cell: record
    seq: Seq;
    abs: Abs;
  end;

  Fifo: record
    count: 0..PlaneDepth;
    cell: array [Depth] of Cell;
  end;

  Insert: record
    valid: boolean;
    seq: Seq;
    abs: Abs;
    plane: Plane;
    seen: boolean;   -- key found by the table read one stage earlier
  end;

  Lookup: record
    valid: boolean;
    seq: Seq;
    hit: boolean;    -- result of the table read in the issue cycle
  end;

var
  -- SOURCE AND PLANES
  tx: Abs;
  plane: array [Plane] of Fifo;
  flush_left: 0..1;

  -- CONTEXT
  next: Seq;
  top: Seq;                              -- highest sequence seen plus one
  count: 0..2*Ways+1;                    -- cells stored in the table and stash
  evidence: array [Plane] of boolean;    -- plane delivered a cell above next
  timer_run: boolean;
  timer_top: Seq;                        -- top recorded when the timer started
  skip_run: boolean;
  skip_end: Seq;                         -- skip missing cells up to here, exclusive

  -- TABLE: one set per bank, selected by the low sequence bit
  table: array [Bank] of array [Way] of Slot;
  stash: Slot;

  -- PIPELINE
  i2: Insert;                            -- table read for a free way and the key
  i3: Insert;                            -- write, drop or release
  written: Insert;                       -- key written last cycle, unseen by reads issued then
  lookup: Lookup;                        -- compared this cycle
  start: boolean;                        -- issue a lookup for next this cycle

  -- GHOST
  next_abs: Abs;
  idle_skip: 0..3;                       -- cycles a skip has waited with nothing stored

function Dist(s: Seq; base: Seq): Seq;
begin
  return (s + SeqCount - base) % SeqCount;
end;

function Succ(s: Seq): Seq;
begin
  return (s + 1) % SeqCount;
end;

function Present(s: Seq): boolean;
begin
  return (exists w: Way do table[s % 2][w].owner = Ours & table[s % 2][w].seq = s end)
         | (stash.owner = Ours & stash.seq = s);
end;

function Occupied(): 0..2*Ways+1;
var c: 0..2*Ways+1;
begin
  c := 0;
  for b: Bank do for w: Way do
    if table[b][w].owner = Ours then c := c + 1; end;
  end end;
  if stash.owner = Ours then c := c + 1; end;
  return c;
end;

procedure FreeSlot(var slot: Slot);
begin
  slot.owner := Free;
  undefine slot.seq;
  undefine slot.abs;
end;

procedure Remove(s: Seq);
begin
  for w: Way do
    if table[s % 2][w].owner = Ours & table[s % 2][w].seq = s then
      FreeSlot(table[s % 2][w]);
    end;
  end;
  if stash.owner = Ours & stash.seq = s then
    FreeSlot(stash);
  end;
  count := count - 1;
end;

-- Moves next on by one, releasing a cell of that position or skipping it.
procedure Step(is_release: boolean; cell_abs: Abs);
begin
  if is_release then
    assert cell_abs = next_abs "release out of order or of a stale entry";
  end;
  next := Succ(next);
  next_abs := next_abs + 1;
  for p: Plane do evidence[p] := false; end;
  if skip_run & next = skip_end then
    skip_run := false;
    undefine skip_end;
  end;
  if timer_run & next = timer_top then
    timer_run := false;
    undefine timer_top;
  end;
  if Dist(top, next) > Window then
    top := next;
  end;
end;

-- Moves next over a run that holds nothing in one step, with one gap item.
procedure Jump(target: Seq);
var run: Seq;
begin
  run := Dist(target, next);
  assert run > 0 "empty move";
  assert count = 0 "one-step move over stored cells";
  if Dist(top, next) <= run then
    top := target;
  end;
  if timer_run & Dist(timer_top, next) <= run then
    timer_run := false;
    undefine timer_top;
  end;
  if skip_run & Dist(skip_end, next) <= run then
    skip_run := false;
    undefine skip_end;
  end;
  next := target;
  next_abs := next_abs + run;
  for p: Plane do evidence[p] := false; end;
end;

procedure Empty(var stage: Insert);
begin
  stage.valid := false;
  undefine stage.seq;
  undefine stage.abs;
  undefine stage.plane;
  undefine stage.seen;
end;

procedure StartSkip(target: Seq);
begin
  if Dist(target, next) > 0 & (!skip_run | Dist(target, next) > Dist(skip_end, next)) then
    skip_run := true;
    skip_end := target;
  end;
end;

-- CYCLE

procedure Cycle(arrive: boolean; from: Plane; keep: boolean; expire: boolean; flush: boolean);
var
  issue: boolean;      -- the cascade continues with a lookup for the new next
  start_next: boolean;
  wrote: Insert;       -- written this cycle
  cell: Cell;
  d: Seq;
  done: boolean;
  placed: boolean;
  abs_of: Abs;
  hit: boolean;
  held: 0..2*Ways+3;   -- cells stored or in the pipeline at the start of the cycle
  arrived: 0..1;
  released: 0..2;
  dropped: 0..1;
begin
  held := Occupied() + (i2.valid ? 1 : 0) + (i3.valid ? 1 : 0);
  arrived := 0;
  released := 0;
  dropped := 0;
  issue := false;
  start_next := false;
  Empty(wrote);

  -- LOOKUP COMPARE: table read, then the write it missed, then the insert being written
  if lookup.valid then
    assert lookup.seq = next "cascade lookup not at next";
    hit := true;
    if lookup.hit then
      abs_of := 0;
      for w: Way do
        if table[next % 2][w].owner = Ours & table[next % 2][w].seq = next then
          abs_of := table[next % 2][w].abs;
        end;
      end;
      if stash.owner = Ours & stash.seq = next then abs_of := stash.abs; end;
      Remove(next);
      Step(true, abs_of);
    elsif written.valid & written.seq = next then
      Remove(next);
      Step(true, written.abs);
    elsif i3.valid & i3.seq = next then
      -- A pending match is a hit and the insert is taken out of the pipeline.
      Step(true, i3.abs);
      Empty(i3);
    else
      hit := false;
    end;
    if hit then
      released := released + 1;
    end;

    -- The cascade ends at its first miss or when nothing is left stored. A pending skip
    -- then takes the rest of its run in one step.
    if count = 0 then
      if skip_run then
        Jump(skip_end);
      end;
    elsif hit then
      issue := true;
    elsif skip_run then
      assert !(i3.valid & i3.seq = next) "skip discards a cell in the write stage";
      Step(false, 0);
      issue := true;
    end;
  end;

  -- INSERT WRITE
  if i3.valid then
    d := Dist(i3.seq, next);
    done := true;
    if d >= SeqCount - Window then
      dropped := 1;                         -- duplicate or late
    elsif d >= Window then
      dropped := 1;                         -- out of window
    elsif i3.seen | (written.valid & written.seq = i3.seq) then
      dropped := 1;                         -- key already stored
    elsif d = 0 & !issue & !start then
      Step(true, i3.abs);                   -- released instead of stored
      released := released + 1;
      if count > 0 then
        start_next := true;
      end;
    else
      done := false;
    end;
    if !done then
      placed := false;
      for w: Way do
        if !placed & table[i3.seq % 2][w].owner = Free then
          table[i3.seq % 2][w].owner := Ours;
          table[i3.seq % 2][w].seq := i3.seq;
          table[i3.seq % 2][w].abs := i3.abs;
          placed := true;
        end;
      end;
      if !placed & stash.owner = Free then
        stash.owner := Ours;
        stash.seq := i3.seq;
        stash.abs := i3.abs;
        placed := true;
      end;
      if placed then
        count := count + 1;
        wrote := i3;
        if Dist(top, next) <= d then top := Succ(i3.seq); end;
        if d > 0 then
          evidence[i3.plane] := true;
          -- Loss inference: every plane has delivered a cell above next.
          if forall p: Plane do evidence[p] end then
            StartSkip(Succ(next));
          end;
        end;
      else
        dropped := 1;                       -- set and stash full
      end;
    end;
    Empty(i3);
  end;

  -- TIMEOUT AND FLUSH
  if expire & timer_run then
    -- Every sequence still missing up to the recorded top is skipped in one move.
    StartSkip(timer_top);
    timer_run := false;
    undefine timer_top;
  end;
  if flush then
    flush_left := 0;
    if Dist(tx % SeqCount, next) > Dist(top, next) then top := tx % SeqCount; end;
    StartSkip(top);
  end;

  -- A skip of a context outside the lookup lane moves in one step when nothing is stored,
  -- and otherwise starts a cascade.
  if skip_run & !issue & !start & !start_next then
    if count = 0 then
      Jump(skip_end);
    else
      start_next := true;
    end;
  end;

  if Dist(top, next) = 0 then
    timer_run := false;
    undefine timer_top;
  elsif !timer_run & !skip_run then
    timer_run := true;
    timer_top := top;
  end;

  if skip_run & count = 0 then
    idle_skip := idle_skip + 1;
  else
    idle_skip := 0;
  end;

  -- LOOKUP ISSUE: the read sees writes of earlier cycles only
  if issue | start then
    assert count > 0 | skip_run "lookup issued with nothing stored";
    lookup.valid := true;
    lookup.seq := next;
    lookup.hit := Present(next) & !(wrote.valid & wrote.seq = next);
  else
    lookup.valid := false;
    undefine lookup.seq;
    undefine lookup.hit;
  end;
  start := start_next;
  written := wrote;

  -- INSERT READ AND ARRIVAL
  if i2.valid then
    i3 := i2;
    i3.seen := Present(i2.seq) & !(wrote.valid & wrote.seq = i2.seq);
  end;
  Empty(i2);
  if arrive then
    cell := plane[from].cell[0];
    if !keep then
      for k: Depth do
        if k + 1 < plane[from].count then plane[from].cell[k] := plane[from].cell[k + 1]; end;
      end;
      plane[from].count := plane[from].count - 1;
      undefine plane[from].cell[plane[from].count];
    end;
    i2.valid := true;
    i2.seq := cell.seq;
    i2.abs := cell.abs;
    i2.plane := from;
    arrived := 1;
  end;

  assert Occupied() + (i2.valid ? 1 : 0) + (i3.valid ? 1 : 0) + released + dropped = held + arrived
    "accepted cell neither released, dropped nor held";
end;

-- ENVIRONMENT

-- No cell is still unclassified while its flow sends SeqCount - Window more, which is
-- the fabric delay bound the sequence space is sized for.
function Fresh(): boolean;
begin
  return (forall q: Plane do forall k: Depth do
            k < plane[q].count -> plane[q].cell[k].abs + SeqCount - Window > tx
          end end)
         & (i2.valid -> i2.abs + SeqCount - Window > tx)
         & (i3.valid -> i3.abs + SeqCount - Window > tx);
end;

ruleset p: Plane do

  rule "source sends a cell"
    tx < Cells & tx < next_abs + Window & plane[p].count < PlaneDepth & Fresh()
  ==>
  begin
    plane[p].cell[plane[p].count].seq := tx % SeqCount;
    plane[p].cell[plane[p].count].abs := tx;
    plane[p].count := plane[p].count + 1;
    tx := tx + 1;
  end;

  rule "plane loses a cell"
    plane[p].count > 0
  ==>
  begin
    for k: Depth do
      if k + 1 < plane[p].count then plane[p].cell[k] := plane[p].cell[k + 1]; end;
    end;
    plane[p].count := plane[p].count - 1;
    undefine plane[p].cell[plane[p].count];
  end;

end;

-- A refresh report carries the next send sequence, so a lost tail forms a gap.
rule "report shows the next send sequence"
  Dist(tx % SeqCount, next) > Dist(top, next)
==>
begin
  top := tx % SeqCount;
end;

-- Other contexts hold both ways of bank 0 for the whole run, so even sequences go to
-- the stash, which they take and free in turn.
rule "another context takes the stash"
  stash.owner = Free
==>
begin
  stash.owner := Foreign;
end;

rule "another context frees the stash"
  stash.owner = Foreign
==>
begin
  stash.owner := Free;
end;

-- CLOCK

-- A duplicate is the head of a plane delivered without being removed, so it follows its original.
ruleset from: Plane; keep: boolean; expire: boolean; flush: boolean do
  rule "cycle with an arrival"
    plane[from].count > 0 & (!expire | timer_run) & (!flush | flush_left > 0)
  ==>
  begin
    Cycle(true, from, keep, expire, flush);
  end;
end;

ruleset expire: boolean; flush: boolean do
  rule "cycle without an arrival"
    (!expire | timer_run) & (!flush | flush_left > 0)
  ==>
  begin
    Cycle(false, 0, false, expire, flush);
  end;
end;

startstate
begin
  tx := 0;
  for p: Plane do
    plane[p].count := 0;
    for k: Depth do undefine plane[p].cell[k]; end;
  end;
  flush_left := 1;
  next := 0;
  top := 0;
  count := 0;
  for p: Plane do evidence[p] := false; end;
  timer_run := false;
  undefine timer_top;
  skip_run := false;
  undefine skip_end;
  for b: Bank do for w: Way do FreeSlot(table[b][w]); end; end;
  table[0][0].owner := Foreign;
  table[0][1].owner := Foreign;
  FreeSlot(stash);
  Empty(i2);
  Empty(i3);
  Empty(written);
  lookup.valid := false;
  undefine lookup.seq;
  undefine lookup.hit;
  start := false;
  next_abs := 0;
  idle_skip := 0;
end;

-- PROPERTIES

invariant "stored count equals the cells stored"
  count = Occupied();

invariant "a skip with nothing stored moves within one lookup and its compare"
  idle_skip <= 2;

invariant "every entry lies in the window at its own position"
  (forall b: Bank do forall w: Way do
     table[b][w].owner = Ours
       -> (Dist(table[b][w].seq, next) < Window
           & table[b][w].abs = next_abs + Dist(table[b][w].seq, next))
   end end)
  & (stash.owner = Ours
       -> (Dist(stash.seq, next) < Window & stash.abs = next_abs + Dist(stash.seq, next)));

invariant "an entry at next always has its lookup coming"
  Present(next) -> ((lookup.valid & lookup.seq = next) | start);

liveness "stored cells drain"
  count = 0 & !i2.valid & !i3.valid;

liveness "context catches up with the source"
  next_abs = tx;
