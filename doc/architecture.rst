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
   | lk_axi_port |-->| VOQ 4 x PCs      |-->| host in -> lk_sched -> cmd pipe  |--> PHY slots
   | lk_addr_map |   | iSLIP 1 iter     |   |   lk_timing lk_refresh lk_power  |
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
     - Virtual output queues (8 deep), request switch and response switch (two iSLIP iterations)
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
With the default order (``MAP_GROUP_LOW``) L[3:0] is the group ``{sid, bg}``, L[7:4] the column, L[9:8] the
bank and L[23:10] the row. With ``MAP_COLUMN_LOW`` L[3:0] is the column and L[7:4] the group. When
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
``req_o.pc`` as the destination. ``req_ready_i`` is high when the VOQ of that destination has room. A read
line request carries the reorder-buffer slot that its beat will land in (``tag``), reserved before the
request is presented. A write line request carries its AW-table index (``tag``) and its write-data buffer
index (``wdb_idx``). ``full`` is set when all 64 strobes of the merged line are set.

``lk_xbar`` keeps an 8-deep descriptor queue for every port and PC. Every cycle each PC grants one port and
each port accepts one grant, round-robin on both sides, in two iSLIP iterations within the cycle. A PC is eligible only while it has a host credit,
and for a write also a write credit. The switch starts with ``HOST_IN_DEPTH + HOST_SLOTS`` host credits and
``HOST_WR_SLOTS`` write credits per PC, and a PC returns one credit of each kind per ``host_credit_o`` and
``wr_credit_o`` pulse. A granted descriptor reaches the PC on ``pc_req_valid_o`` in the next cycle. For a
write, ``wdb_rd_valid_o`` and ``wr_accept_valid_o`` are asserted to the port in the grant cycle, the port
returns the line on ``wdb_rd_data_i`` one cycle later, and the switch presents it on ``pc_wdata_valid_o``
one cycle after the descriptor. The write is then counted as accepted into the PC queue, because the credit
guarantees it a place.

The response switch mirrors it. ``pc_rsp_avail_i[c][p]`` says that PC c holds a beat for port p, counting
the pops already made. Each cycle each port takes one beat from one PC and each PC gives one beat, round
robin. A pop in cycle n returns the beat on ``pc_rsp_valid_i`` in cycle n + ``POOL_RD_LAT``, and the
switch registers it to ``rsp_valid_o`` of the port named in the beat. The beat always has a home, because
its reorder-buffer slot was reserved before the request left the port.

Pseudo-channel
--------------

Host input
~~~~~~~~~~

``lk_pc`` registers each host descriptor, binds it to the profile of its region from the region table,
and allocates a write-data store (WDS) slot for a write. Write data arrives one cycle after the descriptor
and is stored raw with its strobes. A full write whose strobes are all set becomes ``REQ_HOST_WR``, a
partial write ``REQ_HOST_RMW`` and a read ``REQ_HOST_RD``. The descriptor waits in a 4-entry input FIFO
when ``lk_sched`` takes a check-column or maintenance request instead. ``buf_ready_valid_i`` tells the
scheduler that the data of a WDS slot has been written, and a write may not issue, or be forwarded from,
before that.

Queue entry sources
~~~~~~~~~~~~~~~~~~~

One entry enters ``lk_sched`` per cycle, with check-column requests first, then host requests, then
maintenance requests. An age counter lets maintenance win at least once in every ``age_cap`` cycles while
it waits. Of the 64 entries 52 may hold host requests, 4 are reserved for check-column fills and
writebacks and 8 for maintenance, and at most 32 entries hold host writes.

Column datapath
~~~~~~~~~~~~~~~

``lk_sched`` registers every command it issues on ``row_cmd_o`` and ``col_cmd_o`` (cycle i), with
``col_info_o`` beside the column command. The PC delays both commands by ``CMD_DELAY`` = 3 cycles to the
PHY slot, so every timing rule holds at the PHY exactly as ``lk_timing`` counts it at issue.

For a write, ``lk_pc`` reads the WDS slot and the merge buffer entry named by ``col_info_o.buf_idx`` in
cycle i, merges the new bytes over the old line in cycle i + 1 by the stored strobes, and encodes the
result in the codec's two stages, whose output register is the PHY slot in cycle i + 3. Maintenance writes
(``buf_idx`` of 32 and above) take the whole line from the merge buffer. A forward (``REQ_FORWARD``, with
``COL_NOP``) reads the WDS slot in cycle i and writes the return pool. The scheduler issues a forward only
in a cycle in which it issues no column command, and WDS slot of a write is released only after every
forward from it has issued.

Read return
~~~~~~~~~~~

``lk_phy_if`` captures read data, which the PHY returns in command order at RL cycles after the RD slot.
A FIFO of ``col_info_t`` written at column issue names the owner of each returning column. The codec
decodes the column in two stages with the profile from its ``col_info_t``, and the result goes to its
consumer: the return pool for a host read, the merge buffer for the read phase of a partial write or a
maintenance read-modify-write, ``lk_cbcache`` for a fill, and ``maint_rsp_o`` for scrub, march and raw
reads. ``rd_done_o`` of the datapath (``rd_done_i`` of ``lk_sched``) reports every decoded read with its
entry and uncorrectable flag.

A host read holds a return-pool slot from its column issue, and the scheduler issues a host read or a
forward only while it holds a pool credit. A host read whose first decode is uncorrectable does not write
the pool. It gives its pool credit back and is issued again from the same queue entry with
``col_info_o.retry`` set. The second result is returned as it is, with SLVERR when it is uncorrectable. The
read phase of a partial write is repeated once in the same way, and only a second uncorrectable result
makes the merged line poisoned.

Hazards and completion
~~~~~~~~~~~~~~~~~~~~~~

On entry, the line address is compared with every valid entry, and the new entry is resolved against the
youngest older entry of the same line only. A host read behind a host write of the full line is answered
from the WDS by a forward and never reaches DRAM. Any other request waits until that entry completes. A
write or read-modify-write entry completes when its WR issues, and a host read completes when its data
has decoded without an uncorrectable error or on its second attempt. A scrub that found nothing to
correct completes when it decides not to write.

Each line keeps a tail entry, and a forwarded read never becomes the tail, so a later read of the line
forwards from the same write and a later write waits for that write. An entry that completes in the cycle
in which a new entry is compared neither holds it back nor forwards to it. A read whose full write has
already been picked for issue when the read enters therefore goes to DRAM after the write, which returns
the same data. Maintenance write data is written into the merge buffer in the cycle the request is
accepted, so maintenance writes are ready at enqueue, and only host writes wait for ``buf_ready``.

A scrub whose read is uncorrectable is read once more. When the second read is also uncorrectable the
scrub completes without writing, because a later read returns SLVERR anyway and a transient fault must not
become permanent. The read phase of a partial write or a migration is also repeated once, and after a
second uncorrectable result the line is written poisoned.

Pick
~~~~

``lk_timing`` registers its status in cycle n for a command placed on the command registers in cycle n + 1,
counting every command up to cycle n - 1, and the scheduler masks conflicts with its own command of cycle
n. An auxiliary command is accepted only when it cannot conflict with the command already in the output
register, and while ``aux_valid_i`` is high the scheduler issues no row command of its own.

The column pick has two levels. The first registers, for each of the 16 groups, the oldest entry whose row
is open and whose bank timing is met. The one-cycle loop picks the oldest of those 16 candidates, masking
the group that issued in this cycle and any bank that a row command closes in it. The row pick is built the
same way per SID. Auxiliary row commands from ``lk_refresh`` and ``lk_power`` (``aux_i``) take the row
slot before the scheduler's own, and the requester checks their timing from ``tim_status_t``. A column
command carries auto-precharge when no other queued entry hits its row. The direction rules are those of
the interface chapter.

Timing
~~~~~~

``lk_timing`` sees every command at issue and registers, for the next cycle, which banks may take ACT, PRE,
RD, WR and REFpb, and whether PREA, REFab, PDE, PDX, SRE and SRX may issue. Its readiness is computed from
the counters' next state, so commands in consecutive cycles see each other.

Refresh, power and PHY update
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``lk_refresh`` requests REFpb, REFab and the precharges that they need as auxiliary row commands and masks
new ACTs and column commands to a bank whose refresh is urgent (``block_bank_o``). ``lk_power`` requests
PDE, PDX, SRE, SRX and PREA, and ``block_o`` holds the queue while the stack is powered down or in self
refresh. ``lk_phy_if`` runs the init sequence on its own slots while ``hold_o`` keeps the scheduler
silent, and handles the PHY-update handshake by first asking ``lk_refresh`` to pull in refreshes
(``pull_in_o``) until ``credit_ok_o`` shows that the credit covers ``PHY_UPD_MAX`` cycles, then holding the
scheduler and waiting for the reads in flight to return before it acknowledges.

Codec
-----

``lk_ols_codec`` has one encoder and one decoder, each two pipeline stages and one 512-bit column (two
256-bit words) per cycle. The H-matrix is a constant table. ``codec_mode_e`` selects ordinary data
(``CODEC_DATA``), the check-column format (``CODEC_CCOL``) or a raw pass-through for the march engine
(``CODEC_RAW``). ``enc_slot_o`` and ``dec_slot_i`` carry the compacted inline rows of each word, packed
from bit 0, zero above the slot class size.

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
