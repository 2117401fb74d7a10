Test plan
=========

The block is tested at the top level by a directed and random SystemVerilog testbench, with AXI and APB
bus-functional models, a behavioral PHY model and one behavioral LPDDR4 device model per channel. A
transaction-level reference model, written from the interface specification, supplies the expected data and
responses. An independent timing monitor watches the PHY command outputs. The hardest units (command queue
and scheduler) have testbenches of their own. Every test runs with assertions on and a cycle watchdog, and
ends with a line ``TEST name PASSED`` or an error.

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
                                                 data cycles over cycles, refresh excluded
================================================ ============================================ =============

Each measured figure is printed by its test as ``FIGURE name value limit PASS|FAIL``, and the README gives it
with the make target that measured it.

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

Known issues
------------

The known-issues list of the project is ``dv/tests/known_issues.txt`` (tests that fail, with their
reasons) together with the list in the README.
