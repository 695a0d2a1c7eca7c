Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and worked concrete cases
through it. A second review of the plan followed, also by reading only. Each row gives the failing case,
its severity, the fix now in the design or the reason for none, and the test or run that covers it. The
status column says what has actually been run. Test names are those of ``make test`` and ``make model``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 10 30 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A read of a degraded line issues, then a full write of the same line issues a few cycles later and
       writes its new inline slot into the check-column cache before the read's data arrives. The read
       decodes old data against new check bits.
     - data corruption
     - Every cache-array access happens at read-latency depth after its column slot, so the cache sees
       slot reads, fills and slot writes in column-issue order. A line is unpinned after its last user
       passes that point.
     - Pipeline model of ``make model``. The cache's own testbench (``test-cbcache``) checks that slot
       reads, fills and slot writes reach the array at read-latency depth in column-issue order. At the
       top level, ``ecc_random`` and ``order_fill_spacing`` run reads and full writes of degraded lines
       against the stack model, which decodes every read with the C++ codec.
   * - 2
     - 24 partial writes to one bank reach the write watermark. Write mode takes only writes, but each
       partial write needs its read first, so no column command issues again.
     - hang
     - Read phases of read-modify-write entries and check-column fills issue in either direction. Only
       issuable writes count toward the watermark, and write mode ends when no write can issue.
     - Top-level test ``dr2_partial_writes_one_bank`` passes. The scheduler testbench also runs 32
       partial writes to one bank under read traffic.
   * - 3
     - A partial write waits in read mode below the watermark while other ports stream reads. A younger
       read of its line waits indefinitely.
     - hang
     - An urgent write (age cap) or a write that a read, fill or retry waits on forces a turn to writes.
       The completion bound is in the interface specification.
     - Top-level test ``dr3_partial_write_under_stream`` passes at both builds. The scheduler testbench
       (``test-sched``) checks for every forcing write that at most four plain reads issue before the
       turn, the bound stated in the microarchitecture chapter.
   * - 4
     - A full write, a partial write and a read of one line queue in that order. The read both forwards
       from the first and waits for the second, and returns stale bytes. A fill that hits a pending
       writeback is forwarded and never issues.
     - data corruption, hang
     - Each new entry is resolved against the youngest older entry of its line only. Only a full-line
       host write forwards. A cache lookup that hits a line awaiting writeback reclaims it.
     - Message model of ``make model`` and top-level test ``dr4_write_partial_read`` pass. The cache's
       own testbench (``test-cbcache``) checks reclaim of a line awaiting writeback, and the top-level
       tests ``ecc_writeback_reclaim``, ``order_reclaim_writeback`` and ``order_reclaim_at_writeback``
       (the lookup swept over the writeback's own cycle) pass through the pseudo-channel.
   * - 5
     - At the reference bit-error rates nearly every region needs inline rows, and fixed slot counts run
       out. Check lines in defective carve-out cells fail on an erasure plus one soft error.
     - data corruption
     - The carve-out size is a boot register. Slot pools per class keep a spare slot. Profiles are
       shared. Check columns carry one payload under the full code. An exhausted pool raises the
       interrupt.
     - The cache runs in the pseudo-channel and the carve-out size is ``CARVE_K``. Slot pools with a
       spare and the exhaustion interrupt pass the defect testbench (``test-defect``). The boot flow has
       not run at the top level.
   * - 6
     - A single flipped sideband check bit leaves a residual of one row, which the plan called
       uncorrectable, and scrub or partial writes then write the line poisoned.
     - data corruption
     - A residual weight within the profile's guaranteed correction is a corrected check-bit error.
     - Codec testbench ``test-codec`` against the independent C++ codec passes.
   * - 7
     - A stuck bit that the current profile already tolerates is declared persistent, folded and
       re-solved to the same mask, repeatedly, until the region is forced to profile 7.
     - loss of protection
     - The word joins the erasure list, but the region is solved and migrated only if the word fails the
       current mask. Targeted scrubs are rate-limited.
     - ``lk_ras`` finds persistent words with targeted scrubs and verify reads, rate-limited per region
       (``test-ras-suspect``). The defect unit takes each record online, appends it to the region's list
       and checks the word against the current mask. In ``test-defect`` a tolerated word only stores the
       list, and a failing word is solved again from the current mask and ordered to migrate. The
       migration itself is done by ``lk_ras`` and has not run at the top level.
   * - 8
     - Refresh credit is spent, then a PHY update holds the interface past the deadline. A temperature
       rise with eight intervals owed leaves rows overdue.
     - data corruption
     - Refreshes are pulled in to cover the longest update window before the acknowledge, and the credit
       is kept in units of the fastest interval.
     - Top-level tests ``dr8_update_at_credit_end`` and ``dr8_temperature_rise`` pass with the refresh
       checker silent. The controller keeps the debt near 6, so the update is taken at a debt of 5
       rather than at a full credit.
   * - 9
     - A scrub that finds nothing never issues its write, and a younger read of the line waits for it.
     - hang
     - An entry completes when its last column command issues or when it decides not to write.
     - Message model of ``make model`` and top-level test ``dr9_clean_scrub_then_read`` pass.
   * - 10
     - Degraded regions need check-column reads beside data reads and miss the bandwidth targets.
     - target miss
     - The targets are measured on profile-0 regions. Degraded-region bandwidth is reported beside them.
     - The cache is built into the pseudo-channel. ``make tb-ecc-bandwidth`` reports slot use per class
       beside profile 0, and the README gives the figures.
   * - 11
     - One column per cycle is 20 percent above the pin rate, so 85 percent of slots exceeds the pins.
     - other
     - No change. The interface specification states the slot rate and the pin arithmetic.
     - None (a specification statement).
   * - 12
     - A one-cycle pick over 64 entries chains a bank lookup, a 64-way select and a 64:1 mux, about
       3.5 ns.
     - timing
     - Two-level pick with registered per-group candidates and a 16-way final pick.
     - ``make synth-lk_sched`` measured a miss of 1,149 ps at the slow corner before the winner muxes of
       the pick became one-hot AND-OR trees with registered timing flags. The new pick has not been
       synthesized to the end (known issue).
   * - 13
     - Online re-profiling re-solves from folded words only, so the other erasure words of the region
       are never checked against the new mask.
     - data corruption
     - Each region keeps its erasure list, and selection checks every listed word.
     - ``test-defect`` runs the hardware selection on whole lists and matches the C++ selector on 73
       regions. On the defect side, online re-profiling is built (record intake, check, re-solve on the
       whole list, migration order, table switch and release) and ``test-defect`` runs it against the C++
       selector. The migration itself is done by ``lk_ras`` and has not run at the top level.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 10 30 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 14
     - Memory is never written with valid codewords. After a boot scan that ends with ones, or on random
       power-up contents, a line holds the poison pattern, so the first partial write is written poisoned
       and a degraded region's first full write fails on its check-column fill.
     - data corruption
     - Before the AXI map opens, the controller writes zeros, sideband included, to every data and
       check column. All-zero is a valid codeword under every profile.
     - The boot flow's zero fill writes data and slot columns (``test-march``, ``test-defect``). The
       top-level stack model powers up with random contents, so a test that reads a line it never wrote
       accepts any data. The boot flow with its zero fill runs at the top level in ``boot_flow`` and
       ``boot_three_erasures``, which pass in CI.
   * - 15
     - A transient error on the read phase of a partial write or a migration writes the merged line
       poisoned, destroying data that was stored correctly.
     - data corruption
     - The read phase is repeated once from the same entry, and the line is written poisoned only if the
       second read also fails.
     - Top-level test ``transient_error_on_partial_write`` passes.
   * - 16
     - A check column held poisoned keeps every line it covers unreadable after full rewrites.
     - data corruption
     - A poison flag per slot, kept in the cache and as voted copies in the column's unused bits. A
       full-line write clears its own flag.
     - Built in ``lk_cbcache`` and checked by ``test-cbcache``. At the top level ``ecc_poisoned_column``
       passes, and ``order_poisoned_writeback`` fails (known issue).
   * - 17
     - A word with data bits 1, 16 and 17 erased under e = 1 can never reach good minus bad of 4 for
       bit 0, so the greedy solve never ends.
     - hang
     - The solve stops when no remaining row can make the folded words pass. The region takes profile 7
       and is logged, and is not solved again while it has profile 7.
     - ``test-defect`` case with erasures at bits 1, 16 and 17 ends in a failed solve and profile 7, as
       the C++ selector does, and a second selection of a region on profile 7 is refused.
   * - 18
     - An address-map change holds AW while a W beat that leads its AW sits in the buffer. The port never
       becomes empty and every port stays blocked.
     - hang
     - Only new AR and AW are held. W data for accepted AWs is still accepted, and a port counts as idle
       when no accepted address is outstanding.
     - Top-level test ``map_change_with_early_w`` passes.
   * - 19
     - A retried read enters behind a younger full write and returns newer data than a later same-ID
       read of the same line, so the location goes backwards.
     - data corruption
     - A demand read keeps its queue entry and its place in the hazard order until its data has decoded,
       and the retry issues from that entry.
     - Message model of ``make model`` and top-level test ``retry_keeps_order`` pass.
   * - 20
     - The switch with 4-deep virtual output queues and one iSLIP iteration moves 71 percent of a
       descriptor per cycle per PC under uniform random saturation from eight ports (88 percent of
       response beats), below the 90 percent that the bandwidth targets need.
     - target miss
     - The queues are 8 deep and the switch runs two iSLIP iterations per cycle, which measures 90.8
       percent for requests and 94.3 percent for responses.
     - Switch testbench ``test-front-xbar`` passes. After floorplan the block has +221 ps, and the path
       through both iterations to the pop has +261 ps (``make synth``).


Review of the maintenance admission change
------------------------------------------

The change that gave maintenance its own age cap, batched the migration by DRAM row and named the
maintenance slots was reviewed in the same way before it was built.

.. list-table::
   :header-rows: 1
   :widths: 4 36 10 30 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 21
     - A patrol scrub that corrects line k holds its write past the maintenance cap, and the migrator
       enqueues line k behind it. That migration line waits on the scrub, not on its own write, so the
       rule that turns the bus once every migration line waits on a write never fires. With a march
       holding the last maintenance entry, a retry cannot enter either.
     - hang
     - A migration line that waits on the write of an older entry of its line counts as waiting on a
       write, and the host age cap still applies to every entry. A demand read that decodes
       uncorrectable is read again from its own entry, so a retry needs no maintenance entry and no
       entry is reserved for it (Microarchitecture, Maintenance slots).
     - Top-level tests ``dr14_scrub_ahead_of_migration`` and ``dr14_retry_during_march`` check every
       read against the completion bound. Both pass in CI.
   * - 22
     - With the pace applied between lines, six lines take five paces plus the read latency and the
       write turn, so the migration rate is set by the pace register, and only a pace of about 49 or
       less can reach 960,000 cycles for a region.
     - target miss
     - The migrator enqueues the lines of one DRAM row back to back in batches of up to six. The pace now
       spaces the due cycles of the batches (register chapter, Online migration), so a walk under load ends
       near 3,071 paces and an idle PC is not held.
     - The re-profiling run (``make tb-reprofile``, and ``tb-reduced-migrate-reprofile-class1-s1`` and
       ``-class3-s1`` in CI) reports 817,152 cycles to release for both classes at the reset pace of 266
       on the reduced build, 49.9 cycles per line.
   * - 23
     - Each migrated line costs a read, a write, check-column traffic of the old and the new profile and a
       share of a turn pair, 3.6 to 5.7 column slots, against about 3.8 that 10 percent of one PC's
       random-traffic slots over 2 ms allows, so a class-3 destination misses on the migrating PC alone.
     - target miss
     - The reads of a batch are row hits and its writes share one turn. The target is taken on the host
       bandwidth of the whole build, and the migrating PC's own loss is reported beside it.
     - ``make tb-reprofile`` and ``make tb-reprofile-full``, each for a class-1 and a class-3
       destination, and the class targets in CI. With the walk paced over about 85% of the limit, the reduced
       build loses 3.94% (class 1) and 5.91% (class 3) of the host bandwidth, and the full build 3.08% and
       4.93%.
   * - 24
     - A reset during self-refresh runs the init sequence without a self-refresh exit, and the profiles,
       the region table and the pools return to their reset values, so a clean check-column cache alone
       keeps nothing.
     - minor
     - The interface chapter states that the controller does not keep the memory contents across a
       reset. A PC enters self-refresh only with no dirty check column, and an idle PC writes its dirty
       columns back after ``CCOL_IDLE`` cycles. After a reset you install the profiles, the table and the
       pools again and zero fill the degraded regions.
     - Top-level tests ``reset_in_self_refresh`` and ``idle_writeback`` pass in CI. The first reads every
       line back after the reset under profile 0, installs the profiles again, zero fills and rereads.

Review of the migration pacing
------------------------------

The change that spaces the due cycles of the migration batches instead of their starts was reviewed in the
same way before it was built.

.. list-table::
   :header-rows: 1
   :widths: 4 36 10 30 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 25
     - A persistent word of the migrating region is confirmed partway through the walk. If its record were
       taken at once, the region's list would change under a running migration and a re-solve could order a
       second migration of a region that has not been released.
     - data corruption
     - The defect unit takes no record while a migration runs, so the RAS unit holds the record until the
       release. The word is then checked against the new profile's mask, and only a word that fails it
       starts a re-solve and a second migration.
     - Top-level test ``migrate_persistent_mid_walk`` passes in CI, with one word that the new mask passes
       and one that it fails.
   * - 26
     - With the pace spacing every batch, a migration of an idle PC would take 3,071 paces, about 817,000
       cycles at the reset pace, where the walk alone needs about 181,000, and would hold the region's
       old slot that long for nothing.
     - minor
     - A batch is due at once while the PC's scheduler holds no host request (``sched_host_empty_o``).
     - Top-level test ``migrate_idle_unpaced`` passes in CI: an idle walk at the reset pace ends within 3% of
       the same walk at pace 0 (180,852 against 180,768 cycles).
