Interface specification
=======================

This chapter specifies what you see at the ports of ``lk_hbmc``: the AXI4 slave ports, the APB4 register
port, the command-level PHY interface of each pseudo-channel (PC), and the outcome wherever two requests
meet on one address or resource. It is complete enough to build a reference model from. The registers are
listed in the register chapter and in ``sw/lk_hbmc_regs.h``.

Clock and reset
---------------

Every port is synchronous to ``clk_i`` (480 MHz, 2.083 ns). ``rst_ni`` is active low and asynchronous. It is
released to the logic through a two-stage synchronizer, so the logic leaves reset on the second rising
edge after ``rst_ni`` rises. There is one clock domain and one reset, and a reset clears the whole block:
every queued and outstanding transaction is lost, the registers return to their reset values, and the
stack contents are not touched (the controller issues nothing while in reset, so refresh stops for the
length of the reset).

While the logic is in reset, every READY output and ``apb_pready_o`` are low, and no VALID output is
asserted. After power-up the outputs are defined from the first falling edge of ``rst_ni`` or the first
rising edge of ``clk_i`` with ``rst_ni`` low, whichever comes first. The AXI READY outputs rise in the second cycle after the logic leaves reset. A manager may hold
VALID from the first cycle after ``rst_ni`` rises, and the transfer is accepted as soon as READY rises. After reset each PC runs its init sequence before it issues traffic, and
requests accepted meanwhile wait in the queues.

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
burst its B within 8,192 cycles plus 256 cycles per beat of the burst, counted from the later of its
address handshake and the completion of the older bursts that it must follow (same ID on the same port),
plus ``PHY_UPD_MAX`` (1,024) cycles for each PHY update that is acknowledged meanwhile on a PC that the
burst uses. Refresh, scrub and check-column traffic are included in the bound. Bursts with different IDs
whose data is ready are started round robin on R and B.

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
is issued before the MRS sequence.

PHY update
~~~~~~~~~~

The PHY raises ``phy_upd_req_i`` to ask for an idle interface. The PC may first issue refreshes, then
stops issuing, waits until every read in flight has returned, and raises ``phy_upd_ack_o`` within 2,048
cycles of the request. While ``phy_upd_ack_o`` is high, the PC issues nothing. The PHY must drop
``phy_upd_req_i`` within ``PHY_UPD_MAX`` (1,024) cycles of the acknowledge, and the PC then drops
``phy_upd_ack_o`` in the next cycle and resumes. Before it acknowledges, the PC holds enough refresh
credit that no refresh deadline can pass during the window.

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
     - REFAB, SRE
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

The refresh rate R is 1, 2 or 4 as ``temp_i`` says. Every bank carries a debt that grows by R / tREFI
per cycle while the PC is not in self-refresh and falls by one at each REFPB to that bank and at each
REFAB. The debt must never exceed 9, which is the current refresh plus eight postponed ones. In per-bank
mode the PC refreshes the 64 banks in turn, and in all-bank mode it issues REFAB. The controller keeps its
postponement credit in units of the 4x interval, so a rise of ``temp_i`` never finds more refreshes owed
than the new rate allows.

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
     - served oldest row hit first; no request waits past the completion bound
   * - Refresh deadline inside a row-hit streak
     - the streak is stopped and the bank refreshed before the debt limit
   * - Request in the cycle that SRE issues
     - waits for ``T_CKESR``, SRX and tXS, then is served
   * - Timing register write under traffic
     - applied per PC at its next safe point (all banks precharged, nothing in flight), reached within
       4,096 cycles
   * - Address-map write under traffic
     - new AR and AW are held until every port and PC is idle; W data for accepted AWs is still accepted
