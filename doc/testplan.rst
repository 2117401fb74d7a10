Test plan
=========

The block is tested at the top level by a directed and random SystemVerilog testbench, with AXI and APB
bus-functional models, a behavioral PHY model and one behavioral LPDDR4 device model per channel. A
transaction-level reference model, written from the interface specification, supplies the expected data and
responses. An independent timing monitor watches the PHY command outputs. Each device model also counts the
refresh intervals that each of its dies is owed, by its own clock and MR4 rate, and fails the test when more
than eight are owed (``refresh_owed``). The hardest units (command queue and scheduler) have testbenches of
their own. Every test runs with assertions on and a cycle watchdog, and ends with a line ``TEST name PASSED``
or an error.

Timing profile
--------------

Every target is measured on this profile. Set point 0 is LPDDR4-4266 with a 533 MHz controller clock
(1.875 ns). Set points 1 and 2 run at 2133 and 1066 MT/s (3.75 ns and 7.5 ns) and hold the same nanosecond
values in cycles of their own clock, rounded up with a minimum of one. ``ccd`` and ``ccdmw`` count DRAM clocks
and keep their cycle values, refresh intervals are rounded down, and the PHY latencies are chosen per set
point. The values are controller cycles.

=========== ===== ===== ===== ==========
Field       SP0   SP1   SP2   ns at SP0
=========== ===== ===== ===== ==========
rcd         10    5     3     18.75
rp_pb       10    5     3     18.75
rp_ab       12    6     3     22.5
ras         23    12    6     43.1
rc          33    17    9     61.9
rrd         4     2     1     7.5
faw         22    11    6     41.3
rtp         4     2     1     7.5
wtp         16    8     4     30.0
wtr         14    7     4     26.3
rtw         10    5     3     18.8
ccd         2     2     2     3.75
ccdmw       8     8     8     15.0
rtrs        3     2     1     5.6
pbr2pbr     48    24    12    90.0
pbr2act     4     2     1     7.5
xp          4     2     1     7.5
cke         4     2     1     7.5
mrr         4     2     1     7.5
mrw         5     3     2     9.4
rfc_ab      150   75    38    281.3
rfc_pb      75    38    19    140.6
xsr         154   77    39    288.8
zqcal       534   267   134   1001.3
zqlat       16    8     4     30.0
rddata_en   8     4     2
wrlat       5     3     2
rdlat       4     3     2
refi        2082  1041  520   3903.8
refi_pb     260   130   65    487.5
derate      1     1     1     each adder
=========== ===== ===== ===== ==========

Targets
-------

================================================ ============================================ =============
Target                                           How it is measured                           Limit
================================================ ============================================ =============
AXI AR to ACT                                    cycles from the AR handshake to the ACT on   4
                                                 the PHY, idle controller, precharged bank
PHY read data to R                               cycles from ``phy_rddata_valid`` to the      3
                                                 first ``s_axi_rvalid`` of that data
high-priority read latency                       AR handshake to last R beat, against the     unloaded +
                                                 same read on an idle controller, per-bank    tRC + tRFCpb
                                                 refresh, worst best-effort loads             + 16
frequency switch blackout                        QUIESCE request to the first traffic         script + 64
                                                 command after RELEASE
data-bus use                                     2 KB sequential reads from all three ports,  85 %
                                                 data cycles over the window, refresh
                                                 excluded (see `Data-bus use`_)
================================================ ============================================ =============

Each measured figure is printed by its test as ``FIGURE name value limit PASS|FAIL``, and the README gives it
with the make target that measured it.

Data-bus use
------------

The test ``bandwidth_stream`` measures the data bus on 2 KB sequential reads at set point 0 in the reset modes
(x16, one rank, all-bank refresh). Each port streams through a 128 KB region of its own, which is first
written with full 2 KB bursts. The regions start two banks and 32 rows apart, so the ports mostly work
on different banks. The stream starts once ``Q_STATUS`` shows the write queues empty, so no write
turn falls in it. Each port is then given all of its reads at once (64 by default, ``+READS``) and takes R
without delay, so it keeps 32 reads outstanding and the queues stay full.

The window of a channel runs from the first to the last cycle of the stream in which ``phy_rddata_valid`` of
that channel is high. Every REFab or REFpb issued on the channel blocks the cycles from its issue to the end of
its tRFCab or tRFCpb, and the blocked cycles inside the window are counted once each. Data-bus use is the
number of read-data cycles outside the blocked cycles over the window less the blocked cycles. It is printed
for each channel (``data_bus_stream_ch0_pct``, ``data_bus_stream_ch1_pct``) and for both together
(``data_bus_stream_pct``), and each must reach 85 %. The same three figures with the blocked cycles left in are
printed with ``_refresh_in`` in their names for comparison and do not decide the test.

Note that a stream of 64 reads per port lasts about six refresh intervals, and the scheduler postpones
refresh under load, so most of its refresh falls after the window. The figures with refresh left in are
therefore higher than on a long stream. The second row of the test, with 256 reads per port, runs long enough
to pay postponed refresh inside the window.

The older test ``bandwidth`` counts the cycles between the first and the last read data of a shorter run and
is kept as it is.

Random regression
-----------------

The test ``regress`` runs one mode combination per run: the home set point (0, 1 or 2), x16 or byte-mode dies,
one or two ranks, and all-bank or per-bank refresh. The plusargs ``+SP``, ``+BYTE``, ``+RANKS`` and
``+PERBANK`` choose the combination, and the seed chooses whatever they leave open. With two ranks the rank is
taken from address bit 15. After initialization the test writes a 128 KB region with 2 KB bursts, measures the
unloaded latency of a one-chunk high-priority read at every set point, switches to the home set point and
turns on MR4 polling every 128 cycles.

Three processes then run together until ``+COUNT`` best-effort transactions (2,000 by default) have been
sent:

* Best-effort traffic from all three ports: reads and writes of every burst kind, size and alignment, up to
  16 beats long and one in eight up to 128, with QoS below 8 and read IDs 0 to 11. One burst in twenty is an
  error burst (FIXED, the reserved burst type, a size above 16 bytes, a WRAP of three beats or an address
  above the capacity).
* High-priority reads from one port, one at a time, with QoS 15 and IDs 12 to 15. Four in five are
  one-chunk probes, and the others are bursts of any kind, one in ten of them FIXED.
* Events, one every 300 to 1,500 cycles: a switch to another set point from the request port or from
  ``SEQ_CTRL.FC_REQ``, a self-refresh request held for 200 to 2,000 cycles with traffic queued, register
  writes under traffic, an idle gap of 200 to 2,000 cycles for power-down and idle self-refresh, or new
  pacing.

The register writes go to ``SCHED0``, ``SCHED1`` (``QOS_THR`` from 8 to 15, so the classes above stay as they
are), ``REF``, ``PWR`` and ``IRQ_ENABLE`` and are read back. Writes to the active timing bank and to an inactive
bank without ``CFG_HOLD`` must get PSLVERR and leave the bank unchanged. The pacing sets the R, B and W valid or
ready rate of each port to 100, 80, 50 or 20 % and the limit of outstanding transactions to 8 to 64. The port
of the high-priority reads always takes R at once, and the pacing changes only while no high-priority read is
in flight, because a slow R on its own port would count against the controller.

MR4 polling is turned on after the prefill. The test ``regress_write_stream`` runs the prefill with polling
already on (every 128 cycles), so that 64 full 2 KB writes from all three ports arrive back to back while polls
are due, in the mode its plusargs choose. The device model must then see no more than eight refreshes
postponed.

The reference model checks every response and every read byte, and the timing monitor and the device models
check every command. At the end the sequencer must not be halted, the active set point must be the expected
one and SEQ_FAULT must be clear. REF_OVERDUE is not checked, because a write that lowers ``POSTPONE_MAX`` below
the debt raises it as specified.

Twenty-four rows of ``dv/tests/list.txt`` run every combination, 2,000 transactions each, two rows run
``regress_write_stream`` in per-bank refresh mode, and two rows run ``regress_hp_all_bank`` and
``regress_hp_all_bank_refab`` (see `High-priority bound`_). One more row runs seed 12 of ``make regress``
(``regress`` 12, per-bank refresh with the bound decided). ``make regress`` runs seeds 1 to 200 (``SEEDS``)
outside CI, ``JOBS`` at a time, and prints one line with the number of seeds that passed and the seeds that
failed. Seed *n* runs combination *n* mod 24, so every combination gets eight or nine seeds. Its logs are in
``build/regress``. MR4 rate changes, PHY and controller updates and resets are left to their directed tests.

High-priority bound
~~~~~~~~~~~~~~~~~~~

Each probe is compared against the bound of the set point at which it was accepted, its unloaded latency plus
tRC, tRFCpb and 16 cycles of that set point's bank. The worst probe per set point is printed as
``regress_hp_latency_spN``, with ``_all_bank`` added to the name in all-bank refresh mode.

High-priority reads and switches run together in every mode. A probe is left out of the figure in the cases
that the specification excludes:

* It overlaps a switch window. The window opens when the testbench raises ``fc_req_valid`` or starts the APB
  write of ``SEQ_CTRL.FC_REQ``, so it covers the wait for dispatch, in which refresh debt is paid down with
  forced refresh. It closes at the later of the response on ``fc_rsp_valid`` and the first traffic command
  (ACT, RD, WR or MWR on either channel) after the switch's frequency-change handshake, which is where the
  blackout ends. A switch that aborts before its handshake closes its window at the first traffic command
  from the response on, because RELEASE cannot be seen at the ports.
* A self-refresh request overlaps it, or an SRX falls before its end and less than tXSR + 8 tpbR2pbR +
  tRFCab + tRFCpb before its start.

A self-refresh request waits until no probe is in flight, and no probe is sent until 1,000 cycles after the
request is cleared, because a rank held in self-refresh stops its reads. The numbers of probes left out for
switches and for self-refresh are printed at the end.

The figure decides the test in per-bank refresh mode, for which the specification states the bound, and in
all-bank mode when the checker is turned on with ``+HP_BOUND``. The ``regress`` rows in all-bank mode print it
without deciding. The test ``regress_hp_all_bank`` runs the same stimulus in all-bank refresh mode with the
figure deciding against the same limit, because the requirement asks for the bound under any best-effort
load. Its row runs the combination and seed of ``make regress`` seed 27 (set point 0, byte mode, one rank).

In all-bank mode every run also prints the worst probe against the all-bank bound of the specification, its
unloaded latency plus tRC, tRFCab and 16 cycles, as ``regress_hp_latency_spN_all_bank_refab``. The test
``regress_hp_all_bank_refab`` runs the stimulus of ``regress_hp_all_bank`` with that figure deciding, and its
row has the same seed and plusargs. Its list of probes past the bound is taken against the all-bank bound.

For every probe past its bound the test prints a line with its channel, rank and bank, a cause and the
commands of its channel from tRFCab before its AR handshake to its last R beat. ACT, PRE and CAS commands are
listed only for the probe's bank from the handshake on, and counted for its rank. The causes are these, and a
probe can have several:

====================== =================================================================================
Cause                  Commands seen
====================== =================================================================================
refab_at_arrival       a REFab of the probe's rank running at its AR handshake
refab_after_arrival    one REFab of the probe's rank issued after the handshake
refab_more_than_one    more than one REFab of the probe's rank, running or issued
refab_other_rank       a REFab of the other rank issued after the handshake
refpb, preab           a REFpb or PREab of the probe's rank issued after the handshake
mr4_mrr                an MRR of MR4 to the probe's rank issued after the handshake
pdx, srx               a power-down or self-refresh exit of the probe's rank after the handshake
no_refresh_or_mrr      none of the above
====================== =================================================================================

Rule checks
-----------

The rows below each hold one rule of the interface specification against the input that shows it. The rows
that measure high-priority latency (``hp_2k_bank_conflict``, ``hp_2k_rows_refresh`` and its variants below,
and ``hp_2k_two_channel_refresh``) take the unloaded latency as the best of three runs of the same read on the
idle controller and decide on the bound of `High-priority bound`_.

================================== ===========================================================================
Test                               Content
================================== ===========================================================================
``hp_2k_bank_conflict``            per-bank refresh, one rank, every port keeping 24 one-chunk best-effort
                                   reads and writes open to other rows of bank 3 on both channels, and 40
                                   2 KB high-priority reads of one row of bank 3 from port 1, one at a time
                                   (``hp_2k_bank_conflict_latency``)
``hp_long_read``                   per-bank refresh, the three ports keeping up to 64 best-effort reads and
                                   writes of up to 16 beats open, ports 1 and 2 taking R 60 % of the time,
                                   and eight 2 KB high-priority reads from port 0 at random addresses, 10 to
                                   80 cycles apart (``hp_long_read_latency``)
``hp_long_read_conflict``          per-bank refresh, every port keeping 24 one-chunk best-effort reads and
                                   writes open to rows 1 to 8 of bank 3, and 40 2 KB high-priority reads of
                                   row 0 of bank 3 from port 1, one at a time
                                   (``hp_long_read_conflict_latency``). A read past the bound prints the
                                   bank's commands during it.
``hp_long_read_hits``              as ``hp_long_read_conflict``, with half of the best-effort accesses to the
                                   high-priority reads' row (``hp_long_read_hits_latency``)
``phyupd_request_falls``           the PHY-update request dropped 1 to 6 cycles before the acknowledge of an
                                   idle controller would rise, and at random points under traffic. The
                                   acknowledge must not rise after a cycle with the request low.
``refresh_interval_after_switch``  all-bank refresh of idle ranks at MR4 scale x1, switches between every
                                   pair of set points. The first expiry after the swap-marked MR13 must come
                                   ``refi`` of the new set point later, counted from ``REF_STATUS`` debt and
                                   the REFab commands.
``postpone_low``                   ``POSTPONE_MAX`` of 0 and of 1, traffic and two switches
``two_ranks_off``                  two idle ranks in per-bank mode, ``TWO_RANKS`` cleared 1 to 12 cycles
                                   before the next REFpb of rank 1 is due, then traffic to rank 0
``reset_owed_reads``               a two-cycle reset with 30 reads open while the PHY, which keeps its own
                                   reset, returns the beats it owes, then initialization and data checked
``q_status_counts``                traffic off, six high-priority reads queued on channel 1 and three writes
                                   on channel 0, ``Q_STATUS`` read against its field layout
``hp_same_id_older``               per-bank refresh, R always taken. Port 0 reads one beat of bank 1 row
                                   0x200 with ID 3 as best effort, port 1 one beat of row 0x40 in the same
                                   cycle, and port 0 2 KB of row 0x40 with ID 3 and ``arqos`` 15 in the next
                                   cycle. Eight more rounds follow on banks 0 to 7 with their rows written,
                                   on both channels, with one to four cycles between the two reads of the
                                   ID. Each read must complete within 4,000 cycles of its handshake, the
                                   2 KB read after the older one.
``hp_same_id_slots``               as ``hp_same_id_older``, with the older read waiting for a best-effort
                                   reorder slot: one-chunk reads of port 0 to other rows of the bank, one
                                   per best-effort slot of the channel (IDs 0 to 9, or 0 and 1 at the
                                   reduced sizes), go ahead of it, and the two reads take the next ID
``hp_same_id_random``              per-bank refresh, R always taken, every port keeping up to 12
                                   transactions open over eight written rows of banks 0 and 1: best-effort
                                   reads and writes of up to 16 beats and high-priority reads of up to
                                   2 KB, all with IDs 0 to 3, 600 per port (``+COUNT``). Every transaction
                                   must complete exactly once, in per-ID order and with the written data,
                                   and none may stay open for 20,000 cycles.
``hp_rready_held``                 port 0 holds ``rready`` low through its own 2 KB high-priority read of
                                   a row of a bank, and 32 cycles after its handshake port 1 makes four
                                   one-chunk best-effort reads of four other rows of that bank. Each must
                                   complete within 2 x ``AGE_CAP`` of its handshake (512 cycles at reset),
                                   while port 0 holds R for 8 x ``AGE_CAP`` from the 2 KB read's handshake.
                                   Past ``AGE_CAP`` the four reads go ahead of row hits, and their four row
                                   cycles, one per-bank refresh and their data fit well within one more
                                   ``AGE_CAP``. Two rounds, on banks 2 and 5.
``hp_marks_slot_cycle``            per-bank refresh, rows written, then with ``TRAFFIC_EN`` clear port 0
                                   queues a one-chunk best-effort read of bank 1 row 0x200 with ID 7, one
                                   one-chunk read of ID 7 per best-effort reorder slot to rows 0 to 9 of
                                   bank 2 on channel 1, 24 beats of bank 2 row 0x10 with ID 7 and ``arqos``
                                   15 from channel 1, and 2 KB of bank 1 row 0x40 with ID 3 and ``arqos``
                                   15. Once ``TRAFFIC_EN`` is set every read must complete within 4,000
                                   cycles of its handshake, in per-ID order.
``hp_marks_younger_slots``         as ``hp_marks_slot_cycle``, with port 1 keeping bank 1 busy with two 2 KB
                                   high-priority reads, and on port 0 a three-chunk high-priority read of
                                   ID 3 on bank 3 followed at once by the 2 KB read of ID 3 on bank 1 and a
                                   24-beat high-priority read of ID 7 on bank 2, so that the younger ID 7
                                   read, given no banks, is split before the 2 KB read. Every read must
                                   complete within 4,000 cycles of its handshake, in per-ID order.
``hp_stream_age_cap``              per-bank refresh, port 0 sends 24 2 KB high-priority reads of bank 1 row
                                   0x40 at once, and 30 cycles later port 1 reads one chunk of row 0x200.
                                   That read must complete within 2 x ``AGE_CAP`` of its handshake, as in
                                   ``hp_rready_held``, because past ``AGE_CAP`` it goes ahead of the stream
                                   after the 16 high-priority CAS of an age escape.
``hp_rready_blip``                 per-bank refresh, rows written. Port 1 reads 2 KB of a row of bank 3 at
                                   high priority and stalls R for exactly one cycle at its first, 65th or last
                                   beat, with four one-chunk best-effort reads of other rows of the bank from
                                   ports 0 and 2, which must complete within 2 x ``AGE_CAP`` of their
                                   handshakes. The same stall is then repeated while ports 0 and 2 keep 16
                                   one-chunk reads and writes each open to other rows of the bank, and three
                                   more reads of the row follow, which must keep the bank and meet the bound
                                   (``hp_rready_blip_latency``): a clean one, one with ``rready`` low only
                                   before its first beat, and one during which port 0 stalls a beat of its
                                   own.
``hp_two_port_stall``              per-bank refresh. Ports 0 and 1 read 2 KB of two rows of one bank at high
                                   priority in the same cycle, and port 1 holds ``rready`` low for 8 x
                                   ``AGE_CAP`` from its handshake. Four one-chunk reads and two 16-beat writes
                                   of other rows of the bank from port 2 must each complete within 2 x
                                   ``AGE_CAP`` of their handshakes while R is held. Two rounds, on banks 5 and
                                   6, then the traffic of ``hp_same_id_random`` (200 per port) with every port
                                   taking R at a rate of 70 to 100 % that changes every 50 to 300 cycles.
``hp_same_id_hp_none``             per-bank refresh, R always taken. Port 0 reads one beat of a bank with ID
                                   12 as best effort, then with ``arqos`` 15 a read of ID 12 of the next bank,
                                   2 KB of another row of the first bank with ID 12 and 2 KB of a third row
                                   with ID 13, one to four cycles apart, so that each high-priority read is
                                   given no banks. Port 1 reads one beat of each of the two 2 KB rows as best
                                   effort in the same cycle. Eight rounds over banks 0 to 7 on both channels,
                                   the middle read one chunk in the first four and 2 KB in the others, and the
                                   odd rounds with the best-effort slots filled first as in
                                   ``hp_same_id_slots``. Each read must complete within 4,000 cycles of its
                                   handshake, in per-ID order.
``hp_marks_writes``                per-bank refresh. Ports 1 and 2 keep one-chunk best-effort reads of one row
                                   of bank 6 open, and port 2 writes other rows of the bank. Port 0 writes a
                                   chunk of another row with half its strobes, and once its B is in reads 2 KB
                                   of that row at high priority (six chunk positions), then the chunk alone
                                   and two written chunks (four positions each). Each read must return the
                                   written bytes within 4,000 cycles. Port 1 then keeps two 2 KB high-priority
                                   reads of bank 6 open back to back while port 2 keeps 16 16-beat writes of
                                   other rows of the bank open, and 16 one-chunk writes of bank 1 from port 0,
                                   100 cycles apart, must each get their B within 2 x ``AGE_CAP`` of their
                                   handshakes.
``hp_marks_switch``                per-bank refresh. Port 1 reads 2 KB of bank 2 at high priority, one read at
                                   a time and 50 to 150 cycles apart, while ports 0 and 2 keep eight one-chunk
                                   best-effort reads and writes each open to other rows of the bank. Twenty
                                   cycles after the handshake of a high-priority read, switches go to set
                                   points 1, 0, 2 and 0, alternately from ``SEQ_CTRL.FC_REQ`` and the request
                                   port, and after each switch ``SR_REQ`` of rank 0 is set for 400 cycles. No
                                   switch may abort, and every transaction must complete within 6,000 cycles
                                   of its handshake.
``hp_2k_rows_refresh``             per-bank refresh, every port keeping 24 one-chunk best-effort reads and
                                   writes with IDs 0 to 11 open to random rows of bank 3 other than 0x40 to
                                   0x47, and 80 2 KB high-priority reads (``+COUNT``) from port 1 of rows
                                   0x40 to 0x47 in turn, with IDs 12 to 15, one at a time and 200 to 400
                                   cycles apart (``hp_2k_rows_refresh_latency``). Seeds 1 to 8 at each
                                   size, with 14, 27, 33, 38, 55, 77 and 85 at full size and 9, 12, 26, 42
                                   and 81 at the reduced sizes.
``hp_2k_rows_refresh_hot``         as ``hp_2k_rows_refresh``, with the devices reporting MR4 code 5
                                   (``+MR4_CODE``), which the reset table scales to a quarter of the
                                   refresh interval, polled every 64 cycles from after the unloaded read
                                   (``hp_2k_rows_refresh_mr4_5_latency``). Seeds 1 to 4 at full size and
                                   1 and 2 at the reduced sizes.
``hp_2k_mr4_rise``                 as ``hp_2k_rows_refresh`` with 40 reads (``+COUNT``) and MR4 polled
                                   every 64 cycles. The devices report code 3 (x1) between reads and code
                                   5 (x0.25) from 0 to 63 cycles after each read's handshake, so the MR4
                                   result that shortens the refresh interval arrives while the read is
                                   open (``hp_2k_mr4_rise_latency``). At least half of the reads must see
                                   an MRR of MR4 after the change and before their last beat. Seeds 1 to 8
                                   at full size and 1 to 4 at the reduced sizes.
``hp_2k_hot_sp1``                  as ``hp_2k_rows_refresh_hot`` at set point 1, switched to before the
                                   unloaded reads, against the bound of set point 1
                                   (``hp_2k_hot_sp1_mr4_5_latency``). Seeds 1 and 2 at full size and 1 at
                                   the reduced sizes.
``hp_2k_hot_sp2``                  as ``hp_2k_hot_sp1`` at set point 2 (``hp_2k_hot_sp2_mr4_5_latency``)
``hp_2k_warm_sp1``                 as ``hp_2k_hot_sp1`` with MR4 code 4, which the reset table scales to
                                   half the refresh interval (``hp_2k_warm_sp1_mr4_4_latency``)
``hp_2k_warm_sp2``                 as ``hp_2k_warm_sp1`` at set point 2 (``hp_2k_warm_sp2_mr4_4_latency``)
``hp_2k_two_channel_refresh``      per-bank refresh. Channel 0 keeps bank 3 busy with one-chunk
                                   best-effort reads of other rows, so bank 3 is the last of its rounds.
                                   Channel 1 enters self-refresh on ``SR_IDLE`` and is woken 200 cycles
                                   after a rise of channel 0's debt to 1 that stays unpaid, by one-chunk
                                   best-effort reads of bank 3 row 0x40. Four 2 KB high-priority reads of
                                   that row from port 1 are then each sent while channel 0 owes 7 and 130
                                   to 190 cycles before channel 1's debt rises from 6 to 7, as
                                   ``REF_STATUS`` shows them, so that each channel forces a REFpb of bank 3
                                   during the read (``hp_2k_two_channel_refresh_latency``).
================================== ===========================================================================

A row whose arguments contain ``+SIZES=pnr`` runs the bench on a copy of the RTL with the reduced queue sizes
of the layout (``syn/pnr/sizes.sh``), and is reported as *name*\ ``@pnr``. ``dv/run_tests.sh`` makes the copy
once in ``build/sizes_pnr`` before any row starts. ``hp_2k_bank_conflict``, ``hp_long_read_hits``,
``q_status_counts``, ``hp_same_id_older``, ``hp_same_id_slots``, ``hp_same_id_random``, ``hp_rready_held``,
``hp_marks_slot_cycle``, ``hp_marks_younger_slots``, ``hp_stream_age_cap``, ``hp_rready_blip``,
``hp_two_port_stall``, ``hp_same_id_hp_none``, ``hp_marks_writes``, ``hp_marks_switch``,
``hp_2k_rows_refresh``, ``hp_2k_rows_refresh_hot``, ``hp_2k_mr4_rise``, ``hp_2k_hot_sp1``, ``hp_2k_hot_sp2``,
``hp_2k_warm_sp1``, ``hp_2k_warm_sp2`` and ``hp_2k_two_channel_refresh`` run at both sizes. ``ONLY``, a
regular expression on the row names, limits a run to some rows, for example
``ONLY='hp_2k_bank_conflict(@pnr)?'``.

Cover points
------------

* every AXI burst kind, size and length class on every port, both classes, every ID
* reads forwarded from full writes, reads waiting on partial writes, WAR and WAW waits, same-cycle entry
* every command code on each channel, both ranks, byte mode
* read/write turn by high watermark, by empty queue and by a high-priority read
* each timing field limiting a command at least once
* refresh: postpone to the limit, pull-in, per-bank round, forced refresh, MR4 code change, derate on and off
* power-down entry and exit, self-refresh entry at non-zero debt and exit
* switch to each set point from each other, abort by timeout, fault after the swap
* every PSLVERR case (unaligned address and refused ``UC_DATA`` read included), every interrupt raised and
  cleared
* every SLVERR and DECERR case, both at once, and an INCR burst that crosses a 4 KB boundary
* a read entering in the cycle in which a write of its chunk issues, several reads forwarded from one write,
  a superseded write issuing after the write that superseded it entered
* every response case of a frequency change, from the request port and from ``SEQ_CTRL.FC_REQ``
* every illegal-instruction case, several events pending at once, a second ``START`` or ``FC_REQ`` merged
* a POLL on an MRR source before and after the script's own MRR, a PHY-update acknowledge with the request
  already low
* timing banks at their limits: ``rddata_en`` + ``rdlat`` = 30, ``wrlat`` and ``rddata_en`` of 0 and 1,
  ``ccd`` = 2
* a REFab in per-bank mode at debt below eight, debt outside -8 to +7, a forced MR4 poll, refresh postponed
  in power-down until the limit
* ``SR_REQ`` set with requests queued, and self-refresh exit in the middle of a per-bank round

Corner cases
------------

* a switch request arrives at the maximum refresh debt, in all-bank and per-bank mode
* MR4 derating rises during a switch
* a same-address write then read is queued during quiesce
* a PHY handshake times out, forcing a clean abort to the old set point
* reset arrives under traffic, and a transfer is offered in the first cycle after reset
* a switch faults with the buses kept while another switch request waits, and a recovery script runs
* ``TRAFFIC_EN`` is cleared to rewrite the active timing bank while refresh and polling go on
* the cases of the design review table

Training unit
-------------

The training unit has a top-level testbench of its own (``dv/trn_tb``). It contains an APB bus-functional
model, a controller-side model that sends traffic, serves the PHY-update and frequency-change handshakes and
checks every read, the PHY channel model and one device model per channel (see the Queue models document,
section Training models). Expected codes come from the channel model's true eye centres and edges and from a reference
model written from the training unit interface specification, never from the design. The system testbench
(``dv/sys_tb``) runs the controller and the unit together with the same models, the controller's reference
model and its boot image. The command engine with its comparator, the eye finder, the code store, the mux, the
tracker and the registers have unit testbenches. The unit's bench binds every checker of ``rtl/fly_trn_chk.f``,
each unit testbench the checker of its unit, and the system bench the controller's checkers only. ``make test``
runs the rows of ``dv/trn_tb/list.txt``, which holds the unit's bench, unit testbench and model rows, and of
``dv/sys_tb/list.txt``.

Tests
~~~~~

============================================ ===================================================================
Test                                         Content
============================================ ===================================================================
``trn_bringup``, ``trn_powerup``             default fill, first frequency change and every step of set point 0,
                                             the trained codes against the truth and the reference, at the ports
                                             too
``trn_train3_*``                             the three set points, CBT of each before the switch to it and the
                                             other steps after it, in four rows with one or two ranks of x16 or
                                             byte-mode dies
``trn_vref``                                 Vref sweeps of every step that has one, the chosen Vref against the
                                             reference and the model's best
``trn_edges``                                write leveling and gate training with several clock periods in the
                                             sweep, at every phase against the sweep start
``trn_apb_regs``                             register map, reset values, reserved bits, refused and unmapped
                                             accesses
``trn_err_eye``, ``trn_err_edge``            a closed eye on one read and one write bit, a sweep without an edge
                                             on a lane of each edge step
``trn_err_timeout``                          read data and samples that never return, after which the step
                                             stops, writes nothing and ends the start
``trn_err_deadline``                         a training window cut by its deadline, drained and released, with
                                             nothing written by the cut step
``trn_err_trk_deadline``                     a tracking window cut by its deadline, which writes no result
``trn_cbt_cut``                              CBT of the active set point and of set point 1, with and without a
                                             Vref sweep, cut at the first and the twelfth CS point by ABORT and
                                             in the CS sweep by a deadline programmed before the start: every
                                             stored code of the rank unchanged, word 7 included
``trn_err_start``, ``trn_abort``             refused starts run nothing, and an abort ends a start at a point
                                             boundary with no error
``trn_cbt_cs_cut``                           CBT of the active set point and of set point 1, with and without a
                                             Vref sweep, cut at a random CS point by an abort and by a deadline,
                                             which leaves ca, cs and vref_ca unchanged
``trn_result_cut``                           RDEYE with a Vref sweep on both channels, and CBT of the active set
                                             point and of set point 1, cut by a deadline at every cycle around
                                             the eye finder's store writes and by a withdrawn acknowledge and
                                             ABORT across them: the stored codes and references of both channels
                                             are all unchanged or all the step's results
``trn_cut_status_abort``                     CBT of the active set point and of set point 1 with a Vref sweep on
                                             both channels, cut by ABORT at its last CA pattern, half way to the
                                             first CS pattern, after two CS patterns and before the last one,
                                             first with every eye open and then with channel 0's CA eye narrower
                                             than ``MIN_WIDTH``. The stored codes, ``EYE_WIDTH``, ``EYE_VREF``,
                                             ``LANE_ERR`` and the EYE error stay as a read eye left them before
                                             the start, non-zero and with the lane 1 bits of ``LANE_ERR`` set
``trn_cut_status_deadline``                  as ``trn_cut_status_abort``, cut by a deadline programmed before the
                                             start
``trn_cut_status_withdraw``                  as ``trn_cut_status_abort``, cut by a withdrawn acknowledge
``trn_cut_status_whole``                     the same starts uncut: the codes against the reference, ``EYE_WIDTH``
                                             the CS eye at the chosen VrefCA, ``EYE_VREF`` 0, and with the narrow
                                             CA eye the EYE error and ``LANE_ERR`` bit 0
``trn_err_apb_write``                        code-window writes refused while training runs, with reads going on
``trn_osc_rounds``                           the measured delays and write offsets of rounds, a delay beyond the
                                             limit confirmed by the next round, bad counts and clamping, one
                                             round at a time
``trn_osc_drift``, ``trn_osc_drift_byte``    write tracking under drift of tDQS2DQ alone, with traffic, x16 and
                                             byte mode
``trn_two_dies``                             two dies of different delays drifting together, each tracked in its
                                             own codes
``trn_round_budgets``                        oscillator rounds at every set point, both channels and ranks,
                                             against the ownership budget
``trn_osc_stop_first``                       the oscillator stop of the first round after a reset of the unit,
                                             inside and outside a round
``trn_dqsck_drift``                          read tracking under drift of tDQSCK alone, with traffic
``trn_read_windows``                         read tracking under long read bursts, so that steps wait for a gap
                                             and read-step windows are needed
``trn_recenter``, ``trn_recenter_span8``     a re-centring pass after a small move of the read eyes, with a wide
                                             span and with a span of 8, narrower than half the eye, whose cut
                                             runs are swept again
``trn_guard_*``                              a PHY-update script that pays a REFab, a PREab or both just before
                                             its acknowledge, with the device model checking the unit's first
                                             command
``trn_sr_round``                             a round while a rank is in self-refresh leaves it out, and its exit
                                             brings a round of its own
``trn_withdraw``                             the controller withdraws its acknowledge in a training window
``trn_withdraw_traffic``                     a read-eye start whose acknowledge is withdrawn 8 to 55 cycles after
                                             the unit's first command, with controller reads and writes on both
                                             channels after the window: no command or enable of the unit at the
                                             PHY after the first cycle with the acknowledge low other than the
                                             enables of its commands up to that cycle, the controller's group
                                             passed from the second cycle, and every controller read checked
``trn_fc_withdraw``                          a frequency change withdrawn at several points returns to the old
                                             set point
``trn_reset_traffic``                        a reset of the unit alone under traffic with tracking running, and
                                             an APB and a controller access in the first cycle after it
``trn_reset_window``                         resets of the unit in a window
``trn_reset_switch``                         resets of the unit at several points of a frequency change
``trn_reset_cbt``                            a reset of the unit in command-bus training of another set point
``trn_mc_reset``                             a reset of the controller in a window and under traffic
``trn_random_delays``                        backpressure and random delays on every handshake, with switches,
                                             rounds and traffic
``trn_idle_dqs2dq``                          every pair of set points: tDQS2DQ drifts by 100 ps, up on one die and
                                             down on the other, while the returning set point is idle, and its
                                             writes and reads are checked from the first access after the switch
``trn_idle_dqsck``                           every pair of set points: tDQSCK drifts with the read centres and
                                             the gate while the returning set point is idle, then its read DQS
                                             and gate codes and its first reads are checked
``trn_write_gap``                            back-to-back writes resumed at the release of a round whose offset
                                             passes the threshold, and a switch requested while an offset is
                                             pending, with the model's write-code rule on (T6)
``trn_gap_writes``                           a write every third cycle on both channels, rows kept open and each
                                             window acknowledged 4 cycles after its request, a 40 ps step of
                                             every die and a round, for ``GAP_TIMEOUT`` 8 to 90: every die's
                                             offset at the ports, under the writes, ``GAP_TIMEOUT`` + 600 cycles
                                             after the ROUND event
``trn_gap_reads``                            a read every third cycle with tDQSCK drifting one way, for
                                             ``GAP_TIMEOUT`` 8, 24, 41, 64 and 90: the read DQS and gate codes
                                             follow the model within three codes under the reads
``trn_gap_base``                             as ``trn_gap_writes``, then BASE with ``WIN_PER_STEP`` under the same
                                             writes, for ``GAP_TIMEOUT`` 8, 33 and 90: every die's d0 equal to
                                             the delay from its count and every wr_dq code back at its trained
                                             code, under the writes, ``GAP_TIMEOUT`` + 600 cycles after BUSY falls
``trn_osc_switch``, ``trn_osc_switch_far``   with no drift and every wr_dq code at 0x80, a round at set point 1
                                             followed 0 to 12 cycles after its window by a change to set point
                                             0, whose ``OSC_RUN`` is 533 (800 in the second row) against 256:
                                             each lane's code at the ports of both set points is 0x80 plus the
                                             offset of D before the round or of the round's own measurement,
                                             and no OSC_LIMIT is raised
``trn_sr_step``, ``trn_sr_step_narrow``      a step of tDQS2DQ beyond ``OSC_LIMIT`` during a long self-refresh,
                                             with the codes after the confirming round and writes throughout,
                                             their data checked (T7). The second row runs channel model seed
                                             3268017440, whose write eyes at the trained Vref are at their floor
                                             (14 to 18 codes), so a write to the stepped rank before the
                                             confirming round, whose codes lag the step, can lose its data
``trn_reset_reads``                          a reset of the unit with its reads in flight at set point 2 and
                                             controller reads issued as soon as the window ends (T8)
``trn_reset_sr``                             a reset of the unit while one rank is in self-refresh, and SRE and
                                             SRX issued while the unit is held in reset, followed by rounds (T9)
``trn_clamp``                                a write code driven past 255 and back, and votes held at a clamped
                                             read code followed by a switch (T10)
``trn_track_accuracy``                       the distance of the write codes after rounds and of the tracked codes
                                             after switches from the model's centres, printed for the README
``trn_base_ranks``                           a BASE step in a window held from earlier steps measures only the
                                             dies under training and leaves the other dies' counts
``sys_bringup``                              power-up, set point 0 trained in every step, traffic from all three
                                             ports
``sys_train3``                               three set points trained, their Vrefs placed in the switch scripts,
                                             switches between every pair idle and under traffic
``sys_drift``                                drift of tDQS2DQ, then tDQSCK, then both, under traffic with
                                             tracking
``sys_trn_reset``                            a reset of the unit alone under traffic, with an access on both
                                             buses in the first cycle after it
``sys_mc_reset``                             a reset of the controller alone while the unit tracks, then
                                             initialization again and traffic
``sys_random``                               random drift, traffic and switch times over three trained set
                                             points, seeds 1 to 3 with one rank of x16 dies, 4 and 7 with two
                                             ranks of x16 dies, 5 with one rank and 6 and 8 with two ranks of
                                             byte-mode dies
``sys_train3`` seeds 2 to 4                  the three set points trained with two ranks, byte mode, and both
``sys_wr_offset``                            writes streaming from all ports while rounds change the write offsets
                                             by one to four codes, some followed at once by a switch, with the
                                             data read back through the controller (T6)
============================================ ===================================================================

The unit testbench rows are these:

============================================ ===================================================================
Rows                                         Content
============================================ ===================================================================
``trn_regs``                                 register map and header offsets against the tables of the
                                             specification, code window against a store model with random delays
``trn_cmd_*``                                the command engine and comparator together, with operations,
                                             read-eye and write-eye points, samples, a full expectation FIFO,
                                             timeouts, reset, halts in mid-point and random operations
``trn_eye_*``                                the eye finder with single and equal runs, runs at the sweep end,
                                             minimum width, never passing, CA, CA results kept for the CS sweep,
                                             a CS sweep cut while it writes, an abort in the last two cycles of
                                             a kept CA sweep, edges early, missing and saturated, Vref choice,
                                             code step, read DQS split, abort before and while the results are
                                             written, reset and random steps, each against a reference function
``trn_store_*``                              the code store's fill, bursts of writes, random writers, window and
                                             trial codes against a byte image of the RAM and active registers,
                                             resets, offsets and clamps, references, read steps and moves, loads
                                             with their offsets, dirty write-back, and the hold of the tracked
                                             codes under bursts
``trn_mux_*``                                the mux with random traffic on both sides, windows and withdrawals
                                             against a reference owner, and resets of the unit and of the
                                             controller with beats in flight
``trk_osc_*``, ``trk_div``                   the divider against a reference, measured delays, bad counts, the
                                             limit with candidates, confirmation and the first measurement,
                                             threshold, untracked dies, x16 and byte mode, two dies, base rounds,
                                             clamping, aborts, steady drift, and a round whose arithmetic meets
                                             a frequency change
``trk_wr_*``, ``trk_fc_busy``                write offsets in write gaps and in step windows, an offset held off
                                             the outputs by unbroken writes, and pending work dropped and the
                                             drift state held during a frequency change
``trk_reset_held``                           a write offset and a read step held off the outputs by unbroken
                                             bursts through a reset of the unit alone, both on the outputs
                                             through the step window requested after the reset
``trk_step_clamp``, ``trk_moves``,           refused steps at a clamp, drift sums from the store's moves, and the
``trk_rank_reset``                           rank state through a reset of the unit
``trk_sr_*``, ``trk_sp_change``              rank state and requests after an exit, and a change of set point
                                             under pending steps
``trk_vote*``, ``trk_step_*``                vote loops, steps in gaps and in read-step windows, a step held off
                                             the outputs by unbroken reads, cut and withdrawn windows, votes
                                             during ownership
``trk_mc_reset``, ``trk_unit_reset``         resets of the controller and of the unit in mid-round and with
                                             steps pending
``trk_interval``, ``trk_requests``           the round interval and its restarts, requests merged into a round
``trk_random``                               random rounds, votes and windows
``trn_model_*``                              self-tests of the PHY channel model and the device model's training
                                             features
============================================ ===================================================================

Cover points
~~~~~~~~~~~~

The training unit's cover points are sampled by the covergroups of ``dv/trn_tb/trn_tb_cover.sv``, which is
placed in ``tb_trn_top`` and sees only the unit's ports and the register values that the testbench writes. It
takes the running step and rank from the ``STATUS`` reads of the tests, the errors and events from the
``IRQ_STATUS`` reads, the frequency-change phase from ``mc_init_start``, ``mc_init_complete`` and the PLL
handshake, and the oscillator counts from the first beat of the unit's MRRs of MR18 and MR19. A read-loop
step is a move of one code of ``phy_rd_dqs_code`` or ``phy_gate_code`` outside every window and frequency
change. The limit rule of the specification is applied to each finished round, so a candidate is seen as
confirmed by the next round or filtered by it.

* each training step at each set point, with one and two ranks, and with x16 and byte-mode dies
* edge and eye sweeps with and without ``VREF_EN``
* every error and event of ``IRQ_STATUS``
* every row of the tables of resets and withdrawals of the specification
* a switch between every pair of set points followed by an oscillator round or a re-centring pass, and each of
  the two after a switch
* read-loop steps up and down in the data loop and in the gate loop
* a write code clamped at the output and a read step dropped at a clamped code
* an ``OSC_LIMIT`` candidate confirmed by the next round, and one filtered by it

With ``+COVER_TRACE`` the monitor prints its event counts at the end of a test in the simulator of ``make
test``, which counts no bins. ``make coverage`` does not measure these items yet, nor the lines and branches of
the training unit: the unit's top-level testbench does not build under Verilator, whose inlining of the test
program's tasks runs out of memory, and the build of the system testbench alone takes longer than the whole
coverage run.

Budgets
~~~~~~~

=========================== ========================================== =========================================
Budget                      Limit                                      Measured by
=========================== ========================================== =========================================
mission path                no added cycle on any group                every ``trn_*`` row of the unit's bench
                                                                       (``mission path:`` line, any difference
                                                                       is an error) and every ``sys_*`` row
                                                                       (``mission_added_cycles``)
tracking round ownership    ``GUARD`` + ``OSC_RUN`` + ``T_OSCO`` + 64  ``trn_round_budgets``, ``trn_osc_drift``,
                            cycles from the acknowledge to the fall of ``trn_osc_drift_byte``, ``trn_two_dies``
                            the request                                and ``trn_guard_*`` (``tracking window``
                                                                       lines), every ``sys_*`` row with rounds
                                                                       (``osc_round_window_*``)
frequency change            128 cycles of the unit's own, the PLL      ``sys_bringup``, ``sys_train3``,
                            handshake left out                         ``sys_mc_reset`` and the other ``sys_*``
                                                                       rows with switches
                                                                       (``fc_unit_cycles_*``). The unit's bench
                                                                       prints ``frequency change:`` lines but
                                                                       does not decide on them.
training accuracy           with a code step of one, every eye code    every trained rank of ``trn_bringup``,
                            within one code of the channel model's     ``trn_train3_*``, ``trn_edges``,
                            centre (eyes of 8 codes or more), every    ``trn_vref``, ``trn_random_delays``,
                            edge code within one code of the model's   ``sys_bringup`` and ``sys_train3``
                            edge plus ``EDGE_OFFSET``
window end                  deadline + ``TIMEOUT`` + 32 cycles from    ``trn_err_deadline`` and
                            the acknowledge                            ``trn_err_trk_deadline`` (``window of``
                                                                       lines)
read step or write offset   applied within ``GAP_TIMEOUT`` or a step   ``trk_step_gap``, ``trk_step_window``,
                            window requested                           ``trk_step_held``, ``trk_wr_gap``,
                                                                       ``trk_wr_window``, ``trk_wr_held``,
                                                                       ``trk_reset_held``,
                                                                       ``trn_read_windows``, ``trn_gap_writes``,
                                                                       ``trn_gap_reads`` and ``trn_gap_base``
write tracking accuracy     ``OSC_THRESHOLD`` + 1 codes of the model's ``trn_track_accuracy``, ``trn_osc_drift*``
                            write-eye centre once a round's offsets    (exact against the reference), ``sys_*``
                            are applied                                (``write_accuracy_*``, ``tracking_rounds``)
tracking accuracy after a   write codes as above plus the drift since  ``trn_idle_dqs2dq``, ``trn_idle_dqsck``,
switch                      the last round, read DQS and gate codes    ``trn_track_accuracy`` (``accuracy:`` line),
                            one code plus one loop step of the set     ``sys_random`` and ``sys_wr_offset``
                            point where they last stepped              (``switch_write_*``, ``switch_accuracy_*``)
withdrawal                  owner back by the second cycle after the   ``trn_withdraw_traffic``
                            acknowledge falls
code window access          ``WIN_BUSY`` low within 256 cycles         not measured yet. The benches wait up to
                                                                       400 cycles.
=========================== ========================================== =========================================

``make test`` runs all of these, and the figures are read from the lines named in the table.

Known issues
------------

The known-issues list of the project is ``dv/tests/known_issues.txt`` (tests that fail, with their
reasons) together with the list in the README.
