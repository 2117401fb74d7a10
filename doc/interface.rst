Fernley-DMC interface specification
===================================

Fernley-DMC is a two-channel LPDDR4/LPDDR4X memory controller. Three AXI4 slave ports share two 16-bit
channels, each with one or two ranks of x16 dies or byte-mode die pairs. The controller runs from one clock
``clk`` and talks to its PHY at a 1:4 ratio, so one controller cycle spans four DRAM clocks, carries at most
one command per channel and moves 128 bits of data per channel. A BL16 burst moves 32 bytes (a chunk) in two
cycles. This document specifies everything seen at the ports and registers.

Clock and reset
---------------

All ports are synchronous to the rising edge of ``clk``. At set point 0 ``clk`` runs at 533 MHz; at lower set
points the SoC slows it by the same ratio as the DRAM clock, and it changes ``clk`` only between the fall and
the rise of ``phy_init_complete`` during a frequency-change handshake. During initialization, before refresh is
enabled, the clock may also change inside a PHY-update window, because the PHY's training unit moves the PLL
there during command-bus training.

``rst_n`` is a synchronous, active-low reset of the whole block. While it is low:

* every ready output (``s_axi_awready``, ``s_axi_wready``, ``s_axi_arready``, ``pready``, ``fc_req_ready``)
  and every valid or request output (``s_axi_bvalid``, ``s_axi_rvalid``, ``fc_rsp_valid``, ``irq``,
  ``phy_cmd_valid``, ``phy_wrdata_en``, ``phy_rddata_en``, ``phy_init_start``, ``phy_ctrlupd_req``,
  ``phy_phyupd_ack``) is low, including before the first clock edge of the reset;
* ``dram_reset_n`` is low.

Queued and in-flight transactions are dropped by reset, so the AXI masters must be reset with the controller.
DRAM contents are lost. In the first cycle after ``rst_n`` rises every AXI port and the APB port accept
transfers. ``dram_reset_n`` stays low until a sequencer script raises it. Transactions wait in the queues
until software sets ``CTRL.TRAFFIC_EN`` after initialization. The PHY keeps its own reset. Read data that it
returns after the reset for a ``phy_rddata_en`` raised before it is dropped.

Reset during a PHY handshake
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A reset withdraws every PHY request at once. ``phy_init_start``, ``phy_ctrlupd_req`` and ``phy_phyupd_ack``
are low from the fall of ``rst_n``, and ``phy_init_freq`` is 0 while ``rst_n`` is low (also before the first
clock edge of the reset) and stays 0 until a script sets it. The PHY samples ``phy_init_freq`` only when it
takes a request, so this change does not disturb a frequency change that the PHY has already taken.

=========================================================== ======================================================
State of a frequency change when ``rst_n`` falls            Outcome at the PHY
=========================================================== ======================================================
``phy_init_start`` low                                      nothing
``phy_init_start`` high, ``phy_init_complete`` still high   the request is withdrawn before it was taken. The PHY
                                                            must not take it and stays at its set point.
``phy_init_start`` high, ``phy_init_complete`` low          the request is withdrawn after it was taken (see
                                                            `PHY timing rules`_). The PHY returns to the set point
                                                            it had before the request and then raises
                                                            ``phy_init_complete``.
``phy_init_start`` high, ``phy_init_complete`` high again   the change is complete. The PHY stays at the new set
                                                            point.
=========================================================== ======================================================

A controller update ends as usual: the PHY drops ``phy_ctrlupd_ack`` once it sees the request low. If
``phy_phyupd_ack`` falls while ``phy_phyupd_req`` is high, the PHY must stop its update, because scripts may
send commands again after the reset, and keep ``phy_phyupd_req`` high if it still needs an update.

After a reset the active set point is 0 and the DRAM is in reset, but the PHY may be at any set point and may
still be finishing a withdrawn request with ``phy_init_complete`` low. The sequencer starts a handshake only
when the PHY is at rest (see the PHY instruction in `Instructions`_). The initialization script must bring the
PHY to set point 0 with a frequency-change handshake before the DRAM leaves reset.

A ``phy_phyupd_req`` that is high in the first cycle after reset counts as a rising request and is held
pending. No other event is dispatched before the first software start after reset (see `Events`_), so the PHY
update is served by the PHY-update script after the first script that software starts, ahead of any pending
switch. The PHY must keep its request high until then.

Ports
-----

AXI4 slave ports
~~~~~~~~~~~~~~~~

Each AXI signal of the top is an array indexed by port (0 to 2), for example ``s_axi_arvalid[1]``.

========================= ======= ===== ==================================================
Signal                    Dir     Width Notes
========================= ======= ===== ==================================================
``s_axi_awid``            in      4
``s_axi_awaddr``          in      34    byte address
``s_axi_awlen``           in      8     beats minus one
``s_axi_awsize``          in      3     up to 16 bytes a beat
``s_axi_awburst``         in      2     INCR and WRAP
``s_axi_awlock``          in      1     exclusive completes as normal, OKAY
``s_axi_awcache``         in      4     ignored
``s_axi_awprot``          in      3     ignored
``s_axi_awqos``           in      4     ignored (writes have no class)
``s_axi_awvalid/awready`` in/out
``s_axi_wdata``           in      128
``s_axi_wstrb``           in      16    passed to the DRAM as the write mask
``s_axi_wlast``           in      1     ignored, beats are counted from ``awlen``
``s_axi_wvalid/wready``   in/out
``s_axi_bid``             out     4
``s_axi_bresp``           out     2
``s_axi_bvalid/bready``   out/in
``s_axi_ar*``             in            as the AW group; ``arqos`` selects the class
``s_axi_rid``             out     4
``s_axi_rdata``           out     128
``s_axi_rresp``           out     2
``s_axi_rlast``           out     1
``s_axi_rvalid/rready``   out/in
========================= ======= ===== ==================================================

APB4 slave
~~~~~~~~~~

``psel``, ``penable``, ``pwrite``, ``paddr[11:0]``, ``pwdata[31:0]``, ``pstrb[3:0]``, ``pprot[2:0]``,
``prdata[31:0]``, ``pready``, ``pslverr``. ``pstrb`` and ``pprot`` are ignored (every write writes the whole
word). An access whose ``paddr[1:0]`` is not zero gets PSLVERR. ``pready`` is high in the first access cycle
of every access except a read of ``UC_DATA``, which takes one wait state: ``pready`` is low in its first access
cycle and high in its second. A refused ``UC_DATA`` read takes the wait state too and gets PSLVERR in its second
access cycle. A read of any other register returns the value that the register held in the setup cycle
(``psel`` high, ``penable`` low), because the read data is registered at the end of that cycle. Whether an
access gets PSLVERR, and whether a write meets the write rules of `Registers`_, is also decided with the state
of the setup cycle. ``prdata`` is zero in every cycle except the completing cycle of a read that gets no
PSLVERR.

Frequency-change request port and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==================== ===== ===== ==========================================================================
Signal               Dir   Width Notes
==================== ===== ===== ==========================================================================
``fc_req_valid``     in    1     request a switch to set point ``fc_req_sp``
``fc_req_ready``     out   1     high when the request can be queued (at most one pending request)
``fc_req_sp``        in    2     target set point, 0 to 2 (3 is answered with an abort)
``fc_rsp_valid``     out   1     one-cycle pulse that answers a frequency change (see `Events`_)
``fc_rsp_abort``     out   1     with ``fc_rsp_valid``: the switch did not complete
``fc_rsp_fault``     out   1     with ``fc_rsp_valid``: the script faulted, ``fc_rsp_abort`` is high too
``irq``              out   1     level, ``|(IRQ_STATUS & IRQ_ENABLE)``
==================== ===== ===== ==========================================================================

PHY interface
~~~~~~~~~~~~~

The command, write-data and read-data groups are arrays indexed by channel (0 or 1).

======================== ======= ===== =========================================================================
Signal                   Dir     Width Notes
======================== ======= ===== =========================================================================
``phy_cmd_valid``        out     1     a command in this cycle
``phy_cmd``              out     4     command code, table below
``phy_cs``               out     2     rank mask, one-hot for traffic, any non-zero mask for script commands
``phy_bank``             out     3
``phy_row``              out     18
``phy_col``              out     6     column bits C9 to C4 (C3 to C0 are zero for BL16)
``phy_ma``               out     6     mode-register address of MRW and MRR
``phy_op``               out     8     MRW data, MPC operand
``phy_wrdata_en``        out     1
``phy_wrdata``           out     128
``phy_wrdata_mask``      out     16    1 = byte not written
``phy_rddata_en``        out     1
``phy_rddata_valid``     in      1
``phy_rddata``           in      128
``phy_init_start``       out     1     shared: frequency change request
``phy_init_freq``        out     2     shared: set point of the PHY
``phy_init_complete``    in      1     shared: PHY idle (high) or changing (low)
``phy_ctrlupd_req/ack``  out/in        shared
``phy_phyupd_req/ack``   in/out        shared
``dram_reset_n``         out     1     shared, DRAM reset
======================== ======= ===== =========================================================================

=============== ==== ====================================================
Command         Code Fields used
=============== ==== ====================================================
NOP             0    none (never sent with ``phy_cmd_valid`` high)
ACT             1    cs, bank, row
RD              2    cs, bank, col
WR              3    cs, bank, col (all 32 bytes written)
MWR             4    cs, bank, col (masked write)
PRE             5    cs, bank
PREab           6    cs
REFab           7    cs
REFpb           8    cs, bank
MRW             9    cs, ma, op
MRR             10   cs, ma
PDE             11   cs
PDX             12   cs
SRE             13   cs
SRX             14   cs
MPC             15   cs, op (0x4F ZQ calibration start, 0x51 ZQ calibration latch)
=============== ==== ====================================================

Fields that a command does not use are don't care. CA encoding and CKE belong to the PHY.

PHY timing rules
~~~~~~~~~~~~~~~~

The latencies below are fields of the timing bank that is active in the cycle in which the command issues
(see `Timing banks`_). A command keeps them after a later set-point swap.

* Write data. For a WR or MWR in cycle *t*, ``phy_wrdata_en`` is high in cycles *t* + ``wrlat`` and
  *t* + ``wrlat`` + 1. The first cycle carries chunk bytes 0 to 15, the second bytes 16 to 31. WR is used only
  when every byte of the chunk is written. Otherwise MWR is used and the mask marks the bytes not written.
* Read data. For a RD or MRR in cycle *t*, ``phy_rddata_en`` is high in cycles *t* + ``rddata_en`` and
  *t* + ``rddata_en`` + 1. The PHY must return ``phy_rddata_valid`` exactly ``rdlat`` cycles after each
  ``phy_rddata_en`` cycle, with bytes 0 to 15 first. The controller never back-pressures read data. Read
  data that arrives while no read is outstanding, such as data that the PHY still owed at a reset, is ignored.
* MRR data. The mode-register value is byte 0 of the first data cycle. In byte mode the second die's value is
  byte 1. The controller reads only bytes 0 and 1 of the first data cycle, and the PHY may return any value in
  the other bytes and in byte 1 of an x16 device.
* Forwarded reads. A read served from a queued write (see `Ordering`_) sends no command to the PHY and raises
  no ``phy_rddata_en``. It still takes the read-return slot that a RD issued in its cycle would take, so it
  keeps ``ccd`` from every RD, MRR and other forward of its channel. No other timing field applies to it.
* Frequency change. The controller drives ``phy_init_freq`` and raises ``phy_init_start``. The PHY drops
  ``phy_init_complete`` to take the request (the clock may change from then on) and raises it again when
  done. The controller then drops ``phy_init_start``. The PHY must keep ``phy_init_complete`` high while it is
  idle. If the controller drops ``phy_init_start`` while ``phy_init_complete`` is low (a handshake timeout or a
  reset), the request is withdrawn. The PHY then returns to the set point it had before the request and raises
  ``phy_init_complete`` when it is back, and the clock may change until then.
* Controller update. The controller raises ``phy_ctrlupd_req``, the PHY raises ``phy_ctrlupd_ack``, the
  controller drops the request and the PHY drops the acknowledge. The PHY needs a quiet interface while
  ``phy_ctrlupd_ack`` is high, with no command and no data transfer, so a script must own the command buses
  (see `Quiesce and bus ownership`_) before it starts this handshake.
* PHY update. The PHY raises ``phy_phyupd_req``. The controller runs the PHY-update script, which raises
  ``phy_phyupd_ack`` once the command bus is quiet. The PHY drops the request and the controller drops the
  acknowledge. If the request is already low when the script starts the acknowledge, the handshake completes
  without raising ``phy_phyupd_ack``. After a PHY-update handshake that timed out, a PHY that still needs an
  update drops ``phy_phyupd_req`` for at least one cycle and raises it again. A request that stays high is not
  served again.

Transactions
------------

Chunks and address map
~~~~~~~~~~~~~~~~~~~~~~

The controller works in 32-byte chunks. Every AXI burst is split into chunks, where a chunk is a run of
consecutive beats within one 32-byte block. A WRAP burst that comes back into the block it started in
therefore makes two chunks of that block.

The chunk address is AXI address bits 33 to 5 (29 bits), and each DRAM address bit takes one of them through
the ``MAP0`` to ``MAP4`` registers: one channel bit, one rank bit, three bank bits, 18 row bits and six column
bits. Each bank bit can be XORed with a selected row bit (``BANK_XOR``). Row bits at or above
``DEV.ROW_BITS`` are zero, and the rank bit is zero with one rank. Software must program a map in which
distinct chunk addresses below the capacity give distinct DRAM addresses. The reset map is such a map.

Each front end keeps a registered copy of the map, ``DEV.ROW_BITS``, ``DEV.TWO_RANKS`` and ``CAPACITY``, which
follows the registers one cycle late. A write to one of them applies to bursts whose AR or AW handshake is at
least two cycles after the cycle in which the APB write completes. A burst is mapped chunk by chunk while it is
split and while its W beats are taken, so ``MAP0`` to ``MAP4``, ``BANK_XOR``, ``DEV.ROW_BITS`` and
``DEV.TWO_RANKS`` must be changed only while no AXI transaction is outstanding. ``CAPACITY`` is checked at the
handshake and can be changed at any time. ``DEV.REF_PER_BANK`` must be set before ``CTRL.TRAFFIC_EN`` is first
set after reset. ``rst_n`` must be held low for at least two cycles, so that the copy
holds the reset values when the reset ends.

Bursts
~~~~~~

INCR and WRAP bursts of any legal AXI length and size, narrow and unaligned, are supported. Read data of a
narrow beat is placed on the byte lanes of its address, and the other lanes are don't care. Writes honour
``wstrb``.

============================================================ ===================================================
Case                                                         Response
============================================================ ===================================================
any byte of the burst at or above ``CAPACITY``               DECERR
FIXED or reserved (3) burst type                             SLVERR
size above 16 bytes                                          SLVERR
WRAP of a length other than 2, 4, 8 or 16 beats, or with a   SLVERR
start address not aligned to the size
a DECERR case and a SLVERR case together                     DECERR
exclusive access (``axlock`` = 1)                            performed as a normal access, OKAY
all other bursts                                             OKAY
============================================================ ===================================================

An error burst makes no DRAM access. An error read returns ``arlen`` + 1 beats with the error response, in its
place in per-ID order. An error write takes and drops its W beats and returns its B in its place in AW order.

A burst must not cross a 4 KB boundary (AXI rule). An INCR burst that does is not refused. Its addresses wrap
within its 4 KB page, and it gets DECERR if its last byte, counted without the wrap, is at or above
``CAPACITY``.

Classes
~~~~~~~

A read whose ``arqos`` is at least ``SCHED1.QOS_THR`` is high priority. Writes have no class. High-priority
reads have entries, slots and queue entries kept for them and bypass best-effort traffic in every stage.
A high-priority read completes within its unloaded latency plus tRC, tRFCpb and 16 cycles, under any
best-effort load, in per-bank refresh mode. Excluded from that bound are: a high-priority read that shares its
ID with an older best-effort read, a read of several chunks that keeps no banks (see below), self-refresh exit,
and a frequency switch.

A high-priority read keeps the banks that it has entered. From the entry of its first chunk on a bank until
its last chunk has entered a channel queue, best-effort ACTs and PREs to that bank wait, over-age ones
included, also while none of the read's chunks is queued. A high-priority read is given no banks to keep if,
at its AR handshake, its port holds an older read that was given none and either has the same ID or is high
priority. It may also be given none if, after its handshake and before every older read of its port that has
the same ID or is high priority has completed, its port accepts a high-priority read that is given none.
Best-effort reads are given none. A read also stops keeping its banks, and keeps no more, from the
fourth cycle after any cycle from its AR handshake on in which its port has ``s_axi_rvalid`` high and
``s_axi_rready`` low. Such a read still counts as given banks for the reads after it.

In all-bank refresh mode a REFab of the read's rank that started before the read was seen can still stand in
front of it, so the bound there is its unloaded latency plus tRC, tRFCab and 16 cycles, with the same
exclusions. It holds while the rank's refresh interval after MR4 scaling is at least twice tRFCab + tRC + 16
cycles, which every set point of the test plan's profile meets at every MR4 rate. The read then waits for one
REFab of its rank at most (see `Refresh`_).

When R data of several IDs is ready on a port, high-priority reads are sent first and the others in round
robin. R changes to another ID only at a 32-byte address boundary, for error bursts as well as for data.

Outstanding transactions
~~~~~~~~~~~~~~~~~~~~~~~~

Each port accepts 32 reads of any mix of classes and 16 writes. A read holds an entry of the port's AR table,
which has 36 entries, from its AR handshake until its last beat enters the R output stage. That stage holds
two beats, the one on ``s_axi_rdata`` and the one behind it, so while R is stalled a port can have up to two
reads more outstanding on the bus than its table holds. A write holds an entry of the port's AW table, which
has 16 entries, from its AW handshake until its B handshake.

================= =================================================================================
Signal            High when
================= =================================================================================
``s_axi_arready`` fewer than 32 AR entries are held and the read is best effort, or fewer than 36
                  entries are held and the read is high priority
``s_axi_awready`` fewer than 16 AW entries are held
``s_axi_wready``  the beat belongs to a burst whose AW handshake was in an earlier cycle, and the burst
                  has an error response or the channel queue of the beat takes it in this cycle
================= =================================================================================

Best-effort reads therefore never hold more than 32 entries, and a high-priority read is accepted whenever
the port holds fewer than four high-priority reads, apart from the one cycle noted below. A port that holds 32
best-effort reads still takes four high-priority reads.

If the last beat of a read enters the R output stage at the end of cycle *t*, its entry is held up to cycle
*t* + 1 and free from *t* + 2. With ``s_axi_rready`` high, *t* + 2 is no later than the cycle of the read's last
R handshake. When all 36 entries are held in cycle *t* + 1, ``s_axi_arready`` stays low in cycle *t* + 2 as
well. An AW entry freed by a B handshake takes a new write in the next cycle.

``s_axi_arready`` depends on ``s_axi_arqos`` in the same cycle, through its compare with ``QOS_THR``, and on no
other AR signal. This path from input to output must be timed by the integrator. It cannot be removed because
a port that holds 32 best-effort reads must refuse a best-effort read and take a high-priority one in the same
state. ``s_axi_wready`` depends in the same cycle on ``s_axi_wvalid`` of this port and of the other ports,
through the W arbitration of the channel queues, and for a burst without error it is high only together with
``s_axi_wvalid``. Apart from the reset, ``s_axi_awready``, ``s_axi_rvalid`` and ``s_axi_bvalid`` depend only on
registers.

Ordering
~~~~~~~~

=============================================================== ===============================================
Requests that meet                                              Outcome
=============================================================== ===============================================
R of one port and one ID                                        in AR order
B of one port                                                   in AW order (so also per ID)
R or B of different IDs or ports                                order free. R beats of different IDs
                                                                interleave only at 32-byte boundaries.
read accepted after the B of a write, bytes overlapping         returns that write's data (or newer)
read and write in flight together, bytes overlapping            the read sees either the old or the new data,
                                                                byte by byte the same choice within a chunk
two writes in flight together to one byte, different ports      the later-completing one is undefined. The
                                                                byte ends with one of the two values.
two writes of one port to one byte                              the later in AW order wins
read and write of one chunk entering one channel in one cycle   the write is ordered first
read entering its channel queue in the cycle in which a write   the read is neither forwarded nor held. Its RD
of its chunk issues                                             follows the WR on the bus and returns the
                                                                written data.
read of a chunk whose newest queued write is unissued and       forwarded from that write, with no DRAM access.
writes all 32 bytes                                             Several reads can be forwarded from one write.
read of a chunk whose newest queued write is unissued and       waits until the write has issued, then reads
partial                                                         the DRAM
several writes to one chunk queued together                     each issues, in queue order (no merging)
any accepted transaction                                        completes exactly once, also across quiesce
                                                                and frequency switches
=============================================================== ===============================================

A write's B is sent once the write is ordered in its channel queue, before its data has reached the DRAM.
Any read accepted after that B is ordered behind it.

Registers
---------

Every register is 32 bits wide. An access to an unmapped address, a write to a read-only register and a write
that is refused get PSLVERR and have no effect. Reserved bits read as zero and are ignored on writes.

========== =============== ====== ================================================================================
Offset     Name            Access Fields (reset value)
========== =============== ====== ================================================================================
0x000      CTRL            rw     [0] TRAFFIC_EN (0), [1] CFG_HOLD (0)
0x004      DEV             rw     [0] TWO_RANKS (0), [1] BYTE_MODE (0), [2] REF_PER_BANK (0), [12:8] ROW_BITS (16)
0x008      CAPACITY        rw     [14:0] capacity in MiB (0x0800)
0x010      MAP0            rw     COL0 to COL5 (1, 2, 3, 4, 5, 6)
0x014      MAP1            rw     ROW0 to ROW5 (10 to 15)
0x018      MAP2            rw     ROW6 to ROW11 (16 to 21)
0x01c      MAP3            rw     ROW12 to ROW17 (22 to 25, 27, 28)
0x020      MAP4            rw     BANK0, BANK1, BANK2, RANK, CH (7, 8, 9, 26, 0)
0x024      BANK_XOR        rw     per bank bit *b*: [8b+4:8b] row bit, [8b+7] enable (0)
0x030      SCHED0          rw     [9:0] AGE_CAP cycles (256), [20:16] WR_HI (12), [28:24] WR_LO (4)
0x034      SCHED1          rw     [9:0] IDLE_CLOSE cycles after the bank's last CAS, 0 never (64), [19:16] QOS_THR (12)
0x040      REF             rw     [3:0] POSTPONE_MAX (8), [7:4] PULLIN_MAX (2), [31:16] MR4_INTERVAL (0)
0x044      PWR             rw     [9:0] PD_IDLE cycles, 0 never (0), [31:16] SR_IDLE, 0 never (0)
0x048      PWR_CTRL        rw     [1:0] SR_REQ, one bit per rank (0)
0x04c      MR4_TABLE       rw     one 4-bit entry per MR4 rate code (0xC401_2333)
0x060      SEQ_CTRL        wo     [0] START, [1] FC_REQ, [3:2] FC_SP; reads as zero
0x064      SEQ_START       rw     [9:0] start address (0)
0x068      SEQ_ENTRY01     rw     [9:0] switch entry for set point 0, [25:16] for set point 1 (0)
0x06c      SEQ_ENTRY2U     rw     [9:0] switch entry for set point 2, [25:16] PHY-update entry (0)
0x070      UC_ADDR         rw     [9:0] microcode address (0)
0x074      UC_DATA         rw     microcode word at UC_ADDR
0x080      STATUS          ro     [1:0] ACTIVE_SP, [2] SEQ_IDLE, [3] SEQ_HALTED, [4] SEQ_OWNS_BUS, [25:16] SEQ_PC
0x084      REF_STATUS      ro     debt and power states, below
0x088      SEQ_RESULT      ro     [15:0] last script MRR result of ch0, [31:16] of ch1 (0)
0x090      IRQ_STATUS      rw1c   [0] FC_DONE, [1] FC_ABORT, [2] SEQ_FAULT, [3] OVERTEMP, [4] REF_OVERDUE (0)
0x094      IRQ_ENABLE      rw     same bits (0)
0x098      Q_STATUS        ro     [5:0] read queue ch0, [13:8] read queue ch1, [20:16] write queue ch0,
                                  [28:24] write queue ch1 (entries in use)
0x09c      ID              ro     0x464C_0100
0x100      TBANK0          rw     timing bank 0, ten words
0x140      TBANK1          rw     timing bank 1, ten words
0x180      TBANK2          rw     timing bank 2, ten words
========== =============== ====== ================================================================================

Field details:

* ``MAP0`` to ``MAP4`` hold six 5-bit fields per word at bits [4:0], [9:5], [14:10], [19:15], [24:20] and
  [29:25]. Each field is the index (0 to 28) of the chunk-address bit, which is AXI address bit index + 5. A
  field of 29 or more selects a constant zero.
* ``BANK_XOR`` uses the row bit after the ``ROW_BITS`` rule, so a row bit at or above ``ROW_BITS`` XORs zero.
  A row index of 18 or more leaves the bank bit unchanged.
* ``CAPACITY`` bounds the address space: a burst with any byte at or above ``CAPACITY`` x 2^20 gets DECERR.
* ``POSTPONE_MAX`` values above 8 act as 8. ``MR4_INTERVAL`` and ``SR_IDLE`` count in units of 16 cycles.
* ``MR4_TABLE`` entry *c* at bits [4c+3:4c] applies while the worst MR4 rate code read is *c*: [1:0] SCALE of
  the refresh interval (0: x0.25, 1: x0.5, 2: x1, 3: x2), [2] DERATE, [3] OVERTEMP (raises the OVERTEMP
  interrupt). The reset table refreshes at x2 for codes 0 to 2, x1 for code 3, x0.5 for code 4, x0.25 for
  codes 5 to 7, with derating for codes 6 and 7 and over-temperature for code 7. Before the first MR4 result
  of a rank, its interval is not scaled (x1).
* ``REF_STATUS``: refresh debt per rank as a signed 4-bit value saturated to -8 to +7, ch0 rank 0 at [3:0],
  ch0 rank 1 at [7:4], ch1 rank 0 at [11:8], ch1 rank 1 at [15:12]. [17:16] derating active per channel
  (from the MR4 table only), [21:18] power-down and [25:22] self-refresh, in the order ch0 rank 0, ch0 rank 1,
  ch1 rank 0, ch1 rank 1.
* ``SEQ_RESULT``: each half holds bytes 0 and 1 of the first data cycle of the last MRR that a script issued
  on that channel. MR4 polls of the refresh unit do not change it.
* ``Q_STATUS``: an issued read entry leaves the read count one cycle after its issue. The write count is the
  number of allocated write entries, whether filling, queued, or issued with data still to send or forwards
  still to copy.
* ``SEQ_CTRL.START`` queues a software start at ``SEQ_START``. ``SEQ_CTRL.FC_REQ`` queues a frequency change to
  ``FC_SP``, as the request port does.
* ``UC_ADDR`` increments by one after every accepted ``UC_DATA`` access. ``UC_DATA`` writes and reads are
  accepted only while ``CFG_HOLD`` is set and the sequencer is idle.

Write rules:

============================================================= ===========================================
Write                                                         Accepted when
============================================================= ===========================================
the timing bank of the active set point                       ``TRAFFIC_EN`` = 0
a timing bank of an inactive set point                        ``CFG_HOLD`` = 1 and the sequencer is idle
``UC_DATA``                                                   ``CFG_HOLD`` = 1 and the sequencer is idle
any other rw register                                         always
============================================================= ===========================================

Timing banks
~~~~~~~~~~~~

The three timing banks share one layout. Every value is in controller cycles of the bank's own set point. A
value *V* between command A in cycle *t* and command B means that B may be issued in cycle *t* + *V* or later.
The active bank is selected by the active set point, which only a swap-marked script command changes. All
three banks reset to the values of set point 0 of the test plan's timing profile.

=========== ====== ========= ====================================================================================
Word        Bits   Field     Constraint
=========== ====== ========= ====================================================================================
+0x00       7:0    rcd       ACT to RD, WR or MWR of the same bank
+0x00       15:8   rp_pb     PRE to ACT or REFpb of the same bank
+0x00       23:16  rp_ab     PREab to any command of the rank
+0x00       31:24  ras       ACT to PRE of the same bank
+0x04       7:0    rc        ACT to ACT of the same bank
+0x04       15:8   rrd       ACT to ACT of another bank of the same rank
+0x04       23:16  faw       at most four ACT of one rank within any ``faw`` cycles
+0x04       31:24  rtp       RD to PRE of the same bank
+0x08       7:0    wtp       WR or MWR to PRE of the same bank
+0x08       15:8   wtr       WR or MWR to RD of the same rank
+0x08       23:16  rtw       RD to WR or MWR on the channel
+0x08       31:24  ccd       CAS to CAS of the same kind and rank
+0x0c       7:0    ccdmw     WR or MWR to MWR of the same bank
+0x0c       15:8   rtrs      CAS to CAS of the other rank, a separate minimum not added to ``ccd`` or ``rtw``
+0x0c       23:16  pbr2pbr   REFpb to REFpb of the same rank
+0x0c       31:24  pbr2act   REFpb to ACT of another bank of the same rank
+0x10       7:0    xp        PDX to any command of the rank
+0x10       15:8   cke       PDE to PDX and SRE to SRX of the rank
+0x10       23:16  mrr       MRR to any command of the rank
+0x10       31:24  mrw       MRW or MPC to any command of the rank
+0x14       9:0    rfc_ab    REFab to any command of the rank
+0x14       25:16  rfc_pb    REFpb to ACT or REFpb of the same bank
+0x18       9:0    xsr       SRX to any command of the rank
+0x18       25:16  zqcal     MPC ZQ start to MPC ZQ latch of the rank
+0x1c       7:0    zqlat     MPC ZQ latch to any command of the rank
+0x1c       15:8   rddata_en RD or MRR to ``phy_rddata_en``
+0x1c       23:16  wrlat     WR or MWR to ``phy_wrdata_en``
+0x1c       31:24  rdlat     ``phy_rddata_en`` to ``phy_rddata_valid`` (the PHY's read latency)
+0x20       15:0   refi      all-bank refresh interval
+0x20       31:16  refi_pb   per-bank refresh interval
+0x24       3:0    d_rcd     derate adder of rcd
+0x24       7:4    d_ras     derate adder of ras
+0x24       11:8   d_rp      derate adder of rp_pb and rp_ab
+0x24       15:12  d_rc      derate adder of rc
+0x24       19:16  d_rrd     derate adder of rrd
=========== ====== ========= ====================================================================================

Words +0x28 to +0x3c of each bank are unmapped. While derating is active on a channel its timing checker adds
the derate adders. A rule of the form "to any command of the rank" holds for every later command of the rank,
PRE and PDE included.

Software must keep every bank within these limits:

============================ ========================
Field                        Limit
============================ ========================
``wrlat``, ``rddata_en``     1 to 255 (0 acts as 1)
``rddata_en`` + ``rdlat``    at most 30
``ccd``                      at least 2
``ras`` + ``d_ras``          at least ``rcd`` + ``d_rcd``
============================ ========================

The read-return tag FIFO holds 16 reads per channel, which covers ``rddata_en`` + ``rdlat`` of 30 cycles at
one read every second cycle. With ``ccd`` of at least 2, the read-type commands of a channel (RD, MRR and
forwards) are at least two cycles apart, and so are its WR and MWR commands.

A bank is precharged when it is closed, ``rp_pb`` has passed since its last PRE and ``rfc_pb`` since its last
REFpb. A PRE to a closed bank has no effect and restarts no timer. The bank rules also hold: an ACT needs its
bank precharged, a CAS needs its row open, a REFab or SRE needs every bank of the rank precharged, a REFpb
needs its bank precharged, a rank in power-down takes only PDX and a rank in self-refresh only SRX. A PDE is
issued only when a PREab of the rank would meet its timers (``ras``, ``rtp`` and ``wtp`` of every open bank)
and no data transfer of the channel is in flight, so power-down can begin with banks open, precharging or
refreshing. An SRE needs every bank of the rank precharged and no data transfer in flight. The controller keeps every one of these rules for every command it issues, whether it comes from
traffic, refresh or a script.

Sequencer
---------

The sequencer runs scripts from a 1,024-word microcode RAM that software loads through ``UC_ADDR`` and
``UC_DATA`` while ``CFG_HOLD`` is set.

Events
~~~~~~

================================== =================================== =============================
Event                              Source                              Entry
================================== =================================== =============================
software start                     ``SEQ_CTRL.START``                  ``SEQ_START``
frequency change to set point *n*  request port or ``SEQ_CTRL.FC_REQ`` switch entry of *n*
PHY update                         rising ``phy_phyupd_req``           PHY-update entry
================================== =================================== =============================

Each source holds one pending event, and events run one at a time. None is dispatched while ``CFG_HOLD`` is
set. After reset only a software start is dispatched until the first one has been, because the entry points
and the microcode are not loaded before that, and events that arrive meanwhile stay pending. Of the pending
events, a software start is dispatched first, then a PHY update, then a switch from the request port, then a
switch from ``SEQ_CTRL.FC_REQ``. A second ``START`` or ``FC_REQ`` written while one is pending merges with it,
and ``FC_REQ`` then takes the new ``FC_SP``. A PHY-update request that arrives during a script is served after
it. While the buses are held after a fault (see `Faults`_), only a software start is dispatched.

A switch that runs a script is dispatched only in a cycle in which the refresh units of both channels allow it
(see `Refresh`_). Until then it stays pending, and a switch from ``SEQ_CTRL.FC_REQ`` behind it waits as well.
The refresh units are told while a switch that runs a script or a PHY update is pending, so that they can pay
refresh debt down before the quiesce. A switch that needs no script, a software start and a PHY update are not
held back by the refresh units.

Every script runs with a target and an origin set point. A switch sets the target to the requested set point
and the origin to the active one. A PHY update sets both to the active set point. A software start keeps those
of the previous event (both 0 after reset), so a recovery script can swap back to the origin.

Every frequency-change event, whether from the request port or from ``SEQ_CTRL.FC_REQ``, is answered on
``fc_rsp_valid`` as follows.

===================================== ===== ===== ====================== ==========================================
Case                                  Abort Fault Interrupts             Active set point afterwards
===================================== ===== ===== ====================== ==========================================
switch to the active set point        0     0     FC_DONE                unchanged
switch to set point 3                 1     0     FC_ABORT               unchanged
script ends with END, ABORT = 0       0     0     FC_DONE                as the script's swap marks left it
script ends with END, ABORT = 1       1     0     FC_ABORT               as the script's swap marks left it
script faults and releases the buses  1     1     FC_ABORT and SEQ_FAULT the origin, because no swap mark issued
script faults and keeps the buses     1     1     FC_ABORT and SEQ_FAULT as the script's swap marks left it
===================================== ===== ===== ====================== ==========================================

Abort and Fault are ``fc_rsp_abort`` and ``fc_rsp_fault``, which are low when ``fc_rsp_valid`` is low. A switch
that needs no script is answered at the earliest two cycles after the request handshake. A script is answered
in the cycle after its END or its fault, also when the fault keeps the buses, so every accepted request gets
exactly one response. A switch from ``SEQ_CTRL.FC_REQ`` gets the same response and interrupts.

Instructions
~~~~~~~~~~~~

Bits [31:28] hold the opcode.

======= ======= =====================================================================================
Opcode  Name    Fields and action
======= ======= =====================================================================================
0       END     [0] ABORT. Ends the script and releases the buses and the refresh hold. ABORT = 1
                raises FC_ABORT for every kind of event. A switch is answered as in `Events`_.
1       CMD     [27:24] command code, [23:22] channel mask, [21:20] rank mask, [19:18] swap mark
                (0 none, 1 target, 2 origin), [17:15] bank, [14:9] MA, [7:0] OP. Issues the command
                on every masked channel, each through that channel's timing checker, and waits until
                it has issued on all of them. The rank mask is ANDed with ``DEV.TWO_RANKS`` for rank
                1. A swap mark makes the named set point active at the edge at which the command
                appears on the PHY output of the last channel.
2       WAIT    [23:0] count. Waits count + 1 cycles.
3       POLL    [27:26] source (0 MRR result of ch0, 1 MRR result of ch1, 2 PHY status, 3 flags),
                [25:18] mask, [17:10] value, [9:0] handler. Compares (source & mask) with value once
                a cycle and goes on at the first match. After ``TIMEOUT`` + 1 cycles without a
                match it jumps to the handler.
4       PHY     [27:26] handshake (0 frequency change, 1 controller update, 2 PHY-update acknowledge),
                [25:24] set point (0 target, 1 origin), [9:0] handler. Waits until the PHY is at
                rest (``phy_init_complete`` high and ``phy_ctrlupd_ack`` low), then runs the whole
                handshake. The wait for rest and the first step together take at most ``TIMEOUT``
                + 1 cycles, and each later step at most ``TIMEOUT`` + 1. On a timeout the request is
                withdrawn and the script jumps to the handler. After a timeout of a frequency-change
                handshake the PHY may still be returning to its set point, with the clock changing,
                so a handler must POLL the PHY status until ``phy_init_complete`` is high before its
                first CMD.
5       WREG    [27:24] register (below), [23:0] value.
6       BR      [27:24] condition, [23] negate, [9:0] target.
7       CALL    [9:0] target. The return stack is four deep.
8       RET
9       QUIESCE Takes both command buses (below).
10      RELEASE Gives both command buses back and ends the refresh hold.
11      DJNZ    [27:24] scratch register (3 or 4), [9:0] target. Decrements the register and jumps
                when the result is not zero.
12-15           illegal
======= ======= =====================================================================================

An instruction takes three cycles (fetch, decode and execute) plus the cycles it waits. WAIT waits as above,
CMD until its command has issued on every masked channel, POLL until a match or its timeout, PHY until the
handshake ends or times out, and QUIESCE until both grants. A BR, for example, takes three cycles, a WAIT
of 0 takes four, and a POLL whose first compare matches takes four, because its source is sampled one cycle
before the compare.

=== ========== ======================================================================= ===========
No. Register   Use                                                                     Reset
=== ========== ======================================================================= ===========
0   DRAM reset value bit 0 drives ``dram_reset_n``                                     0
1   PHY SP     drives ``phy_init_freq``                                                0
2   TIMEOUT    24-bit limit of POLL and of each PHY handshake step                     0xFFFFFF
3   SCRATCH0   24-bit counter for DJNZ, kept from one script to the next               0
4   SCRATCH1   as SCRATCH0                                                             0
=== ========== ======================================================================= ===========

A POLL on an MRR source compares byte 0 of that channel's ``SEQ_RESULT`` half. The result becomes valid when
the data of a script MRR on that channel returns, and a script MRR on that channel makes it invalid from its
issue until then, so a POLL placed after an MRR matches only on that MRR's value. An MRR with both ranks in
its mask returns one result, taken as rank 0's. A script command other than SRX to a rank in self-refresh is
not issued while the rank stays there, and the script waits, so scripts must leave such ranks out of the mask
(see the SELF_REF condition).

The PHY status of POLL is {``phy_phyupd_req``, ``phy_ctrlupd_ack``, ``phy_init_complete``} at bits 2 to 0.
The flags of POLL are the branch conditions below at bits 1 to 7 (bit *n* is condition *n*). A POLL source
and the branch conditions are sampled one cycle before they are used.

========== ==== ==============================================================
Condition  Code Meaning
========== ==== ==============================================================
ALWAYS     0    always
DEBT       1    a rank of either channel has refresh debt above zero
SELF_REF   2    a rank is in self-refresh
POLL_MATCH 3    the last POLL matched
TARGET_SP0 4    the event's target set point is 0
TARGET_SP1 5    the event's target set point is 1
TARGET_SP2 6    the event's target set point is 2
DERATE     7    derating is active on a channel
========== ==== ==============================================================

Quiesce and bus ownership
~~~~~~~~~~~~~~~~~~~~~~~~~

From the dispatch of a frequency-change or PHY-update event, and from a QUIESCE in a software-started
script, the schedulers start no refresh, self-refresh entry or self-refresh exit of their own (the refresh
hold). The hold is also kept while ``dram_reset_n`` is low, so no refresh reaches an uninitialized device.
RELEASE, END and a fault that releases the buses end it.

QUIESCE waits until no tRFC or tXSR is running on either channel and then asks both schedulers to stop. Each
stops starting traffic at once, wakes its ranks from power-down and grants once its issued data transfers
have finished: ``rddata_en`` + ``rdlat`` + 4 cycles after its last read-type command (RD, MRR or forward)
and ``wrlat`` + 3 cycles after its last WR or MWR. Each grants within 64 cycles of the request. The
sequencer owns both command buses from the second grant until RELEASE or END, and script commands are taken
only while it owns them. The AXI ports keep filling the queues meanwhile. A refresh issued by a script counts
as payment of refresh debt.

A frequency switch blacks out traffic for at most the script's own cycles plus 64 cycles, counted from the
QUIESCE request to the first traffic command after RELEASE.

Faults
~~~~~~

A fault stops the sequencer (``SEQ_HALTED``) and raises SEQ_FAULT. These are faults:

============== ==========================================================================================
Instruction    Fault when
============== ==========================================================================================
any            opcode 12 to 15, or a fetch past word 1023
CMD            the script does not own the buses, command code 0 (NOP), RD, WR or MWR, an MRR to both
               ranks, empty channel mask, empty rank mask after the ``DEV.TWO_RANKS`` rule, or swap mark 3
PHY            handshake 3, or set point above 1
WREG           register 5 or above
BR             condition 8 or above
CALL           four return addresses already on the stack
RET            empty stack
DJNZ           a register other than 3 or 4
============== ==========================================================================================

After a fetch past word 1023, ``SEQ_PC`` shows 0.

The sequencer releases the buses and the refresh hold at a fault only if no swap mark has issued since the
last END and no PHY handshake is open. A handshake that timed out stays open until the PHY is back at rest.
Otherwise it keeps them, because the active bank may not match the DRAM and the PHY, until a software start of
a recovery script or reset. ``SEQ_HALTED`` stays set until the next script is dispatched.

After a fault that keeps the buses, ``STATUS`` shows ``SEQ_HALTED``, ``SEQ_OWNS_BUS``, the faulting word in
``SEQ_PC`` and the set point of the last swap mark in ``ACTIVE_SP``. The DRAM's operating FSP and the PHY may be
at that set point or at the origin, depending on the steps the script had passed. Software recovers with a
software start of a recovery script, which runs with the target and origin of the faulted switch. The script
must bring the active bank, the DRAM and the PHY to one set point, for example with a swap-marked MRW of MR13
to the origin and a frequency-change handshake to the origin, and end with END, which releases the buses and
the refresh hold. Switch requests that waited meanwhile are then dispatched and answered as usual.

Refresh and power
-----------------

Refresh, MR4 polling and power management start when ``CTRL.TRAFFIC_EN`` is first set after reset, so the
initialization script has the device to itself. Clearing the bit later does not stop them. Clearing
``DEV.TWO_RANKS`` stops them for rank 1 at once, and the refresh unit requests no command of rank 1 from the
cycle after the write.

Refresh
~~~~~~~

Each rank has a refresh interval timer (``refi`` in all-bank mode, ``refi_pb`` in per-bank mode) scaled by
the MR4 table. A rate that shortens the interval cuts a running count to the new interval at once. A set-point
change ends the running interval at once, which adds one unit of debt, because a count in cycles of the old
clock cannot be carried over. Each expiry adds one unit of debt. A REFpb pays one unit, and a REFab pays one unit in all-bank mode. In per-bank mode a
REFab pays up to eight units but never takes the debt below zero. Refresh is postponed while the rank is busy
until the debt reaches ``POSTPONE_MAX``, when it becomes forced, and is pulled in when the whole rank is idle
down to a debt of -``PULLIN_MAX``. No payment takes the debt below -``PULLIN_MAX``, a script's refresh
included. The debt saturates at 15. REF_OVERDUE is raised at every expiry that leaves
the debt above ``POSTPONE_MAX``. In all-bank mode a refresh whose debt equals ``POSTPONE_MAX`` is not forced
while a high-priority request is queued for the rank, until the middle of the refresh interval.

In all-bank mode a forced refresh also waits while a high-priority request is queued for the rank within
tRFCab + tRC + 16 cycles of the rank's last REFab, as long as the debt is below 8, or is 8 and the refresh
interval is in its first half. The debt therefore never passes 8, the device's own postpone limit. Debt above
``POSTPONE_MAX``, as after a write that lowers it, is paid one REFab at a time, each at the end of the previous
REFab's window or as soon as no high-priority request is queued for the rank. Forced refreshes raised by a
waiting switch (see `Switch dispatch`_) do not wait.

In per-bank mode each bank is refreshed once per round of eight. An owed REFpb that is not yet forced goes to
a bank not refreshed in this round that has no queued request, even while other banks of the rank are busy,
but never while a high-priority request is queued for the rank. A forced REFpb takes such a bank if there is
one, else a bank without a queued high-priority request, else a bank without a held row (see below), else any
bank not refreshed in this round. A REFab and a self-refresh exit start a new round. A high-priority read
counts as queued on a bank from the entry of its first chunk there until its last chunk has entered a channel
queue, also while none of its chunks is queued, unless it keeps no banks (see `Classes`_), in which case it
counts only while a chunk is queued there. A row is held for it when an ACT to the bank issues while it counts
as queued there, or when it starts to count as queued on a bank whose row is open, and stays held until a PRE
or PREab of the bank or until the read no longer counts as queued.

No row is held, however, when the ACT issues or the read starts to count as queued while its rank forces the
REFpb of that bank early, as described below, and the lead is below *P* + ``rc`` + ``rfc_pb`` + 324 cycles. A
forced REFpb whose round has only banks with a held row left waits until one of them is free of it, as long
as the debt is below 8, or is 8 and more than *P* cycles remain before the next expiry, where *P* is
max(``ras`` + ``d_ras``, ``rcd`` + ``d_rcd`` + ``wtp``, ``pbr2pbr``) + ``rp_pb`` + ``d_rp`` + 32. With two
ranks it also waits only while the lead of its rank (see below) is more than 2 x *P* cycles, because the
forced REFpb of the other rank can reach the scheduler first and take *P* cycles. Within the
same limits a forced REFpb that has been requested but not issued is withdrawn when a held row is opened in
its bank. Forced refreshes raised by a waiting switch do not wait and are not withdrawn.

The lead of a rank is the number of cycles to its next expiry plus 8 - *D* refresh intervals, where *D* is the
debt and the interval is the one after MR4 scaling. A rank with a queued high-priority request whose round has
only banks with queued requests left forces its REFpb early, from a debt of 1, while the lead is below *P* +
``rc`` + ``rfc_pb`` + 344 cycles. A wait for a row held at a longer lead therefore outlasts any high-priority
read within its bound. The early REFpb normally goes before the read's ACT. A row that the read opens at a
lower lead before the REFpb reaches the scheduler is not held, so the REFpb closes it at once, at the same
time as the other channel makes its refresh before the read's ACT, rather than after the read has paid its row
cycle there. Without a high-priority request refresh is postponed up to ``POSTPONE_MAX`` as usual.

MR4 polling
~~~~~~~~~~~

Each rank is polled with MRR of MR4 every ``MR4_INTERVAL`` x 16 cycles when the interval is not zero. A poll
is requested as unforced and becomes forced if it has not issued within one more interval. The new rate and
derating take effect when the result returns. In byte mode both dies answer and the die whose table entry has
the shorter interval counts. At equal scale the higher code counts.

An unforced poll never delays an owed refresh. It is not offered to the scheduler while any rank of the
channel offers a refresh that pays debt above zero, that is an owed REFpb to a bank with no queued request in
per-bank mode, an owed REFab to an idle rank in all-bank mode, or the refresh that pays debt before
self-refresh entry. A forced poll goes ahead of refresh that is not forced, and it gives way to a forced
refresh of any rank of the channel while it waits for the scheduler.

While a forced poll waits and its rank is awake with no refresh, MRR, MRW, precharge-all or exit time
running, no RD, WR, MWR or forward of the channel and no other command to that rank reaches the PHY, from the
second cycle after the request on. The poll therefore issues within max(``ccd``, ``wtr``, ``rtrs``) + 2 cycles
of the later of its request and the end of those times, unless it gives way to a forced refresh or the
sequencer owns the bus.

Derating
~~~~~~~~

While derating is on, the channel's timing checker adds ``d_rcd``, ``d_ras``, ``d_rp``, ``d_rc`` and ``d_rrd``
to ``rcd``, ``ras``, ``rp_pb`` and ``rp_ab``, ``rc`` and ``rrd``. It is on while the last MR4 result of any rank
of the channel has DERATE in its table entry, and from the first request of an MR4 poll until the results of
all polls of the rank that have issued have been taken, because the device may report a hotter code at any
poll. A poll interval shorter than the MRR latency can put two polls of one rank in flight.

Derating holds for every command pair, also when the first command of the pair issued before derating turned
on. At the edge at which derating turns on, each running timer of these rules is extended by its adder, and
one that has run out restarts from its adder. A bank's ACT timer serves both ``rc`` and ``rp``, so it takes the
larger of ``d_rc`` and ``d_rp``. The poll's MRR issues at the earliest in the cycle after derating turns on, so
every command after the MRR keeps the derated spacing from every command before it. Each turn-on delays a
waiting command by at most the largest adder.

For verification the rule reads as follows. From an MRR of MR4 whose code has DERATE in its table entry until
the next MRR of MR4 to that rank, every pair of commands of the rank that the five rules govern, with the
second command in this span, is spaced by at least the derated value.

Power-down and self-refresh
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A rank with no queued request for ``PD_IDLE`` cycles enters power-down, and from then on power-down entry goes
ahead of refresh that is not forced. In power-down, refresh is postponed until the debt reaches
``POSTPONE_MAX``, and the rank is then woken to refresh. A queued request, a due MR4 poll or a self-refresh
entry also wakes it.

A rank with no queued request enters self-refresh after ``SR_IDLE`` x 16 idle cycles, or while its ``SR_REQ``
bit is set. It first pays its debt to zero and is precharged. While ``SR_REQ`` is set the rank stays in
self-refresh even with requests queued, and they wait until the bit is cleared. A rank that entered on the
idle timer leaves when a request arrives. In self-refresh the rank's interval timer stops. On exit it restarts
from a full interval with a debt of one full refresh (one unit in all-bank mode, eight in per-bank mode), and
MR4 is polled first, as a forced poll, when polling is on. The refresh owed by the exit is paid before other debt and
counts toward ``POSTPONE_MAX`` like other debt, so it is forced at once only where it brings the debt to the
limit (always in per-bank mode), but until it is paid it counts neither toward REF_OVERDUE nor toward the saturation at 15,
because the device leaves self-refresh fully refreshed.

Switch dispatch
~~~~~~~~~~~~~~~

A frequency change, a PHY update and a software start whose script quiesces hold refresh from their dispatch
(see `Quiesce and bus ownership`_), and a switch script pays refresh debt only once it owns the buses. So that
no rank reaches ``POSTPONE_MAX`` in between, the sequencer dispatches such an event only in a cycle in which
every rank of both channels is ready for it. Until then the event waits while traffic and refresh go on. The
wait is not part of the blackout, which starts at the QUIESCE request.

Each rank's readiness uses the values below, in cycles of the active set point.

===== ========================================================================================================
Value Definition
===== ========================================================================================================
*W*   max(``rfc_ab``, ``xsr``) + 128, the window from dispatch to the script's first refresh of the rank
*I*   the rank's refresh interval after MR4 scaling
*E*   the least *k* from 1 to 8 with *k* x *I* >= *W*, else 9. It counts the expiries that can fall into *W*.
*T*   ``POSTPONE_MAX`` - 1 - *E*, but not below -``PULLIN_MAX``
*L*   max(``ras`` + ``d_ras``, ``rcd`` + ``d_rcd`` + ``wtp``, ``rfc_pb``, ``rfc_ab``, ``pbr2pbr``) + ``rp_ab`` +
      ``d_rp`` + 32
===== ========================================================================================================

A rank is ready when refresh has not started, when it is in self-refresh, or when its debt, units owed by a
self-refresh exit included, is at most *T*. A channel is not ready for 8 cycles after an MR4 result of any of
its ranks, while *E* follows the new rate.

While an event waits, every rank whose debt is above max(*T* - 1, -``PULLIN_MAX``) refreshes as forced. It
issues REFab in all-bank mode. In per-bank mode it issues REFab while its debt is above zero, each paying up
to eight units, and REFpb below that. A rank that has become ready stays ready for the rest of the wait when
*L* is below *I*. A forced refresh that the wait raised and that has not issued when the event is dispatched
is withdrawn, unless the rank's debt has reached ``POSTPONE_MAX``. The wait starts in the cycle in which the
event is the next to be dispatched and the sequencer is idle. Each forced refresh of the wait issues within
*L* cycles of the later of that cycle and the channel's previous forced refresh or forced MR4 poll. The event
is therefore dispatched within *n* x *L* + 8 cycles of the start of the wait, where *n* is the largest number
of forced refreshes that one channel needs. In all-bank mode that is, summed over the channel's ranks, the
debt less *T* at the start of the wait plus one, plus the expiries during the wait. In per-bank mode it is one
REFab for each started eight units of debt above zero, and one REFpb for each unit from zero down to
max(*T* - 1, -``PULLIN_MAX``), summed over the ranks. A high-priority read that meets these forced refreshes is
counted as meeting a frequency switch.

Dispatch keeps the debt of every rank below ``POSTPONE_MAX`` until the script's first refresh of the rank, so
no REF_OVERDUE is raised on the way, when these conditions hold:

* The script issues its first refresh of each rank within 48 cycles of the second quiesce grant. The
  reference switch scripts issue a REFab to both ranks as their third command.
* *E* is at most 8 and ``POSTPONE_MAX`` - 1 - *E* is at least -``PULLIN_MAX``.
* No MR4 result with a shorter interval is taken between dispatch and the quiesce request. A poll can still
  issue in that span.

Errors and interrupts
---------------------

=================================================================== ================================================
Case                                                                Outcome
=================================================================== ================================================
AXI address beyond capacity                                         DECERR, no DRAM access, order kept
AXI burst of a kind that is not supported (see `Bursts`_)           SLVERR, no DRAM access, order kept
APB access to an unmapped or unaligned address, APB write to a      PSLVERR, no effect
read-only register
APB write to the active timing bank while traffic is enabled        PSLVERR, no effect
microcode access or inactive-bank write without hold or while       PSLVERR, no effect
the sequencer runs
POLL or PHY handshake timeout                                       request withdrawn, jump to the handler
fault (see `Faults`_)                                               sequencer halts, SEQ_FAULT, and in a switch
                                                                    FC_ABORT and a response as in `Events`_
MR4 result whose table entry has OVERTEMP                           OVERTEMP, that entry's refresh rate
refresh debt past its limit                                         REF_OVERDUE, refresh forced
frequency change answered                                           FC_DONE or FC_ABORT and ``fc_rsp_valid`` as in
                                                                    `Events`_
=================================================================== ================================================

``IRQ_STATUS`` bits are set by their events and cleared by writing one. ``irq`` is high while any status bit
with its enable bit set is high.
