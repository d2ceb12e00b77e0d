==============================
Jember-DPI design review table
==============================

1 Scope
=======

The architecture plan was reviewed against the requirements before any design
work. The reviewers worked concrete cases through the plan, including
operations meeting on one state, full queues, errors and resets in
mid-operation, and they recomputed its budgets. A second review of the plan
added six cases. Each finding below gives the failing case, its severity, the
fix now in the design and the test or run that covers it. The rules the fixes
rely on are stated in the interface specification, and the section numbers in
the table refer to it.

The last column names the test or run that covers each case, and its result
on the design as it stands. Top-level tests are named ``top/<name>`` as in
``make test``, unit tests by the unit they exercise. A test result is that of
``make test`` with seed 1, and "passes" means that the test passes in
Verilator and in the simulator. Proof results are those of ``make formal`` as
given in *Jember-DPI formal proofs*, section 6. A failing test stays in the
suite and is listed with its reason among the known issues.

2 First review
==============

The table below holds the findings of the first review.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - Indexing the table by the symmetric hash puts both directions of a
       conversation into the two ways of one bucket. Any other conversation
       in that bucket has no way left, loses its state after each packet and
       misses on every packet, which hits about 21% of conversations at half
       load.
     - high
     - The bucket comes from a hash of the ordered key. The symmetric hash is
       kept for ring selection only. The remaining insert failures of one
       hash and two ways are stated (sections 4.4, 7.3, 12.3).
     - ``top/bidir_conversations`` (passes), ``top/insert_curve``
       (passes).
   * - R2
     - A lookup reads a set, a fill return or a retirement changes a line of
       it, and the lookup then writes its stale copy back. The line stays
       pending with no fill, or its reference count never reaches zero.
       After four such leaks the set, and then the slice, stall for good.
     - high
     - Every writer of a set (lookup, fill resolution, retirement, flush,
       scanner) goes through one set-update pipeline per slice with
       forwarding between them. No other path writes set state.
     - ``make model`` (set-update pipeline model, passes), unit test of
       ``jm_flowctx`` (lookups, fill returns, fill errors and
       retirements on few sets, passes).
   * - R3
     - A packet joins the wait list of a locked line in the cycle the holder
       retires. The retirement sees an empty list and unlocks, and the packet
       waits on an unlocked line for ever.
     - high
     - Arrivals, retirements, fill completions and fill errors of a line pass
       through one per-line event pipeline with a same-line bypass. A
       retirement hands the lock to the head of the list, a same-cycle
       arrival included.
     - Unit test of ``jm_flowctx`` (next packet of a flow at offsets -4 to +4
       around its predecessor's retirement, passes), ``make formal``
       (``dispatch.lock``, ``dispatch.order``, ``dispatch.place`` and
       ``dispatch.handoff`` proved, ``dispatch.bmc`` without a failure to
       depth 16).
   * - R4
     - A packet that ends inside a called layer saves only its state and
       channel. The next packet starts in that layer with an empty stack,
       skips the outer layers and fails at its return.
     - high
     - Every packet starts at its class entry. A call to the flow channel
       resumes the saved channel, state and frames, and leaving the flow
       layer or ending inside it saves them (section 6.4).
     - ``top/pattern2`` (pattern split across packets on two ports while the
       context misses, passes), unit test of ``jm_engine`` (flow-
       channel save and resume, passes).
   * - R5
     - Expiry depended on cache residency, scanner phase and two clocks (MAC
       timestamps against a counter that starts at zero). One capture gave
       different verdicts from run to run, and microsecond timeouts were
       unusable.
     - medium
     - Packets are stamped with the block time at acceptance. One expiry rule
       applies whenever a packet takes a context. The scanner skips
       referenced lines and ages against the oldest packet not yet looked up.
       The block time has an atomic 64-bit write (sections 7.2, 7.7, 9.3).
     - ``top/aging`` (passes), unit test of ``jm_flowctx`` (flows aged
       while their next packet waits on a fill, passes).
   * - R6
     - The 12-cycle search loop held only inside 64 prefetched bytes. A seek
       computed from IPv4 and TCP options (payload up to byte 142) needed a
       packet buffer read and took 15 cycles or more.
     - high
     - Each engine keeps the first 256 bytes of every thread's packet, loaded
       at hand-off. A window there or in the prefetched beats closes the loop
       in 12 cycles. Other seeks read the packet buffer, and their latency is
       measured and stated (section 12.1).
     - Unit test of ``jm_engine`` (11 cycles in the first cell or prefetch,
       23 cycles after a far seek, passes), ``top/search_loop`` (passes),
       ``top/far_seek`` (passes).
   * - R7
     - Admission checked ring room only. A keep-all program at 64-byte line
       rate backed up the per-port release, the packet ID pools ran dry in
       about 7 us, and the ports dropped frames.
     - high
     - Admission also checks on-chip staging room. A record that does not fit
       is dropped and counted as overload and its cells are freed, so verdicts
       never wait on the host bus. Admission and post-discard take two packets
       per cycle (section 8.4).
     - ``top/target_64b`` (no ingress drop, passes), unit test of ``jm_capdma``
       (overload drops counted, passes).
   * - R8
     - Capture read one 256-bit beat per cycle (123 Gb/s), short of 200 Gb/s,
       and the host bandwidth figure left out the descriptors.
     - medium
     - Capture reads two beats per cycle over a 512-bit path, and descriptors
       go four to a beat (0.87 of the host bus at the target).
     - ``top/target_capture``, ``top/capture_200g`` and the rate phases of
       the ``jm_capdma`` unit test (targets met, pass).
   * - R9
     - Software disabled a ring and reconfigured it while a block and a
       descriptor were in flight. The late descriptor landed in the new ring
       with a stale index, or in freed host memory.
     - high
     - Disabling a ring drains it before it reports idle. Configuration
       writes to a ring that is enabled or not idle are rejected and flagged.
       Enabling restarts pointers and phase (sections 8.8, 9.5).
     - ``top/ring_disable_reconfig`` (passes), ``top/ring_churn`` (random
       disables, reconfigurations and refused writes on four rings under
       kept traffic, passes), unit test of ``jm_capdma`` (a disable in the
       cycles after an enable, a record admitted in the last cycle before a
       drain, descriptors answered ahead of earlier data writes, disable and
       reconfigure under traffic, no write outside a ring, passes).
   * - R10
     - A reset in mid-frame left the MAC sending the frame's tail, which was
       taken as a new frame with a good FCS, parsed from payload bytes and
       delivered.
     - high
     - After reset, and whenever the block is enabled, each port discards
       beats up to and including the first ``tlast`` and counts a
       resynchronization drop (sections 3.1, 11.1).
     - ``top/reset_mid_frame`` (passes, includes the first-cycle frame and
       register access), unit test of ``jm_pktbuf`` (resets in mid-
       frame, passes).

3 Second review
===============

The table below holds the six cases of the second review, each with the fix
adopted.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - S1
     - Nothing initializes the table in external memory. If it reads as all
       ones after power-up, every record looks valid and unexpired, so every
       new flow is transient and no state spans packets. Random contents also
       give false flow-end records. A testbench memory that starts at zero
       hides this.
     - high
     - A table clear command writes every record of the configured table
       empty and reports completion. Software must run it before the first
       enable and after any change of table base or size (sections 7.5 and
       11.4).
     - Unit test of ``jm_flowctx`` (memory starts as garbage, then table
       clear, passes), ``top/smoke`` (clears random memory, passes).
   * - S2
     - A packet ends inside a layer B called from the flow layer A, with
       return state A7 on the stack. Saving B loses the return to A7, and
       saving A7 loses B's partial match. The RTL and the model could pick
       differently.
     - high
     - The context saves up to three stack frames above the flow call and
       their depth, and a call to the flow channel pushes them back
       (sections 6.4, 7.1).
     - Unit test of ``jm_engine`` (packet ends inside a layer called from the
       flow layer, passes), ``top/pattern2`` (passes).
   * - S3
     - A record spans blocks 0 and 1 of a ring, and the host answers block 1
       first. The descriptor was written on the response of the block that
       ends the record, so the host read the record while its first part was
       still old data.
     - high
     - A descriptor is written only after the responses of every block write
       of the ring that carries its record or an earlier one (section 8.6).
     - Unit test of ``jm_capdma`` (host answers out of order across IDs,
       descriptor checked against acknowledged data, passes).
   * - S4
     - A cached, changed, unreferenced flow E expires and the scanner deletes
       it while a fill of its bucket is out for another flow. E's next packet
       shares that fill, which returns E's old record with its old timeout,
       and the packet resumes stale state.
     - high
     - No cached line of a bucket is removed for any reason while a fill of
       that bucket is outstanding, and a scanner delete counts as a write
       under the fill rule (section 7.4, rules M1 and M2).
     - ``make model`` (message model with scanner and flush, passes), unit
       test of ``jm_flowctx`` (scanner ageing of a cached line under
       rule M2, passes).
   * - S5
     - A full set stalls a slice and fills port 0's queue for that slice.
       Port 0's parser then holds the next packet of flow F, bound for
       another slice, while port 1 delivers F's later packet, which is looked
       up first.
     - high
     - Each port and slice queue holds every packet ID of its port (512), so
       a parser never stalls and each slice sees its packets in arrival order
       under any stall (section 10).
     - Unit test of ``jm_parse`` (slice order under back-pressure, passes),
       ``top/slice_stall_order`` (a flow's packets on ports 0 and 1 while
       port 0 queues behind a slice stalled on a full set, passes),
       ``make formal`` (``parse.order`` proved unbounded, and ``parse.bmc``
       without a failure to depth 16).
   * - S6
     - An entry update cleared the valid bit while engines kept searching. A
       search meant for the entry hit a lower-priority catch-all, or missed,
       though both the old and the new program keep the packet.
     - medium
     - An entry write holds search issue in every engine, lets the searches
       in flight read their actions, writes the entry and releases the hold
       (section 5.6).
     - Unit test of ``jm_tcam`` (updates under searches on four ports,
       passes), ``top/ring_full_rewrite`` (passes).

4 Review of the built design
============================

A review of the built design, made on the same terms, found the cases in the
table below. Each changed the design or a stated bound.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - D1
     - The free list handed a port cells in return order. With two-beat
       frames back to back on four ports and returned cells of adjacent
       start banks, one bank was written in every cycle, and a window read
       of that bank waited as long as the run lasted (63 cycles and more
       against the stated 24).
     - high
     - The free list is split into 16 classes by start bank, and in each
       cycle a port is offered a cell whose start bank rotates with the
       cycle and the port, so no bank is written in more than 16 of any 21
       cycles (sections 3.2 and 12.7).
     - Unit test of ``jm_pktbuf`` (returned cells of two start banks, then
       frames back to back on four ports against a read of the upper bank,
       passes), ``top/bank_run`` (passes).
   * - D2
     - With the classes of D1, a run that holds most cells left the free
       cells in a few classes. A port whose offered class was empty took
       only from its stash, which met a class once in eight cycles, and
       about 440 frames were dropped as ``no_cell`` with a thousand cells
       free.
     - high
     - Stashes refill through four slots, each taking the first open class
       of its row of classes, matched round robin to the ports with room, so
       a lone frame of *n* cells is accepted while *n* + 6 cells are free,
       whatever their start banks (section 3.2).
     - ``top/bank_run`` (passes), ``top/exhaustion`` (passes),
       ``make formal`` (``cells.unique`` and ``cells.starve``, proved).
   * - D3
     - The release bound of the verdict unit was stated as 1,032 cycles at
       full size, while its own argument gave 1,038 and a directed case
       reached 1,037.
     - medium
     - The bound is one formula, 2\ *S* + 4 + *L* *N* (section 8.1), which
       the top-level checker, the proof and the unit test all take from the
       verdict package.
     - ``unit/verdict_bound`` (1,037 cycles against 1,038, passes),
       ``make formal`` (``verdict.bound`` at 16 cycles, proved).
   * - D4
     - Two handshake counts were summed with ``$countones``, which reads an
       unknown bit as zero in simulation while the netlist counts it either
       way, so an unknown from a RAM macro could change the flow cache's
       pending count in the netlist alone.
     - medium
     - The counts add the handshakes as four-state bits, and ``make elab``
       fails on any such path.
     - ``make elab`` (no such path, passes), unit tests of ``jm_flowctx``
       and ``jm_dispatch`` (pass), ``unit/common_macro`` (RAM wrappers in
       their macro form, passes).

5 Review of the second program bank
===================================

The plan of the second program bank was reviewed on the same terms before its
design, against the requirements and the whole plan. The table below holds
its five cases, each with the fix adopted. Property 6 is given in
*Jember-DPI formal proofs*, section 4.8.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - B1
     - A packet ends in program A's flow layer and saves A's channel, state
       and stack frames. After a swap to program B, which numbers its layers
       differently, the flow's next packet resumes at A's channel and ends in
       NO_MATCH. The new-flow table was applied in the flow cache before any
       bank was known, and clearing the table needs the block disabled.
     - high
     - Each bank has a program number, written into every context and
       flow-end record. A context with another number restarts from the
       thread's bank's new-flow table, keeping its key and times. The
       new-flow table is held per bank and applied at hand-off (sections
       5.7 and 6.1).
     - ``top/bank_program_restart`` (passes), unit tests of ``jm_engine``
       (restart rule) and ``jm_flowctx`` (program number through write-back
       and refill), both pass.
   * - B2
     - Bank 0 has a search budget of 0 and an entry that loops. After a swap
       its thread never ends, SWAP_DONE never comes, and every write that
       could stop it is refused because bank 0 is the old bank. The port's
       packet IDs run out and every later frame is dropped.
     - medium
     - An INVALIDATE and a ``SEARCH_BUDGET`` write of the old bank are
       accepted while a swap is pending, through the update rules of
       section 5.6 (section 9.3.1).
     - ``top/bank_runaway`` (passes), unit test of ``jm_csr`` (the two
       exceptions, passes).
   * - B3
     - A thread takes a packet in the cycle the swap takes effect but
       latches the old bank, because the flip reaches its engine a cycle
       late, and it is missing from a snapshot of busy threads. SWAP_DONE is
       set, software rewrites bank 0, and the thread matches half-written
       entries.
     - medium
     - SWAP_DONE follows the bank each busy thread holds, which the engines
       report with the same delay as their busy bits, and is tested only
       once every engine holds the new bank (section 9.3.1).
     - ``top/bank_swap_handoff`` (passes), ``make formal`` (``bank.engine``
       and ``bank.csr``, proved), unit test of ``jm_csr`` (a late engine,
       passes).
   * - B4
     - An entry write accepted just before a swap lands after the flip on
       the bank that has become old, unordered against its threads, and a
       standby write in progress lands on the new active bank. Property 6
       as first written was false for every allowed write to the active
       bank.
     - medium
     - A swap takes effect only in a cycle with no entry update in progress
       and none starting. Property 6 is stated over writes to banks other
       than the active one, with active writes whole.
     - ``top/bank_swap_update`` (passes), ``make formal`` (``bank.csr`` and
       ``bank.tcam``, proved), unit tests of ``jm_csr`` and ``jm_tcam``
       (pass).
   * - B5
     - The search could grow to six cycles for the bank select. The loop
       measures exactly 12 cycles with a five-cycle search, so a sixth
       cycle breaks the 12-cycle loop.
     - medium
     - The search keeps five cycles. The bank select is an and-or in the
       stage after the match lines, the shortest of the search pipeline.
     - ``unit/engine`` (11 cycles at most in both banks, passes) and
       ``top/search_loop`` (11.00 cycles at most, each bank alone and both
       busy across a swap, passes), ``unit/tcam`` (latency of 5 cycles with
       mixed banks, passes).
