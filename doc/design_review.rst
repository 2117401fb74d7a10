Design review
=============

The plan was reviewed by working concrete cases through it: operations that meet on the same state, full
queues, errors and resets in mid-operation, and the latency and blackout budgets. The table keeps each fault
that could be shown, its fix, and the test or run that covers it. A test named here that is not yet in the
suite is marked as planned, and the README's known-issues list names it.

First review
------------

===== ============================================================ ======== ============================================================ ========================================
Case  Failing case                                                 Severity Fix                                                          Covered by
===== ============================================================ ======== ============================================================ ========================================
R1    A high-priority read of a chunk with a queued partial write  high     The write it waits on takes the high-priority class and may  ``hp_raw_partial``, ``hp_raw_full``,
      waits for the write, which no write turn ever serves.                 open a write turn for itself. Forwards issue at row-hit      ``cmdq_promote``
                                                                            priority, a high-priority forward at high priority.
R2    An MWR issues at the edge at which a read of its chunk       high     The entry check sees the issue and free events of its own    ``same_cycle_issue``, ``cmdq_r2_raw``,
      enters. The read waits on an issue already broadcast and              cycle. A write entry is never freed in a cycle in which a    ``cmdq_r2_war``, ``cmdq_r2_waw``,
      hangs with its slot.                                                  new forward matches it.                                      ``cmdq_r2_forward_free``, pipeline
                                                                                                                                         model in ``make model``
R3    Two ports present first beats for one channel in one cycle,  medium   One W-beat arbiter per channel. B queued per port in AW      ``three_port_writes``,
      and the single buffer port takes both.                                order with done flags, sent from the head.                   ``cmdq_r3_three_ports``
R4    A high-priority chunk waits behind a best-effort chunk that  high     Separate lane, splitter and chunk register per class and     ``hp_blocked_be_lane``,
      cannot enter its full queue.                                          port. A chunk leaves its lane only with a slot and a credit. ``axi_fe_hp_block``
R5    A REFab issued just before a switch request holds the first  high     From dispatch no REF, SRE or SRX starts, and QUIESCE waits   ``switch_after_refab``,
      script command for tRFCab, outside the quiesce budget.                until tRFC and tXSR have expired, while traffic flows.       ``switch_after_refpb``, ``seq_hold``
R6    A fault or timeout after the swap leaves the wrong set point high     A fault after a swap mark or with a handshake open keeps the ``switch_timeout_abort``,
      active, or sends the swap-back MRW while the PHY is busy.             buses. A timeout withdraws the request, and the handler      ``fault_after_swap``, ``seq_abort``,
                                                                            waits for the PHY to be idle before any command.             ``seq_fault_hold``,
                                                                                                                                         ``seq_fault_release``
R7    Self-refresh entry at debt 7 forgets the debt, so 15         high     The rank pays its debt to zero before SRE.                   ``sr_entry_debt``, ``sr_entry_debt_pb``
      refreshes are postponed across it.
R8    A switch at debt 8 in per-bank mode pushes debt to 9.        medium   REFab pays a full round in per-bank mode. A flag tells the   ``switch_max_debt``,
                                                                            script of debt above zero and the script pays it first.      ``switch_max_debt_pb``
                                                                            A script that holds the bus too long raises REF_OVERDUE.
R9    A switch request runs half-loaded microcode or activates a   medium   Configuration hold: no dispatch while it is set, and         ``cfg_hold_reload``, ``seq_hold``,
      half-written timing bank.                                             microcode and inactive-bank writes only while it is set.     ``seq_regs``
R10   Best-effort row hits keep pushing out the PRE a              high     While a high-priority read needs a PRE on a bank, best-      ``hp_row_conflict``,
      high-priority read needs.                                             effort CAS to that bank are masked.                          ``sched_hp_conflict``
R11   Two reserved slots throttle a long high-priority read under  high     Six high-priority slots per port and channel and six         ``hp_long_read``, ``cmdq_reserve``
      load, missing the bound by about 67 cycles.                           high-priority read entries per channel.
===== ============================================================ ======== ============================================================ ========================================

Second review
-------------

===== ============================================================ ======== ============================================================ ========================================
Case  Failing case                                                 Severity Fix                                                          Covered by
===== ============================================================ ======== ============================================================ ========================================
S1    A write entry kept for a pending forward is matched by a     high     A write entering the queue supersedes older writes of its    ``stale_forward``,
      later read after a newer write to the chunk has left, so              chunk: they take no new match and keep data only for the     ``cmdq_stale_forward``
      the read gets stale data.                                             forwards already matched.
S2    The command set has no MPC, so ZQ calibration can never run. medium   MPC command code with ZQ start and latch, zqcal and zqlat    device model requires ZQ calibration
                                                                            in the timing banks.                                         before the first ACT
S3    A high-priority read waits on a partial write that waits on  high     Promotion is transitive along the dependency chain, for the  ``hp_promote_chain``, ``cmdq_promote``
      a best-effort read whose ACT the high-priority rules bar.             PRE, ACT and CAS of every promoted entry.
S4    A steady high-priority stream starves best-effort writes,    medium   After 16 high-priority CAS in a row with a best-effort entry ``hp_stream_writes``, ``sched_escape``
      and WREADY stays low for as long as it lasts.                         over the age cap, the oldest over-age entry goes next.
S5    A rank re-enters self-refresh without a refresh after a      high     Self-refresh exit sets the debt to one full refresh, which   ``sr_reentry``, ``sr_reentry_pb``
      short exit.                                                           is paid before the next entry.
S6    A high-priority read blocked by its ID holds up unrelated    high     The high-priority lane splits the oldest high-priority read  ``hp_id_blocked``
      high-priority reads behind it in AR order.                            whose older same-ID reads are all fully split.
===== ============================================================ ======== ============================================================ ========================================

Found during implementation
---------------------------

Building the scheduler showed five more faults in the plan's pick and turn rules, each a starvation or a
deadlock. The fixes are described in the Scheduler section of the design document.

===== ============================================================ ======== ============================================================ ========================================
Case  Failing case                                                 Severity Fix                                                          Covered by
===== ============================================================ ======== ============================================================ ========================================
I1    A promoted write that a high-priority read waits on never    high     Promoted writes take the write turn ahead of high-priority   ``sched_hp``
      issues: the stream of high-priority reads keeps reloading             reads.
      tRTW.
I2    A high-priority or over-age CAS is starved by best-effort    high     While such a CAS waits, best-effort CAS to the other rank    ``sched_hp``
      CAS to the other rank, each of which restarts tRTRS.                  are held.
I3    Two high-priority entries to different rows of one bank      high     A PRE waits while unblocked high-priority row hits remain on ``sched_hp``
      thrash: each PRE closes the row the other has just opened.            its bank.
I4    The age escape deadlocks when the over-age entry waits on a  high     Only unblocked over-age entries start or keep the escape.    ``sched_escape_blocked``
      high-priority read, which the escape holds back.
I5    The write turn never ends when every queued write is         high     Turns count only unblocked entries.                          ``sched_turn_blocked``
      blocked, so the reads they wait on never issue.
===== ============================================================ ======== ============================================================ ========================================

Review of the controller as built
---------------------------------

A read of the built RTL, specification and tests found the faults below. The specification and the
reference model now state each outcome.

===== ============================================================ ======== ============================================================ ========================================
Case  Failing case                                                 Severity Fix                                                          Covered by
===== ============================================================ ======== ============================================================ ========================================
B1    A port that issues only best-effort reads stops at 28        high     The AR table has 36 entries. A best-effort read is taken     ``axi_fe_outstanding``,
      outstanding reads, because four entries are kept for the              while the port holds fewer than 32 reads, a high-priority    ``ar_outstanding_hp``
      high-priority class.                                                  read while any entry is free.
B2    A switch script that faults after its swap mark keeps the    high     The fault answers the request with ``fc_rsp_valid`` and      ``fault_after_swap_rsp``,
      buses and never answers its request, so the requester hangs.          ``fc_rsp_fault``, and a request from ``SEQ_CTRL.FC_REQ``     ``fault_after_swap_reg``,
                                                                            with FC_ABORT and SEQ_FAULT. A request waiting behind it is  ``seq_fault_hold``
                                                                            answered after the recovery script.
B3    A controller reset during a switch leaves the PHY's view of  medium   ``phy_init_freq`` is 0 in reset, a handshake starts only     ``reset_switch_*``, ``reset_phyupd_*``,
      the handshake and the set point undefined, and a PHY update           with the PHY at rest, and after reset only a software start  ``seq_reset_phyupd``
      raised during reset can be served before initialization.              is dispatched until the first one has been.
B4    The synthesis estimate leaves 41 ps at 1875 ps, too little   medium   Registers on the worst paths (address-map decode, write-beat ``make synth``, ``latency``
      to survive placement and routing.                                     map, R order lists, write-latency wheel, slot decode, APB
                                                                            read data). Synthesis keeps a 150 ps setup reserve.
B5    A switch dispatched while a rank sits at the postpone limit  high     No switch is dispatched while a rank is near the limit, and  ``modes_mixed`` seed 3,
      runs past the limit before the script's refresh.                      the refresh unit pays the debt down while a switch waits.    ``switch_near_limit``,
                                                                                                                                         ``refresh_switch_wait``, ``seq_switch_ok``
B6    An ACT just before an MR4 poll and a CAS or PRE just after a high     Running timers are extended by the derate adders when        ``derate_pairs``, ``derate_edges``
      hotter result are spaced by non-derated values.                       derating turns on, and derating stays on while any poll of
                                                                            the rank is in flight.
B7    An unforced MR4 poll waiting for a gap holds back an owed    medium   An owed refresh goes ahead of an unforced poll, and a        ``refresh_poll_yield``,
      refresh of its rank and of the other rank.                            forced refresh takes the place of a waiting forced poll.     ``mr4_poll_refresh``
B8    In the two cycles after a high-priority read arrives or      high     High-priority CAS wants are registered per rank, and the     ``sched_hp_row``, ``sched_hp_cas``,
      after its ACT or PRE, a best-effort command can pass and              pick stage keeps a high-priority ACT or PRE for two cycles,  ``hp_*``, ``regress`` with ``+HP_BOUND``
      restart a timer the read waits on, missing the bound.                 so best-effort commands that would restart its timers wait.
B9    Script RD, WR, MWR and two-rank MRR words had no test of     low      Tests added.                                                 ``seq_illegal_*``, ``seq_illegal_cas``
      the fault they raise.
===== ============================================================ ======== ============================================================ ========================================

High-priority marks and forced per-bank refresh
-----------------------------------------------

The rules that decide which high-priority reads keep the banks they have entered, and the wait of a forced
REFpb for a row that a high-priority read has opened, were reviewed in the same way. The cases included reads
that meet on one bank or ID, full slots and queues, streams of bursts, R stalls, promoted writes, MR4 rates,
refresh debt at its limit, switches, both refresh modes and ranks, and resets. M1 and M2 were shown by runs of
the testbench. No fault of the refresh rule could be shown.

===== ============================================================ ======== ============================================================ ========================================
Case  Failing case                                                 Severity Fix                                                          Covered by
===== ============================================================ ======== ============================================================ ========================================
M1    A high-priority read with an ID of its own marks its bank on high     A high-priority read is given no marks while its port holds  ``hp_marks_slot_cycle`` (this input), and
      one channel with its first chunk, then waits for a reorder            an older read without them that has its ID or is high        for the ID term
      slot on the other channel. There ten best-effort reads and a          priority.                                                    ``hp_same_id_older``,
      high-priority read without marks, all of one ID, hold every                                                                        ``hp_same_id_slots``,
      slot while their data waits by ID order for a best-effort                                                                          ``hp_same_id_random``
      read that the mark holds.
M2    High-priority 2 KB reads of one bank that follow one another medium   Not mended. Letting an over-age entry pass a mark costs the  ``hp_stream_age_cap``, a known issue
      keep it marked with hardly a gap, and marks hold over-age             burst a row cycle, and under a best-effort load that never
      entries and start no escape. A best-effort read of another            stops the bound has already spent its row cycle on the
      row waited 3,070 cycles with AGE_CAP at 256, and writes to            burst's first conflict.
      the bank filled the write queue and held the writes of the
      other ports to other banks as long.
M3    A high-priority read that waits by ID order behind a         low      None. The interface specification excludes a read that keeps ``hp_id_blocked``, whose one-chunk reads
      best-effort read, as in S6, now takes the marks, and with             no banks from the bound.                                     are not affected
      them the bound, from every later high-priority read of its
      port while it is held, also from reads with IDs of their
      own.
===== ============================================================ ======== ============================================================ ========================================

Per-bank refresh of reads on both channels
------------------------------------------

Random runs of ``hp_2k_rows_refresh`` still missed the bound in about one run in ten with the rule of the
previous section. The per-bank rule, the marks and the changes made to them were reviewed again by working
cases through the RTL of the refresh unit, the command queues and the scheduler: two channels out of step, a
debt of 8 and the room before the next expiry, the MR4 rates x0.5 and x0.25, refresh raised by a waiting
switch, two ranks, reads longer than 2 KB, and marks released or withdrawn. N1 to N3 and N5 were shown by
testbench runs, N4 by a worked case, and N6 by the refresh unit's testbench.

===== ============================================================ ======== ============================================================ ========================================
Case  Failing case                                                 Severity Fix                                                          Covered by
===== ============================================================ ======== ============================================================ ========================================
N1    A 2 KB high-priority read spans both channels and returns R  high     The early REFpb is forced by the lead, the cycles to the     ``hp_2k_rows_refresh`` seeds 14, 27, 33,
      in order. One channel refreshes the read's bank before its            next expiry plus one interval per unit of debt below 8,      38, 55, 77 and 85, and 9, 12, 26, 42 and
      ACT. On the other, the read's ACT to a precharged bank                while it is below P + rc + rfc_pb + 344. A row opened while  81 at the reduced sizes
      reaches the scheduler before the early REFpb, and the row is          the rank forces its bank's REFpb early at a lead below P +
      held only until the room at a debt of 8 runs out, because             rc + rfc_pb + 324 is not held, so the REFpb closes it after
      the forcing point counted whole intervals from the debt. The          tRAS, beside the other channel's refresh before its ACT.
      chunks there wait behind the first channel, a forced REFpb
      closes the row, and the read pays two tRFCpb in series (300
      to 353 cycles against 280).
N2    A read that finds its row open, after best-effort hits to it high     The rank tracks open banks from the command broadcast and    ``hp_2k_two_channel_refresh`` at both
      or after its own ACT reached the bus a cycle before its               also holds a row when the request rises on an open bank,     sizes
      request reached the refresh unit, gets no held row. The               with the same exception at a low lead as an ACT.
      early REFpb closes the row a few hundred cycles into the
      read, in series with the other channel's refresh (300 cycles
      against 280).
N3    A row held at a low lead, because the early REFpb picked a   medium   Not mended.                                                  ``hp_2k_rows_refresh_hot`` seed 4, a
      bank without a high-priority request or free banks were                                                                            known issue
      left, keeps its hold after that payment only until the debt
      is back at 8 with no room before the next expiry. That is
      shorter than the row window at set points 1 and 2 and at the
      MR4 rates x0.5 and x0.25 (67 cycles in the run at x0.25),
      and the REFpb then closes the read's row in series with the
      other channel's refresh.
N4    An MR4 result that shortens the refresh interval during a    medium   Not mended. Holding the row would break the device's         none, found by working the case through
      read cuts the rank's timer and lead at once. A row held at            postpone limit, and forcing as at the hottest rate would     the RTL
      x1 for the row window then keeps it only until the debt               keep a busy rank's debt near zero. The interface
      reaches 8 at the new rate, 65 cycles per unit of debt at              specification does not exclude such a read from the bound.
      x0.25 on set point 0, and a REFpb closes the row mid-read,
      because the debt may not pass 8.
N5    Releasing the marks once for age, when every mark of a bank  medium   Withdrawn, because the release did not bound what a burst    ``hp_stream_age_cap``, a known issue
      ends while an over-age request waits there, lets the                  loses to it nor release the over-age request. The marks keep
      over-age PRE close a burst's row in an age escape. A                  holding over-age requests, and M2 stands.
      best-effort row hit on another bank of the rank ends the
      escape during tRP, the burst reopens its row, and the next
      escape closes it again. With the input of
      ``hp_stream_age_cap`` and best-effort reads of a second bank
      the row was closed 46 times and the over-age read still took
      3,078 cycles.
N6    With two ranks in per-bank mode, each holding a row for a    high     A forced REFpb with two ranks waits for a held row only      ``refresh_hp_row_ranks``
      high-priority read on the last bank of its round, at an               while the lead is above 2 x P, so both ranks' REFpbs fit
      interval of 65 cycles (x0.25 at set point 0), both ranks              before the expiry that would take a debt past 8. The wait
      wait to a debt of 8 and reach it at the same expiry. The              of one rank is unchanged.
      arbiter passes the forced REFpbs one at a time, rank 1's
      reaches the scheduler 38 cycles into the interval, a row
      opened just before needs tRC, and rank 1 reaches a debt of
      9, past the device's limit.
===== ============================================================ ======== ============================================================ ========================================

Training unit
-------------

The plan of the training unit was reviewed in the same way, by working concrete cases through it. T1 to T5 are
the faults that review showed, and the plan carries their fixes. U1 to U5 were found while the unit was built,
and each changed the training unit interface specification. The first drift-tracking scheme (a code change
k x (base - count) from a trained base count, and a limit that discarded any change beyond it) then failed in
the system bench, because a set point that drifted while idle was never tracked again and the linear change
fell short after a large drift. Tracking was redesigned to keep the drift in picoseconds and to derive every
set point's offsets from it, and the redesign was reviewed in the same way. T6 to T10 are the faults of that
review, and T4 is superseded by it.

===== ============================================================ ======== ============================================================ ========================================
Case  Failing case                                                 Severity Fix                                                          Covered by
===== ============================================================ ======== ============================================================ ========================================
T1    Write leveling and the read gate took the centre of a        high     An edge mode in the eye finder takes the first passing point ``trn_edges``, ``trn_train3_*``,
      passing run, which lies a quarter clock from the edge they            after ``EDGE_ZEROS`` failing points and adds                 ``trn_eye_edge*``, ``trn_eye_no_edge``,
      must find, and equal runs a clock apart could give a point a          ``EDGE_OFFSET``. Edge results have an accuracy rule of their proof ``trn_eye_edge``
      whole clock off.                                                      own.
T2    A tracking round sent the oscillator MPC and MRRs to a rank  high     The tracker follows SRE and SRX. Starts and rounds leave     ``trn_sr_round``, ``trn_guard_refab``,
      in self-refresh and applied its garbage count, and a REFab            ranks in self-refresh out, and an SRX requests a round.      ``trn_guard_preab``, ``trn_guard_both``,
      or PREab just before the acknowledge put the unit's first             ``GUARD`` cycles follow the owner switch, and bad counts and ``trk_sr_round``, ``trk_sr_skip``,
      command inside tRFCab or tRPab.                                       delays beyond the limit wait for a confirming round.         ``trk_osc_count``, ``trk_osc_limit``
T3    The oscillator change moved write DQS with write DQ although high     The oscillator change moves the write DQ and DMI codes only. ``trn_osc_drift``,
      the oscillator measures only the DQS-to-DQ delay, and a gate          Read tracking has a data loop on read DQS and a gate loop    ``trn_osc_drift_byte``,
      stepped by DQ-against-strobe votes could not follow tDQSCK            fed by the PHY's early or late report of the first DQS edge. ``trn_dqsck_drift``, ``sys_drift``
      drift, which leaves those votes balanced.
T4    One K per set point could not scale the change of dies with  medium   Superseded by the redesign: each die's delay is measured in  ``trn_two_dies``, ``trk_osc_two_dies``
      different base counts, because the change per count goes              picoseconds by a divider, and its reference d0 per set point
      with the inverse square of the base count, so dies of 300 ps          replaces the base count and K.
      and 600 ps differed fourfold.
T5    A reset of the unit alone returned every code of a live DRAM medium   The reset clears control state only, the code store keeps    ``trn_reset_traffic``,
      to its default while refresh and MR4 polls went on, and               its contents, and software fills the store with the default  ``sys_trn_reset``, ``trn_store_reset``
      retraining could not follow at full rate.                             codes after power-up.
U1    Every oscillator round added the whole correction since      high     The store kept the sum of the changes applied to each lane.  ``trk_osc_steady``, ``trn_osc_drift``,
      training again, so a drift that held still moved the write            The redesign replaces it: each offset is computed from the   ``sys_drift``
      codes further at each round.                                          delay and its reference, never added up.
U2    A reset of the unit during the load of a frequency change    high     The store marks a load in progress in a flag that the reset  ``trn_reset_switch``
      left the active registers with a mix of two set points under          does not clear. The recovery loads the active set point
      the old set point's number, and the recovery did not know.            again when the flag is set and the controller is out of
                                                                            reset.
U3    The CS sweep of command-bus training ran with the rank's     medium   During the CS sweep the CA code of the rank is held at the   the CBT of ``trn_train3_*``
      active CA code instead of the centre just found, so CS was            centre that the CA sweep found on each channel, or at the
      trained against a CA timing that is not used, and for                 active code where it found no eye.
      another set point one that can lie outside its eye.
U4    A reset of the unit inside an oscillator round left the      medium   The first round after a reset of the unit sends OSC_STOP to  ``sys_trn_reset``,
      DRAM's oscillator running, and the next round started it              its ranks before the start.                                  ``trn_osc_stop_first``
      again.
U5    Holding the read sweep codes after a withdrawn acknowledge   medium   The sweep codes leave the code outputs with the bus at       ``trn_withdraw``
      until the unit's reads returned gave the controller's first           once. The unit's reads still in flight see their codes
      reads of the rank under training the sweep codes.                     change, and their results are dropped.
T6    Write offsets landed under mission writes: the round         high     A write offset is applied to a channel only in a cycle with  ``trn_write_gap``, ``sys_wr_offset``,
      releases the bus before its arithmetic, so a change computed          no write burst in flight, with a step window after           ``trk_wr_gap``, ``trk_wr_window``,
      25 cycles later stepped the write DQ codes inside a BL16              ``GAP_TIMEOUT``, and pending offsets are dropped when a      ``trk_fc_busy``, and the channel model's
      write burst, and a switch that started meanwhile could                frequency change starts. The tracked write codes also hold   ``wr_code_in_flight`` rule in every row
      receive the old set point's change.                                   while a write burst is in flight.
T7    The confirming limit left a step after self-refresh          high     A measurement beyond the limit is held as a candidate and    ``trn_sr_step``, ``trk_osc_confirm``,
      uncorrected: with a 20 ps limit, a rank that left a long              requests a confirming round at once, which takes it when it  ``trk_osc_first``
      self-refresh 30 ps away from its D ran mission writes about           lies within the limit of the candidate.
      8 codes off until the next periodic round.
T8    Read beats were routed by counts: at set point 2 the unit's  high     An in-order owner queue per channel, pushed at every         ``trn_reset_reads``, ``trn_mux_unit_reset``,
      stale beats after its reset reached the controller's count,           ``rddata_en`` cycle and reset by the controller's reset      ``trn_mux_mc_reset``, proof
      while the controller's own beats later found a zero count             alone.                                                       ``trn_mux_own``
      and were dropped.
T9    A reset of the unit lost each rank's self-refresh state:     high     The rank power state is reset by the controller's reset and  ``trn_reset_sr``, ``trk_rank_reset``
      reset to awake, the next round sent MPCs to a rank in                 follows the commands while the unit is in reset.
      self-refresh, and reset to asleep, an awake rank was never
      tracked again. An SRE or SRX during the reset was missed.
T10   Drift bookkeeping lost what a clamp cut off: one bit whose   high     Tracking never rewrites a trained code. Every output is the  ``trn_clamp``, ``trn_store_clamp``,
      code had clamped came back 4 codes off when the drift                 trained code plus its offset, clamped in a registered adder. ``trk_step_clamp``
      returned, and a read code at its clamp kept adding steps to           A read step is not made while its code is clamped in that
      the drift sum, which moved the other set points' codes by a           direction.
      runaway amount at their next load.
===== ============================================================ ======== ============================================================ ========================================
