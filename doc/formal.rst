========================
Jember-DPI formal proofs
========================

1 Design
========

The five properties that the requirements name are proved with SymbiYosys
on the units that carry them, at the proof size of the interface
specification (section 1.2), which has two ports, sixteen cells, one engine
of four threads, eight program store entries and one cache slice of two
sets of four lines. The whole top level
at that size is too large for the engines, so each proof holds one unit, or
one unit with its own sub-blocks, in a harness.

A harness holds these parts:

- the unit, built from the shipped RTL with ``JM_CFG_PROOF``,
- a shadow model of the unit's neighbours, written from the interface
  contracts, which records the packets, cells, lines and memory requests in
  flight,
- assumptions that keep the free inputs within those contracts, and the
  properties as immediate assertions in clocked blocks, the form that the
  formal flow of Yosys accepts,
- for a proof by induction, invariants of the unit's own state, written as
  assertions on the present state and proved with the properties.

Each shadow is a module of its own. A checker module per harness
instantiates it and holds the same properties and assumptions as concurrent
assertions. A testbench per harness binds the checker into the unit and
drives it with random traffic that keeps the contracts, so every property
also runs in the simulator, where a broken assumption is reported as an
assertion failure. Three checkers are also bound into the units of the
top-level testbench (section 7.2).

A proof is named by its harness and its task, as ``make formal`` reports it
(for example ``parse.order``). ``make formal`` runs every proof listed in
``FORMAL_PROOFS`` and every simulation checker (section 8).

2 Properties
============

The table below maps each property of the requirements to its proofs. Every
proof named in it is an unbounded proof by induction. Three of them are
undecided, and section 9 says what that leaves unproved.

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - Property
     - Proofs
     - What is proved
   * - No cell is lost or allocated twice
     - ``cells.unique``, ``cells.starve``, ``release.prove``
     - The free-cell pool of ``jm_ingress`` (``jm_cell_pool``) never hands
       out a cell that a user holds, never hands one cell to both ports in
       one cycle, and never leaves both stashes empty for more than 8
       cycles while it owns a cell. A release lane of ``jm_pktbuf``
       (``jm_pktbuf_release``) frees exactly the cells of each released
       packet (its first cell, then list entries 1 to count-1), each once
       and in order, looks up only those entries, and frees each packet ID
       once.
   * - No flow is held by two threads
     - ``dispatch.lock``
     - ``jm_dispatch`` never hands a packet of a line to a thread while
       another thread holds that line. The proof takes no fill errors
       (section 3.2).
   * - Per-flow dispatch order equals arrival order
     - ``parse.known``, ``parse.order``, ``dispatch.order``,
       ``dispatch.handoff``
     - ``parse.known`` proves that every lookup or bypass of ``jm_parse`` is
       a packet that arrived and has not left. That lookups leave in
       arrival order (``parse.order``) and that ``jm_dispatch`` makes the
       packets of one line ready in arrival order (``dispatch.order``) are
       undecided (section 9). ``dispatch.handoff`` proves that each
       hand-off carries the ID of the oldest packet waiting on its line,
       read back from the shared packet record store, on the condition
       that the list invariants of ``dispatch.order`` hold. The dispatch
       proofs take packets of both ports and no fill errors (section
       3.2).
   * - At most one fill is outstanding per flow
     - ``flowctx.rules``
     - ``jm_flowctx`` never issues a bucket read while an earlier read of
       the same bucket has not returned its last beat, never issues one
       while a write to the bucket waits for its response, and never reuses
       a fill ID in flight. The proof covers the whole unit, with fill ID
       reuse and write-backs, together with the slice rules of section 3.2.
   * - Every accepted packet reaches exactly one verdict within a bound
     - ``verdict.known``, ``verdict.bound``, ``parse.bound``
     - ``jm_verdict`` releases every packet whose verdict it took exactly
       once, on the capture lanes if kept and on the release lanes if
       dropped, within 16 cycles once the verdicts of the packet and of
       every older packet of its port are in (section 4.4). That ``jm_parse``
       passes every arrived packet to the lookup or bypass outputs within
       24 cycles (``parse.bound``) is undecided (section 9).

Cycles in a bound are counted only while every output of the unit is
ready, so the bound holds under any back-pressure. A bound is checked on one
watched packet slot, held by a register that is never written (in the
verdict harness, loaded from free inputs in the first cycle only), so it
takes every value in the proof. The simulation checkers watch every slot.

The cover tasks (``parse.cover``, ``verdict.cover``, ``release.cover``,
``dispatch.cover``, ``flowctx.rulescover``, ``flowctx.portcover`` and
``flowctx.cover``) show that the antecedents of the properties are reached
under the same assumptions (section 5).

3 Environment
=============

3.1 Common assumptions
----------------------

Reset is asserted in the first cycle and released for ever after. Data
fields that a unit carries but never tests are tied to zero: frame lengths,
times, keys, contexts, verdict details and register settings. No property
reads them. Every valid/ready offer toward the unit is held stable until it
is taken.

3.2 Assumptions and cuts per harness
------------------------------------

The assumptions and cut points of each harness are given in the following
table. Each assumption follows a rule of the interface specification or of
the unit's port list unless the table calls it a restriction.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Harness
     - Assumptions and cuts
   * - ``cells``
     - Ports take a cell only when their stash offers one. A return lane
       offers only a cell that a user holds and does not offer it on
       another lane.
   * - ``release``
     - A release names 1 to 38 cells and a first cell below 4,096. The cell
       list is cut. It returns, the cycle after a granted lookup, an entry
       that is a fixed function of the port, the low ID bits and the index,
       with bit 12 set, so every entry of a packet differs from its first
       cell and from its other entries. Lookup grants and the ready of the
       free lanes are free.
   * - ``parse``
     - A frame end with ``accepted`` carries its port in the ID, a local ID
       below 8 that no waiting packet of the port holds, and the next
       sequence number of the port, whose slot modulo 8 is free. Header
       beats are free. The flow-valid bit of each parse result is a cut
       point, because only that bit steers a packet at the proof size (one
       slice), so the header decoders and the hash are left out.
   * - ``dispatch``
     - A lookup names a packet that is not waiting and a line of the slice.
       A hit needs a valid line with no fill outstanding. A miss joins the
       fill of its line or starts one on a line that no packet references.
       Line events come only for lines with a fill outstanding. Context
       responses come in order, only for requests taken. Threads retire
       only lines they hold. Bypass packets are free. Lookups come from
       both ports. The ``lock``, ``order``, ``handoff`` and ``cover`` tasks
       take only fill-done events (assumption ``fill_done_only``), which is
       a restriction and not a rule of the interface. ``dispatch.bmc`` and
       the simulation checker take fill errors too.
   * - ``flowctx``
     - Sixteen flows (four bits of the source port) map to four buckets by
       their two low bits. The memory answers every read with four beats of
       one ID in a row, the last with ``rlast``, in any order between IDs,
       and may return read errors. It answers a write only after the data
       of every write address taken. Read data is zero except each
       record's valid bit and four key bits. Times, timeouts and the
       scanner interval are zero, and table clear and cache flush are not
       used, so no flow expires and the scanner does not run. Context reads
       are not issued.

       In the ``rules`` and ``rulescover`` tasks, lookups of any of the
       sixteen flows and releases of any line are free, with no limit on
       packets in flight, and so are the ready signals of the result, line
       event and flow-end ports.

       In the ``bmc``, ``cover`` and ``reach`` tasks, at most 16 packets
       are in flight, one per packet ID, and dispatch releases a reference
       only for a line with a packet attached and, for a packet that waited
       on a fill, after the line's event.

       The ``port`` and ``portcover`` tasks cut the slice's set-update
       pipeline and data stages at their outputs toward the fill entries,
       the write tracker, the write queue and the returned-bucket queue. No
       lookups or releases are offered. The cut outputs are free within the
       slice rules below, which are rules of the unit, not of its
       interface, and which ``flowctx.rules`` proves on the whole unit.

       - A fill or a write is allocated only with an entry free, for one of
         the four buckets.
       - A fill or a write is allocated for a bucket only when every
         earlier fill of that bucket has returned its data.
       - A write enters the write queue once per tracker entry, while the
         entry is held, at a record address of the bucket it was allocated
         for.
       - The returned-bucket queue is popped only while it holds a fill.
   * - ``verdict``
     - Verdicts on the engine and error sources name a packet of a valid
       port with a local ID below 8 that no open verdict of the port holds,
       and a sequence number within 8 of the oldest packet of the port
       without an outcome. Each packet gets one verdict, and the two
       sources never offer the same packet at once.

Before the engines run, the parse, dispatch, flow cache and verdict proof
scripts map the memories to registers, split wide cells and multiplexers,
and remove the bits that no property, assumption or invariant reads. The
parse, flow cache and verdict scripts also optimize without keeping
don't-care values, so registers that only ever load tied-off fields are
folded to zero.

4 Proofs and invariants
=======================

4.1 Engines
-----------

Three engines are used. A proof by induction (``smtbmc`` with ``yices``,
``boolector`` or ``bitwuzla``, mode ``prove``) holds for every reachable
state. Its depth is the induction length. The base case checks that many
cycles from reset, and the step shows that that many cycles in which every
assertion holds are always followed by one more. Bounded checks
(``abc bmc3`` or ``smtbmc``, mode ``bmc``) hold for every trace of the
stated depth from reset. Cover tasks (mode ``cover``) search for a trace to
each cover statement up to the stated depth. A proof that ends neither
proved nor failed is undecided, and an undecided proof fails
``make formal``.

Where one proof takes the invariants of another as assumptions (with
``chformal -assert2assume`` in the proof script), the other proof shows
them for every reachable state under the same environment, and no chain of
such assumptions leads back to the proof that takes them. A proof that
assumes the invariants of an undecided proof holds only on the condition
that those invariants hold, and is listed as such.

4.2 Cell pool
-------------

The cell pool harness (``jm_cells_fv``) carries invariants that close a
one-step induction (``cells.unique``). Each of the pool's sixteen cells is
held in exactly one place: the fresh range of its start-bank class, a user
(the shadow's held set), a slot of a return lane, a free class or a stash.
Every offer to a port is the head of the class it is drawn from. A FIFO slot
counts only while it lies within the level from the read pointer, every FIFO
keeps its write pointer at the read pointer plus its level and its ready flag
at level below depth, and every cell in a used slot is below the cell count.
A class holds one cell at the proof size, so a class is never pushed while
full.

The starvation bound (``cells.starve``) is a six-step induction on the same
invariants. While the pool has free cells, every class is open to the refill
slots in two cycles of any four, and a slot that finds a cell is matched to
a port with stash room, so a port's wait for a cell stays within the bound
of 8 cycles without an invariant on the wait counter.

4.3 Release lane
----------------

The release lane proof (``release.prove``) is a one-step induction whose
invariants tie the lane to the shadow's requests. The request queue holds
the shadow's requests from the walk pointer (the shadow's tail less the
queue level) to the tail, and the ID queue holds the IDs of the requests
started and not yet freed. The shadow's cell stream is followed from the
next cell to free, one cell at a time through the counts of the requests.
The cell queue holds the next cells of that stream in order, the lookup in
flight is the cell after them, and the walk position (the queue head and
the walk index) comes next. Every FIFO keeps its write pointer at the read
pointer plus its level, and the cell queue and the lookup in flight never
exceed the queue depth. The shadow holds 8 requests, and the proof shows
that the lane never has more open (``shadow_never_overflows``), so the
shadow's depth is not an assumption.

4.4 Verdict unit
----------------

The verdict proofs are one-step inductions. Their invariants place every
open verdict of the shadow in exactly one place of ``jm_verdict`` (an entry
of an input stage, the table write stage, a valid table slot, a table read
in flight, an outcome queue or a lane register), holding the verdict's ID
and keep bit. Verdicts that have been read keep sequence order. Open
verdicts of a port hold distinct IDs, every input stage holds at most two
entries with its second hold entry behind its first, and every FIFO (the
outcome queues and the lane registers) keeps its write pointer at the read
pointer plus its level. The invariants take one port per lane, as
at the proof size. ``verdict.known`` proves them with the exactly-once
properties.

The release bound *R* = 2\ *S* + 4 + *L* *N* is derived in the interface
specification (section 8.1), and the checker, the proof harness and
``unit/verdict_bound`` take it from one function of ``jm_verdict_pkg``. At the
proof size (*S* = 2, *L* = 1, *N* = 8) it is 16 cycles, which ``verdict.bound``
proves with one further invariant that adds to the watched packet's wait
counter the most flowing cycles each open verdict up to the watched one can
still need to leave the outcome queue. At full size (*S* = 5, *L* = 2,
*N* = 512) it is 1,038 cycles, which rests on the argument and on
simulation: ``unit/verdict_bound`` builds a wait of 1,037 cycles.

4.5 Flow cache
--------------

``flowctx.rules`` is a one-step induction on the whole unit (harness
``jm_flowctx_rules_fv``). It asserts property 4 and the slice rules of
section 3.2, and proves them with invariants of three kinds.

The fill and write bookkeeping is followed through a shadow of the slice's
entries (``jm_flowctx_entries``), which records for each fill ID whether it
is held, issued and returned, and its bucket, and for each write tracker
entry whether it is held and queued, and its bucket. The invariants on it
are these:

- Every fill ID is either free (at or past the never-used counter, or once
  in the free list) or held. A held ID is in exactly one place: the setup
  register, waiting for writes, ready, the read address register, the
  memory (the memory shadow's open reads), the gather register or the
  returned-bucket queue, and it counts as issued exactly in the last four.
  A returned fill is held exactly once in the returned-bucket queue.
- Each place keeps the bucket that the fill was allocated for, every bucket
  is one of the four, and no two held fills of one bucket are both
  unreturned.
- Every held write tracker entry is busy in the tracker with the same
  bucket. A queued entry is in exactly one of the write queue, the write
  job before its address is taken, or the memory (the shadow's open
  writes), each at a record of its bucket.
- A fill that waits is owed exactly the busy writes that hold it, each of
  its own bucket, and a ready or issued fill sees no busy write of its
  bucket.

The set-update pipeline and the data stages keep these invariants:

- The scanner, aging and flush are idle, and every buffered lookup hashes
  to one of the four buckets.
- While the start-up walk runs, stages B to F and the forwarding register
  are empty and no fill or write entry is held.
- Exactly one pass is in stages B to F while the issue stage marks a pass
  busy, and none otherwise. A pass in stages B and C is for the fill at the
  head of the returned-bucket queue.
- The forwarding register, while valid, equals the set RAM word of its set,
  and the RAM output register equals the word of the stage C set unless the
  forwarding register covers that set.
- Every pending or valid line holds a bucket of its own set, every held
  fill that has not returned has a pending line with its bucket and fill ID
  in that set, and every pending line belongs to a held fill of its
  bucket.
- Each op in stages D to F that carries a write names a held tracker entry
  not yet queued, at a record address of the entry's bucket, and no two
  such ops name the same entry.
- The free fill entries are never fewer than the lookups in stages B and C,
  and the free tracker entries never fewer than the lookups and passes
  there.

Every FIFO keeps its write pointer at the read pointer plus its level and
its ready flag at level below depth. ``flowctx.port`` proves the first group
of invariants and property 4 on the cut of section 3.2, taking the slice
rules as assumptions. It is kept in the proof file but not in
``FORMAL_PROOFS``, because ``flowctx.rules`` proves the same assertions on
the whole unit.

4.6 Dispatch
------------

The dispatch proofs are one-step inductions on invariants of the slice,
split over three tasks, each of which takes the invariants of the tasks
before it as assumptions: ``dispatch.lock``, ``dispatch.order``, then
``dispatch.handoff``.

``dispatch.lock`` proves that a line has at most one packet between the
ready queue and the engine, or one holding thread, and neither without its
lock. The state of each line is taken after the events already in stages
P1 and P2, as the slice's own forwarding computes it. A packet in transit
(ready queue, P1 and P2, the two-entry pick queue, the record read in
flight, the three-entry record hold queue, context requests in flight, the
staging RAM with its word in flight and output queue, and the engine's
two-entry slot) is found by its line. A lock with no owner is not excluded,
because it would only stall the line. FIFO levels and pointers (the hold
queue's wrap at three entries included), room in the hold queue for the
record in flight, the shadow's count of context requests and the start-up
walk complete this set.

``dispatch.order`` proves the waiting lists. The shadow gives every waiting
packet its place, the number of older packets waiting on its line, so
arrival order is compared without a stamp that wraps. Places of one line
are distinct and below the line's count in the shadow. The waiting list of
a line starts at the place after its packet in transit, each link steps to
the next place, and the tail holds the last place. Every packet in the
ready queue, P1, P2 or the pick queue is at place zero, so the index that
the slice makes ready is the line's oldest waiting packet
(``made_ready_in_arrival_order``). The task checks the list of one watched
line and the link and place of one watched packet index, each loaded from a
free input in the first cycle and held after that, and assumes the lists of
every line in the cycle before. That assumption is
taken from a register that holds the lists' state from the cycle before,
ORed with the start flag, so the proof script cannot move it onto the
present cycle. The watched line and index take every value, so the step
shows the lists of every line, and the same task shows that no fill error is in
flight. The task is undecided at its time limit (section 9).

``dispatch.handoff`` proves the record store and the hand-off IDs, taking
the lock invariants and the list invariants of every line as assumptions,
so its result holds on the condition that ``dispatch.order`` is proved.
Every record in the slice's write queue and in a bank's write register
carries the packet ID of its index, the write landing in a bank is the one
the slice holds as landing, and the record of every live packet is queued,
landing, or in every copy of its bank (one copy at the proof size, which
has one slice). The record read returns on the one
copy port granted in the cycle before. From there the ID is followed
through the hold queue, the requests in flight, the staging RAM with its
word in flight and output queue, and the engine's two-entry slot, and each
ID names the live packet at place zero of the entry's line. The engine slot
takes the OR of the sources matched to it, so the match is shown to hold at
most one source, and the scan order behind it to be the rotation from its
first source. The task asserts the hand-off properties
(``handoff_of_waiting_packet_only``, ``handoff_in_arrival_order``).

4.7 Parser
----------

``parse.known`` is a one-step induction. Each waiting packet of the shadow
is held in exactly one place of ``jm_parse``, counted by its local ID: a
parser stage, the slice or bypass queue of its port, the table read
address, the table read data, the bypass output queue of its port or the
slice output queue. A place that holds a whole packet carries the port,
local ID and sequence slot of a waiting packet. A queue entry and the read
address hold only the local ID, so the port table word at that ID must hold
that packet. Every queue keeps its write pointer at the read pointer plus
its level, its ready flag at level below depth and, for the slice queues,
the separate occupancy count equal to the level. The output queues leave
room for the table reads in flight toward them, a table read is in flight
toward the slice output for at most one port, and waiting packets of a
port hold distinct IDs.

The shadow keeps arrival order as a relation between its packet slots, set
when a packet arrives, because stamps compared by their wrapped difference
misorder two lookups once enough packets arrive between them and are
bypassed. The simulation checker and ``parse.bmc`` check
``lookup_in_arrival_order`` on that relation, which requires every lookup
to have arrived after the one before it.

``jm_parse`` orders the heads of its slice queues by stamps that count the
cycles in which the slice takes packets, so bypassed frames do not advance
them. Packets taken in one cycle share a stamp, and the lower port is
older. A stamp has one bit more than the count of packet IDs of all ports
(5 bits at the proof size).

``parse.order`` proves the same order on a watched pair, which is an
equivalent form. Two packets are picked by free inputs as they arrive, a
first one and then one that arrives later (in a later cycle, or in the same
cycle on the higher port), and the later one must never be looked up ahead
of the first (``lookup_of_pair_in_arrival_order``). The picks take every
value, so the pair stands for every two packets, and lookups in arrival
order for every pair is the order of the relation. The task takes the
invariants and properties of ``parse.known`` as assumptions, with its
queue bookkeeping and the rule that a slice queue is never pushed while
full, and asserts these invariants:

- The stamp age of a queued packet (the slice's stamp count less its
  stamp) lies between 1 and 16 and falls along its queue. Each queued
  packet has a harness register that counts the packets of the other
  port's queue at least as old as itself. It is set at the push to that
  queue's next level and lowered by each pop of that queue. The other
  queue's packets are at least as old up to that count and younger after
  it, and the age less one is at most the packets behind it in its own
  queue plus the younger ones of the other queue, because every push cycle
  since its own left a younger packet queued. The age is therefore exact in
  the wrapped compare of the slice pick, and the pick takes the oldest
  head. The queues are read by slot, so that each slot keeps its index from
  one cycle to the next.
- Each watched packet is a waiting packet of the shadow, found by its port
  and local ID.
- While both watched packets are bound for the lookup output, the first is
  ahead of the second in this order: the slice output queue from its head,
  the table read, the table address, the slice queues by falling stamp age
  (a tie goes to port 0), then the parser stages from the deepest (a tie
  goes to port 0). A packet in stages 1 to 3 counts as bound for the lookup
  output, and one in stages 4 to 6 only with its flow-valid bit.
- Once the second has been looked up, the first is bound for the bypass.

The task is undecided at its time limit (section 9).

5 Bounded checks and covers
===========================

The bounded checks and cover tasks hold for a stated depth only. A bounded
check is kept beside the unbounded proofs of its harness and is not counted
as a proof of its property, because no depth below covers the whole
behaviour. The following table gives each depth and what it covers.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Task
     - Depth
     - What the depth covers
   * - ``parse.bmc``
     - 16
     - The safety properties of the parse harness (not the bound) on every
       trace of 16 cycles. A turnover of the eight packet slots of a port
       takes more than 16 cycles, so the depth does not cover the
       behaviour. ``parse.known`` and ``parse.order`` prove the same
       properties unbounded.
   * - ``dispatch.bmc``
     - 16
     - The safety properties of the dispatch harness with fill errors, on
       every trace of 16 cycles, of which the first 8 are the start-up
       walk. It is the only formal check of the error drain (section 9).
   * - ``flowctx.bmc``
     - 17
     - The properties of the full flow cache harness from reset. Not in
       ``FORMAL_PROOFS`` and not run by ``make formal``, because
       ``flowctx.rules`` proves the same assertions unbounded.
   * - ``parse.cover``
     - 24
     - A lookup and a bypass on each port, a packet slot taken a second
       time, and a lookup of a reused slot.
   * - ``verdict.cover``
     - 12
     - A capture and a release, a packet slot taken a second time, and a
       watched packet that leaves after 8 counted cycles.
   * - ``release.cover``
     - 12
     - A lookup, a freed ID, the third cell of a packet freed and the lane
       drained after three releases.
   * - ``dispatch.cover``
     - 30
     - A hand-off, a packet made ready from a waiting list by a retirement,
       and a hand-off of a packet of port 1 while a packet of port 0 waits
       on its line.
   * - ``flowctx.rulescover``
     - 22
     - A fill allocated, a miss sharing a pending fill, and a fill resolved
       and popped.
   * - ``flowctx.portcover``
     - 20
     - A fill waiting for a write, a write, a fill made ready by a write
       response, a read after a write and a fill ID read a second time.
   * - ``flowctx.cover``
     - 16
     - A read, a burst returned and all four fill IDs in flight.
   * - ``flowctx.reach``
     - 17
     - Not in ``FORMAL_PROOFS`` and not run by ``make formal``. Its covers
       (a fill ID read a second time, a write, a fill waiting for a write, a
       read after a write) need a completed fill, its passes, the release
       of the line and a further miss in the set, which lies past the depth
       that completes on the whole unit. ``flowctx.portcover`` reaches them
       on the cut.

6 Results
=========

The table below gives the result of every proof of ``FORMAL_PROOFS`` from
one run of ``make formal`` with ``FORMAL_JOBS`` of 3 on the shared
eight-core machine, beside other work, so the times are wall-clock seconds
under load and not those of an idle core. The depth of an induction is its
length, and that of a bounded check or cover task its number of cycles.
The run reported 24 passed (18 proofs and 6 testbenches) and 3 failed, all
three listed in ``dv/known_issues.txt``. The two cell pool rows were measured
later, by their own targets
(``make build/formal/results/proof/cells.unique.result`` and the same for
``cells.starve``), after the last change of the pool.

.. list-table::
   :header-rows: 1
   :widths: 22 20 8 34 16

   * - Proof
     - Engine
     - Depth
     - Result
     - Time (s)
   * - ``cells.unique``
     - ``smtbmc yices``
     - 1
     - Proved
     - 32
   * - ``cells.starve``
     - ``smtbmc bitwuzla``
     - 6
     - Proved
     - 14
   * - ``release.prove``
     - ``smtbmc boolector``
     - 1
     - Proved
     - 125
   * - ``release.cover``
     - ``smtbmc yices``
     - 12
     - Every cover reached
     - 4
   * - ``parse.known``
     - ``smtbmc bitwuzla``
     - 1
     - Proved
     - 438
   * - ``parse.order``
     - ``smtbmc bitwuzla``
     - 1
     - Undecided (known issue)
     - 600 (limit)
   * - ``parse.bound``
     - ``abc pdr``
     - none
     - Undecided (known issue)
     - 600 (limit)
   * - ``parse.bmc``
     - ``abc bmc3``
     - 16
     - No failure to depth 16
     - 91
   * - ``parse.cover``
     - ``smtbmc bitwuzla``
     - 24
     - Every cover reached
     - 306
   * - ``dispatch.lock``
     - ``smtbmc bitwuzla``
     - 1
     - Proved
     - 248
   * - ``dispatch.order``
     - ``smtbmc bitwuzla``
     - 1
     - Undecided (known issue)
     - 600 (limit)
   * - ``dispatch.handoff``
     - ``smtbmc bitwuzla``
     - 1
     - Proved on the invariants of ``dispatch.order``
     - 314
   * - ``dispatch.bmc``
     - ``abc bmc3``
     - 16
     - No failure to depth 16
     - 167
   * - ``dispatch.cover``
     - ``smtbmc yices``
     - 30
     - Every cover reached
     - 150
   * - ``flowctx.rules``
     - ``smtbmc bitwuzla``
     - 1
     - Proved
     - 222
   * - ``flowctx.rulescover``
     - ``smtbmc yices``
     - 22
     - Every cover reached
     - 228
   * - ``flowctx.portcover``
     - ``smtbmc bitwuzla``
     - 20
     - Every cover reached
     - 122
   * - ``flowctx.cover``
     - ``smtbmc yices``
     - 16
     - Every cover reached
     - 63
   * - ``verdict.known``
     - ``smtbmc bitwuzla``
     - 1
     - Proved
     - 95
   * - ``verdict.bound``
     - ``smtbmc bitwuzla``
     - 1
     - Proved
     - 211
   * - ``verdict.cover``
     - ``smtbmc bitwuzla``
     - 12
     - Every cover reached
     - 61

``parse.order`` in its present form, which also takes the queue bookkeeping
and the full-queue rule of ``parse.known`` as assumptions, was run again by
its own target (``make build/formal/results/proof/parse.order.result``) and
was undecided at 600 s as well.

7 Assertion checks in simulation
================================

7.1 Unit checkers
-----------------

Each harness has a checker (``jm_<harness>_sva``) and a testbench
(``tb_<harness>_sva``) in its folder under ``dv/formal``. The testbench runs
20,000 cycles of random traffic with random back-pressure, drains the unit
and fails unless every packet, cell or reference it started has left and
both kinds of outcome were seen. The checkers hold every property of their
harness, the parse order in its relation form (section 4.7), and every
assumption as an assertion on the stimulus.

The same run of ``make formal`` ran every testbench with seed 1, with the
traffic and results in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 60 20

   * - Testbench
     - Traffic seen
     - Result
   * - ``tb_parse_sva``
     - 3,485 lookups, 3,483 bypasses
     - PASS
   * - ``tb_verdict_sva``
     - 3,471 captures, 3,544 releases
     - PASS
   * - ``tb_cells_sva``
     - 15,049 hand-outs and returns, every cell held at once in 513 cycles
     - PASS
   * - ``tb_release_sva``
     - 1,967 releases, 12,643 cells freed
     - PASS
   * - ``tb_dispatch_sva``
     - 3,594 hand-offs, 50 error verdicts
     - PASS
   * - ``tb_flowctx_sva``
     - 2,690 results, 1,097 fills, 1,093 of them of a fill ID read before,
       619 writes, 522 reads of a bucket after a write to it
     - PASS

7.2 Top level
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

The parse, release and flow cache checkers are not bound at the top level.
The parse and flow cache checkers take the lookups of one slice only, and
the flow cache shadow keeps a table per bucket, which at full size holds a
million buckets. The release checker takes the cell list as a fixed
function of the packet, which the real cell list is not. ``jm_parse``
carries its own lookup order assertion (``lookups_in_arrival_order``, on a
64-bit arrival count per packet), and the slice rules of the flow cache are
assertions of ``jm_flowctx_slice`` itself, so every top-level test checks
those.

8 Running
=========

``make formal`` needs ``sby``, ``yosys`` with ``read_slang``, ``yosys-abc``,
``yices-smt2``, ``boolector``, ``bitwuzla`` and the simulator. It runs
its proofs as jobs of make, and a proof's solvers take their job slots from
the same make. Each solver process may use ``FORMAL_TIMEOUT`` seconds of
processor time (600 by default), and a proof whose solver reaches it is
undecided. A wall-clock limit several times as long stops a proof that hangs
without computing. A proof that fails, times out or ends undecided
fails the target, and so does a missing tool or file, unless the proof is
listed in ``dv/known_issues.txt``. The summary is written to
``$(BUILD)/formal/results/summary.txt``, and each proof keeps its SymbiYosys
folder and log beside it, with the counterexample trace of a failed proof.

9 Not proved
============

The three proofs below are undecided at the time limit of ``make formal``
and are listed in ``dv/known_issues.txt``, each with its reason.

- ``parse.order``: the one-step induction does not end within the limit,
  and neither does the induction of its stamp-age invariants of the slice
  queues alone. Lookup order in ``jm_parse`` therefore has no unbounded
  proof. ``parse.bmc`` checks it to depth 16, ``tb_parse_sva`` checks it in
  simulation, and every top-level test runs the unit's own assertion
  ``lookups_in_arrival_order``.
- ``dispatch.order``: the one-step induction of the waiting-list invariants
  does not end. The order in which ``jm_dispatch`` makes packets ready, and
  the hand-off IDs and order that ``dispatch.handoff`` proves on the
  condition of those invariants, therefore have no unbounded proof.
  ``dispatch.bmc`` checks them to depth 16, and ``jm_dispatch_sva`` checks
  them in the unit testbench and in every top-level test.
- ``parse.bound``: no invariant bounds the watched packet's remaining wait.
  It must count the packets ahead of the watched one and the round-robin
  turns that later packets of its port, on packet IDs freed meanwhile, take
  at the port's table arbiter. The 24-cycle bound of ``jm_parse`` is
  checked only by ``tb_parse_sva``, which watches every packet slot.
  ``parse.bmc`` leaves the bound out.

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
- The bound of property 5 is stated for ``jm_parse`` and ``jm_verdict``
  alone and proved for ``jm_verdict`` only. The
  time a packet spends in the flow cache, dispatch and the engines depends
  on the search budget, memory latency and queue depths and is not proved.
- ``jm_flowctx`` is proved with expiry, the scanner, table clear, cache
  flush and context reads off, and with four buckets.
- The dispatch proofs take no fill errors, so the error drain, and the ID
  on the error port, are checked only by ``dispatch.bmc`` to depth 16 and
  in simulation.
- The verdict invariants take one port per lane, as at the proof size, so
  the full-size release bound is not proved.
- Reset is applied only at the start. Resets in mid-traffic are not
  explored.
