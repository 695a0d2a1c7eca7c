Registers
=========

You program Lockhart-HBMC through its APB4 port. Every register is 32 bits wide and word aligned, and
the byte address has 16 bits. The same offsets, field shifts, masks and reset values are defined in
``sw/lk_hbmc_regs.h`` with the prefix ``LK_``. The space is divided into three windows.

.. list-table::
   :header-rows: 1

   * - Offsets
     - Window
     - Served by
   * - 0x0000 to 0x0FFF
     - Controller
     - ``lk_csr``
   * - 0x1000 to 0x1FFF
     - RAS
     - ``lk_ras``
   * - 0x2000 to 0x2FFF
     - Defect map and profiles
     - ``lk_defect``
   * - 0x3000 to 0xFFFF
     - Unmapped
     -

Transfers
---------

A transfer to the controller window completes with zero wait states: ``apb_pready_o`` is high in the
first access cycle. A transfer to the RAS or defect window is forwarded on the register sub-bus and
completes with one wait state. The interface chapter (Clock and reset) gives the timing of a transfer
that starts before the logic leaves reset.

``apb_pslverr_o`` is asserted, and the transfer changes nothing, in these cases:

* the address is unmapped, including a hole inside a window and a per-PC or per-port register of an
  index that the build does not have,
* the address is not a multiple of 4,
* a write to a read-only register,
* a write whose new value breaks a rule given in a register's description,
* a write to the RAS or defect window with any of ``apb_pstrb_i`` low, because the sub-bus carries whole
  words only.

A write in the controller window updates only the bytes whose strobe is set, and the rules are checked
on the merged value. A write with no strobe set changes nothing and completes without error. Reserved
bits read as zero and ignore writes.

.. list-table:: Access types
   :header-rows: 1

   * - Access
     - Meaning
   * - RO
     - Read only. A write returns PSLVERR.
   * - RW
     - Read and write.
   * - RWH
     - Read and write, and also updated by hardware. A write and a hardware update in the same cycle
       leave the written value.
   * - W1C
     - Read, and write 1 to clear a bit. Writing 0 has no effect.
   * - CMD
     - Write 1 to start the action. Reads as zero.

Controller window
-----------------

Identification and status
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 14 8 12 42

   * - Offset
     - Register
     - Field
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - MINOR [7:0], MAJOR [15:8], MAGIC [31:16]
     - RO
     - 0x4C4B0100
     - MAGIC is 0x4C4B, version 1.0.
   * - 0x004
     - ``BUILD``
     - NUM_PORTS [7:0], NUM_PCS [15:8]
     - RO
     - build
     - The build parameters, 0x0808 in the full build and 0x0202 in the reduced build.
   * - 0x010
     - ``INIT_CTRL``
     - START [0]
     - RW
     - 1
     - Drives the init request of every PC. A PC starts its init sequence while START is high, so with
       the reset value init begins as soon as reset ends. Clearing START does not stop a PC that has
       started.
   * - 0x014
     - ``INIT_STATUS``
     - DONE [7:0]
     - RO
     - 0
     - Bit n is set when PC n has finished its init sequence.
   * - 0x018
     - ``IDLE_STATUS``
     - PC [7:0], PORT [15:8]
     - RO
     - build
     - Bit n of PC is set while PC n holds no request. Bit n of PORT is set while port n has nothing
       outstanding. The PC bits read zero in the first cycle after reset. From the second cycle, with
       no traffic, the register reads 0x0303 in the reduced build and 0xFFFF in the full build.
   * - 0x01C
     - ``POWER_STATUS``
     - PC n at [2n+1:2n]
     - RO
     - 0
     - Power state of each PC in the setup cycle of the read: 0 active, 1 power-down, 2 self-refresh,
       3 waking. The interface chapter gives when each state begins.
   * - 0x020
     - ``TEMP``
     - CODE [1:0]
     - RO
     - ``temp_i``
     - The ``temp_i`` code in the setup cycle of the read: 0 for the 1x refresh rate, 1 for 2x, 2 and 3
       for 4x. It has no reset value of its own.

Bits of PCs and ports that the build does not have read as zero.

Address map
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 14 8 12 42

   * - Offset
     - Register
     - Field
     - Access
     - Reset
     - Description
   * - 0x030
     - ``MAP_CFG``
     - GRANULE [2:0]
     - RW
     - 0
     - Interleave granule, 64 B shifted left by GRANULE (0 to 6). A value of 7 returns PSLVERR.
   * -
     -
     - ORDER [4]
     - RW
     - 1
     - 0 places the bank group in the low line-address bits, 1 places the column there.
   * -
     -
     - XOR_EN [5]
     - RW
     - 0
     - Set to XOR the PC, bank-group and bank bits with low row bits.
   * -
     -
     - CARVE_K [26:16]
     - RW
     - 0
     - Carve-out size in regions per PC (0 to 1024). A value above 1024 returns PSLVERR.
   * - 0x034
     - ``MAP_STATUS``
     - PENDING [0]
     - RO
     - 0
     - Set from a write to ``MAP_CFG`` until the new value is applied.

A write to ``MAP_CFG`` does not change the map at once. The new value is held, and new AR and AW
handshakes are held on every port, until every port and every PC is idle. The value is then applied in
one cycle, PENDING clears, the holds are released and ``IRQ_RAW.MAP_APPLIED`` is set. W data for AWs
that were accepted before the write is still taken, so the change always completes. A second write while
PENDING is set replaces the held value. ``MAP_CFG`` reads back the last value written, which is the
applied value once PENDING is clear. You should set ``CARVE_K`` at boot, before any traffic.

Timing parameters
~~~~~~~~~~~~~~~~~

The timing registers hold a shadow copy of the parameter set, in controller cycles. The reset values are
the default parameter set of the interface chapter. The PCs keep using their current set until you write
``TIMING_APPLY``. Each PC then takes the shadow at its next safe point (all banks precharged and nothing
in flight) and acknowledges, and ``TIMING_STATUS`` shows which PCs have not yet done so. When the last PC
has acknowledged, ``IRQ_RAW.TIMING_APPLIED`` is set.

Every field must be at least 1, and CCD_L at least 2. A write that breaks this returns PSLVERR. A write to
any timing register or to ``TIMING_APPLY`` while ``TIMING_STATUS`` is not zero also returns PSLVERR,
because the PCs that have not yet acknowledged still read the shadow.

.. list-table::
   :header-rows: 1
   :widths: 8 16 30 8 12 26

   * - Offset
     - Register
     - Fields
     - Access
     - Reset
     - Default
   * - 0x040
     - ``TIMING0``
     - RCD [5:0], RP [13:8], RAS [21:16], RC [29:24]
     - RW
     - 0x17100707
     - 7, 7, 16, 23
   * - 0x044
     - ``TIMING1``
     - RRD_S [5:0], RRD_L [13:8], FAW [21:16]
     - RW
     - 0x00080201
     - 1, 2, 8
   * - 0x048
     - ``TIMING2``
     - CCD_S [5:0], CCD_L [13:8], WTR_S [21:16], WTR_L [29:24]
     - RW
     - 0x04020201
     - 1, 2, 2, 4
   * - 0x04C
     - ``TIMING3``
     - RTW [5:0], WR [13:8], RTP [21:16], RREFD [29:24]
     - RW
     - 0x04030803
     - 3, 8, 3, 4
   * - 0x050
     - ``TIMING4``
     - REFI [11:0], RFCAB [24:16]
     - RW
     - 0x00A80750
     - 1872, 168
   * - 0x054
     - ``TIMING5``
     - RFCPB [8:0], XS [24:16]
     - RW
     - 0x00AD0060
     - 96, 173
   * - 0x058
     - ``TIMING6``
     - XP [5:0], RL [13:8], WL [21:16]
     - RW
     - 0x00040A04
     - 4, 10, 4
   * - 0x060
     - ``TIMING_APPLY``
     - GO [0]
     - CMD
     - 0
     - Writing 1 requests every PC to take the shadow.
   * - 0x064
     - ``TIMING_STATUS``
     - PENDING [7:0]
     - RO
     - 0
     - Bit n is set while PC n has not acknowledged.

Scheduler, refresh, power and ECC
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These settings take effect in the cycle after the write, without a safe point.

.. list-table::
   :header-rows: 1
   :widths: 8 16 14 8 12 42

   * - Offset
     - Register
     - Field
     - Access
     - Reset
     - Description
   * - 0x080
     - ``SCHED_CFG``
     - AGE_CAP [9:0]
     - RW
     - 256
     - Age in cycles after which a queued request becomes urgent, and the interval in which waiting
       maintenance wins entry at least once. Must be at least 1.
   * -
     -
     - WR_HIGH [21:16]
     - RW
     - 24
     - Issuable host writes at which the scheduler turns to writes. At most 32.
   * -
     -
     - WR_LOW [29:24]
     - RW
     - 8
     - Host writes left at which it turns back to reads. Must be below WR_HIGH.
   * - 0x084
     - ``REFRESH_CFG``
     - ENABLE [0]
     - RW
     - 1
     - Refresh on. Clearing it is meant for tests only, because the stack then loses data.
   * -
     -
     - ALL_BANK [1]
     - RW
     - 0
     - 0 selects per-bank refresh, 1 all-bank refresh. The interface chapter (Refresh deadline) gives
       what a change at run time does to the refreshes owed.
   * - 0x088
     - ``POWER_CFG``
     - PD_EN [0], SR_EN [1]
     - RW
     - 1, 1
     - Enable power-down and self-refresh on their idle timers.
   * - 0x08C
     - ``PD_IDLE``
     - CYCLES [15:0]
     - RW
     - 64
     - Idle cycles before power-down entry.
   * - 0x090
     - ``SR_IDLE``
     - CYCLES [19:0]
     - RW
     - 8192
     - Idle cycles before self-refresh entry.
   * - 0x094
     - ``ECC_CFG``
     - E [2:0]
     - RW
     - 1
     - Random errors that a profile must correct beside the mapped erasures, used by the row selection.
       A value above 3 returns PSLVERR.
   * - 0x098
     - ``MAINT_CFG``
     - AGE_CAP [9:0]
     - RW
     - 32
     - Age in cycles after which a queued maintenance entry (scrub, migration, march, retry) is served
       ahead of host requests, as the architecture chapter's pick rules give. Must be at least 1.
   * - 0x09C
     - ``CCOL_IDLE``
     - CYCLES [15:0]
     - RW
     - 256
     - Idle cycles after which a PC writes back its dirty check columns. A PC enters self-refresh only
       with no dirty check column.

Interrupts
~~~~~~~~~~

``irq_o`` is high while any bit of ``IRQ_STATUS`` is set, and follows it one cycle later.

.. list-table::
   :header-rows: 1
   :widths: 8 16 14 8 12 42

   * - Offset
     - Register
     - Field
     - Access
     - Reset
     - Description
   * - 0x0A0
     - ``IRQ_RAW``
     - see below
     - RO
     - 0
     - Events that have happened, whether enabled or not.
   * - 0x0A4
     - ``IRQ_STATUS``
     - see below
     - W1C
     - 0
     - ``IRQ_RAW`` AND ``IRQ_ENABLE``. Writing 1 clears the bit in ``IRQ_RAW``, enabled or not.
   * - 0x0A8
     - ``IRQ_ENABLE``
     - see below
     - RW
     - 0
     - Enables each source.

.. list-table:: Interrupt sources
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - INIT_DONE
     - every PC has finished its init sequence
   * - 1
     - MAP_APPLIED
     - a pending ``MAP_CFG`` value is applied
   * - 2
     - TIMING_APPLIED
     - the last PC acknowledges a timing apply
   * - 3
     - RAS
     - the RAS interrupt is high. This bit follows the RAS window and is cleared there, so a write to it
       has no effect.

A source event and a clear of the same bit in one cycle leave the bit set.

Profile masks
~~~~~~~~~~~~~

The 32 words at 0x100 + 16 p + 4 w (p = 0 to 7, w = 0 to 3) read back the installed mask of profile p,
with row 32 w + b in bit b of word w. They are RO. You install masks through the defect window.

RAS window
----------

The RAS unit counts and logs the error events of the PCs' read paths, runs the patrol scrubber and raises
the RAS interrupt. Counter registers are RWH, so you can clear or preset them, and every counter
saturates at 0xFFFFFFFF.

The RAS window names a line of a PC by its 24-bit line index, which is the line's place in the stack:

.. list-table::
   :header-rows: 1

   * - Bits
     - 23:10
     - 9:8
     - 7:6
     - 5:4
     - 3:0
   * - Field
     - row
     - SID
     - bank group
     - bank in the group
     - column

The line index does not depend on ``MAP_CFG``, so a logged index stays valid across a map change. It
differs from the PC-local line address L of the microarchitecture chapter, which is the system address
with the PC bits removed. To find the system address of an index under a given ``MAP_CFG``, you first
XOR the group {SID, bank group} with row[3:0], the bank with row[5:4] and the PC index with row[8:6] if
``XOR_EN`` is set. You then place the group, the bank and the column into L as ``ORDER`` says, and insert
the PC index into L at the granule bit.

.. list-table::
   :header-rows: 1
   :widths: 8 18 14 8 10 42

   * - Offset
     - Register
     - Field
     - Access
     - Reset
     - Description
   * - 0x1000
     - ``RAS_IRQ_RAW``
     - see below
     - RO
     - 0
     - Events that have happened, whether enabled or not.
   * - 0x1004
     - ``RAS_IRQ_STATUS``
     - see below
     - W1C
     - 0
     - ``RAS_IRQ_RAW`` AND ``RAS_IRQ_ENABLE``. Writing 1 clears the bit in ``RAS_IRQ_RAW``.
   * - 0x1008
     - ``RAS_IRQ_ENABLE``
     - see below
     - RW
     - 0
     - Enables each source. The RAS interrupt is high while ``RAS_IRQ_STATUS`` is not zero.
   * - 0x1010
     - ``CE_THRESHOLD``
     - [31:0]
     - RW
     - 0
     - When a PC's CE count steps to this value, CE_THRESHOLD is raised. 0 disables it.
   * - 0x1020
     - ``SCRUB_INTERVAL``
     - CYCLES [23:0]
     - RW
     - 0
     - Cycles between the scrubs of each PC. 0 stops the scrubber.
   * - 0x1030
     - ``SUSPECT_CTRL``
     - ENABLE [0]
     - RW
     - 0
     - Enables persistent-error detection. While it is clear, no corrected error enters a suspect table and
       no targeted scrub starts, but a suspect already in service completes.
   * - 0x1034
     - ``SUSPECT_RATE``
     - CYCLES [23:0]
     - RW
     - 0x10000
     - Minimum cycles between two targeted scrubs of one region of a PC. 0 removes the limit.
   * - 0x1040 + 4 n
     - ``CE_COUNT(n)``
     - [31:0]
     - RWH
     - 0
     - Corrected-error events of PC n.
   * - 0x1060 + 4 n
     - ``UE_COUNT(n)``
     - [31:0]
     - RWH
     - 0
     - Uncorrectable-error events of PC n.
   * - 0x1080 + 4 n
     - ``SCRUB_ADDR(n)``
     - LINE [23:0]
     - RWH
     - 0
     - Line index of the next scrub of PC n. A write moves the scrubber.
   * - 0x10A0 + 4 n
     - ``SCRUB_COUNT(n)``
     - [31:0]
     - RWH
     - 0
     - Scrubs of PC n that have returned.
   * - 0x1100
     - ``LOG_STATUS``
     - COUNT [4:0]
     - RO
     - 0
     - Entries in the error log (0 to 16).
   * - 0x1104
     - ``LOG_DROPPED``
     - [31:0]
     - RWH
     - 0
     - Events that did not enter the log.
   * - 0x1108
     - ``LOG_HEAD0``
     - LINE [23:0], PC [26:24], WORD [27], TYPE [29:28]
     - RO
     - 0
     - Oldest log entry. LINE is the line index of the event, PC its PC and WORD the 256-bit word of the
       line. TYPE is 0 for CE, 1 for UE, 2 for a poisoned word. Reads as zero when the log is empty.
   * - 0x110C
     - ``LOG_HEAD1``
     - SYNDROME [15:0], PROFILE [18:16], REQ [23:20]
     - RO
     - 0
     - Oldest log entry, continued. SYNDROME holds rows 0 to 15 of the syndrome, and REQ the kind of
       the request whose read raised the event (see Error events).
   * - 0x1110
     - ``LOG_POP``
     - GO [0]
     - CMD
     - 0
     - Writing 1 removes the oldest entry. It has no effect on an empty log.
   * - 0x1120 + 4 n
     - ``TSCRUB_COUNT(n)``
     - [31:0]
     - RWH
     - 0
     - Targeted scrubs that PC n has accepted.
   * - 0x1140 + 4 n
     - ``PERSIST_COUNT(n)``
     - [31:0]
     - RWH
     - 0
     - Persistent words of PC n passed to the defect unit.
   * - 0x1180
     - ``MIGRATE_PACE``
     - CYCLES [15:0]
     - RW
     - 0x10A
     - Cycles from the due cycle of one migration batch to the due cycle of the next (see Online
       migration). The reset value puts the due cycle of a walk's last batch at about 85% of the
       specification's limit of 960,000 cycles for re-profiling a region.
   * - 0x1184
     - ``MIGRATE_STATUS``
     - LINE [14:0], ACTIVE [16], SWITCHED [17], IN_FLIGHT [22:20], PC [26:24]
     - RO
     - 0
     - State of the running migration. LINE is the number of lines of the region that the PC has
       accepted (16384 once all are), IN_FLIGHT the accepted lines whose write has not issued, and
       SWITCHED is set from the table switch to the release. LINE and PC keep their last values when
       ACTIVE clears.
   * - 0x1188
     - ``MIGRATE_REGION``
     - REGION [9:0], OLD_PROFILE [18:16], NEW_PROFILE [22:20]
     - RO
     - 0
     - Region and profiles of the running or last migration.
   * - 0x118C
     - ``MIGRATE_COUNT``
     - [31:0]
     - RWH
     - 0
     - Migrations that have been released.
   * - 0x1190
     - ``MIGRATE_POISON``
     - [31:0]
     - RWH
     - 0
     - Migration lines written poisoned, because both reads of the line were uncorrectable.

.. list-table:: RAS interrupt sources
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - UE
     - any PC reports an uncorrectable error
   * - 1
     - CE_THRESHOLD
     - a CE count reaches ``CE_THRESHOLD``
   * - 2
     - LOG_OVERFLOW
     - an event is dropped from the log
   * - 3
     - SLOT_EXHAUSTED
     - a carve-out slot pool has no slot to give

Error events
~~~~~~~~~~~~

Each PC reports at most one event per cycle. A CE event adds one to ``CE_COUNT`` of its PC and a UE event
to ``UE_COUNT``. A poisoned word is a line that was already known to be bad, so it enters the log but is
not counted and does not raise UE. CE_THRESHOLD is raised in the cycle after a count steps to the
threshold, so a count that you set above the threshold never raises it.

Every event is first held in a one-entry stage of its PC. While the log has room it takes one staged
event per cycle, going round the PCs from the one after the PC it took last (PC 0 first after reset).
When the log is full the staged events wait, so the log keeps the oldest events. An event that finds the
stage of its PC still occupied is dropped, counted in ``LOG_DROPPED`` and raises LOG_OVERFLOW. The
counts include dropped events.

``LOG_HEAD1.REQ`` encodes the request kind as follows.

.. list-table:: Request kinds
   :header-rows: 1

   * - REQ
     - Request
   * - 0
     - host read
   * - 1
     - host write
   * - 2
     - partial write
   * - 3
     - check-column fill
   * - 4
     - check-column writeback
   * - 5
     - scrub
   * - 6
     - migration
   * - 7
     - maintenance read
   * - 8
     - maintenance write
   * - 9
     - raw read
   * - 10
     - raw write

Patrol scrub
~~~~~~~~~~~~

With a nonzero ``SCRUB_INTERVAL`` each PC scrubs one line at a time, starting at ``SCRUB_ADDR`` and
stepping through all 2^24 lines of the PC, then wrapping. A scrub request (``REQ_SCRUB``) is presented to
the PC once the previous one has returned and more than ``SCRUB_INTERVAL`` cycles after the PC took it.
The request takes its line from ``SCRUB_ADDR`` when it is presented, so a write to ``SCRUB_ADDR`` moves
only later scrubs. The PC reads the line, corrects it and writes it back only when it corrected something.
A scrub has returned when the PC reports a maintenance response of kind ``REQ_SCRUB`` with the request's
tag, and ``SCRUB_COUNT`` then counts it.

Scrub requests use maintenance slot 7 (``buf_idx`` 39). Their tag carries the slot in bits 5 to 3, 0 in
bit 2 and a sequence number in bits 1 and 0. Slot 7 has one request outstanding at a time, so a patrol
scrub also waits while a targeted scrub or verify read of its PC awaits its response.

Persistent errors
~~~~~~~~~~~~~~~~~

With ``SUSPECT_CTRL.ENABLE`` set, every PC keeps a suspect table of 8 words. A CE event of a host read
(``REQ_HOST_RD``) or of any scrub (``REQ_SCRUB``) enters the table, keyed by its line index and word,
unless the word is already in the table or among the 8 most recent persistent words of the PC. Events of
other request kinds, UE and poison events do not enter. A new word takes a free entry, and in a full table
it replaces the oldest entry that is not in service.

Each PC serves one suspect at a time, the oldest waiting entry whose region may be scrubbed, chosen in
the cycle before its service starts. A region may
be scrubbed when no targeted scrub of it was accepted in the last ``SUSPECT_RATE`` cycles. The unit tracks
up to 4 regions per PC inside their interval, so with a nonzero rate at most 4 regions of a PC are
scrubbed per interval. Service runs in
these steps:

1. A targeted scrub (``REQ_SCRUB``) of the line is sent. The PC corrects the line and writes it back as it
   does for a patrol scrub.
2. If the scrub response shows the word clean or uncorrectable, the suspect is dropped. Otherwise its
   syndrome is kept and a verify read (``REQ_MAINT_RD``) of the line is sent.
3. If the verify read corrects the word with the same syndrome as the scrub, the word is persistent. Any
   other result drops the suspect: a clean word was a transient error, and an uncorrectable one is counted
   and logged as a UE event of the verify read. The suspect is also dropped when the verify read's ECC
   event, which names the profile, has not arrived 16 cycles after its response.
4. The failing positions of a persistent word are found from its syndrome under the profile that the verify
   read's event names. A data bit has failed when more than half of its enabled rows fail, as in the
   decoder. Sideband bit r has failed when row r is left in the residual syndrome once the failed data bits
   are removed. Inline rows are not positions, so a word whose only failures sit in inline rows is dropped.
5. The unit passes one erasure record (word offset, count and the lowest 4 positions, in the format of the
   ECC chapter) with the region and PC to the defect unit, and steps ``PERSIST_COUNT`` of the PC in the
   cycle in which the defect unit takes the record. The defect unit takes no record while a record intake
   or a migration runs (Online re-profiling), so a word confirmed during a migration is held, and counted,
   until the release. The word then leaves the table for the PC's list of recent persistent words, which drops its oldest word
   when full. Later errors of a listed word are ignored.

Targeted scrubs and verify reads carry slot 7 in tag bits 5 to 3, like patrol scrubs, and 1 in bit 2.
They share the scrub side of the maintenance port with the patrol scrubber, with one request of either
kind outstanding at a time. When both are waiting they take turns, so patrol scrubs keep at least every
other request.

Online migration
~~~~~~~~~~~~~~~~

The defect unit orders a migration when a region must move to another profile and slot. The RAS unit runs
one migration at a time and takes an order only while ``MIGRATE_STATUS.ACTIVE`` is clear. The order
names the PC, the region, the old entry and the new one (profile and slot). ``ACTIVE`` is set in the
cycle after the order is taken.

The migrator then walks the region's 16,384 lines in the order of their index in the region, which is
bits 13 to 0 of the line index (row[3:0], SID, bank group, bank and column). Each line is one
``REQ_MIGRATE`` request with the old profile in ``profile`` and the new one in ``new_profile``. The PC
reads the line under the old profile, repeats the read once from the same entry if it is uncorrectable,
and writes the line under the new profile into the new slot, poisoned if the second read was also
uncorrectable. Every decode of a migration read raises its ECC event, which is counted and logged like any
other. The walk obeys these rules:

* A line is in flight from the cycle after the PC accepts it through the cycle in which its WR issues.
  At most 6 lines are in flight.
* The lines go in batches. Each row of the region (16 consecutive lines, one row of one bank) is cut
  into batches of columns 0 to 5, 6 to 11 and 12 to 15.
* Batch k of the walk (k = 0 for the first) is due in cycle D(k). D(0) is the cycle in which ``ACTIVE``
  is set, and D(k + 1) is D(k) plus the value that ``MIGRATE_PACE`` holds in the cycle in which the first
  line of batch k is first presented.
* The first line of a batch is presented in the cycle after the first cycle in which both of these
  hold. The WR of the previous batch's last line has issued in that cycle or earlier (batch 0 has no
  such condition). The batch is due (the cycle is D(k) or later), or the PC reports that its scheduler
  queue holds no host request. The first line of the walk is therefore presented in the cycle after
  ``ACTIVE`` is set.
* Every other line of a batch is presented in the cycle after the previous line was accepted.
* A line takes the lowest of maintenance slots 0 to 5 that no line in flight holds, so the lines of a
  batch take slots 0 upwards. It keeps the slot while it waits for the port. Its tag carries the slot in
  bits 5 to 3 and bits 2 to 0 of its line number, and ``buf_idx`` is 32 plus the slot.
* ``MIGRATE_STATUS.LINE`` and the pointer that the PC binds host requests with both step in the cycle
  after each acceptance.

A PC reports that its scheduler queue holds no host request in a cycle when, at the start of that
cycle, every host request that has entered the queue has completed and its host entry has been
returned as a host credit. A host entry that the scheduler keeps back for a check-column loan therefore
counts as a host request until its credit is returned. The report is registered, so a host request that
enters the queue clears it in the next cycle, and a completion sets it two cycles after the entry
completes at the earliest.

A batch that host load has delayed past its due cycle does not move the due cycles of the batches after
it, so they are already due when it has drained and the walk makes up the delay. A batch can also start
before its due cycle while the PC holds no host request, and the walk is then ahead of its due cycles.
A region (1 MiB) has 1,024 rows of three batches, so a walk has 3,072 batches and the last one, batch
3,071, is due 3,071 x ``MIGRATE_PACE`` cycles after ``ACTIVE`` is set (816,886 cycles at the reset value
of 266). Under a host load that keeps a host request in the PC's scheduler queue but delays no batch past
its due cycle, the walk therefore releases a little after that cycle, once the last batch's 4 lines have
been written and the PC has settled. To make the walk end within L cycles with the same margin, set
``MIGRATE_PACE`` to 0.85 x L / 3,072, rounded to the nearest cycle. With a ``MIGRATE_PACE`` of 0 every
batch is due at once, and the batches follow each other as fast as the PC writes them.

A write to ``MIGRATE_PACE`` during a walk changes no due cycle that is already set. Because each batch
reads the register in the cycle in which its first line is first presented, the new value spaces the
due cycles from the first batch presented after the write onwards, so the next batch to start keeps its
due cycle and the ones after it move. A walk cannot be aborted. A second order through the defect
window's ``MIGRATE`` while its ``MIGRATE_STATUS.BUSY`` is set returns PSLVERR (see Online
re-profiling), and only a reset abandons a running walk.

A host request of the region is bound to the new profile and slot if the PC accepted its line's
migration request before the request enters the scheduler queue, and to the old ones otherwise. While
the region migrates, the RAS unit holds back patrol scrubs, targeted scrubs and verify reads of lines
that the PC has already accepted, until the release.

The table switch is signalled to the defect unit in the cycle after the PC accepts the last line, and
``SWITCHED`` is set in that cycle. The defect unit then writes the new entry into the region table of the
PC. The release is signalled in the cycle after the first cycle in which no line is in flight and the PC
reports that every host request which read the region table before that write has entered the scheduler
queue. The
defect unit then returns the old slot to its pool. ``ACTIVE`` and ``SWITCHED`` clear and
``MIGRATE_COUNT`` steps in the cycle after the release. A reset during a migration abandons it with every
other state of the controller.

Maintenance slots
~~~~~~~~~~~~~~~~~

Bits 5 to 3 of a maintenance request's tag name its requester, and the PC returns the tag with every
response. Which requester owns each slot number, how many requests each can have outstanding and how
the maintenance port is shared are given once, in the microarchitecture chapter (RAS unit).

Defect window
-------------

The defect unit holds the eight profile masks and the region-to-profile assignment. Profile 0 (rows 0
to 31) and profile 7 (all 128 rows) are fixed. You install profiles 1 to 6 by writing their masks, and you
assign a region of a PC to a profile and a carve-out slot through ``ASSIGN``.

.. list-table::
   :header-rows: 1
   :widths: 8 20 14 8 10 40

   * - Offset
     - Register
     - Field
     - Access
     - Reset
     - Description
   * - 0x2000 + 16 p + 4 w
     - ``PROFILE_MASK(p, w)``
     - [31:0]
     - RW (p = 1 to 6), RO (p = 0, 7)
     - see below
     - Rows 32 w to 32 w + 31 of profile p. A write to a profile whose reference count is not zero, or
       while ``ASSIGN_STATUS.BUSY`` is set, returns PSLVERR.
   * - 0x2080 + 4 p
     - ``PROFILE_REFCOUNT(p)``
     - COUNT [13:0]
     - RO
     - see below
     - Regions of all PCs assigned to profile p.
   * - 0x20A0
     - ``PROFILE_BUSY``
     - [7:0]
     - RO
     - 0x01
     - Bit p is set while ``PROFILE_REFCOUNT(p)`` is not zero.
   * - 0x20B0
     - ``ASSIGN_SLOT``
     - SLOT [15:0]
     - RW
     - 0
     - Carve-out slot that the next ``ASSIGN`` writes into the region table.
   * - 0x20B4
     - ``ASSIGN``
     - REGION [9:0], PC [18:16], PROFILE [26:24]
     - RW
     - 0
     - A write sets the table entry of region REGION in PC PC to profile PROFILE and slot
       ``ASSIGN_SLOT``, and moves the region's reference from its old profile to the new one. A write
       while ``ASSIGN_STATUS.BUSY`` is set, or with a PC that the build does not have, returns PSLVERR.
       ``ASSIGN`` takes no pool slot. When the old profile has inline rows and the class or the slot
       changes, the old slot's cached check columns are invalidated, and with the pools enabled the
       slot then returns to its pool.
   * - 0x20B8
     - ``ASSIGN_STATUS``
     - BUSY [0], INVALIDATE [1]
     - RO
     - 0x1
     - BUSY is set while an assignment or a selection is in progress, and for 1,024 cycles after reset
       while the unit clears its copy of the region table. INVALIDATE is set while the invalidate of a
       slot that left its region, or that the zero fill is about to write, waits for its PC (see the
       ECC chapter, Invalidate). A returned slot enters its pool's free queue when INVALIDATE clears.

After reset every region of every PC is on profile 0, so ``PROFILE_REFCOUNT(0)`` is 1024 x NUM_PCS and
the other counts are zero. Profiles 1 to 6 reset to the mask of profile 0 (word 0 all ones, words 1 to 3
zero), and profile 7 is all ones. An assignment takes three cycles. It takes longer only when it finishes
while the invalidate of a slot returned earlier still waits, so poll ``ASSIGN_STATUS.BUSY`` before the
next write if you move regions off their slots. The unit never writes the mask of a profile that a region uses,
which is how the codecs can take a new mask without a safe point.

``ASSIGN`` and ``SELECT`` rewrite the table entry without touching the data, so use them only on a
region that holds no data you need. To move a region that holds data, order a migration through
``MIGRATE`` (see Online re-profiling).

Every change of a region's slot invalidates the old slot's cached check columns in the region's PC,
whether it comes from ``ASSIGN``, a selection or the release of a migration, and whether the pools are
enabled or not. The rule is the same in every case: the old profile has inline rows, and the new entry
has another class or another slot. Until the PC has taken the invalidate, the next assignment or
selection waits in its second cycle, and ``MIGRATE`` and the record intake wait as well, so no region can
be given the slot while its old columns may still be cached. You can therefore give the slot to another
region at once. The PC takes the invalidate only when no cached column of the slot is in use, so traffic
that still reaches the region through the old slot delays it.

Carve-out slot pools
~~~~~~~~~~~~~~~~~~~~

A region whose profile has inline rows needs a slot of its class in the carve-out (see the ECC chapter,
Carve-out layout). With the pools enabled, the unit hands out these slots itself. There is one pool per
class, and each is a contiguous range of the carve-out that you place at boot. A class-1 slot is one
quarter region (4 rows), a class-2 slot two and a class-3 slot four. BASE counts quarter regions from the
start of the carve-out, and SIZE counts slots of the pool's class, so pool c spans quarter regions BASE to
BASE + 2^(c-1) SIZE - 1. The pools must end below the erasure-list area, which takes the top
``LIST_AREA.QUARTERS`` quarter regions of the carve-out.

A selection (``SELECT`` or the boot flow) that moves a region to another profile takes its slot from the
pool of the new profile's class instead of ``ASSIGN_SLOT``. A pool gives a returned slot first, from a
free queue that can hold every slot of the pool, and otherwise the next slot from its bump pointer. When the region moves, its
old slot goes back to the free queue of its old class. A selection that leaves the region on its profile
keeps its slot, and a region on profile 0 gets slot 0, which nothing reads.

Every pool keeps its last slot for online migration, so a selection finds a pool exhausted when one slot
is left. The region then stays on its profile and keeps its slot, ``SELECT_STATUS.NO_SLOT`` and the
class's bit of ``POOL_EVENT.EXHAUSTED`` are set, and the unit raises SLOT_EXHAUSTED in the RAS window. A
mask that the selection installed stays installed but unused, so its profile is free again.

.. list-table::
   :header-rows: 1
   :widths: 8 20 14 8 10 40

   * - Offset
     - Register
     - Field
     - Access
     - Reset
     - Description
   * - 0x20C0
     - ``POOL_CTRL``
     - ENABLE [0]
     - RW
     - 0
     - Selections take slots from the pools while ENABLE is set. Setting it returns PSLVERR when a pool
       no longer lies inside the carve-out (``MAP_CFG.CARVE_K``) below the erasure-list area. A write while ``ASSIGN_STATUS.BUSY``
       or ``ASSIGN_STATUS.INVALIDATE`` is set returns PSLVERR.
   * - 0x20C0 + 4 c
     - ``POOL_CFG(c)`` (c = 1 to 3)
     - BASE [11:0], SIZE [28:16]
     - RW
     - 0
     - Pool of class c (1 to 3). A write empties the pool. Its bump pointer returns to BASE and its free
       queue is cleared. A write returns PSLVERR while ``POOL_CTRL.ENABLE``, ``ASSIGN_STATUS.BUSY`` or
       ``ASSIGN_STATUS.INVALIDATE`` is set, when the pool would not lie wholly inside the carve-out below the erasure-list area, or when
       it would overlap another
       pool. A pool of SIZE 0 takes part in neither check.
   * - 0x20D0
     - ``POOL_EVENT``
     - EXHAUSTED [2:0], LOST [6:4]
     - W1C
     - 0
     - Bit c - 1 of EXHAUSTED is set when a selection or a migration found pool c exhausted. Bit c - 1
       of LOST is set when a slot returned to pool c was dropped because the free queue already held
       every slot that the pool had handed out, which only a slot returned twice can cause.
   * - 0x20D0 + 4 c
     - ``POOL_STATUS(c)`` (c = 1 to 3)
     - AVAILABLE [12:0], QUEUED [28:16]
     - RO
     - 0
     - Slots of pool c not handed out, the spare included, and the slots in its free queue.

A returned slot that this pool never handed out, such as one that you chose for ``ASSIGN``, is not
queued. No slot that the pool handed out is lost, however many are returned between boots. Give a pool
slot to one region only, because a slot held by two regions would be returned twice.

Erasure list and row selection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit holds the erasure list of one region and selects its rows. A march test (below) fills the list
for you. You can also load it one record at a time: write the positions to ``LIST_POS01`` and ``LIST_POS23``, then write the word and the count to
``LIST_PUSH``, which appends the record. Positions past the count are stored as zero. A record follows the
format of the ECC chapter (Row selection, Erasure records): positions 0 to 255 are data bits, 256 + r is
the sideband bit of row r, and the recorded positions are the lowest min(COUNT, 4) in ascending order.

You then write ``SELECT`` with the region and PC. The unit reads the region's entry, runs the selection
on the list with e from ``ECC_CFG.E``, chooses the profile, installs the selected mask if the choice needs
it, and assigns the region as ``ASSIGN`` does, with the slot in ``ASSIGN_SLOT`` or, with the pools
enabled, a slot from the pools. When ``SELECT_STATUS.BUSY`` clears, the outcome, the mask and the new
assignment are all in place.

.. list-table::
   :header-rows: 1
   :widths: 8 20 14 8 10 40

   * - Offset
     - Register
     - Field
     - Access
     - Reset
     - Description
   * - 0x2200
     - ``LIST_LIMIT``
     - LIMIT [8:0]
     - RW
     - 256
     - Records the list can hold, 1 to 256. It also sets the size of the erasure-list area
       (``LIST_AREA``). A write of another value, a write while the list holds a record, a write
       whose area would overlap an enabled pool, or a write while ``SELECT_STATUS.BUSY`` or
       ``MARCH_STATUS.BUSY`` is set returns PSLVERR.
   * - 0x2204
     - ``LIST_CLEAR``
     - GO [0]
     - CMD
     - 0
     - Writing 1 empties the list and clears ``LIST_STATUS.OVERFLOW``. A write while
       ``SELECT_STATUS.BUSY`` or ``MARCH_STATUS.BUSY`` is set returns PSLVERR.
   * - 0x2208
     - ``LIST_POS01``
     - POS0 [8:0], POS1 [24:16]
     - RW
     - 0
     - First and second position of the next record.
   * - 0x220C
     - ``LIST_POS23``
     - POS2 [8:0], POS3 [24:16]
     - RW
     - 0
     - Third and fourth position of the next record.
   * - 0x2210
     - ``LIST_PUSH``
     - WORD [14:0], COUNT [18:16]
     - RW
     - 0
     - A write appends the record {WORD, COUNT, positions}. A record that arrives when the list holds
       LIMIT records is dropped and sets ``LIST_STATUS.OVERFLOW``. A COUNT of 0, a used position above
       287, used positions that do not ascend, or a write while ``SELECT_STATUS.BUSY`` or
       ``MARCH_STATUS.BUSY`` is set returns PSLVERR.
   * - 0x2214
     - ``LIST_STATUS``
     - COUNT [8:0], OVERFLOW [16]
     - RO
     - 0
     - Records held, and whether a record was dropped since the last clear.
   * - 0x2220
     - ``SELECT``
     - REGION [9:0], PC [18:16], FROM_CURRENT [24]
     - RW
     - 0
     - A write starts a selection for region REGION of PC PC. The solve starts from profile 0, or with
       FROM_CURRENT set from the mask of the region's current profile. A write while
       ``ASSIGN_STATUS.BUSY`` or ``MARCH_STATUS.BUSY`` is set, or with a PC that the build does not have,
       returns PSLVERR. A read returns the fields of the last selection started, which after a boot
       flow is its last region.
   * - 0x2224
     - ``SELECT_STATUS``
     - BUSY [0], OUTCOME [6:4], PROFILE [10:8], INSTALLED [12], NO_SLOT [13], FOLDED [20:16]
     - RO
     - 0
     - BUSY is set from the write to ``SELECT`` until the region is assigned. The other fields describe
       the last selection: the outcome (below), the profile the region took, whether the selected mask
       was installed in it, and the number of folded words. NO_SLOT [13] is set when the region stayed
       on its profile because the pool of the new class was exhausted (see Carve-out slot pools).
       PROFILE then shows the profile that the region kept.
   * - 0x2228
     - ``SELECT_EVENT``
     - UNPROTECTABLE [0], OVERFLOWED [1], SOLVE_FAILED [2]
     - W1C
     - 0
     - Set when a selection ends with that outcome.
   * - 0x222C
     - ``SELECT_CYCLES``
     - [31:0]
     - RO
     - 0
     - Cycles that the last selection took, from its start to its outcome.
   * - 0x2230 + 4 w
     - ``SELECT_MASK(w)``
     - [31:0]
     - RO
     - see below
     - Rows 32 w to 32 w + 31 of the mask of the last selection. After reset this is the mask of
       profile 0.

.. list-table:: Selection outcomes
   :header-rows: 1

   * - OUTCOME
     - Name
     - Region takes
     - ``SELECT_MASK``
   * - 0
     - none
     - (no selection since reset)
     - profile 0 mask
   * - 1
     - empty
     - profile 0
     - start mask
   * - 2
     - solved
     - the chosen profile
     - the selected mask
   * - 3
     - unprotectable
     - profile 7
     - start mask
   * - 4
     - overflowed
     - profile 7
     - the mask that the 16 folded words pass
   * - 5
     - solve failed
     - profile 7
     - the mask reached when the solve stopped
   * - 6
     - refused
     - profile 7 (unchanged)
     - unchanged

A list that has overflowed makes the region unprotectable. Outcomes 3 to 5 also set their
``SELECT_EVENT`` bit and pulse the unit's event output toward the RAS unit, which does not log it yet.

A region on profile 7 is not solved again, whether FROM_CURRENT is set or not. Its selection ends in
the cycle after the unit reads the region's entry, with outcome 6. The region keeps its profile and slot,
no event is raised, and ``SELECT_MASK`` and ``SELECT_CYCLES`` keep the values of the last selection that
ran. To test such a region again, move it to profile 0 through ``ASSIGN`` first.

For the profile choice, profiles 0 and 7 are always installed, and profiles 1 to 6 count as installed
while a region uses them (``PROFILE_BUSY``). A profile that no region uses is free, so the unit can
install a selected mask in it. Profile 7 takes no part in the choice, so a solved region takes profile 7
only when no installed profile passes its list and no profile is free.

While a selection runs, writes to ``PROFILE_MASK``, ``ASSIGN``, ``LIST_LIMIT``, ``LIST_CLEAR``,
``LIST_PUSH`` and ``MARCH_START`` return PSLVERR, so the masks and the list stay unchanged under the engine. A region that
takes a newly installed profile must carry no traffic for 9 cycles after ``SELECT_STATUS.BUSY`` clears,
while the codecs derive the new switch settings. A selection takes at most about 10,000 cycles with a full
list (see the architecture chapter).

March test
~~~~~~~~~~

The unit runs the boot test of one region with the march engine (see the architecture chapter, March
engine) and writes the failing words straight into the erasure list. You program the elements, the
background and the number of blocks, write ``MARCH_REGION`` with the region and PC, and write 1 to
``MARCH_START``. The start empties the list, so its limit (``LIST_LIMIT``) applies to the march. When
``MARCH_STATUS.BUSY`` clears, the list holds the region's records in ascending word order, and you can
write ``SELECT`` for the same region to select its rows.

.. list-table::
   :header-rows: 1
   :widths: 8 20 14 8 10 40

   * - Offset
     - Register
     - Field
     - Access
     - Reset
     - Description
   * - 0x2240
     - ``MARCH_CTRL``
     - NUM_ELEMENTS [3:0], LAST_BLOCK [25:16]
     - RW
     - 0x03FF0000
     - Programmed elements (0 to 8) and the last block of 16 columns tested (1023 for the whole region).
       With no element the test is the erasure scan alone.
   * - 0x2244
     - ``MARCH_BACKGROUND_LO``
     - [31:0]
     - RW
     - 0
     - Bits 31 to 0 of the 64-bit background that w0 writes.
   * - 0x2248
     - ``MARCH_BACKGROUND_HI``
     - [31:0]
     - RW
     - 0
     - Bits 63 to 32 of the background.
   * - 0x224C
     - ``MARCH_REGION``
     - REGION [9:0], PC [18:16]
     - RW
     - 0
     - Region and PC under test. A PC that the build does not have returns PSLVERR.
   * - 0x2250
     - ``MARCH_START``
     - GO [0]
     - CMD
     - 0
     - Writing 1 empties the list and starts the test. The write returns PSLVERR while a march or a
       selection runs, with NUM_ELEMENTS above 8, or when a programmed element has a NUM_OPS of 0 or
       above 6.
   * - 0x2254
     - ``MARCH_STATUS``
     - BUSY [0], DONE [1], OVERFLOW [2]
     - RO
     - 0
     - BUSY is set from the write to ``MARCH_START`` until the last record is in the list. DONE is set
       when a test ends and cleared by the next start. OVERFLOW is set when more than 256 columns failed
       in the programmed elements.
   * - 0x2258
     - ``MARCH_FAIL_WORDS``
     - COUNT [15:0]
     - RO
     - 0
     - Failing words found by the last test, including those that the list could not hold.
   * - 0x225C
     - ``MARCH_CYCLES``
     - [31:0]
     - RO
     - 0
     - Cycles from the start of the last test to its end.
   * - 0x2260 + 4 e
     - ``MARCH_ELEMENT(e)``
     - DOWN [0], NUM_OPS [6:4], OPS [19:8]
     - RW
     - 0
     - Element e (0 to 7). DOWN selects the descending direction, NUM_OPS the operations (1 to 6), and
       bits 9 + 2 k to 8 + 2 k of OPS hold operation k, applied first for k = 0.

.. list-table:: March operations
   :header-rows: 1

   * - Code
     - Operation
   * - 0
     - w0, write the background
   * - 1
     - w1, write the inverse background
   * - 2
     - r0, read and expect the background
   * - 3
     - r1, read and expect the inverse background

While a march runs, writes to the ``MARCH_*`` settings, ``MARCH_START``, ``LIST_LIMIT``, ``LIST_CLEAR``,
``LIST_PUSH`` and ``SELECT`` return PSLVERR. A selection in turn blocks ``MARCH_START``. When
``MARCH_STATUS.OVERFLOW`` is set, ``LIST_STATUS.OVERFLOW`` is set as well until the list is next cleared,
so a selection treats the region as overflowed. The engine uses raw reads and writes, which overwrite the
region, so you should test only a region that holds no data you need. March C- over a whole region takes
about 230,000 cycles when the PC takes a request in every cycle.

Boot flow
~~~~~~~~~

The boot flow prepares a range of regions in one or more PCs before the AXI map opens. For every PC
set in PC_MASK, in ascending order, and for every region from FIRST to LAST, it runs these steps:

1. March test with the programmed ``MARCH_*`` settings, which leaves the region's erasure list. The
   list is then stored in the carve-out.
2. Selection from profile 0 on that list, with the profile choice, the install of a new mask and a slot
   from the pools, exactly as a write to ``SELECT`` does. Without the march step, the region's list is
   first loaded from the carve-out.
3. Zero fill. When the region's profile has inline rows, the unit first invalidates the cached check
   columns of the region's slot and waits until the PC has taken the invalidate, so that no cached
   column can later be written back over the zeros. It then writes all-zero columns, data and sideband,
   to every column of the region and to every column of the region's slot. All zeros is the codeword of
   all-zero data under every profile, and also the check-column codeword of an all-zero payload, so the
   first partial write of a line and the first fill of a check column decode cleanly whatever the stack
   held before.

A step that BOOT_CTRL leaves out is skipped. With only FILL set, the flow fills the regions and the slots
that they already hold, which is how you zero a subset of regions. The march and the fill use raw writes
of the defect unit's maintenance slot at up to one column per cycle.

A region must be closed to traffic while it is filled. The fill runs only as a step of the boot flow,
and the flow closes the AXI map from the write to ``BOOT_START`` until it ends, so every region is closed
during every fill and no other fill command exists for the unit to refuse. Requests that the ports
accepted before that write can still be in the PCs, so let every outstanding AXI transaction complete
before you write ``BOOT_START``.

While ``BOOT_STATUS.BUSY`` is set the AXI map is closed. Every AXI access then gets DECERR like an access
beyond the capacity (zero read data, writes dropped). After reset the map is open, so software that
never starts the boot flow is unaffected. Writes to the defect window return PSLVERR during the flow,
except those to ``SELECT_EVENT`` and ``POOL_EVENT``.

.. list-table::
   :header-rows: 1
   :widths: 8 20 14 8 10 40

   * - Offset
     - Register
     - Field
     - Access
     - Reset
     - Description
   * - 0x2280
     - ``BOOT_CTRL``
     - MARCH [0], SELECT [1], FILL [2], PC_MASK [15:8]
     - RW
     - 0
     - Steps to run and the PCs to run them in.
   * - 0x2284
     - ``BOOT_RANGE``
     - FIRST [9:0], LAST [25:16]
     - RW
     - 0
     - First and last region, in every PC of the mask.
   * - 0x2288
     - ``BOOT_START``
     - GO [0]
     - CMD
     - 0
     - Writing 1 starts the flow. The write returns PSLVERR while the flow, a march, a selection or an
       assignment runs, when no step is set, when PC_MASK is zero or names a PC that the build does not
       have, when LAST is below FIRST, or when MARCH is set and the march settings would make
       ``MARCH_START`` fail.
   * - 0x228C
     - ``BOOT_STATUS``
     - BUSY [0], DONE [1], STEP [6:4], PC [10:8], REGION [25:16]
     - RO
     - 0
     - BUSY is set from the start until the last fill has been handed to its PC. DONE is set when the
       flow ends and cleared by the next start. STEP is the step in progress (see Boot steps below), and
       PC and REGION name the region it works on.
   * - 0x2290
     - ``BOOT_COUNT``
     - REGIONS [15:0]
     - RO
     - 0
     - Regions finished since the start.
   * - 0x2294
     - ``BOOT_CYCLES``
     - [31:0]
     - RO
     - 0
     - Cycles from the start of the flow to its end.

.. list-table:: Boot steps
   :header-rows: 1

   * - STEP
     - Name
     - Step in progress
   * - 0
     - idle
     - none, from reset, from the start until the first step begins, and after the flow ends
   * - 1
     - march
     - the march test of the region
   * - 2
     - select
     - the row selection of the region
   * - 3
     - fill
     - the zero fill of the region and its slot

When the flow ends, ``SELECT_STATUS`` and the ``MARCH_*`` results describe the last region. Check the
other regions through ``PROFILE_REFCOUNT`` and ``POOL_STATUS``. ``POOL_EVENT`` shows whether a region
found no slot, and ``SELECT_EVENT`` whether a selection failed.

Each region takes its march, its selection and its fill one after the other. The march issues 16,384
columns for every operation, the four of the closing scan included, and the fill issues 16,384 columns
for the region and 4,096 x 2^(c-1) for a class-c slot. At one column per cycle, March C- (14 operations)
takes 229,376 cycles and the fill 16,384 to 32,768 cycles, so a region takes about 246,000 to 263,000
cycles (0.51 to 0.55 ms) plus its selection, which takes at most about 10,000 cycles. In the defect unit's
testbench, with the PC taking a request in every cycle, one region with March C-, 105 records and a class-2
slot took 255,744 cycles (0.53 ms): 229,399 for the march, 1,614 for the selection, 24,576 for the fill
and 155 for the store of its 27 list columns and the steps between them. The store takes 5 cycles per
column, one column per 4 records, at least one and at most 64.

Erasure lists in the carve-out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every region of every PC keeps its erasure list in the erasure-list area of the carve-out (see the ECC
chapter, Erasure-list area). The list in the unit is a working copy of one region's list, and
``LIST_HOLDER`` names that region. A march takes the holder to its region, and ``LIST_CLEAR`` and
``LIST_PUSH`` release it, because the list then belongs to no region.

You copy the working list to a region's list in the carve-out, or back, through ``LIST_XFER``. The boot
flow stores every region's list after its march, and when it runs a selection without a march it loads
the region's list first. An online record loads the list of its region when the unit does not hold it.

.. list-table::
   :header-rows: 1
   :widths: 8 20 14 8 10 40

   * - Offset
     - Register
     - Field
     - Access
     - Reset
     - Description
   * - 0x2218
     - ``LIST_XFER``
     - REGION [9:0], PC [18:16], LOAD [24]
     - RW
     - 0
     - A write stores the working list as the list of region REGION in PC PC, or with LOAD set loads
       that list into the unit. A write while a transfer, a selection, a march, the boot flow, an
       assignment or a record intake runs, or with a PC that the build does not have, returns PSLVERR.
   * - 0x221C
     - ``LIST_HOLDER``
     - REGION [9:0], PC [18:16], HELD [24], BUSY [25], LOAD_ERROR [26]
     - RO
     - 0
     - HELD is set while the working list is the list of region REGION in PC PC. BUSY is set while a
       store or a load runs. A store ends when its last column has been handed to the PC, which orders a
       later load of the list behind it. LOAD_ERROR is set when the last load found the list's first column
       uncorrectable, written for another region or never written. The list is then loaded empty with
       ``LIST_STATUS.OVERFLOW`` set, so a selection on it takes the region to profile 7.
   * - 0x22B8
     - ``LIST_AREA``
     - QUARTERS [4:0], COLUMNS [22:16]
     - RO
     - 0x00400010
     - Quarter regions that the erasure-list area takes at the top of every PC, and the check columns
       that each region's list takes, both following from ``LIST_LIMIT``.

A store writes every column up to the one holding the last record, and always the first column. A load
reads as many columns as ``LIST_LIMIT`` gives and takes the record count from the first column. Both run
one column at a time through the maintenance port with raw writes and reads, and the unit encodes and
decodes each column under the full code itself. A store or a load of a PC whose carve-out is too small
for the area (``CARVE_K`` below QUARTERS / 4, rounded up) does nothing, and the load sets LOAD_ERROR.

Online re-profiling
~~~~~~~~~~~~~~~~~~~

The RAS unit hands the defect unit every word that it finds persistent, as an erasure record of its
region. The unit takes one record at a time:

1. It loads the region's list, unless it holds it, and adds the record. A record for a word that the list
   already holds is merged into that record, so a word seen again never grows the list. The merged
   record keeps the union of the positions, the lowest 4 of them, and the largest of the two counts and
   the number of positions in the union, saturating at 7. A new word is appended, and sets
   ``LIST_STATUS.OVERFLOW`` when the list is full.
2. It stores the list back to the carve-out, unless the record added nothing to it.
3. It checks the word, with its merged record, against the mask of the region's current profile. A
   word that passes ends the intake.
4. A word that fails starts a selection from the current mask on the whole list, as ``SELECT`` with
   FROM_CURRENT does, except that the region table is not written. A region on profile 7 is not solved
   again.
5. When the selection chooses another profile, the unit takes a slot of the new profile's class from its
   pool, the spare included, and orders the RAS unit to migrate the region. When it keeps the profile,
   the intake ends there.

The order names the region, its old entry and its new entry. While the migration runs, the new profile
counts as used (``PROFILE_BUSY``), so its mask is never rewritten under it. When the RAS unit has
enqueued the region's last line, it tells the unit to switch, and the unit writes the new entry into the
region table and the PCs' copies. When no request bound to the old profile remains, the RAS unit
releases the region. The unit then moves the region's reference from the old profile to the new one,
``MIGRATE_STATUS.BUSY`` clears, and the old slot returns to its pool once its PC has accepted the slot's
invalidate. No record is taken while a
migration is in flight.

While a record intake or a migration runs (``INTAKE_STATUS.BUSY`` or ``MIGRATE_STATUS.BUSY``), writes to
``ASSIGN``, ``SELECT``, ``POOL_CTRL``, ``POOL_CFG``, ``LIST_LIMIT``, ``LIST_CLEAR``, ``LIST_PUSH``,
``LIST_XFER``, ``MARCH_START``, ``BOOT_START`` and ``MIGRATE`` return PSLVERR. While a list transfer runs,
writes to ``LIST_LIMIT``, ``LIST_CLEAR``, ``LIST_PUSH``, ``LIST_XFER``, ``SELECT``, ``MARCH_START``,
``BOOT_START`` and ``MIGRATE`` return PSLVERR.

You can order a migration yourself through ``MIGRATE``, to any installed profile. It takes the same path
from step 5 on.

.. list-table::
   :header-rows: 1
   :widths: 8 20 14 8 10 40

   * - Offset
     - Register
     - Field
     - Access
     - Reset
     - Description
   * - 0x22A0
     - ``MIGRATE``
     - REGION [9:0], PC [18:16], PROFILE [26:24]
     - RW
     - 0
     - A write orders the migration of region REGION in PC PC to profile PROFILE. PSLVERR is returned
       while ``MIGRATE_STATUS.BUSY`` or ``ASSIGN_STATUS.INVALIDATE`` is set, while a selection, an
       assignment, a march, the boot flow, a list transfer or a record intake runs, for a PC that the build does not have, for a profile
       among 1 to 6 whose ``PROFILE_BUSY`` bit is clear, and for a profile with inline rows while
       ``POOL_CTRL.ENABLE`` is clear. A read returns the fields of the last order, whichever its source.
   * - 0x22A4
     - ``MIGRATE_STATUS``
     - BUSY [0], SWITCHED [1], NO_SLOT [2], SAME [3], FROM_RECORD [4], OLD_PROFILE [10:8], SLOT [31:16]
     - RO
     - 0
     - BUSY is set from the order until the release. SWITCHED is set when the region table has taken
       the new entry. NO_SLOT is set when the pool of the new class had no slot, so no order was sent
       and the region stayed on its profile. SAME is set when the region was already on the profile, so
       nothing was sent. FROM_RECORD is set when the order came from a record intake. OLD_PROFILE is
       the region's profile before the order, and SLOT the new entry's slot. Until an order is decided,
       a few cycles after a write to ``MIGRATE``, the fields other than BUSY still describe the previous
       order.
   * - 0x22B0
     - ``INTAKE_STATUS``
     - BUSY [0], MERGED [1], FAILED [2], ORDERED [3]
     - RO
     - 0
     - BUSY is set while a record intake runs. The other bits describe the last intake: the record was
       merged into a listed word, the word failed the current mask, and a migration was ordered.
   * - 0x22B4
     - ``INTAKE_COUNT``
     - RECORDS [15:0], FAILED [31:16]
     - RW
     - 0
     - Records taken and records whose word failed the current mask, each saturating. A write clears
       both.

A migration with no slot free raises SLOT_EXHAUSTED and sets the class's bit of
``POOL_EVENT.EXHAUSTED``, as a selection does. A selection that fails on a record raises its
``SELECT_EVENT`` bit, and the region then migrates to profile 7.
