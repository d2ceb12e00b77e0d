==============================
Flow cache protocol models
==============================

The flow cache of every slice keeps flow contexts from the two-way memory
table in sets of lines, fills whole buckets with reordering reads and writes
dirty lines back. Two Murphi models check this protocol before the
``jm_flowctx`` RTL is written. The first follows the messages between one
slice and the memory, and the second follows the set-update pipeline cycle by
cycle. Both are run by ``make model``, outside CI. Every decision below is
binding on ``jm_flowctx``, and every counterexample in section 8 becomes a
directed test listed in section 9.

1. Protocol under check
=======================

A lookup compares the full key against the lines of its set. A hit adds a
reference. A miss takes a victim that has no references, no pending fill and
no fill outstanding for its bucket, copies a dirty victim to the write-back
path and makes the line pending with the new key. One fill per bucket is
outstanding at a time and is shared by every pending line of the bucket.

Two ordering rules keep memory coherent, because reads and writes are not
ordered against each other:

1. A fill for a bucket is not issued while a write to that bucket (a
   write-back or an invalidating write of a way) waits for its response.
2. No line of a bucket with a fill outstanding is removed from the cache,
   whether by victim choice, scanner expiry or flush. The scanner and the
   flush skip such lines and return to them later.

At a fill return each pending line of the bucket resolves against the two
records. The memory copy of a way held by a valid line is ignored. A key
match installs the record. Otherwise the flow is inserted into a way that is
empty or holds an expired flow and is held by no line, and a reclaimed flow
gets a flow-end record. With no such way the line becomes transient. A fill
error ends the waiting packets with an error verdict and leaves the line
invalid.

A flow has expired when the arrival time of the packet about to take its
context, less its last-seen time, exceeds its timeout. The test is made at
hand-off, and an expired context is ended and replaced in the same line and
way. The scanner ages only unreferenced, non-pending lines and memory buckets,
against the arrival time of the oldest packet not yet looked up in the slice,
or the current time when there is none.

2. Model 1, messages
====================

``dv/murphi/flow_messages.m`` holds one slice and one cache set against a
memory that answers every read and write in any order. Both buckets map to
the one set, so their flows contend for its two lines. The model contains:

- packet arrival with a block-time stamp, lookup in arrival order (hit, hit
  on a pending line, miss with any eligible victim, set-full stall);
- the fill table per bucket (waiting for rule 1, outstanding), fill issue,
  shared fills and fill errors;
- fill resolution (match, insertion into an empty or expired way, reclaim
  with flow-end record, transient line);
- dirty eviction, write-back and write responses, with rule 1 and rule 2;
- hand-off in line order with the expiry test, retirement that writes the
  context back to the line with a new version and last-seen time;
- flush of a line, scanner expiry of a line and scanner visits of a memory
  bucket, which are fills without a packet.

A message that the slice does not expect (a fill response for a bucket with
no fill outstanding, a write response with no write owed) is an error.

Block time is a counter that advances by one up to ``TIME_MAX`` and then
stops, and every flow has the timeout ``TIMEOUT``. Expiry is therefore
computed from real arrival and last-seen times, not chosen at random, so the
model can check that the scanner never ends a flow that a packet in flight
would have continued. The memory table starts with every way invalid, as the
hardware clear command leaves it.

The sizes of model 1 are given in the following table.

===============  =======  ===================================================
Constant         Value    Meaning
===============  =======  ===================================================
``BUCKETS``      2        buckets, both mapped to the one set
``WAYS``         2        ways per bucket
``FLOWS``        3        flows
``LINES``        2        lines in the set
``PACKETS``      2        packets in flight (3 in the source, cut per run)
``WRITES``       3        writes in flight
``VERSIONS``     2        context versions, counted modulo this value
``TIME_MAX``     1        last value of block time
``TIMEOUT``      0        flow timeout in block-time units
``SPLIT``        2 or 3   flows below ``SPLIT`` hash to bucket 0
``SCANNER``      1 or 0   scanner visits of lines and buckets present
``FLUSH``        1 or 0   flush of lines present
``FILL_ERRORS``  1 or 0   error responses to fills present
``MATCH_FIRST``  1        0 restores the rejected resolution order of C1
===============  =======  ===================================================

3. Model 2, set-update pipeline
===============================

``dv/murphi/set_pipeline.m`` holds one set, its set RAM, the fill table and
the packets, and advances the pipeline one clock per rule. Every operation
meets the same set, so every pair of operations is a same-set pair and
every cycle offset between them is explored. At most one operation enters
per cycle, chosen freely among a lookup (the oldest waiting packet), a fill
resolution or fill error, a retirement and a scanner visit of a line, or
none.

The pipeline has three stages, which match the one-cycle read of the
``jm_ram_1r1w`` wrapper. The stages are described in the following table.

======  ======================================================================
Stage   Work
======  ======================================================================
Read    set address presented to the set RAM
Decide  read data returns, keys are compared and the new set is decided from
        the newest copy that forwarding gives, the fill table is read and
        written, and dispatch is told the outcome
Write   the new set is written, and a read of the same set in this cycle
        returns the old contents
======  ======================================================================

The decide stage takes its copy of the set from the write stage when that
holds an operation, else from the write of the previous cycle, else from its
own read data. The previous-cycle source is needed because the RAM returns
old data for a read in the cycle of a write (section 8, case C4).

A lookup that finds the set full in decide writes nothing and is replayed from
the input. Any lookup behind it in the read stage is cancelled and replayed
too, and the input takes no lookup in that cycle. Retirements, fill
resolutions and scanner visits are never held.

Memory contents and context data are left out of model 2, because model 1
checks them. A fill resolution carries a free choice of installed or
transient for its lines, and a fill error ends the packets of every pending
line of its bucket.

The sizes of model 2 are given in the following table.

====================  =============  =======================================
Constant              Value          Meaning
====================  =============  =======================================
``BUCKETS``           2              buckets, both mapped to the one set
``FLOWS``             3 or 2         flows
``LINES``             2 or 1         lines in the set
``PACKETS``           2 or 3         packets in flight
``FORWARD``           2              0 and 1 restore C3 and C4
``FILL_AT_DECIDE``    1              0 restores C5
``STALL_IN_PLACE``    0              1 restores C6
``REPLAY_YOUNGER``    1              0 restores C7
====================  =============  =======================================

4. Invariants
=============

Both models check the properties in the following table after every rule,
besides the assertions made inside rules. A ghost copy of every flow's newest
context (model 1) or of the set as if every operation were applied at once
(model 2) gives the expected values.

=====================================  =======  ==============================
Property                               Model    Kind
=====================================  =======  ==============================
one line per flow                      1, 2     ownership
one line per way                       1        ownership
one way per flow, newest copy          1        ownership
line in its flow's bucket              1        ownership
hand-off sees the predecessor's        1        data (version, last-seen)
context, or a new one after an end
no flow-end record for a flow with     1        data
no context
scanner or reclaim never ends a flow   1        data (expiry rule)
that a waiting packet would continue
no write-back of a context without     1        data
a last-seen time
no write to a bucket while its fill    1        order
is out, no second read of a bucket
packets of a flow handed off in        1, 2     order
arrival order, one thread per line
decide never works on a stale copy     2        data (review finding R2)
drained pipeline leaves RAM equal to   2        data
the ghost set
reference counts equal attached        1, 2     ownership
packets
pending line has a fill                1, 2     liveness of fills
fill only for a pending line           2        liveness of fills
unexpected fill or write response      1        protocol
every packet completes (from every     1, 2     liveness
state some path empties the slice)
no state without a move                1, 2     deadlock (rumur default)
=====================================  =======  ==============================

The liveness property is rumur's: from every reachable state a state where
every packet has completed can be reached. This shows that no set stays
full and no packet waits for ever, but it assumes no fairness, so a path
that starves one packet for ever is not ruled out by the model.

5. What the models leave out
============================

A run that passed five minutes was cut down. The cuts are:

- Model 1 runs with two packets in flight. The source holds three, which
  did not finish in five minutes. Two packets still share a fill, queue
  behind each other on one line and meet a retirement with a lookup.
- Model 1 runs in two configurations, because one run with everything did
  not finish. The two-bucket run (``SPLIT`` of 2) has block time stopped at
  zero and no scanner, so no flow expires there. It checks contention for
  lines between buckets, fills, write-backs, flush and fill errors. The
  one-bucket run (``SPLIT`` of 3, the other bucket idle) has no flush and
  no fill errors, and checks expiry, reclaim, transient lines and the
  scanner. No run holds expiry and contention between buckets together, or
  fill errors together with expiry.
- Block time stops at ``TIME_MAX``, so expiry is explored over one step of
  time, and versions are counted modulo two, so a copy two versions stale is
  not told apart from the current one.
- Model 1 serves a read when its response is taken and applies a write when
  its response returns. This is exact while memory of a bucket never changes
  with its read out, which the model asserts.
- Model 2 runs in two sizes: two lines, three flows and two packets (all
  operations meeting, no set-full) and one line, two flows and three packets
  (set-full and replay). Two lines with three packets did not finish.
- Model 2 does not hold the flush, which changes a set in the same way as a
  scanner expiry, nor scanner visits of memory buckets, which model 1 holds.
- Neither model holds more than one set, the aging rate, counters, the
  flow-end record path to the capture unit, AXI IDs beyond one per fill, or
  reset.

6. Runs
=======

``make model`` builds every run in ``$(BUILD)/murphi`` (``build/murphi`` by
default), with rumur and ``cc -O2 -mcx16`` and two verifier threads, and
fails when rumur is missing, when a run reports an error, or when a run
passes ``MURPHI_LIMIT`` (300 s). Besides the runs that must pass, it
restores each rejected choice of section 8 in a copy of the model and
fails unless that copy reports its counterexample. The results below were
measured by ``make model`` on the shared eight-core machine.

The runs that must pass are listed in the following table, with the time
of the verifier alone. The load average of the machine was between 15 and 19
during the run, so times on an idle machine are shorter.

============================  ========  ===========  =========  ======
Run                           Model     States       Rules      Time
============================  ========  ===========  =========  ======
``messages_two_buckets``      1         596,325      2,242,251  57 s
``messages_one_bucket``       1         2,522,966    7,486,649  179 s
``pipeline_two_lines``        2         450,186      1,924,261  18 s
``pipeline_set_full``         2         24,118       93,683     1 s
============================  ========  ===========  =========  ======

Every run reported no error, no deadlock and a proved liveness property.
The runs that restore a rejected choice are listed in the following table.
Each reported its counterexample within 5 s.

====================================  ====  ==================================
Run                                   Case  Error reported
====================================  ====  ==================================
``reject_resolve_in_line_order``      C1    flow ended that a packet in
                                            flight would have continued
``reject_no_forward``                 C3    decision on a stale copy of the
                                            set
``reject_write_stage_forward_only``   C4    decision on a stale copy of the
                                            set
``reject_fill_table_at_read``         C5    invariant "pending line has a
                                            fill"
``reject_stall_in_place``             C6    deadlock
``reject_replay_in_place``            C7    flow packets handed off out of
                                            order
====================================  ====  ==================================

The whole target took about seven minutes, most of it compiling the
generated verifiers. ``messages_one_bucket`` is the run nearest the 300 s
limit. If it times out on a busier machine, it must be cut further and
section 5 updated.

7. Decisions taken in the models
================================

The models needed the following choices, which the plan left open. Each is
binding on ``jm_flowctx``.

The decisions are listed in the following table.

=====  =====================================================================
No.    Decision
=====  =====================================================================
D1     Block time is a counter from 0 to ``TIME_MAX`` and a flow has expired
       when the reference time less its last-seen time exceeds ``TIMEOUT``.
       Arrival stamps, last-seen times and the scanner's reference time are
       all taken from it, so expiry is computed, not guessed.
D2     A new context (inserted, transient, or replacing an expired one) has
       no last-seen time until its first retirement. It never expires at
       hand-off and is never written back before that retirement (asserted).
D3     A line that takes a way by insertion is dirty from the insertion, so
       the way is always rewritten and a reclaimed flow never reappears from
       memory.
D4     A transient line is dropped at the retirement that takes its
       reference count to zero. No flow-end record is made, the insert
       failure is counted, and the next packet of the flow misses and gets a
       new context.
D5     Any unreferenced, non-pending line may be the victim, so every
       replacement policy is covered. Rule 2 is tested against the fill
       table and counts a fill that waits for rule 1 as outstanding.
D6     The scanner visit of a memory bucket is a fill without a packet. It is
       issued only when the bucket has no fill and no write outstanding, and
       a miss on that bucket while it is out shares it.
D7     At a fill return the fill entry is released first, and only then are
       the scanner's invalidating writes issued. These writes count as
       write-backs of the bucket, so rule 1 holds the next fill until their
       responses return (counterexample C2).
D8     At a fill return every pending line with a key match installs before
       any pending line inserts, and a way whose flow is pending in a line
       of the same bucket is never reclaimed (counterexample C1).
D9     Reclaim at insertion and scanner expiry both measure against the
       scanner's reference time (oldest packet not yet looked up, else the
       current time), never the arrival time of the inserting packet.
D10    The scanner share of a fill is resolved after the pending lines and
       skips every way then held by a valid line.
D11    A fill error leaves every pending line of the bucket invalid, ends
       its packets and writes nothing to memory. The next packet of the flow
       fills again and sees the context retired before the error.
D12    The set-update pipeline has three stages: read, decide and write.
       Forwarding into decide takes the write stage, else the previous
       cycle's write, else the read data (counterexamples C3 and C4).
D13    The fill table is read and written only in the decide stage, in the
       same cycle as the set change. A fill entry is released by the decide
       of its resolution, so a lookup decided earlier is resolved by it and a
       lookup decided later issues a new fill (counterexample C5).
D14    A lookup that finds the set full in decide is replayed, never held in
       the pipeline, because retirements and fill resolutions must pass it
       (counterexample C6).
D15    When a lookup is replayed, a lookup in the read stage is cancelled and
       replayed behind it, and the input takes no lookup in that cycle
       (counterexample C7).
D16    Scanner visits and retirements re-test their conditions in decide,
       on the forwarded copy, never on the copy read earlier.
=====  =====================================================================

8. Counterexamples and fixes
============================

Each counterexample below was reported by a model. All but C2, which was
an ordering choice inside the model, are kept as runs of ``make model`` that
must still find them.

The counterexamples are listed in the following table. Each names the
rejected choice, the run of ``make model`` that restores it, what the model
showed and the fix now in section 7.

=====  ==========================================================================
No.    Counterexample
=====  ==========================================================================
C1     Run ``reject_resolve_in_line_order``. Flows F and G of one bucket miss
       and share one fill. Memory holds G in one way and another flow in the
       other, both last seen more than a timeout before the current time,
       while G's packet arrived within G's timeout. The line of F resolves
       first, finds no empty way and reclaims G's way, ending G, although
       G's packet would have continued it. Fix: decisions D8 and D9.
C2     Found while the model was written. The scanner share of a fill issued
       its invalidating write while the fill entry was still marked
       outstanding, which broke the order check between writes and fills of
       the bucket. Fix: decision D7.
C3     Run ``reject_no_forward``, design review finding R2. A lookup read
       the set, a fill resolution decided a change to it, and the lookup then
       decided on its stale read data, so its write would have restored the
       older copy and undone the resolution. Fix: decision D12.
C4     Run ``reject_write_stage_forward_only``. With forwarding from the
       write stage alone, an operation that read the set in the cycle the
       previous operation wrote it received old data (the RAM returns old
       contents under a same-cycle write) and decided on it. Fix: decision
       D12, forwarding of the previous cycle's write.
C5     Run ``reject_fill_table_at_read``. A lookup saw the bucket's fill
       outstanding when it was read and planned to share it, but the fill's
       resolution decided first and released the entry. The lookup's line
       was left pending with no fill, and the set lost a line for ever.
       Fix: decision D13.
C6     Run ``reject_stall_in_place``. A lookup that found the set full held
       the decide stage. The retirement that would have released a line
       could not enter behind it, and the slice stopped. Fix: decision D14.
C7     Run ``reject_replay_in_place``. A lookup of flow A was replayed for a
       full set in the cycle a younger lookup of A entered. A line was
       released, the younger lookup missed and took it, and the older one
       then hit the younger one's pending line and was handed off after it.
       Fix: decision D15.
=====  ==========================================================================

9. Directed tests for jm_flowctx
================================

The cases below turn the counterexamples and the review finding R2 into
directed tests of the ``jm_flowctx`` testbench. Each is written against
the memory model that reorders per ID.

The cases are listed in the following table. "Same set" means buckets whose
low ten bits are equal, so every operation of a case meets one set.

=====  =====================================  ====================================
Case   Stimulus                               Expected outcome
=====  =====================================  ====================================
T1     Preload one bucket with flow G         G's packet continues G's context
(C1)   (last-seen 0) and flow H (recent).     (same state, F0 to F15). F is
       Block time past G's timeout with no    transient and its insert failure is
       packet waiting. Send a packet of a     counted. No flow-end record for G.
       new flow F, then one of G, both
       arriving within G's timeout, and
       hold the fill until both are
       pending.
T2     Scanner visit of a bucket with one     One flow-end record, the way written
(C2)   expired way, then at once a miss on    invalid, and the fill of the miss is
       that bucket.                           issued only after that write's
                                              response (check on the AXI bus).
T3     Lookup miss followed by a fill         Every offset: no line left pending
(C3,   return, a fill error, a retirement     without a fill, every reference
C4,    and a scanner visit on the same set,   count returns to zero when the
R2)    each at offsets 0 to 4 cycles after    packets retire, and the set state
       the lookup, and the reverse order.     after the run equals the reference
                                              model's.
T4     Back-to-back operations on one set     The second operation sees the
(C4)   with exactly one idle cycle between    first's result (for example a
       them, so the second reads in the       second packet of the flow hits the
       first's write cycle.                   line the first made pending).
T5     Miss on a bucket whose fill response   The new packet is ended with the
(C5)   enters the pipeline one cycle ahead,   fill, or a new fill is issued for it,
       in the same cycle and one cycle        never neither. The fill counters
       behind the lookup.                     show one fill per resolution.
T6     Fill all four lines of a set with      The lookup input stalls, the
(C6)   referenced or pending lines, send a    retirement releases a line, the
       fifth flow's packet, then retire one   fifth packet completes. Repeat with
       packet.                                a fill return as the release.
T7     Set full. Two packets of flow A        A's packets are handed off in
(C7)   arrive back to back and a line is      arrival order, the older first, in
       released by a retirement entering one  every offset of the release.
       cycle after the first lookup.
T8     Write-back of flow F's dirty line      The fill for F's bucket is issued
       (victim), then a miss on F before the  only after the write response, and
       write response, with the memory model  the packet sees F's latest context.
       returning the read first if asked.
T9     Flow whose packet gap straddles its    Same verdict and flow-end record in
(R5)   timeout, once with the line resident   both runs. Repeat with the scanner
       and once after a flush.                running at its fastest rate.
T10    Fill error on a bucket with two        Both packets end with the error
       pending lines and a packet waiting     verdict and the counter. The lines
       on each.                               are invalid and the next packet of
                                              each flow fills again.
=====  =====================================  ====================================

10. Implementation notes
========================

The slice pipeline of ``jm_flowctx`` has more stages than model 2 (issue,
compare, decide, data read, data out, response), so three decisions are
realised with a small difference in timing. Each keeps the property that the
model checks.

- Under D15, a lookup issued in the cycle of a replay is cancelled on its way
  into the compare stage instead of being kept out of the pipeline. It is
  replayed behind the lookup that found the set full.
- The rule 1 bookkeeping of a new fill is set up one cycle after its decide
  stage. Sharing and release of fill entries are still decided in the decide
  stage (D13), and an assertion checks that no write to the bucket can be
  allocated in that cycle.
- The reference time of reclaim and scanner expiry (D9) is taken from a
  register one cycle old. An older reference can only spare a flow, never end
  one that a packet in flight would continue.
- Pending lines of one bucket resolve in the arrival order of their first
  packets, as the interface specification requires. Each pending line holds
  a rank, the number of older pending lines of its bucket, and the line of
  rank 0 resolves first. Model 1 resolves in line order, but a miss may take
  any eligible line there, so every arrival order is among its states.
- A scanner visit with its fill out is recorded with its set, beside the set
  state, and is forwarded in the same way (D12), so visits of several sets
  can be out at once. A visit that meets a fill of its bucket, or another
  visit on its set, is issued again later, which is the guard of the visit
  rule of model 1. It is never dropped.
- A context read at hand-off is not a set-update operation, and model 2
  holds no context reads, so the model is unchanged. The read uses a read
  port of the data RAM of its own, which stage D of the set pipeline takes
  first, and it waits while a retirement or fill write to its line is
  presented or in the pipeline. Bucket, way, transient and new-context
  flags are kept in the data word, so the read needs no set state. A
  context that has expired at hand-off gets its flow-end record from one
  set-update operation, which reads the key and the expired context before
  the packet can retire, because retirements wait while such an operation
  is queued.

Every case of section 9 runs as a directed case in the unit test of
``jm_flowctx``, besides its random traffic. So do the R3 offsets, scanner
ageing of a cached line, the insertion order of two new flows of one bucket,
and a scanner visit that meets a fill of its bucket after a jump of block
time. For T3 and T5 the test sweeps the lead of the other operation and
measures the offset at the slice ports, and it fails unless every offset
from -4 to 4 cycles was reached. T3 ends with a cache flush, which completes
only if no line was left pending or referenced, and a comparison of memory
with the test's model. T9 places the flow just ahead of the scanner for its
run with the scanner at an interval of one cycle.
