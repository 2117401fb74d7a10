Queue models
============

The ordering rules of the channel queue are checked with two Murphi models in ``model/``:
``queue_msg.m`` states the rules as agents that exchange messages, and ``queue_pipe.m`` follows the queue's
entry and issue pipeline cycle by cycle with its tables. ``make model`` runs both with rumur, compiles the
generated C with ``-O2 -mcx16`` and runs each verifier on two threads with a limit of five minutes. It fails
if a model does not pass, if a verifier is cut off at the limit, or if a tool is missing. It is not part of
CI.

Both models use one chunk, so every entry matches every other. The chunk has two byte lanes. A full write
sets both lanes and is issued as WR, a partial write sets lane 0 only and is issued as MWR. Every write
carries its own value, and the device starts at zero. The reference order is the order in which entries
are entered into the channel queue, with a write ordered before a read that enters in the same cycle.

Checks
------

Both models check the same properties, except bus ownership, which only the message model checks. In the
pipeline model the scheduler's issue choice is masked while quiesce is requested or granted, so bus
ownership is assumed there rather than checked.

=================== ==========================================================================================
Property            Check
=================== ==========================================================================================
data                A read returns, per lane, the value of the latest write entered before it, or zero.
order               A write issues only when no older write to the chunk is unissued. At the end of a run the
                    device holds the value of the last write entered.
exactly once        Every read is answered once, every write is acknowledged once and issued once.
ownership           No read or write is issued, and no data transfer is in flight, while the sequencer owns
                    the bus. A write entry is not reused while a read entry or a forward copy refers to it.
deadlock            No reachable state is stuck (rumur's stuttering detection). A run that has completed every
                    transaction starts again, so only a hang is left without a way forward.
invariants          A read waits only on a live write entry. A forward source is a live write entry. At most
                    one live write per chunk takes new matches (the others are superseded).
=================== ==========================================================================================

Message model
-------------

Two ports, the queue, the scheduler, the data path and the sequencer exchange messages that are delivered
in any order. A receiver takes a message whatever its own state is, and a message that its state does not
expect is an error. A transaction has at most one message in flight, so the network is held as one
channel per transaction, one per write entry for its data transfer, a count of forward-done messages per
write entry and one channel for the quiesce handshake.

=============== ========================== =================================================================
Message         From, to                   Meaning
=============== ========================== =================================================================
``RD_REQ``      port, queue                read chunk, sent with a read-entry credit
``WR_BEAT``     port, queue                write chunk, sent with a write-entry credit; allocates an entry
``B_RESP``      queue, port                write entered into the write queue
``RD_CMD``      scheduler, port            read CAS issued; carries the device data at the issue
``FWD_CMD``     scheduler, data path       forward issued; the data path copies the buffer
``RD_DATA``     data path, port            forwarded read data
``WR_CMD``      scheduler, data path       WR or MWR issued; the data path sends the buffer to the PHY
``PEND_CLR``    data path, queue           write data has gone to the PHY
``FWD_DONE``    data path, queue           one forward copy from the entry is done
``Q_REQ``       sequencer, scheduler       quiesce request
``Q_GNT``       scheduler, sequencer       grant, once no data transfer is in flight
``Q_REL``       sequencer, scheduler       release
=============== ========================== =================================================================

A write is allocated by its beat and entered into the write queue by a later step, so reads can pass it in
between. The model has no cycles, so a read and a write that enter together appear as the write entering
first and the read right after it, which is one of the orders it explores. An issue and the queue update are
one step, as they are at one clock edge. The device applies commands in issue order. Each run contains one
quiesce, which may fall anywhere. Four transactions, two from each port, are sent into two read and two
write entries, and each is a read, a full write or a partial write.

The model keeps no state per port, so a transaction does not record its port, and the two ports' budgets
of two become one budget of four. Transactions, read entries and write entries are scalarsets, so rumur
stores one state for each class of states that differ only in their numbering. A lane value is either the
device's initial value or the number of the write that stored it. The order of live write entries is held
as an age (the number of live writes entered before the entry), not as a running count. A transaction that
is finished returns to one state whatever its kind. A new read or write takes the first free entry, which
keeps the symmetry because a free entry has no defined field other than its cleared flags.

Pipeline model
--------------

One rule is one clock cycle. Its choices are the read chunk granted (none or a port), the write beat
granted (none, or a port with full or partial strobes), the entry the scheduler issues (none or any entry
that is valid and not blocked), and the data-path event (none, a write whose data goes to the PHY, or a
forward copy that completes). The next state of every table is computed from the registered tables of the
cycle and the events of the cycle.

The model holds the read entries (valid, dependency bits on write entries, forward flag and source), the
write entries (allocated or live, issued, superseded, dependency bits on reads and on writes), the write
buffer data, the write-buffer pending state (write data outstanding, forward copies outstanding) and the
forward copies in flight. A write chunk has one beat, is allocated in its beat cycle and enters the write
queue in the next cycle. A write entry is freed when it has issued, its pending state is clear and no read
entry forwards from it, all as registered at the start of the cycle. Port 0 sends three transactions and
port 1 two, into two read and two write entries. As in the message model, write order is held as an age.
The pipeline model uses no scalarsets, because its rule picks entries and copy slots by number.

Only the three bypasses that the design states are in the model, each behind a constant:

==================== =====================================================================================
Constant             Bypass
==================== =====================================================================================
``SAME_CYCLE_ISSUE`` The hazard check of an entering read or write counts an issue of the same cycle as done.
``SAME_CYCLE_ENTRY`` A read sees a write that enters in the same cycle, and the write does not wait on it.
``FREE_GUARD``       A write entry is not freed in a cycle in which an entering read forwards from it.
==================== =====================================================================================

Faults
------

``make model`` also checks copies of the models with one fault each, and requires the verifier to stop at
the counterexample listed under Results. A copy runs on one thread, so that it stops at the same
counterexample on every run. The pipeline copies clear one bypass constant each. The message copies change
one line each, one for every property that the message model checks:

===================== ===================================================================================
Copy                  Fault
===================== ===================================================================================
``msg_early_grant``   The scheduler grants quiesce without waiting for the data transfers in flight.
``msg_drain_grant``   The scheduler grants quiesce only once the read queue is empty.
``msg_no_raw``        An entering read does not wait on the unissued partial write of its chunk.
``msg_no_waw``        An entering write does not wait on the older unissued write of its chunk.
``msg_no_free_guard`` A write entry is freed while a read entry still forwards from it.
===================== ===================================================================================

Results
-------

======================== ============================================================= ======= ====
Run                      Outcome                                                       States  Time
======================== ============================================================= ======= ====
``queue_msg``            no error                                                      212,185 9 s
``queue_pipe``           no error                                                      347,894 38 s
``msg_early_grant``      a transfer is in flight while the sequencer owns the bus      789     0 s
``msg_drain_grant``      deadlock, the stopped scheduler never empties the read queue  23,035  1 s
``msg_no_raw``           a read returns data older than the partial write before it    721     0 s
``msg_no_waw``           writes issue out of entry order                               791     0 s
``msg_no_free_guard``    a read forwards from a freed write entry                      2,505   0 s
``SAME_CYCLE_ISSUE`` off a read waits on a write that has issued and been freed (R2)   16,269  1 s
``SAME_CYCLE_ENTRY`` off a read returns data older than the write entered with it      367     0 s
``FREE_GUARD`` off       a read forwards from a freed write entry                      10,053  1 s
======================== ============================================================= ======= ====

The figures are from ``make model`` on a shared eight-core machine with a load average of about 90. The
whole target took two minutes, most of it spent compiling the generated verifiers.

Findings and decisions
----------------------

The three counterexamples confirm the fixes of review case R2. Without the same-cycle issue bypass, a
partial write issues in the cycle in which a read of its chunk enters. The read sets a dependency bit on
the write, misses the release that was broadcast in that cycle and waits for ever. Without the same-cycle
entry bypass, a read entering with a full write to its chunk is forwarded from the older write. Without
the free guard, a read forwards from a write entry that is freed in the same cycle, and the next write
beat takes the entry before the copy.

The following had to be decided while writing the models. The queue and the data path must keep each of
them.

* A read may be forwarded from a write that has not issued yet. The write entry then stays allocated until
  its own data has gone to the PHY and every forward copy from it is done.
* Several reads can be forwarded from one write entry before it is freed, more than there are read
  entries, because a read entry is freed at its issue. The write buffer must count outstanding forward
  copies per entry, not keep a single pending bit.
* The free check uses the forward references registered at the start of the cycle. Counting a forward that
  issues in the same cycle as gone frees the entry one cycle before its pending bit rises. A pipeline
  variant with that bypass returned data from a reused entry.
* A write waits on every unissued older read of its chunk (WAR), forwarded reads included. The message
  model also passes when forwarded reads are left out, because their data comes from the older write
  entry, so this dependency is safe but not required.
* The scheduler's picks are not part of the models. An issued entry must not be picked again in the next
  cycle, which the scheduler ensures by masking the command of the previous cycle.

Limits
------

The reductions leave out no behavior of the models, only their numbering. The message model does not
record which port sent a transaction, which entry holds it or the absolute order in which writes entered.
The pipeline model does not record an entry order for reads, which no rule used. No size was reduced, so
the sizes below are those at which the models were written. The heuristic symmetry reduction of rumur can
store more than one state of a class, which costs run time but loses no state. Before the reductions,
``make model`` found 9,535,999 states in the message model and 520,045 in the pipeline model, and on a
loaded machine the message model did not finish within the five-minute limit.

The models leave out:

* addresses other than the one chunk, rows, banks, ranks and all DRAM timing;
* the front end, reorder slots and the R and B channels beyond one response per transaction;
* the second beat of a write chunk (a write enters the cycle after its only beat);
* high-priority classes, promotion, reserved entries and the age cap;
* more than two read and two write entries, two forward copies in flight in the pipeline model, and more
  than five transactions (pipeline) or four (message model) per run;
* reset, and more than one quiesce per run of the message model (the pipeline model has at most one).

Directed tests
--------------

Each counterexample of a cleared bypass constant is a directed case of the top-level tests. The message
copies are faults put into the model to show that its checks can fail, not findings about the design, so
they have no directed case of their own.

================================ ======================================================================
Case                             Stimulus and expected result
================================ ======================================================================
same-cycle issue (R2)            Port 0 writes a partial chunk X (MWR). A read of X is accepted so that
                                 its chunk enters the queue in the cycle the MWR issues; the AR delay is
                                 swept over the cycles around the issue. The read completes and returns
                                 the partial write merged over the old data.
same-cycle entry                 A full write to X on port 0 and a read of X on port 1, timed so that the
                                 read chunk enters in the cycle after the last W beat of the write. The
                                 read returns the new data.
forward from a freed entry       A full write to X issues and its data goes out. A read of X enters as the
                                 write entry becomes free, while other ports write enough chunks to
                                 reuse every write entry. The read returns the data of the write to X.
several forwards from one entry  A full write to X is held unissued (write queue below its watermark) while
                                 three or more reads of X enter and are forwarded. All return the write's
                                 data, and the entry is reused only after the last copy.
================================ ======================================================================

Training models
===============

The training unit ``fly_trn_top`` is verified against a PHY channel model, ``trn_phy_model``, and one
device model ``lpddr4_dev`` per channel behind it. The channel model stands for the PHY datapath: it takes the
unit's PHY-side ports by their names, gives every bit an eye from a seed, applies the delay and Vref codes
that the unit drives, corrupts data outside the eyes, answers the primitives and the PLL handshake, and
produces the phase-detector and gate votes of mission reads. It also watches the controller's
``mc_rst_n``, ``mc_phyupd_req`` and ``mc_phyupd_ack`` to find a withdrawn acknowledge. These three inputs
default to an idle controller (1, 0 and 0), in which case no withdrawal is ever seen. ``trn_phy_env`` holds the
channel model and both device models, so that a testbench instantiates one module. The files are listed in
``dv/model/trn_models.f``, and the enumerations of the knobs are in ``trn_phy_pkg``.

Expected codes of a test come from the truth functions below, which give the eyes, edges and delays at the
current simulation time. They never come from the unit.

Eyes and codes
--------------

Every code is an integer from 0 to 255, and a code passes an eye of centre *c* and width *w* when it lies in
[*c* - *w*/2, *c* + *w*/2). The eyes are kept per set point, channel and rank, and the data eyes also per
lane and bit, where bit 8 is DMI.

=========== ==================================== ============================== ==========================
Path        Position                             Vref                           Eye
=========== ==================================== ============================== ==========================
read        ``rd_dqs[lane] + rd_dq[lane][bit]``  ``rd_vref[lane]``              per bit
write       ``wr_dq[lane][bit]``                 MR14 of the FSP-OP set         per bit
CA          ``ca``                               MR12 in force                  per channel and rank
CS          ``cs``                               MR12 in force                  per channel and rank
=========== ==================================== ============================== ==========================

MR12 in force is that of the FSP-WR set while MR13 OP[0] is set and that of the FSP-OP set otherwise. The
width at a Vref is the seed's width less ``slope`` times the Vref's distance from the best Vref, but never
less than ``floor`` times the seed's width. The seed draws the CA and CS centres from 120 to 136 with widths of 80 to 100, so the
default CA and CS codes of 128 pass at any VrefCA. The read centres of a lane are drawn from 90 to 160 and
the write centres from 105 to 150, each bit within ``bit_skew`` codes of its lane, with widths of 28 to 40. Centres are whole codes and
widths are even until drift moves them.

The codes are taken from the rank of the command's ``cs`` in its command cycle. A write bit whose code lies
outside its eye is stored inverted in all sixteen beats of the burst. A read bit whose position lies outside
its eye is inverted in beat *i* of bit *b* when *i* + *b* is even, which is half of the beats. Every pattern
fails on such a bit, and a bit that fails on both paths comes back inverted in the other half of the beats,
so a read fault never restores what a write fault corrupted. A read whose gate code lies more than
``gate_early`` codes before the strobe's arrival, or more than ``gate_late`` after it, fails on every bit of
the lane.

Write leveling and the gate are edge targets. The DRAM's CK as sampled by DQS is a square wave over the
``wr_dqs`` code, 1 from each rising edge for half the period. The seed puts the first rising edge between
half a period and a period above code 0 with a period of 64 codes, so a sweep from 0 crosses four periods.
The gate sample is 0 below the strobe's arrival code and 1 at and above it. Arrivals are drawn from 60.5 to
140.5.

Drift
-----

Each die has a tDQS2DQ (400 to 450 ps from the seed). A die is the lane in byte mode, and lane 0's die in x16
mode. A change of its tDQS2DQ, by drift or by ``set_dqs2dq``, moves the write centres of its lanes by the
change over the set point's code delay (``code_ps``, by default 3.66, 7.32 and 14.65 ps), and the device's
oscillator count follows the same tDQS2DQ. Any tDQS2DQ from 250 to 600 ps keeps the default write eyes within
the code range at every set point. The write centres move linearly with tDQS2DQ, so the offset that follows a
die is its change of delay over ``code_ps``, and ``expected_delay`` returns the delay, in units of 1/16 ps,
that the unit derives from the device's count for a given run time. Drift of tDQSCK, per channel and rank,
moves the gate arrival. It moves DQ and DQS together, so by default the read centres stay where they are and
the phase detector stays balanced. With ``dqsck_moves_rd_eye`` set, the read centres also move by the same
number of codes. Both drifts are linear at a programmed rate in ps per microsecond, and a new rate continues
from the present value.

Votes and samples
-----------------

A RD from the controller gets one vote per lane with the first data cycle, on ``phy_vote_rank`` its rank.
``phy_pd_late`` is set when more of the lane's nine bits sample before their centres than after, and
``phy_pd_valid`` is low on a tie. ``phy_gate_late`` is set when the arrival lies above the gate code plus
``gate_ref``, and ``phy_gate_valid`` is low when both are equal. Reads of the unit (MRR, read calibration and
the read FIFO) get no votes.

Each sampling primitive returns one ``phy_sample_valid`` cycle ``sample_latency`` cycles after its command
(4 by default, at least 2). CBT_PAT returns the device's echo on bits 5:0, inverted when the CA or CS code
lies outside its eye. WL_PULSE returns the level of each lane at its ``wr_dqs`` code on byte *lane*, and 0
while the DRAM is not in write leveling. GATE issues a read DQ calibration to the device and returns the
level at the lane's gate code, and 0 if the device gave no burst.

PLL
---

On ``pll_req`` the model takes ``pll_freq``. For the set point it runs at, it raises ``pll_ack`` in the
next cycle. Otherwise ``clock_sp`` changes to the new set point at once, which tells the testbench to run that
clock period, and ``pll_ack`` rises ``pll_cycles`` cycles later (20 by default), when ``sp`` also changes.
``pll_ack`` falls in the cycle after ``pll_req`` is seen low, and a move whose request fell early still
completes. The latencies ``sp_wrlat``, ``sp_rddata_en`` and ``sp_rdlat`` of ``sp`` apply to each command.

Device model
------------

The device model takes the primitives on ``prim_valid`` and ``prim`` with ``cs`` and ``op``, and the
tDQS2DQ of each die on ``dqs2dq_fs``. It keeps MR12 and MR14 per FSP set.

================== =====================================================================================
Feature            Behaviour
================== =====================================================================================
CBT                MR13 OP[0] enters the mode, CBT_ENTER and CBT_EXIT bracket the patterns. CBT_PAT is
                   echoed on ``echo`` in the next cycle and CBT_VREF writes OP[6:0] to MR12 of FSP-WR.
write leveling     MR2 OP[7] enters the mode, in any FSP set. WL_PULSE is only checked.
read calibration   MPC 0x43 returns beat *i* as bit *i* of {MR40, MR32} on every DQ, inverted by MR15 on
                   lane 0 and by MR20 on lane 1, and uninverted on ``rd_dmi``.
FIFO               MPC 0x47 writes the next of five entries with its data and ``wr_mask`` as DMI, MPC 0x41
                   reads the next entry with its DMI.
oscillator         MPC 0x4B starts it. With MR23 = 0 MPC 0x4D stops it, otherwise it stops after MR23 x 16
                   DRAM clocks (a quarter of the measured ``clk`` period). Each die's count, run time /
                   (2 x tDQS2DQ) saturated at 0xFFFF, is read in MR18 (low byte) and MR19. MPC 0x4D to an
                   idle oscillator does nothing and keeps the last count.
================== =====================================================================================

The training rules below add to those of the controller's testbench. A rule needs the larger of its
nanoseconds and its DRAM clocks, set with ``set_train_timing(rule, ns, nck)``, and 0 and 0 turn it off.
The primitives also keep ``rfc_ab``, ``rp_ab``, ``mrr`` and ``xsr``, and CBT_ENTER keeps ``mrw``.

=============== ================ ==========================================================================
Rule            Default          Violation
=============== ================ ==========================================================================
``mrd``         14 ns, 10 nCK    MRW to a training MPC, an MRR of MR18 or MR19, or CBT_ENTER
``mpc``         8 nCK            MPC 0x41, 0x43 or 0x47 to the next of these
``wr_rd_fifo``  10 ns, 16 nCK    MPC 0x47 to MPC 0x41
``osco``        40 ns, 8 nCK     oscillator stop to an MRR of MR18 or MR19
``cbt_entry``   250 ns           CBT_ENTER to CBT_PAT or CBT_VREF
``cbt_pattern`` 8 nCK            CBT_PAT to CBT_PAT
``cbt_exit``    10 ns            CBT_EXIT to the MRW that clears MR13 OP[0]
``cbt_off``     14 ns, 10 nCK    that MRW to any command but MRW of MR13
``wl_entry``    40 nCK           MRW that sets MR2 OP[7] to WL_PULSE
``wl_pulse``    20 ns            WL_PULSE to WL_PULSE
``wl_exit``     20 ns            WL_PULSE to the MRW that clears MR2 OP[7]
``wl_off``      14 ns, 10 nCK    that MRW to any command but MRW of MR2
``cbt_state``   none             a command in CBT other than the MRW of MR13, a CBT primitive out of order
``wl_state``    none             a command other than MRW in write leveling, or WL_PULSE outside it
``osc_state``   none             MRR of MR18 or MR19 while the oscillator runs, or a start while it runs
``fifo_state``  none             MPC 0x41 before any MPC 0x47 of the rank
=============== ================ ==========================================================================

Channel model rules
-------------------

The write-data and read-data rules of the controller's PHY model hold for WR, MWR and MPC 0x47 (write)
and for RD, MRR, MPC 0x43 and MPC 0x41 (read), with the latencies of the set point in the command cycle.

======================== ==============================================================================
Rule                     Violation
======================== ==============================================================================
``ca_eye``               a DRAM command whose rank has its CA or CS code outside its eye
``code_in_flight``       a read code (``rd_dqs``, ``rd_dq``, ``rd_vref``, ``gate``) of a rank changes between
                         a read command of the rank and its last data cycle
``wr_code_in_flight``    a write code (``wr_dq``) of a rank changes between a write command of the rank
                         (WR, MWR or MPC 0x47) and its second write-data cycle
``bad_primitive``        a primitive with a ``cs`` that is not one-hot, or code 7
``bus_during_pll``       a command or data enable while the PLL moves, or data in flight when it starts
``pll_freq_changed``     ``pll_freq`` changed while ``pll_req`` is high
``pll_req_during_ack``   ``pll_req`` raised while ``pll_ack`` is high
``device_burst``,        a burst or echo from a device that no command asked for
``device_echo``
======================== ==============================================================================

Knobs and truth
---------------

The functions and tasks below are called on the ``trn_phy_env`` instance, or on its ``u_phy``. Arguments
are the set point *s*, channel *c*, rank *r*, lane *l*, bit *b* and die *d*. The seed is the parameter
``SEED``, and ``set_seed`` draws every eye again and clears the faults, but not the drift.

==================================================== ============================================================
Truth                                                Returns
==================================================== ============================================================
``rd_centre(s,c,r,l,b)``, ``wr_centre``              eye centre in codes now
``rd_width(s,c,r,l,b,vref)``, ``wr_width``           eye width in codes at that Vref (0 for a closed eye)
``ca_centre(s,c,r)``, ``cs_centre``                  CA and CS centres
``ca_width(s,c,r,vref)``, ``cs_width``               CA and CS widths at that VrefCA
``best_rd_vref(s,c,r,l)``, ``best_vref_dq(s,c,r)``,  Vref of the widest eye
``best_vref_ca(s,c,r)``
``wl_edge(s,c,r,l)``, ``wl_period``, ``wl_level``    first rising edge, period and level at a code
``wl_first_edge(s,c,r,l,from,zeros)``                first code from ``from`` that samples 1 after ``zeros`` codes
                                                     that sample 0, or -1
``gate_arrival(s,c,r,l)``, ``gate_edge``,            strobe arrival (real), the first gate code that samples 1,
``gate_level``                                       and the level at a code
``dqs2dq_ps(c,r,d)``, ``dqsck_ps(c,r)``              tDQS2DQ now and the tDQSCK drift so far
``code_delay_ps(s)``                                 delay of one code
``expected_count(c,r,d,run_ns)``                     oscillator count for a run time
``expected_delay(c,r,d,run_ns)``                     delay of the die's count for that run, 1/16 ps
``mr_value(c,r,fsp,ma)``, ``osc_value(c,r,d)``       device mode register and oscillator count
``count_of(rule)``, ``clear_counts()``               violations of one rule in all three models
==================================================== ============================================================

======================================================= ======================================================
Knob                                                    Effect
======================================================= ======================================================
``set_seed(seed)``                                      draw every eye, edge, arrival and tDQS2DQ again
``set_width_range(path, low, high)``                    range of widths of a path for the next draw
``set_vref_shape(path, slope, floor)``                  narrowing away from the best Vref (0.5 and 0.5 for
                                                        read, 1.0 and 0.5 for the others)
``set_bit_skew(codes)``                                 spread of bit centres in a lane for the next draw
``set_code_ps(s, ps)``                                  delay of one code at a set point
``set_eye(path,s,c,r,l,b,centre,width)``                one eye (lane and bit ignored for CA and CS)
``set_best_vref(path,s,c,r,l,vref)``                    best Vref (lane used by the read path only)
``set_wl(s,c,r,l,edge,period)``                         write-leveling edge and period
``set_gate_arrival(s,c,r,l,code)``                      strobe arrival
``set_dqs2dq(c,r,d,ps)``                                tDQS2DQ of a die now, moving its write eyes
``set_dqs2dq_drift(c,r,d,rate)``, ``set_dqsck_drift``   drift rate in ps per microsecond
``set_dqsck_moves_rd_eye(on)``                          whether tDQSCK drift moves the read centres (off)
``set_sample_latency(cycles)``, ``set_pll_cycles``      sample and PLL latencies
``set_gate_window(early, late, reference)``             gate margins (128 and 16) and ``gate_ref`` (0)
``set_checks(ca_eye, code_stable)``                     turn the ``ca_eye`` rule, or both code rules, off
``unit_reset()``                                        cut off the unit's reads and writes in flight (see below)
``set_train_timing(rule, ns, nck)``                     limit of a device training rule on both channels
``fault_closed_eye(path,s,c,r,l,b)``                    one bit never passes
``fault_no_edge(kind,c,r,l)``                           write-leveling or gate samples stay 0
``fault_drop_reads(c, n)``                              the next *n* reads return no data
``fault_drop_samples(c, n)``                            the next *n* samples never return
``fault_pll_stuck(on)``                                 ``pll_ack`` never rises
``fault_osc_count(c,r,d,kind)``                         the count reads 0 or 0xFFFF
``clear_faults()``                                      remove every fault
======================================================= ======================================================

A testbench that instantiates ``trn_phy_env`` drives its clock with the period of ``clock_sp``, and sets
``gate_ref`` to the negated edge offset of the gate step if the gate loop is to hold the trained code. It
connects the controller's handshake and calls ``unit_reset`` when ``trn_rst_n`` falls.

A reset of the unit takes the sweep codes and the unit's read enables away at once, so every MRR, MPC 0x43
and MPC 0x41 in flight at that moment is exempt from ``code_in_flight`` and ``rddata_en_missing``, and
every MPC 0x47 from ``wr_code_in_flight`` and ``wrdata_en_missing``. So is a command of the unit sampled at
the first clock edge with ``trn_rst_n`` low, because the reset takes effect at that edge. A withdrawn
acknowledge also takes the sweep codes away at once, but the unit still raises the read enables that are due
and takes the data. The model sees a withdrawal when ``mc_phyupd_ack`` falls and, in the last cycle with the acknowledge high,
``mc_phyupd_req`` was high or ``mc_rst_n`` was low. MRR, MPC 0x43 and MPC 0x41 issued up to and including the
first cycle with the acknowledge low are then exempt from ``code_in_flight`` only, and MPC 0x47 from
``wr_code_in_flight``. RD, WR and MWR keep every rule in every case, and so does a read or write of the unit
issued later.

Self-tests
----------

``tb_trn_models`` drives the wrapper directly, with no RTL, and checks each feature against expectations
computed in the test from the programmed knobs. It runs with ``SELF_TEST`` = 1 and requires zero violations,
except in the timing test, where each planted fault must break exactly its own rule.

======================= ===================================================================================
Test                    Content
======================= ===================================================================================
``trn_model_read_eye``  read-calibration sweep of every bit at the best Vref and 12 codes off it: a bit
                        passes exactly inside its eye, and over as many codes as its width
``trn_model_write_eye`` FIFO write and read sweep of every bit at a Vref 8 codes off the best, the same checks
``trn_model_osc``       counts of two dies for a stop by MPC and by the MR23 timer, a stop of the idle
                        oscillator, drift of one die, the write eye and the offset from two measured delays
                        consistent with the count, x16 lanes following die 0
``trn_model_edges``     write-leveling square wave and its first edges, gate sample against the arrival
``trn_model_cbt``       echo against the CA eye at a VrefCA off the best, MR12 written by CBT_VREF, CS outside
                        its eye
``trn_model_mission``   write and read back, votes late and early, one failing read bit and one failing
                        write bit, a bit failing on both paths that does not come back restored, no votes
                        for read calibration
``trn_model_drift``     tDQSCK drift moves the gate arrival at two set points and leaves the read centres,
                        which follow it only with the knob set
``trn_model_pll``       move, clock period and latencies at set point 1, request for the present set point,
                        stuck PLL
``trn_model_faults``    closed eye, dropped reads and samples, no gate edge, forced counts
``trn_model_timing``    one planted fault per rule: ``rfc_ab``, ``rp_ab``, ``mrd``, ``osco``, ``osc_state``,
                        ``wl_entry``, ``wl_state``, ``cbt_entry``, ``fifo_state``. A write code moved under a
                        WR counts once, and moved after its last data cycle or under an MPC 0x47 cut by a
                        reset of the unit it counts nothing. Withdrawals, one of them
                        by a controller reset, with a read in flight whose gate code moves. Reads of the unit
                        issued up to the first cycle with the acknowledge low count nothing. A dropped read
                        enable, a RD, a read of the unit issued one cycle later and one still in flight at the
                        normal end of a window count once each
``trn_model_all``       all of the above in one run, on another seed
======================= ===================================================================================

Limits of the training models
-----------------------------

The write DQS code affects only write leveling, and data written with a DQS code far from its leveled
position is not corrupted. Eyes do not move with the Vref, only narrow. A device echoes the pattern it was
given, and the channel model inverts it for a CA or CS code outside its eye. The oscillator count takes
tDQS2DQ at the stop, not averaged over the run, and MR14 takes effect only in the FSP-OP set, so a Vref
sweep of the write eye must run with FSP-WR equal to FSP-OP.
