Microarchitecture
=================

Lockhart-HBMC is one controller for eight pseudo-channels (PCs) of an HBM3-class stack. Eight AXI4 ports
split bursts into 64-byte line requests, a switch carries the requests to the PCs, and each PC queues,
schedules and issues one row and one column command per cycle to its PHY slot. Everything runs on
``clk_i`` at 480 MHz with one active-low asynchronous reset. The shared types, encodings and the default
parameter set are in ``lk_pkg``. This chapter describes how the units divide the work and what each unit
promises at its ports. What is seen at the top-level ports is specified in the interface chapter.

.. code-block:: text

     AXI port 0..7          lk_xbar                  lk_pc 0..7
   +-------------+   +------------------+   +----------------------------------+
   | lk_axi_port |-->| VOQ 8 x PCs      |-->| host in -> lk_sched -> cmd pipe  |--> PHY slots
   | lk_addr_map |   | iSLIP 2 iter     |   |   lk_timing lk_refresh lk_power  |
   | WDB  ROB    |<--| response switch  |<--| pool <- decode <- lk_phy_if      |<-- PHY read
   +-------------+   +------------------+   |   lk_ols_codec  WDS  merge buf   |
                                            +----------------------------------+
          lk_csr (APB4)        lk_ras        lk_defect

Builds
------

The RTL is parameterized by ``NUM_PORTS`` and ``NUM_PCS`` (1, 2, 4 or 8). The full build is 8 x 8
(``rtl/lk_hbmc_full.f``), and the reduced build is 2 x 2 (``rtl/lk_hbmc_reduced.f``). Nothing else changes
between builds. In a build with fewer PCs the PC index takes fewer address bits, so the AXI capacity is
``NUM_PCS x (1024 - K)`` MiB.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Job
   * - ``lk_hbmc``
     - 1
     - Top level, wiring and the reset synchronizer
   * - ``lk_axi_port``
     - per port
     - AXI4 slave, AR table (64), AW table (32), write-data buffer (64 lines), reorder buffer (64 beats)
   * - ``lk_addr_map``
     - per port
     - System address to PC, bank, row, column and region (combinational)
   * - ``lk_xbar``
     - 1
     - Virtual output queues (8 deep), a spill store of 128 lines per port, request switch and response
       switch (two iSLIP iterations)
   * - ``lk_pc``
     - per PC
     - Host input, write-data store, merge buffer, return pool, column datapath, codec, region table
   * - ``lk_sched``
     - per PC
     - 64-entry queue, hazards, two-level FR-FCFS pick, one row and one column command per cycle
   * - ``lk_timing``
     - per PC
     - Bank state and every timing counter, readiness for the next cycle
   * - ``lk_refresh``
     - per PC
     - Per-bank and all-bank refresh, postponement credit, temperature scaling
   * - ``lk_power``
     - per PC
     - Power-down and self-refresh on idle timers
   * - ``lk_phy_if``
     - per PC
     - Command slots, read capture, init sequencer, PHY-update handshake
   * - ``lk_ols_codec``
     - per PC
     - OLS encoder, switch network, threshold voters, residual-syndrome detection
   * - ``lk_cbcache``
     - per PC
     - Check-column cache
   * - ``lk_defect``
     - 1
     - March engine, erasure lists, row selection, profiles
   * - ``lk_ras``
     - 1
     - Patrol scrub, error log, interrupt, online migration, maintenance arbiter
   * - ``lk_csr``
     - 1
     - APB4 registers, shadowed settings

Addresses
---------

A system address has 33 bits. Bits 5 to 0 are the byte in the line. ``lk_addr_map`` takes the PC index from
``log2(NUM_PCS)`` line-address bits starting at the granule bit ``6 + granule`` (granule 0 to 6, 64 B to
4 KiB) and removes them. The remaining 24 line-address bits, low to high, are the PC-local line address L.
With the default order (``MAP_COLUMN_LOW``) L[3:0] is the column, L[7:4] the group ``{sid, bg}``, L[9:8]
the bank and L[23:10] the row. With ``MAP_GROUP_LOW`` L[3:0] is the group and L[7:4] the column. The default
keeps 16 consecutive lines of a PC in one row, so a stream of consecutive lines needs one ACT for every 16
reads. Under ``MAP_GROUP_LOW`` every read of such a stream opens a row of its own, because its next line in
the same row is 16 lines further on and the row has been closed by auto-precharge before it arrives. When
``xor_en`` is set, the group is XORed with row[3:0], the bank with row[5:4] and the PC index with
row[8:6] (truncated to the PC index width). Every mode is a bijection, and the row is always the top of L.
Address bits above the used range must be zero. The region index is row[13:4]. An address whose region is
``1024 - K`` or above, or whose unused upper bits are not zero, is a DECERR.

Request path and cycle budget
-----------------------------

An idle read to a closed bank crosses the units at these cycles, counted from the AR handshake (cycle 0).

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - 0
     - AR handshake at ``lk_axi_port``
   * - 1
     - ``req_valid_o`` of the port (registered line request)
   * - 2
     - ``pc_req_valid_o`` of ``lk_xbar`` (the VOQ is bypassed when empty)
   * - 4
     - ``row_cmd_o`` of ``lk_sched`` (host input register, then the pick with the empty-queue bypass)
   * - 7
     - The command in the PHY slot (``CMD_DELAY`` = 3)
   * - d
     - ``phy_rvalid_i`` (read data at the PHY port)
   * - d + 4
     - ``rsp_avail_o`` of ``lk_pc`` (capture, two decode stages, pool write)
   * - d + 5
     - ``rsp_valid_o`` of ``lk_pc`` (pool read, ``POOL_RD_LAT`` = 1 after the pop)
   * - d + 6
     - ``rsp_valid_o`` of ``lk_xbar``
   * - d + 7
     - ``rvalid_o`` of ``lk_axi_port``

A row-conflict read therefore takes 7 + tRP + tRCD + 7 = 28 cycles plus the PHY read latency, and a
closed-bank read 7 + tRCD + 7 = 21.

Port and switch
---------------

``lk_axi_port`` splits each burst into line requests at one per cycle and presents them on ``req_o`` with
``req_o.pc`` as the destination. ``req_ready_i`` is low in reset and high in every cycle after it, so the
switch takes every request when it is presented. A read line request carries the reorder-buffer slot that
its beat will land in (``tag``), reserved before the request is presented. A write line request carries
its AW-table index (``tag``) and its write-data buffer index (``wdb_idx``). ``full`` is set when all 64
strobes of the merged line are set.

``lk_xbar`` keeps an 8-deep descriptor queue (VOQ) for every port and PC, and a spill store for every
port. A request enters the VOQ of its PC, or passes the VOQ when it is empty, while the VOQ has room and
the port has no spilled lines for that PC. Otherwise it is written to the spill store and appended to the
port's list for that PC. A PC that stops taking requests therefore holds back only the port's lines for
that PC, and the port's lines for other PCs go on at once.

Each line in the switch is named by the buffer entry that it holds in its port, ``{write, wdb_idx}`` for
a write and ``{write, tag}`` for a read. The port frees a reorder-buffer slot when the beat has returned
and a write-data buffer entry when the switch has read the line after the grant, so the 7-bit ID is unique
among the port's lines in the switch. The spill store is addressed by this ID and has room for every
line that a port can send.

.. list-table::
   :header-rows: 1

   * - Storage per port
     - Size
     - Held in
   * - VOQs
     - 8 descriptors per PC
     - flops
   * - Spill store
     - 128 descriptors
     - ``lk_ram_1r1w`` (two 64 x 64 register-file macros)
   * - List per PC
     - head, tail and count
     - flops
   * - Next pointers
     - 128 x 7 bits
     - flops

Each cycle each port moves one descriptor from the head of one of its lists to the VOQ of that PC, round
robin over the PCs whose VOQ has room, counting a move in flight. The store is read in the cycle of the
pick and the VOQ written in the next, so the line can be granted two cycles after the pick. A new request
for a PC goes to the list while the list holds lines or a move to that PC is in flight, so the lines of a
port reach each PC in the order in which the port sent them.

Every cycle each PC grants one port and each port accepts one grant, round-robin on both sides, in two
iSLIP iterations within the cycle. A PC is eligible only while it has a host credit, and for a write also
a write credit. Only first-iteration accepts move the pointers past the matched port and PC. A PC whose
first-iteration grant is declined moves its grant pointer onto the declining port instead, and it takes a
second-iteration match only while it has a host credit to spare, and for a write a write credit to spare,
so that it grants that port again in the next cycle. When a PC's write credits run out, it holds them for
the write at the head of one port's VOQ, the ports in turn, and the writes of the other ports wait until
that write is granted. Reads are not held. The switch starts with ``HOST_IN_DEPTH + HOST_SLOTS`` host credits and ``HOST_WR_SLOTS``
write credits per PC, and a PC returns one credit of each kind per ``host_credit_o`` and ``wr_credit_o``
pulse. A granted descriptor reaches the PC on ``pc_req_valid_o`` in the next cycle. For a write,
``wdb_rd_valid_o`` and ``wr_accept_valid_o`` are asserted to the port in that cycle as well, the port
returns the line on ``wdb_rd_data_i`` one cycle later, and the switch presents it on ``pc_wdata_valid_o``
one cycle after the descriptor. The write is then counted as accepted into the PC queue, because the credit
guarantees it a place.

The response switch mirrors it. ``pc_rsp_avail_i[c][p]`` says that PC c holds a beat for port p, counting
the pops already made. Each cycle each port takes one beat from one PC and each PC gives one beat, round
robin. The switch registers the flags and matches on this copy, which is one cycle old, so that both
iterations start from flops. The live flag then decides whether a match pops: a match whose pool has run
dry since the copy is dropped. A beat that reaches a PC whose copy showed no beat, for a port that no PC
showed a beat for, is popped in its first cycle outside the match, the lowest port of each PC and then the
lowest PC of each port winning. An idle read therefore waits no longer than with live flags, and a beat
that arrives under load may wait one cycle more. A pop in cycle n returns the beat on ``pc_rsp_valid_i`` in cycle n + ``POOL_RD_LAT``, and the
switch registers it to ``rsp_valid_o`` of the port named in the beat. The beat always has a home, because
its reorder-buffer slot was reserved before the request left the port.

Pseudo-channel
--------------

Host input
~~~~~~~~~~

``lk_pc`` registers each host descriptor, binds it to the profile and carve-out slot of its region from
the region table, and allocates a write-data store (WDS) slot for a write. Write data arrives one cycle
after the descriptor and is stored raw with its strobes. A full write whose strobes are all set becomes
``REQ_HOST_WR``, a partial write ``REQ_HOST_RMW`` and a read ``REQ_HOST_RD``. A descriptor of a degraded
region pins its check column in ``lk_cbcache`` before it enters the queue, which adds one cycle (Inline
ECC chapter, "Connection in the pseudo-channel"). Descriptors wait in arrival order in a 56-entry input
queue, one entry per host credit, when ``lk_sched`` takes a check-column or maintenance request instead
or a lookup ahead of them waits. The two oldest entries are held in flops and the rest in ``lk_ram_1r1w``,
which synthesis maps to register-file macros. The RAM is read one cycle before the flops need its entry, so
the queue still passes one descriptor per cycle. ``buf_ready_valid_i`` tells the scheduler that the data of
a WDS slot has been written, and a write may not issue, or be forwarded from, before that.

While the logic is in reset, ``host_credit_o``, ``wr_credit_o``, ``maint_req_ready_o``, ``rsp_avail_o``
and every valid output of ``lk_pc`` are low, and both PHY slots carry NOP. Host and maintenance requests
that arrive during the init sequence are queued and wait until it ends. A read return
(``phy_rvalid_i``) that arrives before the init sequence ends is ignored, because it can only belong to a
read issued before a reset.

Queue entry sources
~~~~~~~~~~~~~~~~~~~

One entry enters ``lk_sched`` per cycle, with check-column requests first, then host requests, then
maintenance requests. Maintenance earns one credit per cycle, up to 8 times ``MAINT_CFG.AGE_CAP``. While
the credit holds at least ``AGE_CAP``, a waiting maintenance request is taken ahead of the other two
sources and spends ``AGE_CAP`` of it. A maintenance request therefore enters within ``MAINT_CFG.AGE_CAP``
cycles under any host load, and after a quiet spell a batch of up to 8 requests (the migration lines in
flight, for example) enters in every other cycle. Of the 64 entries 52 may hold host requests, 4 are
reserved for check-column fills and writebacks and 8 for maintenance, and at most 32 entries hold host
writes. Check-column requests may also borrow up to 8 of the 52 host entries, each against a host credit
that the scheduler keeps back (Inline ECC chapter, "Slot use on degraded regions").

Column datapath
~~~~~~~~~~~~~~~

``lk_sched`` registers every command it issues on ``row_cmd_o`` and ``col_cmd_o`` (cycle i), with
``col_info_o`` beside the column command. The PC delays both commands by ``CMD_DELAY`` = 3 cycles to the
PHY slot, so every timing rule holds at the PHY exactly as ``lk_timing`` counts it at issue.

For a write, ``lk_pc`` reads the WDS slot and the merge buffer entry named by ``col_info_o.buf_idx`` in
cycle i, merges the new bytes over the old line in cycle i + 1 by the stored strobes, and encodes the
result in the codec's two stages, whose output register is the PHY slot in cycle i + 3. The inline slot of
a degraded line goes from the encoder to ``lk_cbcache`` RL cycles later, and a check-column writeback takes
its payload from ``lk_cbcache`` in cycle i + 1 in place of the merged line. Maintenance writes
(``buf_idx`` of 32 and above) take the whole line from the merge buffer. A forward (``REQ_FORWARD``, with
``COL_NOP``) reads the WDS slot in cycle i and writes the return pool. The scheduler issues a forward only
in a cycle in which it issues no column command, and WDS slot of a write is released only after every
forward from it has issued.

Maintenance requests arrive on ``maint_req_i``. A request that needs a merge-buffer line
(``REQ_MAINT_WR``, ``REQ_RAW_WR``, ``REQ_SCRUB`` and ``REQ_MIGRATE``) is bound to the lowest free of the 8
maintenance indices and enters the queue with ``buf_idx`` = 32 + index, whatever ``buf_idx`` the requester
sent. Maintenance and raw reads enter with ``buf_idx`` = 40, one past the merge buffer, so their completion
releases no buffer. Besides waiting for the scheduler, ``maint_req_ready_o`` is low while no index is free
for a request that needs one, and for a request with write data also in any cycle in which the merge
buffer takes a decoded line or the WDS takes host write data. The data of an accepted write goes into the
merge buffer in the acceptance cycle. An index is
freed when a WR with its buffer index issues, and when a scrub completes without writing (its line
decoded clean, or uncorrectable for the second time). Scrubs, maintenance reads and maintenance writes
are bound to their region's profile from a copy of the region table and, in a degraded region, pin their
check column, so they are accepted two cycles after they are presented at the earliest. A migration
whose profile needs inline slots is carried out with profile 0.

Read return
~~~~~~~~~~~

``lk_phy_if`` captures read data, which the PHY returns in command order at RL cycles after the RD slot.
A FIFO of ``col_info_t`` written at column issue names the owner of each returning column. The codec
decodes the column in two stages with the profile from its ``col_info_t``, and the result goes to its
consumer: the return pool for a host read, the merge buffer for the read phase of a partial write or a
maintenance read-modify-write, ``lk_cbcache`` for a fill, and ``maint_rsp_o`` for scrub, march and raw
reads. A column of a degraded line is decoded with its inline slot, which ``lk_cbcache`` returns in the
cycle that the data enters the decoder. ``rd_done_o`` of the datapath (``rd_done_i`` of ``lk_sched``)
reports every decoded read with its entry and uncorrectable flag.

A host read holds a return-pool slot from its column issue, and the scheduler issues a host read or a
forward only while it holds a pool credit. A host read whose first decode is uncorrectable does not write
the pool. It gives its pool credit back and is issued again from the same queue entry with
``col_info_o.retry`` set. The second result is returned as it is, with SLVERR when it is uncorrectable. The
read phase of a partial write is repeated once in the same way, and only a second uncorrectable result
makes the merged line poisoned.

``maint_rsp_o`` carries the result of every maintenance and raw read, and exactly one response per scrub.
The scrub response is sent with the decode after which the scrub reads no more: a clean or corrected line,
or the second uncorrectable read. It carries the decoded line and the status of both words. A corrected
line is written back later, and ``lk_ras`` may send its next scrub before that write issues.

Every decode with a corrected or uncorrectable word raises exactly one event on ``ecc_event_o``, one cycle
after the decode, whatever the request kind and for both reads of a retried request. The event reports the
worse word: word 0 if it is uncorrectable, else word 1 if it is uncorrectable, else word 0 if it was
corrected, else word 1. Its kind is ``EVT_CE`` when that word was corrected, ``EVT_POISON`` when it is
uncorrectable with a syndrome equal to the enabled rows of its profile (the poison signature), and
``EVT_UE`` otherwise. The event also carries the request kind, the line address, the profile and the
syndrome of the reported word.

The return pool keeps one list per port. A port's beats leave in the order in which they were written
into the pool, which is decode order for reads, with each forward placed at its issue. ``rsp_avail_o[p]``
is set in the cycle after a write to the list of port p and stays set while the list holds a beat that has
not been popped. The pool slot and the scheduler's pool credit are released at the pop.

Hazards and completion
~~~~~~~~~~~~~~~~~~~~~~

On entry, the line address is compared with every valid entry, and the new entry is resolved against the
youngest older entry of the same line only. A host read behind a host write of the full line is answered
from the WDS by a forward and never reaches DRAM, unless that write is the urgent head in the read's
handshake cycle (see Read and write direction). Any other request waits until that entry completes. A
write or read-modify-write entry completes when its WR issues, and a host read completes when its data
has decoded without an uncorrectable error or on its second attempt. A scrub that found nothing to
correct completes when it decides not to write.

Each line keeps a tail entry, and a forwarded read never becomes the tail, so a later read of the line
forwards from the same write and a later write waits for that write. A new entry is compared in the cycle
after its handshake, and an entry that completes in that cycle neither holds it back nor forwards to it. A
host read whose full write is picked (its WR on ``col_cmd_o`` one cycle later) in the read's handshake cycle
or in the cycle after therefore goes to DRAM after the write, which returns the same data. A full write
picked later forwards to the read. Maintenance write data is written into the merge buffer in the cycle the
request is accepted, so maintenance writes are ready at enqueue, and only host writes wait for
``buf_ready``. A read that waits for an urgent full write becomes the tail, and later reads of the line wait
for it.

A scrub whose read is uncorrectable is read once more. When the second read is also uncorrectable the
scrub completes without writing, because a later read returns SLVERR anyway and a transient fault must not
become permanent. The read phase of a partial write or a migration is also repeated once, and after a
second uncorrectable result the line is written poisoned.

Pick
~~~~

``lk_timing`` registers its status in cycle n for a command placed on the command registers in cycle n + 1,
counting every command up to cycle n - 1, and the scheduler masks conflicts with its own command of cycle
n.

Auxiliary row commands from ``lk_refresh``, ``lk_power`` and the timing apply pass through a one-entry
stage, so that ``aux_valid_i`` and ``aux_i`` reach no pick logic in the cycle in which they arrive. A
request presented in cycle n is taken when the stage is empty and the request does not clash with the
commands in the output registers in cycle n, and ``aux_ready_o`` is high in cycle n + 1 for exactly the
requests taken in cycle n. A request presented while ``aux_ready_o`` is high is never taken. The staged
command takes the row slot ahead of the scheduler's own row command in the first cycle in which it clashes
with neither output register and ``tim_status_t`` allows it. This is normally cycle n + 1, so the command
reaches ``row_cmd_o`` in cycle n + 2, one cycle later than a command of the scheduler's own pick. While a
command is staged, the scheduler issues no row command of its own, no column command to its bank, and for
a command that needs the whole slot (PREA, REFAB, PDE, PDX, SRE, SRX) no column command at all. Such a
command is taken only in a cycle without a command in either output register. When its requester also
blocks every bank and keeps ``hold_i`` low in cycle n, a REFAB, PDE, PDX, SRE or SRX reaches ``row_cmd_o``
in exactly cycle n + 2, because no command of the scheduler can then clash with it.

``hold_i`` is registered too. While ``hold_i`` is high in cycle n, nothing issues in cycle n + 2 and a
staged command stays in the stage, but the commands picked in cycle n still reach the output registers in
cycle n + 1. A holder that waits for the command pipe to drain must therefore look at it from the second
cycle of the hold.

The column pick has two levels. The first registers, for each of the 16 groups, the first entry in pick
order whose row is open and whose bank will meet its timing in the cycle that the command would issue, as
the early readiness of ``lk_timing`` tells. Pick order is age, except that urgent maintenance reads (see
Maintenance cap) come before every other entry and among themselves by age. The order matrix is formed from
registers in one gate level, so it costs the loop no depth. The one-cycle loop picks the first of those 16
candidates, masking the candidates that the column commands of this cycle and the one before make illegal and any bank that a row
command closes in this cycle, and it rechecks the winner against the status. A command therefore issues in
the first cycle in which its timing allows it. The row pick is built the same way per SID. A column
command carries auto-precharge when no other queued entry hits its row.

A row is opened or precharged only for an entry that could take its column command in the current direction:
resolved, waiting on no other entry, not held back by an urgent older entry of its bank, and for a write
holding its data and owing no forward. An entry that waits on an older entry of its line therefore never
opens a row that it cannot use, which would cost an ACT and a PRE and could keep two such entries of one
bank closing each other's rows. An open bank is not precharged for a miss while one of its entries could
take its column command in the cycle before, so a queued hit keeps its row.

Read and write direction
~~~~~~~~~~~~~~~~~~~~~~~~

The scheduler is in read mode or in write mode. Read mode issues reads only. Write mode issues writes and
the reads that may go in either direction, which are check-column fills and the read phases of partial
writes, scrubs and migrations. A write counts as issuable when its entry is resolved, waits on no other
entry, has finished any read phase, and for a host write holds its data and owes no forward. The oldest entry
is urgent once its age reaches ``AGE_CAP``, whatever its kind, unless its next column waits for its check
column (see Check-column traffic), in which case an entry stands in for it as the urgent entry. Younger
entries of the urgent entry's bank take no row or column command until it has issued. Maintenance entries
have a shorter cap of their own as well (see Maintenance cap).

A host read whose handshake comes while a full write of its line is the urgent head is not forwarded. It
waits for the WR and then reads DRAM, so the write owes only the forwards that it took before, and once
they have issued it turns the scheduler to writes by rule 1.

The direction follows these rules in order:

#. An urgent write, an issuable write that a read waits on, or an issuable maintenance write past its cap
   while every migration entry waits on a write, turns the scheduler to writes, and it stays on writes
   while such a write remains. While an urgent read waits as well, this rule holds for the first 32 of the
   cycles in which both wait, and rule 2 then holds for the next 224. The count restarts once no urgent
   read waits.
#. Otherwise an urgent read, or an issuable plain maintenance read past its cap, turns it to reads.
#. Otherwise it turns to writes when no plain read can issue or when the issuable host writes and
   maintenance writes past their cap reach ``WR_HIGH``, and back to reads when no write can issue, or when
   a plain read can issue and those writes have fallen to ``WR_LOW``.

A plain read is a host, maintenance or raw read. A write is waited on by a read when an entry that starts
with a read (a host, maintenance or raw read, a fill, or a partial write, scrub or migration) was queued
directly behind it. A write that only other writes wait on is left to the watermarks and the age cap, and a
write held back by an urgent older entry of its own bank forces no turn.

The direction turns in the third cycle after the waiting read's handshake, or in the cycle after the write
becomes issuable, whichever is later, and the pick takes only write-mode candidates from the cycle after the
turn. Counted from the later of those two events, at most four plain reads issue before the turn, leaving
out those that issue while an urgent read holds the scheduler on reads. The scheduler testbench checks this count for every
forcing write, and restarts it when the write stops being issuable (for example while its bank is
refreshed).

Maintenance cap
~~~~~~~~~~~~~~~

Scrubs, migrations, maintenance reads and writes, and the raw reads and writes of the march engine are
maintenance entries. Besides ``AGE_CAP``, which applies to every entry as the backstop, a maintenance entry
has the cap ``MAINT_CFG.AGE_CAP`` (32 cycles at reset), counted from its entry into the queue.

A maintenance read, or the read phase of a scrub or migration, that can issue and has passed the cap is
urgent. It comes first in both pick levels, and younger entries of its bank take no row or column command
until it has issued, as entries behind an urgent head do. Older entries of its bank are not held back, so
the entry of its line that it may wait on still proceeds. An urgent plain maintenance read also turns the
scheduler to reads (rule 2).

A maintenance write past the cap counts toward ``WR_HIGH`` and ``WR_LOW``. It forces the turn to writes
(rule 1) once every migration entry in the queue waits on a write, its own or that of an older entry of
its line such as a scrub. The migration lines in flight therefore read under urgency and are then written
by one turn, instead of one turn per line at the host cap. With no migration queued, an aged scrub or
maintenance write forces the turn on its own.

A retried read repeats from its own entry, which keeps its age and its place, so it never needs a free
entry, and no march or migration traffic can keep it out of the queue. Like any younger entry it can wait
for an urgent maintenance read of its bank.

Counted in the cycles in which it can issue, its bank is not refreshed, blocked or held, and no older urgent
entry holds its bank back, a maintenance read issues within ``MAINT_CFG.AGE_CAP`` + 64 cycles of entering
the queue, and 64 more each time an older entry of its bank closes the row that it has opened. The 64
cycles cover the older hits of its bank, a PRE after tRAS, tRP, tRCD, the four-activate window, and the
three cycles in which the urgency reaches the registered candidates. Once every migration of a batch waits
on its write, at most four plain reads issue before the last of those writes. The scheduler testbench
checks both under saturating host reads to uniform addresses, the first without the 64 cycles per closed
row: it fails a maintenance read that waits more than ``MAINT_CFG.AGE_CAP`` + 64 cycles, counted as above
with eight cycles of slack on when an older entry turns urgent.

Check-column traffic
~~~~~~~~~~~~~~~~~~~~

An entry of a degraded line arrives with the ``ccol`` reference that the lookup in ``lk_cbcache`` gave it,
and the scheduler keeps its ``pinned`` bit and line in the entry. The rest of the reference travels in
the payload RAM and comes back on ``col_info_o.ccol`` with every column command and forward of the entry.

A pinned entry takes a reading column (a read, or the read phase of a partial write, scrub or
migration) only while ``ccol_read_ok_i`` of its line is high, and a writing column only while
``ccol_write_ok_i`` is high. Each entry registers the two flags of its line, and the first pick level
applies them with the rest of the readiness, so the one-cycle loop is unchanged. An entry whose flag is low is neither ready nor issuable, so it asks for no row, forces no
turn and counts toward no watermark. ``write_ok`` stays high while the line is pinned, and ``read_ok``
rises no earlier than 3 cycles after the fill's column command, so the late sample only delays an issue.
When ``read_ok`` falls because a fill is repeated, a read can still issue from the older sample. The
datapath then reports it with ``rd_done_i.held`` set, and the entry returns to its read phase without
using its retry. The decode is not counted, its ``ue`` and ``ce`` flags are ignored, and a host read gives
its pool credit back in that cycle, so the datapath must not write the return pool for it.

An entry that held a pin reports its line on ``ccol_unpin_valid_o`` and ``ccol_unpin_line_o`` once, when
it completes. Slot 0 carries the entries that complete by a column command or a forward, and slot 1 those
that complete at a decode. One entry of each kind can complete per cycle, and an assertion checks that no
more than two pinned entries depart together. The datapath delays the releases by the slot-access depth
before ``lk_cbcache`` sees them.

Fills (``REQ_CB_FILL``) and writebacks (``REQ_CB_WB``) enter the 4 reserved entries, and beyond them
the host entries that they borrow. A fill is read again
once after an uncorrectable decode, with ``col_info_o.retry`` set, may issue in either direction and
completes at its final decode. A writeback is a write and completes at its WR. The same-line rules of
`Hazards and completion`_ order the fills and writebacks of one column by its address. A fill behind a
writeback waits for the WR and forces the turn to writes, and a writeback behind a fill waits for the
fill's final decode. A read that waits for ``read_ok`` is not waiting on an entry, so it forces nothing.

The oldest entry does not become urgent while the flag that its next column needs is low. Its urgency
would stop the fills queued in its bank, and once those fills hold all 4 reserved entries, the fill that
the oldest entry waits for could never enter. The oldest fill or writeback that still needs its column
stands in for it instead, from the cycle after the oldest entry passes ``AGE_CAP``. Each cycle the stand-in
moves on to the entry that it waits on, if any, so the urgent entry never waits on a younger entry of its
own bank that it holds back, and it stays the stand-in until it leaves the queue. A stand-in that waits, or
that an urgent maintenance read of its bank holds back, is not urgent. Only entries younger than the
urgent entry are held back in its bank.

The cycles below are counted from the scheduler's ports, with the column command on ``col_cmd_o`` in
cycle t.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - Pinned read on ``col_cmd_o``
     - t, only if ``ccol_read_ok_i`` of its line was high in t - 3
   * - Pinned write on ``col_cmd_o``
     - t, only if ``ccol_write_ok_i`` of its line was high in t - 3
   * - ACT or PRE for a pinned entry on ``row_cmd_o``
     - t, only if the flag that its next column needs was high in t - 3
   * - Earliest pinned read after its fill's RD in cycle f
     - f + 6
   * - Release of an entry that completes by a column command or forward
     - t, on slot 0
   * - Release of an entry that completes at ``rd_done_valid_i`` in cycle r
     - r + 1, on slot 1
   * - Earliest repeat of a read answered with ``held`` in cycle r
     - r + 3
   * - Fill or writeback presented from cycle c, with fewer than 4 queued
     - taken by c + 1, or in c + 2 when aged maintenance takes c + 1

Because host requests and borrowed entries together are limited to 52 entries and maintenance to 8, a
fill always finds one of its 4 reserved entries free once the fills ahead of it complete, even while every
host entry waits for that fill.

Timing
~~~~~~

``lk_timing`` sees every command at issue and registers, for the next cycle, which banks may take ACT, PRE,
RD, WR and REFpb, and whether PREA, REFab, PDE, PDX, SRE and SRX may issue. Its readiness is computed from
the counters' next state, so commands in consecutive cycles see each other. It also registers the early
readiness (``early_o``), which tells which banks may take ACT, PRE, RD and WR one cycle later than the
status does. It cannot see the command of the next cycle, so it assumes each command that could issue then
and free another: PDX, SRX, ACT and a precharge free commands in the cycle after them when tXP, tXS, tRCD,
tRAS or tRP is 1 or 2. Only the first pick level uses it, and the pick's masks and recheck of the status
cover the waits that the next two cycles' commands add.

Refresh
~~~~~~~

``lk_refresh`` requests REFpb, REFab and the precharges that they need as auxiliary row commands, and it
masks new ACTs and column commands to the banks that it is about to refresh (``block_bank_o``).

The requests of ``lk_refresh``, ``lk_power`` and the timing apply, ``hold_i`` and ``block_bank_i`` are
driven from flops of those units through the PC's priority mux (power, then refresh, then the timing
apply), so no path runs from the queue state to the scheduler's input stage within one cycle. The PC
registers which unit it presented, and ``aux_ready_o`` in cycle n + 1 answers that unit's request of
cycle n, whatever the unit presents in cycle n + 1. From the answer until a taken command is on
``row_cmd_o`` (for a PRE, or until its bank is closed), ``lk_refresh`` keeps its next request off that
command's bank, off its whole SID for a REFPB, and off every bank for a PREA or REFAB. A staged command
still leaves its bank ready in ``tim_status_t``, and a second request to it would wait in the stage for
tRFCpb. A request to another SID can be presented in the cycle of the answer, so refresh commands still
reach the stage every other cycle.

Each bank has an owed count (0 to 15). An accumulator adds 64 x R in every cycle outside self-refresh,
and each time it reaches tREFI it drops by tREFI and deals one refresh to the next bank in turn (0, 1, and
so on to 63, then 0 again). Every bank is therefore dealt one refresh per tREFI / R cycles, and each dealt
refresh adds one to its owed count. A REFPB to the bank, and every REFAB, pays one owed refresh. Clearing
``REFRESH_CFG.ENABLE`` clears the counts and the accumulator. Bank b is dealt a refresh each time the
growth of the interface chapter's debt passes a whole number plus (b + 1) / 64. A bank that comes to owe 8
therefore has a debt between 7 and 8, and the debt never exceeds the owed count plus one, so the PC meets
the limit of 9 by treating a bank that owes 8 as urgent.

When ``REFRESH_CFG.ALL_BANK`` is set, every count is raised to the highest count of any bank, but to no
more than 7. A bank that is urgent at the switch keeps its 8 and calls for the PREA and REFAB at once. Had
every bank been raised to 8, the next refresh dealt, which follows within tREFI / (64 x R) cycles, would
have left a bank owing 9 before the REFAB could issue. The search over the 64 counts has a pipeline stage
of its own, so it uses the highest count of the cycle before. A refresh dealt in that cycle can leave its
bank one above the others, which the round-robin dealing produces anyway, and a REFPB paid in that cycle
can raise the other banks one count too high, which costs one more REFAB before the PC is idle. Neither
lets a bank's count fall below what the bank owes.

In per-bank mode a bank is blocked when any of these holds:

* it owes 8 (urgent),
* a pull-in for a PHY update or timing apply runs and the bank owes at least the pull-in level,
* it owes at least one and no queued entry uses it (idle-bank refresh), unless idle-bank refresh is
  held back after a power-down or self-refresh entry (see below).

A bank that has been blocked for two cycles is precharged if open and refreshed once closed. Among the
banks whose timing allows the command, urgent banks go first, then the other banks that a pull-in blocks,
then idle banks, and within each class the lowest bank number wins. A bank that the row command of the
current cycle touches, and the SID of a REFPB issued in the current cycle, are skipped for that cycle. In
all-bank mode every bank is blocked when a bank is urgent, when a pull-in for a PHY update or timing apply
runs and a bank owes at least the pull-in level, or when every bank owes at least one and the queue holds
no entry. The PC then issues PREA if a bank is open, and REFAB once all are closed.

The pull-in level is 6 - n, where n is the number of multiples m x tREFI (m = 1 to 6) that fit in
4 x (``PHY_UPD_MAX`` + 256) cycles, so it is 4 with the default tREFI. ``credit_ok_o`` is set while no bank
will owe more than the level in the next cycle. The level is taken at the 4x rate, so the credit covers
``PHY_UPD_MAX`` + 256 cycles whatever ``temp_i`` does meanwhile.

``need_o`` asks ``lk_power`` to keep the PC awake. It is set while the credit is short, and also, while
refresh may issue, whenever a refresh is owed (in all-bank mode, when every bank owes one). A powered-down
PC is therefore woken only by the credit, and an active PC starts a power-down or self-refresh entry only
when it owes nothing.

A PDE or SRE on the row slot starts a hold-back of idle-bank refresh. While it lasts, no bank is blocked
for idle-bank refresh in a cycle in which any queued entry uses a bank. It ends when the queue empties
after holding an entry, or after 256 such cycles. A request that wakes the PC therefore never waits for
the refreshes that built up in power-down or during tXS, which would otherwise take the row slot from
its ACT one cycle at a time. At most one refresh request that was already registered can still issue.
Urgent and pulled-in refreshes are not held back.

PHY update, timing apply and init
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``lk_phy_if`` runs the init sequence on its own slots while ``hold_o`` keeps the scheduler silent. A
PHY-update request and a timing-apply quiesce are handled the same way: if ``credit_ok_o`` is clear,
``lk_phy_if`` raises ``pull_in_o`` until it is set. It then holds the scheduler, waits until the command
pipe is empty and every read in flight has returned, and acknowledges. A PHY-update request that drops
before the acknowledge is abandoned in any phase, and once the scheduler is held it stays held until the
pipe is empty and the reads in flight have returned.

A timing apply (``timing_apply_req_i``) that arrives before the init sequence starts loads the shadow set
at once. Otherwise the PC waits for a safe point, at which every bank is precharged, every timer of
``lk_timing`` has expired, no read is in flight and the PC is active. It then quiesces, loads the shadow set
while the scheduler is held, and raises ``timing_apply_ack_o`` in the load cycle. The scheduler stays held
in that cycle, and because it registers ``hold_i``, nothing issues in the two cycles after it. If no safe
point comes within 1,023 cycles after the init sequence ends, the PC blocks every bank, issues PREA once the
reads in flight have returned, and quiesces as above. While an apply is pending, idle-bank refresh and
power-down entry stop, so only urgent and pulled-in refreshes are issued.

The new set reaches ``lk_timing`` in the cycle after the load. An expired timer does not tell how long ago
its command issued, so a command under a set that lengthens a spacing could follow an older command too
soon. ``lk_timing`` therefore holds every command until the largest growth of any spacing has passed since
the new set arrived, and for at least five cycles. A REFPB whose tRFCpb has just expired at the safe
point is then followed by an ACT to its bank no sooner than the new tRFCpb. Every rule of the interface
chapter holds between commands on both sides of the apply, under the old and the new set.

Power-down and self-refresh
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``lk_power`` counts the cycles since the PC last held a request: the count is cleared while the queue,
intake, write-data store or read path holds anything, before the init sequence ends and while a timing
apply is pending. Refresh does not clear it, because a PC that leaves power-down every 4 tREFI to refresh
would otherwise never reach the default ``SR_IDLE`` of 8,192 cycles.

An entry starts once the count has reached ``PD_IDLE`` and the PC is quiet: no host or maintenance request
arriving, no refresh owed or needed, no pull-in for a PHY update. The PC issues PREA if a bank is open and
then PDE. When the count reaches ``SR_IDLE``, a PC in power-down issues PDX, waits tXP and enters
self-refresh the same way with SRE, carrying what it owes. ``block_o`` holds the queue from the start of an
entry until two cycles before the PC is active again. The scheduler registers ``hold_i``, so its first
command after the wake can then issue as soon as tXP or tXS allows it, or one cycle later when tXP or tXS
is 1, and ``lk_timing`` still holds every command until then. A request that arrives before PDE or SRE is
presented cancels the entry. ``lk_power``
registers the cancel, so a request that arrives in the cycle in which PREA, PDE or SRE is presented does not
withdraw it. The unit leaves the entry only in a cycle in which it presents nothing, after the answer to its
last request, so a command that the scheduler took is always followed through.

Self-refresh also needs clean check columns. ``lk_power`` counts ``SR_IDLE`` as reached only while the
check-column cache reports ``flush_done_o`` and ``idle_o`` high, and an entry towards SRE is cancelled when
either falls. A PC that has been idle for ``CCOL_IDLE`` cycles raises ``flush_i`` of its cache and keeps
it up until a host or maintenance request arrives. The flush's own writebacks clear the idle count, so
SRE follows the last writeback by at least ``SR_IDLE`` cycles.

The PC leaves power-down when a request arrives, the refresh credit runs short, a refresh is urgent, a pull-in
is asked for or a timing apply is pending. PDX is issued at least tXP after PDE, and the PC is active tXP
after PDX. ``lk_power`` presents PDX or SRX in the last cycle of its own count of tXP or ``T_CKESR`` once
``tim_status_t`` allows it, so that the command reaches ``row_cmd_o`` one cycle after the earliest cycle that
its spacing allows. After a refresh exit the idle count is still past ``PD_IDLE``, so the PC enters power-down
again as soon as nothing is owed. In self-refresh the owed counts do not change, and the PC leaves only for a
request or a timing apply: SRX at least ``T_CKESR`` after SRE, then tXS.

A PHY update that finds the credit in hand skips the pull-in, so ``lk_phy_if`` holds and acknowledges
without waking the PC. A PC in power-down or self-refresh stays there through the update, and a request
that arrives meanwhile waits for the release before PDX or SRX.

Codec
-----

``lk_ols_codec`` has one encoder and one decoder, each two pipeline stages and one 512-bit column (two
256-bit words) per cycle. The H-matrix is a constant table. ``codec_mode_e`` selects ordinary data
(``CODEC_DATA``), the check-column format (``CODEC_CCOL``) or a raw pass-through for the march engine
(``CODEC_RAW``). ``enc_slot_o`` and ``dec_slot_i`` carry the compacted inline rows of each word, packed
from bit 0, zero above the slot class size.

RAS unit
--------

``lk_ras`` takes the ECC events of every PC (``ecc_event_o``), counts them, keeps the error log and runs
one patrol scrubber per PC. The registers, the order in which events enter the log and the scrub timing
that software sees are given in the register chapter.

The maintenance port of each PC is shared by the defect unit, the migrator and the scrub side of that PC
(patrol scrubber and suspect table). A request that was presented and not taken keeps the port, with its
fields unchanged, until the PC takes it. Otherwise a defect request for the PC goes first, and the
migrator and the scrub side take turns when both wait. A scrubber has at most one scrub outstanding. It
counts the scrub as returned when the PC sends the scrub response with its tag (see Read return), and only
then can it present the next one. The data of the scrub response is not used yet.

Persistent errors are found by ``lk_ras_suspect``, which keeps a suspect table per PC and watches the
same ECC events and maintenance responses. Its targeted scrubs and verify reads take the scrub side of the
maintenance port in turn with the patrol scrubber, so the defect unit keeps its priority and a waiting
patrol scrub lets at most one targeted request pass. The scrub side has one request outstanding at a time
(see Maintenance slots).

The suspect table picks the oldest eligible entry in one cycle and starts it in the next, so the search
ends in a flop and the replacement search of the same cycle sees only flops. The entry that is about to
start is spared by the replacement like the one in service, and a pick whose entry was replaced in the
pick cycle does not start. A verify read's profile comes from its ECC event, which the PC raises one cycle
after the decode and the table registers once more. The table waits at most ``EVENT_WAIT`` = 16 cycles
after the verify response for that event, and then drops the suspect, which its next corrected error
brings back. The failing positions of a persistent word are found
by walking its 256 data bits and 32 sideband rows one per cycle against the verify syndrome and the
profile mask. The walk takes about 290 cycles and avoids a second copy of the decoder's vote logic. The
table, rate and outcome rules are given in the register chapter (RAS window, Persistent errors).

Records go to ``lk_defect`` round-robin over the PCs. A presented record stays unchanged until it is
taken. The defect unit appends it to the region's erasure list and decides from the region's current mask
whether the region must be solved again.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Description
   * - ``persist_valid_o``
     - out
     - A record is presented.
   * - ``persist_ready_i``
     - in
     - The defect unit takes the record in this cycle.
   * - ``persist_pc_o``
     - out
     - PC of the word.
   * - ``persist_region_o``
     - out
     - Region of the word.
   * - ``persist_record_o``
     - out
     - Erasure record (``erasure_rec_t``): word offset in the region, count and the lowest 4 positions.

``lk_ras`` counts each record in ``PERSIST_COUNT`` when it is found, and holds it until ``lk_defect``
takes it.

Maintenance slots
~~~~~~~~~~~~~~~~~

Bits 5 to 3 of a maintenance tag name the requester, so that every response and every migration
completion finds its owner. Each of the eight slot numbers belongs to exactly one requester. The PC
ignores the requested ``buf_idx`` and binds the lowest free merge-buffer index itself, so the slot number
only names the request.

.. list-table::
   :header-rows: 1

   * - Slot
     - Requester
     - Requests outstanding
     - Tag bits 2 to 0
   * - 0 to 5
     - One migration line each
     - 1 per slot, up to its WR
     - Line number, bits 2 to 0
   * - 6
     - Defect unit (march, fill, list transfers)
     - Any number
     - Sequence
   * - 7
     - Scrub side: patrol scrub, targeted scrub and verify read
     - 1, up to its response
     - 0 for a patrol scrub, 1 for the suspect table, then a 2-bit sequence

The scrub side of each PC presents a request only when its previous one, patrol or targeted, has had its
response, so slot 7 names exactly one request at any time and its response is matched on kind and the
whole tag. A migration line takes the lowest of slots 0 to 5 that no line in flight holds and frees it
when its WR issues, so no two lines share a number. A retried read takes neither a slot nor a
maintenance entry, because the scheduler repeats it from its own entry. No march or migration traffic can
therefore keep a retry out of the queue.

The defect unit never runs its maintenance traffic beside a migration, because the register chapter
refuses the commands that start it while a migration runs and the unit takes no record until the
release. During a migration the six lines and the scrub side therefore hold at most one entry each of
the 8 maintenance entries of ``lk_sched``, except that a scrub that corrected its line keeps its entry
until its write-back issues, after its response. A following scrub can then find every entry taken, and the PC
holds it at its port until an entry completes. No maintenance entry needs the port to complete, so the
wait is bounded.

Online migration
~~~~~~~~~~~~~~~~

``lk_ras_migrate`` takes one migration order at a time from ``lk_defect`` (PC, region, old and new region
table entry) and walks the region's 16,384 lines in index order. Each line is one ``REQ_MIGRATE`` request,
a read-modify-write entry that decodes under ``profile`` (the old profile) and writes under
``new_profile``. The scheduler repeats an uncorrectable read once from the same entry and writes the line
poisoned only after the second uncorrectable read, as for a partial write. Every decode raises its ECC
event, so migration reads are counted and logged like any other read. At most 6 lines are in flight, each
in one of slots 0 to 5. The walk, pacing and register rules are given in the register chapter (RAS window,
Online migration).

The walk goes in batches of lines that share a DRAM row. Bits 3 to 0 of a line's index in the region are
its column, so the 16 lines of one row of one bank are consecutive, and each row is cut into batches of 6,
6 and 4 lines. A batch starts only when every line of the one before has issued its write, and its lines
are then presented back to back. Its reads are therefore row hits in one bank, and its writes wait together
for one turn to writes, which the scheduler gives once every migration entry waits on its write.
Because the walk stays in index order, the pointer compare of the binding below is unchanged.

``MIGRATE_PACE`` spaces the due cycles of the batches, not the lines. The migrator keeps a signed lead
of MIGR_LEAD_W (29) bits, which is the due cycle of the next batch less the current cycle. The lead
drops by one every cycle and saturates at its most negative value, and the pace is added in the cycle
in which a batch's first line is first presented. A batch can start when the lead is zero or less, or
when the migrating PC reports ``sched_host_empty_o`` (below), and in either case only once the previous
batch has drained. A batch that load has delayed leaves the lead negative, so the batches after it are
already due and the walk catches up, and a PC without host requests takes the batches as fast as it
writes them. The lead is widest when batches start early on an idle PC, and 29 bits hold 3,072 times
the largest pace.

``lk_ras`` drives ``migr_i`` of the migrating PC with the region, the number of lines that the PC has
accepted (``next_line``, 16,384 after the last), the new profile and the new slot. The PC reports back
four things:

.. list-table::
   :header-rows: 1

   * - Signal
     - Description
   * - ``migr_done_o``, ``migr_done_tag_o``, ``migr_done_poison_o``
     - The WR of a migration entry issues, with its tag and whether it writes the line poisoned. This is the
       entry's completion and frees its slot.
   * - ``migr_settled_o``
     - High once the region table of the migrating region has been written after the last line was
       accepted and every host request that read the table before that write has left the host intake.
   * - ``sched_host_empty_o``
     - Registered. High while the count of host requests that have entered ``lk_sched``, less the host
       credits that ``lk_sched`` has returned (``host_free_o``), is zero. A credit that the scheduler keeps
       back for a check-column loan keeps the count above zero until it is returned.

A host request of the region is bound in ``lk_pc_host_in`` as it leaves the input queue for the scheduler
or for its check-column lookup. It takes the new profile and slot, and looks up the new check column, when
its line is below ``next_line`` or when the PC accepts the line's migration entry in that same cycle, and
the table entry otherwise. Because the input queue is in order and one entry enters ``lk_sched`` per cycle,
every new-bound request of a line enters the queue after the line's migration entry and every old-bound one
before it. A request that waits in the lookup register under the old profile holds the migration entry of
its line at the maintenance port (``migr_hold_o``), so that it still enters first.

The table switch is sent to ``lk_defect`` in the cycle after the last line is accepted, and ``lk_defect``
writes the new entry into both copies of the PC's region table. The release is sent in the cycle after no
line is in flight and ``migr_settled_o`` is high. By then every old-bound entry has completed, because a
migration entry waits for every older entry of its line and completes after them, and no new old-bound
entry can appear, because every request still in the host intake read the new table entry or is bound by
``migr_i``, which stays active through the release. ``lk_defect`` then returns the old slot to its pool.

Scrubs, targeted scrubs and verify reads take their profile from the maintenance copy of the region
table, which holds the old entry until the switch. ``lk_ras`` therefore holds back any of them whose line
the PC has already accepted for migration, until the release.

March engine
~~~~~~~~~~~~

``lk_defect_march`` tests one region of one PC with raw column requests (``REQ_RAW_WR`` and
``REQ_RAW_RD``, which bypass the codec) on the maintenance port, and it sends one erasure record for every
word that failed. It sits inside ``lk_defect``, drives that unit's maintenance request and response ports,
and writes its records straight into the list store. Software runs it through the defect window (see the
register chapter, March test). The march address of a column is its line address inside the region,
``{row[3:0], sid, bg, ba, col}``, so up means ascending line address.

A test runs the programmed elements in order and then the erasure scan. An element has a direction and 1 to
6 operations among w0, w1, r0 and r1. A write of 0 stores the 64-bit background repeated over the 512 data
bits and the 64 sideband bits, a write of 1 stores its inverse, and a read expects the same values. The
scan is one more element, up, with w0, r0, w1 and r1. With no programmed element the test is the scan
alone.

.. list-table:: Configuration (``march_cfg_t``)
   :header-rows: 1

   * - Field
     - Meaning
   * - ``num_elements``
     - Programmed elements, 0 to 8
   * - ``elements[e].dir``
     - ``DIR_UP`` or ``DIR_DOWN``
   * - ``elements[e].num_ops``
     - Operations of the element, 1 to 6
   * - ``elements[e].ops[k]``
     - Operation k (``OP_W0``, ``OP_W1``, ``OP_R0``, ``OP_R1``), applied first for k = 0
   * - ``background``
     - The 64-bit pattern written as 0
   * - ``last_block``
     - Last block of 16 columns tested, 1023 for the whole region

The region is cut into blocks of 16 consecutive columns, which are one row of one bank. An element visits
the blocks in its direction. Inside a block it applies its first operation to the 16 columns, in the same
direction, then its second operation to the same columns, and so on. Consecutive requests therefore go to
different lines, and the read of a column comes 16 requests after the write that it must wait for. The
scheduler keeps the order of requests to one line, so every column sees the operations of each element in
their programmed order, an element finishes a block before it touches the next, and it finishes the region
before the next element starts. The test is thus the programmed march on a memory whose words are blocks
of 16 columns. Stuck-at and transition faults are found as the programmed march finds them. Coupling
between cells of different blocks is covered as by the programmed march, and coupling between cells of one
block only as coupling inside a word is, through the choice of background.

Each read is compared with its expected value, and the differing bits are the failing positions of the two
words of the column (see the ECC chapter, Erasure records). The failures of the programmed elements are
ORed into a store of 256 failing columns, whose tags are compared in flops and whose bits sit in a 256 x
576 RAM. The result of the scan's r0 waits in a RAM until the r1 of the same column returns. The
two scan reads and the store entry of the column are then merged, and one encoder per word finds the count
(saturating at 7) and the lowest 4 positions in four pipeline stages. Each scanned column takes the entry
of its low 5 column bits in a 32-column record buffer, and the buffer sends its records in column order,
one per cycle, so records leave in ascending word offset order whatever the order of the responses. The
engine holds back a scan r1 while 32 scanned columns wait in the buffer.

When more than 256 columns fail in the programmed elements, ``overflow_o`` is set and further failures
that only the programmed elements see are not recorded. Failures that the scan sees are always recorded.
A region that sets ``overflow_o`` has more failing words than the list holds, so it must be treated as
overflowed.

The engine takes only ``REQ_RAW_RD`` responses of the tested PC whose tag carries ``DEFECT_SLOT``.
The scheduler can issue reads of different lines out of request order (after a refresh or a bank
conflict), so the engine accepts responses to different lines in any order, inside one block as well. Only
the responses to one line must return in request order. The engine places each response by its address. A
read is kept in the read slot of its low 5 column bits, and a read waits while an older read holds its
slot, so at most 32 reads are outstanding and no two of them share a slot. An assertion checks that every
response finds a read of its own address in that slot. The scan's r0 results are held by the low 5
column bits as well (a 32 x 576 RAM), because the r0 of the next block can return before the r1 of this
block. A request carries the tag ``{DEFECT_SLOT, sequence}`` and ``buf_idx`` = 38, and it stays on the
port unchanged until it is taken. The sequence bits are not used to place responses.

A test issues 16,384 x (N + 4) requests for a region, where N is the number of programmed operations per
column. With an always-ready port and a response latency of 24 cycles, March C- (N = 10) and the scan take
229,435 cycles (478 us at 480 MHz) with a request in every cycle, and the scan alone 65,573 cycles. With a
latency of 64 cycles the read slots limit March C- to 0.78 requests per cycle, because a read waits for the
read 32 columns before it. In the controller the rate is set by the PC, which holds at most 8 maintenance
entries.

.. list-table:: Ports of ``lk_defect_march``
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``cfg_i``
     - in
     - ``march_cfg_t``
     - Configuration, taken at start
   * - ``pc_i``, ``region_i``
     - in
     - ``PC_W``, ``region_t``
     - PC and region under test, taken at start
   * - ``start_i``
     - in
     - 1
     - Starts a test, only while ``busy_o`` is low
   * - ``busy_o``
     - out
     - 1
     - High from the cycle after start until the last record has left
   * - ``done_o``
     - out
     - 1
     - One-cycle pulse when the test ends
   * - ``overflow_o``
     - out
     - 1
     - The failing-column store was full, valid after ``done_o``
   * - ``fail_words_o``
     - out
     - 16
     - Records sent in the test
   * - ``cycles_o``
     - out
     - 32
     - Cycles from start to the end of the test
   * - ``maint_req_valid_o``, ``maint_req_pc_o``, ``maint_req_o``, ``maint_wdata_o``
     - out
     - ``sched_req_t``, ``maint_wdata_t``
     - Raw request and write line
   * - ``maint_req_ready_i``
     - in
     - 1
     - The request is taken
   * - ``maint_rsp_valid_i``, ``maint_rsp_i``
     - in
     - ``NUM_PCS`` x ``maint_rsp_t``
     - Maintenance responses of every PC
   * - ``rec_valid_o``, ``rec_o``
     - out
     - ``erasure_rec_t``
     - One record per cycle at most, in ascending word offset order

Row-selection engine
~~~~~~~~~~~~~~~~~~~~

``lk_defect`` selects the rows of one region at a time from the region's erasure list, following the rule
of the ECC chapter (Row selection). The lists of all regions are kept in the carve-out (ECC chapter,
Erasure-list area), and ``lk_defect_list`` holds the working copy of one region's list, 256 records of
54 bits behind ``lk_ram_1r1w``. The working copy is loaded from and stored to the carve-out a check column
at a time. It takes one record per cycle from its writer (the march engine while it runs, a persistent
record, or the register path) and sets an overflow flag when a record arrives past the limit. A march start
empties the list, and a march whose failing-column store overflowed (``overflow_o``) marks the list as
overflowed until the list is next cleared. A record is stored as follows.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 14:0
     - Word offset in the region
   * - 17:15
     - Count of failing positions, 1 to 7
   * - 26:18, 35:27, 44:36, 53:45
     - Positions 0 to 3, ascending, zero past the count

``lk_defect_select`` runs the fold loop. It keeps the mask M, the fold table of up to 16 records in flops,
and two pipelines that both take one record per cycle.

The word check (``lk_defect_check``) has three stages. The first decodes the positions into the erased
data bits and the erased sideband rows. The second marks every row that covers at least one and at least
two erased data bits, with the erased sideband rows marked in both, and forms the bound 2(c + e). The third
gives each data bit its 8 rows from ``BIT_ROW``, counts the enabled rows n and the enabled bad rows b (a row
is bad for an erased bit only if it covers a second erasure), and flags the bit deficient when
n - 2b < 2(e + 1) or n < 2(c + e). The record passes when no flag is set.

During a solve the fold table streams through the word check, and for every word ``lk_defect_score``
scores all 96 inline rows at once: each row takes the flags of its 16 bits, counts the deficient good bits
minus the deficient bad bits, and adds the result into its 10-bit total. After the last word the totals
shift through 16 lanes, one group of rows per cycle. Two registered levels reduce the 16 lanes to one
candidate (16 to 4, then 4 to 1), and a running best takes a candidate only if its score is strictly higher,
starting from zero. Rows already in M are not candidates, so lower rows win ties and only a score above
zero is added.

The list check streams the list RAM through the same word check and keeps the first failing record. The
profile choice then streams the list once per installed profile and counts each mask's rows, and picks
the passing profile with the fewest rows in 8 further cycles.

.. list-table:: Cycles, for a list of L records and a fold table of F words
   :header-rows: 1

   * - Step
     - Cycles
   * - First scan (highest count, counts above 4 - e)
     - L + 2
   * - One solve step (check the folded words, score, pick, add a row)
     - F + 15
   * - One list check
     - L + 5
   * - One installed profile in the choice (an uninstalled one takes 1)
     - at most L + 6
   * - Choice and end
     - 9

A selection adds at most 96 rows and runs at most 16 solves, so it has at most 112 solve steps and 16 list
checks. With L = 256 and F = 16 this bounds a selection at 258 + 112 x 31 + 16 x 261 + 8 x 262 + 9 =
10,011 cycles, or 20.9 us at 480 MHz.

No stage sums over more than one word. The widest logic in a stage is the 16-input popcount pair of the
scorer, the 8-input counts of the word check, the 10-bit accumulators and two compare levels of the pick.

RAMs
----

Every array sits behind ``lk_ram_1r1w`` (one write port, one registered read port).

.. list-table::
   :header-rows: 1

   * - Array
     - Where
     - Size
   * - Write-data buffer
     - per port
     - 64 x 576
   * - Reorder buffer
     - per port
     - 64 x 512
   * - Write-data store
     - per PC
     - 32 x 576
   * - Merge buffer
     - per PC
     - 40 x 512
   * - Return pool
     - per PC
     - 32 x 512
   * - Region table
     - per PC
     - 1,024 x 19

Clock gate
----------

``lk_icg`` wraps the library's integrated clock gate (``ICGx1_ASAP7_75t_R`` in synthesis). ``clk_o`` is
``clk_i`` while ``en_i`` or ``test_en_i``, latched while ``clk_i`` is low, is high. No unit instantiates it.
