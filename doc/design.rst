Fernley-DMC design
==================

The controller is built around the 32-byte chunk, the data of one BL16 burst on one 16-bit channel. Every AXI
burst is split into chunks at the front end, every queue entry, reorder slot and write-buffer entry holds one
chunk, and every CAS moves one chunk in two controller cycles. One controller cycle carries at most one
command per channel, so a channel at full bandwidth issues a CAS every second cycle and has the cycles in
between for ACT, PRE and refresh.

Units
-----

================== ========= ==========================================================================
Unit               Instances Contents
================== ========= ==========================================================================
``fly_axi_fe``     3         AR and AW tables, per-ID order, class lanes and splitters, slot free lists,
                             R beat assembly and R order, W beat mapping, B queue
``fly_addr_map``   3         chunk address to channel, rank, bank, row and column, capacity check
``fly_cmd_queue``  2         insert arbitration, read and write entries, hazard checks, dependency bits,
                             age matrices, promotion
``fly_sched``      2         eligibility and pick stages, bank table, timing checker, read/write turns,
                             refresh and sequencer command paths, quiesce
``fly_refresh``    2         refresh timers and debt, MR4 polling and derating, power-down, self-refresh
``fly_datapath``   1         write buffers, write-data alignment, read return and tag FIFOs, forward copy,
                             MRR capture, reorder buffers
``fly_seq``        1         microcode RAM, event queue, instruction execution, handshakes, set-point swap
``fly_regs``       1         APB slave, configuration, three timing banks and the registered active bank,
                             microcode load port, status and interrupts
================== ========= ==========================================================================

The units are joined by SystemVerilog interfaces with modports, all declared in ``rtl/``. A producer with
several consumers drives one interface instance per producer, and a consumer that listens to several producers
takes an array of them. The front ends, for example, each drive one ``fly_chunk_if``, and each channel queue
takes all three and answers on its own ``fly_grant_if``.

Read path
---------

An AR handshake writes the AR table and, when the lane of its class is free and a reorder slot is free for
the first chunk's channel, forms the first chunk from the AR payload in the same cycle. The chunk register
then holds the mapped address and the slot. The channel queue grants one read chunk per cycle, high-priority
lanes first and then round robin, and writes the entry at the next edge while its hazard check runs. The
scheduler's eligibility stage registers the entry's next command, and its pick stage registers the ACT on the
PHY command output. An AR therefore reaches the PHY as an ACT four edges after its handshake when the bank is
precharged and nothing older competes.

Read data returns in command order on each channel. The data path keeps one tag FIFO of 16 entries per
channel, pushed at the issue of every RD, MRR and forward, and pairs each returning data word with the tag at
its head. Because the PHY's read latency is fixed within a set point, each tag carries the cycle in which its
data is due, and a forward at the head copies its data from the write buffer in exactly those cycles. The
data passes the data path's input register (one edge) and then takes two edges in the front end, which writes
it to its reorder slot and, when it is the chunk due next on R, bypasses the slot into the R register. R
therefore carries the first beat three edges after the PHY's data. An MRR tag sends the first data word's
bytes 0 and 1 to the sequencer or to the refresh unit instead.

Each port's reorder buffer has 16 slots per channel, six of them kept for the high-priority class. The
high-priority lane takes the lowest free slot and the best-effort lane the highest. Slots are taken in split
order, and because the oldest transaction of each ID always holds the slots for its next chunks, the buffers
cannot deadlock. A slot is released once the last beat of its chunk is in the R register and both halves of
its data have been stored, so a late half can never land in a slot that has a new owner. The front end
sends R beats in per-ID order, changes ID only at chunk boundaries, and prefers high-priority chunks, with
round robin among the others.

The read class of a queue entry is the class of the lane it came from. Six of the 32 read entries of a
channel queue are kept for high-priority reads, so best-effort reads may hold at most 26. That limit counts
entries by the class they entered with, and a promoted entry still counts as best effort. The queue's entry
counts drop an issued entry one cycle late, which keeps the scheduler's issue off the counters' adders and
errs on the full side for that cycle.

Write path
----------

AW requests enter a 16-entry AW table. W beats are taken in AW order and mapped to their channel, chunk and
half, with beats counted from ``awlen``. Each channel queue grants one W beat per cycle over the three ports.
The first granted beat of a chunk allocates a write entry, whose index is also its write-buffer index, and
later beats of the chunk fill it. The entry enters the write queue in the cycle after its last beat. Each port
returns B from the head of a queue kept in AW order, once the burst's last beat has been granted.

The write buffer keeps, per entry, whether write data is still to go to the PHY and how many forward copies
are still to be made. The data path learns of an issue on the cycle in which the command is on the PHY
output, so these pending marks rise two cycles after the queue's issue strobe. The queue therefore trusts an
entry's pending state only from the second cycle after its issue, and holds the source of a forward for one
cycle after the forward issues.

Hazards
-------

The hazard check compares rank, bank, row and column of an entering chunk with every live entry of its
channel in parallel. A read that finds an unissued write to its chunk is forwarded from it when all 32
strobes are set, and otherwise waits on it. A write waits for unissued reads of its chunk that read the DRAM,
and for an older unissued write. A new write supersedes older writes of its chunk, which from then on take no
new forward. Dependencies are bit vectors per entry, cleared by the issue broadcast of the entry waited on,
and the check counts an issue or free in its own cycle as already done. A read that enters in the cycle in
which the write of its chunk issues therefore neither waits nor forwards, and its RD follows the WR.

Writes are never merged. A superseded write still issues in order, and it keeps its buffer data only for the
forwards that matched it before it was superseded. A read can be forwarded from a write that has not issued
yet, and several reads can be forwarded from one write entry. A write entry is freed once it has issued, its
data has gone to the PHY, no forward copy from it is outstanding and no read entry is marked to forward from
it, all as registered at the start of the cycle. It is never freed in a cycle in which a new forward matches
it.

Scheduler
---------

The eligibility stage holds per entry the state of its bank (row hit, closed or conflict) and whether its next
command meets every timer. The pick stage selects one command per cycle by the fixed priority below, choosing
the oldest candidate of a class through the queue's age matrix. An entry issued in one cycle is masked in the
next, because the eligibility stage has not yet seen the issue. The read and write queues share one candidate
module (``fly_sched_cand``), instantiated once for each, which applies the masks below to every entry, reduces
each class to its oldest candidate and returns the entry of the class that the priority takes.

===== =========================================================================================================
Order Candidate
===== =========================================================================================================
1     while the sequencer owns the bus, the sequencer's command and nothing else
2     an urgent refresh-unit request: forced refresh, forced MR4 poll, PDX or SRX
3     during a quiesce drain, the PDX that wakes a rank
4     the oldest high-priority read, then the oldest promoted write, unless an age escape is running
5     the oldest over-age read (over-age writes first during a write turn), then the oldest over-age write
6     during an age escape, the high-priority classes of step 4
7     row hits of the current turn (reads or writes), forwards counting as read hits
8     ACT and PRE of the current turn
9     an unforced refresh-unit request
10    the PRE of a bank left open for ``IDLE_CLOSE`` cycles
===== =========================================================================================================

The pick stage also masks candidates by these rules:

* While a high-priority entry needs an ACT on a rank, best-effort ACTs to that rank wait, and while it needs a
  PRE, best-effort CAS to its bank wait.
* While a high-priority or over-age CAS waits, best-effort CAS to the other rank wait, because each of them
  would restart tRTRS.
* A best-effort CAS waits while an over-age entry waits on its bank.
* A PRE waits while unblocked high-priority row hits remain on its bank.
* A best-effort PRE waits while row hits of its own queue remain on its bank.
* A forced refresh holds new ACTs and CAS off the banks it needs.
* A forced MR4 poll holds every CAS and forward of the channel and every command to its rank, once the
  eligibility stage shows its rank awake and free of rank timers. Each write would restart tWTR, so a write
  stream could otherwise hold the MRR back until the stream ends.
* An unforced refresh-unit request waits while a high-priority request is queued on its rank.
* A best-effort ACT or PRE waits while its bank is marked for a high-priority burst, over-age entries
  included, even during an age escape. Only a burst that waits on no best-effort request marks its banks.

A high-priority burst of several chunks reaches a channel queue in groups, as its reorder slots free, so for
some cycles none of its entries may be queued. Each channel queue therefore marks, per port, every bank that a
high-priority chunk of the port's current burst has entered. It clears the port's marks when the burst's last
chunk enters this queue, or while that chunk waits in the chunk register for the other channel, since every
earlier chunk has then entered. The chunk register carries a flag for the last chunk of a burst. The rule
masks hold the marks one cycle longer, because they show the last chunk's entry a cycle after the queue clears
them. A marked bank also counts as a bank with a queued high-priority request for the refresh unit, the
unforced refresh rule and the idle close.

Marks may hold best-effort requests only while the burst can move on its own, so a burst that could wait for
them sets none. Such a burst waits either for R, or for reorder slots that older reads of its port hold while
their data waits for R. The front end therefore gives each read a mark flag at its AR handshake, and a
high-priority read gets it unless its port holds an older read without it that has the same ID or is high
priority. Best-effort reads have no flag. The ID term breaks the wait by per-ID order on R. The class term
covers an older high-priority read without marks, which can hold every high-priority slot of a channel while
its data waits by ID order for a best-effort read that the new burst's marks hold. The high-priority lane does
not always split in age order, because a burst whose ID order is released in the cycle its lane frees is not a
candidate until the next, so a younger read of another ID can be split first. A burst taken from the table
therefore also drops its flag if a high-priority read without the flag is held at that moment. With these
terms a marked burst waits only for slots of best-effort reads, which cannot take those kept for the class, of
older or earlier split marked reads, whose data waits on nothing best effort, and of its own chunks. The AR table keeps, per ID and for the
high-priority class, whether a read without the flag is held, registered from the table's next state, so the
AR decision reads only a flop selected by ``arid``, as the split order does.

A master that holds ``rready`` low stops its own bursts, so an R stall (``rvalid`` high, ``rready`` low, in a
register fed straight from the port) withdraws the marks of every read that the port holds. The table keeps a
stalled bit beside each mark flag, and the summaries read the flag alone, because a stalled burst waits only
on its master. Each lane keeps the flag, less any stall, for the burst it splits and for the chunk in its
register, and drives the port's hold level from the burst that is current for the queues. The queues clear the port's marks while the hold is low and set none, so
marks go two cycles after the stall, and the burst sets none for the rest of its chunks. A best-effort entry
that a high-priority entry waits on is promoted a cycle after the dependency is seen, which exempts it from
the marks.

Marks are not released for age. A steady stream of high-priority bursts on one bank therefore holds
best-effort ACTs and PREs to that bank, over-age ones included, until the stream leaves a gap, and writes so
held can fill the write queue and hold the writes of every port. Letting an over-age entry take a marked bank
would cost the burst a second row cycle, which the latency bound does not allow.

The rule masks are registered from the eligibility stage, so they show an entry's needs two cycles after the
queue does. The pick stage covers that window for a high-priority entry with the rules below, in which
best-effort includes over-age entries outside an age escape:

* In the two cycles after a high-priority ACT or PRE is picked, best-effort ACTs to its rank wait, and in the
  second of them a PRE to its bank waits. An over-age PRE is exempt during an age escape.
* While the eligibility stage shows a high-priority CAS on a rank, or in the cycle after a high-priority ACT,
  best-effort writes and forwards wait, and so do best-effort reads to the other rank. A write would restart
  tWTR, a forward tCCD and a read on the other rank tRTRS. An unforced MR4 poll waits as well, and so does
  the idle close of a bank on that rank.

What a high-priority read can still lose is what was picked before these rules saw it: a row opened or
closed on its bank, a per-bank refresh of its bank, and single restarts of tRRD, tFAW, tCCD, tWTR or tRTRS.
The bound of the specification allows for these, and the ``sched_hp`` proofs check it at their own size.

In all-bank refresh mode a high-priority read can also wait for one REFab and the PREab before it. That REFab
was either picked no later than the cycle in which the rules above first see the read, or forced in the second
half of its refresh interval (see Refresh and power). tRFCab is longer than the per-bank refresh that the bound
of the requirement allows for, so the specification states the all-bank bound with tRFCab instead. A second
REFab of the rank waits for the read (see Refresh and power), except while a switch waits for the ranks to pay
down to their targets.

The rule that holds a best-effort PRE for row hits looks only at the hits of the PRE's own queue. A best-effort
entry's PRE is taken only in its own queue's turn, as a row command of that turn, and in the other turn only
high-priority and over-age entries of the queue are taken, which the rule exempts. The hits of the other queue
(a read PRE beside write hits, or a write PRE beside read hits) could therefore never change a pick at any
queue size, and they are not kept.

Read and write turns count only unblocked entries. A write turn starts when a promoted write is ready, which
goes ahead of high-priority reads because a high-priority read waits on it, or when no urgent read is ready
and an over-age write is ready, the write count reaches ``WR_HI`` or no read is ready. It ends when no write is
ready or, with no promoted write ready, when a high-priority read is ready, or when no over-age write is ready
and either an over-age read is ready or the write count is at or below ``WR_LO`` with reads ready. After 16
high-priority CAS in a row while an unblocked over-age entry waits, an age escape lets over-age entries go
ahead of high-priority CAS until a best-effort CAS issues or no unblocked over-age entry is left. An over-age
entry whose ACT or PRE waits for a marked bank neither starts nor keeps an escape, because the escape would
not release it.

Every command, whether from traffic, the refresh unit or the sequencer, passes one timing checker with
counters per bank, per rank and per channel, loaded from the active timing bank with the derate adders added
while derating is active. A counter is loaded one edge after its command reaches the PHY, so each limit is
stored as one less than the programmed value, and eligibility looks at the edge after next. ``rtrs`` is kept
as a limit of its own, and the checker takes the larger of it and ``ccd`` or ``rtw``. A forward loads only the
channel's read-return counter, with ``ccd``.

A quiesce request stops new traffic at once. The scheduler wakes its ranks from power-down and grants when no
command is on its output and its transfer counter has expired, ``rddata_en`` + ``rdlat`` + 4 cycles after the
last read-type command and ``wrlat`` + 3 after the last write. It takes sequencer commands only while it
grants, and a sequencer command must be legal on every rank of its mask. An MRR with several ranks in its mask
is tagged with the lowest one.

Refresh and power
-----------------

Each rank has its own refresh timer, debt counter, MR4 poll timer and idle counter, and offers at most one
request to the scheduler at a time. The refresh timers expire at a change of the active set point, because
their counts are in cycles of the old clock. The debt is held as a 6-bit signed count, and the
registers show it saturated to four bits. A separate count per rank holds the units owed by a self-refresh
exit. Refreshes pay those first, and the debt less those units saturates at 15 and decides REF_OVERDUE. Per-bank mode keeps one bit per bank for the current round. The
bank of an unforced REFpb is the lowest bank not yet refreshed that has no queued request and no
high-priority request. A forced REFpb falls back to a bank without a high-priority request, then to a bank
without a held row, and then to any bank of the round.

Each rank offers one candidate in a fixed order: self-refresh or power-down exit, the forced poll after a
self-refresh exit, a forced refresh, a late poll, an owed refresh that can go now, a due poll, self-refresh
entry, power-down entry and refresh taken as credit. The arbiter takes forced candidates first, then owed
refreshes, then the rest in round robin, so an unforced poll never stands in front of an owed refresh of any
rank. Power-down entry keeps its place ahead of refresh that is not forced. A forced refresh is held until
the scheduler takes it, but only while its rank still offers a forced candidate, so one raised by a switch
wait does not outlive the wait. A forced poll is picked again every cycle and can give way to a forced
refresh, because an MRR can wait long for the data bus under a stream of writes. The pick is registered, and
its request is masked with the enable of the picked rank, so a rank turned off by ``DEV.TWO_RANKS`` gets no
command in the cycle after the write.

In all-bank mode a refresh that is forced only because the debt equals the postpone limit waits in the first
half of the refresh interval while a high-priority request is queued on its rank. It is forced again at the
middle of the interval, which leaves half an interval for it to issue before the next expiry would take the
debt past the limit. A switch wait forces the refresh at once.

In per-bank mode each rank keeps one bit per bank for a held row, and one per bank for an open row, both from
the command broadcast. An ACT sets the held bit while the bank has a high-priority request, and so does the
rise of the request on an open bank, which covers a row opened by best-effort hits and an ACT that reached the
bus a cycle before the request showed. Neither sets it while the rank forces that bank's REFpb early at a low
lead. A PRE or PREab of the bank, or the end of the request, clears it. When every bank left in the round has
its bit set, a forced REFpb waits while the debt is below 8, or is 8 with more cycles left before the next
expiry than a forced REFpb needs to close a row and issue. That time is registered per channel in two stages
from the active timing bank. With two ranks the wait also needs a lead (below) of more than twice that time,
compared in a register of its own, because the arbiter passes one forced refresh at a time and the other
rank's can go first. The first half of the interval, as the REFab window uses it, would leave too
little at the shortest scaled per-bank intervals. Closing a held row would cost the read tRP, tRFCpb and tRCD
on top of the row cycle it has already paid, which the bound does not allow. A REFpb picked in the few cycles
before the ACT reached the refresh unit is still held by the arbiter, so the arbiter drops a held REFpb whose
bank's bit rises while the wait applies, and the rank then offers another bank or nothing.

A 4 KB read can keep its row for longer than a scaled per-bank interval, so a rank with a high-priority
request and no free bank left in the round forces its REFpb early while its lead is short. The lead is the
timer plus one multiple of the interval for each unit of debt below 8. It is registered in two stages, the
multiple chosen by the debt from those that the switch threshold already keeps, and compared with the row
window (320 + ``rc`` + ``rfc_pb``, for 256 beats, tRC, tRFCpb and 64 cycles of overhead), the time a forced
REFpb needs to close a row and issue, and 24 cycles for the stages and the path to the scheduler. A read that
arrives at a long lead is held for at least the row window. The lead is low when it is short by more than 20
cycles, so that an ACT that meets the start of the early forcing, before the REFpb has reached the scheduler,
still has the row window ahead and is held.

The early REFpb reaches the scheduler about four cycles after the read's first chunk enters its queue, and a
read whose bank is precharged can issue its ACT in three. Such a row, opened at a low lead, is not held, so
the early REFpb closes it after tRAS and the read pays tRAS, tRP and tRFCpb, as much as a refresh before its
ACT would cost. Both channels see the chunks of a 2 KB read within a cycle and have the same timers, so the
other channel then usually refreshes the bank before its own ACT, and the two refreshes overlap. A hold would
instead close the row when the room at a debt of 8 runs out, often after the read's chunks on that channel had
waited for the other channel through the in-order R path, and the read would pay two per-bank refreshes in
series.

Without a high-priority request a busy rank still postpones to the limit, so a switch can still meet the
highest debt that load builds. An idle rank and a rank in power-down have free banks, so power-down still
ends at the postpone limit. The lead, the bits and the room come from registers, so the path from the
scheduler's bank lookups to the request grows only by one step of the bank choice.

Each rank also counts down a hold window from every REFab, of tRFCab + tRC + 16 cycles, registered once per
channel from the active timing bank. While the window runs, any forced refresh of the rank waits as long as a
high-priority request is queued on it, so a read that met the REFab is served before the next one. A debt above
the limit, as after ``POSTPONE_MAX`` is lowered, is then paid one REFab per window while high-priority reads
keep arriving. The window holds a refresh only while the debt is below 8, the device's own postpone limit, or
is 8 in the first half of the interval, so the debt never passes 8 even with a window longer than the
interval.

The device may report a hotter MR4 code at any poll, and the scheduler cannot know it before the data is back.
The refresh unit therefore asks for derating from the first poll request until the results of the rank's
polls in flight, which it counts, have been taken. It keeps asking when an unforced request gives way to a
refresh, so derating turns on once per poll. In byte mode both dies' codes are looked up in the MR4 table in
parallel and the entry with the shorter interval is taken.

The timing checker keeps the derate adders and, at the edge at which derating turns on, adds them to the
running rcd, ras, ACT-to-ACT, rrd and rank timers, and restarts expired ones from the adder. The timers were
loaded from the non-derated limits, and the adder has to cover the pairs whose first command issued before
the turn-on. The poll's MRR reaches the PHY two cycles after the turn-on at the earliest, and
the eligibility of any later command is computed from the extended timers.

Each rank keeps a switch threshold for the dispatch rule of the interface specification. Multiples of the
scaled refresh interval (the odd ones and six from registered adds, the rest by shifting) are compared with
the switch window and the lowest multiple that covers it gives the expiry count, over three registered
stages. The channel's ``switch_ok`` is registered from the ranks' debt compares and stays low for seven cycles
after an MR4 result, while the stages settle. While ``switch_wait`` is high a rank above its target (one below
the threshold) raises a forced refresh, and in per-bank mode uses REFab while its debt is above zero,
because one REFab pays up to eight units within one ``rfc_ab`` instead of eight REFpb at ``pbr2pbr``
spacing.

Sequencer and set points
------------------------

The sequencer fetches one instruction per cycle from its single-port microcode RAM, in three states (fetch,
decode and execute) and a wait state for instructions that wait. POLL sources and branch conditions are
registered one cycle ahead of their use, off the compare path. Scripts take the command buses through the
quiesce handshake and give them back with RELEASE or END. A swap-marked command changes the active set point
at the edge at which it reaches the PHY, and the registers load the new timing bank into the registered active
copy at the same edge. Nothing else changes the active set point, so a timing bank write never changes the
timing of a running set point.

The refresh hold rises at the dispatch of a switch or PHY-update event and at a QUIESCE, and it is also held
while ``dram_reset_n`` is low. Because a refresh picked in the cycle in which the hold rises still issues, the
quiesce request waits two cycles after the hold before it trusts the channels' tRFC and tXSR status.

The event unit keeps one pending flag per source and picks in the fixed order of the specification. A switch
that needs a script is picked only while ``switch_ok`` of both channels' ``fly_status_if`` is high, and
``switch_wait`` is driven to both refresh units while such a switch or a PHY update is pending, so that they
pay debt down before the refresh hold rises. A boot flag, set by reset and cleared when the first software
start is picked, blocks every other source in the same way as the fault hold, because the entries and the
microcode are not valid before software has loaded them.

A switch is answered in the cycle after its END or its fault. A fault that keeps the buses still sends the
response, with ``fc_rsp_fault`` and ``fc_rsp_abort`` high, and leaves the fault hold set, so a second request
stays pending until a recovery script ends.

The PHY handshake unit starts a handshake only when ``phy_init_complete`` is high and ``phy_ctrlupd_ack`` is
low, waiting in a state of its own under the same timeout as the steps. The PHY may still be finishing a
request withdrawn by a reset, so the PHY inputs are sampled in reset as well, and the first cycle after reset
sees them as they are. ``phy_init_freq`` is forced to 0 while ``rst_n`` is low. The PHY-update handshake reads
``phy_phyupd_req`` from the port rather than from its registered copy, so a request that falls in the cycle
before the acknowledge is due is not acknowledged.

The registers take APB read data at the end of the setup phase into a register that drives ``prdata`` and is
cleared after the access phase. The address decode and the write rules are registered in the same cycle, and
the access phase uses them for ``pslverr`` and for the write enables. The read multiplexer and the decode are
then timed from ``paddr`` to registers, not from ``paddr`` to the port. A ``UC_DATA`` read keeps its wait
state for the microcode RAM, whose output goes to ``prdata`` in the second access cycle. A write that passed
its rule in the setup cycle is safe in the access cycle. ``CFG_HOLD`` stops dispatch, so an idle sequencer
stays idle and no swap can make an inactive bank active, and a swap in a running script can only turn the
written active bank into an inactive one.

Timing
------

The design is synthesized for one clock of 1875 ps at the slow corner, with the port budgets below. Long paths
are cut by registers that do not change the latencies of the test plan (AR to ACT in four cycles, PHY read
data to R in three). The synthesis constraints have no timing exception, and the layout constraints have one,
on the paths from port to port (see Port budgets).

* Each front end holds a registered copy of the address map, with a one-hot source select per DRAM address
  bit and the device rules folded in, and of the capacity and the capacity less one. The AR and AW decisions
  therefore decode no configuration and need no incrementer for the next MiB.
* The W side maps the next beat a cycle ahead, both as the next beat of its burst and as the first beat of
  the next burst, so the W handshake only chooses between two registered chunk addresses.
* An idle splitter lane loads the accepted burst whether or not it takes it, the R order lists take a chunk a
  cycle after it forms, and the AR table keeps the third beat address of every read. The AR decision and the
  retirement of a burst step no beat address.
* The data path reads the write-latency wheel a cycle ahead and registers the reorder-slot decode of
  returning read data with the data.
* The command queues keep the reset out of their arbitration, so only the grants that the front ends see are
  held low in reset, and take the scheduler's issue strobes into registers for their counts and forward holds.

Three kinds of path from an input to an output stay in the design by specification. ``s_axi_arready`` depends
on ``s_axi_arqos``, ``s_axi_wready`` depends on the ``s_axi_wvalid`` of every port through the W arbitration of
the command queues, and every ready and valid output of the AXI ports and the PHY is gated by ``rst_n``, whose
distribution tree lies on those paths.

Port budgets
~~~~~~~~~~~~

Every SoC port (AXI, APB, the frequency-change port, ``irq`` and ``rst_n``) gives 30 % of the cycle to the SoC.
The PHY ports lead through the training unit to the PHY, and the unit's mission path holds no register, so one
cycle from register to register is divided between the three parts, in both directions:

=============== ========== ============================================================================
Part            Share (ps) Covers
=============== ========== ============================================================================
controller      900        a register to a ``phy_*`` output of the controller, or a ``phy_*`` input to a
                           register
training unit   525        ``mc_*`` to ``phy_*`` (command group, write data, read and write enables), or
                           ``phy_rddata_valid`` and ``phy_rddata`` to ``mc_rddata_valid`` and ``mc_rddata``
PHY             450        the unit's ``phy_*`` outputs to a PHY register, or a PHY register to the unit's
                           ``phy_rddata*`` inputs
=============== ========== ============================================================================

The handshakes between the controller and the unit (frequency change and PHY update) have no PHY part, so the
unit gets 975 ps of their cycle. The unit's other PHY ports (codes, samples, votes and the PLL) give 30 % of the
cycle to the PHY, as the SoC ports do. Each part holds the clock uncertainty and layout reserve of its own
block. The unit's part is wider than its mission path needs (about 112 ps), and the hold buffers of those paths
must fit in it. Every input but ``clk`` is driven by a ``BUFx2_ASAP7_75t_R``, every output drives 4 fF, and no
transition may exceed 187.5 ps, a tenth of the period. The synthesis and layout constraints of both tops take
these figures from ``syn/fly_top_budget.tcl``. In synthesis the SoC ports are timed from the clock's source, and
the PHY interface from the registers' edge, because the unit's and the PHY's registers sit on this block's clock
tree. Layout times every port from the registers' edge, with a virtual clock whose latency follows the block's
tree from clock tree synthesis on.

A path from an input port to an output port runs between registers of two neighbouring blocks, whose skew
the clock uncertainty covers, and not between registers of this block's tree. The layout constraints of both
tops therefore time every such path without clock latency, by a maximum delay of the period less the setup
uncertainty (1825 ps) and a minimum delay of the hold uncertainty (50 ps), from every input but ``clk`` to
every output. The port delays stay, so these paths get the figures of an ideal clock. Without the exception
a path from port to port was launched at the tree's late latency and captured at its early one, and the
reverse for hold, which cost about 136 ps in the controller and 103 ps in the unit. Paths between a port and
a register keep the latency. Synthesis and ``make chain`` time these paths with ideal clocks, where the
exception changes no figure, so their constraints go without it.

``rst_n`` reaches the block at 562.5 ps and gates every valid and request output of the PHY port in the same
cycle, so its first buffers must hand it to those gates within the controller's 900 ps, and these gates are the
controller's latest paths.

Synthesis results
~~~~~~~~~~~~~~~~~

The synthesis constraints keep 150 ps of the cycle for placement and routing on top of the clock's own 50 ps
uncertainty, so the estimate must meet 1875 ps less 200 ps of setup uncertainty. ``make synth`` fails on any
negative slack of the estimate, and on a clock that synthesis could not reach. It meets the clock with 19 ps
to spare, with 444,337 cells, 84,409 of them registers, and 62,387 um2.

The table lists the ten latest paths of that estimate (wires, clock tree and port buffers estimated before
placement), with their slack beyond the 150 ps reserve, as ``make synth`` writes them to
``$(BUILD)/synth/paths.txt``. The estimate lists at most four paths of each kind (input to register, register
to register, register to output and input to output). Four input-to-output paths are among the ten, so a
later path of that kind could be missing.

=== ============================================== ============================================== ==========
No. From                                           To                                             Slack (ps)
=== ============================================== ============================================== ==========
1   ``rst_n``                                      ``phy_cmd_valid[0]``                           19.5
2   ``rst_n``                                      ``phy_cmd_valid[1]``                           20.8
3   ``rst_n``                                      ``s_axi_awready[0]``                           26.4
4   ``rst_n``                                      ``s_axi_arready[1]``                           29.3
5   scheduler, pick stage command register (ch0)   scheduler, eligibility stage                   36.4
6   scheduler, pick stage command register (ch0)   scheduler, eligibility stage                   48.1
7   write queue, entry busy flags (ch0)            ``s_axi_wready[0]``                            54.3
8   write queue, entry busy flags (ch1)            ``s_axi_wready[1]``                            55.5
9   write queue, entry busy flags (ch1)            ``s_axi_wready[2]``                            57.8
10  data path, read return spot (ch0)              front end, held chunk select (port 1)          59.2
=== ============================================== ============================================== ==========

``make chain`` times the PHY interface once across the netlists of ``make synth`` and ``make synth-trn``, with
the SoC's ``rst_n`` at 562.5 ps and the PHY's part of the table at the unit's PHY ports, and fails on any
negative slack. Without wires, and with the layout reserve kept, the latest path of each group has this slack:

============ ================================================ ========================================== ==========
Group        From                                             To                                         Slack (ps)
============ ================================================ ========================================== ==========
command      ``rst_n``                                        unit, owed write enables of the controller 276.1
write        ``rst_n``                                        ``phy_rddata_en[0]``                       294.4
read         ``phy_rddata_valid[1]``                          controller, read return tag count (ch1)    717.9
handshake    ``rst_n``                                        unit, command engine write line (ch1)      79.8
============ ================================================ ========================================== ==========
