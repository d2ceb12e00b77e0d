========================
Jember-DPI formal proofs
========================

1 Design
========

The six properties that the requirements name are proved with SymbiYosys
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
assertion failure. Six checkers are also bound into the units of the
top-level testbench (section 7.2).

A proof is named by its harness and its task, as ``make formal`` reports it
(for example ``parse.order``). ``make formal`` runs every proof listed in
``FORMAL_PROOFS`` and every simulation checker (section 8).

2 Properties
============

The table below maps each property of the requirements to its proofs. Every
proof named in it is an unbounded proof by induction. Section 9 lists the
bounded check ``parse.bound`` (section 5), and says what it leaves
unproved.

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
     - ``parse.known``, ``parse.stamps``, ``parse.order``,
       ``dispatch.order``, ``dispatch.place``, ``dispatch.handoff``
     - ``parse.known`` proves that every lookup or bypass of ``jm_parse`` is
       a packet that arrived and has not left, ``parse.stamps`` that the
       slice pick takes the oldest queued packet, and ``parse.order`` that
       lookups leave in arrival order. ``dispatch.order`` proves that
       ``jm_dispatch`` makes the packets of one line ready in arrival
       order, and ``dispatch.handoff`` that each hand-off carries the ID of
       the oldest packet waiting on its line, read back from the shared
       packet record store. The waiting-list invariants that both rest on
       are proved over ``dispatch.order``, ``dispatch.place`` and
       ``dispatch.handoff`` (section 4.6). The
       dispatch proofs take packets of both ports and no fill errors
       (section 3.2).
   * - At most one fill is outstanding per flow
     - ``flowctx.rules``
     - ``jm_flowctx`` never issues a bucket read while an earlier read of
       the same bucket has not returned its last beat, never issues one
       while a write to the bucket waits for its response, and never reuses
       a fill ID in flight. The proof covers the whole unit, with fill ID
       reuse and write-backs, together with the slice rules of section 3.2.
   * - Every accepted packet reaches exactly one verdict within a bound
     - ``verdict.known``, ``verdict.bound``, ``parse.waitout``,
       ``parse.waitstage``, ``parse.waitqueue0``, ``parse.waitqueue1``
     - ``jm_verdict`` releases every packet whose verdict it took exactly
       once, on the capture lanes if kept and on the release lanes if
       dropped, within 16 cycles once the verdicts of the packet and of
       every older packet of its port are in (section 4.4). ``jm_parse``
       passes every arrived packet to the lookup or bypass outputs within
       45 counted cycles (section 4.7). The tighter figure of 24 cycles is
       checked by ``parse.bound`` only for waits in which every output
       stays ready (section 9).
   * - Every search of a packet names the bank its thread took at hand-off,
       and program writes meet no packet of another bank
     - ``bank.engine``, ``bank.csr``, ``bank.tcam``, ``bank.timing``
     - ``jm_engine`` sends every search on the bank of its thread, which
       keeps that bank from hand-off until the search results are back.
       ``jm_csr`` never runs an unordered update on the active bank or on
       a bank that a busy thread holds, runs no entry WRITE and changes no
       program number, default verdict or class table of a bank other than
       the active one while a busy thread holds it, never flips the active
       bank while an update is offered or in progress, and never shows
       SWAP_DONE while a busy thread holds a bank other than the active
       one. ``jm_tcam`` returns for every search the entries of its bank
       as a reference store holds them, each update applied whole, and
       completes an ordered update only with no search of its bank in
       flight. Section 4.8 joins the parts.

Cycles in a bound are counted only while every output of the unit is
ready, so the bound holds under any back-pressure. A bound is checked on one
watched packet slot, loaded from free inputs in the first cycle only, so
it takes every value in the proof. The simulation checkers watch every slot.

The cover tasks (``parse.cover``, ``verdict.cover``, ``release.cover``,
``dispatch.cover``, ``flowctx.rulescover``, ``flowctx.portcover``,
``flowctx.cover``, ``bank.enginecover``, ``bank.csrcover`` and
``bank.tcamcover``) show that the antecedents of the properties are reached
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
       its ID, the last with ``rlast``, in any order between IDs and with
       the beats of different IDs interleaved, and may return read errors. It answers a write only after the data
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
   * - ``bank``
     - Three harnesses, one for each unit, whose assumptions are properties of
       the other two (section 4.8). Search keys, entries, actions, hand-off
       contents, register writes and bus inputs are free, not tied to zero.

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
  memory (the memory shadow's open reads, with the beats gathered for it
  counted by ID), the reader's beat register holding its last beat, the
  assembled bucket or the returned-bucket queue, and it counts as issued
  exactly in the last five.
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
split over four tasks: ``dispatch.lock``, ``dispatch.order``,
``dispatch.place``, then ``dispatch.handoff``. Each task takes the invariants proved by the tasks
before it as assumptions. The waiting-list invariants are split over
``dispatch.order``, ``dispatch.place`` and ``dispatch.handoff``, because
together they do not fit in the time limit of one task. Each of the three
assumes the lists, places and links of every line in the cycle before, and
in the present cycle only what an earlier task of the three proves:
``dispatch.order`` proves the lists, ``dispatch.place`` the places with the
lists assumed, and ``dispatch.handoff`` the links with the lists and places
assumed. Together they make one induction in which no task assumes what it
proves.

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

The harness flags each line that has a packet in transit and keeps that
packet's index. The flag is set when P1 makes the packet ready and cleared
by its hand-off. ``dispatch.lock`` proves that exactly the lines with a
packet in transit are flagged (``lines_in_transit_tracked``), and what the
lists need of the locks (``lines_in_transit_owned``): a flagged line is
locked and not held, a held line is locked, and every packet in the ready
queue, P1, P2, the pick queue or at the hand-off output is on a flagged
line of the slice. The task also shows that no fill error is in flight.

``dispatch.order`` proves the list of each line. The shadow gives every
waiting packet its place, the number of older packets waiting on its line,
so arrival order is compared without a stamp that wraps. A line's count in
the shadow equals the number of its live packets, so it never passes the 16
packet indexes and a new place never wraps. The harness sums that number as
a balanced tree, because the step does not end through a chain of adders.
The waiting list of a line starts at the place after its packet in transit
and the tail holds the last place. The index kept for a line in transit is
live at place zero, and every index in the ready queue, P1, P2 or the pick
queue is the one kept for its line. The index that the slice makes ready is
therefore the line's oldest waiting packet
(``made_ready_in_arrival_order``). The places of one line, which
``dispatch.place`` proves, are distinct and below the line's count, and place zero is held by the packet in transit or
else by the list head. Distinct places imply the last rule, but it is
stated on its own so that a hand-off's count removes one known packet.

The task checks the list of one watched line (``lists_of_watched_line``),
loaded from a free input in the first cycle and held after that, so that
it stands for every line. From ``dispatch.lock`` it takes
only the summary above, the FIFO levels and the start-up walk, so the
staging path and the engine slot add nothing to its step. The lists of
every line are assumed in the cycle before, from a register that holds
their state, ORed with the start flag, so the proof script cannot move that
assumption onto the present cycle. ``dispatch.place`` checks the place of one
watched packet index (``place_of_watched_packet``), loaded in the same way,
with the lock invariants as in ``dispatch.handoff`` and the lists of every
line in the present cycle as assumptions. The list and the place in one
task did not end within 600 s of processor time.

``dispatch.handoff`` proves the links of the lists, the record store and
the hand-off IDs. It takes the lock invariants, and the lists and places of
every line in the present cycle, as assumptions. Each link of a waiting
packet steps to the packet at the next place of its line. This is checked
for one watched packet index (``link_of_watched_packet``), loaded like the
watched line, from the lists of every line in the cycle before. Every
record in the slice's write queue and in a bank's write register carries
the packet ID of its index, the write landing in a bank is the one the
slice holds as landing, and the record of every live packet is queued,
landing, or in every copy of its bank (one copy at the proof size, which
has one slice). The record read returns on the one copy port granted in
the cycle before. From there the ID is followed through the hold queue, the
requests in flight, the staging RAM with its word in flight and output
queue, and the engine's two-entry slot, and each ID names the live packet
at place zero of the entry's line. The engine slot takes the OR of the
sources matched to it, so the match is shown to hold at most one source,
and the scan order behind it to be the rotation from its first source. The
task asserts the hand-off properties (``handoff_of_waiting_packet_only``,
``handoff_in_arrival_order``).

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

``parse.stamps`` proves that the stamps order the queue heads exactly. It
is a one-step induction that takes the queue bookkeeping of
``parse.known`` and the rule that a slice queue is never pushed while full
as assumptions, and asserts these invariants of each queued packet:

- Its stamp age (the slice's stamp count less its stamp) lies between 1 and
  16 and falls along its queue. The wrapped compare of the slice pick is
  therefore exact, and the pick takes the oldest packet of both queues.
- A harness register counts the packets of the other port's queue that are
  at least as old as the packet. It is set at the push to that queue's next
  level and lowered by each pop of that queue. The other queue's packets
  are at least as old up to that count and younger after it.
- The age less one is at most the packets behind it in its own queue plus
  the younger ones of the other queue, because every push cycle since its
  own left a younger packet queued.

The queues are read by slot, so that each slot keeps its index from one
cycle to the next. The task checks the invariants of one watched slot, a
register that is never written, and assumes those of every slot in the
cycle before, through a register that holds their state from that cycle
ORed with the start flag. The watched slot takes every value, so the step
shows the invariants of every slot. Checked on all sixteen slots at once,
the same step had not ended after five minutes of processor time, when it
was stopped.

``parse.order`` proves the same order as the relation on a watched pair,
which is an equivalent form. Two packets are picked by free inputs as they
arrive, a first one and then one that arrives later (in a later cycle, or
in the same cycle on the higher port), and the later one must never be
looked up ahead of the first (``lookup_of_pair_in_arrival_order``). The
picks take every value, so the pair stands for every two packets, and
lookups in arrival order for every pair is the order of the relation. The
task is a one-step induction. It takes the invariants and properties of
``parse.known`` and the first invariant of ``parse.stamps`` (ages between
1 and 16, falling along each queue) as assumptions, and asserts these
invariants:

- Each watched packet is a waiting packet of the shadow, found by its port
  and local ID.
- While both watched packets are bound for the lookup output, the first is
  ahead of the second in this order: the slice output queue from its head,
  the table read, the table address, the slice queues by falling stamp age
  (a tie goes to port 0), then the parser stages from the deepest (a tie
  goes to port 0). A packet in stages 1 to 3 counts as bound for the lookup
  output, and one in stages 4 to 6 only with its flow-valid bit. Each
  waiting packet is held in one place only, so each watched packet's place
  is reduced to one key and the two keys are compared once.
- Once the second has been looked up, the first is bound for the bypass.

The cover statement ``pair_looked_up`` of ``parse.cover`` (a lookup of the
first packet while the second waits for its lookup) shows that the
antecedent of the pair property is reached.

The parser bound is proved by the four wait tasks (``parse.waitout``,
``parse.waitstage``, ``parse.waitqueue0`` and ``parse.waitqueue1``), a
one-step induction split into four tasks. The harness gives the watched
packet a limit on the counted cycles it has left, from its place and the
packets ahead of it, and the tasks prove that its wait so far plus that
limit never exceeds 45. The limits are given in the following table. *A* is
the number of older packets bound for the lookup output that the table has
not yet read (a packet in stages 1 to 3 counts as bound for it), *L* the
level of the slice output queue and *R* a table read toward it. For the
bypass output of the packet's port, *Ab* is the number of older packets of
the port bound for it that the table has not yet read, *Lb* the level of the
queue, *Rb* a table read toward it and *Fb* the sum of *Lb* and the table
address and read toward it.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Place of the watched packet
     - Counted cycles left, at most
   * - Slice output queue, *k* entries behind the head
     - *k* + 1
   * - Table read toward the slice output
     - *L* + 2
   * - Table address toward the slice output
     - *L* + *R* + 3
   * - Slice queue
     - 2\ *A* + *T* + *F* + 7. *T* is 1 while the arbiter of the port that
       holds the oldest queued packet gives its bypass the next turn, and
       *F* is 1 while the slice output queue and the reads toward it hold
       four packets.
   * - Parser stage *s*, bound for the lookup output
     - 2\ *A* + 16 - *s*
   * - Bypass output queue, *k* entries behind the head
     - *k* + 1
   * - Table read toward the bypass output
     - *Lb* + 2
   * - Table address toward the bypass output
     - *Lb* + *Rb* + 3
   * - Bypass queue, *j* entries behind the head
     - *Fb* + 3\ *j* + *Tb* + 4. *Tb* is 1 while the port's arbiter gives
       the slice the next turn.
   * - Parser stage *s*, bound for the bypass
     - *Fb* + 3\ *Ab* + 12 - *s*

A packet in stages 1 to 3, whose flow-valid bit is not yet known, takes the
larger of the two stage rows. The limits are set so that every counted
cycle lowers the limit by at least one and no cycle raises it. In a counted
cycle the slice pick either reads the oldest queued packet, or loses one
turn to the bypass of that packet's port (after which the slice goes
first), or finds the slice output full, which that cycle's lookup
relieves. Each older packet toward the lookup output therefore costs two
counted cycles. Toward the bypass each costs three: its read, a turn of the
slice, and a cycle without room in the bypass output queue. New packets
arrive behind the watched one, and the cycle in which the watched packet
leaves counts toward its wait. In stage 1, with all 15 other packet IDs
older and bound for the lookup output, the limit is 2 x 15 + 15 = 45, the
largest it can take at arrival.

The induction step is split by the kind of place the watched packet held in
the cycle before. ``parse.waitout`` takes the steps from no place, the
output queues, the table reads, the bypass queue and the head of the slice
queues, ``parse.waitstage`` those from the parser stages, and
``parse.waitqueue0`` and ``parse.waitqueue1`` those from behind an older
packet in the slice queues, while the oldest queued packet is on port 0
and port 1. Each task assumes the limit for every kind of place in the
cycle before, through a register as in ``parse.stamps``, so together they
cover every step. They take the invariants of ``parse.known`` and the first
invariant of ``parse.stamps`` as assumptions. Checked in one task, the step
had not ended after 486 s of processor time, when it was stopped.

The bound of 45 cycles is larger than the 24 that ``parse.bound`` reaches
while every output stays ready, because the limit charges every older
packet a round-robin turn whether or not a bypass packet of its port is
there to take it. ``parse.bound`` is a bounded check of
``packet_leaves_within_bound`` against 24 cycles. It starts not from reset
but from any state that the invariants of ``parse.known`` and the first
invariant of ``parse.stamps`` allow, with the watched packet not yet
arrived, and takes those invariants as assumptions in every cycle. Every
reachable state is such a state, so the check holds from every reachable
state for its depth (section 5).

4.8 Program banks
-----------------

Property 6 spans three units, so it is split into parts that are each
proved on one unit at the proof size, in the three harnesses of the
``bank`` proof: ``jm_bank_engine_fv`` on ``jm_engine``, ``jm_bank_csr_fv``
on ``jm_csr`` and ``jm_bank_tcam_fv`` on ``jm_tcam``. The parts meet at the
unit ports as ``jm_top`` connects them, with no register stage between the
register block, the engines and the program store. Each part takes what it
needs of its neighbours as assumptions, and each of these is a property of
another part, as the table at the end of this section gives. Every part is
an unbounded proof by induction.

A search is sent, and taken by the program store, in a cycle with
``search_valid`` high and ``search_hold`` low. An engine keeps a search that
meets the hold valid, with its key, bank and tag unchanged, until the hold
drops. Every harness, shadow and checker of the ``bank`` proof counts a
search from the cycle it is taken.

``bank.engine`` proves the following properties of ``jm_engine``. The
hand-offs, the hit and action of each result, the read data, every ready
input, the active bank, the programs and the class tables are free.

- Every search names the bank of the thread it serves, and that thread is
  busy (``search_names_thread_bank``).
- A thread keeps its bank while it is busy (``bank_kept_while_busy``), and
  a thread that becomes busy holds the engine's bank of the cycle before
  (``bank_taken_from_engine``).
- The engine's bank is the active bank of the cycle before
  (``engine_bank_one_cycle_behind``), so it only ever moves to the active
  bank (``engine_bank_follows_active``).
- From the cycle after a search is sent to the cycle of its result, the
  thread of the search is busy on the search's bank
  (``thread_holds_bank_in_flight``).
- A search that is valid while the hold is high is still valid in the next
  cycle, with the same key, bank and tag (``held_search_kept``).
- In reset no thread is busy and the engine's bank is 0
  (``reset_idle_on_bank_0``).

The program store is modelled by a line of five stages that takes each
search sent and returns its tag at the store's fixed latency, and the hold
is a free input. The invariants place the search of each searching thread
in exactly one place: the issue register, a stage of that line, or the
result, operand or write-back register. A searching
thread is busy and not done, a done thread is busy, and the retirement
pick and output stages hold done threads, never the same one, in one-hot
masks that match them. The induction has two steps, because the clocked
properties compare with the cycle before. The proof takes any hand-off and
any read data. The cover task ``bank.enginecover`` keeps two assumptions
that the proof script removes (frames of a legal length, and read data only
for reads taken), so that its traces are ones the block can produce.

``bank.csr`` proves the following properties of ``jm_csr``. The bus inputs
are free, with no bus rule assumed, and so are the inputs from the flow
table, rings and statistics.

- An update that is not ordered names neither the active bank nor a bank
  that a busy thread holds, in every cycle from its offer to its done pulse
  (``unordered_update_on_unheld_standby``). Updates of the active bank are
  therefore ordered, and so is an INVALIDATE of the old bank while its
  threads run.
- No entry WRITE is offered or in progress for a bank other than the active
  one while a busy thread holds it (``no_write_to_held_inactive_bank``),
  and the program number, default verdict and class table of such a bank
  keep their values (``held_inactive_settings_kept``). Its search budget may
  change, as section 9.3.1 of the interface specification allows.
- The active bank changes only after a cycle with no update offered or in
  progress and ENTRY_BUSY 0, and no update is offered in the cycle after
  the flip (``flip_outside_update``).
- While SWAP_DONE is set, every busy thread holds the active bank
  (``swap_done_after_old_threads``). After a flip the old bank is the other
  bank, so SWAP_DONE is never set while a thread holds the old bank.
- Every update names an entry below the number of entries
  (``update_index_in_range``).

The invariants follow the swap. With no swap pending, and from the accepting
write to the flip, every engine and every busy thread is on the active
bank. The old bank is the active bank until the flip and the other bank
after it. A flip waits only while a swap is pending, and a swap is never
pending and done at once. ENTRY_BUSY is set exactly while an update is
offered or in progress, and the update in progress is the one offered. An
unordered update runs only before the flip, and after the flip an entry
WRITE names the active bank. The induction has two steps, as in
``bank.engine``.

``bank.tcam`` proves the following properties of ``jm_tcam``, with the
searches (valid, key, bank and tag) and the updates free. A search may be
valid under the hold.

- Every result comes five cycles after its search is taken, with its tag,
  and a search that is valid under the hold gets no result
  (``result_at_fixed_latency``).
- Every search returns the lowest valid entry of its bank that matches its
  key in a reference store, with that entry's index and action, or a miss
  when none matches (``search_sees_whole_entries``). The reference applies
  each update whole, in the cycle of its done pulse. A search is set apart,
  and not checked, when an unordered update of its own bank is offered or
  in progress in any cycle from the one it is taken in to its result.
- An ordered update ends only when no search of its bank has been taken in
  the five cycles before its done pulse
  (``ordered_update_after_searches_of_its_bank``). With the property above,
  every search sees each entry wholly before or wholly after an ordered
  update. An unordered update of the other bank changes nothing that a
  search sees, because the reference of the searched bank stays as it was.
- An ordered update is written at most six cycles after it is taken, one
  cycle more than the search latency, so its done pulse comes at most
  seven cycles after it is taken, whatever searches are valid under the
  hold (``ordered_update_ends_in_time``).
- The done pulse comes only for an update taken
  (``update_done_for_taken_update``).

The invariants hold the stored entries and the action copy of every search
port equal to the reference with the update of the cycle applied, the update
sequence on the update taken, the row select decoded in the write cycle, and
the hold up exactly while an ordered update runs. The harness counts the
cycles since the last update was taken, and under the hold the first four
stages of every search port are empty once the searches taken before the
hold have passed them (``held_stages_drain``). Without this invariant the
induction starts from a pipeline that still holds searches late in the
drain. The search pipeline needs no other invariant, because the induction
length of six covers its five stages. ``bank.timing`` proves the first, the
fourth and the last of these properties again with no assumption.
``bank.engine`` takes the first from there and ``bank.csr`` the last, so
that ``bank.csr`` does not rest on its own ``update_index_in_range``
through the assumption of ``bank.tcam``.

The assumptions of each part and the properties that discharge them are
given in the following table. No chain of assumptions leads back to the
proof that takes it: ``bank.timing`` assumes nothing, ``bank.engine`` rests
on it, ``bank.csr`` on both, and ``bank.tcam`` on ``bank.csr``.

.. list-table::
   :header-rows: 1
   :widths: 34 14 52

   * - Assumption
     - Taken by
     - Proved by
   * - Results return five cycles after their search is sent, with its tag
       (the program store model of the harness)
     - ``bank.engine``
     - ``result_at_fixed_latency`` in ``bank.timing``
   * - ``engines_reset_idle``
     - ``bank.csr``
     - ``reset_idle_on_bank_0`` in ``bank.engine``
   * - ``thread_keeps_bank``
     - ``bank.csr``
     - ``bank_kept_while_busy`` in ``bank.engine``
   * - ``thread_takes_engine_bank``, for thread *t* of engine *t* / 4, as
       ``jm_top`` orders the thread buses engine by engine
     - ``bank.csr``
     - ``bank_taken_from_engine`` in ``bank.engine``
   * - ``engine_follows_active``
     - ``bank.csr``
     - ``engine_bank_follows_active`` in ``bank.engine``
   * - ``done_for_taken_update``
     - ``bank.csr``
     - ``update_done_for_taken_update`` in ``bank.timing``
   * - ``update_index_in_range``
     - ``bank.tcam``
     - ``update_index_in_range`` in ``bank.csr``

The parts give property 6 for the three units together as follows. A search
is sent by a busy thread on its own bank, and that thread holds the bank
until the result (``bank.engine``). While a thread holds a bank, no
unordered update of it is offered or in progress (``bank.csr``). No search
is then set apart, so every search sees the entries of its bank whole
(``bank.tcam``). Both harnesses define an update offered or in progress with
the same shadow (``jm_bank_update_shadow``) on the same port signals. This
last step is an argument on the proved properties, not a proof of its own.
The checker of ``jm_tcam`` asserts it (``no_search_beside_unordered_update``)
in ``tb_bank_sva`` and in every top-level test.

5 Bounded checks and covers
===========================

The bounded checks and cover tasks hold for a stated depth only.
``parse.bmc`` and ``dispatch.bmc`` are kept beside the unbounded proofs of
their harnesses and are not counted as proofs of their properties, because
their depths do not cover the whole behaviour. ``parse.bound`` checks a
tighter parser bound than the one proved, and its depth covers only the
waits in which every output stays ready (section 9). The following table
gives each depth and what it covers.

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
   * - ``parse.bound``
     - 27
     - A parser bound of 24 counted cycles, from every state that the
       proved invariants allow (section 4.7). The watched packet can
       arrive in the first cycle, its arrival is registered in the second,
       and 25 counted cycles later a 25th would show in its wait counter,
       so 27 cycles hold every wait in which every output stays ready. The
       depth counts every cycle and the bound only cycles in which every
       output is ready, so a wait that stalled outputs stretch past 27
       cycles is not covered, so the check does not prove 24 cycles. The
       bound proved under any back-pressure is 45 cycles.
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
       time, a lookup of a reused slot, and a lookup of the first packet of
       a watched pair while the second waits for its lookup.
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
     - 23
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
   * - ``bank.enginecover``
     - 16
     - Busy threads on both banks at once, a search sent on the bank that
       the engine has left, and a search sent in the cycle after it was
       valid under the hold.
   * - ``bank.csrcover``
     - 24
     - A flip held back by an entry update, a swap done after a thread on
       the old bank ended, an unordered update of the standby bank, and an
       ordered update of the old bank after the flip.
   * - ``bank.tcamcover``
     - 16
     - An ordered update waiting for a search of its bank, an ordered
       update done while a search of its bank was valid in every cycle of
       its hold, an ordered update done seven cycles after it was taken,
       the latest that ``ordered_update_ends_in_time`` allows, an unordered
       update taken beside a search of the other bank, checked hits on both
       banks, and a checked hit in the done cycle of an unordered update.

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
``cells.starve``), after the last change of the pool. The five dispatch rows
were measured in the same way
(``make build/formal/results/proof/dispatch.lock.result`` and the same for
the other dispatch tasks), after the hand-off slot became a two-entry FIFO
and the waiting lists were split over the order, place and hand-off tasks.
The lock, order, place, hand-off and cover rows come from one such run with
three jobs.
The parse rows come
from a later run of the whole ``make formal`` with ``FORMAL_JOBS`` of 2,
after the last change of the parse harness and of ``jm_parse``, while the
other work on the machine held the load average between 28 and 45. That run
took 39 min 57 s and reported 31 passed (25 proofs and 6 testbenches) and 1
failed, ``dispatch.order``, which is listed. The parse proofs took the
processor seconds in the following table, the sums over each proof's model
build and solvers. The largest is less than 600 s, the limit of each of
those processes.

.. list-table::
   :header-rows: 1
   :widths: 40 30

   * - Proof
     - Processor time (s)
   * - ``parse.known``
     - 131
   * - ``parse.stamps``
     - 58
   * - ``parse.order``
     - 81
   * - ``parse.waitout``
     - 103
   * - ``parse.waitstage``
     - 185
   * - ``parse.waitqueue0``
     - 347
   * - ``parse.waitqueue1``
     - 257
   * - ``parse.bound``
     - 232
   * - ``parse.bmc``
     - 36
   * - ``parse.cover``
     - 128

The four flow cache rows come from one run of ``make ci`` with eight jobs,
after the memory reader came to gather the beats of each read by its ID and
the harnesses to interleave read data.

The bank rows come from one run of their seven targets with three jobs
(``make -j3 build/formal/results/proof/bank.engine.result`` and the same for
the other bank tasks), after the last change to the logic of the bank
harnesses, while the load average of the machine stayed between 3.5 and
5.0. The ``bank.tcam``, ``bank.timing`` and ``bank.tcamcover`` rows come
from a later run of those three targets and of the ``bank`` testbench with
three jobs, after the time limit of an ordered update was added to the
program store harness. The load averages read at the start and end of that
run lay between 5.5 and 8.1. The bank proofs took the processor seconds in
the following table, summed over each proof's model build and solvers.

.. list-table::
   :header-rows: 1
   :widths: 40 30

   * - Proof
     - Processor time (s)
   * - ``bank.engine``
     - 36
   * - ``bank.csr``
     - 7
   * - ``bank.tcam``
     - 200
   * - ``bank.timing``
     - 7
   * - ``bank.enginecover``
     - 218
   * - ``bank.csrcover``
     - 15
   * - ``bank.tcamcover``
     - 103

The next table gives each proof's result and its wall-clock time.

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
     - 178
   * - ``parse.stamps``
     - ``smtbmc bitwuzla``
     - 1
     - Proved
     - 89
   * - ``parse.order``
     - ``smtbmc bitwuzla``
     - 1
     - Proved
     - 104
   * - ``parse.waitout``
     - ``smtbmc bitwuzla``
     - 1
     - Proved
     - 153
   * - ``parse.waitstage``
     - ``smtbmc bitwuzla``
     - 1
     - Proved
     - 251
   * - ``parse.waitqueue0``
     - ``smtbmc bitwuzla``
     - 1
     - Proved
     - 642
   * - ``parse.waitqueue1``
     - ``smtbmc bitwuzla``
     - 1
     - Proved
     - 359
   * - ``parse.bound``
     - ``smtbmc yices``
     - 27
     - Bounded, depth 27, no failure, weaker form (known issue)
     - 393
   * - ``parse.bmc``
     - ``abc bmc3``
     - 16
     - No failure to depth 16
     - 49
   * - ``parse.cover``
     - ``smtbmc bitwuzla``
     - 24
     - Every cover reached
     - 176
   * - ``dispatch.lock``
     - ``smtbmc bitwuzla``
     - 1
     - Proved
     - 89
   * - ``dispatch.order``
     - ``smtbmc bitwuzla``
     - 1
     - Proved
     - 150
   * - ``dispatch.place``
     - ``smtbmc bitwuzla``
     - 1
     - Proved
     - 256
   * - ``dispatch.handoff``
     - ``smtbmc bitwuzla``
     - 1
     - Proved
     - 327
   * - ``dispatch.bmc``
     - ``abc bmc3``
     - 16
     - No failure to depth 16
     - 182
   * - ``dispatch.cover``
     - ``smtbmc yices``
     - 30
     - Every cover reached
     - 76
   * - ``flowctx.rules``
     - ``smtbmc bitwuzla``
     - 1
     - Proved
     - 127
   * - ``flowctx.rulescover``
     - ``smtbmc yices``
     - 23
     - Every cover reached
     - 140
   * - ``flowctx.portcover``
     - ``smtbmc bitwuzla``
     - 20
     - Every cover reached
     - 126
   * - ``flowctx.cover``
     - ``smtbmc yices``
     - 16
     - Every cover reached
     - 81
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
   * - ``bank.engine``
     - ``smtbmc bitwuzla``
     - 2
     - Proved
     - 34
   * - ``bank.csr``
     - ``smtbmc bitwuzla``
     - 2
     - Proved
     - 7
   * - ``bank.tcam``
     - ``smtbmc bitwuzla``
     - 6
     - Proved
     - 183
   * - ``bank.timing``
     - ``smtbmc bitwuzla``
     - 6
     - Proved
     - 7
   * - ``bank.enginecover``
     - ``smtbmc bitwuzla``
     - 16
     - Every cover reached
     - 196
   * - ``bank.csrcover``
     - ``smtbmc bitwuzla``
     - 24
     - Every cover reached
     - 14
   * - ``bank.tcamcover``
     - ``smtbmc bitwuzla``
     - 16
     - Every cover reached
     - 100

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

The ``bank`` proof has one checker for each of its three harnesses
(``jm_bank_engine_sva``, ``jm_bank_csr_sva`` and ``jm_bank_tcam_sva``) and
one testbench, ``tb_bank_sva``, which connects ``jm_csr``, one
``jm_engine`` and ``jm_tcam`` at the proof size as ``jm_top`` does, so each
unit's assumptions are checked against the real neighbours. It loads both
banks through the register bus, then writes swaps, entry updates and bank
settings at random for 20,000 cycles while hand-offs arrive and the packet
buffer answers reads in order after 2 to 6 cycles. The search budgets stay
between 2 and 6, so every packet ends whatever its program does. It fails
unless the threads, the swap and the updates drain, and unless it saw a swap
with a thread on the old bank after the flip, a flip after an update, an
unordered update, an ordered update of the old bank, checked hits on both
banks and a search sent after it was valid under the hold.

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
   * - ``tb_bank_sva``
     - 1,734 packets, 73 swaps done, each with a thread on the old bank
       after the flip, 41 flips after an update, 213 ordered updates (4 of
       the old bank) and 190 unordered, 819 and 1,212 checked hits on banks
       0 and 1, 84 searches sent after they were valid under the hold (own
       target, seed 1)
     - PASS
   * - ``tb_flowctx_sva``
     - 2,690 results, 1,097 fills, 1,093 of them of a fill ID read before,
       619 writes, 522 reads of a bucket after a write to it
     - PASS

7.2 Top level
-------------

Six checkers are bound into every instance of their unit in the top-level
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
   * - ``jm_bank_engine_sva``
     - ``jm_engine``
     - Every assertion of the unit checker, on each of the four engines.
   * - ``jm_bank_csr_sva``
     - ``jm_csr``
     - Every assertion of the unit checker, over the threads of all four
       engines.
   * - ``jm_bank_tcam_sva``
     - ``jm_tcam``
     - A hit is checked against its own entry of the reference store, and
       a miss is not checked (``FULL_LOOKUP`` 0), because the search for a
       lower match over the 512 entries of a bank for every result is too
       slow at full size.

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

The check below is listed in ``dv/known_issues.txt`` with its reason.
``parse.bound`` holds a weaker form of a tighter parser bound than the one
proved.

- ``parse.bound``: the parser bound is proved at 45 counted cycles
  (section 4.7), and the figure of 24 cycles only for waits in which every
  output stays ready, by the bounded check of section 5 from every state
  that the proved invariants allow. An invariant for 24 cycles must count
  the round-robin turns at each port's table arbiter only for bypass
  packets that are there to take them, including later packets on packet
  IDs freed meanwhile, which the wait tasks do not do. A bounded check from
  reset would need 42 cycles (the 16 in which every packet ID of both ports
  can arrive and reach its queue, the 24 of the bound and 2 more), of which
  ``abc bmc3`` checks 39 within the limit, and it would still leave out
  waits that stalled outputs stretch past its depth. Waits of more than 24
  counted cycles under back-pressure are looked for otherwise only by
  ``tb_parse_sva``, which watches every packet slot. ``parse.bmc`` leaves
  the bound out.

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
- The bound of property 5 is stated and proved for ``jm_parse`` (45
  cycles at the proof size) and ``jm_verdict`` alone. The time a packet
  spends in the flow cache, dispatch and the engines depends
  on the search budget, memory latency and queue depths and is not proved.
- ``jm_flowctx`` is proved with expiry, the scanner, table clear, cache
  flush and context reads off, and with four buckets.
- The dispatch proofs take no fill errors, so the error drain, and the ID
  on the error port, are checked only by ``dispatch.bmc`` to depth 16 and
  in simulation.
- The verdict invariants take one port per lane, as at the proof size, so
  the full-size release bound is not proved.
- Property 6 is proved in three parts on ``jm_engine``, ``jm_csr`` and
  ``jm_tcam``, and joined by the argument of section 4.8, which the
  simulation checkers test but no proof covers. The register block proof
  has one engine of four threads, as at the proof size, so engines that
  take a flip in different cycles are checked only in the top-level tests.
- That an update carries the value, mask and action that software staged
  is not proved. The register block proof reads only the bank, operation,
  ordering and index of an update, and the program store proof takes the
  update as it comes.
- That a thread takes its class entry, new-flow state, default verdict,
  search budget and program number from its own bank is not proved. The
  engine proof covers the bank of its searches only.
- The time limit of an update is proved for ordered updates only. That an
  unordered update is done three cycles after it is taken is checked only
  in simulation, by an assertion of ``jm_tcam``
  (``standby_update_time``) that the proofs do not read.
- At full size the program store checker does not check misses (section
  7.2).
- Reset is applied only at the start. Resets in mid-traffic are not
  explored, so the end of a pending swap by reset is not proved.
