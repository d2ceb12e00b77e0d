-- ===========================================================================
-- set_pipeline.m : flow cache set-update pipeline, cycle by cycle
-- ===========================================================================

const
  BUCKETS        : 2;
  FLOWS          : 3;
  LINES          : 2;
  PACKETS        : 3;
  SPLIT          : 2;   -- flows below SPLIT hash to bucket 0, the rest to bucket 1
  FORWARD        : 2;   -- 2: write stage and last write, 1: write stage only, 0: none
  FILL_AT_DECIDE : 1;   -- 0 samples the fill table when the lookup is read
  REPLAY_YOUNGER : 1;   -- 0 lets younger lookups run on past a replayed one
  STALL_IN_PLACE : 0;   -- 1 holds a set-full lookup in the decide stage

type
  bucket_t : 0..BUCKETS-1;
  flow_t   : 0..FLOWS-1;
  line_t   : 0..LINES-1;
  packet_t : scalarset(PACKETS);
  rank_t   : 0..PACKETS-1;
  count_t  : 0..PACKETS;

  line_state_t : record
    valid     : boolean;
    pending   : boolean;
    dirty     : boolean;
    transient : boolean;
    refs      : count_t;
    bucket    : bucket_t;
    key       : flow_t;
  end;

  set_t : array [line_t] of line_state_t;

  kind_t : enum { LOOKUP, RESOLVE, RETIRE, SCAN };

  op_t : record
    kind      : kind_t;
    packet    : packet_t;   -- lookup, retirement
    bucket    : bucket_t;   -- fill resolution
    failed    : boolean;    -- fill resolution ended in an error response
    transient : boolean;    -- fill resolution found no way for its new flows
    line      : line_t;     -- scanner visit
    shared    : boolean;    -- fill table sampled at read (FILL_AT_DECIDE = 0)
  end;

  stage_t : record
    valid : boolean;
    op    : op_t;
    copy  : set_t;          -- read data in decide, result in write
  end;

  packet_stage_t : enum { IDLE, QUEUED, LOOKING_UP, ATTACHED, RUNNING, RETIRING };

  packet_state_t : record
    stage : packet_stage_t;
    flow  : flow_t;
    rank  : rank_t;
    line  : line_t;
  end;

  fill_stage_t : enum { NO_FILL, FILL_OUT, FILL_RETURNED, FILL_IN_PIPE };

  fill_state_t : record
    stage     : fill_stage_t;
    failed    : boolean;
    transient : boolean;
  end;

var
  ram      : set_t;
  read     : stage_t;    -- address presented
  decide   : stage_t;    -- read data, compare, decide
  write    : stage_t;    -- write presented
  last     : boolean;    -- ram was written in the previous cycle
  truth    : set_t;      -- set state if every operation were applied at once
  packets  : array [packet_t] of packet_state_t;
  fills    : array [bucket_t] of fill_state_t;

-- ===========================================================================
-- Helpers
-- ===========================================================================

function bucket_of(f: flow_t): bucket_t;
begin
  if f < SPLIT then return 0; else return 1; end;
end;

function in_flight(): count_t;
var n: count_t;
begin
  n := 0;
  for p: packet_t do
    if packets[p].stage != IDLE then n := n + 1; end;
  end;
  return n;
end;

function oldest_queued(p: packet_t): boolean;
begin
  return packets[p].stage = QUEUED &
    forall q: packet_t do
      !(packets[q].stage = QUEUED & packets[q].rank < packets[p].rank)
    end;
end;

function attached(l: line_t): count_t;
var n: count_t;
begin
  n := 0;
  for p: packet_t do
    if (packets[p].stage = ATTACHED | packets[p].stage = RUNNING
        | packets[p].stage = RETIRING) & packets[p].line = l then
      n := n + 1;
    end;
  end;
  return n;
end;

procedure clear_line(var s: set_t; l: line_t);
begin
  undefine s[l];
  s[l].valid     := false;
  s[l].pending   := false;
  s[l].dirty     := false;
  s[l].transient := false;
  s[l].refs      := 0;
end;

procedure clear_stage(var s: stage_t);
begin
  undefine s;
  s.valid := false;
end;

procedure free_packet(p: packet_t);
var r: rank_t;
begin
  r := packets[p].rank;
  undefine packets[p];
  packets[p].stage := IDLE;
  for q: packet_t do
    if packets[q].stage != IDLE & packets[q].rank > r then
      packets[q].rank := packets[q].rank - 1;
    end;
  end;
end;

function fill_busy(b: bucket_t): boolean;
begin
  return fills[b].stage != NO_FILL;
end;

function lookup_hit(s: set_t; f: flow_t): boolean;
begin
  return exists l: line_t do (s[l].valid | s[l].pending) & s[l].key = f end;
end;

function victim_free(s: set_t): boolean;
begin
  return exists l: line_t do
    !s[l].pending & s[l].refs = 0 & (!s[l].valid | !fill_busy(s[l].bucket))
  end;
end;

-- ===========================================================================
-- Decide: the one place a set changes
-- ===========================================================================

-- Returns false when a lookup finds the set full and must be replayed.
function apply(var s: set_t; op: op_t; commit: boolean): boolean;
var f: flow_t;
var b: bucket_t;
var done: boolean;
begin
  switch op.kind
  case LOOKUP:
    f := packets[op.packet].flow;
    b := bucket_of(f);
    if lookup_hit(s, f) then
      for l: line_t do
        if (s[l].valid | s[l].pending) & s[l].key = f then
          s[l].refs := s[l].refs + 1;
          if commit then packets[op.packet].line := l; end;
        end;
      end;
    elsif victim_free(s) then
      done := false;
      for l: line_t do
        if !done & !s[l].pending & s[l].refs = 0 & (!s[l].valid | !fill_busy(s[l].bucket)) then
          done := true;
          clear_line(s, l);
          s[l].pending := true;
          s[l].bucket  := b;
          s[l].key     := f;
          s[l].refs    := 1;
          if commit then packets[op.packet].line := l; end;
        end;
      end;
      if commit then
        if FILL_AT_DECIDE = 1 then
          if fills[b].stage = NO_FILL then
            fills[b].stage := FILL_OUT;
          end;
        else
          if !op.shared then
            assert fills[b].stage = NO_FILL "second fill for a bucket";
            fills[b].stage := FILL_OUT;
          end;
        end;
      end;
    else
      return false;
    end;

  case RESOLVE:
    for l: line_t do
      if s[l].pending & s[l].bucket = op.bucket then
        if op.failed then
          if commit then
            for p: packet_t do
              if packets[p].stage = ATTACHED & packets[p].line = l then free_packet(p); end;
            end;
          end;
          clear_line(s, l);
        else
          s[l].valid     := true;
          s[l].pending   := false;
          s[l].transient := op.transient;
        end;
      end;
    end;
    if commit then
      undefine fills[op.bucket];
      fills[op.bucket].stage := NO_FILL;
    end;

  case RETIRE:
    for l: line_t do
      if l = packets[op.packet].line then
        s[l].refs := s[l].refs - 1;
        if s[l].transient then
          if s[l].refs = 0 then clear_line(s, l); end;
        else
          s[l].dirty := true;
        end;
      end;
    end;
    if commit then free_packet(op.packet); end;

  case SCAN:
    if s[op.line].valid & !s[op.line].transient & s[op.line].refs = 0
       & !fill_busy(s[op.line].bucket) then
      clear_line(s, op.line);
    end;
  end;
  return true;
end;

-- ===========================================================================
-- One clock cycle
-- ===========================================================================

-- an operation offered while the pipeline holds goes back where it came from
procedure refuse(op: op_t);
begin
  switch op.kind
  case LOOKUP:  packets[op.packet].stage := QUEUED;
  case RESOLVE: fills[op.bucket].stage := FILL_RETURNED;
  case RETIRE:  packets[op.packet].stage := RUNNING;
  case SCAN:
  end;
end;

procedure cycle(incoming: op_t; offered: boolean);
var base: set_t;
var old_ram: set_t;
var ok: boolean;
var hold: boolean;
var next_write: stage_t;
var enter: boolean;
begin
  enter := offered;
  hold := false;
  old_ram := ram;
  clear_stage(next_write);

  -- decide, on the newest copy forwarding gives
  if decide.valid then
    base := decide.copy;
    if FORWARD >= 2 & last then base := ram; end;
    if FORWARD >= 1 & write.valid then base := write.copy; end;

    assert base = truth "decision on a stale copy of the set";

    ok := apply(base, decide.op, true);
    if ok then
      truth := base;
      next_write.valid := true;
      next_write.copy  := base;
      if decide.op.kind = LOOKUP then packets[decide.op.packet].stage := ATTACHED; end;
    elsif STALL_IN_PLACE = 1 then
      hold := true;
    else
      -- replay from the input head, with any younger lookup behind it
      packets[decide.op.packet].stage := QUEUED;
      if REPLAY_YOUNGER = 1 then
        if read.valid & read.op.kind = LOOKUP then
          packets[read.op.packet].stage := QUEUED;
          clear_stage(read);
        end;
        if enter & incoming.kind = LOOKUP then
          refuse(incoming);
          enter := false;
        end;
      end;
    end;
  end;

  -- write, flagged one cycle for forwarding
  last := write.valid;
  if write.valid then ram := write.copy; end;
  write := next_write;

  -- read data is the old contents under a same-cycle write
  if hold then
    decide.copy := base;
    if enter then refuse(incoming); end;
  else
    if read.valid then
      decide.valid := true;
      decide.op    := read.op;
      decide.copy  := old_ram;
    else
      clear_stage(decide);
    end;

    clear_stage(read);
    if enter then
      read.valid := true;
      read.op    := incoming;
    end;
  end;
end;

-- ===========================================================================
-- Start state
-- ===========================================================================

startstate "empty set"
begin
  for l: line_t do clear_line(ram, l); end;
  truth := ram;
  clear_stage(read);
  clear_stage(decide);
  clear_stage(write);
  last := false;
  for p: packet_t do
    undefine packets[p];
    packets[p].stage := IDLE;
  end;
  for b: bucket_t do
    undefine fills[b];
    fills[b].stage := NO_FILL;
  end;
end;

-- ===========================================================================
-- Arrivals, memory and dispatch
-- ===========================================================================

ruleset p: packet_t; f: flow_t do
  rule "packet arrives"
    packets[p].stage = IDLE
  ==>
  begin
    packets[p].rank  := in_flight();
    packets[p].stage := QUEUED;
    packets[p].flow  := f;
    undefine packets[p].line;
  end;
end;

ruleset b: bucket_t; failed: boolean; transient: boolean do
  rule "fill response"
    fills[b].stage = FILL_OUT & !(failed & transient)
  ==>
  begin
    fills[b].stage     := FILL_RETURNED;
    fills[b].failed    := failed;
    fills[b].transient := transient;
  end;
end;

ruleset p: packet_t do
  rule "hand-off"
    packets[p].stage = ATTACHED
    & truth[packets[p].line].valid
    & forall q: packet_t do
        !(q != p
          & (packets[q].stage = RUNNING | packets[q].stage = RETIRING
             | (packets[q].stage = ATTACHED & packets[q].rank < packets[p].rank))
          & packets[q].line = packets[p].line)
      end
  ==>
  begin
    assert truth[packets[p].line].key = packets[p].flow "packet on another flow's line";
    assert forall q: packet_t do
      !((packets[q].stage = QUEUED | packets[q].stage = LOOKING_UP
         | packets[q].stage = ATTACHED)
        & packets[q].flow = packets[p].flow & packets[q].rank < packets[p].rank)
    end "flow packets handed off out of order";
    packets[p].stage := RUNNING;
  end;
end;

-- ===========================================================================
-- Clock, with at most one operation entering
-- ===========================================================================

rule "cycle, no entry"
  read.valid | decide.valid | write.valid | last
==>
var op: op_t;
begin
  undefine op;
  cycle(op, false);
end;

ruleset p: packet_t do
  rule "cycle, lookup enters"
    oldest_queued(p)
  ==>
  var op: op_t;
  begin
    undefine op;
    op.kind   := LOOKUP;
    op.packet := p;
    if FILL_AT_DECIDE = 0 then op.shared := fill_busy(bucket_of(packets[p].flow)); end;
    packets[p].stage := LOOKING_UP;
    cycle(op, true);
  end;

  rule "cycle, retirement enters"
    packets[p].stage = RUNNING
  ==>
  var op: op_t;
  begin
    undefine op;
    op.kind   := RETIRE;
    op.packet := p;
    packets[p].stage := RETIRING;
    cycle(op, true);
  end;
end;

ruleset b: bucket_t do
  rule "cycle, fill resolution enters"
    fills[b].stage = FILL_RETURNED
  ==>
  var op: op_t;
  begin
    undefine op;
    op.kind      := RESOLVE;
    op.bucket    := b;
    op.failed    := fills[b].failed;
    op.transient := fills[b].transient;
    fills[b].stage := FILL_IN_PIPE;
    cycle(op, true);
  end;
end;

ruleset l: line_t do
  rule "cycle, scanner visit enters"
    truth[l].valid | ram[l].valid
  ==>
  var op: op_t;
  begin
    undefine op;
    op.kind := SCAN;
    op.line := l;
    cycle(op, true);
  end;
end;

-- ===========================================================================
-- Invariants
-- ===========================================================================

invariant "reference counts match packets"
  forall l: line_t do truth[l].refs = attached(l) end;

invariant "pending line has a fill"
  forall l: line_t do truth[l].pending -> fill_busy(truth[l].bucket) end;

invariant "fill only for a pending line"
  forall b: bucket_t do
    fills[b].stage = FILL_OUT
      -> exists l: line_t do truth[l].pending & truth[l].bucket = b end
  end;

invariant "one line per flow"
  forall k: line_t do forall l: line_t do
    k != l & (truth[k].valid | truth[k].pending) & (truth[l].valid | truth[l].pending)
      -> truth[k].key != truth[l].key
  end end;

invariant "drained set matches"
  !read.valid & !decide.valid & !write.valid -> ram = truth;

liveness "every packet completes"
  forall p: packet_t do packets[p].stage = IDLE end;
