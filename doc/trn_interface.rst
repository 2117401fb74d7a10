Fernley-DMC training unit interface specification
=================================================

The training unit ``fly_trn_top`` is the digital training and drift-tracking logic of the LPDDR4/LPDDR4X PHY
that sits behind the controller's PHY interface. It trains the command bus, write leveling, the read gate and
the read and write data eyes with their reference voltages, for each of the three set points, each channel
and each rank. It keeps the trained delay and reference-voltage codes, drives the active set point's codes to
the PHY's delay lines, swaps them at a frequency change, and keeps them centred as voltage and temperature
drift. The delay lines, receivers, serializers, CA encoder and PLL belong to the PHY. The unit drives their
codes and reads their samples. This document specifies everything seen at the ports and registers of
``fly_trn_top``.

Each channel has two byte lanes of nine bits: DQ0 to DQ7 and DMI, which is bit 8. The bit index of a channel
is 9 x lane + bit (0 to 17). There are two channels, two ranks and three set points, of which set point 0 is
the fastest.

Clock and reset
---------------

All ports are synchronous to the rising edge of ``clk``, the controller's clock, which is the PHY's digital
clock at a 1:4 ratio and slows with the set point. The PLL changes it only while ``pll_req`` is high and
``pll_ack`` is low (see `PLL handshake`_). The unit requests the PLL in a frequency-change handshake, in
command-bus training of a set point other than the active one (inside a PHY-update window, before refresh is
enabled), and in the recovery after its own reset.

``trn_rst_n`` is the unit's synchronous, active-low reset, and ``mc_rst_n`` is the controller's reset, an input
that the unit only observes. Both must be held low for at least two cycles.

Reset of the unit
~~~~~~~~~~~~~~~~~

``trn_rst_n`` clears control state only: the sequencer, the window and its handshakes, the command engines and
comparators, the eye finder, the tracking counters and timers, and every register of `Registers`_ (they
return to their reset values). The code store, the offsets and the drift state (see `Drift state and
offsets`_) are data state and keep their contents, and so does ``STATUS.ACTIVE_SP``. The owner queue of the
read data, the rank power state and the wait of each step, write offset or BASE reference that the store has
already taken (see `Steps and write offsets that wait for a gap`_) are reset by ``mc_rst_n`` alone. A reset of the unit alone in mission mode therefore leaves the PHY's codes, the DRAM and
the controller's traffic untouched. The store's data has no reset at all, so software fills it with the
default codes after power-up (see `Programming sequence`_).

From the first rising edge of ``clk`` at which ``trn_rst_n`` is low, and for as long as it stays low:

* ``mc_phyupd_req``, ``mc_init_complete`` and ``pll_req`` are low;
* the command group belongs to the controller, so every controller group passes to the PHY as in mission
  mode;
* the code outputs carry the tracked codes, with no sweep code in place.

``pready``, ``pslverr``, ``prdata`` and ``irq`` are low in every cycle in which ``trn_rst_n`` is low, from the
first one on. No APB transfer is accepted in reset, and a transfer whose access phase falls in the first cycle
after the reset completes normally.

After the reset the frequency-change agent recovers. It waits until ``pll_ack`` is low. If ``mc_init_start``
is high, it takes it as a new request and runs the whole change of `Frequency change`_ (write-back, PLL,
load). Otherwise, if a load of the active registers was cut off by the reset, and ``mc_rst_n`` was high in the
last cycle of the unit's reset and still is, it loads ``ACTIVE_SP`` again with its offsets, and then raises
``mc_init_complete`` without a PLL request. (With the controller in reset the DRAM is initialized again, and
its first frequency change loads the codes anyway.) The store marks a load in progress in a flag that the reset
does not clear, writes nothing back while the flag is set, and the old set point's RAM words were written back
before that load began, so no code is lost. After a reset of the unit every word of the active registers
counts as changed, so the next write-back writes them all. ``STATUS.FC_BUSY`` is high during the recovery, which raises no event. A reset during
command-bus training of another set point leaves the PLL at that set point until the next frequency change,
and the DRAM in CBT mode, so software must initialize the DRAM again (its initialization script brings the PHY
to set point 0 with a frequency change) and run CBT again. At power-up the controller is in reset as well, so
``mc_init_start`` is low and the recovery depends on nothing that the default fill has not yet written.

Reset of the controller
~~~~~~~~~~~~~~~~~~~~~~~

While ``mc_rst_n`` is low the unit treats the controller as idle. It drops ``mc_phyupd_req`` and raises no
window request, and a window whose acknowledge falls is withdrawn (see `Withdrawn acknowledge`_). The
controller's reset drops ``mc_init_start``, which withdraws a frequency change in progress (see `Frequency
change`_). Every rank returns to the awake state, the owner queue of the read data empties, the oscillator
interval timer restarts when ``mc_rst_n`` rises, and the read-tracking vote counters, pending read steps and
pending write offsets are cleared. A training start or tracking
request made while ``mc_rst_n`` is low waits and raises its window request after ``mc_rst_n`` rises. The
controller then holds the request until its first software-started script has run.

Ports
-----

The unit sits between the controller's PHY interface and the PHY's datapath. Its ``mc_*`` ports connect to
the controller's ``phy_*`` ports of the same name, and its ``phy_*`` ports go to the PHY. The controller's
``phy_ctrlupd_req``, ``phy_ctrlupd_ack`` and ``dram_reset_n`` go directly to the PHY. Groups marked per
channel are arrays indexed by channel (0 or 1), for example ``mc_cmd[1]``.

Clock and resets
~~~~~~~~~~~~~~~~

============== === ===== ==========================================================
Signal         Dir Width Notes
============== === ===== ==========================================================
``clk``        in  1     controller clock, set by the PLL
``trn_rst_n``  in  1     reset of the unit, synchronous, active low
``mc_rst_n``   in  1     reset of the controller, observed only
============== === ===== ==========================================================

Controller side
~~~~~~~~~~~~~~~

===================== === ===== =========================================================================
Signal                Dir Width Notes
===================== === ===== =========================================================================
``mc_cmd_valid``      in  1     per channel, the controller's command group
``mc_cmd``            in  4     per channel, command code of the controller's specification
``mc_cs``             in  2     per channel, rank mask
``mc_bank``           in  3     per channel
``mc_row``            in  18    per channel
``mc_col``            in  6     per channel
``mc_ma``             in  6     per channel
``mc_op``             in  8     per channel
``mc_wrdata_en``      in  1     per channel
``mc_wrdata``         in  128   per channel
``mc_wrdata_mask``    in  16    per channel, 1 = byte not written
``mc_rddata_en``      in  1     per channel
``mc_rddata_valid``   out 1     per channel, ``phy_rddata_valid`` of the controller's reads only
``mc_rddata``         out 128   per channel, equal to ``phy_rddata``
``mc_init_start``     in  1     frequency-change request
``mc_init_freq``      in  2     target set point
``mc_init_complete``  out 1     high while the unit is at rest, low while it changes
``mc_phyupd_req``     out 1     the unit asks for the command bus
``mc_phyupd_ack``     in  1     the controller has handed over the command bus
===================== === ===== =========================================================================

PHY datapath
~~~~~~~~~~~~

===================== === ===== =========================================================================
Signal                Dir Width Notes
===================== === ===== =========================================================================
``phy_cmd_valid``     out 1     per channel, a command or a primitive in this cycle
``phy_cmd``           out 4     per channel, DRAM command code, 0 with a primitive
``phy_prim``          out 3     per channel, PHY primitive, 0 with a DRAM command
``phy_cs``            out 2     per channel, rank mask
``phy_bank``          out 3     per channel
``phy_row``           out 18    per channel
``phy_col``           out 6     per channel
``phy_ma``            out 6     per channel, mode register of MRW and MRR
``phy_op``            out 8     per channel, MRW data, MPC operand or primitive operand
``phy_wrdata_en``     out 1     per channel
``phy_wrdata``        out 128   per channel
``phy_wrdata_mask``   out 16    per channel, write mask of the controller or DMI data of the unit
``phy_rddata_en``     out 1     per channel
``phy_rddata_valid``  in  1     per channel
``phy_rddata``        in  128   per channel
``phy_rddata_dmi``    in  16    per channel, DMI of each beat and lane, used by the unit only
``phy_sample_valid``  in  1     per channel, a sampled level returns
``phy_sample``        in  16    per channel, the sampled levels
``phy_pd_valid``      in  2     per channel, a phase-detector vote of each lane
``phy_pd_late``       in  2     per channel, 1: the read DQS should move later
``phy_gate_valid``    in  2     per channel, a gate report of each lane
``phy_gate_late``     in  2     per channel, 1: the first DQS edge came after the gate position
``phy_vote_rank``     in  1     per channel, rank of the read that the votes and reports belong to
===================== === ===== =========================================================================

PLL
~~~

=============== === ===== ============================================================
Signal          Dir Width Notes
=============== === ===== ============================================================
``pll_req``     out 1     move the PLL to ``pll_freq``
``pll_freq``    out 2     set point, held while ``pll_req`` is high
``pll_ack``     in  1     the PLL runs at ``pll_freq``
=============== === ===== ============================================================

Code outputs
~~~~~~~~~~~~

Each code is 8 bits. The arrays are indexed by channel, rank, lane and bit in that order.

===================== === ========================= ======================================================
Signal                Dir Per                       Notes
===================== === ========================= ======================================================
``phy_ca_code``       out channel, rank             CA delay
``phy_cs_code``       out channel, rank             CS delay
``phy_wr_dqs_code``   out channel, rank, lane       write DQS launch delay
``phy_gate_code``     out channel, rank, lane       read gate opening
``phy_rd_dqs_code``   out channel, rank, lane       read DQS delay
``phy_rd_vref_code``  out channel, rank, lane       PHY receive Vref
``phy_rd_dq_code``    out channel, rank, lane, bit  read deskew of DQ0 to DQ7 and DMI (bit 8)
``phy_wr_dq_code``    out channel, rank, lane, bit  write deskew of DQ0 to DQ7 and DMI (bit 8)
===================== === ========================= ======================================================

The PHY applies the set of the rank that each command selects with its ``phy_cs``.

APB4 slave and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~

``psel``, ``penable``, ``pwrite``, ``paddr[11:0]``, ``pwdata[31:0]``, ``pstrb[3:0]``, ``pprot[2:0]``,
``prdata[31:0]``, ``pready``, ``pslverr`` and ``irq``. ``pstrb`` and ``pprot`` are ignored, so every write
writes the whole word. ``pready`` is high in every cycle in which ``trn_rst_n`` is high, so every access
completes in its first access cycle. An access whose ``paddr[1:0]`` is not zero gets PSLVERR. A read returns
the value that the register held in the setup cycle (``psel`` high, ``penable`` low), and whether an access
gets PSLVERR is also decided with the state of the setup cycle. ``prdata`` is zero in every cycle except the
completing cycle of a read that gets no PSLVERR. A write takes effect at the end of its access cycle. ``irq``
is a level, high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero.

Mission path
------------

While the controller owns the command bus, every controller group passes to the PHY with no added cycle:
``phy_cmd_valid`` to ``phy_op`` equal ``mc_cmd_valid`` to ``mc_op`` in the same cycle, with ``phy_prim`` = 0,
``phy_wrdata_en``, ``phy_wrdata`` and ``phy_wrdata_mask`` equal the controller's, ``phy_rddata_en`` equals
``mc_rddata_en``, and ``mc_rddata_valid`` equals ``phy_rddata_valid``. ``mc_rddata`` always equals
``phy_rddata``.

The owner of the command group is a register that starts as the controller and changes only in a PHY-update
window (see `Bus ownership`_). While the unit owns it, the command group comes from the unit and commands
from the controller are dropped. The controller issues none in that time, because it has acknowledged the PHY
update. Write data and read enables are merged: ``phy_wrdata_en`` = ``mc_wrdata_en`` | the unit's write
enable, with the unit's data and mask in its own cycles, and ``phy_rddata_en`` = ``mc_rddata_en`` | the
unit's read enable. Read data returns in the order of the read enables. For each channel
the unit keeps an in-order queue of the owner of every ``phy_rddata_en`` cycle, the unit or the controller,
and each returning beat goes to the owner at the head of the queue: a controller beat raises
``mc_rddata_valid`` and a beat of the unit does not. A beat that finds the queue empty goes to the controller.
The queue is reset by ``mc_rst_n`` and not by ``trn_rst_n``, so no beat reaches the controller that it did not
request and none that it requested is lost. It has 32 entries, so ``RDLAT`` of every set point must be at most
30. ``phy_rddata_dmi``,
``phy_sample_valid`` and ``phy_sample`` go only to the unit.

Bus ownership
-------------

The unit issues DRAM commands and primitives only inside a PHY-update window. It raises ``mc_phyupd_req`` and
the controller's PHY-update script brings the bus to rest (it wakes ranks from power-down, precharges every
bank and may pay refresh) and raises ``mc_phyupd_ack``. The unit then asks for the bus, and the owner
switches to the unit at the first clock edge at which no read data of the controller is outstanding on either
channel and ``mc_wrdata_en`` and ``mc_rddata_en`` are low on both. The unit waits ``GUARD`` cycles of the
active set point from the owner switch, which covers tRFCab, tRPab and tMRW of the controller's last command,
and then runs its commands. When its last read data and samples have returned, it hands the bus back. The
owner returns to the controller at a clock edge, and ``mc_phyupd_req`` falls in a later cycle. The controller
then drops ``mc_phyupd_ack``. The unit raises a new request only while the acknowledge is low.

A window is requested for each training start (or each step with ``WIN_PER_STEP``), each oscillator round,
each re-centring pass and each step window. Requests that meet wait and are served one window at a time.
When no window is held, the step window goes first, then an oscillator round, then a re-centring pass, then the
training start. A start with one window holds it until the start ends, and with ``WIN_PER_STEP`` tracking
can run between its steps. The unit raises no new ``mc_phyupd_req`` while a frequency change is in progress
and keeps one that is already high.

Deadlines
~~~~~~~~~

A training window may last ``TRN_DEADLINE`` cycles from the rise of ``mc_phyupd_ack``, and a tracking,
step or re-centring window ``TRK_DEADLINE`` cycles. At its deadline the unit issues no further command.
An operation that a command engine has already taken completes its issue (at most a whole point: ``REPEATS``
transfers with their gaps and write data), and in CBT of another set point a PLL move in progress finishes and
the PLL returns to the active set point. The outstanding read data and samples are drained within ``TIMEOUT``
cycles, and the bus is handed back. ``mc_phyupd_req`` therefore falls no later than the deadline plus the rest
of that operation, plus the PLL's return where it applies, plus ``TIMEOUT`` plus 32 cycles after the
acknowledge rose. The unit reports the
DEADLINE error. A training start ends with its window, and the steps not yet finished do not run. A step cut
before its results begin to go to the store writes none of them, even after its last transfer, and a step whose
results have begun to go out writes all of them with their references and reports its status. ``BUSY`` falls
once they are written, and can fall before the window has drained, which ``WINDOW`` shows. After a cut the unit
sends no CBT exit and none of the MR13, MR2 or MR14 writes that end a step, so the DRAM can be left in
command-bus training, in write leveling or at a trial VrefDQ, and software must initialize the DRAM again before
traffic. A tracking window that reaches its deadline writes no
oscillator result and applies no read step or write offset. Software must program both deadlines above zero.

Withdrawn acknowledge
~~~~~~~~~~~~~~~~~~~~~

If ``mc_phyupd_ack`` falls while ``mc_phyupd_req`` is high (the controller's script timed out, or the
controller was reset), the unit issues no command from the next cycle on, even inside a point that a command
engine has taken, and gives the bus back at once. The
command group belongs to the controller again by the second cycle after the first cycle in which the
acknowledge is low. Only the read and write enables of the unit's commands issued up to that first cycle follow,
at their latencies. The unit's read data that is still due is taken by the unit and never passed to the
controller, and its write data that is already due is still driven. The sweep codes leave the code outputs
with the bus, because the controller may send traffic to the rank under training at once. The unit's own reads
still in flight can therefore see their codes change, which does no harm because their results are dropped.
The unit then drops ``mc_phyupd_req``,
reports the WITHDRAW error and ends the training start or tracking operation as a deadline does.

Frequency change
----------------

The unit is the PHY's agent in the controller's frequency-change handshake. ``mc_init_complete`` is high while
the unit is at rest. When ``mc_init_start`` is high while ``mc_init_complete`` is high, the unit takes the
request:

#. It latches the target set point from ``mc_init_freq`` and drops ``mc_init_complete``. ``FC_BUSY`` rises.
#. It writes back to the RAM words of ``ACTIVE_SP`` those words of the active registers that training or the
   code window changed since they were loaded, so no trained result is lost. Tracking changes no word, so a
   change in mission mode usually writes nothing back.
#. It moves the PLL to the target (see `PLL handshake`_). The clock may change from here on.
#. It loads the target's RAM words into the active registers, and ``ACTIVE_SP`` becomes the target. It then
   computes the target's write, read and gate offsets from the present drift state and the target's
   references (see `Drift state and offsets`_), with no threshold, so a set point that was idle while the
   delays drifted comes back with offsets for the present delays. Pending read steps and write offsets were
   dropped when the change was taken.
#. It raises ``mc_init_complete`` and waits for ``mc_init_start`` to fall. ``FC_BUSY`` falls and the SWITCH
   event is raised.

After the change, an oscillator round is requested if ``TRK_AFTER_SWITCH`` and ``OSC_EN`` are set, and a
re-centring pass if ``RECENTER_AFTER_SWITCH`` is set, so the offsets computed at the load are measured
again at once. A request made at the end of a change merges into a round whose delays are still being
computed. A change to the set point that is already active runs all the steps and leaves the codes as they
were. The controller never requests set point 3.

The unit's own cycles in the handshake, from the rise of ``mc_init_start`` to the rise of
``mc_init_complete`` less the time from the rise of ``pll_req`` to the rise of ``pll_ack``, are at most 128.

If ``mc_init_start`` falls while ``mc_init_complete`` is low (the controller's handshake timed out, or the
controller was reset), the request is withdrawn. The unit finishes the step in progress. If the PLL has moved,
it moves it back to the old set point. If the active registers have been loaded with the target, it loads the
old set point again, whose RAM words were written back in step 2, and computes its offsets again from the same
drift state, so the old codes and offsets return. It then raises
``mc_init_complete``. A withdrawn change raises no event and requests no tracking.

The agent is independent of windows. The controller never runs a switch inside a PHY-update window, and the
unit issues no DRAM command inside a frequency-change handshake. Software must not request a frequency change
while ``BUSY`` is high, because the steps other than CBT write to the active set point (see `Training
steps`_).

PLL handshake
~~~~~~~~~~~~~

The handshake has four phases. The unit raises ``pll_req`` with ``pll_freq`` and holds both. The PLL moves,
during which ``clk`` may change, and raises ``pll_ack`` when it runs at ``pll_freq``. The unit drops
``pll_req``, and the PLL then drops ``pll_ack``. A request for the set point the PLL already runs at is
acknowledged at once. The unit never raises ``pll_req`` while ``pll_ack`` is high. If ``pll_req`` falls
before ``pll_ack`` rose, which happens only at a reset of the unit, the PLL still completes the move, raises
``pll_ack`` for at least one cycle and drops it once it sees ``pll_req`` low.

Primitives and samples
----------------------

A command cycle with ``phy_cmd_valid`` high and ``phy_prim`` not zero carries a PHY primitive in place of a DRAM
command. ``phy_cmd`` is then 0 and don't care, and ``phy_cs`` selects the rank.

========= ==== ===================================================================================================
Primitive Code Meaning
========= ==== ===================================================================================================
CBT_ENTER 1    enter command-bus training signalling for rank ``phy_cs`` (after the unit's MRW of MR13 with OP[0] = 1)
CBT_PAT   2    drive the CA pattern ``phy_op[5:0]`` with CS of rank ``phy_cs``. Returns one sample cycle.
CBT_VREF  3    set VrefCA to ``phy_op[6:0]`` through the CBT signalling
CBT_EXIT  4    leave CBT signalling (before the MRW of MR13 with OP[0] = 0)
WL_PULSE  5    one write-leveling DQS pulse on both lanes of rank ``phy_cs``. Returns one sample cycle.
GATE      6    issue an MPC read DQ calibration to rank ``phy_cs`` and sample DQS at the gate position. Returns
               one sample cycle.
========= ==== ===================================================================================================

A sample cycle has ``phy_sample_valid`` high. After CBT_PAT, ``phy_sample[5:0]`` is the DRAM's echo of the CA
pattern that it sampled. After WL_PULSE, ``phy_sample[8l+7:8l]`` is lane *l*'s level of the DRAM's CK sampled
by DQS, and after GATE it is lane *l*'s DQS level at the gate position. The unit uses bit 8\ *l* of each lane.
Samples return in order, one for each sampling primitive, within ``TIMEOUT`` cycles of the primitive's command
cycle.

The unit's read-type commands are MRR and the MPCs RD FIFO (0x41) and RD DQ calibration (0x43). For each it
raises ``phy_rddata_en`` in cycles *t* + ``RDDATA_EN`` and *t* + ``RDDATA_EN`` + 1 after the command in cycle
*t*, and the PHY returns the data ``RDLAT`` cycles after each of them, as for the controller. Its write-type
command is the MPC WR FIFO (0x47), with ``phy_wrdata_en`` in cycles *t* + ``WRLAT`` and *t* + ``WRLAT`` + 1.
These latencies are those of the set point at which the DRAM runs when the command issues. In a training write
``phy_wrdata_mask`` bit 2\ *b* + *l* is the DMI data bit of lane *l* at beat *b*, and ``phy_rddata_dmi`` bit
2\ *b* + *l* returns it. Beat *b* of lane *l* is byte 2\ *b* + *l* of a data cycle, and a BL16 burst is two
cycles (beats 0 to 7, then 8 to 15). The MRR value of lane 0 is byte 0 of the first data cycle, and in byte
mode lane 1's is byte 1.

Every unit command of a channel is followed by a gap before the next command of that channel: ``T_MRW`` after
an MRW, ``T_MRR`` after an MRR, ``T_CMD`` after an MPC or a GATE primitive, ``T_CBT`` after the other CBT
primitives, ``T_WL`` after a WL_PULSE and ``T_WR_RD`` from an MPC WR FIFO to its MPC RD FIFO. A gap *g* means
that the next command issues at least *g* cycles later, so 0 and 1 both allow the next cycle. The gaps are
those of the set point at which the DRAM runs.

Codes
-----

All delay and Vref codes are 8 bits (0 to 255). For each channel and rank the unit keeps the codes below. The
references d0, e0_rd and e0_gate are 16 bits.

============= ======== ===========================================================================================
Code          Per      Meaning
============= ======== ===========================================================================================
ca, cs        rank     CA and CS delays
wr_dqs        lane     write DQS launch
gate          lane     read gate opening
rd_dqs        lane     read DQS delay. The read sampling point of bit *b* is ``rd_dqs`` + ``rd_dq``\ [*b*].
rd_vref       lane     PHY receive Vref
rd_dq         bit      read deskew of each DQ and DMI
wr_dq         bit      write DQ launch of each DQ and DMI relative to the lane's DQS
vref_ca       rank     MR12 value found by CBT, not driven to the PHY
vref_dq       rank     MR14 value found by the write eye, not driven to the PHY
d0            lane     D of the die when the set point was trained, 1/16 ps, 0: not tracked, not driven
e0_rd         lane     E\ :sub:`rd` when rd_dqs was trained, signed, 1/16 ps, not driven to the PHY
e0_gate       lane     E\ :sub:`gate` when gate was trained, signed, 1/16 ps, not driven to the PHY
============= ======== ===========================================================================================

The code outputs carry the tracked codes of each channel and rank: the active registers, with the offsets
added to wr_dq, rd_dqs and gate (see `Drift state and offsets`_). During a sweep the rank under training
carries the swept code, with no offset, in place of one field, on both channels:

=========== ========================================================================================
Swept field Codes of the rank under training
=========== ========================================================================================
CA          ``phy_ca_code`` = the swept code
CS          ``phy_cs_code`` = the swept code, and ``phy_ca_code`` = the CA result of this CBT step
WR_DQS      both lanes' ``phy_wr_dqs_code`` = the swept code
GATE        both lanes' ``phy_gate_code`` = the swept code
RD_DQ       every ``phy_rd_dq_code`` of the rank = the swept code, and both ``phy_rd_dqs_code`` = 0
WR_DQ       every ``phy_wr_dq_code`` of the rank = the swept code
=========== ========================================================================================

In the read eye with a Vref sweep, both lanes' ``phy_rd_vref_code`` of the rank also carry the Vref under test.

Code store
~~~~~~~~~~

The store holds the codes of three set points, two channels and two ranks as 64-bit words in a 128-word RAM,
addressed by {set point[1:0], channel, rank, word[2:0]}. Set point 3 is not a set point. Byte *k* of a word
is bits 8\ *k* + 7 to 8\ *k*.

==== ===================================================================================================
Word Contents
==== ===================================================================================================
0    rd_dq of lane 0, DQ0 to DQ7 in bytes 0 to 7
1    rd_dq of lane 1, DQ0 to DQ7 in bytes 0 to 7
2    wr_dq of lane 0, DQ0 to DQ7 in bytes 0 to 7
3    wr_dq of lane 1, DQ0 to DQ7 in bytes 0 to 7
4    byte 0 rd_dq lane 0 DMI, 1 rd_dq lane 1 DMI, 2 wr_dq lane 0 DMI, 3 wr_dq lane 1 DMI, 4 wr_dqs lane 0,
     5 wr_dqs lane 1, 6 gate lane 0, 7 gate lane 1
5    byte 0 rd_dqs lane 0, 1 rd_dqs lane 1, 2 rd_vref lane 0, 3 rd_vref lane 1, 4 vref_dq, 5 to 7 zero
6    [15:0] d0 lane 0, [31:16] d0 lane 1, [47:32] e0_rd lane 0, [63:48] e0_rd lane 1
7    byte 0 ca, 1 cs, 2 vref_ca, [39:24] e0_gate lane 0, [55:40] e0_gate lane 1, byte 7 zero
==== ===================================================================================================

The offsets are not kept in the store's words. A code-window write of word 6 or 7 changes the references
and leaves the offsets in use as they are, until the next load computes them again.

The active set point's words of both channels and ranks are held in the active registers, which drive the
PHY. The RAM holds the other two set points. Its words of the active set point are stale until the next
write-back, and the code window never reads them. The store takes one write per cycle, from the eye finder,
the tracker and the code window in that order of priority.

Default fill
~~~~~~~~~~~~

``CMD.FILL`` writes every word of the three set points, both channels and both ranks, in the RAM and in the
active registers, and sets ``ACTIVE_SP`` to 0. Every rd_dq and wr_dq code, DMI included, becomes ``DEF_DQ``.
wr_dqs, gate, rd_dqs, rd_vref, vref_dq, ca, cs and vref_ca take ``DEF_WR_DQS``, ``DEF_GATE``, ``DEF_RD_DQS``,
``DEF_RD_VREF``, ``DEF_VREF_DQ``, ``DEF_CA``, ``DEF_CS`` and ``DEF_VREF_CA``, and every d0, e0_rd and e0_gate
becomes 0. The fill also clears every offset and the drift state, and drops pending steps and write offsets.
``FILL_BUSY`` is high while the fill runs (96 RAM words, one per cycle). Code writes and window accesses wait
until it ends. A fill must not be started while ``BUSY``, ``TRK_BUSY``, ``WINDOW`` or ``FC_BUSY`` is high.

Training
--------

Training start
~~~~~~~~~~~~~~

``CMD.START`` starts the steps enabled in ``TRAIN.STEPS`` for set point ``TRAIN.TARGET_SP``, on the ranks in
``TRAIN.RANKS`` & ``DEV.RANKS`` and the channels in ``TRAIN.CHS``. The start is refused with the START error,
and nothing runs, when any of these holds in the cycle of the command:

* ``BUSY`` or ``FC_BUSY`` is high;
* ``TARGET_SP`` is 3;
* a step other than CBT is enabled and ``TARGET_SP`` is not ``ACTIVE_SP``;
* ``TRAIN.RANKS`` & ``DEV.RANKS`` is zero, or ``TRAIN.CHS`` is zero.

Otherwise ``BUSY`` rises and the enabled steps run in the order CBT, WL, GATE, RDEYE, WREYE, BASE, in one
PHY-update window for the whole start or, with ``WIN_PER_STEP``, in one window for each step. Each step runs
rank by rank, and on the enabled channels in parallel with the same sweep values. A rank in self-refresh on
any enabled channel when its turn comes is skipped on every channel and reported with the SR_SKIP error. The transfers of a point go to the rank under
training only. When the last step ends, ``BUSY`` falls and the DONE event is raised. ``CMD.ABORT`` ends the
start at the next point boundary as a deadline does, and raises DONE with no error. A start whose window
reaches its deadline, has its acknowledge withdrawn or meets a timeout ends in the same way with its error,
and raises DONE too.

Sweeps
~~~~~~

A step with a sweep (CBT, WL, GATE, RDEYE, WREYE) uses its ``SWEEP_*`` registers. The codes run from
``CODE_START`` up to ``CODE_END`` in increments of ``CODE_STEP``, and the last point is the last code on this
grid at or below ``CODE_END``. With ``VREF_EN`` the whole code sweep is repeated for each Vref from
``VREF_START`` up to ``VREF_END`` in increments of ``VREF_STEP``, as the outer loop. Software must keep
``CODE_START`` <= ``CODE_END`` and ``VREF_START`` <= ``VREF_END``. Each point issues ``REPEATS`` transfers on
each enabled channel. A bit passes at a point only if every transfer of the point compared correctly on that
bit. A sampled level (WL, GATE) is the majority of the repeats, and a tie counts as 0.

Training steps
~~~~~~~~~~~~~~

In the steps below *s* is the target set point, *a* the active set point, *r* the rank under training and
every command goes to rank *r* on each enabled channel. Every command keeps its gap.

CBT (command-bus training) may train a set point other than the active one.

#. MRW MR13 = ``MR13`` with OP[6] = ``FSP`` of *s* and OP[0] = 1, then CBT_ENTER.
#. If *s* is not *a*, the PLL moves to *s*. From here the gaps and latencies are those of *s*.
#. The CA sweep, with a CBT_VREF primitive and a wait of ``T_VREF`` at each Vref when ``VREF_EN`` is set. Each
   transfer is a CBT_PAT, with the pattern alternating ``CBT_PAT0`` and ``CBT_PAT1`` and starting with
   ``CBT_PAT0`` at each point. A transfer passes when all six echoed bits equal the pattern. Eye mode, one
   group per channel.
#. With a Vref sweep, a CBT_VREF with the chosen Vref.
#. The CS sweep over the same codes with no Vref. The CA code of rank *r* is held at its new centre on each
   channel, or at the channel's active CA code where the CA sweep found no eye.
#. If *s* is not *a*, the PLL moves back to *a*.
#. CBT_EXIT, then MRW MR13 = ``MR13`` with OP[0] = 0 and OP[6] as in ``MR13``.

The results are ca, cs and (with a Vref sweep) vref_ca of set point *s*.

WL (write leveling): MRW MR2 = ``MR2`` | 0x80 of *s*, a sweep of wr_dqs with one WL_PULSE per transfer, and
MRW MR2 = ``MR2``. Edge mode for each lane. The result is wr_dqs of each lane.

GATE: MRW MR32 = ``MR32``, MR40 = ``MR40``, MR15 = ``MR15`` and MR20 = ``MR20``, then a sweep of gate with one
GATE primitive per transfer. Edge mode for each lane. The result is gate of each lane.

RDEYE (read eye): the four MRWs of GATE, unless GATE ran earlier in this start. With a Vref sweep the PHY's
receive Vref of the rank is the Vref under test, with a wait of ``T_VREF`` after each change. The sweep sets
every rd_dq of the rank to the code and rd_dqs to 0. Each transfer is an MPC RD DQ calibration (0x43). Beat
*i* (0 to 15) of DQ *j* of lane *l* is expected to be bit *i* of the pattern, where pattern bits 0 to 7 are
``MR32`` OP[0] to OP[7] and bits 8 to 15 are ``MR40`` OP[0] to OP[7], inverted when bit *j* of the lane's
inversion mask is set (``MR15`` for lane 0, ``MR20`` for lane 1). DMI carries the pattern with no inversion.
Eye mode, one group per lane. The results are:

* rd_vref of each lane, with a Vref sweep;
* rd_dqs of each lane = the smallest centre of the lane's passing bits;
* rd_dq of each passing bit = its centre less the lane's new rd_dqs.

A failing bit keeps its rd_dq, and a lane with no passing bit keeps its rd_dqs.

WREYE (write eye): with a Vref sweep, MRW MR14 = the Vref under test and a wait of ``T_VREF`` at each Vref. The
sweep sets every wr_dq of the rank to the code. Each transfer is an MPC WR FIFO (0x47) with two cycles of
write data, and ``T_WR_RD`` later an MPC RD FIFO (0x41). The write data come from a 32-bit Galois LFSR. At the
start of each point its state is ``LFSR_SEED``. Each 32-bit word takes the current state, after which the
state advances by next = {1'b0, s[31:1]} ^ (s[0] ? 0xA300_0000 : 0). Each write cycle uses five words *w0* to
*w4*: ``phy_wrdata`` = {*w3*, *w2*, *w1*, *w0*} and ``phy_wrdata_mask`` = *w4*\ [15:0]. The state carries on
from transfer to transfer within a point, and the RD FIFO data of each transfer must equal its WR FIFO data,
DMI included. Eye mode, one group per channel. After the sweep, with a Vref sweep, MRW MR14 = the chosen
Vref. The results are wr_dq of each bit and (with a Vref sweep) vref_dq. The MR14 writes reach the DRAM's
FSP-WR set while the DRAM works from its FSP-OP set, so software must leave FSP-WR equal to FSP-OP (MR13
OP[6] and OP[7]) while the write eye runs with a Vref sweep.

BASE: an oscillator round (see `Oscillator rounds`_) on the ranks under training whose measured delays set
D and d0 of the active set point, with the write offset set to 0, instead of being checked against the
limit. A count of 0 or 0xFFFF sets nothing and raises OSC_COUNT.

The results of the steps other than CBT go to the active registers. CBT of the active set point writes them
too, and CBT of another set point writes its RAM words. Without a Vref sweep no Vref primitive, MR14 write or
Vref trial is sent, and the Vref code keeps its value. A step writes its results after its last point, one
code a cycle, before the next rank starts.

Eye finder
~~~~~~~~~~

Each bit is evaluated from its pass or fail at each point of a code sweep, in increasing code order.

Eye mode. A run is a sequence of consecutive passing points. The finder keeps the first and last code of the
longest run, and a later run replaces it only if it is strictly longer. The width is last - first +
``CODE_STEP`` and the centre is (first + last) >> 1. A bit whose longest run is narrower than ``MIN_WIDTH``,
or that never passed, keeps its code and raises the EYE error and its lane's ``LANE_ERR.EYE`` bit (CBT
reports lane 0 of the channel). The step finishes for the other bits.

Edge mode. After at least ``EDGE_ZEROS`` consecutive points with level 0, the first point with level 1 gives
the edge, and the result is its code plus ``EDGE_OFFSET`` (signed), saturated to 0 to 255. A lane without
such a point keeps its code and raises the EDGE error and its ``LANE_ERR.EDGE`` bit.

Vref choice. With a Vref sweep, the narrowest width of a group at a Vref is the smallest width of its bits,
where a failing bit counts as 0. The Vref with the largest narrowest width wins, and the first of equal ones
wins. The codes written are the centres found at that Vref. ``EYE_WIDTH`` and ``EYE_VREF`` show each lane's
narrowest width and chosen Vref (a channel group shows the same values in both lanes).

Tracking
--------

Tracking never rewrites a trained code. Every tracked code that drives the PHY is the trained code plus an
offset, and the offsets of every set point are derived from one drift state, which is kept in picoseconds
because the delays that drift do not depend on the set point.

Drift state and offsets
~~~~~~~~~~~~~~~~~~~~~~~

The drift state holds, for each channel, rank and lane:

* D, the present tDQS2DQ of the die, unsigned, in units of 1/16 ps, with a flag that D has been measured;
* E\ :sub:`rd` and E\ :sub:`gate`, the drift sums of the read data loop and the read gate loop, signed, in units
  of 1/16 ps, saturated to the signed 16-bit range.

In x16 mode both lanes of a die take the same count, so their D values are equal. For each set point the
store keeps the references at which that set point's codes were trained: d0, e0_rd and e0_gate of each lane
(see `Codes`_). The active set point has three offsets for each channel, rank and lane, signed, from -256 to
255: the write offset, added to every wr_dq code of the lane (DMI included), the read offset, added to
rd_dqs, and the gate offset, added to gate. The code outputs carry

* ``phy_wr_dq_code`` = wr_dq + write offset, ``phy_rd_dqs_code`` = rd_dqs + read offset and ``phy_gate_code`` =
  gate + gate offset, each clamped to 0 to 255;
* every other code as trained.

The sum is registered from the active registers and the offsets, so a code or offset that the store takes in
cycle *t* is seen at the outputs in cycle *t* + 2. A change of a channel's tracked read codes (rd_dqs, gate,
rd_dq and rd_vref of both ranks) or of its tracked wr_dq codes reaches the outputs only in a cycle that follows
a cycle in which no burst of its kind was in flight on the channel, a burst counting from its command (read and
write bursts as in `Read tracking`_ and `Oscillator rounds`_). It can therefore appear in the cycle of a
command, and the codes then hold through that burst. A clamp loses nothing, because the offset keeps its value and the code returns when the drift does.
The offset of set point *s* for a drift value X with reference X0 and code scale S = ``CODE_SCALE`` of *s* is

  offset = (S x (X - X0) + 2\ :sup:`15`) >>> 16, saturated to -256 to 255,

with X and X0 in 1/16 ps and S in codes per picosecond with 12 fraction bits, so the product has 16 fraction
bits and the shift rounds half up. The write offset uses D and d0, the read offset E\ :sub:`rd` and e0_rd, and
the gate offset E\ :sub:`gate` and e0_gate. A die whose d0 is 0 is not tracked at that set point, and its
write offset is 0.

The references are taken when training writes a result of the active set point. A write-eye result of any
bit of a lane sets that lane's d0 to D and its write offset to 0. A read-eye result for a lane's rd_dqs sets
e0_rd to E\ :sub:`rd` and the read offset to 0, and a gate result sets e0_gate to E\ :sub:`gate` and the gate
offset to 0. The BASE step sets D and d0 from the same measurement and the write offset to 0 (see `Oscillator
rounds`_). A die trained before its first measurement therefore gets d0 = 0 and is tracked only after BASE.

The drift state and the offsets are data state. ``trn_rst_n`` keeps them, and ``CMD.FILL`` clears them, with
every D marked as not measured. While a frequency change is in progress the drift state does not change: the
tracker holds its arithmetic until the change ends.

Oscillator rounds
~~~~~~~~~~~~~~~~~

Write timing is tracked with the DRAM's DQS interval oscillator while ``OSC_EN`` is set. A round is due
``OSC_INTERVAL`` x 256 cycles of the active set point after the ROUND event of the previous round, after ``OSC_EN``
is set, after a frequency change or after ``mc_rst_n`` rises. An interval of 0 disables periodic rounds. The
interval timer runs on through a frequency change. A round that falls due meanwhile, against the interval of
the set point active at that moment, is requested when the change ends, and otherwise the interval restarts
when the change ends. A round is also requested by ``CMD.OSC_NOW``, after a frequency change with ``TRK_AFTER_SWITCH``, after the SRX
of a rank, and at once by a measurement beyond the limit (below). Requests that arrive while a round is
pending or running are merged into it.

A round runs in one window with the tracking deadline, on the present ranks that are awake, on both channels:

#. In the first round after a reset of the unit, or after a round that was cut off between its start and its
   stop, MPC OSC_STOP (0x4D) to those ranks, because the DRAM's oscillator can then still be running. A stop
   of an oscillator that is not running does nothing.
#. MPC OSC_START (0x4B) with ``phy_cs`` = those ranks, and a wait of ``OSC_RUN`` cycles.
#. Without ``OSC_TIMER``, MPC OSC_STOP (0x4D) to the same ranks, exactly ``OSC_RUN`` cycles after the
   OSC_START command, so the oscillator runs for ``OSC_RUN`` cycles and ``OSC_PS`` is ``OSC_RUN`` times the
   clock period. With ``OSC_TIMER`` the DRAM's own timer sets the run time, and ``OSC_PS`` must match it.
#. A wait of ``T_OSCO``, then MRR MR18 and MRR MR19 to each of those ranks.
#. When the data has returned, the bus is handed back, and the delays are computed off the bus.

The count of lane 0 is {MR19, MR18} from byte 0 of the MRR data. The count of lane 1 is taken from byte 1 in
byte mode and from byte 0 with x16 dies. Every count read goes to ``OSC_COUNTcr``. For each channel, rank and
lane of the round:

* a count of 0 or 0xFFFF is discarded and raises OSC_COUNT;
* the measured delay is M = (``OSC_PS`` x 8) / count, truncated and saturated to 0xFFFF, which is
  R / (2 x count) in units of 1/16 ps with R = ``OSC_PS`` of the set point at which the round ran, also
  for a die whose division a frequency change has held. A sequential divider that the dies share computes
  it, one die after another;
* in the BASE step, D and d0 of the active set point become M, the write offset becomes 0 and a held
  candidate is dropped. The write of d0, which clears the write offset, waits for a write gap as a write
  offset does;
* otherwise, if D has not been measured, or M lies within ``OSC_LIMIT`` picoseconds of D, D becomes M and a
  held candidate is dropped;
* otherwise, if a candidate is held and M lies within ``OSC_LIMIT`` picoseconds of it, the candidate is
  confirmed and D becomes M;
* otherwise M becomes the die's candidate, OSC_LIMIT is raised, and a confirming round is requested at once.
  Nothing is discarded for good: a true step of the delay, such as a long self-refresh at another
  temperature, is followed within two rounds, and a single bad count is filtered.

When D of a die changes outside the BASE step, the write offset of the active set point is computed again
(see `Drift state and offsets`_). If it differs from the offset in use by at least ``OSC_THRESHOLD`` codes
(0 acts as 1), it becomes the die's pending write offset, replacing one that was pending. The ROUND event is
raised when every die of the round has been processed. The write DQS codes are never changed by tracking.
A candidate is control state and is dropped by ``trn_rst_n``.

A pending write offset is applied only in a cycle in which no write burst of its channel was in flight in the
cycle before. A write burst is in flight from its write-type command (WR, MWR or MPC WR FIFO) on ``phy_cmd``
through its second ``phy_wrdata_en`` cycle. If the offset puts a wr_dq code of the lane outside 0 to 255, the code is
clamped at the output and CLAMP is raised.

Read tracking
~~~~~~~~~~~~~

Read timing is tracked from the PHY's votes, with no window, by two loops for each channel, rank and lane. The
rank is ``phy_vote_rank`` of the channel. The data loop (``RD_EN``) counts the phase-detector votes
(``phy_pd_valid``, ``phy_pd_late``) and steps the read offset. The gate loop (``GATE_EN``) counts the gate
reports (``phy_gate_valid``, ``phy_gate_late``) and steps the gate offset. Each loop has a signed 8-bit
saturating counter, incremented by a late vote and decremented by an early one. When its magnitude reaches
``VOTE_THRESHOLD`` (data) or ``GATE_THRESHOLD`` (gate), a step of +1 or -1 becomes pending for that offset and
the counter clears. A threshold of 0 disables the loop's steps. A crossing in the direction of a step that is
already pending leaves one step pending, and a crossing in the other direction cancels it. Clearing ``RD_EN``
or ``GATE_EN`` clears that loop's counters and pending steps, and so do the start of a frequency change and
a change of the active set point, because the votes and steps belong to the old set point's codes. Votes are
counted only while the controller owns the bus, so votes of the unit's own reads are never counted.

A pending step is applied only in a cycle in which no read burst of its channel was in flight in the cycle
before. A burst is in flight from its read-type command (RD, MRR, MPC RD FIFO or MPC RD DQ calibration) through
its last returning beat. A step is not made while its code is clamped in the step's direction: a step up of a code whose
trained value plus offset is 255 or more, or a step down of one at 0 or less, or a step that would take the
offset outside -256 to 255, is dropped and raises CLAMP, so the drift sum cannot run away. An applied step
adds ``CODE_PS`` of the active set point, with the step's sign, to the drift sum of its loop, so the drift it
followed reaches every other set point at that set point's next load.

Steps and write offsets that wait for a gap
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A read step or write offset waits from the cycle in which it becomes pending until it reaches the code
outputs. After the store has taken it, it still waits in every cycle in which its channel has a burst of its
kind in flight or a command of its kind on ``phy_cmd`` (reads for a step, writes for an offset), because the
store holds the tracked codes in such a cycle. The write of d0 in the BASE step waits in the same way as a
write offset, from the cycle in which the tracker has computed it. If a step or offset waits for
``GAP_TIMEOUT`` cycles (0 disables this), the unit requests a step window with the tracking deadline. The window applies every pending
step and write offset and ends once every one that waited at its start has reached the outputs. Pending
steps and write offsets are dropped, and taken ones stop waiting, when a frequency change starts, because the
load computes the new set point's offsets from the drift state, and none becomes pending until the change
ends. ``mc_rst_n`` low and ``CMD.FILL`` do the same. ``trn_rst_n`` drops the pending ones, which a later round
or vote makes again. One that the store has taken goes on waiting through it, and its ``GAP_TIMEOUT`` is
counted again from the first cycle after the reset.

Re-centring
~~~~~~~~~~~

``CMD.RECENTER``, or a frequency change with ``RECENTER_AFTER_SWITCH``, requests a re-centring pass: a read
eye, in one window with the tracking deadline, for every present awake rank on both channels, with no Vref
sweep. It writes MR32, MR40, MR15 and MR20 first, and for each rank sweeps from lo = max(0, smallest tracked
rd_dqs of the rank - ``RECENTER_SPAN``) to hi = min(255, largest tracked rd_dqs + rd_dq of the rank +
``RECENTER_SPAN``), with the ``CODE_STEP``, ``REPEATS`` and ``MIN_WIDTH`` of ``SWEEP_RDEYE``. The tracked
rd_dqs is the trained code plus the read offset, and the smallest and largest are taken over both channels
and both lanes.

A run that includes the first or the last point of its sweep is cut, because one of its edges lies outside
the sweep, and only a run with both edges inside its sweep counts as a bit's eye. If any bit of the rank
passes at the first point of a sweep that starts above 0, or at the last point of a sweep that ends below
255, the pass sweeps the rank again with that end moved to 0 or 255 (both ends if both are cut), and
the results come from that second sweep alone. A bit whose longest counted run is narrower than
``MIN_WIDTH``, or that has no counted run, raises EYE and its ``LANE_ERR.EYE`` bit and moves nothing.

For each lane with at least one counted bit, the new read position is the smallest of centre\ :sub:`b` -
rd_dq\ :sub:`b` over those bits, where centre\ :sub:`b` is the bit's centre as in `Eye finder`_ and rd_dq\
:sub:`b` its trained deskew. A position below 0 is taken as 0. The read offset becomes that position less the trained rd_dqs, saturated to
-256 to 255, and the change of the offset, times ``CODE_PS`` of the active set point, is added to
E\ :sub:`rd`, as a step's is. No trained code changes. ``EYE_WIDTH`` and ``EYE_VREF`` are written as by RDEYE.
The pass raises no event, and ``TRK_BUSY`` falls at its end.

Rank power state
~~~~~~~~~~~~~~~~

The unit follows each rank's self-refresh state from the controller's SRE (13) and SRX (14) commands as they
pass (``mc_cmd_valid`` high, by ``mc_cs``). ``STATUS.SR`` shows it. A rank in self-refresh gets no command from
the unit: a training start skips it and a tracking round leaves it out. The state is reset by ``mc_rst_n``,
after which every rank is awake, and not by ``trn_rst_n``: it keeps following the commands while the unit is in
reset. Power-down needs nothing, because the controller's PHY-update script wakes the ranks.

Errors
------

Each error and event sets its bit of ``IRQ_STATUS``.

===== ========== ========================================================== ==========================================
Bit   Error      Case                                                       Action
===== ========== ========================================================== ==========================================
0     EYE        a bit has no passing run of ``MIN_WIDTH``                  the bit keeps its code, the step finishes
                                                                            for the other bits, ``LANE_ERR.EYE``
1     EDGE       a lane finds no edge                                       the lane keeps its code, ``LANE_ERR.EDGE``
2     TIMEOUT    read data or a sample did not return within ``TIMEOUT``    the step stops and writes nothing, the
                 cycles of its command                                      window is released, the start ends
3     DEADLINE   a window reached its deadline                              no further command, drain, release, the
                                                                            start or tracking operation ends
4     WITHDRAW   ``mc_phyupd_ack`` fell while ``mc_phyupd_req`` was high    as in `Withdrawn acknowledge`_
5     START      a start was refused                                        nothing runs
6     OSC_LIMIT  a measured delay beyond ``OSC_LIMIT`` of D and of the      it is held as the candidate, and a
                 candidate                                                  confirming round is requested
7     OSC_COUNT  an oscillator count of 0 or 0xFFFF                         the count is discarded
8     CLAMP      a write offset puts a wr_dq code outside 0 to 255, or a    the output is clamped and the offset
                 read step meets a clamped code                             kept, or the step is dropped
9     SR_SKIP    a training start skipped a rank in self-refresh            the rank is not trained
===== ========== ========================================================== ==========================================

===== ============= ===================================================================
Bit   Event         Raised when
===== ============= ===================================================================
16    DONE          a training start ended, however it ended (not a refused start)
17    ROUND         an oscillator round ended that was not cut off (a deadline or withdrawal
                    raises no ROUND)
18    SWITCH        a frequency change completed (not a withdrawn one)
===== ============= ===================================================================

Resets and withdrawals
~~~~~~~~~~~~~~~~~~~~~~

The tables give the outcome of each handshake for each state in which a reset or a withdrawal can arrive.

============================================== ========================================================================
State when ``trn_rst_n`` falls                 Outcome
============================================== ========================================================================
idle                                           ``mc_init_complete`` low during the reset. It rises once ``pll_ack``
                                               is low, with no PLL request.
window requested, acknowledge low              the request falls. The controller's script completes the handshake
                                               without an acknowledge.
window acknowledged, owner not yet switched    the request falls, the controller drops the acknowledge
window in progress (unit owns the bus)         the owner returns to the controller. The unit's read data still due
                                               is dropped by the owner queue and never reaches the controller.
                                               Write data still due is not driven. The sweep codes
                                               leave the code outputs with the reset, so a read of the unit in
                                               flight can see its codes change, and a read whose ``rddata_en``
                                               had not yet been raised returns no data. The DRAM may be
                                               inside the gap of the unit's last command, so the controller's
                                               PHY-update script must wait at least the largest gap of the active
                                               set point after its handshake ends.
CBT with the PLL at another set point          as above. The PLL stays at that set point and the DRAM in CBT mode
                                               until the DRAM is initialized again.
frequency change, write-back or PLL move       the active registers are whole. With ``mc_init_start`` still high
                                               the recovery runs the whole change again, write-back included.
frequency change, load running                 with ``mc_init_start`` still high the recovery runs the whole
                                               change again, whose write-back writes nothing and whose load
                                               replaces every word. Otherwise it loads ``ACTIVE_SP`` again
frequency change, ``mc_init_start`` withdrawn  as the two rows above, without the change. The PLL may stay at the
during the reset                               target until the next frequency change.
default fill running                           the fill stops part way and must be started again
code window access running                     the access may or may not have been made. ``WIN_BUSY`` is clear.
============================================== ========================================================================

============================================== ========================================================================
State when ``mc_rst_n`` falls                  Outcome
============================================== ========================================================================
idle, or window requested and not acknowledged the request falls and is raised again after ``mc_rst_n`` rises if it
                                               is still needed
window acknowledged or in progress             the acknowledge falls, which is a withdrawal (WITHDRAW error). The
                                               owner queue empties, so the unit's read data still due goes to the
                                               controller, which is in reset and drops it, and the unit may also
                                               report TIMEOUT
frequency change taken                         ``mc_init_start`` falls, which withdraws the change
frequency change complete, start still high    ``mc_init_start`` falls and the handshake ends normally
============================================== ========================================================================

================================================ ======================================================================
State when ``mc_phyupd_ack`` falls with the      Outcome
request high
================================================ ======================================================================
before the owner switched                        no command was issued. The request falls, WITHDRAW.
guard time or commands running                   the unit stops at once as in `Withdrawn acknowledge`_
draining the last read data                      the data is absorbed, the request falls, WITHDRAW
owner already back, request about to fall        the request falls. WITHDRAW is raised and the operation's results
                                                 are kept.
================================================ ======================================================================

================================================ ======================================================================
State when ``mc_init_start`` falls with          Outcome
``mc_init_complete`` low
================================================ ======================================================================
write-back running                               it finishes, the PLL does not move, ``mc_init_complete`` rises
PLL moving                                       the move finishes, the PLL moves back, ``mc_init_complete`` rises
load running or finished                         the load finishes, the PLL moves back, the old set point is loaded
                                                 again, ``mc_init_complete`` rises
================================================ ======================================================================

Registers
---------

Every register is 32 bits wide. An access to an unmapped address, a write to a read-only register and a write
that is refused get PSLVERR and have no effect. Reserved bits read as zero and are ignored on writes. A read of
a write-only register returns zero. Counts are in cycles of ``clk`` unless a field says otherwise.

=========== ================ ====== =============================================================================
Offset      Name             Access Fields (reset value)
=========== ================ ====== =============================================================================
0x000       CMD              wo     [0] START, [1] ABORT, [2] FILL, [3] RECENTER, [4] OSC_NOW
0x004       TRAIN            rw     [5:0] STEPS (0x3F), [9:8] TARGET_SP (0), [13:12] RANKS (3), [17:16] CHS (3),
                                    [20] WIN_PER_STEP (1)
0x008       DEV              rw     [1:0] RANKS (1), [4] BYTE_MODE (0)
0x00c       TRK_CTRL         rw     [0] OSC_EN (0), [1] OSC_TIMER (0), [2] RD_EN (0), [3] GATE_EN (0),
                                    [4] TRK_AFTER_SWITCH (0), [5] RECENTER_AFTER_SWITCH (0),
                                    [15:8] RECENTER_SPAN (32)
0x010       TRN_DEADLINE     rw     [31:0] training window deadline (0x0100_0000)
0x014       TRK_DEADLINE     rw     [15:0] tracking window deadline (4096), [23:16] TIMEOUT (64)
0x018       OSC_LIMIT        rw     [11:0] OSC_THRESHOLD (1), [27:16] OSC_LIMIT (20)
0x01c       VOTE             rw     [7:0] VOTE_THRESHOLD (16), [15:8] GATE_THRESHOLD (16),
                                    [31:16] GAP_TIMEOUT (1024)
0x020       MR_A             rw     [7:0] MR13 (0x00), [15:8] MR15 (0x55), [23:16] MR20 (0x55), [31:24] MR32 (0x5A)
0x024       MR_B             rw     [7:0] MR40 (0x3C), [13:8] CBT_PAT0 (0x2A), [21:16] CBT_PAT1 (0x15)
0x028       LFSR_SEED        rw     [31:0] write-eye LFSR seed (0x1357_9BDF)
0x030       DEF0             rw     [7:0] DEF_CA (0x40), [15:8] DEF_CS (0x40), [23:16] DEF_WR_DQS (0x40),
                                    [31:24] DEF_GATE (0x40)
0x034       DEF1             rw     [7:0] DEF_RD_DQS (0x40), [15:8] DEF_DQ (0x20), [23:16] DEF_RD_VREF (0x80),
                                    [31:24] DEF_VREF_DQ (0x4D)
0x038       DEF2             rw     [7:0] DEF_VREF_CA (0x4D)
0x040       STATUS           ro     [0] BUSY, [1] TRK_BUSY, [2] WINDOW, [3] FC_BUSY, [4] FILL_BUSY, [5] WIN_BUSY,
                                    [9:8] ACTIVE_SP, [14:12] STEP, [16] RANK, [23:20] SR
0x044       IRQ_STATUS       rw1c   [9:0] one bit per error, [18:16] one bit per event (0)
0x048       IRQ_ENABLE       rw     same bits (0)
0x04c       LANE_ERR         rw1c   [3:0] EYE, [11:8] EDGE, bit 2 x channel + lane in each group (0)
0x050       EYE_WIDTH        ro     narrowest eye width of the last eye-mode step, byte 2 x channel + lane (0)
0x054       EYE_VREF         ro     chosen Vref of the last eye-mode step, byte 2 x channel + lane (0)
0x05c       ID               ro     0x464C_5401
0x060       OSC_COUNT00      ro     channel 0 rank 0: [15:0] lane 0, [31:16] lane 1 (0)
0x064       OSC_COUNT01      ro     channel 0 rank 1 (0)
0x068       OSC_COUNT10      ro     channel 1 rank 0 (0)
0x06c       OSC_COUNT11      ro     channel 1 rank 1 (0)
0x080       WIN_ADDR         rw     [2:0] WORD, [3] RANK, [4] CH, [6:5] SP (0)
0x084       WIN_CMD          wo     [0] READ, [1] WRITE
0x088       WIN_DATA_LO      rw     [31:0] bits 31 to 0 of the code word (0)
0x08c       WIN_DATA_HI      rw     [31:0] bits 63 to 32 of the code word (0)
0x100       SWEEP_CBT        rw     sweep of command-bus training, three words
0x110       SWEEP_WL         rw     sweep of write leveling, three words
0x120       SWEEP_GATE       rw     sweep of read gate training, three words
0x130       SWEEP_RDEYE      rw     sweep of the read eye, three words
0x140       SWEEP_WREYE      rw     sweep of the write eye, three words
0x200       SP0              rw     set point 0, seven words
0x220       SP1              rw     set point 1, seven words
0x240       SP2              rw     set point 2, seven words
=========== ================ ====== =============================================================================

Word +0xc of each sweep and word +0x1c of each set point are unmapped, as is every address not listed.

Commands
~~~~~~~~

A write to ``CMD`` sends a one-cycle pulse for each bit written as one, in the cycle after the access phase of
the write. Bits written as zero do nothing, and several commands can be sent by one write.

=========== =================================================================================================
Bit         Command
=========== =================================================================================================
START       start training with the fields of ``TRAIN`` (see `Training start`_)
ABORT       end a training start at the next point boundary, as a deadline does but without an error
FILL        fill the code store with the ``DEF0`` to ``DEF2`` codes and make set point 0 active
RECENTER    request a read re-centring pass
OSC_NOW     request an oscillator tracking round (it runs only while ``OSC_EN`` is set)
=========== =================================================================================================

Configuration fields
~~~~~~~~~~~~~~~~~~~~

=============================== =================================================================================
Field                           Meaning
=============================== =================================================================================
``TRAIN.STEPS``                 bit *n* enables step *n*: 0 CBT, 1 WL, 2 GATE, 3 RDEYE, 4 WREYE, 5 BASE
``TRAIN.TARGET_SP``             set point to train
``TRAIN.RANKS``, ``TRAIN.CHS``  ranks and channels to train, one bit each
``TRAIN.WIN_PER_STEP``          one PHY-update window per step (1) or one for the whole start (0)
``DEV.RANKS``                   ranks present, one bit each
``DEV.BYTE_MODE``               byte-mode dies (1) or x16 dies (0), selects the MRR byte of lane 1's count
``OSC_EN``                      periodic and requested oscillator rounds
``OSC_TIMER``                   the DRAM stops its oscillator by its own run timer, so no OSC_STOP is sent
``RD_EN``, ``GATE_EN``          read data loop and read gate loop
``TRK_AFTER_SWITCH``            request an oscillator round after every frequency change
``RECENTER_AFTER_SWITCH``       request a re-centring pass after every frequency change
``RECENTER_SPAN``               codes searched on each side of the current read codes in a re-centring pass
``TRN_DEADLINE``                longest training window, from the acknowledge's rise
``TRK_DEADLINE``                longest tracking, step or re-centring window, from the acknowledge's rise
``TIMEOUT``                     cycles from a command to its read data or sample before a timeout error
``OSC_THRESHOLD``               smallest change of a write offset, in codes, that a round applies (0 acts as 1)
``OSC_LIMIT``                   largest change of a die's delay, in whole picoseconds, that a round takes
                                without a confirming round
``VOTE_THRESHOLD``              votes that step a read DQS code (0 disables the step)
``GATE_THRESHOLD``              votes that step a gate code (0 disables the step)
``GAP_TIMEOUT``                 cycles a read step or write offset may wait for the outputs before a window is
                                requested (0 never)
``MR13``                        MR13 value sent around CBT, OP[6] and OP[0] are replaced
``MR15``, ``MR20``              DQ inversion masks of lanes 0 and 1 for the read eye
``MR32``, ``MR40``              read-calibration pattern bits 0 to 7 and 8 to 15
``CBT_PAT0``, ``CBT_PAT1``      the two CA patterns of command-bus training, alternating
``LFSR_SEED``                   LFSR state at the start of each write-eye point
``DEF_*``                       codes written by the default fill (see `Default fill`_)
=============================== =================================================================================

Each sweep has three words.

======= ====== ============ =====================================================================================
Word    Bits   Field        Meaning (reset value)
======= ====== ============ =====================================================================================
+0x0    7:0    CODE_START   first code of the sweep (0)
+0x0    15:8   CODE_END     last code, or the last code below it on the step grid (255)
+0x0    23:16  CODE_STEP    code increment, 0 acts as 1 (1)
+0x0    27:24  REPEATS      transfers per point, 0 acts as 1 (1)
+0x4    7:0    VREF_START   first Vref code (0)
+0x4    15:8   VREF_END     last Vref code (0)
+0x4    23:16  VREF_STEP    Vref increment, 0 acts as 1 (1)
+0x4    31     VREF_EN      sweep the Vref as an outer loop (0). Ignored by WL and GATE.
+0x8    7:0    MIN_WIDTH    narrowest passing eye, in codes (8)
+0x8    15:8   EDGE_ZEROS   zero points needed before an edge (4)
+0x8    23:16  EDGE_OFFSET  signed code offset added to an edge (0)
======= ====== ============ =====================================================================================

Each set point has seven words. Every value of the first five is in cycles of that set point's clock.

======= ====== ============= ============================================================ ==================
Word    Bits   Field         Meaning                                                      Reset SP0, 1, 2
======= ====== ============= ============================================================ ==================
+0x00   7:0    WRLAT         MPC WR FIFO to the first write-data cycle                    5, 3, 2
+0x00   15:8   RDDATA_EN     read-type command to the first ``rddata_en`` cycle           8, 4, 2
+0x00   23:16  RDLAT         ``rddata_en`` to the returning data (PHY read latency)       4, 3, 2
+0x00   31:24  MR2           MR2 value of the set point, without write leveling           0x3F, 0x1B, 0x09
+0x04   7:0    T_MRW         gap after an MRW                                             5, 3, 2
+0x04   15:8   T_MRR         gap after an MRR                                             4, 2, 1
+0x04   23:16  T_CMD         gap after an MPC or a GATE primitive                         5, 3, 2
+0x04   31:24  T_WR_RD       MPC WR FIFO to MPC RD FIFO                                   16, 8, 4
+0x08   7:0    T_VREF        wait after a Vref change                                     134, 67, 34
+0x08   15:8   T_CBT         gap after a CBT primitive                                    134, 67, 34
+0x08   23:16  T_WL          gap after a WL pulse                                         16, 8, 4
+0x08   31:24  T_OSCO        wait from the oscillator's stop to its MRR (tOSCO)           22, 11, 6
+0x0c   15:0   GUARD         wait from the owner switch to the first command              168, 84, 43
+0x0c   31:16  OSC_RUN       oscillator run time                                          512, 256, 128
+0x10   15:0   OSC_INTERVAL  oscillator round interval in units of 256 cycles, 0 never    0, 0, 0
+0x10   16     FSP           FSP that holds the set point's mode registers                0, 1, 1
+0x14   23:0   OSC_PS        oscillator run time as the DRAM counts it, in ps (R)         960000 each
+0x18   15:0   CODE_SCALE    codes per picosecond, 12 fraction bits (S)                   1119, 560, 280
+0x18   31:16  CODE_PS       picoseconds per code, 4 fraction bits (P)                    59, 117, 234
======= ====== ============= ============================================================ ==================

The reset values of the set points follow the timing profile of the controller's test plan. ``GUARD`` covers
``rfc_ab`` + ``rp_ab`` + ``mrw`` of that profile, and ``OSC_RUN`` is 960 ns at every set point.

Status and results
~~~~~~~~~~~~~~~~~~

``STATUS`` shows the unit's state in the current cycle.

============= ======================================================================================================
Field         High or value
============= ======================================================================================================
BUSY          a training start is running
TRK_BUSY      an oscillator round, a step window or a re-centring pass is running
WINDOW        the unit holds ``mc_phyupd_req`` high
FC_BUSY       a frequency change is in progress, from ``mc_init_start`` to the fall of ``mc_init_start`` after
              ``mc_init_complete`` rose, and during the recovery after a reset of the unit
FILL_BUSY     a default fill is running
WIN_BUSY      a code window access is running (see `Code window`_)
ACTIVE_SP     the set point whose codes drive the PHY. It keeps its value through ``trn_rst_n`` and is
              undefined before the first default fill.
STEP, RANK    step and rank in progress while BUSY is high. Between steps, and while the last window drains,
              they may show a step or rank that does not run.
SR            rank in self-refresh, bit 2 x channel + rank
============= ======================================================================================================

``IRQ_STATUS`` bit *n* of [9:0] is error *n* and bit 16 + *n* is event *n* of the tables in `Errors`_. A bit is
set by its error or event and cleared by writing one to it. A set and a clear in the same cycle leave it set.
``irq`` is high while a bit of ``IRQ_STATUS`` is high together with its bit of ``IRQ_ENABLE``.

``LANE_ERR`` bit 2 x *c* + *l* (EYE) is set when an eye-mode step reports a bit of lane *l* of channel *c*
without a passing run of ``MIN_WIDTH``, and bit 8 + 2 x *c* + *l* (EDGE) is set when an edge-mode step finds no
edge on that lane. They are cleared by writing one and raise no interrupt of their own (the EYE and EDGE
errors do). ``EYE_WIDTH`` and ``EYE_VREF`` hold the results of the last eye-mode step or re-centring pass,
byte 2 x *c* + *l* for lane *l* of channel *c*: the narrowest width of the lane's group at the chosen Vref
and the chosen Vref (0 without a Vref sweep). After a CBT step they show its CS sweep. After a re-centring
pass they show its last rank, and 0 in the lanes of a channel on which that rank did not run. ``OSC_COUNTcr`` holds the last oscillator count of each lane of
channel *c* rank *r*, also from a BASE step.

Code window
~~~~~~~~~~~

The code window reads and writes whole 64-bit words of the code store (see `Code store`_). ``WIN_ADDR``
selects the word by set point, channel, rank and word. A write of one to ``WIN_CMD.READ`` copies the word
into ``WIN_DATA_LO`` and ``WIN_DATA_HI``. A write of one to ``WIN_CMD.WRITE`` writes them into the word. A
word of the active set point is read from and written to the active registers, so a write there changes the
PHY's codes two cycles after the store takes it, or after the burst that holds them (see `Drift state and
offsets`_). Other words are in the RAM.

The access does not hold the APB bus. ``STATUS.WIN_BUSY`` rises in the cycle after the access phase of the
``WIN_CMD`` write and falls within 256 cycles. From the first cycle in which it is low again, the data
registers hold the word read. The store takes window accesses behind the default fill, loads, write-backs
and the code writes of training and tracking, and the bound covers all of them. Software polls ``WIN_BUSY``
before it reads the data or starts the next access.

Write rules:

================================================================ ============================================
Write                                                            Refused (PSLVERR, no effect) when
================================================================ ============================================
``WIN_ADDR``, ``WIN_DATA_LO``, ``WIN_DATA_HI``, ``WIN_CMD``      ``WIN_BUSY`` is high
``WIN_ADDR``                                                     the SP field is 3
``WIN_CMD``                                                      READ and WRITE are both one
``WIN_CMD`` with WRITE                                           ``BUSY``, ``TRK_BUSY``, ``WINDOW`` or ``FC_BUSY``
                                                                 is high
any other rw or rw1c register                                    never
================================================================ ============================================

The rules are checked with the state of the setup cycle (``psel`` high, ``penable`` low). A ``WIN_CMD`` write
of zero does nothing. Reads are never refused. Configuration registers can be written at any time, but a
field that a running start, round or frequency change uses must not be changed until it ends. Which value
such an operation then uses is not specified.

Programming sequence
--------------------

From power-up, software brings the unit, the controller and the DRAM up in this order.

#. Release ``trn_rst_n`` and wait until ``mc_init_complete`` is high. With the controller in reset the
   recovery makes no PLL request.
#. Program ``DEF0`` to ``DEF2`` if the reset values do not suit the PHY, write ``CMD.FILL`` and wait until
   ``STATUS.FILL_BUSY`` is low. Set point 0 is now active with the default codes.
#. Program ``DEV``, the sweeps, the set points, ``MR_A``, ``MR_B``, ``LFSR_SEED``, the deadlines and
   ``TIMEOUT``. ``TIMEOUT`` must exceed ``RDDATA_EN`` + ``RDLAT`` + 2 of every set point and the PHY's sample
   latency. ``OSC_PS`` is the oscillator run time in picoseconds, ``CODE_SCALE`` = round(4096 / *t*\
   :sub:`code`) and ``CODE_PS`` = round(16 x *t*\ :sub:`code`), with *t*\ :sub:`code` the delay of one code
   at the set point in picoseconds.
#. Release ``mc_rst_n`` and run the controller's initialization. Its script brings the PHY to set point 0
   through the frequency-change handshake before the DRAM leaves reset, and leaves refresh disabled. The
   controller's PHY-update script must end with a wait of at least the largest gap of the active set point.
#. Train set point 0: ``TRAIN`` with all six steps and ``TARGET_SP`` = 0, then ``CMD.START``. Wait for the DONE
   event and check ``IRQ_STATUS`` and ``LANE_ERR``.
#. Train CBT of set points 1 and 2 from set point 0: ``TRAIN.STEPS`` = CBT only and ``TARGET_SP`` = 1, then 2.
   The unit moves the PLL inside its window for each, which the controller allows before refresh is enabled.
#. Read vref_ca of each channel and rank of set point 1 (word 7, byte 2) through the code window and place it
   in the MRW of MR12 in the switch script to set point 1. Switch the controller to set point 1 and train the
   other steps there (``STEPS`` = 0x3E, ``TARGET_SP`` = 1). Read vref_dq (word 5, byte 4) and place it in the
   MRW of MR14 in the same switch script. Do the same for set point 2, and switch back to set point 0. The
   MR12 and MR14 values of set point 0 are placed in its switch script in the same way.
#. Program ``OSC_INTERVAL`` of each set point, the thresholds, limits and ``GAP_TIMEOUT``, set the tracking
   enables in ``TRK_CTRL`` and ``IRQ_ENABLE``, and enable the controller's refresh and traffic.

Budgets
-------

These bounds hold at every set point, with both channels and both ranks, and are checked by verification.

==================================== ==========================================================================
Item                                 Bound
==================================== ==========================================================================
mission path                         no added cycle between the controller and the PHY on any group
oscillator round                     from the rise of ``mc_phyupd_ack`` to the fall of ``mc_phyupd_req``, at
                                     most ``GUARD`` + ``OSC_RUN`` + ``T_OSCO`` + 64 cycles of the active set
                                     point
frequency change                     the unit's own cycles at most 128, not counting the PLL from the rise of
                                     ``pll_req`` to the rise of ``pll_ack``
window end                           ``mc_phyupd_req`` falls within the deadline + ``TIMEOUT`` + 32 cycles of
                                     the rise of ``mc_phyupd_ack``
withdrawal                           the command group belongs to the controller again by the second cycle
                                     after the first cycle with the acknowledge low
read step or write offset            on the code outputs within ``GAP_TIMEOUT`` cycles of becoming pending,
                                     or a step window is requested
oscillator arithmetic                the ROUND event within 256 cycles of the fall of ``mc_phyupd_req`` that
                                     ends the round, when no frequency change starts meanwhile
write tracking accuracy              once a round's write offsets are applied, every wr_dq code of the active
                                     set point within ``OSC_THRESHOLD`` + 1 codes of the channel model's
                                     write-eye centre, for any tDQS2DQ drift within the model's range
tracking accuracy after a switch     at the first mission write and read after a frequency change, however far
                                     the delays drifted while the set point was idle: every wr_dq code of the
                                     loaded set point within ``OSC_THRESHOLD`` + 1 codes of the channel
                                     model's centre plus the drift since the last round, and every tracked
                                     rd_dqs and gate code within one code plus one step of the loop at the set
                                     point where it last stepped (``CODE_PS`` of that set point, in the loaded
                                     set point's codes) plus the drift since that step. A code held at a clamp
                                     is reported (CLAMP) and not counted
code window access                   ``WIN_BUSY`` falls within 256 cycles
eye-mode accuracy                    with ``CODE_STEP`` = 1, every code within one code of the channel model's
                                     eye centre, for eyes at least 8 codes wide
edge-mode accuracy                   with ``CODE_STEP`` = 1, every code within one code of the channel model's
                                     edge plus ``EDGE_OFFSET``
==================================== ==========================================================================

The clock period is 1.875 ns at set point 0 (533 MHz), and the unit is timed in the same flow and
constraints as the controller.
