Same-line ordering
==================

Every request to a data line passes through one scheduler queue per pseudo-channel, and the order of requests to one line is decided when they enter it. A line in a degraded region also depends on its check column, which is cached in lk_cbcache, and on the profile that its region is bound to while a migration runs. The rules below keep these three in step. Two Murphi models check them, and ``make model`` runs both with rumur.

Ordering rules
--------------

Acceptance and responses
~~~~~~~~~~~~~~~~~~~~~~~~

A write is answered with B when it is accepted into the queue. A read that is accepted after a write is ordered behind it, from any port, so it returns that write or a newer one. In the models a read accepted after a write returns exactly the newest write accepted before it, which is stronger than the interface requires.

A host request is accepted only while a host entry is free, including a read that is then forwarded and takes no entry.

Resolution at enqueue
~~~~~~~~~~~~~~~~~~~~~

On entry the line address is compared with every valid entry, and the new entry is resolved against the youngest older entry of the same line only:

* A read behind a full-line host write is answered from the write-data store and never reaches DRAM. It takes no entry and no pin.
* A read whose handshake comes while that write is the oldest entry and urgent waits for its WR instead and then reads DRAM, so that reads of the line cannot hold the write back.
* A read behind anything else waits until that entry completes.
* A write, a partial write, a scrub or a migration entry waits until that entry completes.

Fills and writebacks of a check column follow the same rules, keyed on the column.

The comparison is made in the cycle after the handshake, against the entries valid then. A full-line write whose WR issues in the read's handshake cycle or in the next one has completed by then, so the read is not forwarded and goes to DRAM behind the write, and a write that issues later forwards. A dependence on an entry that completes in the enqueue cycle is not recorded, because the completion that clears dependences in that cycle also clears the one being written.

Completion
~~~~~~~~~~

An entry completes as follows:

* A full write, a partial write, a migration entry and a scrub that writes complete when their WR issues.
* A scrub completes when it decodes and decides not to write. It writes back only when it corrected something, and it writes the version that it read.
* A host read completes when its data decodes correctable or clean, or when its second attempt decodes uncorrectable, which returns SLVERR.
* A fill completes when its column lands in the cache, and a writeback when its WR issues.

A demand read keeps its entry, its pin and its place in the order across its retry, so younger requests to the line wait for the result.

Retry and replay
~~~~~~~~~~~~~~~~

An uncorrectable decode is repeated once from the same entry for a host read, for the read phase of a partial write or migration entry, and for a fill. A partial write or migration entry whose second read is also uncorrectable writes the merged line poisoned. A fill whose second read is also uncorrectable holds every slot of the column poisoned. A scrub read that decodes uncorrectable is repeated once from the same entry and is never written back. The models leave out that repeat, which writes nothing and so adds no version.

A read whose slot read finds its check column not yet held (because the fill ahead of it was uncorrectable and is being repeated) is replayed from its entry and does not use its retry. With the fill spacing below, a read replays at most once.

Check-column cache
~~~~~~~~~~~~~~~~~~

Every entry of a degraded data line pins its check column at enqueue. A miss allocates a line and queues a fill in the reserved entries. If the victim is dirty, it first gets a writeback. A lookup that hits a line whose writeback is still queued reclaims it, so a fill is never forwarded from the write-data store.

Array accesses are placed so that the cache sees them in column-issue order:

* A slot read and a slot write happen at read latency after their column command.
* A fill writes the array after its own decode, at read latency plus the decode stages.
* A writeback reads the array in its issue cycle, because its data travels with the WR.
* A slot read in the cycle of a fill write sees the old contents. There is no bypass.

A read may issue once its fill's column command is at least the decode stages plus one cycle old (3 cycles with the two-stage decoder), so the fill lands before the read's slot read. A write waits until the fill has landed. An entry unpins when its last array access has passed, which is at completion for a read or a scrub that does not write and when the WR's slot write lands for every writing entry.

A lookup that finds no free way waits until the victim's writeback has read the line. While it waits, every issuable writeback forces the turn to writes, as a write that a read waits on does, so the wait does not depend on the reads queued in other banks.

A line has at most one writeback queued. A writeback that issues after its line was reclaimed writes the column as it stands and leaves the line valid and dirty. A reclaim in the cycle that the writeback issues also keeps the line. A line that is evicted again while its writeback is queued requests no second writeback, unless the queued one issues in that same cycle.

Poison is kept per slot. A full-line write clears its own slot's flag. A writeback stores the column with good check bits and each poisoned slot with its slot bits inverted, so after a refill only the lines whose slots are still poisoned decode uncorrectable.

Migration
~~~~~~~~~

A request is bound to the new profile at enqueue if the migrator has already enqueued its line, and to the old profile otherwise. The region table switches after the last line is enqueued. The old slot returns to its pool when no entry bound to the old profile remains. The migration entry itself counts as old-bound until it completes. Because it waits for every older entry of its line, every old-bound slot access of the line has passed the depth point by then, and the models confirm that no old-bound access follows the return.

What the models check
---------------------

Both models check the same properties. A violation stops the run with a trace.

.. list-table::
   :header-rows: 1

   * - Property
     - Checked as
   * - Data
     - A read returns a version no older than any write accepted before it and no newer than the newest write. It returns SLVERR exactly when that version is poisoned in the write history. Writes reach DRAM in acceptance order, a partial write merges onto the version before it, and a scrub or migration rewrites the current version. Stored poison always agrees with the write history, so a transient error never destroys data. No line is decoded under the wrong profile, against check bits of another version, against an unwritten slot or against a returned old slot.
   * - Ownership
     - Read data, fill data and slot writes arrive only for an entry or line that is waiting for them. A writeback issues only for a victim or a reclaimed line. The pin count equals the users of the column, a pinned line is never evicted, and a victim always has a writeback. In the pipeline model a dependence always names a valid, older entry of the same line, and a registered candidate still owns its entry when it is picked.
   * - Order
     - The data checks above, together with resolution against the youngest older entry.
   * - Progress
     - The message model flags any state with work left and no enabled step, and every step must reduce a ranking of the remaining work, so no run loops. The pipeline model requires that a cycle with no arrival, no stall and no fault reduces a ranking of the accepted work, so the scheduler drains everything it has accepted from every reachable state.

rumur's own liveness search took several minutes at these sizes, so the rankings are used instead.

The models
----------

The message model (``model/lk_order_msg.m``) has two ports that send reads, full writes and partial writes to one data line, a scrub, a migration of the line's region and evictions of its check column. Requests, column commands and depth-point events interleave in every order.

The pipeline model (``model/lk_order_pipe.m``) advances all tables once per clock. Each cycle one request may enter with youngest-older resolution and its pin, each bank group registers its oldest ready entry, the final pick takes the oldest registered candidate that the late mask leaves, and the column pipe carries commands to the array at read-latency depth and through the decoder. The inputs of a cycle choose the arrival, whether a candidate is held, whether the younger candidate is taken and whether an issued read suffers a transient error.

.. list-table::
   :header-rows: 1

   * - Size
     - Message model
     - Pipeline model
   * - Queue
     - 4 entries (3 for host and maintenance, 1 for fills and writebacks)
     - 4 entries, the same split
   * - Host requests
     - 3, from two ports
     - 3, without ports
   * - Other traffic
     - 1 scrub, 1 migration, 2 evictions
     - 1 scrub, 1 migration, 2 evictions
   * - Faults
     - 1 transient; the line or its check column may start stored poisoned
     - 1 transient; starts clean
   * - Depths
     - 2 column commands in flight
     - read latency 2, decode 2, fill spacing 3
   * - Check column
     - 1 column with the line's old and new slot and one slot of another line, held in one cache line
     - the same

Both models leave out the following. The data line is the whole region, so the region table switch is an event after the line is enqueued, and the new slot is already allocated in the same check column (a new column allocated without a fill is not modeled). Slot reuse after the return is not modeled, and any access of the old slot after the return is an error instead. Other check columns appear only as evictions. AXI IDs, bursts, the write-data store and return pool capacities, refresh, power states, bank timing, read and write direction, watermarks and the age cap are left out. Every issue order that the rules allow is explored instead, so timing cannot hide a violation, but the models say nothing about the completion bound. Stuck cells beyond correction are not modeled, and stored poison appears only at the start. At most one transient error occurs in a run, so two transient errors on both attempts of one read are outside the models (they return SLVERR, or write the line poisoned, by design). The message model takes a read's AR at its acceptance, which makes its check stronger than the interface needs.

The pipeline model has no ports and starts with clean data, because the poison rules are checked in the message model. Row commands and bank timing appear only as candidates that may be held in any cycle plus the mask of the group that issued in the previous cycle. It uses a read latency of 2 instead of 10, which changes how many commands are in flight but not the order of array accesses, since all of them are placed relative to their own column command.

Results
-------

``make model`` generates each model with rumur, compiles it with ``cc -O2 -mcx16`` and runs it with a five-minute limit. It prints the state count as it grows and fails when a model finds an error or runs too long. The figures below were measured on an eight-core machine.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - lk_order_msg
     - 3,067,723
     - 9,560,667
     - 75 s
     - no error
   * - lk_order_pipe
     - 574,295
     - 1,532,140
     - 38 s
     - no error

Counterexamples
---------------

Each scenario below was found by one of the models before the rule at its end was added. All of them use a line L in a degraded region, whose inline check bits live in check column C, and you can run each as a directed top-level test. Where a scenario says "in the cycle that", sweep the arrival over the cycles around that event, because the top level adds fixed delays in front of the queue.

Scenario 1: transient error on a fill
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

*Initial state.* L and C hold good data, and C is not cached.

*Sequence.* Port 1 reads L. The lookup misses and queues a fill of C. Inject one transient uncorrectable error on the fill's column read.

*Wrong outcome.* The message model held C poisoned after the single fill read. The read decoded uncorrectable on both attempts and returned SLVERR, and the next writeback of C would have stored the poison, so one transient error destroyed the data of every line that C covers.

*Rule.* A fill that decodes uncorrectable is repeated once from its own entry, and C is held poisoned only when the second read is also uncorrectable. A read that reaches its slot read while C is not held is replayed without using its retry. The test expects L's data with OKAY.

Scenario 2: writeback of a reclaimed line
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

*Initial state.* L and C hold good data, and C is not cached.

*Sequence.* A migration of L's region (any write of L does the same) fills C and writes L's slot, so C is dirty. Traffic to other check columns of the same set evicts C, which queues a writeback. Before the writeback issues, port 0 reads L, and the lookup reclaims C.

*Wrong outcome.* The writeback then issued for a line that was no longer a victim, which the written rules did not cover, and the message model flagged it as an unexpected event. Invalidating the line at that point would drop C while the read held a pin on it.

*Rule.* The writeback still issues and writes C as it stands, and the reclaimed line stays valid and dirty. A line has at most one writeback queued. The test expects L's data with OKAY, also from a read after a later forced eviction of C.

Scenario 3: poisoned column written back whole
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

*Initial state.* C is stored poisoned, so both reads of its fill decode uncorrectable. L's data is good.

*Sequence.* Port 1 writes all of L, and B returns. The fill of C fails twice and every slot of C is held poisoned. The write's WR issues and clears L's slot flag. C is evicted and written back. Port 0 then reads L, or the migrator reads it, which refills C.

*Wrong outcome.* The writeback stored C poisoned as a whole, so the refill decoded uncorrectable again and L's slot was poisoned once more. In the message model the migration then rewrote L poisoned, and a read returns SLVERR, although the full write replaced the whole line after the column failed.

*Rule.* Poison is kept per slot in the stored column. A writeback stores C with good check bits and each poisoned slot with its slot bits inverted. The test expects the full write's data with OKAY before and after the eviction, and SLVERR for another line that C covers.

Scenario 4: reclaim in the cycle that the writeback issues
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

*Initial state.* L and C hold good data, and C is not cached.

*Sequence.* Port 0 writes all of L, a migration entry of L's region follows, and port 1 writes all of L again. When all three have completed and C is unpinned, C is evicted dirty and its writeback enters the queue. A read of L is accepted in the cycle that the writeback's WR issues.

*Wrong outcome.* The pipeline model found the writeback invalidating the line and the lookup reclaiming it in the same cycle, with no rule to say which wins. Losing the reclaim leaves the read pinned to a line that is gone.

*Rule.* The reclaim wins. The writeback still writes C, and the line stays valid and dirty. The test expects the second write's data with OKAY, and a later eviction writes C back again.

Scenario 5: enqueue in the cycle that the older entry completes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

*Initial state.* L and C hold good data, and C is not cached.

*Sequence.* Port 0 reads L, a migration entry of L's region follows, and port 0 writes all of L (W1), which waits behind them. Port 1 writes all of L (W2), and W2 is accepted in the cycle that W1's WR issues.

*Wrong outcome.* W2 recorded a dependence on W1's entry, which was freed in that cycle. Nothing cleared it until another request reused that entry and completed, so W2 hung, or waited on an unrelated request. The pipeline model found a dependence naming a free entry, and, with that check removed, a drain that made no progress.

*Rule.* A new entry does not depend on an entry that completes in its enqueue cycle. The test expects both writes to complete and reach DRAM in order, and a read issued after W2's B to return W2's data. Repeat it with a read accepted in the cycle that a partial write's WR issues, and in the cycle that an older read of L decodes. The scheduler testbench (``test-sched``) runs all three cases in its ``freed_entry`` stream, which sends reads, full writes and partial writes to two lines of one bank, and fails unless each case occurs.

Scenario 6: eviction in the cycle that a queued writeback issues
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

*Initial state.* L and C hold good data, and C is not cached.

*Sequence.* Port 0 writes all of L, so C is dirty. C is evicted and its writeback is queued. Port 1 writes all of L (W2), which reclaims C before the writeback issues. W2 completes and C is unpinned. C is chosen as a victim again in the cycle that the queued writeback issues.

*Wrong outcome.* The eviction saw a writeback still queued and requested none, and the writeback then issued. The pipeline model found C left as a victim with no writeback, so its way is never handed over, and W2's slot is lost if it is.

*Rule.* An eviction requests a new writeback unless one is queued and not issuing in the same cycle. The test forces the set's ways to be reused after this sequence and expects W2's data with OKAY from a read of L.

Scenario 7: fill spacing of one cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

*Initial state.* L and C hold good data, C is not cached, and a read may follow its fill by one cycle.

*Sequence.* Port 0 reads L. Inject one transient uncorrectable error on the fill's first column read.

*Wrong outcome.* The read issued two cycles after the fill, so its slot read came in the cycle of the fill's array write, found no column and replayed. After the fill was repeated, the read again issued two cycles behind it and replayed a second time. With this spacing every read behind a fill replays, because the fill must be decoded before it lands, and the pipeline model found a read replaying twice.

*Rule.* A read may issue only when its fill's column command is at least the decode stages plus one cycle old. The test expects L's data with OKAY, and the read's column command at least 3 cycles after the fill's, with and without the injected error.
