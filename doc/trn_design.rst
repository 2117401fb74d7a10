Fernley-DMC training unit design
================================

The training unit ``fly_trn_top`` sits on the controller's PHY interface as a pass-through whose command group
is chosen by one owner register. Everything the unit sends to the DRAM is sent inside a PHY-update window that
the controller has granted, and the controller's groups pass to the PHY with no register in between at all
other times. Training sweeps one code of one rank on both channels at once, one point at a time. The
comparators reduce the transfers of a point to one pass bit per DQ and DMI bit, and the eye finder follows the
passing runs of every bit as the points arrive, so no point is ever stored. The trained codes of three set
points are kept in a 128 x 64 RAM, and the codes of the active set point are kept in registers that drive the
PHY.

Units
-----

================================= ========= ===========================================================
Unit                              Instances Contents
================================= ========= ===========================================================
``fly_trn_regs``                  1         APB slave, configuration words, command pulses, status,
                                            interrupt status and enables, lane errors, code window
``fly_trn_ctl``                   1         sequencer: the sub-modules below, trial-code gating, status
                                            and error pulses of the sequencer
``fly_trn_cmd``                   2         command engine of one channel: operation decode, gaps, read
                                            and write enable lines, write-eye LFSR data, expectations
``fly_trn_cmp``                   2         comparator of one channel: expectation FIFO with timeout,
                                            expected data, compare and accumulate stages, MRR capture
``fly_trn_eye``                   1         eye finder: one run tracker per bit (``fly_trn_eye_bit``),
                                            lane minimum, Vref choice, result writer (``fly_trn_eye_wr``)
``fly_trn_store``                 1         code store: RAM sequencer, active registers, offsets, tracked
                                            codes, window accesses, load with its offsets, write-back of
                                            dirty words, default fill, PHY drive codes; code writes,
                                            references and steps in ``fly_trn_store_code``
``fly_trn_offset``                2         offset arithmetic, scale times drift since the reference, in
                                            the store (loads) and the tracker (rounds)
``fly_trn_ram``                   1         RAM wrapper: the 128 x 64 macro under ``FLY_MACROS``, a flop
                                            model otherwise
``fly_trn_track``                 1         tracker: rank power state, round timer, drift state, oscillator
                                            arithmetic with the shared divider (``fly_trn_track_osc``,
                                            ``fly_trn_div``), vote loops and gaps (``fly_trn_track_vote``)
``fly_trn_mux``                   1         mission mux: owner register, command, write-data and
                                            read-enable merge, owner queue of the read beats, read and
                                            write bursts in flight
``fly_trn_top``                   1         flat ports and wiring
================================= ========= ===========================================================

The sequencer is split into sub-modules of its own:

================================= ===========================================================================
Sub-module                        Contents
================================= ===========================================================================
``fly_trn_ctl_job``               picks the next job between windows, walks the steps and ranks of a training
                                  start, refuses starts, skips ranks in self-refresh, raises DONE
``fly_trn_ctl_run``               runs one task as a short program of micro-steps, ends it on a cut or a
                                  timeout, and brings the PLL home after a cut command-bus training
``fly_trn_ctl_sweep``             code and Vref loops of a sweep, trial codes, Vref settings, points to the
                                  eye finder
``fly_trn_ctl_issue``             presents one operation to the engines of the selected channels while the
                                  window is open, and counts the operations they still run
``fly_trn_ctl_osc``               oscillator round: pre-stop, start, run time, stop, tOSCO, MR18 and MR19
``fly_trn_ctl_win``               PHY-update window: request, owner, guard, deadline, drain, release
``fly_trn_ctl_fc``                frequency-change agent and its recovery after a reset of the unit
``fly_trn_ctl_pll``               four-phase PLL handshake, shared by the agent and command-bus training
``fly_trn_ctl_range``             re-centring range from the tracked read codes
================================= ===========================================================================

The units are joined by SystemVerilog interfaces with modports, and ``fly_trn_pkg`` holds the lane and code
widths, the step, primitive, field, error and event encodings, the configuration record and the code-store
address map. Each unit has a bound checker module (``rtl/fly_trn_chk.f``) with concurrent assertions on its
handshakes and invariants.

Interfaces
----------

========================== ======================== ====================================================================
Interface                  From, to                 Contents
========================== ======================== ====================================================================
``fly_trn_cfg_if``         registers, every unit    configuration record and the pulses START, ABORT, FILL, RECENTER
                                                    and OSC_NOW
``fly_trn_stat_if``        units, registers         busy flags, step and rank, error and event pulses, eye widths and
                                                    Vrefs, oscillator counts, self-refresh state, active set point
``fly_trn_win_if``         registers, store         one 64-bit code-word access of the code window, done and read data
``fly_trn_own_if``         sequencer, mux           ``take`` from the sequencer, the owner and both sides' rest flags
                                                    from the mux
``fly_trn_op_if`` x2       sequencer, engines       one operation (MRW, MRR, MPC, primitive or point) with step, set
                                                    point, chip select and operand, ready and done, and the halt of
                                                    a withdrawal
``fly_trn_bus_if`` x2      engines, mux             the unit's command group, primitive, write data and mask, read
                                                    enable
``fly_trn_exp_if`` x2      engines, comparators     one expectation per data or sample transfer, pushed with its
                                                    command, and the FIFO's full flag
``fly_trn_rd_if`` x2       mux, comparators         returning beats that belong to the unit, their DMI, and samples
``fly_trn_res_if`` x2      comparators, sequencer,  point result (pass bit per channel bit, timeout), MRR result with
                           eye finder, tracker      rank and mode register, idle
``fly_trn_eye_if``         sequencer, eye finder    step set-up with its keep flags, points, busy and done, chosen
                                                    Vrefs, the single-code result of each channel for the CS sweep
``fly_trn_code_if`` x2     eye finder or tracker,   one code write (a code, a reference, an offset or a read step),
                           store                    ready, and a clamp report in the next cycle
``fly_trn_trial_if``       sequencer, store         swept code, field and rank, receive Vref under test, held CA code
``fly_trn_codes_if``       store, sequencer,        active registers (trained codes and references) of both channels
                           tracker, top             and ranks, the offsets, the tracked codes, the codes that drive the
                                                    PHY, active set point
``fly_trn_drift_if``       tracker, store           the drift state (D, E\ :sub:`rd`, E\ :sub:`gate`) to the store, and
                                                    each move of a read or gate offset back to the tracker
``fly_trn_ld_if``          sequencer, store         write-back or load of one set point, done, and the cut-off flag
``fly_trn_trk_if``         tracker, sequencer       round and step-window requests, rank state, round and step-window
                                                    handshakes, the end of a frequency change and its busy flag
``fly_trn_mon_if``         mux, tracker             controller commands as they pass, read and write commands and
                                                    bursts in flight per channel, owner
========================== ======================== ====================================================================

Mission path and bus ownership
------------------------------

The mux selects the command group with the owner register, so the path from ``mc_*`` to ``phy_*`` is one 2:1
multiplexer on commands and write data and one gate on ``mc_rddata_valid``. Write data and read enables are
merged with an OR of the enables, and the unit's data takes its own enable cycles. Each channel has an owner
queue of 32 one-bit entries, a shift register whose head is bit 0. Every ``phy_rddata_en`` cycle pushes its
owner and every returning beat pops the head, and the head decides whether ``mc_rddata_valid`` rises, so the
queue adds no cycle. The queue and its counts are reset by ``mc_rst_n`` alone, because the unit's beats still
return after a reset of the unit. Samples and ``phy_rddata_dmi`` go only to the comparators.

For the tracker the mux decodes the read-type and write-type commands on the PHY side and counts the enable
cycles that each still owes (two per command), apart for each owner, so that each side's reset cancels only its
own. A read burst is in flight while enables are owed or the queue holds a beat, and a write burst while write
enables are owed.

The owner register moves to the unit when the sequencer asserts ``take`` and both sides are at rest (no beat
of either side in the queue, no write enable, no controller read enable), and back to the controller as soon as ``take`` is
low. It resets to the controller.

The window state machine in ``fly_trn_ctl_win`` raises ``mc_phyupd_req`` for a job only when no frequency
change runs, the controller is out of reset, the acknowledge is low and the engines and comparators are idle.
After the acknowledge it asserts ``take``, waits for the owner, counts ``GUARD`` cycles of the active set point
and then opens the window for the runner. When the job drops its request the window drains until the engines
and comparators are idle, drops ``take``, waits for the owner to return and drops ``mc_phyupd_req``. The
deadline counter is loaded with ``TRN_DEADLINE`` or ``TRK_DEADLINE`` while the request waits and counts from the
acknowledge. At the deadline the window is cut, which stops the runner, and then drains as above. A falling
acknowledge is taken as a withdrawal in the same cycle. ``take`` follows the acknowledge combinationally, so the
owner returns at the next edge. The engines are halted in the next cycle from a register, which keeps the
acknowledge off their issue path.

Sequencer
---------

Jobs
~~~~

Between windows the job picker serves, in this order, a read-step window, an oscillator round, a re-centring
pass and the training start. A training start walks its steps in the order CBT, WL, GATE, RDEYE, WREYE, BASE and
each step rank by rank, and holds one window for the whole start or one per step with ``WIN_PER_STEP``. The
picker tries one candidate per cycle. It skips a disabled step, an absent rank and a rank in self-refresh (with
SR_SKIP), and hands the next task to the runner. BASE runs once for all ranks of the start. A re-centring pass
walks the ranks and runs on the channels where the rank is awake. The start is refused, with START, in the cycle
of the command under the conditions of the training unit interface specification.

Tasks
~~~~~

The runner executes a task as a program of micro-steps, fetched one at a time. A micro-step issues one
operation, moves the PLL, runs a sweep, waits, runs an oscillator round or a read-step window, or loads the
re-centring range.

=========== ===================================================================================================
Program     Micro-steps
=========== ===================================================================================================
CBT         MRW MR13 (FSP of the target, OP[0] = 1), CBT_ENTER, PLL to the target, CA sweep with VrefCA,
            CBT_VREF with the chosen Vref, wait ``T_VREF``, CS sweep, PLL back, CBT_EXIT, MRW MR13 (OP[0] = 0)
WL          MRW MR2 with OP[7] set, write-leveling sweep, MRW MR2
GATE        MRW MR32, MR40, MR15 and MR20, gate sweep
RDEYE       the four MRWs of GATE, read-eye sweep
WREYE       write-eye sweep, MRW MR14 with the chosen Vref
BASE        oscillator round whose counts become the base counts
read step   read-step window (``rd_go`` to ``rd_done``)
re-centring range, the four MRWs of GATE, read-eye sweep over the range with no Vref
=========== ===================================================================================================

The runner skips the Vref micro-steps without ``VREF_EN``, both PLL moves when the target is the active set
point, and the four MRWs of RDEYE when GATE has run for the rank earlier in the same start. During the CS sweep the
runner holds the CA code of the rank on each channel at the centre that the CA sweep found there, or at the
channel's active CA code where it found none. After a PLL move to the target, the engines take the gaps and
latencies of the target.

A cut (deadline, withdrawal or abort) or a comparator timeout stops the task wherever it is. The sweep and the
oscillator round are stopped, operations not yet taken by the engines are dropped, and an operation already
taken runs to its end, except at a withdrawal, which ends it at once. A PLL handshake in progress is finished, because it cannot be withdrawn, and a
command-bus training that has moved the PLL moves it home before the task reports its end.

Sweeps
~~~~~~

The sweep runs the code loop inside the Vref loop. Each point is one ``OP_POINT`` operation per selected
channel, and the next point starts when the engines have finished the operation and every selected comparator
has reported the point. The sweep then hands the point's code and Vref to the eye finder, with marks for the
last point of a code sweep and of the step. The receive Vref under test is set through the trial codes, VrefCA with a
CBT_VREF primitive and the DRAM's VrefDQ with an MRW of MR14, each followed by ``T_VREF``. The trial codes are
registers of the sweep. They reach the PHY only while the unit owns the bus, so they leave with the bus at a
withdrawal, before the controller's first command to the rank under training. A read of the unit still in
flight then sees its codes change, which does no harm because its result is dropped.

Oscillator round
~~~~~~~~~~~~~~~~

The round sends MPC OSC_START to the awake ranks of each channel, waits ``OSC_RUN`` from the engines' acceptance,
sends MPC OSC_STOP unless ``OSC_TIMER`` is set, waits ``T_OSCO`` and reads MR18 and MR19 of each rank. It ends
when the comparators are idle, and the window is released while the tracker computes the changes. The round
keeps a flag per channel and rank for an oscillator that may still run. The flags are set by a reset of the
unit and by a round cut between its start and its stop, and the next round first sends OSC_STOP to those of its
ranks that are flagged.

Frequency change and PLL
~~~~~~~~~~~~~~~~~~~~~~~~

The agent takes ``mc_init_start`` while ``mc_init_complete`` is high, writes the dirty words of the active
registers back to the old set point, moves the PLL, loads the target with its offsets and raises
``mc_init_complete``. Its busy flag goes to the tracker, which holds its drift state and drops its pending items
for as long as it is high. A request that falls in any of
these sub-steps lets the sub-step finish, then moves the PLL back if it moved and reloads the old set point if
the target was loaded. The end of a change that was not withdrawn is told to the tracker and the job picker,
which request a round or a re-centring pass as configured.

After a reset of the unit the agent waits for ``pll_ack`` low. It takes a request that is still up as a new one,
write-back included. Otherwise it reloads the active set point when the store's cut-off flag shows a load
interrupted by the reset and the controller is out of reset, and raises ``mc_init_complete`` with no PLL
request. A new change needs no reload first, because the store writes nothing back while the flag is set and
the change's load replaces every word, which keeps a change cut by a reset within the unit's 128 cycles.

The PLL block takes one request at a time, the command-bus training move ahead of the agent's, and never raises
``pll_req`` while ``pll_ack`` is high. It starts in a settle state after reset, which waits for ``pll_ack`` low.

Command engines
---------------

An engine takes one operation at a time and decodes it in the cycle it accepts it, so its first command issues
at once. It keeps the set point's latencies and gaps with the operation. A point issues ``REPEATS`` transfers,
and a write-eye transfer is an MPC WR FIFO followed after ``T_WR_RD`` by an MPC RD FIFO. A command with data
is followed by at least two cycles, so two enable pairs never merge. Read and write enables run through delay
lines of 256 bits, one bit per cycle of delay, and each insert gives a pair of enable cycles. A read is held
back when its pair would share a cycle with, or overtake, a pair already in the line, which can happen only
after a change of set point. The LFSR of the write data restarts from ``LFSR_SEED`` at each operation and gives
five 32-bit words per write cycle. Each command that returns data or a sample pushes an expectation to the
comparator with its kind, rank, mode register or CBT pattern, and first and last marks of the point.

A halt ends the operation in the cycle it is seen. It comes a cycle after the withdrawal, when the owner has
already returned, so it also takes back the command, expectation and enable pair issued in the cycle before,
which the PHY never saw. The enables of the earlier commands stay in the delay lines, so their data returns and
drains through the comparator. A point cut short pushed no last mark, so it reports no result, and the first
mark of the next point clears the comparator's tallies.

Comparators
-----------

The comparator keeps the expectations in an eight-entry FIFO, each stamped with the cycle of its command. Every
entry's age is compared with ``TIMEOUT`` a cycle ahead, so the timeout is a register at the head. A head that
times out is flushed with the rest of its point, the beats and samples still owed to it are dropped when they
arrive, and a timeout is reported. Expected data comes from the MR32 and MR40 pattern with the MR15 and MR20
inversion masks for a read calibration, and from a second copy of the writer's LFSR for a RD FIFO.

A returning beat or sample passes three stages (see `Pipelines`_). A point passes on a bit only if every
transfer compared on that bit. The echo of a CBT pattern passes when all six bits match, and a sampled level
takes the majority of the repeats, a tie counting as 0. An MRR is not compared, and its first beat's low 16
bits go out with the rank and mode register. The comparator is idle when nothing is stored, owed or in its
stages.

Eye finder
----------

The finder has one run tracker per channel bit. Each keeps the start of the current run and the first code and
length of the longest run so far, and replaces it only with a strictly longer one. In edge mode the first bit
of each lane counts the zero points and takes the first passing point after ``EDGE_ZEROS`` of them, plus
``EDGE_OFFSET`` saturated to the code range. Bits outside the step are masked at the start. A CA or CS sweep
uses bit 0 of each channel, and edge mode the first bit of each lane.

At the end of each code sweep the stages of `Pipelines`_ compute every width, the narrowest width of each lane,
and the Vref choice, which keeps the results of the first Vref with the widest narrowest width. The group is the
lane for the read eye and the channel otherwise. After the last sweep the writer loads one slot per code to
write and sends them to the store, one per cycle, lowest slot first. For the read eye the lane's rd_dqs is the
smallest centre of its passing bits and each rd_dq the difference. Failing bits and edgeless lanes write nothing
and set the lane's error bit. The finder also keeps the chosen Vrefs and the eye widths, and the centre found for
the single code of each channel, which the runner holds on the CA code during the CS sweep.

CBT writes ca and vref_ca with cs at the end of its CS sweep. The CA sweep is started with ``keep``, so the
finder keeps its code and Vref of each channel instead of loading the writer, and keeps its failed lanes
instead of reporting them. The CS sweep is started with ``add_kept`` and loads the kept codes into slots ahead
of its own. When its writes are done it reports the EYE error and ``LANE_ERR`` bits of both sweeps and the
widths and Vrefs of its own. An abort or any other start drops what was kept, so a CBT step cut before the end
of its CS sweep writes nothing and leaves the status as it was. The runner still takes the CA sweep's centres
and chosen Vref at its end, for the CBT_VREF and the CA code held during the CS sweep. A re-centring sweep that
asks to be repeated wider keeps nothing and reports nothing, and the repeated sweep reports alone.

Once the writer is loaded the finder ignores an abort, so a step's codes and the references they take reach
the store whole. The sweep reports the finder as closing while it writes after a stop, and the job holds
``BUSY`` (or ``TRK_BUSY``) and the DONE event until it has finished. The window does not wait for these writes,
which take one cycle per slot. A code-window access waits behind them, because the eye finder goes first and
its writes follow one another without a gap.

Code store and RAM wrapper
--------------------------

The RAM holds one 64-bit word per set point, channel, rank and word index, with the word map of the interface
specification. The active registers hold the eight words of both channels and ranks of the active set point as
``rank_codes_t`` records, trained codes and references. The RAM words of the active set point are stale until
the next write-back.

One access is taken per cycle, in this order: load or write-back, default fill, a code write of the eye finder,
a code write of the tracker, a window access. ``fly_trn_store_code`` decodes the code write that is taken: its
word and byte mask, the reference that it captures (d0 from D on a write-eye result, e0_rd from E\ :sub:`rd` on
a read DQS result, e0_gate from E\ :sub:`gate` on a gate result, or the measured delay of the BASE step), the
offset that it sets or clears, and for a read step whether the code is clamped in the step's direction. A write
to the active set point changes the active registers and the offsets in the cycle it is taken. A write to
another set point (CBT of another set point) is a read-modify-write of its RAM word. The clamp report of a
write offset and a refused step, and the move of an applied step or re-centring result, are registered and
appear in the next cycle.

The offsets (write, read and gate of each channel, rank and lane) sit beside the active registers. The tracked
codes are a register loaded every cycle with the trained codes plus their offsets, clamped to 0 to 255, computed
from the registered values of both, so a code or offset that the store takes in cycle *t* is seen at the
outputs in cycle *t* + 2. The codes that drive the PHY are the tracked codes with the trial
code of the sweep in place of one field of the rank under training, the receive Vref under test and the held CA
code.

A load copies the 32 words of the target in 33 cycles and then sends the 24 offsets (eight dies, each with its
write, read and gate offset) through the offset pipeline, one a cycle, and writes each as it comes out, 28
cycles in all. ``active_sp`` takes the target after the last word, and the cut-off flag falls only after the
last offset, so a reset during the offsets reloads. A write-back copies only the dirty words, one per cycle,
lowest first, and ends at once when none is dirty. A word becomes dirty when a code, reference or window write
changes it and clean when it is written back or a load or fill replaces it. The dirty bits reset to all ones,
so the first write-back after a reset of the unit writes every word, and nothing is written back while the
cut-off flag shows a load that a reset interrupted, because the active registers then mix two set points. The
fill writes 96 RAM words and the active registers, clears the offsets and makes set point 0 active.

The active registers, the offsets, the tracked codes, ``active_sp`` and the cut-off flag are data state and have
no reset. The flag is set when a load starts and cleared when a load ends or by the fill, so a load cut by a
reset of the unit can be seen and repeated.

The RAM wrapper ``fly_trn_ram`` has one port, read data one cycle after the read and no reset of its contents.

Tracker
-------

The tracker follows each rank's self-refresh state from the SRE and SRX commands of the controller. The state is
reset by ``mc_rst_n`` alone and keeps following the commands while the unit is in reset, and an SRX requests a
round when oscillator tracking is on. The round timer counts cycles of the active set point and restarts with a
round, a frequency change and the controller's reset, and stays at zero while ``OSC_EN`` is clear. Requests that
arrive while a round is pending or running are merged into it.

The drift state is kept here: D, its measured flag and the candidate of each die in ``fly_trn_track_osc``, and
the drift sums E\ :sub:`rd` and E\ :sub:`gate` of each channel, rank and lane in ``fly_trn_track``. D, the flag
and the sums have no reset and are cleared by the fill. The candidate is control state.

The oscillator pipeline collects MR18 and MR19 of each rank during the round. After the round has released the
bus it takes the dies (two channels, two ranks, two lanes) one after another: a bad-count test, the divider
``fly_trn_div`` (a restoring divider, one quotient bit a cycle, 17 cycles a die), the distances of M to D and to
the candidate in a stage of their own, and the decision of the limit rule. When D changes outside the BASE step,
D and the die's d0 go through ``fly_trn_offset`` with ``CODE_SCALE`` of the active set point, and the result is
compared with the write offset in use. One that differs by the threshold or more becomes the die's pending write
offset, and one within it drops a pending one, which is older. A BASE round writes M as d0 instead. A confirming
round is requested when a round that made a candidate ends. The whole pipeline holds while a frequency change
runs. The divider takes ``OSC_PS`` from a register loaded when the round starts, because a change can load
another set point while the dies wait. An offset result that meets a frequency change, a fill or the
controller's reset on its way is dropped.

The vote loops keep a signed saturating counter and a pending step for each channel, rank, lane and loop (read
DQS and gate), 16 in all, and beside them the pending write offset of each of the eight dies. A crossing of the
threshold makes a step pending, and one in the other direction cancels it. The items are offered to the store
round robin: a read step only while no read burst is in flight on its channel, a write offset or a BASE
reference only while no write burst is. An item that the store has taken is marked as held until a cycle
with no burst or command of its kind on its channel, because the store keeps the old tracked codes until then.
A BASE reference that waits for its write gap counts as a pending item of its die, and once the store takes it
the die's write offset is held as above. An item pending or held for ``GAP_TIMEOUT`` cycles raises the
step-window request, and the step window ends when every item pending or held at its start has reached the
outputs. Votes are counted only while the
controller owns the bus. The counters and pending items are cleared by the controller's reset, by turning their
loop off, by the start of a frequency change and by a change of the active set point, because they belong to the
old set point's codes. The held marks are cleared by the same events except turning a loop off, because a step
that the store has taken still has to reach the outputs. For the same reason they have no reset of their own and
keep their value through the unit's reset, which the store's codes survive. The set point that the loops compare
against follows ``ACTIVE_SP`` through that reset too, so its end is not taken for a change of set point.

Every move that the store reports (an applied step or a re-centring result) is multiplied by ``CODE_PS`` of the
active set point in a stage of its own and added to its loop's sum, saturated to the signed 16-bit range. The
sums keep running through a reset of the unit, because a move that the store reports then has already changed
its offset.

Registers
---------

The register block follows the controller's APB rules. The decode and the write rules are registered in the
setup cycle, also in reset, so an access phase in the first cycle after reset finds them. Read data is taken at
the end of the setup phase and cleared after the access phase, and ``pready`` is low in reset. A command write
gives one-cycle pulses in the next cycle. The code window holds one request to the store until its done, and
code writes through it are refused while a start, a tracking job, a window or a frequency change is running.
The error and event pulses of the sequencer, the eye finder and the tracker set ``IRQ_STATUS``.

Reset
-----

``trn_rst_n`` resets the control state of every unit and the registers. The store's RAM, active registers,
offsets, ``active_sp`` and cut-off flag keep their values, as do the tracker's drift state, the mux's owner queue
and the rank power state, which ``mc_rst_n`` resets, and so does the data of the expectation FIFO and of the
pipelines, whose valid bits are reset. A reset of the unit alone therefore leaves the PHY's codes and the
controller's traffic untouched. The owner register resets to the controller, and the mission path is
combinational, so the controller's groups pass through from the first cycle of the reset. Because the store's
data has no reset, software runs the default fill after power-up.

Pipelines
---------

========================== ====================================================================================
Stage                      Work
========================== ====================================================================================
comparator a               register the beat or sample with the head's expectation and expected data
comparator b               per-bit compare over the eight beats of a cycle, echo compare, sampled levels, MRR
                           data
comparator c               accumulate over the point (fail bits, echo, level tally), point result and MRR
                           result
eye finder, run trackers   update of every bit's runs at each point
eye finder a               width, centre and pass of each bit at the end of a code sweep
eye finder b               narrowest width of each lane, a tree of pairs
eye finder c               Vref choice per group, results of the winning Vref kept
eye finder d               load of the writer's slots, then one code write per cycle
tracker divider            M = ``OSC_PS`` x 8 / count, one quotient bit a cycle, one die at a time
tracker compare            distances of M to D and to the candidate
tracker decide             limit rule, new D, candidate
offset 1                   drift since the reference (store and tracker alike)
offset 2                   partial products of the scale and the low and high halves of the drift
offset 3                   sum of the partial products
offset 4                   round half up, saturate to the offset range
tracker threshold          new write offset against the one in use, pending item
drift sum 1                move times ``CODE_PS`` of the active set point
drift sum 2                saturating add to the loop's sum
store tracked codes        trained code plus offset, clamped, from the registered codes and offsets
store read                 RAM read of the word of a code write to another set point
store merge                merge of the changed bytes and RAM write
re-centring range 1        rd_dqs + rd_dq of every bit of the rank, maximum per lane
re-centring range 2        maximum and minimum over both channels and lanes
re-centring range 3        widen by ``RECENTER_SPAN`` and clamp to the code range
========================== ====================================================================================

The multiplies and the width compares have stages of their own because a 16 x 16 multiply alone takes most of
the cycle at the slow corner, and the offset's 16 x 17 multiply is split over two. The runner waits four cycles after selecting the rank before it reads the
re-centring range.

Budgets
-------

``make test`` runs the tests below, and each prints its figure on a line of its own, named in the table. The
numbers are read from those lines and are not repeated here.

========================== ======================================= ============================================
Budget                     Limit                                   Measured by
========================== ======================================= ============================================
mission path               no added cycle on any group             every ``trn_*`` test of the unit's bench
                                                                   (``mission path:`` summary line) and every
                                                                   ``sys_*`` test (``mission_added_cycles``)
tracking round ownership   ``GUARD`` + ``OSC_RUN`` + ``T_OSCO`` +  ``trn_round_budgets`` at every set point, and
                           64 cycles, from the acknowledge to the  the rounds of ``trn_osc_drift*``,
                           fall of the request                     ``trn_two_dies`` and ``trn_guard_*``
                                                                   (``tracking window`` lines), and the
                                                                   ``sys_*`` tests (``osc_round_window_*``)
frequency change           128 cycles of the unit's own, the PLL   the ``sys_*`` tests
                           handshake left out                      (``fc_unit_cycles_*``). The unit's bench
                                                                   prints ``frequency change:`` lines without
                                                                   deciding on them.
training accuracy          with a code step of one, every eye      every trained rank of ``trn_bringup``,
                           code within one code of the channel     ``trn_train3_*``, ``trn_edges``, ``trn_vref``
                           model's centre for eyes of 8 codes or   and ``trn_random_delays``, and of
                           more, and every edge code within one    ``sys_bringup`` and ``sys_train3``. A code
                           code of the model's edge plus           outside the rule is an error of the test.
                           ``EDGE_OFFSET``
========================== ======================================= ============================================

The mission path holds no register, so its budget is met by construction and the tests confirm it. The round
releases the bus once the MR19 data of the last rank is in, and the arithmetic runs after the release, so the 64
cycles have to cover only the commands, gaps and read latency of the round. The release takes seven cycles
after the last MR19 data, one register stage each in the oscillator round, the runner, the job picker, the window
and the owner, and the margin left at set point 0 is 15 cycles.

A die's write codes take a round's new offset only after the window is released and the divider has reached
that die, up to about 300 cycles after OSC_STOP, and until then they carry the previous offset, which under
steady drift can differ by two codes from the offset for the new count. A testbench therefore compares codes
with a count only once the round's ROUND event has been raised and the offsets have been applied, and a
shorter or longer round only moves the rounds in time against a check made at a fixed time. In a frequency change the write-back takes at most 33
cycles of the store (none when no word is dirty), the load 33 and its offsets 28, and the rest of the unit's own
cycles are handshake states.

Timing
------

The unit is synthesized on its own, with the controller's clock of 1875 ps, the port budgets of the
controller design's Timing section and the same 150 ps reserve for placement and routing on top of the clock's
own uncertainty. Its ``mc_*`` inputs arrive 900 ps after the edge, its ``mc_*`` outputs leave the controller
900 ps before the next edge, its mission ``phy_*`` ports leave the PHY 450 ps, and the mission path in between
gets the unit's 525 ps. ``make synth-trn`` fails on any negative slack of the estimate, and on a clock that synthesis
could not reach. It gives 82,575 cells, 13,773 of them registers, and 11,295 um2 with the code-store macro,
and meets the clock with 3.1 ps beyond the reserve.

The table lists the ten latest paths of that estimate, with their slack beyond the reserve, as the synthesis run
of ``make synth-trn`` writes them to ``paths.txt``. The estimate lists at most four paths of each kind, and four
input-to-register and four register-to-register paths are among the ten, so a later path of either kind could
be missing.

=== ================================================ ============================================ ==========
No. From                                             To                                           Slack (ps)
=== ================================================ ============================================ ==========
1   ``mc_phyupd_ack``                                command engine, LFSR (ch0)                   3.1
2   ``mc_phyupd_ack``                                command engine, LFSR (ch0)                   3.1
3   ``mc_phyupd_ack``                                command engine, LFSR (ch0)                   3.3
4   ``mc_phyupd_ack``                                command engine, LFSR (ch0)                   5.6
5   tracker, move report                             tracker, drift-sum product                   17.4
6   code store, offset difference                    code store, offset product                   20.3
7   sequencer, rank under training                   re-centring range, lane maximum              20.6
8   sequencer, rank under training                   re-centring range, lane maximum              21.9
9   ``trn_rst_n``                                    ``irq``                                      22.0
10  ``trn_rst_n``                                    ``prdata[17]``                               32.5
=== ================================================ ============================================ ==========

The paths from ``mc_phyupd_ack`` pass the window's acknowledge check into the engines' first command, which must
see a withdrawal in the cycle in which the acknowledge falls. The paths from ``trn_rst_n`` are the reset gating
of the APB outputs that the specification requires in every cycle of the reset. The mission path takes
about 112 ps of the unit's 525 ps, port buffers included, and the rest is kept for the hold buffers that layout
adds there.

In layout, the ports are timed against a virtual clock that follows the unit's clock tree, and every path
from an input port to an output port (the mission path, and the resets to the outputs that they gate) is
timed without clock latency, by the exception of the controller design's Port budgets section.
