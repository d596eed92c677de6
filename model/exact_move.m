-- Exact-match moves against lookups

const
  WayCount : 2;
  BucketCount : 2;
  KeyCount : 3;
  StashCount : 1;
  QueueDepth : 1;
  MaxDepth : 1;

  -- Design choices. Changing one reproduces its counterexample.
  CopyBeforeDelete : true;
  UseCredits : true;
  ModifyChecksHash : true;
  -- A returning stash entry is cleared from the stash only after its way copy
  -- is written.
  ClearAfterCopy : true;
  -- A new command abandons a stash refill only before the refill's first write.
  AbandonBeforeWrite : true;
  -- Shadow key or hash writes: 0 always allowed, 1 refused while an entry is
  -- live in the shadow epoch, 2 also while the engine has work (command
  -- running, queued or on its way), 3 also while a command is running.
  ShadowWriteRule : 2;

  -- Set to true for the liveness pass, which doubles the run time. The rank
  -- check and the credit invariants give the same progress argument.
  CheckLiveness : false;

  WayPlaces : WayCount * BucketCount;
  PlaceCount : WayPlaces + StashCount;
  WriteMax : MaxDepth + 2;
  Conflict : 4;

type
  Way : 0..WayCount-1;
  Bucket : 0..BucketCount-1;
  Key : 0..KeyCount-1;
  Epoch : 0..1;
  Mask : 0..3;
  Program : 0..1;
  Place : 0..PlaceCount-1;
  StashPlace : WayPlaces..PlaceCount-1;
  Found : 0..PlaceCount;
  Level : 0..MaxDepth;
  WriteIndex : 0..WriteMax-1;
  WriteCount : 0..WriteMax;
  QueueIndex : 0..QueueDepth-1;
  QueueCount : 0..QueueDepth;
  Outstanding : 0..QueueDepth+2;
  Result : 0..Conflict;

  Entry : record
    used : boolean;
    key : Key;
    mask : Mask;
  end;

  Op : enum { Insert, Delete, Modify, Refill };

  -- Bucket of an entry in every way, kept with each stash entry
  Home : array [Way] of Bucket;

  -- Delete and modify name the epoch of the entry they mean. A refill is the
  -- engine's own job of moving the stash entry at source into the ways.
  Command : record
    valid : boolean;
    op : Op;
    key : Key;
    epoch : Epoch;
    mask : Mask;
    source : StashPlace;
  end;

  Status : enum { StatusOk, StatusStashed, StatusFull, StatusNotFound,
                  StatusExists, StatusHashMismatch };

  TableWrite : record
    place : Place;
    entry : Entry;
    home : Home;
  end;

  Phase : enum { Idle, Search, Writing };

  Engine : record
    phase : Phase;
    command : Command;
    level : Level;
    writes : array [WriteIndex] of TableWrite;
    write_count : WriteCount;
    next_write : WriteCount;
    status : Status;
  end;

  -- Reference contents of one key: live epochs, and whether they are two entries
  Reference : record
    live : Mask;
    split : boolean;
  end;

var
  table : array [Place] of Entry;
  home : array [StashPlace] of Home;
  program : array [Epoch] of Program;

  token : Command;
  queue : array [QueueIndex] of Command;
  queue_count : QueueCount;
  credits : QueueCount;
  outstanding : Outstanding;
  engine : Engine;

  reference : array [Key] of Reference;

-- Mask helpers
function Bit(m : Mask; e : Epoch) : boolean;
begin
  if e = 0 then
    return m % 2 = 1;
  else
    return m / 2 = 1;
  end;
end;

function EpochMask(e : Epoch) : Mask;
begin
  if e = 0 then
    return 1;
  else
    return 2;
  end;
end;

function LowEpoch(m : Mask) : Epoch;
begin
  if Bit(m, 0) then
    return 0;
  else
    return 1;
  end;
end;

function Overlap(a : Mask; b : Mask) : boolean;
begin
  return (Bit(a, 0) & Bit(b, 0)) | (Bit(a, 1) & Bit(b, 1));
end;

-- Hash positions of each program. Program 0 sends every key to bucket 0 of way 0.
function Position(p : Program; w : Way; k : Key) : Place;
var b : Bucket;
begin
  if p = 0 then
    if w = 0 | k = 0 then
      b := 0;
    else
      b := 1;
    end;
  else
    if (w = 0 & k = 2) | (w = 1 & k != 0) then
      b := 0;
    else
      b := 1;
    end;
  end;
  return w * BucketCount + b;
end;

function IsStash(p : Place) : boolean;
begin
  return p >= WayPlaces;
end;

-- Buckets of an entry in every way, with the bank that its mask names
procedure HomeOf(x : Entry; var h : Home);
begin
  for w : Way do
    h[w] := Position(program[LowEpoch(x.mask)], w, x.key) - w * BucketCount;
  end;
end;

function Hits(x : Entry; k : Key; e : Epoch) : boolean;
begin
  return x.used & x.key = k & Bit(x.mask, e);
end;

-- Lookup as a packet sees it at the table position: mask of the hit entry
function Lookup(k : Key; e : Epoch) : Result;
var r : Result;
    p : Place;
begin
  r := 0;
  for w : Way do
    p := Position(program[e], w, k);
    if Hits(table[p], k, e) then
      if r != 0 & r != table[p].mask then
        return Conflict;
      end;
      r := table[p].mask;
    end;
  end;
  for s : Place do
    if s >= WayPlaces & Hits(table[s], k, e) then
      if r != 0 & r != table[s].mask then
        return Conflict;
      end;
      r := table[s].mask;
    end;
  end;
  return r;
end;

-- Engine lookup of the entry of one key live in one epoch
function Find(k : Key; e : Epoch) : Found;
begin
  for w : Way do
    if Hits(table[Position(program[e], w, k)], k, e) then
      return Position(program[e], w, k);
    end;
  end;
  for s : Place do
    if s >= WayPlaces & Hits(table[s], k, e) then
      return s;
    end;
  end;
  return PlaceCount;
end;

-- Reference model of the commands
function Expected(x : Reference; e : Epoch) : Result;
begin
  if !Bit(x.live, e) then
    return 0;
  elsif x.split then
    return EpochMask(e);
  else
    return x.live;
  end;
end;

function OwnMask(x : Reference; e : Epoch) : Mask;
begin
  if x.split then
    return EpochMask(e);
  else
    return x.live;
  end;
end;

function CanSucceed(x : Reference; c : Command) : boolean;
begin
  switch c.op
  case Insert:
    return !Overlap(x.live, c.mask);
  case Delete:
    return Bit(x.live, c.epoch);
  case Modify:
    return Bit(x.live, c.epoch) & !Overlap(x.live - OwnMask(x, c.epoch), c.mask);
  case Refill:
    return false;
  end;
end;

procedure Apply(var x : Reference; c : Command);
var other : Mask;
begin
  switch c.op
  case Insert:
    x.split := x.live != 0;
    x.live := x.live + c.mask;
  case Delete:
    x.live := x.live - OwnMask(x, c.epoch);
    x.split := false;
  case Modify:
    other := x.live - OwnMask(x, c.epoch);
    x.live := other + c.mask;
    x.split := other != 0;
  end;
end;

-- A lookup may see the contents before or after the running command, nothing else
function LookupAllowed(k : Key; e : Epoch) : boolean;
var r : Result;
    after : Reference;
begin
  r := Lookup(k, e);
  if r = Conflict then
    return false;
  end;
  if engine.phase = Idle | engine.command.key != k then
    return r = Expected(reference[k], e);
  end;
  after := reference[k];
  if CanSucceed(after, engine.command) then
    Apply(after, engine.command);
  end;
  return r = Expected(reference[k], e) | r = Expected(after, e);
end;

function Live(b : Epoch) : boolean;
begin
  return exists p : Place do
    table[p].used & Bit(table[p].mask, b)
  end;
end;

function ShadowWriteAllowed(b : Epoch) : boolean;
var work : boolean;
begin
  switch ShadowWriteRule
  case 0:
    return true;
  case 1:
    return !Live(b);
  case 2:
    work := (engine.phase != Idle & engine.command.op != Refill) | queue_count != 0 | token.valid;
    return !Live(b) & !work;
  else
    return !Live(b) & engine.phase = Idle;
  end;
end;

function Copies(k : Key; e : Epoch) : 0..PlaceCount;
var n : 0..PlaceCount;
begin
  n := 0;
  for p : Place do
    if Hits(table[p], k, e) then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Check every key and epoch as a lookup would see them now. Lookup results
-- change only with the table, a program, the running command or the
-- reference, so this runs after each of those changes instead of in every state.
procedure CheckLookups();
begin
  for k : Key do
    for e : Epoch do
      assert LookupAllowed(k, e)
        "lookup saw neither the contents before nor after the running command";
    end;
  end;
end;

-- Check the kept buckets of the stash against the programs
procedure CheckHomes();
begin
  for s : StashPlace do
    if table[s].used then
      for w : Way do
        assert w * BucketCount + home[s][w] =
               Position(program[LowEpoch(table[s].mask)], w, table[s].key)
          "a stash entry keeps buckets that its bank no longer gives";
      end;
    end;
  end;
end;

-- Engine: return to idle
procedure Release();
begin
  engine.phase := Idle;
  CheckLookups();
  for k : Key do
    for e : Epoch do
      assert Copies(k, e) = (Bit(reference[k].live, e) ? 1 : 0)
        "an idle engine left a key lost or duplicated";
    end;
  end;
  undefine engine.command;
  undefine engine.level;
  undefine engine.writes;
  undefine engine.write_count;
  undefine engine.next_write;
  undefine engine.status;
end;

-- Engine: complete the running command and return its status
procedure Complete(s : Status);
var c : Command;
    x : Reference;
begin
  c := engine.command;
  x := reference[c.key];
  switch s
  case StatusOk, StatusStashed:
    assert CanSucceed(x, c) "engine succeeded where the commands forbid it";
    Apply(reference[c.key], c);
  case StatusExists:
    assert c.op != Delete & !CanSucceed(x, c) & (c.op = Modify -> Bit(x.live, c.epoch))
      "engine reported a conflict that does not exist";
  case StatusNotFound:
    assert c.op != Insert & !Bit(x.live, c.epoch) "engine missed a live entry";
  case StatusHashMismatch:
    assert program[0] != program[1] "hash mismatch reported for alike banks";
  case StatusFull:
    assert c.op = Insert "full reported for a delete or modify";
  end;
  assert outstanding > 0 "status for a command that was never issued";
  outstanding := outstanding - 1;
  Release();
end;

procedure Plan(s : Status);
begin
  engine.status := s;
  engine.next_write := 0;
  engine.phase := Writing;
end;

procedure AddWrite(p : Place; x : Entry);
begin
  engine.writes[engine.write_count].place := p;
  engine.writes[engine.write_count].entry := x;
  undefine engine.writes[engine.write_count].home;
  engine.write_count := engine.write_count + 1;
end;

-- A stash write carries the buckets that the entry keeps there
procedure AddStashWrite(p : Place; x : Entry; h : Home);
begin
  engine.writes[engine.write_count].place := p;
  engine.writes[engine.write_count].entry := x;
  engine.writes[engine.write_count].home := h;
  engine.write_count := engine.write_count + 1;
end;

procedure AddClear(p : Place);
var x : Entry;
begin
  x.used := false;
  undefine x.key;
  undefine x.mask;
  AddWrite(p, x);
end;

-- Move the stash entry at s into way place p with one copy write
procedure AddReturn(p : Place; s : Place);
begin
  if ClearAfterCopy then
    AddWrite(p, table[s]);
    AddClear(s);
  else
    AddClear(s);
    AddWrite(p, table[s]);
  end;
end;

-- Engine: one search slot, reading every way at once
procedure SearchStep();
var c : Command;
    x : Entry;
    y : Entry;
    p : Place;
    q : Place;
    f : Found;
    r : Found;
    h : Home;
    done : boolean;
begin
  c := engine.command;
  engine.write_count := 0;
  done := false;
  switch c.op
  case Delete:
    f := Find(c.key, c.epoch);
    if f = PlaceCount then
      Complete(StatusNotFound);
    else
      -- Compare the freed bucket with the buckets kept in the stash
      r := PlaceCount;
      if !IsStash(f) then
        for s : StashPlace do
          if r = PlaceCount & table[s].used & home[s][f / BucketCount] = f % BucketCount then
            r := s;
          end;
        end;
      end;
      if r = PlaceCount then
        AddClear(f);
      else
        AddReturn(f, r);
      end;
      Plan(StatusOk);
    end;

  case Modify:
    f := Find(c.key, c.epoch);
    if f = PlaceCount then
      Complete(StatusNotFound);
    else
      x := table[f];
      for e : Epoch do
        if !done & Bit(c.mask, e) & !Bit(x.mask, e) then
          if ModifyChecksHash & program[e] != program[c.epoch] then
            Complete(StatusHashMismatch);
            done := true;
          elsif Find(c.key, e) != PlaceCount then
            Complete(StatusExists);
            done := true;
          end;
        end;
      end;
      if !done then
        x.mask := c.mask;
        if IsStash(f) then
          AddStashWrite(f, x, home[f]);
        else
          AddWrite(f, x);
        end;
        Plan(StatusOk);
      end;
    end;

  case Insert:
    x.used := true;
    x.key := c.key;
    x.mask := c.mask;
    if c.mask = 3 & program[0] != program[1] then
      Complete(StatusHashMismatch);
      done := true;
    end;
    for e : Epoch do
      if !done & Bit(c.mask, e) & Find(c.key, e) != PlaceCount then
        Complete(StatusExists);
        done := true;
      end;
    end;

    -- Free place for the new key
    if !done & engine.level = 0 then
      for w : Way do
        p := Position(program[LowEpoch(c.mask)], w, c.key);
        if !done & !table[p].used then
          AddWrite(p, x);
          Plan(StatusOk);
          done := true;
        end;
      end;
      if !done & engine.level < MaxDepth then
        engine.level := engine.level + 1;
        done := true;
      end;
    end;

    -- One move: the occupant goes to its place in another way
    if !done & engine.level = 1 then
      for w : Way do
        p := Position(program[LowEpoch(c.mask)], w, c.key);
        y := table[p];
        for v : Way do
          if !done & v != w then
            q := Position(program[LowEpoch(y.mask)], v, y.key);
            if !table[q].used then
              if CopyBeforeDelete then
                AddWrite(q, y);
                AddWrite(p, x);
              else
                AddWrite(p, x);
                AddWrite(q, y);
              end;
              Plan(StatusOk);
              done := true;
            end;
          end;
        end;
      end;
    end;

    -- No path: stash or fail
    for s : Place do
      if !done & s >= WayPlaces & !table[s].used then
        HomeOf(x, h);
        AddStashWrite(s, x, h);
        Plan(StatusStashed);
        done := true;
      end;
    end;
    if !done then
      Complete(StatusFull);
    end;

  case Refill:
    -- Free kept bucket, found without a hash
    if engine.level = 0 then
      for w : Way do
        p := w * BucketCount + home[c.source][w];
        if !done & !table[p].used then
          AddReturn(p, c.source);
          Plan(StatusOk);
          done := true;
        end;
      end;
      if !done & engine.level < MaxDepth then
        engine.level := engine.level + 1;
        done := true;
      end;
    end;

    -- One move out of a kept bucket, then the copy write
    if !done & engine.level = 1 then
      for w : Way do
        p := w * BucketCount + home[c.source][w];
        y := table[p];
        for v : Way do
          if !done & v != w then
            q := Position(program[LowEpoch(y.mask)], v, y.key);
            if !table[q].used then
              AddWrite(q, y);
              AddReturn(p, c.source);
              Plan(StatusOk);
              done := true;
            end;
          end;
        end;
      end;
    end;

    -- No path: the entry stays in the stash
    if !done then
      Release();
    end;
  end;
end;

-- Free slots left before the running command completes
function Rank() : 0..MaxDepth+WriteMax+1;
begin
  switch engine.phase
  case Idle:
    return 0;
  case Search:
    return MaxDepth - engine.level + WriteMax + 1;
  case Writing:
    return engine.write_count - engine.next_write;
  end;
end;

-- Engine: one table write
procedure WriteStep();
var w : TableWrite;
begin
  w := engine.writes[engine.next_write];
  table[w.place] := w.entry;
  if IsStash(w.place) then
    if w.entry.used then
      home[w.place] := w.home;
      CheckHomes();
    else
      undefine home[w.place];
    end;
  end;
  CheckLookups();
  -- A way write can add a second copy, never a third
  for k : Key do
    for e : Epoch do
      assert Copies(k, e) <= 2 "a key has more than two copies";
    end;
  end;
  engine.next_write := engine.next_write + 1;
  if engine.next_write = engine.write_count then
    if engine.command.op = Refill then
      Release();
    else
      Complete(engine.status);
    end;
  end;
end;

function StashUsed() : boolean;
begin
  return exists s : StashPlace do table[s].used end;
end;

-- One clock cycle at the table position
ruleset packet : boolean do
  rule "cycle"
    !(packet & token.valid)
  ==>
  var rank : 0..MaxDepth+WriteMax+1;
      free : boolean;
  begin
    -- The engine owns the way slot only when it carries neither a packet nor a token
    free := !packet & !token.valid;

    -- Deliver a token to the command queue
    if token.valid then
      if queue_count = QueueDepth then
        error "command token arrived at a full queue";
      end;
      queue[queue_count] := token;
      queue_count := queue_count + 1;
      token.valid := false;
      undefine token.op;
      undefine token.key;
      undefine token.epoch;
      undefine token.mask;

      -- Abandon a refill that has not written yet
      if engine.phase != Idle & engine.command.op = Refill &
         (engine.phase = Search | !AbandonBeforeWrite) then
        Release();
      end;
    end;

    -- Engine takes the next command and returns its credit
    if engine.phase = Idle & queue_count > 0 then
      engine.command := queue[0];
      engine.phase := Search;
      engine.level := 0;
      for i : QueueIndex do
        if i + 1 < queue_count then
          queue[i] := queue[i + 1];
        end;
      end;
      queue_count := queue_count - 1;
      undefine queue[queue_count];
      queue[queue_count].valid := false;
      if UseCredits then
        credits := credits + 1;
      end;
    end;

    -- Engine starts a refill while the queue is empty
    if engine.phase = Idle & StashUsed() then
      for s : StashPlace do
        if engine.phase = Idle & table[s].used then
          engine.command.valid := true;
          engine.command.op := Refill;
          engine.command.key := table[s].key;
          engine.command.mask := table[s].mask;
          undefine engine.command.epoch;
          engine.command.source := s;
          engine.phase := Search;
          engine.level := 0;
        end;
      end;
    end;

    -- Stash writes need no way slot
    if engine.phase = Writing & IsStash(engine.writes[engine.next_write].place) then
      WriteStep();
    elsif free & engine.phase != Idle then
      rank := Rank();
      if engine.phase = Search then
        SearchStep();
      else
        WriteStep();
      end;
      assert engine.phase = Idle | Rank() < rank "engine made no progress in a free slot";
    end;
  end;
end;

-- Software: commands go out as tokens only against a credit
procedure Issue(op : Op; k : Key; e : Epoch; m : Mask);
begin
  token.valid := true;
  token.op := op;
  token.key := k;
  token.epoch := e;
  token.mask := m;
  if UseCredits then
    credits := credits - 1;
  end;
  outstanding := outstanding + 1;
end;

ruleset k : Key; m : 1..3 do
  rule "issue insert"
    !token.valid & (!UseCredits | credits > 0)
  ==>
  begin
    Issue(Insert, k, 0, m);
    undefine token.epoch;
  end;
end;

ruleset k : Key; e : Epoch do
  rule "issue delete"
    !token.valid & (!UseCredits | credits > 0)
  ==>
  begin
    Issue(Delete, k, e, 1);
    undefine token.mask;
  end;
end;

-- Modify narrows an entry to one epoch or widens it to both
ruleset k : Key; e : Epoch; widen : boolean do
  rule "issue modify"
    !token.valid & (!UseCredits | credits > 0)
  ==>
  begin
    if widen then
      Issue(Modify, k, e, 3);
    else
      Issue(Modify, k, e, EpochMask(e));
    end;
  end;
end;

-- Software: key or hash write to a shadow bank. Commits are left to the
-- epoch model, so either bank can be the shadow bank here.
ruleset b : Epoch do
  rule "write shadow hash"
    ShadowWriteAllowed(b)
  ==>
  begin
    program[b] := 1 - program[b];
    CheckLookups();
    CheckHomes();
  end;
end;

startstate "reset"
begin
  for p : Place do
    table[p].used := false;
    undefine table[p].key;
    undefine table[p].mask;
  end;
  for s : StashPlace do
    undefine home[s];
  end;
  for e : Epoch do
    program[e] := 0;
  end;
  token.valid := false;
  undefine token.op;
  undefine token.key;
  undefine token.epoch;
  undefine token.mask;
  undefine token.source;
  for i : QueueIndex do
    undefine queue[i];
    queue[i].valid := false;
  end;
  queue_count := 0;
  credits := QueueDepth;
  outstanding := 0;
  engine.phase := Idle;
  undefine engine.command;
  undefine engine.level;
  undefine engine.writes;
  undefine engine.write_count;
  undefine engine.next_write;
  undefine engine.status;
  for k : Key do
    reference[k].live := 0;
    reference[k].split := false;
  end;
end;

invariant "credits cover the queue"
  !UseCredits | credits + queue_count + (token.valid ? 1 : 0) = QueueDepth;

invariant "every issued command is queued, running or on its way"
  outstanding = queue_count + (token.valid ? 1 : 0) +
                ((engine.phase != Idle & engine.command.op != Refill) ? 1 : 0);

liveness "every command completes"
  !CheckLiveness | outstanding = 0;

cover "a move is under way"
  engine.phase = Writing & engine.write_count = 2 & engine.next_write = 1;

cover "an entry sits in the stash"
  table[WayPlaces].used;

cover "a delete frees a kept bucket and a stash entry returns"
  engine.phase = Writing & engine.command.op = Delete & engine.write_count = 2;

cover "a lookup falls between a copy write and its stash clear"
  engine.phase = Writing & engine.next_write > 0 &
  IsStash(engine.writes[engine.next_write].place) & !engine.writes[engine.next_write].entry.used;

cover "a refill moves an occupant before its copy write"
  engine.phase = Writing & engine.command.op = Refill & engine.write_count = 3 &
  engine.next_write = 1;

cover "a new command abandons a refill"
  engine.phase = Search & engine.command.op = Refill & token.valid;

cover "a shadow write is allowed while a refill searches"
  engine.phase = Search & engine.command.op = Refill &
  (ShadowWriteAllowed(0) | ShadowWriteAllowed(1));

cover "banks hash differently with entries live in both epochs"
  program[0] != program[1] & Live(0) & Live(1);

cover "an entry is live in both epochs"
  exists p : Place do table[p].used & table[p].mask = 3 end;
