-- Epoch commit and release

const
  ContextCount : 2;
  ReorderDepth : 2;
  NarrowDepth : 1;
  StageCount : 1;
  SeqCount : 2;
  VersionCount : 2;
  EngineSteps : 2;
  CountMax : 8;

  -- Design choices. Setting one to false reproduces its counterexample.
  CountAtAdmission : true;
  DecrementAfterDeparser : true;
  BusyFromAccept : true;
  CommitChecksDrain : true;
  CommitChecksBusy : true;
  WriteChecksDrain : true;
  ReadPacketEpoch : true;

type
  Epoch : 0..1;
  Channel : 0..1;
  Seq : 0..SeqCount-1;
  Version : 0..VersionCount-1;
  Context : scalarset(ContextCount);
  ReorderIndex : 0..ReorderDepth-1;
  ReorderCount : 0..ReorderDepth;
  Stage : 0..StageCount-1;
  Count : 0..CountMax;
  EngineCount : 0..EngineSteps;

  Packet : record
    channel : Channel;
    seq : Seq;
    epoch : Epoch;
    version : Version;
  end;

  Slot : record
    full : boolean;
    packet : Packet;
  end;

  RequestKind : enum { BankWrite, Commit };

  Request : record
    valid : boolean;
    kind : RequestKind;
    bank : Epoch;
    polynomial : boolean;
  end;

  Response : record
    valid : boolean;
    okay : boolean;
  end;

  StartMessage : record
    valid : boolean;
    bank : Epoch;
  end;

  ExitMessage : record
    valid : boolean;
    epoch : Epoch;
  end;

  Engine : record
    busy : boolean;
    bank : Epoch;
    left : EngineCount;
  end;

var
  -- front end
  enabled : boolean;
  epoch : Epoch;
  next_seq : array [Channel] of Seq;
  reserved : array [Channel] of ReorderCount;

  -- parser, reorder, pipe
  context : array [Context] of Slot;
  reorder : array [Channel] of array [ReorderIndex] of Slot;
  head : array [Channel] of Seq;
  stage : array [Stage] of Slot;
  deparser : Slot;
  out_seq : array [Channel] of Seq;

  -- in-flight counters and their decrement messages
  inflight : array [Epoch] of Count;
  exit_message : ExitMessage;

  -- banks and the constant engine
  bank_version : array [Epoch] of Version;
  start : StartMessage;
  engine : Engine;

  -- AXI4-Lite requests
  request : Request;
  response : Response;
  software_waiting : boolean;

function Holding(s : Slot; e : Epoch) : boolean;
begin
  return s.full & s.packet.epoch = e;
end;

-- Count packets of one epoch from admission to deparser exit
function InFlight(e : Epoch) : Count;
var n : Count;
begin
  n := 0;
  for c : Context do
    if Holding(context[c], e) then n := n + 1; end;
  end;
  for ch : Channel do
    for i : ReorderIndex do
      if Holding(reorder[ch][i], e) then n := n + 1; end;
    end;
  end;
  for s : Stage do
    if Holding(stage[s], e) then n := n + 1; end;
  end;
  if Holding(deparser, e) then n := n + 1; end;
  return n;
end;

-- Write one bank and check that no packet of its epoch can see it
procedure WriteBank(b : Epoch);
begin
  assert InFlight(b) = 0 "bank written while a packet of its epoch is in flight";
  bank_version[b] := (bank_version[b] + 1) % VersionCount;
end;

-- Read banked state for a packet and check it is the packet's own bank
procedure ReadBank(p : Packet);
var b : Epoch;
begin
  if ReadPacketEpoch then
    b := p.epoch;
  else
    b := epoch;
  end;
  assert b = p.epoch & bank_version[b] = p.version "packet saw a second bank";
end;

procedure ClearSlot(var s : Slot);
begin
  s.full := false;
  undefine s.packet;
end;

procedure CountIn(e : Epoch);
begin
  assert inflight[e] < CountMax "in-flight counter overflow";
  inflight[e] := inflight[e] + 1;
end;

procedure SendExit(e : Epoch);
begin
  if exit_message.valid then
    error "exit message sent while the last one is pending";
  end;
  exit_message.valid := true;
  exit_message.epoch := e;
end;

function EngineBusy() : boolean;
begin
  if BusyFromAccept then
    return engine.busy | start.valid;
  else
    return engine.busy;
  end;
end;

-- Channel 1 keeps one reorder entry to keep the state space small
function Depth(ch : Channel) : ReorderCount;
begin
  if ch = 0 then
    return ReorderDepth;
  else
    return NarrowDepth;
  end;
end;

-- Front end: admit a start of packet
ruleset ch : Channel; c : Context do
  rule "admit packet"
    enabled & !context[c].full & reserved[ch] < Depth(ch)
  ==>
  begin
    context[c].full := true;
    context[c].packet.channel := ch;
    context[c].packet.seq := next_seq[ch];
    context[c].packet.epoch := epoch;
    context[c].packet.version := bank_version[epoch];
    next_seq[ch] := (next_seq[ch] + 1) % SeqCount;
    reserved[ch] := reserved[ch] + 1;
    if CountAtAdmission then
      CountIn(epoch);
    end;
  end;
end;

-- Parser: contexts finish in any order
ruleset c : Context do
  rule "parse ends"
    context[c].full
  ==>
  var p : Packet;
      i : ReorderIndex;
  begin
    p := context[c].packet;
    ReadBank(p);
    if !CountAtAdmission then
      CountIn(p.epoch);
    end;
    i := p.seq % Depth(p.channel);
    if reorder[p.channel][i].full then
      error "reorder entry written while full";
    end;
    reorder[p.channel][i].full := true;
    reorder[p.channel][i].packet := p;
    ClearSlot(context[c]);
  end;
end;

-- Pipe entry: the head of one reorder queue
ruleset ch : Channel do
  rule "enter pipe"
    reorder[ch][head[ch] % Depth(ch)].full & !stage[0].full
  ==>
  var i : ReorderIndex;
  begin
    i := head[ch] % Depth(ch);
    assert reorder[ch][i].packet.seq = head[ch] "reorder head out of sequence";
    stage[0] := reorder[ch][i];
    ClearSlot(reorder[ch][i]);
    head[ch] := (head[ch] + 1) % SeqCount;
    reserved[ch] := reserved[ch] - 1;
  end;
end;

-- Stages read banked state and never stall
ruleset s : Stage do
  rule "stage moves on"
    stage[s].full &
    (s = StageCount - 1 ? !deparser.full & (DecrementAfterDeparser | !exit_message.valid)
                        : !stage[s + 1].full)
  ==>
  begin
    ReadBank(stage[s].packet);
    if s = StageCount - 1 then
      deparser := stage[s];
      if !DecrementAfterDeparser then
        SendExit(stage[s].packet.epoch);
      end;
    else
      stage[s + 1] := stage[s];
    end;
    ClearSlot(stage[s]);
  end;
end;

-- Deparser: last reader of banked state
rule "deparser emits"
  deparser.full & !(DecrementAfterDeparser & exit_message.valid)
==>
var p : Packet;
begin
  p := deparser.packet;
  ReadBank(p);
  assert p.seq = out_seq[p.channel] "packet left out of channel order";
  out_seq[p.channel] := (out_seq[p.channel] + 1) % SeqCount;
  if DecrementAfterDeparser then
    SendExit(p.epoch);
  end;
  ClearSlot(deparser);
end;

-- Counter takes the exit message
rule "count exit"
  exit_message.valid
==>
var e : Epoch;
begin
  e := exit_message.epoch;
  if inflight[e] = 0 then
    error "exit message for an empty epoch";
  end;
  inflight[e] := inflight[e] - 1;
  exit_message.valid := false;
  undefine exit_message.epoch;
end;

-- Software: one AXI4-Lite request at a time
ruleset b : Epoch; polynomial : boolean do
  rule "software writes a bank"
    !software_waiting
  ==>
  begin
    request.valid := true;
    request.kind := BankWrite;
    request.bank := b;
    request.polynomial := polynomial;
    software_waiting := true;
  end;
end;

rule "software commits"
  !software_waiting
==>
begin
  request.valid := true;
  request.kind := Commit;
  undefine request.bank;
  undefine request.polynomial;
  software_waiting := true;
end;

rule "software takes response"
  response.valid
==>
begin
  if !software_waiting then
    error "response without a request";
  end;
  software_waiting := false;
  response.valid := false;
  undefine response.okay;
end;

-- Configuration unit: commit
rule "config handles commit"
  request.valid & request.kind = Commit & !response.valid
==>
var refuse : boolean;
    old : Epoch;
begin
  old := 1 - epoch;
  refuse := (CommitChecksDrain & inflight[old] != 0) |
            (CommitChecksBusy & EngineBusy());
  if CommitChecksDrain then
    assert refuse | InFlight(old) = 0 "commit accepted while draining";
  end;
  if CommitChecksBusy then
    assert refuse | !(engine.busy | start.valid) "commit accepted while the engine is busy";
  end;
  if !refuse then
    epoch := old;
    enabled := true;
  end;
  response.valid := true;
  response.okay := !refuse;
  request.valid := false;
  undefine request.kind;
end;

-- Configuration unit: shadow-bank write
rule "config handles bank write"
  request.valid & request.kind = BankWrite & !response.valid & !start.valid
==>
var refuse : boolean;
begin
  refuse := request.bank = epoch |
            (WriteChecksDrain & inflight[request.bank] != 0);
  if !refuse then
    WriteBank(request.bank);
    if request.polynomial then
      start.valid := true;
      start.bank := request.bank;
    end;
  end;
  response.valid := true;
  response.okay := !refuse;
  request.valid := false;
  undefine request.kind;
  undefine request.bank;
  undefine request.polynomial;
end;

-- Constant engine: a new start abandons the current run
rule "engine starts"
  start.valid
==>
begin
  engine.busy := true;
  engine.bank := start.bank;
  engine.left := EngineSteps;
  start.valid := false;
  undefine start.bank;
end;

rule "engine writes constants"
  engine.busy
==>
begin
  WriteBank(engine.bank);
  engine.left := engine.left - 1;
  if engine.left = 0 then
    engine.busy := false;
    undefine engine.bank;
    undefine engine.left;
  end;
end;

startstate "reset"
begin
  enabled := false;
  epoch := 0;
  for ch : Channel do
    next_seq[ch] := 0;
    reserved[ch] := 0;
    head[ch] := 0;
    out_seq[ch] := 0;
    for i : ReorderIndex do
      ClearSlot(reorder[ch][i]);
    end;
  end;
  for c : Context do
    ClearSlot(context[c]);
  end;
  for s : Stage do
    ClearSlot(stage[s]);
  end;
  ClearSlot(deparser);
  exit_message.valid := false;
  undefine exit_message.epoch;
  for e : Epoch do
    inflight[e] := 0;
    bank_version[e] := 0;
  end;
  start.valid := false;
  undefine start.bank;
  engine.busy := false;
  undefine engine.bank;
  undefine engine.left;
  request.valid := false;
  undefine request.kind;
  undefine request.bank;
  undefine request.polynomial;
  response.valid := false;
  undefine response.okay;
  software_waiting := false;
end;

-- The counter equals the packets in flight plus the decrements on their way
invariant "in-flight counter matches packets"
  !(CountAtAdmission & DecrementAfterDeparser) |
  forall e : Epoch do
    inflight[e] = InFlight(e) + (exit_message.valid & exit_message.epoch = e ? 1 : 0)
  end;

liveness "old bank released"
  inflight[1 - epoch] = 0 & !engine.busy & !start.valid;

cover "commit while the old bank drains"
  request.valid & request.kind = Commit & inflight[1 - epoch] != 0;

cover "commit while the constant engine is busy"
  request.valid & request.kind = Commit & EngineBusy();

cover "packets of both epochs in flight"
  InFlight(0) != 0 & InFlight(1) != 0;

cover "a parse ends out of order"
  reorder[0][1].full & !reorder[0][0].full;
