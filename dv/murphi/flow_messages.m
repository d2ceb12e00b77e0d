-- ===========================================================================
-- flow_messages.m : flow cache fill and write-back messages
-- ===========================================================================

const
  BUCKETS     : 2;
  WAYS        : 2;
  FLOWS       : 3;
  LINES       : 2;
  PACKETS     : 3;
  WRITES      : 3;
  VERSIONS    : 2;
  TIME_MAX    : 1;
  TIMEOUT     : 0;
  SPLIT       : 2;   -- flows below SPLIT hash to bucket 0, the rest to bucket 1
  MATCH_FIRST : 1;   -- 0 resolves each pending line alone, in line order
  SCANNER     : 1;   -- scanner visits of lines and buckets
  FLUSH       : 1;   -- flush of single lines
  FILL_ERRORS : 1;   -- error responses to fills

type
  bucket_t  : 0..BUCKETS-1;
  way_t     : 0..WAYS-1;
  flow_t    : 0..FLOWS-1;
  line_t    : 0..LINES-1;
  packet_t  : scalarset(PACKETS);
  write_t   : scalarset(WRITES);
  version_t : 0..VERSIONS-1;
  time_t    : 0..TIME_MAX;
  rank_t    : 0..PACKETS-1;
  count_t   : 0..PACKETS;
  wcount_t  : 0..WRITES;

  record_t : record
    valid   : boolean;
    key     : flow_t;
    version : version_t;
    last    : time_t;
  end;

  bucket_data_t : array [way_t] of record_t;

  line_state_t : record
    valid     : boolean;
    pending   : boolean;
    dirty     : boolean;
    transient : boolean;
    fresh     : boolean;   -- new context, no last-seen time yet
    refs      : count_t;
    bucket    : bucket_t;
    way       : way_t;
    key       : flow_t;
    version   : version_t;
    last      : time_t;
  end;

  stage_t : enum { IDLE, QUEUED, ATTACHED, RUNNING };

  packet_state_t : record
    stage   : stage_t;
    flow    : flow_t;
    arrival : time_t;
    rank    : rank_t;
    line    : line_t;
  end;

  fill_stage_t : enum { NO_FILL, FILL_WAITING, FILL_OUT };

  fill_state_t : record
    stage : fill_stage_t;
    scan  : boolean;       -- scanner visit sharing this fill
  end;

  read_stage_t : enum { NO_READ, READ_REQUESTED };

  read_state_t : record
    stage : read_stage_t;
  end;

  write_stage_t : enum { NO_WRITE, WRITE_REQUESTED };

  write_state_t : record
    stage  : write_stage_t;
    bucket : bucket_t;
    way    : way_t;
    data   : record_t;
  end;

  ghost_t : record
    live    : boolean;
    version : version_t;
    last    : time_t;
  end;

var
  now       : time_t;
  memory    : array [bucket_t] of bucket_data_t;
  lines     : array [line_t] of line_state_t;
  packets   : array [packet_t] of packet_state_t;
  fills     : array [bucket_t] of fill_state_t;
  reads     : array [bucket_t] of read_state_t;
  writes    : array [write_t] of write_state_t;
  waiting   : array [bucket_t] of wcount_t;   -- write responses owed per bucket
  ghost     : array [flow_t] of ghost_t;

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

-- arrival time of the oldest packet not yet looked up, else the current time
function reference_time(): time_t;
var t: time_t;
begin
  t := now;
  for p: packet_t do
    if packets[p].stage = QUEUED & packets[p].arrival < t then
      t := packets[p].arrival;
    end;
  end;
  return t;
end;

function expired(last: time_t; at: time_t): boolean;
begin
  return at - last > TIMEOUT;
end;

function way_held(b: bucket_t; w: way_t): boolean;
begin
  return exists l: line_t do
    lines[l].valid & !lines[l].transient & lines[l].bucket = b & lines[l].way = w
  end;
end;

function bucket_busy(b: bucket_t): boolean;
begin
  return fills[b].stage != NO_FILL;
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
    if (packets[p].stage = ATTACHED | packets[p].stage = RUNNING) & packets[p].line = l then
      n := n + 1;
    end;
  end;
  return n;
end;

procedure clear_line(l: line_t);
begin
  undefine lines[l];
  lines[l].valid     := false;
  lines[l].pending   := false;
  lines[l].dirty     := false;
  lines[l].transient := false;
  lines[l].refs      := 0;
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

procedure send_write(b: bucket_t; w: way_t; data: record_t);
var sent: boolean;
begin
  assert fills[b].stage != FILL_OUT "write issued while a fill of its bucket is out";
  assert forall i: write_t do
    !(writes[i].stage != NO_WRITE & writes[i].bucket = b & writes[i].way = w)
  end "two writes to one way in flight";
  sent := false;
  for i: write_t do
    if !sent & writes[i].stage = NO_WRITE then
      writes[i].stage  := WRITE_REQUESTED;
      writes[i].bucket := b;
      writes[i].way    := w;
      writes[i].data   := data;
      sent := true;
    end;
  end;
  assert sent "write queue overflow";
  waiting[b] := waiting[b] + 1;
end;

procedure write_line_back(l: line_t);
var data: record_t;
begin
  data.valid   := true;
  data.key     := lines[l].key;
  data.version := lines[l].version;
  data.last    := lines[l].last;
  assert !lines[l].fresh "write-back of a context with no last-seen time";
  send_write(lines[l].bucket, lines[l].way, data);
end;

procedure send_invalidate(b: bucket_t; w: way_t);
var data: record_t;
begin
  undefine data;
  data.valid := false;
  send_write(b, w, data);
end;

-- every packet of an ended flow not yet handed off must find it expired too
procedure end_flow(f: flow_t);
begin
  assert ghost[f].live "flow-end record for a flow with no context";
  assert forall p: packet_t do
    (packets[p].stage = QUEUED | packets[p].stage = ATTACHED) & packets[p].flow = f
      -> expired(ghost[f].last, packets[p].arrival)
  end "flow ended that a packet in flight would have continued";
  undefine ghost[f];
  ghost[f].live := false;
end;

procedure drop_transient(f: flow_t);
begin
  undefine ghost[f];
  ghost[f].live := false;
end;

-- ===========================================================================
-- Fill resolution
-- ===========================================================================

procedure install(l: line_t; w: way_t; data: record_t);
begin
  lines[l].valid   := true;
  lines[l].pending := false;
  lines[l].dirty   := false;
  lines[l].fresh   := false;
  lines[l].way     := w;
  lines[l].version := data.version;
  lines[l].last    := data.last;
end;

function pending_key(b: bucket_t; f: flow_t): boolean;
begin
  return exists l: line_t do
    lines[l].pending & lines[l].bucket = b & lines[l].key = f
  end;
end;

procedure try_match(l: line_t; data: bucket_data_t);
var done: boolean;
begin
  done := false;
  for w: way_t do
    if !done & !way_held(lines[l].bucket, w) & data[w].valid & data[w].key = lines[l].key then
      install(l, w, data[w]);
      done := true;
    end;
  end;
end;

procedure insert(l: line_t; data: bucket_data_t);
var done: boolean;
var b: bucket_t;
begin
  b := lines[l].bucket;
  done := false;

  -- empty way first, then an expired one
  for w: way_t do
    if !done & !way_held(b, w) & !data[w].valid then
      done := true;
      lines[l].way := w;
    end;
  end;
  for w: way_t do
    if !done & !way_held(b, w) & data[w].valid
       & expired(data[w].last, reference_time())
       & (MATCH_FIRST = 0 | !pending_key(b, data[w].key)) then
      done := true;
      lines[l].way := w;
      end_flow(data[w].key);
    end;
  end;

  lines[l].valid     := true;
  lines[l].pending   := false;
  lines[l].fresh     := true;
  lines[l].version   := 0;
  undefine lines[l].last;
  if done then
    lines[l].dirty := true;
  else
    lines[l].transient := true;
    lines[l].dirty     := false;
    undefine lines[l].way;
  end;
end;

procedure resolve(b: bucket_t; data: bucket_data_t);
begin
  if MATCH_FIRST = 1 then
    for l: line_t do
      if lines[l].pending & lines[l].bucket = b then try_match(l, data); end;
    end;
    for l: line_t do
      if lines[l].pending & lines[l].bucket = b then insert(l, data); end;
    end;
  else
    for l: line_t do
      if lines[l].pending & lines[l].bucket = b then
        try_match(l, data);
        if lines[l].pending then insert(l, data); end;
      end;
    end;
  end;

  -- scanner share: age ways that no line holds
  if fills[b].scan then
    for w: way_t do
      if !way_held(b, w) & data[w].valid & expired(data[w].last, reference_time()) then
        end_flow(data[w].key);
        send_invalidate(b, w);
      end;
    end;
  end;
end;

procedure fail_fill(b: bucket_t);
begin
  for l: line_t do
    if lines[l].pending & lines[l].bucket = b then
      for p: packet_t do
        if packets[p].stage = ATTACHED & packets[p].line = l then free_packet(p); end;
      end;
      clear_line(l);
    end;
  end;
end;

-- ===========================================================================
-- Start state
-- ===========================================================================

startstate "cleared table"
begin
  now := 0;
  for b: bucket_t do
    for w: way_t do
      undefine memory[b][w];
      memory[b][w].valid := false;
    end;
    fills[b].stage := NO_FILL;
    fills[b].scan  := false;
    undefine reads[b];
    reads[b].stage := NO_READ;
    waiting[b] := 0;
  end;
  for l: line_t do clear_line(l); end;
  for p: packet_t do
    undefine packets[p];
    packets[p].stage := IDLE;
  end;
  for i: write_t do
    undefine writes[i];
    writes[i].stage := NO_WRITE;
  end;
  for f: flow_t do
    undefine ghost[f];
    ghost[f].live := false;
  end;
end;

-- ===========================================================================
-- Time and arrivals
-- ===========================================================================

rule "time advances"
  now < TIME_MAX
==>
begin
  now := now + 1;
end;

ruleset p: packet_t; f: flow_t do
  rule "packet arrives"
    packets[p].stage = IDLE
  ==>
  begin
    packets[p].rank    := in_flight();
    packets[p].stage   := QUEUED;
    packets[p].flow    := f;
    packets[p].arrival := now;
    undefine packets[p].line;
  end;
end;

-- ===========================================================================
-- Lookup
-- ===========================================================================

ruleset p: packet_t do
  rule "lookup hit"
    oldest_queued(p)
    & exists l: line_t do
        (lines[l].valid | lines[l].pending) & lines[l].key = packets[p].flow
      end
  ==>
  begin
    for l: line_t do
      if (lines[l].valid | lines[l].pending) & lines[l].key = packets[p].flow then
        lines[l].refs := lines[l].refs + 1;
        packets[p].line := l;
      end;
    end;
    packets[p].stage := ATTACHED;
  end;
end;

-- victim: unreferenced, not pending, and no fill for its bucket
ruleset p: packet_t; l: line_t do
  rule "lookup miss"
    oldest_queued(p)
    & !exists k: line_t do
         (lines[k].valid | lines[k].pending) & lines[k].key = packets[p].flow
       end
    & !lines[l].pending & lines[l].refs = 0
    & (!lines[l].valid | !bucket_busy(lines[l].bucket))
  ==>
  var b: bucket_t;
  begin
    assert !lines[l].transient "unreferenced transient line left valid";
    if lines[l].valid & lines[l].dirty then write_line_back(l); end;

    b := bucket_of(packets[p].flow);
    clear_line(l);
    lines[l].pending := true;
    lines[l].bucket  := b;
    lines[l].key     := packets[p].flow;
    lines[l].refs    := 1;
    packets[p].line  := l;
    packets[p].stage := ATTACHED;

    if fills[b].stage = NO_FILL then
      fills[b].stage := FILL_WAITING;
      fills[b].scan  := false;
    end;
  end;
end;

-- ===========================================================================
-- Fill issue (rule 1) and memory
-- ===========================================================================

ruleset b: bucket_t do
  rule "fill issued"
    fills[b].stage = FILL_WAITING & waiting[b] = 0
  ==>
  begin
    assert reads[b].stage = NO_READ "second read of a bucket";
    fills[b].stage := FILL_OUT;
    reads[b].stage := READ_REQUESTED;
  end;

  rule "scanner visits bucket"
    SCANNER = 1 & fills[b].stage = NO_FILL & waiting[b] = 0
    & exists w: way_t do memory[b][w].valid end
  ==>
  begin
    assert reads[b].stage = NO_READ "second read of a bucket";
    fills[b].stage := FILL_OUT;
    fills[b].scan  := true;
    reads[b].stage := READ_REQUESTED;
  end;
end;

-- Memory of a bucket never changes while its read is out (asserted in
-- send_write), so a read is served when its response is taken, and a write
-- lands when its response returns.
ruleset b: bucket_t; failed: boolean do
  rule "fill response"
    reads[b].stage = READ_REQUESTED & (FILL_ERRORS = 1 | !failed)
  ==>
  var data: bucket_data_t;
  begin
    if fills[b].stage != FILL_OUT then error "unexpected fill response"; end;
    data := memory[b];
    undefine reads[b];
    reads[b].stage := NO_READ;

    fills[b].stage := NO_FILL;
    if failed then
      fail_fill(b);
    else
      resolve(b, data);
    end;
    fills[b].scan := false;
  end;
end;

ruleset i: write_t do
  rule "write response"
    writes[i].stage = WRITE_REQUESTED
  ==>
  begin
    if waiting[writes[i].bucket] = 0 then error "unexpected write response"; end;
    memory[writes[i].bucket][writes[i].way] := writes[i].data;
    if !writes[i].data.valid then
      undefine memory[writes[i].bucket][writes[i].way];
      memory[writes[i].bucket][writes[i].way].valid := false;
    end;
    waiting[writes[i].bucket] := waiting[writes[i].bucket] - 1;
    undefine writes[i];
    writes[i].stage := NO_WRITE;
  end;
end;

-- ===========================================================================
-- Hand-off and retirement
-- ===========================================================================

ruleset p: packet_t do
  rule "hand-off"
    packets[p].stage = ATTACHED
    & lines[packets[p].line].valid
    & forall q: packet_t do
        !((packets[q].stage = ATTACHED | packets[q].stage = RUNNING)
          & packets[q].line = packets[p].line
          & packets[q].rank < packets[p].rank)
      end
  ==>
  var l: line_t;
  var f: flow_t;
  begin
    l := packets[p].line;
    f := packets[p].flow;
    assert lines[l].key = f "packet attached to another flow's line";
    assert forall q: packet_t do
      !(packets[q].stage != IDLE & packets[q].flow = f & packets[q].rank < packets[p].rank
        & packets[q].stage != RUNNING)
    end "flow packets handed off out of order";

    -- the context its predecessor wrote, or a new one
    if ghost[f].live then
      assert !lines[l].fresh & lines[l].version = ghost[f].version
             & lines[l].last = ghost[f].last "stale context handed off";
    else
      assert lines[l].fresh "ended context handed off";
    end;

    if !lines[l].fresh & expired(lines[l].last, packets[p].arrival) then
      end_flow(f);
      lines[l].fresh   := true;
      lines[l].version := 0;
      undefine lines[l].last;
      if !lines[l].transient then lines[l].dirty := true; end;
    end;
    packets[p].stage := RUNNING;
  end;

  rule "retire"
    packets[p].stage = RUNNING
  ==>
  var l: line_t;
  var f: flow_t;
  begin
    l := packets[p].line;
    f := packets[p].flow;
    lines[l].version := (lines[l].version + 1) % VERSIONS;
    lines[l].last    := packets[p].arrival;
    lines[l].fresh   := false;
    if !lines[l].transient then lines[l].dirty := true; end;
    lines[l].refs    := lines[l].refs - 1;

    ghost[f].live    := true;
    ghost[f].version := lines[l].version;
    ghost[f].last    := lines[l].last;

    if lines[l].transient & lines[l].refs = 0 then
      drop_transient(f);
      clear_line(l);
    end;
    free_packet(p);
  end;
end;

-- ===========================================================================
-- Flush and scanner on lines (rule 2)
-- ===========================================================================

ruleset l: line_t do
  rule "flush line"
    FLUSH = 1 & lines[l].valid & lines[l].refs = 0 & !bucket_busy(lines[l].bucket)
  ==>
  begin
    if lines[l].dirty then write_line_back(l); end;
    clear_line(l);
  end;

  rule "scanner expires line"
    SCANNER = 1 & lines[l].valid & !lines[l].transient & !lines[l].fresh & lines[l].refs = 0
    & !bucket_busy(lines[l].bucket)
    & expired(lines[l].last, reference_time())
  ==>
  begin
    end_flow(lines[l].key);
    send_invalidate(lines[l].bucket, lines[l].way);
    clear_line(l);
  end;
end;

-- ===========================================================================
-- Invariants
-- ===========================================================================

invariant "one line per flow"
  forall k: line_t do forall l: line_t do
    k != l & (lines[k].valid | lines[k].pending) & (lines[l].valid | lines[l].pending)
      -> lines[k].key != lines[l].key
  end end;

invariant "one line per way"
  forall k: line_t do forall l: line_t do
    k != l & lines[k].valid & !lines[k].transient & lines[l].valid & !lines[l].transient
      & lines[k].bucket = lines[l].bucket -> lines[k].way != lines[l].way
  end end;

invariant "line in its flow's bucket"
  forall l: line_t do
    (lines[l].valid | lines[l].pending) -> lines[l].bucket = bucket_of(lines[l].key)
  end;

-- the newest copy of a way: line, else write in flight, else memory
invariant "one way per flow"
  forall b: bucket_t do forall f: flow_t do
    !(forall w: way_t do
        (exists l: line_t do
           lines[l].valid & !lines[l].transient & lines[l].bucket = b & lines[l].way = w
           & lines[l].key = f end)
        | (!way_held(b, w)
           & exists i: write_t do
               writes[i].stage = WRITE_REQUESTED & writes[i].bucket = b & writes[i].way = w
               & writes[i].data.valid & writes[i].data.key = f end)
        | (!way_held(b, w)
           & !exists i: write_t do
               writes[i].stage = WRITE_REQUESTED & writes[i].bucket = b & writes[i].way = w end
           & memory[b][w].valid & memory[b][w].key = f)
      end)
  end end;

invariant "no write races a fill"
  forall b: bucket_t do fills[b].stage = FILL_OUT -> waiting[b] = 0 end;

invariant "reference counts match packets"
  forall l: line_t do lines[l].refs = attached(l) end;

invariant "pending line has a fill"
  forall l: line_t do lines[l].pending -> bucket_busy(lines[l].bucket) end;

invariant "one thread per line"
  forall p: packet_t do forall q: packet_t do
    p != q & packets[p].stage = RUNNING & packets[q].stage = RUNNING
      -> packets[p].line != packets[q].line
  end end;

liveness "every packet completes"
  forall p: packet_t do packets[p].stage = IDLE end;
