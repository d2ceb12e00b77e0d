========================
Jember-DPI formal proofs
========================

1 Design
========

Five properties of the block are proved with SymbiYosys on the units that
implement them, at the proof size of the interface specification (section
1.2): two ports, sixteen cells, one engine of four threads, eight program
store entries and one cache slice of two sets of four lines. The whole top
level at that size is too large for the engines, so each proof holds one
unit, or one unit with its own sub-blocks, in a harness.

A harness holds these parts:

- the unit, built from the shipped RTL with ``JM_CFG_PROOF``;
- a shadow model of the unit's neighbours, written from the interface
  contracts, that records which packets, cells, lines and memory requests
  are in flight;
- assumptions that keep the free inputs within those contracts, and the
  properties as immediate assertions inside clocked blocks, the form that the
  formal flow of Yosys accepts;
- where a proof is by induction, invariants of the unit's own state, written
  as assertions on the present state and proved together with the
  properties (section 4.1).

The shadow models are separate modules. Each is also instantiated by a
checker module that holds the same properties, and the assumptions, as
concurrent assertions. A small testbench per harness binds that checker into
the unit and drives it with random traffic that obeys the contracts, so
every property also runs in the simulator. An assumption that the testbench
breaks is reported there as an assertion failure. Three of the checkers are
also bound into the units of the top-level testbench (section 5.2).

``make formal`` runs every proof and every simulation (section 6). The
proofs are built in ``$(BUILD)/formal``.

2 Properties and harnesses
==========================

The table below maps each property of the requirements to its proofs. A
proof is named by its harness and its task, as ``make formal`` reports it.

.. list-table::
   :header-rows: 1
   :widths: 28 20 52

   * - Property
     - Proofs
     - What is proved
   * - No cell is lost or allocated twice
     - ``cells.unique``, ``cells.starve``, ``release.prove``,
       ``release.cover``
     - The free-cell pool of ``jm_ingress`` (``jm_cell_pool``) never hands out
       a cell that a user holds, never hands one cell to both ports in one
       cycle, and never leaves both stashes empty for more than 8 cycles while
       it owns a cell. A release lane of ``jm_pktbuf``
       (``jm_pktbuf_release``) frees exactly the cells of each released
       packet (its first cell, then list entries 1 to count-1), each once and
       in order, looks up only those entries, and frees each packet ID
       once.
   * - No flow is held by two threads
     - ``dispatch.lock``, ``dispatch.bmc``
     - ``jm_dispatch`` never hands a packet of a line to a thread while
       another thread holds that line (``dispatch.lock`` without fill
       errors, section 3.2).
   * - Per-flow dispatch order equals arrival order
     - ``parse.order``, ``parse.known``, ``parse.bmc``, ``parse.cover``,
       ``dispatch.order``, ``dispatch.bmc``
     - ``jm_parse`` issues lookups in arrival order (``parse.order``,
       undecided, section 7), and each lookup or bypass is a packet that
       arrived and has not left. ``jm_dispatch``
       makes the packets of one line ready for a thread in the order they
       arrived, and only packets that wait on that line, and the hand-off
       carries the ID of the packet made ready, read back from the shared
       packet record store (``dispatch.order``, packets of both ports,
       without fill errors, section 3.2).
       That only packets waiting on a failed line get an error verdict is
       checked by ``dispatch.bmc`` to depth 16 and in simulation only.
   * - At most one fill is outstanding per flow
     - ``flowctx.rules``, ``flowctx.rulescover``, ``flowctx.portcover``,
       ``flowctx.cover``
     - ``jm_flowctx`` never issues a bucket read while an earlier read of the
       same bucket has not returned its last beat, never issues one while a
       write to the bucket waits for its response, and never reuses a fill
       ID in flight. ``flowctx.rules`` proves this unbounded for the whole
       unit, with ID reuse and writes, together with the slice rules of
       section 3.2 that the set-update pipeline and the data stages keep.
   * - Every accepted packet reaches exactly one verdict within a bound
     - ``verdict.known``, ``verdict.bound``, ``verdict.cover``,
       ``parse.bound``
     - ``jm_verdict`` releases every packet whose verdict it took exactly
       once, on the capture lanes if kept and the release lanes if dropped,
       within 16 cycles once the verdicts of the packet and of every older
       packet of its port are in. The figure is one release a lane per
       cycle with every older packet of the lane's ports ahead, plus eight
       cycles of pipeline, so the checker bound into the top-level tests
       at full size, where two ports of 512 packet IDs share a lane, allows
       1,032 cycles. That figure is not proved (section 4.1). ``jm_parse``
       passes every arrived packet to the lookup or bypass outputs within
       24 cycles (``parse.bound``, undecided, section 7).

Cycles in the bounds are counted only while every output of the unit is
ready, so the bounds hold under any back-pressure. A bound is checked on one
watched packet slot, held by a register that is never written (or, in the
verdict harness, loaded from free inputs in the first cycle only) and so
takes every value in the proofs. The simulation checkers watch every slot.

3 Environment assumptions
=========================

3.1 Common
----------

Reset is asserted in the first cycle and released for ever after. Data
fields that a unit carries but never tests are tied to zero, which the
properties do not depend on: frame lengths, times, keys, contexts,
verdict details and register settings. Every valid/ready offer toward the
unit is held stable until it is taken.

3.2 Per harness
---------------

The assumptions of each harness are given in the following table. Each
follows a rule of the interface specification or of the unit port lists.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Harness
     - Assumptions
   * - ``parse``
     - A frame end with ``accepted`` carries its port in the ID, a local ID
       below 8 that no waiting packet of the port holds, and the next
       sequence number of the port, whose slot modulo 8 is free. Header
       beats are free. The flow-valid bit of each parse result is a free cut
       point, because only that bit steers a packet (one slice at the proof
       size), so the header decoders and the hash are left out.
   * - ``verdict``
     - Verdicts on the engine and error sources name a packet of a valid
       port with a local ID below 8 that no open verdict of the port holds,
       and a sequence number within 8 of the oldest packet of the port
       without an outcome. Each packet gets one verdict, and the two sources
       never offer the same packet at once. The proof script folds the
       registers that only ever load the tied-off fields to zero (section
       4.1).
   * - ``cells``
     - Ports take a cell only when their stash offers one. A return lane
       offers only a cell that a user holds and does not offer on another
       lane.
   * - ``release``
     - A release names 1 to 38 cells and a first cell below 4,096. The cell
       list returns, the cycle after a granted lookup, an entry that is a
       fixed function of the port, the low ID bits and the index, with bit 12
       set, so every entry of a packet differs from its first cell and from
       its other entries.
       Lookup grants and the free lanes' ready are free.
   * - ``dispatch``
     - A lookup names a packet that is not waiting and a line of the slice.
       A hit needs a valid line with no fill outstanding. A miss joins the
       fill of its line or starts one on a line that no packet references.
       Line events come only for lines with a fill outstanding. Context
       responses come in order, only for requests taken. Threads retire only
       lines they hold. Bypass packets are free. Every task takes lookups
       of both ports. The ``lock``, ``order`` and ``cover`` tasks take
       only fill-done events (assumption ``fill_done_only``),
       which is a restriction and not a rule of the interface.
       ``dispatch.bmc`` and the simulation checker take fill errors too.
   * - ``flowctx``
     - Sixteen flows (four bits of the source port) map to four buckets by
       their two low bits. At most 16 packets are in flight, one per packet
       ID. Dispatch releases a reference only for a line with a packet
       attached and, for a packet that waited on a fill, after the line's
       event. The memory answers every read with four beats of one ID in a
       row, the last with ``rlast``, in any order between IDs, and may
       return read errors. It answers a write only after the data of every
       write address taken. Read data is zero except each record's valid bit
       and four key bits. Times, timeouts and the scanner interval are zero,
       and table clear and cache flush are not used, so no flow expires and
       the scanner does not run. Context reads are not issued.

       The ``rules`` and ``rulescover`` tasks take lookups of any of the
       sixteen flows and releases of any line, with no limit on packets in
       flight, and free ready signals on the result, line event and
       flow-end ports. Only the memory keeps the rules above.

       The ``port`` and ``portcover`` tasks cut the slice's set-update
       pipeline and data stages at their outputs toward the fill entries,
       the write tracker, the write queue and the returned-bucket queue. No
       lookups or releases are offered, and
       the memory keeps the rules above. The cut outputs are free within the
       slice rules below, which are rules of the unit and not of its
       interface.
       ``flowctx.rules`` proves them, and the simulation checker
       (``jm_flowctx_slice_sva``) asserts them. The RTL asserts every rule
       but the bucket range (``jm_flowctx_slice``, and ``jm_flowctx_fill``
       for the free entry), so every simulation of the unit and of the top
       level checks them.

       - A fill or a write is allocated only with an entry free, for one of
         the four buckets.
       - A fill or a write is allocated for a bucket only when every earlier
         fill of that bucket has returned its data.
       - A write enters the write queue once per tracker entry, while the
         entry is held, at a record address of the bucket it was allocated
         for.
       - The returned-bucket queue is popped only while it holds a fill. The
         checker also asserts that the fill popped has returned and has not
         been popped before, which the port proof shows from its
         invariants.

4 Engines and results
=====================

4.1 Engines
-----------

Three engines are used. A proof by induction (``smtbmc`` with ``yices`` or
``bitwuzla``, mode ``prove``) holds for every reachable state. Its depth is
the induction length: the base case checks that many cycles from reset, and
the step shows that the stated number of cycles in which every assertion
holds is always followed by one more. Unbounded proofs by property-directed
reachability use ``abc pdr``. Bounded proofs use ``abc bmc3`` and hold for
every trace of the stated depth in cycles from reset. The ``bmc`` task of a
harness checks its safety properties only, without the bounds of section 2.
A proof that ends neither proved nor failed is undecided, and an undecided
proof is a failure of ``make formal``.

The cell pool harness carries its own invariants, so that a one-step
induction closes. Each of the pool's sixteen cells is held in exactly one
place: the range the fresh counter has not yet handed out, a user (the
shadow's held set), a slot of a return lane, a free bank or a stash. A FIFO
slot counts only while it lies within the level from the read pointer, every
FIFO keeps its write pointer at the read pointer plus its level and its
ready flag at level below depth, and every cell in a used slot is below the
cell count. Uniqueness also bounds every free bank to the four cells of its
bank, so a bank is never pushed while full. The invariants are assertions on
the present state (``always_comb``), not clocked ones, because a clocked
assertion samples the cycle before and would need a two-step induction.

The starvation bound (``cells.starve``) is proved by a six-step induction
on top of the same invariants. From any state that meets them, the pool
leaves both stashes empty for only a few cycles in a row: a stash is
refilled at once while the fresh counter has cells, a free bank is read
within three cycles as the port-to-bank map rotates, and every return lane
with a cell pushes one into a bank each cycle. A wait above 8 cycles would
need more starving cycles in a row than the six steps allow, so the step
closes without an invariant on the wait counter.

The release lane proof (``release.prove``) is a one-step induction. Its
invariants tie the lane to the shadow's requests. The request queue holds the
shadow's requests from the walk pointer (the shadow's tail less the queue
level) to the tail, and the ID queue holds the IDs of the requests started
and not yet freed. The shadow's cell stream is followed from the next cell to
free, one cell at a time through the counts of the requests. The cell queue
holds the next cells of that stream in order, the lookup in flight is the
cell after them, and the walk position (the queue head and the walk index)
comes next. The shadow's next lookup is the walk position while the lane
walks, or lies past it over one-cell requests only. Every FIFO keeps its
write pointer at the read pointer plus its level, and the cell queue and the
lookup in flight never exceed the queue depth. The shadow holds 8 requests,
and the proof shows that the lane never has more open (the
``shadow_never_overflows`` assertion), so the shadow's depth is not an
assumption.

Property 4 is proved unbounded by a one-step induction on a cut of the flow
cache harness (``flowctx.port``, harness ``jm_flowctx_port_fv``). The cut
keeps the shipped fill entries and write tracker (``jm_flowctx_fill``), the
write queue, the returned-bucket queue and the memory port
(``jm_flowctx_mem``), and frees the set-update pipeline and the data stages
within the slice rules of section 3.2. A shadow of the slice's entries
(``jm_flowctx_entries``) records for each fill ID whether it is held, issued
and returned, and its bucket, and for each write tracker entry whether it is
held and queued, and its bucket. The invariants are these:

- Every fill ID is either free (at or past the never-used counter, or once
  in the free list) or held. A held ID is in exactly one place: the setup
  register, waiting for writes, ready, the read address register, the
  memory (the memory shadow's open reads), the gather register or the
  returned-bucket queue, and it counts as issued exactly in the last four.
  A returned fill is held exactly once in the returned-bucket queue, in its
  output queue, the RAM word in flight or a stored RAM word, whose fill ID
  lies in the top column of the queue's RAM.
- Each place keeps the bucket that the fill was allocated for, every bucket
  is one of the four, and no two held fills of one bucket are both
  unreturned.
- Every held write tracker entry is busy in the tracker with the same
  bucket. A queued entry is in exactly one of the write queue, the write job
  before its address is taken, or the memory (the shadow's open writes),
  each at a record of its bucket. The shadow's count of writes per bucket
  matches its open writes, and its count of addresses taken less data
  bursts sent follows the write job's two flags.
- A fill that waits is owed exactly the busy writes that hold it, each of
  its own bucket. An unreturned fill past the setup register sees no busy
  write of its bucket other than those it waits for, so a ready or issued
  fill sees none.
- Every FIFO keeps its write pointer at the read pointer plus its level and
  its ready flag at level below depth, and the single-requester arbiters
  keep their pointer at zero.

The proof script maps the RAMs to flops and folds what no property or
invariant reads, as for the verdict harness, which leaves a model that
``smtbmc yices`` proves in under two minutes. The cover task
(``flowctx.portcover``) shows that the properties' antecedents are reached
under the same assumptions: a fill that waits for a write in cycle 4, a
write address taken in cycle 5, a waiting fill made ready by the response
of its last write in cycle 7, both write entries open in cycle 8, a read
of a bucket after its write was answered and all four fill IDs open in
cycle 9, and a fill ID read a second time in cycle 15. It runs with
``smtbmc bitwuzla``, which took 113 s on a version of the harness where
``yices`` took 184 s at a similar load.

The slice rules that the cut assumes are proved unbounded, together with
property 4, by a one-step induction on the whole flow cache
(``flowctx.rules``, harness ``jm_flowctx_rules_fv``). The harness keeps
every invariant and property of the port proof, asserts the rules instead
of assuming them, and adds invariants on the set-update pipeline and the
data stages. They are these:

- The scanner, aging and flush are idle. No scanner request or visit is
  held, no age or flush op waits, the pass phase is that of pending lines,
  no held fill entry past setup has its scan flag, and no visit is open in
  the visit RAM. Every buffered lookup hashes to one of the four buckets.
- While the start-up walk runs, stages B to F and the forwarding register
  are empty, no pass is busy, no fill or write entry is held, and the set
  already walked is clear.
- Every op in stages B to F is a lookup, flow end, retirement or pass, and
  a lookup or pass in stages B and C names the set of its bucket.
- Exactly one pass is in stages B to F while the issue stage marks a pass
  busy, and none otherwise. A pass in stages B and C is for the fill at the
  head of the returned-bucket queue, with that fill's bucket, and a pass in
  stages D to F is resolved or final.
- The forwarding register, while valid, equals the set RAM word of its set.
  The RAM output register equals the word of the stage C set unless the
  forwarding register covers that set, so stage C sees the true state.
- Every pending or valid line holds a bucket of its own set, and every held
  fill that has not returned has a pending line with its bucket and fill ID
  in that set. A miss on the bucket therefore shares the fill, and a line
  of the bucket is never evicted.
- Every pending line belongs to a held fill of its bucket, and no pending
  line of the head fill is left once its final pass has left stage C.
- Each op in stages D to F that carries a write names a held tracker entry
  not yet queued, at a record address of the entry's bucket, and no two
  such ops name the same entry.
- The free fill entries are never fewer than the lookups in stages B and
  C, and the free tracker entries never fewer than the lookups and passes
  there.

Lookups, releases and the output ready signals are free in this harness, so
its environment contains that of ``flowctx.bmc``. It asserts every property
of ``flowctx.bmc``, and every property and invariant of ``flowctx.port``
together with the rules that the port proof assumes. Both tasks have
therefore left ``FORMAL_PROOFS``. The proof script is that of the port proof
without the cut points. The cover task (``flowctx.rulescover``) shows on the
same harness a fill allocated in cycle 7, a miss that shares a pending fill
in cycle 8 and a fill resolved and popped in cycle 21. A planted fault that
lets a miss on a bucket with a pending line allocate a new fill fails the
induction on ``fill_alloc_after_bucket_returned``, and one that moves a
write-back to the neighbouring bucket's record fails it on
``write_push_of_held_entry``. A third, which pops the returned bucket at
every pass instead of the final one, fails it on
``lines_of_held_fills_inv``. Without that invariant the third fault passed,
because the pending line it leaves behind stops progress but breaks none of
the properties. The unit test catches it by its watchdog. The faults were
applied to a scratch copy of the RTL only.

The rules proof runs with ``smtbmc bitwuzla``. With the last invariant
added, ``smtbmc yices`` had no result after 5 minutes of induction, and
``smtbmc boolector`` had none after about 160 s, when it was stopped.

``flowctx.bmc`` is a bounded check of the full harness, kept in the proof
file but not in ``FORMAL_PROOFS``. Before the model is built, the RAMs are
mapped to flops and wide cells are split by bit usage, so that the record,
context and packet bits that no property or assumption reads are removed.
That leaves about 17,700 state bits of some 122,000, and ``smtbmc yices``
then checks 17 cycles in about a minute. Each further cycle takes several
times longer than the one before, and the check of cycle 17 had not finished
after 3 minutes. The depth covers the first fills after reset only. The
cover task (``flowctx.cover``) shows the first read in cycle 10, the first
burst returned in cycle 14 and all four fill IDs in flight in cycle 15.
Longer cover runs found the second burst returned in cycle 18.

The reach task (``flowctx.reach``) holds covers of what property 4 is about:
a fill ID read a second time, a write address taken, a fill entry that waits
for a write to its bucket, and a read of a bucket after a write to it was
answered. The task fails, because none of them is reached by cycle 17. A run
of the same task to depth 45 had reached none of them through cycle 22 when
its time limit of 900 s ended it in cycle 23. Cycle 21 took 83 s and cycle
22 took 524 s. Fill IDs are first taken in order from a counter, so an ID is
read a second time only after all four have been used and one has been
released by the last pass of its fill. In the harness, where the scanner and
flush are off and retirements are release-only, a write is issued only when
a miss evicts a dirty line, a line becomes dirty only when a fill inserts a
new flow, and a dirty line is evicted only from a set with no free or clean
line. A write therefore follows a completed fill, its passes, the release of
the line's reference and a further miss in the set. The reach task is kept in
the proof file but has left ``FORMAL_PROOFS``, because ``flowctx.rules``
proves property 4 unbounded on the whole unit, and the same behaviours are
reached by ``flowctx.portcover`` on the cut and by the simulation checker
on the whole unit (section 5.1).

Other engines reach no further. ``abc bmc3`` completed cycle 16 after 128 s
of solver time and had not completed cycle 17 when it was stopped after
360 s, and ``abc pdr`` was at frame 9 when it was stopped after 330 s. A
three-step induction without invariants fails in 47 s, on
``write_id_in_range_only`` from a state that the step does not show to be
reachable. These runs were made before ``flowctx.rules`` was written.

The verdict harness is proved by a one-step induction with ``smtbmc
bitwuzla``. With ``yices`` and ``boolector``, on the model before the data
registers were folded (below), the same step ran for 15 minutes without a
result. Its invariants place every open verdict of the
shadow in exactly one place of ``jm_verdict``, holding the verdict's ID and
keep bit. A verdict at or past its port's read pointer is in an input
register, the table write stage or a valid table slot. Verdicts that have
been read keep sequence order, so the table read and each outcome queue
entry follow from the read pointer and the queue level, and the older ones
are in the lane registers, found by ID. Open verdicts of a port hold
distinct IDs, every register slice keeps its skid entry behind its output
entry, and every FIFO keeps its write pointer at the read pointer plus its
level, with room for a pending table read. The invariants take one port per
lane, as at the proof size.

The proof script maps the table and the outcome queues to registers and
optimizes without keeping don't-care values, so registers that only ever
load the tied-off fields are folded to zero. Only the ID, keep bit and
sequence number remain of the data, between 816 and 916 register bits by
task. The folded registers hold only tied-off fields, which no property or
invariant reads. A register that only holds its own value would be folded
too, so the watched slot is loaded from free inputs in the first cycle.

The release bound (``verdict.bound``) adds one invariant on the watched
packet's wait counter. Each open verdict up to the watched one is given the
most flowing cycles it can still need to leave the outcome queue, by its
place, as listed below. The queue lets one verdict out per flowing cycle,
so a verdict leaves within the larger of its own figure and one more than
its predecessor's, and the watched packet leaves the lane one cycle later.
The invariant states that the wait counter plus this figure is at most 16.
The figure can reach 8 + 7 + 1 = 16, when the oldest of eight open verdicts
waits in an input skid entry.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Place of the verdict
     - Flowing cycles to leave the queue
   * - Outcome queue
     - 1, or 2 while a lane skid entry is full
   * - Table read in flight
     - 2
   * - Valid table slot
     - 3
   * - Table write stage
     - 4
   * - Input register, taken this cycle or not
     - 5 or 6
   * - Input skid entry, its output entry taken this cycle or not
     - 7 or 8

The argument is not a proof at full size, where S = 5 sources share the
port arbiters, L = 2 ports share a lane and a port has N = 512 packet IDs.
Carried over, it gives 2S + 4 + L × N = 1,038 cycles. Read from
``jm_verdict`` at full size, the worst case is one cycle less, 2S + 3 + L × N
= 1,037 cycles, five more than the 1,032 cycles the top-level checker
allows, and ``unit/verdict_bound`` reaches it in both simulators. The
watched packet is the newest of a full window, so every verdict ahead of the
oldest one at the port's arbiter is an older verdict of the watched packet.
The oldest verdict is handed in last, to a skid entry behind another verdict
of the port, and at most eight verdicts can be ahead of it once it is in,
because the source granted in the cycle before holds only one. It therefore
waits 2(S − 1) = 8 cycles, and the table releases nothing meanwhile. It then
needs 6 cycles through the write stage, table read, outcome queue and lane
register, and the other port of the lane, which keeps a kept packet at its
queue head, wins one lane arbitration before each release: 8 + 6 + 1 + 2 ×
511 = 1,037. No case above 1,037 was found. Neither figure is proved.

The dispatch proofs (``dispatch.lock`` and ``dispatch.order``) are
one-step inductions with ``smtbmc bitwuzla`` on invariants of the slice.
The state of each line is taken after the events
already in stages P1 and P2, as the slice's own forwarding computes it, and
the same is done for the link written or read in P1. A packet between the
ready queue and the engine's register slice (ready queue, P1 and P2, the
two-entry pick queue, the record read in flight, the three-entry record hold
queue, context requests in flight, staging RAM, its word in flight and
output queue, and the engine slot) is found by its line. Each line has at
most one such packet or one holding thread, and neither without its lock. A
lock with no owner is not excluded, because it would only stall the line.
FIFO levels and pointers (the hold queue's wrap at three entries included),
room in the hold queue for the record in flight, the shadow's count of
context requests and the start-up walk complete this set, which
``dispatch.lock`` proves on its own.

The shadow gives every waiting packet its place, the number of older
packets waiting on its line, so arrival order is compared without a stamp
that wraps. Places of one line are distinct and below the line's count in
the shadow. The waiting list of a line starts at the place after its packet
in transit, each link steps to the next place, and the tail holds the last
place. Every packet in the ready queue, P1, P2 or the pick queue is at place
zero.

The packet record store shared by the slices is tied to the shadow as
well. Every record in the slice's write queue and in a bank's write register
carries the packet ID of its index, the write landing in a bank is the one
the slice holds as landing, and the record of every live packet is queued,
landing, or in both copies of its bank. The record read returns on the one
copy port granted in the cycle before. From there the ID is followed
through the hold queue, the requests in flight, the staging RAM with its
word in flight and output queue, and the engine's register slice, and each
ID names the live packet at place zero of the entry's line. The engine slot
takes the OR of the sources matched to it, so the match is shown to hold
at most one source, and the scan order behind it to be the rotation from
its first source. Without fill errors the drain stays empty.
``dispatch.order`` asserts these invariants with the list invariants above
and the hand-off properties (``handoff_of_waiting_packet_only``,
``handoff_in_arrival_order``), so that, once it completes, the hand-off ID
is proved and not only the index the slice makes ready
(``made_ready_in_arrival_order``). It has not completed (section 4.2).

``dispatch.order`` takes the invariants that ``dispatch.lock`` proves as
assumptions, which is sound because a proved invariant holds in every
reachable state and the two tasks share their environment. It checks the
list invariants of one watched line only, a line loaded from a free input
in the first cycle and held after that, and assumes the list invariants of
every line in the starting state of the step. A register holds them from
the cycle before, and the assumption is its value ORed with the start flag,
because the proof script (``chformal -early``) moves an assumption that a
register merely delays onto the present cycle. The watched line takes every
value, so the step shows the list invariants of every line. The record and
ID invariants and the properties are checked in full. The count of
waiting packets of a line is the shadow's own and is not recounted from the
packets in the invariants. Splitting the invariants between two tasks, each
assuming the other's through ``chformal -delay 1``, is not sound in this
flow, because ``chformal -early`` undoes that delay and each task would
assume on the present cycle what the other proves.

Before the engines run, memories are mapped to flops and the bits that no
property reads are removed. ``dispatch.cover`` shows that a hand-off, a
packet made ready from a waiting list by a retirement, and a hand-off of a
packet of port 1 while a packet of port 0 waits on its line are reachable
under the same assumptions.

A copy of the slice with a deliberate test bug, which makes the newest
waiting packet of a line ready on a retirement instead of the oldest, fails
the induction step of ``dispatch.order`` on ``lists_of_watched_line`` after
47 s of solver time (194 s in all, at a load average near 43). The copy was
made in the build folder and is not committed. The bug is not in the RTL.

The parse harness proves ``parse.known`` by a one-step induction with
``smtbmc bitwuzla`` on the same kind of invariants. With ``yices`` the same
step had no result after 290 s, and it was stopped. Each waiting packet of
the shadow is held in exactly one place of ``jm_parse``, counted by its local
ID: a parser stage, the slice or bypass queue of its port, the table read
address, the table read data, the bypass output queue of its port or the
slice output queue. A place that holds a whole packet must carry the port,
local ID and sequence slot of a waiting packet. A queue entry and the read
address hold only the local ID, so the port table word at that ID must hold
that packet. Every queue keeps its write pointer at the read pointer plus its
level, its ready flag at level below depth and, for the slice queues, the
separate occupancy count equal to the level. The output queues leave room
for the table reads in flight toward them, a table read is in flight toward
the slice output for at most one port, and waiting packets of a port hold
distinct IDs. The proof script maps the memories to registers and folds
what no property or invariant reads, as for the verdict harness. Stamps,
times and the wait counter are not in these invariants.

The parse shadow keeps arrival order as a relation between its packet
slots, set when a packet arrives, and not as stamps. Stamps compared by
their wrapped difference misorder two lookups once enough packets arrive
between them and are bypassed. With 6-bit stamps, the simulation checker
failed ``lookup_in_arrival_order`` in a copy of ``tb_parse_sva`` where one
frame in 64 carries a flow, and the relation passes that run.

``jm_parse`` orders the heads of its slice queues by stamps that count the
cycles in which the slice takes packets, so bypassed frames do not advance
them. Packets taken in one cycle share a stamp, and the lower port is older.
A stamp has one bit more than the count of packet IDs of all ports (5 bits
at the proof size), so the wrapped difference of two queued stamps is exact
while no queued stamp is more than 16 counts behind the slice's count.

``parse.order`` is a one-step induction with ``smtbmc bitwuzla``. It takes
the invariants and properties of ``parse.known`` as assumptions, which is
sound because that proof shows them for every reachable state, and proves
two invariants of its own. The packets on the way to the lookup output are
listed in this order: the slice output queue from its head, the table read
and the table address, the two slice queues merged by stamp age with a tie
to port 0, and the parser stages from the deepest with a tie to port 0. Of
every pair of the list, the shadow's relation must say that the first
arrived before the second, and every packet of the list must have arrived
after the last lookup. Every pair is checked, because the relation is not
known to be transitive. The stamp ages of the queued packets lie between 1
and 16, fall from head to tail in each queue, and every age above 1 has a
queued packet one count younger, so a push moves every age up by one and
no age can leave the span of the compare. A rank per waiting packet, the
count of older packets, was tried first instead of the relation. Keeping
the ranks distinct across departures is a counting argument, and that
induction step had not ended after 9 minutes.

A copy of ``jm_parse`` with a deliberate test bug, which gives a tie of
stamps to the higher port instead of port 0, fails the induction step of
``parse.order`` on ``order_consistent`` after 55 s of solver time. The bug
is not in the RTL.

4.2 Results
-----------

The results below are of the proofs as they stand. The cell pool proofs were
measured by ``make formal`` with ``FORMAL_JOBS`` of 2 and only these two
proofs in ``FORMAL_PROOFS``, on the shared eight-core machine with a load
average between 40 and 50 from other jobs, so the wall-clock times are
several times those of an idle machine. That run took 192 s.
``parse.bmc`` was run again the same way on the present RTL, in a run of
272 s. The release lane and flow cache proofs were
run by their own ``make`` targets
(``$(BUILD)/formal/results/proof/<proof>.result``), at most two at a time,
at the load given in the table. ``release.bmc`` was removed, because
``release.prove`` proves the same properties unbounded. The ``prove`` task of
the flow cache harness (``abc pdr``), which was never in ``make formal``, was
removed too. ``release.prove`` and ``flowctx.bmc`` were also run on a
scratch copy of their unit with a deliberate fault, never committed. With the walk of the release lane
starting at list entry 2, the induction step of ``release.prove`` fails on
``lookup_at_walk``, and a bounded run finds the counterexample in cycle 3.
With a fill entry kept ready after its read is issued, ``flowctx.bmc`` fails
on ``fill_id_not_in_use`` and ``at_most_one_fill_per_bucket`` in cycle 11.
With the first write rule removed instead (a new fill counts none of the
writes to its bucket), ``flowctx.bmc`` passes in 136 s, while
``tb_flowctx_sva`` fails in the simulator on ``no_fill_during_bucket_write``
and on the unit's own ``no_read_past_write``. The bound misses that fault,
and the simulation check finds it. The same fault fails ``flowctx.port``:
its induction step fails on the invariant ``writes_owed_inv``, and a bounded
run of the same harness without its invariants fails
``no_fill_during_bucket_write`` in cycle 6. A fault that returns each fill
under the ID of its neighbour fails the induction step of ``flowctx.port``
on ``fills_placed_inv``. A bounded run of that fault without the invariants
was stopped in cycle 11 without a result.
The verdict proofs were run one at a time
by their result targets (``make $(BUILD)/formal/results/proof/<proof>.result``)
at a load average between 19 and 22. A ``make formal`` of only these
three proofs and the verdict simulation, with ``FORMAL_JOBS`` of 2 at a
load average between 15 and 18, took 179 s and passed (81 s, 178 s and
67 s).
The dispatch proofs were run on the RTL with the shared packet record
store by their ``make`` targets or by ``sby -f`` under a 900 s limit, at
most two at once, at a load average between 33 and 44, and the table gives
their times, which include two to three minutes of model building at that
load. The parse proofs were run on the RTL with per-slice stamps by ``sby``
with their tasks, at most two at once, at a load average between 18 and 35.
``parse.known`` took 615 s before the order invariants were left out of its
model and 431 s after. The other proofs were not run again.
Their results are from the earlier ``make formal`` run with a time limit of
3,000 s at a load average between 30 and 38, on the RTL of that time.

The last CI run (``make ci``) ran every task beside ``make test`` on the
eight-core machine, three at a time, at a load average near 30. It gave
these times: ``cells.unique`` 98 s, ``cells.starve`` 137 s,
``release.prove`` 65 s, ``release.cover`` 3 s, ``verdict.known`` 75 s,
``verdict.bound`` 439 s, ``verdict.cover`` 61 s, ``parse.known`` 572 s,
``parse.cover`` 549 s, ``parse.bmc`` 97 s, ``dispatch.lock`` 167 s,
``dispatch.cover`` 131 s, ``dispatch.bmc`` 106 s, ``flowctx.bmc`` 118 s and
``flowctx.cover`` 76 s, all passed. ``dispatch.order``, ``parse.order`` and
``parse.bound`` were undecided at the 600 s limit and ``flowctx.reach``
failed in 70 s, all four listed as known issues. The table below gives the
times of the separate runs described above.

.. list-table::
   :header-rows: 1
   :widths: 18 14 10 38 20

   * - Proof
     - Engine
     - Depth
     - Result
     - Run time
   * - ``cells.unique``
     - ``smtbmc yices``
     - 1
     - Proved, unbounded (induction)
     - 154 s
   * - ``cells.starve``
     - ``smtbmc yices``
     - 6
     - Proved, unbounded (induction)
     - 191 s
   * - ``parse.order``
     - ``smtbmc bitwuzla``
     - 1
     - Undecided, the induction step had not ended after 10 minutes of
       solver time. ``smtbmc yices`` and ``smtbmc boolector`` had not
       ended after 15 minutes, nor ``abc pdr`` after 9 minutes
     - over 600 s
   * - ``parse.known``
     - ``smtbmc bitwuzla``
     - 1
     - Proved, unbounded (induction)
     - 431 s
   * - ``parse.bound``
     - ``abc pdr``
     - none
     - Undecided at the limit (PDR frame 27), not run again
     - 3,000 s (limit)
   * - ``parse.bmc``
     - ``abc bmc3``
     - 16
     - Proved to depth 16
     - 151 s
   * - ``parse.cover``
     - ``smtbmc bitwuzla``
     - 24
     - Every cover statement reached: a lookup and a bypass on each port in
       cycle 11, a packet slot taken a second time in cycle 12, and a
       lookup of a reused slot in cycle 22
     - 391 s
   * - ``verdict.known``
     - ``smtbmc bitwuzla``
     - 1
     - Proved, unbounded (induction)
     - 100 s
   * - ``verdict.bound``
     - ``smtbmc bitwuzla``
     - 1
     - Proved, unbounded (induction)
     - 256 s
   * - ``verdict.cover``
     - ``smtbmc bitwuzla``
     - 12
     - Every cover statement reached: a capture and a release in cycle 7,
       a packet slot taken a second time in cycle 8, and a watched packet
       that leaves after 8 counted cycles in cycle 10
     - 98 s
   * - ``release.prove``
     - ``smtbmc boolector``
     - 1
     - Proved, unbounded (induction)
     - 41 to 124 s, load 20 to 24
   * - ``release.cover``
     - ``smtbmc yices``
     - 12
     - Every cover reached: a lookup, a freed ID, the third cell of a
       packet freed and the lane drained after three releases, by cycle 7
     - 2 to 4 s, load 20 to 24
   * - ``dispatch.lock``
     - ``smtbmc bitwuzla``
     - 1
     - Proved, unbounded (induction), without fill errors
     - 209 and 251 s, load 34 to 40
   * - ``dispatch.order``
     - ``smtbmc bitwuzla``
     - 1
     - Undecided. With both ports and the record and ID invariants, the
       step had not ended after 12 minutes of solver time, when the
       run was stopped. A variant that also checks the records of one
       watched index and place only had not ended after 12 minutes either
     - over 900 s, load 38 to 44
   * - ``dispatch.cover``
     - ``smtbmc yices``
     - 30
     - Every cover statement reached: a hand-off, and a hand-off of a
       packet of port 1 while a packet of port 0 waits on its line, in
       cycle 21, and a packet made ready by a retirement in cycle 24
     - 143 s, load 43
   * - ``dispatch.bmc``
     - ``abc bmc3``
     - 16
     - Proved to depth 16 (the first 8 cycles after reset are the line state walk)
     - 118 s, load 40
   * - ``flowctx.rules``
     - ``smtbmc bitwuzla``
     - 1
     - Proved, unbounded (induction): the slice rules and property 4 on the
       whole unit
     - 119 to 136 s, load 30 to 40
   * - ``flowctx.rulescover``
     - ``smtbmc yices``
     - 22
     - Every cover reached: a fill allocated, a miss sharing a pending fill
       and a fill resolved and popped, by cycle 21
     - 155 to 186 s, load 30 to 47
   * - ``flowctx.port``
     - ``smtbmc yices``
     - 1
     - Proved, unbounded (induction), on the cut of section 3.2. Not in
       ``FORMAL_PROOFS``, because ``flowctx.rules`` proves the same
       assertions on the whole unit.
     - 69 to 112 s, load 22 to 30
   * - ``flowctx.portcover``
     - ``smtbmc bitwuzla``
     - 20
     - Every cover reached: a fill waiting for a write, a write, a fill
       made ready by a write response, a read after a write and a fill ID
       read a second time, by cycle 15
     - 109 to 155 s, load 22
   * - ``flowctx.bmc``
     - ``smtbmc yices``
     - 17
     - Proved to depth 17. Not in ``FORMAL_PROOFS``, because
       ``flowctx.rules`` proves the same assertions unbounded.
     - 98 to 187 s, load 15 to 25
   * - ``flowctx.cover``
     - ``smtbmc yices``
     - 16
     - Every cover reached: a read, a burst returned and all four fill IDs
       in flight, by cycle 15
     - 99 to 144 s, load 18 to 32
   * - ``flowctx.reach``
     - ``smtbmc yices``
     - 17
     - Fails: no fill ID read a second time, no write, no fill waiting for
       a write and no read after a write by cycle 17. Not in
       ``FORMAL_PROOFS`` (section 4.1).
     - 80 s, load 18 to 24

No proof found a counterexample, so no fault of the RTL is known from these
runs. ``verdict.bmc`` has left ``FORMAL_PROOFS``, because ``verdict.known``
proves the same properties unbounded. A PDR frame number is the depth to
which that run had excluded a counterexample, and is given for information
only. The bounded depths of 16 and 17 are short of the behaviour they stand
for (a full turnover of the eight packet slots of a port takes more than 16
cycles), so they are listed as known issues in section 7 and not as accepted
bounded proofs.

5 Assertion checks in simulation
================================

5.1 Unit checkers
-----------------

Each harness has a checker (``jm_<harness>_sva``) and a testbench
(``tb_<harness>_sva``) in its folder under ``dv/formal``. The testbench runs
20,000 cycles of random traffic with random back-pressure, drains the unit
and fails unless every packet, cell or reference it started has left and
both kinds of outcome were seen. The traffic counts below were measured by
an earlier ``make formal``. All six were run again by the ``make formal``
of section 4.2 after their shadows changed, and passed.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Testbench
     - Traffic seen (seed 1)
     - Result
   * - ``tb_parse_sva``
     - 3,485 lookups, 3,483 bypasses
     - PASS, 3 s
   * - ``tb_verdict_sva``
     - 3,425 captures, 3,542 releases
     - PASS, 7 s
   * - ``tb_cells_sva``
     - 15,049 hand-outs and returns, every cell held at once in 513 cycles
     - PASS, 2 s
   * - ``tb_release_sva``
     - 1,967 releases, 12,643 cells freed
     - PASS, 1 s
   * - ``tb_dispatch_sva``
     - 3,663 hand-offs, 34 error verdicts
     - PASS, 2 s
   * - ``tb_flowctx_sva``
     - 2,690 results, 1,097 fills, 1,093 of them of a fill ID read before,
       619 writes, 522 reads of a bucket after a write to it
     - PASS, 1 s

5.2 Top level
-------------

Three checkers are bound into every instance of their unit in the top-level
testbench (``dv/formal/top/jm_top_bind.sv``, listed in ``dv/top/tb.f``), so
that every top-level test runs them at full size in both simulators. They
are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Checker
     - Bound into
     - Notes
   * - ``jm_cells_sva``
     - ``jm_cell_pool``
     - Every assertion of the unit checker.
   * - ``jm_dispatch_sva``
     - ``jm_dispatch_slice``
     - One checker per slice, on the slice's arrival, event, retirement,
       context, hand-off and error ports.
   * - ``jm_verdict_sva``
     - ``jm_verdict``
     - The release bound is watched on one packet slot per port
       (``WATCHED_SLOTS``), because a shadow per slot of the 512 slots of a
       port is too slow at full size.

With the checkers bound, the top-level tests ``smoke``, ``cellcount``,
``pattern1``, ``insert_order`` and ``search_loop`` were run in the simulator
and passed with no assertion failure. ``fill_reorder``, ``aging`` and
``nonflow_mix`` failed there as they do without the checkers, on a packet
buffer read-request assertion and on the testbench's own checks. The other
top-level tests were not run with the checkers in this form.

The parse, release and flow cache checkers are not bound at the top level.
The parse and flow cache checkers take the lookups of one slice only, and
the flow cache shadow keeps a table per bucket, which at full size holds a
million buckets. The release checker takes the cell list as a fixed
function of the packet, which the real cell list is not. The slice rules of
the flow cache are assertions of ``jm_flowctx_slice`` itself, so every
top-level test checks them. With them, ``fill_reorder`` and
``insert_order`` were run in the simulator and passed.

6 Running
=========

``make formal`` needs ``sby``, ``yosys`` with ``read_slang``, ``yosys-abc``
and the simulator. It runs ``FORMAL_JOBS`` proofs at a time (4 by default)
and stops each after ``FORMAL_TIMEOUT`` seconds (600 by default). A proof
that fails, times out or ends undecided fails the target, and so does a
missing tool or file. The summary is written to
``$(BUILD)/formal/results/summary.txt``, and each proof keeps its SymbiYosys
folder and log beside it, with the counterexample trace of a failed proof.

7 Known issues and what is not proved
=====================================

The proofs that do not complete, and the limits of those that do, are
these:

- ``parse.order`` is undecided at the time limit. Its induction step had
  not ended after 10 minutes of solver time. The parse part of property 3
  therefore rests on ``parse.bmc`` and the simulation checks, and the proof
  is listed as a known issue.
- ``parse.bound`` is undecided at the time limit for want of an invariant on
  the wait counter, so the parse part of property 5 rests on ``parse.bmc``
  (depth 16) and the simulation checks, and the proof is listed as a known
  issue. The invariant must give the watched packet's remaining flowing
  cycles from the state. One part is the chain of packets ahead of it on its
  output, one leaving per flowing cycle, with three cycles from a table
  grant to the output. The other part is the grants that a port's table
  arbiter gives first to the port's other queue, at most one before each
  grant of the watched packet's queue. Packets that compete this way can
  arrive while the watched packet waits, as long as IDs of the port are
  free, and the cycles without flow refill the output queues, so the
  figure must count IDs that are free or held by packets about to leave.
  That invariant is not written.
- Property 4 and the slice rules are proved unbounded (``flowctx.rules``)
  with the scanner, expiry, flush, clear and context reads off and four
  buckets. A fill ID read a second time, a write and a read after a write
  are not reached by a cover of the whole harness within a depth that
  completes (``flowctx.reach``, section 4.1). They are reached on the cut of
  ``flowctx.portcover`` and in simulation.
- The dispatch proofs run without fill errors, so the error drain of
  property 3, and the ID on the error port, are covered by
  ``dispatch.bmc`` and the simulation checks only. ``dispatch.order``, with
  both ports and the record and ID invariants, has not completed (section
  4.2), so property 3 in dispatch and the hand-off ID have no completed
  proof, and the task is listed as a known issue. The deliberate test bug
  of section 4.1 is caught by its step.
- The verdict invariants take one port per lane, as at the proof size. The
  full-size release bound is not proved.
- ``parse.bmc`` and ``dispatch.bmc`` are bounded checks kept beside the
  proofs. Their depth of 16 is not accepted as a proof of the behaviour.

The proofs cover single units. The paths between them, the top level and
the units not named in section 2 are not proved. In particular:

- The cell list (``jm_cell_list``), its arbitration between lanes and
  readers, and the packet buffer around the release lanes are not in a
  proof. The release lane proof takes the list as a fixed function, and the
  cell pool proof takes its returns as free inputs, so the path from a
  verdict to the pool is covered only lane by lane.
- The ingress ports, which take cells, drop frames and return their cells,
  are not in a proof. Their use of the pool is covered only as far as the
  pool's contract.
- The bound of property 5 covers ``jm_parse`` and ``jm_verdict`` alone. The
  time a packet spends in the flow cache, dispatch and the engines depends
  on the search budget, memory latency and queue depths and is not proved.
- ``jm_flowctx`` is proved with expiry, the scanner, table clear, cache
  flush and context reads off, with at most four buckets.
- Reset is applied only at the start. Resets in mid-traffic are not
  explored.
