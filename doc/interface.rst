Interface specification
=======================

This chapter specifies what you see at the ports of ``lk_hbmc``: the AXI4 slave ports, the APB4 register
port, the command-level PHY interface of each pseudo-channel (PC), and the outcome wherever two requests
meet on one address or resource. It is complete enough to build a reference model from. The registers are
listed in the register chapter and in ``sw/lk_hbmc_regs.h``.

Clock and reset
---------------

Every port is synchronous to ``clk_i`` (480 MHz, 2.083 ns). There is one clock domain and one reset.
``rst_ni`` is active low. It is asserted asynchronously and released through a two-stage synchronizer,
so the logic leaves reset at the second rising edge of ``clk_i`` after ``rst_ni`` rises. In this section,
cycle 1 is the clock cycle that starts at that edge. Every unit leaves reset at the same edge.

A reset clears the whole block. Every queued and outstanding transaction is lost, an APB transfer in
progress is abandoned, and the registers return to their reset values. The controller does not keep the
memory contents across a reset. It issues nothing while in reset, so refresh stops for the length of the
reset, and whether the stack keeps its contents through the PHY's init sequence depends on the PHY (a
self-refresh exit keeps them, a reset of the stack does not). Unless your PHY keeps them, you must treat
every line as undefined after a reset and write the data that you need again. Even when it does, a write
whose B was returned before the reset is lost if it had not reached the stack, and every byte that it
covers then reads back its old or its new value. The reset also returns every region to profile 0,
clears the profiles, the region table and the slot pools, and drops the check columns that the cache held
dirty, so before you give a region a degraded profile again you must zero fill it and its slot (see the
Inline ECC chapter, Connection in the pseudo-channel).
After power-up the outputs are defined from the first falling edge of ``rst_ni`` or the first rising edge
of ``clk_i`` with ``rst_ni`` low, whichever comes first.

.. list-table::
   :header-rows: 1

   * - Port
     - While in reset
     - After reset
   * - AXI slave ports
     - ``s_awready_o``, ``s_wready_o``, ``s_arready_o``, ``s_bvalid_o`` and ``s_rvalid_o`` are low.
     - READY is low in cycle 1 and may rise from cycle 2. A manager may hold VALID from the cycle after
       ``rst_ni`` rises, and the transfer is accepted in the first cycle in which READY is high.
   * - APB4 port
     - ``apb_pready_o`` and ``apb_pslverr_o`` are low and ``apb_prdata_o`` is zero.
     - A transfer whose setup phase is in cycle 1 or later completes as described in the register chapter.
       A transfer that was set up earlier and is still waiting in cycle 1 is decoded there, as if its
       setup phase were in cycle 1. ``apb_pready_o`` then rises in cycle 2 for the controller window and
       in cycle 3 for the RAS and defect windows.
   * - PHY row and column slots
     - NOP, from the cycle in which reset is asserted. Commands that had not reached the slots are dropped.
     - NOP until the init sequence issues its MRS commands.
   * - ``phy_wdata_o``, ``phy_wsb_o``
     - Undefined.
     - Defined only in the cycle of a WR or WRA.
   * - ``phy_init_req_o``
     - Low.
     - Rises in cycle 2 while ``INIT_CTRL.START`` is set, which is its reset value.
   * - ``phy_upd_ack_o``
     - Low.
     - Low until the init sequence has ended and the PHY asks for an update.
   * - ``phy_rvalid_i``, ``phy_rdata_i``, ``phy_rsb_i``
     - Ignored.
     - Ignored until the PC's init sequence ends, so data of reads issued before the reset is dropped.
   * - ``irq_o``
     - Low.
     - Low until an interrupt source is enabled and raised.

A reset can leave the stack in power-down or self-refresh, or with banks open. The PHY's init sequence
(from ``phy_init_req_o`` to ``phy_init_done_i``) must return the stack to the idle state with every bank
precharged, because the PC then issues MRS and REFAB without PDX, SRX or PREA. A PC enters self-refresh
only with no dirty check column, so a stack that keeps its contents through a reset in self-refresh holds
check bits that match its data. Requests accepted before the init sequence ends wait in the queues.

Top-level ports
---------------

Per-port signals are packed arrays indexed by port, and per-PC signals are indexed by PC.

.. list-table::
   :header-rows: 1

   * - Group
     - Signals
     - Notes
   * - Clock, reset
     - ``clk_i``, ``rst_ni``
     -
   * - AXI AW
     - ``s_awvalid_i``, ``s_awready_o``, ``s_awid_i`` [8], ``s_awaddr_i`` [33], ``s_awlen_i`` [8], ``s_awsize_i`` [3], ``s_awburst_i`` [2], ``s_awlock_i``
     - AxCACHE, AxPROT, AxQOS, AxREGION and user signals are not present
   * - AXI W
     - ``s_wvalid_i``, ``s_wready_o``, ``s_wdata_i`` [512], ``s_wstrb_i`` [64], ``s_wlast_i``
     -
   * - AXI B
     - ``s_bvalid_o``, ``s_bready_i``, ``s_bid_o`` [8], ``s_bresp_o`` [2]
     -
   * - AXI AR
     - ``s_arvalid_i``, ``s_arready_o``, ``s_arid_i`` [8], ``s_araddr_i`` [33], ``s_arlen_i`` [8], ``s_arsize_i`` [3], ``s_arburst_i`` [2], ``s_arlock_i``
     -
   * - AXI R
     - ``s_rvalid_o``, ``s_rready_i``, ``s_rid_o`` [8], ``s_rdata_o`` [512], ``s_rresp_o`` [2], ``s_rlast_o``
     -
   * - APB4
     - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``, ``apb_paddr_i`` [16], ``apb_pwdata_i`` [32], ``apb_pstrb_i`` [4], ``apb_pready_o``, ``apb_prdata_o`` [32], ``apb_pslverr_o``
     - PPROT is not present
   * - PHY row slot
     - ``phy_row_cmd_o`` [4], ``phy_row_bank_o`` [6], ``phy_row_addr_o`` [14]
     - per PC
   * - PHY column slot
     - ``phy_col_cmd_o`` [3], ``phy_col_bank_o`` [6], ``phy_col_addr_o`` [4], ``phy_wdata_o`` [512], ``phy_wsb_o`` [64]
     - per PC
   * - PHY read
     - ``phy_rvalid_i``, ``phy_rdata_i`` [512], ``phy_rsb_i`` [64]
     - per PC
   * - PHY control
     - ``phy_init_req_o``, ``phy_init_done_i``, ``phy_upd_req_i``, ``phy_upd_ack_o``
     - per PC
   * - Temperature
     - ``temp_i`` [2]
     - 0 for 1x refresh rate, 1 for 2x, 2 and 3 for 4x
   * - Interrupt
     - ``irq_o``
     - level, active high

AXI4 slave ports
----------------

Each port accepts one AR and one AW per cycle and up to 64 outstanding read bursts and 32 outstanding
write bursts. Every burst type (FIXED, INCR, WRAP), length (1 to 256 beats, WRAP 2, 4, 8 or 16) and size
(1 to 64 bytes) is supported, with unaligned start addresses for FIXED and INCR. A burst type of 3 is
treated as INCR. A port sustains one R beat and one W beat per cycle.

Responses
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Read
     - Write
   * - Normal
     - OKAY
     - OKAY
   * - Exclusive access (AxLOCK = 1)
     - OKAY
     - OKAY, and the write is performed
   * - Beat outside the capacity or inside the carve-out
     - DECERR on that beat, data zero
     - the beat is not written, and B is DECERR
   * - Beat whose line is uncorrectable after retry, or poisoned
     - SLVERR on that beat, data undefined
     - not applicable
   * - Beat with no strobe set
     - not applicable
     - the beat is not written

A burst that reaches past the capacity is served beat by beat, so the beats inside are read or written
normally. The other beats of a burst with one SLVERR beat are unaffected. EXOKAY is never returned. An
AxSIZE above 6 is treated as 64 bytes.

Every R beat carries the whole 64-byte line that holds its address, so the byte lanes outside a narrow
beat hold the other bytes of that line. Write strobes are applied exactly as given, including strobes
outside the active lanes of a narrow beat. Consecutive narrow beats of one burst to one line are merged
into one line write. Beats that arrive before their AW are written one line write each, with the same
result.

The capacity of the block is ``NUM_PCS x (1024 - K)`` MiB, where K is the carve-out size in regions
(register ``CARVE_K``). An address is outside the capacity when its PC-local region index (row bits 13 to
4) is ``1024 - K`` or more, or when it has address bits set above the range that ``NUM_PCS`` uses.
A PC holds 1 GiB, so the full build uses all 33 address bits and the reduced build needs bits 32 and 31 to
be zero.

Ordering
~~~~~~~~

* Read bursts with the same ID complete in AR order, and B responses with the same ID in AW order.
  Transactions with different IDs may complete in any order.
* The beats of one read burst are returned in order and are never interleaved with beats of another
  burst.
* W data may arrive before its AW. W beats are in AW order, as AXI4 requires.
* B is returned once every beat of the burst has been accepted into its PC's queue. A read whose AR
  handshake follows that B returns the written data, from any port.
* A read and a write of the same byte that are both outstanding, with the read's AR handshake before the
  write's B, may return the old or the new value of each beat. A beat never returns a mix of values within
  one 64-byte line other than the bytes of writes that had been accepted, and successive reads with one
  ID never see a line go back to an older value.
* Two writes of the same byte from different ports that are both outstanding leave one of the two values.
  Writes with the same ID from one port take effect in AW order.

Completion bound
~~~~~~~~~~~~~~~~

When the manager keeps RREADY and BREADY high, every read burst returns its last beat and every write
burst its B within the sum below. The count
starts at the latest of the burst's address handshake, the completion of the older bursts that it must
follow (same ID on the same port), and for a write its last W beat. A beat is outstanding from its burst's
address handshake until it returns on R, or for a write until the burst's B. The burst's PCs are the PCs
that its own beats go to, together with the PCs of every other burst of its port in the same direction
(read or write) that is outstanding when the count starts.

.. list-table::
   :header-rows: 1

   * - Term
     - Cycles
   * - Base
     - 8,192
   * - Each beat of the burst
     - 256
   * - Each beat of any port outstanding at the start for one of the burst's PCs, the burst's own included
     - 512
   * - Each beat of the burst's own port outstanding at the start for one of the burst's PCs, the burst's
       own included, once more for each of ``NUM_PORTS`` x ``NUM_PCS`` - 1 lines of other ports (63 in
       the full build, 3 in the reduced build)
     - 512
   * - Each PHY update request raised meanwhile on one of the burst's PCs, acknowledged or abandoned
     - 2,048 + ``PHY_UPD_MAX`` (3,072)
   * - Each write of ``TIMING_APPLY`` meanwhile
     - 4,096
   * - Each maintenance request (a scrub, a migration line, or a maintenance or raw access of the defect
       unit) that one of the burst's PCs takes into its queue meanwhile
     - 64
   * - For a read, each cycle from the start to its first beat in which R carries another burst of its
       port, counted from that burst's first beat to its last
     - 1

Refresh and check-column traffic are included. The terms follow from the rules of the port, the switch
and the scheduler with the default parameter set, as below.

The port splits bursts into line requests in AR or AW order, and a line request leaves only with a free
reorder-buffer slot or write-data buffer entry. Those are held by the port's other bursts in the same
direction, which wait on their own PCs, so those PCs count. R carries one read burst at a time, and
bursts with different IDs whose first beat is ready are started round robin over the 64 reorder-buffer
slots, so at most 63 bursts start ahead of a ready burst. A burst that has started holds R until its last
beat, so a read may wait behind a burst of another ID that started after it. That time is the last term,
and every such burst meets its own bound. B carries one beat per burst and holds no other burst.

In the switch each PC grants the ports round robin, and only an accept in the first iSLIP iteration moves
the pointers past the matched port. A PC whose grant is declined moves its pointer onto the declining port
and keeps a credit for it, so it grants that port again in the next cycle. A port that holds a grant accepts
one in every cycle, round robin over the PCs that grant it, so it declines one PC at most ``NUM_PCS`` - 1
times in a row. Once a line is the oldest of its port for its PC, each other port is therefore matched
ahead of it at most once in the first iteration before the pointer reaches the line's port, and while the
pointer rests on a port, that port declines at most ``NUM_PCS`` - 1 times, each time letting one line of
another port through in the second iteration. That is at most ``NUM_PORTS`` x ``NUM_PCS`` - 1 lines of
other ports ahead of each line of the burst's port, hence the second count. A write that finds its PC out
of write credits waits for the PC to hold its credits for it, which the ports get in turn, and then for a
credit to return. The writes that hold the credits are ahead of it and counted, and reads of other ports
that pass it meanwhile are among the at most 63 entries that its PC can hold ahead of it on arrival.

The PC's input queue is in order, and the oldest entry of its scheduler becomes urgent once it has been
queued for ``SCHED_CFG.AGE_CAP`` (256) cycles. An oldest entry that waits for its check column has its
fill or writeback made urgent in its place. From then on every entry ahead of a request is served one
after the other at worst, each as an urgent head, which takes at most the cycles below on its bank.

.. list-table::
   :header-rows: 1

   * - Step of an urgent head
     - Cycles
   * - Urgency reaches the registered candidates
     - 3
   * - Close a row opened for a younger entry (tRAS from its ACT, or WL + 2 + tWR after a write)
     - 16
   * - tRP, tRCD and the four-activate window
     - 22
   * - Turn of direction (WL + 2 + tWTR_L)
     - 10
   * - Forced turns to writes ahead of an urgent read (microarchitecture chapter, Read and write direction)
     - 32
   * - Forwards that a full write owes when it becomes urgent, one per cycle
     - 63
   * - RD to its decode (RL and the capture and decode stages)
     - 16
   * - Write phase of a partial write after its decode
     - 10
   * - Repeat of an uncorrectable read, which activates its row again
     - 34
   * - Check-column fill and writeback of a degraded line, each a row miss
     - 134
   * - REFPB of its own bank (tRFCpb and a PRE)
     - 103
   * - Sum
     - 443

A SID has 16 banks, and the REFPBs of the other 15 delay row commands by tRREFD (4) each. At the 4x rate
each bank is refreshed every tREFI / 4 (468) cycles, so they take 60 of every 468 cycles, and 443 cycles
of work take at most 509, within the 512 of each beat ahead. The base covers the age cap, the path
through the units, a bank that owes 8 refreshes, and the turn and pipeline stages at the start and end of
the burst.

A maintenance read past ``MAINT_CFG.AGE_CAP`` goes ahead of host requests and holds back the younger
requests of its bank until it issues, and maintenance writes past that cap can turn the PC to writes
(microarchitecture chapter, Maintenance cap). Under host load a PC takes at most one maintenance request per
``MAINT_CFG.AGE_CAP`` cycles, after a first batch of up to 8. A PHY update request stops the PC for at most
2,048 cycles before its acknowledge and ``PHY_UPD_MAX`` after it (see PHY update), and a timing apply
reaches its safe point within 4,096 cycles. Only the last four terms grow while a burst waits. PHY updates
are driven by the PHY and timing applies by software, maintenance requests are spaced by the cap, and the
bursts ahead of a read on R are limited by the round robin, so a burst that keeps waiting while others are
served exceeds the bound.

A read that meets its PC in power-down or self-refresh has a tighter bound, stated against A. A is the
latency, from the AR handshake to the last beat, of the same burst sent to a closed bank of an active PC
that holds no other request and issues no other command meanwhile. A single-beat read has A = 14 + tRCD
+ RL, which is 31 cycles with the default set. The read meets a state if its PC is in that state, or
waking from it, at any cycle from the read's AR handshake to its last beat. This includes a read whose AR
handshake comes shortly before the PDE or SRE, because a request reaches its PC some cycles after the
handshake (see Power-down and self-refresh). Counted from the AR handshake, the last beat returns within
A plus the extra cycles below.

.. list-table::
   :header-rows: 1

   * - State met
     - Extra cycles
     - Default set
   * - Power-down
     - 2 tXP + 2
     - 10
   * - Self-refresh
     - ``T_CKESR`` + tXS + 2
     - 183

In power-down, PDX may have to wait tXP after the PDE before it, and the ACT waits tXP after PDX (4 + 4).
In self-refresh, SRX waits ``T_CKESR`` after SRE and the ACT waits tXS after SRX (8 + 173). The last two
cycles are the exit decision and its row slot.

Refresh adds to this only as follows. For each refresh command issued from the AR handshake to the last
beat, add tRFCpb (96) for a REFPB to the read's bank, tRREFD (4) for a REFPB to another bank, and tRFCab
(168) for a REFAB. A REFPB to the read's bank that issued less than tRFCpb before the AR handshake adds
tRFCpb as well. Owed refreshes are held back behind the queue after PDE and SRE (see Power-down and
self-refresh), so at most one refresh command issues after a waking read is queued. A PHY update
acknowledged meanwhile adds ``PHY_UPD_MAX``. With per-bank refresh and the default set, a read
that wakes its PC from power-down therefore returns within A + 10 cycles, or A + 110 when its own bank
was being refreshed and one more refresh issued.

Pseudo-channel geometry
-----------------------

A PC holds 4 SIDs x 4 bank groups x 4 banks, so 64 banks in 16 groups (group = SID x 4 + bank group,
bank = group x 4 + bank in group). Each bank has 16,384 rows of 16 columns of 64 bytes. A PC therefore
holds 1 GiB, and each column carries 512 data bits and 64 sideband bits. The address map is described in
the microarchitecture chapter and programmed by register ``MAP_CFG``.

The column slot carries one 64-byte column per cycle, 30.72 GB/s at 480 MHz. The PC's 32 pins at
6.4 Gb/s carry 25.6 GB/s, so the slot is 20 percent faster than the pins, and the bandwidth targets are
stated in column slots used.

PHY interface
-------------

Each PC has one row slot and one column slot per cycle. A slot whose command is NOP carries nothing.

.. list-table::
   :header-rows: 1

   * - Row command
     - Code
     - Fields
   * - NOP
     - 0
     -
   * - ACT
     - 1
     - bank, row
   * - PRE
     - 2
     - bank
   * - PREA
     - 3
     -
   * - REFAB
     - 4
     -
   * - REFPB
     - 5
     - bank
   * - MRS
     - 6
     - register in bank, value in row
   * - PDE, PDX
     - 7, 8
     -
   * - SRE, SRX
     - 9, 10
     -

.. list-table::
   :header-rows: 1

   * - Column command
     - Code
     - Fields
   * - NOP
     - 0
     -
   * - RD, RDA
     - 1, 2
     - bank, column
   * - WR, WRA
     - 3, 4
     - bank, column, ``phy_wdata_o``, ``phy_wsb_o`` in the same cycle

Write data travels in the cycle of its WR, and the PHY applies it WL cycles later. The PHY returns the
data of each RD on ``phy_rvalid_i`` exactly RL cycles after the RD slot, in command order. RDA and WRA
precharge the bank at the earliest cycle at which a PRE would be legal.

Init
~~~~

After reset each PC asserts ``phy_init_req_o`` and holds it until the PHY asserts ``phy_init_done_i``,
which then stays high. The PC then issues MRS to registers 0 to 3 with the values RL, WL, tWR and tRTP,
at least ``T_MRD`` (8) cycles apart, then REFAB, and waits tRFCab before its first ACT. No other command
is issued before the MRS sequence. The init sequence ends tRFCab after the REFAB reaches the row slot.
A read of ``INIT_STATUS`` set up in that cycle or later shows the PC done.

PHY update
~~~~~~~~~~

The PHY raises ``phy_upd_req_i`` to ask for an idle interface. If the PC's refresh credit is short, it
first issues refreshes until it is not. It then stops issuing, waits until every read in flight has
returned, and raises ``phy_upd_ack_o`` within 2,048 cycles of the request, or of the end of the init
sequence for a request that came earlier. While ``phy_upd_ack_o`` is high, the PC issues nothing. The PHY
must drop ``phy_upd_req_i`` within ``PHY_UPD_MAX`` (1,024) cycles of the acknowledge, and the PC then drops
``phy_upd_ack_o`` in the next cycle and resumes. The PHY may drop ``phy_upd_req_i`` before the acknowledge,
which abandons the update. ``phy_upd_ack_o`` can then be high only in the first cycle in which the request
is low. Before it acknowledges, the PC holds enough refresh credit that no refresh deadline can pass during
the window.

A PC in power-down or self-refresh acknowledges without PDX or SRX and stays in that state through the
update. Only a PC in power-down whose credit is short leaves power-down first to refresh. A request that
arrives while ``phy_upd_ack_o`` is high waits until the PC resumes.

Power-down and self-refresh
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each PC enters power-down and self-refresh on its own idle count, which is the number of cycles since
the PC last held a request. The count is zero while the PC's queue, intake, write-data store or read path
holds anything, before its init sequence ends and while a timing apply is pending. Refresh and PHY
updates do not restart it.

When the count has reached ``PD_IDLE`` with ``POWER_CFG.PD_EN`` set, the PC starts an entry in the first
cycle in which it is also quiet, which means all of these hold:

* no host or maintenance request is presented to it,
* no refresh is owed (in per-bank mode no bank owes one, in all-bank mode not every bank owes one),
* no PHY update is pulling in refreshes.

The PC then stops its queue, issues PREA if a bank is open, and issues PDE once tRP allows. When the count
reaches ``SR_IDLE`` with ``POWER_CFG.SR_EN`` set, an active PC enters self-refresh the same way with SRE.
A PC in power-down issues PDX, waits tXP and issues SRE, and the refreshes it owes at that point are
carried into self-refresh. A request that arrives before PDE or SRE issues cancels the entry (a PREA
already issued stays). Writes to ``POWER_CFG``, ``PD_IDLE`` and ``SR_IDLE`` act at the next entry, so
clearing an enable does not wake a PC.

A host request reaches its PC at the earliest two cycles after its AR or AW handshake. The PC decides to
issue PDE or SRE from its state of one cycle, and the command reaches the row slot six cycles after that
cycle. A request whose handshake comes 8 or more cycles before the PDE or SRE would reach the row slot
therefore cancels the entry. With a handshake 7 or fewer cycles before it, the PDE or SRE issues and the
request waits for the exit.

A PC enters self-refresh only with no dirty check column. Once it has been idle for ``CCOL_IDLE`` cycles
it writes back every dirty check column, and it goes on doing so until a host or maintenance request
arrives. When no request arrives, the writeback of the last dirty check column of a PC reaches the PHY
within ``CCOL_IDLE`` + ``CMD_DELAY`` + RL + 8,448 cycles of the PC's last data column at the PHY
(``CCOL_IDLE`` + 8,461 with the default set). The 8,448 cycles are the base of the completion bound
and the term of one beat, which cover each writeback of a PC that holds no request. A PC whose idle count reaches ``SR_IDLE`` with dirty check columns waits for the
writebacks and then for ``SR_IDLE`` idle cycles more before its SRE.

.. list-table::
   :header-rows: 1

   * - State
     - Leaves on
     - Exit
   * - Power-down
     - a request, a pending timing apply, or refresh credit running out (a bank would owe more than the
       pull-in level of the microarchitecture chapter, 4 with the default tREFI)
     - PDX no earlier than tXP after PDE, then the first other command no earlier than tXP after PDX
   * - Self-refresh
     - a request or a pending timing apply
     - SRX no earlier than ``T_CKESR`` (8) after SRE, then the first other command no earlier than tXS
       after SRX

Here a request is a host read or write, or a maintenance request such as a patrol scrub. A change of
``temp_i`` does not wake a PC.

In power-down the owed refreshes grow as in the active state, so a PC that stays idle leaves power-down
when its credit runs out, refreshes until nothing is owed and enters power-down again without waiting for
a new idle time. This happens about every 4 tREFI / R cycles (7,488 at the default tREFI and the 1x
rate). In self-refresh the stack refreshes itself, the owed refreshes do not change, and they grow again
from SRX, including during tXS.

At the 4x rate a powered-down PC leaves about every tREFI, and it then spends several hundred cycles
paying what it owes, because the REFPBs to one bank must be tRFCpb apart. It enters again only in a cycle
in which nothing is owed, so it spends a smaller share of an idle period in power-down than at 1x. In the
top-level testbench with the default set, a PC that was in power-down when the rate rose to 4x entered
power-down once more in the next three intervals (5,616 cycles). This is accepted, because an entry
with refreshes owed would only make the next power-down end sooner.

After PDE or SRE, owed refreshes that are not urgent do not take the row slot from queued requests. They
wait until the queue is empty, or until the requests have been queued for tRFCpb + 160 cycles in total
after the entry (256 with the default set), whichever comes first. Urgent refreshes and the pull-in of a
PHY update are not held back. No refresh is urgent at a wake. A PC leaves power-down when a bank comes to
owe 5, and it enters self-refresh owing at most 4 per bank, so a bank owes at most 5 after tXS, well below
the urgent 8.

``POWER_STATUS`` reads 1 from PDE until PDX and 2 from SRE until SRX. It reads 3 from PDX until tXP after
it, or from SRX until tXS after it, which is the first cycle in which the PC may issue another command,
and 0 from then on. The register shows every change 3 cycles before it happens at the PHY row slot,
including the return to 0, which has no command. A read returns the value of its setup cycle, so a read
set up in cycle s shows the state of the row slot in cycle s + 3.

Timing rules
~~~~~~~~~~~~

All parameters are in controller cycles and programmable (see the parameter set). "Group" is the bank
group within its SID, and rules marked "SID" apply between banks of the same SID only. A column command's
data burst occupies one cycle at WL (write) or RL (read) after the command. The turnarounds are counted
on the data bus, so tWTR runs from the end of the write burst to the read command, and tRTW is the gap
between the end of a read burst and the start of a write burst.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Scope
     - Minimum spacing
   * - ACT
     - RD, WR, RDA, WRA
     - same bank
     - tRCD
   * - ACT
     - PRE
     - same bank
     - tRAS
   * - ACT
     - ACT
     - same bank
     - tRC
   * - ACT
     - ACT
     - same group / other group of the SID
     - tRRD_L / tRRD_S
   * - ACT
     - fifth ACT
     - SID
     - tFAW (at most four ACTs in any tFAW window)
   * - PRE (or auto-precharge)
     - ACT, REFPB
     - same bank
     - tRP
   * - PRE, PREA (or auto-precharge)
     - REFAB, PDE, SRE
     - any bank
     - tRP
   * - RD, RDA
     - PRE (or auto-precharge)
     - same bank
     - tRTP
   * - WR, WRA
     - PRE (or auto-precharge)
     - same bank
     - WL + 1 + tWR
   * - column
     - column
     - same group / any other group
     - tCCD_L / tCCD_S
   * - WR, WRA
     - RD, RDA
     - same group / other group
     - WL + 1 + tWTR_L / WL + 1 + tWTR_S
   * - RD, RDA
     - WR, WRA
     - any bank
     - RL + 1 + tRTW - WL
   * - REFAB
     - any command but NOP
     - all banks
     - tRFCab
   * - REFPB
     - ACT, REFPB
     - same bank
     - tRFCpb
   * - REFPB
     - REFPB, ACT
     - other bank of the SID
     - tRREFD
   * - PDE
     - PDX
     - PC
     - tXP
   * - PDX
     - any command but NOP
     - PC
     - tXP
   * - SRE
     - SRX
     - PC
     - ``T_CKESR`` (8)
   * - SRX
     - any command but NOP
     - PC
     - tXS

The bank-state rules: ACT needs a closed bank, RD, WR and PRE an open one (PRE to a closed bank is
not issued), REFPB a closed bank, REFAB, PDE with all banks closed, and SRE all banks closed. Between PDE
and PDX, and between SRE and SRX, only NOP is issued. A column command may not issue to a bank whose
auto-precharge is pending. Each cycle carries at most one row and one column command.

Refresh deadline
~~~~~~~~~~~~~~~~

The refresh rate R is 1, 2 or 4 as ``temp_i`` says. Every bank carries a debt that is zero at the end of
the init sequence, because its REFAB refreshed every bank. From then on the debt grows by R / tREFI per
cycle while the PC is not in self-refresh, and it falls by one at each REFPB to that bank and at each
REFAB. The debt must never exceed 9, which is the current refresh plus eight postponed ones. In per-bank
mode the PC refreshes the 64 banks in turn, and in all-bank mode it issues REFAB. The controller keeps its
postponement credit in units of the 4x interval, so a rise of ``temp_i`` never finds more refreshes owed
than the new rate allows.

You can change ``REFRESH_CFG.ALL_BANK`` at any time. When it is set, the controller raises the owed count
of every bank to the highest count of any bank in the PC, but to no more than 7, because a REFAB pays one
refresh of every bank and banks left apart by per-bank refresh would never all owe at once. A bank that owes
8 at the switch keeps its count and is refreshed at once. The PC may therefore issue a few REFABs before it
is idle again. Clearing ``ALL_BANK`` keeps the counts.

Default parameter set
---------------------

Every test and every measurement uses this set, which is also the reset value of the timing registers.

.. list-table::
   :header-rows: 1

   * - tRCD
     - tRP
     - tRAS
     - tRC
     - tRRD_S/L
     - tFAW
     - tCCD_S/L
     - tWTR_S/L
     - tRTW
     - tWR
     - tRTP
     - tREFI
     - tRFCab
     - tRFCpb
     - tRREFD
     - tXP
     - tXS
     - RL
     - WL
   * - 7
     - 7
     - 16
     - 23
     - 1/2
     - 8
     - 1/2
     - 2/4
     - 3
     - 8
     - 3
     - 1872
     - 168
     - 96
     - 4
     - 4
     - 173
     - 10
     - 4

The values are typical nanosecond figures of a 6.4 Gb/s HBM3-class part converted to 480 MHz cycles and
rounded up, except tCCD_S, which is 1 because the slot carries one column per cycle. RL and WL must equal
the PHY's fixed latencies.

Requests on one address or resource
-----------------------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Read after B of a write to the same line, any port
     - returns the written data
   * - Read and write of one line both outstanding
     - either value per beat, as under Ordering
   * - Two same-ID reads of one line
     - the second never returns older data than the first
   * - Full-line write, then read of that line, both in the queue
     - the read is answered from the write-data store
   * - Partial write over an uncorrectable line
     - the read phase is repeated once; if it fails again the line is written poisoned, and later reads
       return SLVERR until a full-line write replaces it
   * - Uncorrectable demand read
     - retried once from its queue entry; SLVERR only if the retry fails too
   * - Many requests for one bank
     - served oldest row hit first, and the oldest request of the PC goes ahead of the other requests of
       its bank once it has been queued for ``SCHED_CFG.AGE_CAP`` cycles. Every request completes within
       the completion bound, which counts the requests ahead of it when its count starts
   * - Refresh deadline inside a row-hit streak
     - the streak is stopped and the bank refreshed before the debt limit
   * - Request in the cycle that SRE issues
     - waits for ``T_CKESR``, SRX and tXS, then is served
   * - Timing register write under traffic
     - applied per PC at its next safe point (all banks precharged, nothing in flight), reached within
       4,096 cycles
   * - Address-map write under traffic
     - new AR and AW are held until every port and PC is idle; W data for accepted AWs is still accepted

Requests on one check column
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In a degraded region the inline check bits of several lines share one check column of the carve-out:
four consecutive columns in a class-1 region and two in a class-2 region. A class-3 column holds one line.
Each line owns one slot of the column, and the check-column cache writes and reads the slots of different
lines independently. Requests to different lines that share a column are therefore not ordered against
each other beyond the AXI rules under Ordering, and the table gives what you can see at the ports.
Requests to the same line follow the table above.

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Writes of two lines that share a column, from one port or two
     - each write's B comes at acceptance, and the order of their WRs is free. A later read of each line
       returns that line's own data. Neither write changes the other line's check bits or poison
   * - Read of one line and partial write of another line of the same column
     - the order is free. The read returns its own line's data, OKAY unless that line is itself
       uncorrectable or poisoned, also when the partial write finds its own line uncorrectable and writes it
       poisoned
   * - Write of a line whose column is not cached (the fill races the write)
     - the write's WR waits until the fill has landed, so the fill never replaces a newer slot. B still
       comes at acceptance. If the stored column is poisoned or fails both fill reads, every slot of the
       column is held poisoned, a full-line write clears its own line's slot and that line reads back OKAY,
       a partial write writes its line poisoned, and the other lines of the column return SLVERR until a
       full-line write replaces each of them, or, in a class-1 or class-2 column, until the column has been
       written back and refilled and the line decodes (inline ECC chapter, Poison)
   * - Fill of a column whose writeback is still queued
     - the fill enters the queue behind the writeback and reads what the writeback wrote
   * - Lookup of a column whose writeback is queued or issuing (the writeback races the lookup)
     - the lookup takes the column back from the writeback. The writeback still writes the column as it
       stands, the column stays in the cache and a later eviction writes it again. Reads return the newest
       data. You see no difference at the ports
   * - Request that needs a way held by a dirty column
     - the request waits until that column's writeback has issued, and the writeback turns the scheduler to
       writes after at most four plain reads. The wait adds to the latency and stays within the completion
       bound
   * - Requests of lines that share a column, arriving back to back
     - their lookups are accepted in consecutive cycles, and the later ones hit the column that the first
       one allocated. The column is filled once, and each line returns its own data
   * - Request of a line whose column's slot is being invalidated (a selection, an assignment or a
       migration gave the region another slot while the request was on its way)
     - the request waits in the intake until the invalidate is accepted, and the requests behind it in
       that PC wait with it. It is then served from a new fill. The wait adds to the latency and stays
       within the completion bound
   * - Reset while columns are cached dirty
     - the cached columns are lost. Lines of degraded regions written since their column was last written
       back decode against stale check bits once their region is given a degraded profile again, which is
       why the zero fill must be re-run on those regions after a reset
