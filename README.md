# Fernley-DMC

Fernley-DMC is a two-channel LPDDR4/LPDDR4X memory controller in SystemVerilog, 32 bits wide at up to
4266 MT/s, with three AXI4 ports, per-channel FR-FCFS schedulers, refresh and power management, and a
microcoded sequencer that runs initialization, mode-register and frequency-change scripts. It runs from one
533 MHz clock at a 1:4 PHY ratio and is written for ASAP7. The controller (`fly_top`) is release 1.0.

The repository also holds a second top level, the PHY's training and drift-tracking unit (`fly_trn_top`,
see [Training unit](#training-unit)). Its RTL, benches, proofs and mutants run in CI, and its layout, routed
netlist equivalence and gate-level run passed when they were last run, outside CI. It is not released yet, because its line, branch and cover-point
coverage is not measured (see [Known issues](#known-issues)).

```
            +--------------+   chunks    +-----------+    +--------------+    +---------+
 AXI p0 --->| front end x3 |--addr map-->| cmd queue |--->| scheduler    |--->| cmd mux |---> PHY cmd ch0/ch1
 AXI p1 --->|  AR/AW/W     |             | ch0, ch1  |    | ch0, ch1     |    +---------+
 AXI p2 --->|  R/B         |             +-----------+    | bank table   |         ^
            +--------------+                              | timing check |         |
              ^   |  W beats    +--------------+          +--------------+         |
              |   +------------>| write buffer |-------- wrdata align ----------------> PHY wrdata
              |                 +--------------+                ^                  |
              +---- R <-- reorder buffers <-- read return <----------------------------- PHY rddata
                                                  refresh/power ch0, ch1 -> scheduler   |
 APB -----> registers (3 timing banks, config, microcode port, status, irq)             |
            sequencer (1,024-word microcode RAM) --quiesce--> schedulers, --cmd---------+
                                                 --handshakes--> PHY (freq change, ctrlupd, phyupd)
```

## Features

- Three AXI4 slave ports, 128-bit data, 16 IDs, 32 outstanding reads of any class and 16 writes each, with
  four more reads kept for the high-priority class, per-ID ordering, INCR, WRAP, narrow and unaligned bursts,
  and a high-priority read class selected by QoS.
- Two 16-bit channels, one or two ranks, x16 or byte-mode dies, chosen at run time.
- Per channel 32 read and 16 write queue entries with same-address hazard checks and write-to-read
  forwarding, a programmable address map with bank XOR, and a capacity check.
- First-ready first-come scheduling with an age cap and a reserved path for high-priority reads, one timing
  checker per channel that every command passes.
- All-bank and per-bank refresh with postpone and pull-in, MR4 polling and derating, power-down and
  self-refresh.
- A microcoded sequencer with a 1,024-word RAM, quiesce handshake, PHY handshakes with timeouts, and an
  atomic set-point swap at a marked command. Three timing banks. Every frequency-change request is
  answered, with done, abort or fault, and a switch waits while a rank is near its refresh postpone limit.
- APB4 registers and a C header (`sw/fly_regs.h`).

The ports and registers are specified in `doc/interface.rst`, the design in `doc/design.rst`, the tests in
`doc/testplan.rst` and the review of the plan in `doc/design_review.rst`.

## Training unit

`fly_trn_top` is the digital training and drift-tracking logic of the PHY behind the controller's PHY interface,
a second top level in this repository. It sits between the controller's `phy_*` ports and the PHY datapath,
passes the mission traffic through with no added cycle, and takes the command bus only inside the controller's
PHY-update handshake. It trains the command bus, write leveling, the read gate and the read and write eyes with
their reference voltages for three set points, two channels and two ranks, keeps the codes in a 128 x 64 code
store, loads the active set point's codes at each frequency change, and tracks voltage and temperature drift
with the DRAM's DQS oscillator and the PHY's phase detectors.

```
 fly_top phy_*  --mc_*-->+--------------------------------------------+--phy_*-->  PHY datapath
               <---------| mux: owner select, read beats by owner     |<---------  read data, samples
 init, phyupd  <-------->| ctl: windows, frequency change, steps, PLL |<-------->  pll_req/ack
                         | cmd x2 -> PHY   cmp x2 -> eye -> store      |--codes-->  delay and Vref codes
 APB, irq      <-------->| regs        track (oscillator, votes)      |<---------  votes
                         +--------------------------------------------+
```

Features:

- Command-bus training with its own PLL move inside a PHY-update window, write leveling and read gate by edge
  search, read and write eyes per bit with a Vref sweep, and oscillator base counts, in one start or one window
  per step.
- A code store of three set points with the active set point in registers, write-back and load inside the
  frequency-change handshake, a default fill, and APB access through a code window.
- Drift tracking kept in picoseconds: the DRAM's DQS-to-DQ delay of every die from oscillator rounds (a
  shared sequential divider), and drift sums of the read data and gate vote loops. Tracking never rewrites a
  trained code: every tracked code is the trained code plus an offset, and the offsets of a set point are
  computed from the drift state at its load, so a set point that was idle while the delays drifted returns
  tracked. A measured delay beyond the limit is confirmed by a second round at once.
- Write offsets and read steps applied only between bursts, with the tracked codes held under every burst,
  read re-centring passes that sweep again when a run is cut at an end, read beats routed to their owner by
  an in-order queue, and rank power state followed from the passing commands through a reset of the unit.
- Window deadlines, data timeouts and acknowledge withdrawal, each with a stated outcome, and a unit reset that
  keeps the codes.
- APB4 registers and a C header (`sw/fly_trn_regs.h`).

The ports and registers are specified in `doc/trn_interface.rst`, the design in `doc/trn_design.rst`, the
models in `doc/models.rst`, the tests in `doc/testplan.rst` and the review in `doc/design_review.rst`. `make lint`,
`make elab`, `make test` and `make formal` run on the training unit as well as on the controller, and `make synth-trn`
synthesizes it.

## Build and test

The test command, which CI runs:

```
make ci
```

`make ci` runs `make tools lint elab`, then the simulation checks (`make test mutants formal`), the netlist
checks (`make synth`, then `make equiv`) and `make coverage` side by side. The last CI run of `.ci/run` took
73 minutes on an eight-core machine, set by `make coverage` and the simulation checks after it. CI aims at
half an hour, which it misses. That run failed in `make mutants`: m65 and m67 were not killed within the
runner's 900 s wall-clock limit, because m67 makes an assertion fail in every cycle and wrote gigabytes of log,
which slowed the machine. The simulator now ends a run at its 100th error (`tools/`), and run alone the two
rows are killed in 60 s and 6 s.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both tops, with and without the assertion checkers |
| `make test` | unit testbenches and the top-level suite (`dv/tests/list.txt`, `dv/unit/list.txt`; rows marked `+SIZES=pnr` run on the reduced sizes of `make pnr`), the training unit's benches and models (`dv/trn_tb/list.txt`) and the system bench of the controller with the training unit (`dv/sys_tb/list.txt`) |
| `make elab` | the synthesis front end's check for latches, loops, undriven and multiply driven nets, on both tops |
| `make mutants` | the mutant table `dv/mutants/mutants.tsv` (deliberate test bugs) against its tests |
| `make formal` | SymbiYosys proofs at small sizes (`formal/README.rst`) |
| `make coverage` | line and branch coverage of the controller's RTL and the test plan's cover points, with Verilator (`dv/coverage/README.rst`) |
| `make synth` | synthesis of the full controller at the slow corner |
| `make synth-trn` | synthesis of the training unit at the slow corner, with the controller's clock and budgets (outside CI) |
| `make chain` | timing of the PHY interface across the netlists of `make synth` and `make synth-trn`, from the controller's `phy_*` ports through the training unit to the PHY and back, failing on negative slack (outside CI) |
| `make equiv` | equivalence of the synthesized netlist and the RTL, the microcode RAM macros compared at their pins |
| `make regress` | 200 seeds of the random regression over every mode combination (outside CI) |
| `make pnr` | synthesis, placement and routing of the controller at reduced sizes, with the routed netlist proved equal to its RTL; `TOP=fly_trn_top` lays out the training unit whole (outside CI) |
| `make gls` | the `smoke` and `write_readback` tests on the controller's routed or synthesized netlist from unknown state, or `trn_powerup` on the training unit's with `TOP=fly_trn_top` (outside CI) |
| `make model` | the Murphi models of the queue ordering rules (outside CI) |

The tools, their versions and the step each runs are listed in `tools/README.rst`.

## Measured results

Measured on the test plan's timing profile (`doc/testplan.rst`). The high-priority bound of the requirement is
met in per-bank refresh mode and missed in all-bank mode, where the bound of the specification takes tRFCab in
place of tRFCpb and is met.

| Target | Limit | Measured | Result | Make target (test) |
| --- | --- | --- | --- | --- |
| AXI AR to ACT | 4 cycles | 4 | met | `make test` (`latency`) |
| PHY read data to R | 3 cycles | 3 | met | `make test` (`latency`) |
| High-priority read, one chunk, directed loads | unloaded + tRC + tRFCpb + 16 = 154 | 31 to 71 | met | `make test` (`hp_*`, `ar_outstanding_hp`) |
| High-priority 2 KB read under load, the test plan's mixed load | 280 | 240 | met | `make test` (`hp_long_read`) |
| High-priority 2 KB read under best-effort row conflicts on its own bank, one of them with half the load on its row, full and reduced sizes | 280, 280 | 262 and 275 at seed 1; 283 and 281 for seeds 4 and 22 of `hp_long_read_hits`, 301 and 291 for its seeds 2 and 22 at the reduced sizes | missed | `make test` (`hp_long_read_conflict`, `hp_long_read_hits`, `hp_long_read_hits@pnr`) |
| High-priority 2 KB reads under 24 open best-effort accesses per port to other rows of their bank, 40 reads, full and reduced sizes | unloaded + tRC + tRFCpb + 16 = 280, 280 | 257, 262 | met | `make test` (`hp_2k_bank_conflict`, `hp_2k_bank_conflict@pnr`) |
| High-priority 2 KB reads under best-effort reads and writes of all ports to random other rows of their bank, 80 reads a run, seeds 1 to 8 and the seeds that missed on the RTL before the lead-based per-bank rule (14, 27, 33, 38, 55, 77, 85; 9, 12, 26, 42, 81 at the reduced sizes) | 280, 280 | 265, 265 (also the worst of seeds 1 to 100 at each size, run with the simulator of `make test` outside the list, on an earlier RTL of the same refresh rule) | met | `make test` (`hp_2k_rows_refresh`, `hp_2k_rows_refresh@pnr`) |
| The same at the hottest MR4 rate (refresh interval x0.25), seeds 1 to 4 and 1 to 2 | 280, 280 | 321 (seed 4; seeds 1 to 3 at most 269), 269 | missed | `make test` (`hp_2k_rows_refresh_hot`, `hp_2k_rows_refresh_hot@pnr`) |
| High-priority 2 KB reads under the same load, with an MR4 result that scales the refresh interval to x0.25 during each read, 40 reads a run, seeds 1 to 8 and 1 to 4 | 280, 280 | 268 (worst of seeds 1 to 8; under Verilator seeds 4 and 7 give 322 and 321), 353 (seed 2; seeds 1, 3 and 4 at most 268) | missed | `make test` (`hp_2k_mr4_rise`, `hp_2k_mr4_rise@pnr`) |
| The hottest-rate load at set points 1 and 2 (refresh interval x0.25), seeds 1 and 2 and 1 | 217, 185 | set point 1: 233 (seed 1), 206 (seed 2, 224 under Verilator), 243 at the reduced sizes; set point 2: 175 (186 under Verilator), 178, 184 | missed | `make test` (`hp_2k_hot_sp1`, `hp_2k_hot_sp2` and their `@pnr` rows) |
| The same load at MR4 x0.5 at set points 1 and 2 | 217, 185 | 205, 204, 205; 173, 172, 172 | met | `make test` (`hp_2k_warm_sp1`, `hp_2k_warm_sp2` and their `@pnr` rows) |
| High-priority 2 KB reads lined up with the two channels' per-bank refresh rounds, one channel refreshing the read's bank before its ACT and the other due to force it during the read | 280, 280 | 248, 251 | met | `make test` (`hp_2k_two_channel_refresh`, `hp_2k_two_channel_refresh@pnr`) |
| One-chunk best-effort reads of another port to the bank of a high-priority 2 KB read whose master holds R low, full and reduced sizes | 2 x `AGE_CAP` = 512, the test plan's reading of the age cap | 83 | met | `make test` (`hp_rready_held`, `hp_rready_held@pnr`) |
| A best-effort read of a bank under a stream of 24 high-priority 2 KB reads of another row | 2 x `AGE_CAP` = 512, the test plan's reading of the age cap | 3,049, 3,081 | missed | `make test` (`hp_stream_age_cap`, `hp_stream_age_cap@pnr`) |
| One-chunk writes of an idle bank while two high-priority 2 KB reads of another bank stay open back to back and another port writes other rows of that bank, full and reduced sizes | 2 x `AGE_CAP` = 512 | 2,178, 2,786 | missed | `make test` (`hp_marks_writes`, `hp_marks_writes@pnr`) |
| High-priority 2 KB reads under best-effort load of their bank after a one-cycle R stall of an earlier read, with `rready` low before the first beat, or with another port stalling R, full and reduced sizes | 280, 280 | 186, 187 | met | `make test` (`hp_rready_blip`, `hp_rready_blip@pnr`) |
| High-priority read, random regression, per-bank refresh, set points 0, 1, 2 | 154, 91, 59 | 104, 58, 47 (worst of the 24 per-bank seeds of `SEEDS=48`, switches mixed in) | met | `make regress` |
| High-priority read, random regression, all-bank refresh, set points 0, 1, 2 | 154, 91, 59 | 180, 101, 53 (worst of the 24 all-bank seeds of `SEEDS=48`; nine seeds past a limit), and 101 at set point 1 in `regress_hp_all_bank` | missed | `make regress`, `make test` (`regress_hp_all_bank`) |
| High-priority read, random regression, all-bank refresh, bound of the specification (unloaded + tRC + tRFCab + 16), set points 0, 1, 2 | 229, 128, 78 | 180, 101, 53 (the same seeds and `regress_hp_all_bank_refab`) | met | `make regress`, `make test` (`regress_hp_all_bank_refab`) |
| Switch blackout, each set-point pair (0 to 1, 1 to 2, 2 to 0, 0 to 2, 2 to 1, 1 to 0) | script + 64 = 268, 228, 326, 528, 328, 390 | 202, 163, 260, 462, 263, 324 | met | `make test` (`blackout_pairs`) |
| Switch blackout with every queue full | 264 | 200 | met | `make test` (`blackout_full_queues`) |
| Switch blackout when the script pays refresh debt | 562 | 498 | met | `make test` (`blackout_debt`) |
| Switch blackout at maximum debt, all-bank and per-bank | 1747, 547 | 1544, 344 | met | `make test` (`blackout_max_debt*`) |
| Switch blackout after a REFab, after a REFpb, after a self-refresh exit | 823, 354, 551 | 694, 263, 344 | met | `make test` (`blackout_after_*`) |
| Data-bus use, 2 KB sequential reads streamed from three ports, refresh taken out | 85 % | 99 % (64 reads per port), 98 % (256) | met | `make test` (`bandwidth_stream`) |
| The same with refresh left in |  | 97 %, 92 % |  | `make test` (`bandwidth_stream`) |
| Clock at the slow corner, synthesis estimate | 1875 ps with 150 ps kept for layout | 0 ps to spare beyond the 150 ps, at the synthesis's high effort | met | `make synth` |
| Size |  | 433,699 cells, 84,953 registers, 62,387 um2, four 256 x 32 microcode RAM macros |  | `make synth` |
| PHY interface across the netlists of both tops (controller 900 ps, training unit 525 ps, PHY 450 ps of the cycle) | 1875 ps with 150 ps kept for layout | 54.8 ps to spare (handshakes), commands 266.5, write data 319.5, read data 708.9 | met | `make chain` |
| Clock after routing, reduced sizes | 1875 ps, setup at the slow corner, hold at the fast corner | setup worst slack 22.6 ps (TNS 0), hold worst slack 8.0 ps, 271,909 cells without fill and taps, 35,030 um2, 62.4 % utilization, no routed DRC violation or open, routed netlist equal to its RTL, on the RTL before the two-rank refresh change | met | `make pnr` |

The blackout runs from the QUIESCE request to the first traffic command after RELEASE, and the script's own
cycles from its first instruction to its RELEASE (`doc/testplan.rst`). In all-bank refresh mode every
high-priority read past the requirement's bound in the `make regress` seeds met one REFab of its own rank, and
none met two. A read that
arrives as a REFab issues waits tRFCab plus its unloaded latency, which is above that bound at set points 0
and 1.

The full design is past the 40,000 cells up to which the block is laid out whole, so `make pnr` lays out
reduced sizes. It copies the RTL and sets these package constants in the copy: AR_DEPTH 8, AR_HP_RSV 2,
AW_DEPTH 4, RDQ_DEPTH 8, RDQ_HP_RSV 2, WRQ_DEPTH 4 and SLOTS 8. Every port, width, channel, rank and bank, the
six high-priority read slots of each port and channel (SLOTS_HP), and the four 256 x 32 microcode RAM macros,
stay as built. The copy is synthesized, placed and
routed from one config (`syn/pnr/config.mk`) and one SDC (`syn/pnr/fly_top_layout.sdc`), which takes its clock
and port budgets from `syn/fly_top_budget.tcl` as the synthesis constraints do, timed at the slow
and fast corners, and its routed netlist is proved equal to the copy's RTL. `make pnr` and `make gls` were last run on the
controller's RTL before the two-rank refresh change, and not on the final RTL.

### Training unit

Measured on the same timing profile, with the channel model's eyes and drift (`doc/models.rst`).

| Target | Limit | Measured | Result | Make target (test) |
| --- | --- | --- | --- | --- |
| Added cycles on the mission path, every group | 0 | 0 | met | `make test` (every `trn_*` and `sys_*` row) |
| Bus ownership of a tracking round, both channels and ranks, set points 0, 1, 2 | guard + run time + tOSCO + 64 = 766, 415, 241 | 751, 389, 212 | met | `make test` (`trn_round_budgets`) |
| The unit's own cycles in a frequency change, with a full write-back and the offsets of the load | 128 | 103 | met | `make test` (`sys_*`) |
| Write codes after a round's offsets are applied, from the model's write-eye centre | `OSC_THRESHOLD` + 1 codes | within 1 code (threshold 2), exact against the reference arithmetic | met | `make test` (`trn_track_accuracy`, `trn_osc_drift*`, and the `write_accuracy_*` figures of `sys_*`) |
| Tracked codes at the first access after a switch, however far the idle set point drifted (100 ps of tDQS2DQ, tDQSCK drift with the read eyes), from the model's centres | write: `OSC_THRESHOLD` + 1 codes plus the drift since the last round; read DQS and gate: one code plus one loop step of the set point where they last stepped | write 1 code, read 4, gate 5 (`trn_track_accuracy`); write 1.5, read 6, gate 6 codes, each within its row's limit (`sys_random`, `sys_wr_offset`) | met | `make test` (`trn_track_accuracy`, `trn_idle_*`, `sys_random`, `sys_wr_offset`) |
| Eye-mode codes against the model's eye centre, step of one code, eyes of 8 codes or more | one code | within one code | met | `make test` (`trn_train3_*`, `trn_vref`, `sys_train3`) |
| Edge-mode codes against the model's edge plus the offset | one code | within one code | met | `make test` (`trn_edges`, `trn_train3_*`) |
| Training time, set point 0, every step, one rank of x16 dies |  | 142,422 cycles (267 us) |  | `make test` (`sys_train3`) |
| Training time, CBT of set points 1 and 2 from set point 0 |  | 197 us, 216 us |  | `make test` (`sys_train3`) |
| Training time, the other steps at set points 1 and 2 |  | 108 us, 166 us |  | `make test` (`sys_train3`) |
| Switch blackout with the unit as the PHY's agent, under traffic | script + 64 = 346, 308, 405, 308, 338, 408 | 286, 211, 310, 211, 241, 313 | met | `make test` (`sys_train3`) |
| Clock at the slow corner, synthesis estimate | 1875 ps with 150 ps kept for layout | 17.3 ps to spare beyond the 150 ps | met | `make synth-trn` |
| Size |  | 80,995 cells, 13,777 registers, 11,153 um2, one 128 x 64 code-store RAM macro |  | `make synth-trn` |
| Clock after routing, the whole unit | 1875 ps, setup at the slow corner, hold at the fast corner | setup worst slack 75.8 ps (TNS 0), hold worst slack 8.3 ps, 112,223 cells without fill and taps, 13,868 um2, 62.3 % utilization, no routed DRC violation or open, routed netlist equal to its RTL | met | `make pnr TOP=fly_trn_top` |

The switch pairs are 0 to 1, 1 to 2, 2 to 0, 0 to 2, 2 to 1 and 1 to 0.

## Verification status

| Check | Result | Make target |
|---|---|---|
| Lint | clean with Verilator `-Wall` and slang, with and without the checkers, on both tops | `make lint` |
| Elaboration | no latch, loop, undriven or multiply driven net, on both tops | `make elab` |
| Unit and top-level tests | 523 rows are listed: the controller's 325 (42 of them on the reduced sizes of `make pnr`), the training unit's 180 bench, unit and model rows and the system bench's 18. On the final RTL `make test` was run as a whole with a refresh checker assertion on the debt limit that was then taken out: 507 rows passed, the 15 listed rows failed as listed, and `cover_refresh_ab` failed on that assertion alone. After it was taken out, `cover_refresh_ab`, `cover_refresh_pb`, the refresh unit's rows, `modes_two_ranks`, `switch_timeout_abort` and `sr_entry_debt_pb` were run again, 33 rows, and all passed | `make test` |
| Random regression | On the RTL before the last front-end change seeds 1 to 48 were run and passed, with the high-priority bound deciding in per-bank mode (worst 104, 58, 47 cycles at set points 0, 1, 2) and both all-bank bounds printed in all-bank mode (worst 180, 101, 53, with nine all-bank seeds past the requirement's bound and none past that of the specification). Seed 12 passes since the bound checker leaves out a read that meets the REFab of a waiting switch, and is also a row of the test list. On the RTL before the last two refresh changes 24 of 24 seeds passed (`SEEDS=24`), with the high-priority bound deciding in per-bank mode (worst 99, 59, 44 cycles at set points 0, 1, 2) and both all-bank bounds printed in all-bank mode (worst 180, 83, 53). All 200 seeds last passed on the RTL before the high-priority burst marks and were not rerun. No seed was run on the final RTL, whose two-rank refresh change acts in the two-rank seeds | `make regress` |
| Mutants | 82 rows in three draws: on the controller 52 rows, 44 killed, 5 proved equivalent, 3 waived (m45 left the table with the line it mutated); on the training unit 30 rows, 26 killed, 2 proved equivalent, 2 waived. In the last CI run, on the RTL before the last front-end change, `make mutants` killed, proved or waived every row but m65 and m67, which ran past the runner's 900 s wall-clock limit (see Build and test). Run alone with the simulator's new error limit, both are killed. On the RTL before the two-rank refresh change the 13 rows of the front end and the command queue were rerun with `dv/mutants/run_mutants.sh` and a table of those rows, and all 13 were killed, and on the final RTL the four rows of the refresh files were rerun the same way: m19, m50 and m51 killed, m49 proved equivalent. The proofs are unbounded miter proofs that `make mutants` reruns (`dv/mutants/proved.txt`, `dv/mutants/equiv/`), and every waiver has its reason (`dv/mutants/waived.txt`) | `make mutants` |
| Formal proofs | 32 proofs: the controller's 12 and the training unit's 20 (mux ownership with the owner queue, no tracked code changing under a burst with the real code store, the divider against a reference, commands only inside the window, the window bound, and the eye finder against a reference function, re-centring included), with the depths and sizes in `formal/README.rst`. `make formal` last passed as a whole, 32 of 32, in a CI run of `make ci` on the RTL before the last front-end change, whose files no proof reads. On the final tree `make formal` passed 26 and stopped 6 (`sched_timing`, `datapath_order`, `seq_progress`, `trn_eye_stall`, `trn_ctl_bound`, `trn_ctl_reach`) at the 1,500 s wall-clock limit on a machine loaded at a load average of about 60, each still going deeper without a counterexample. The six were run again with `FORMAL_ONLY` while the load was about 30: `sched_timing`, `datapath_order`, `seq_progress` and `trn_ctl_reach` passed, and `trn_eye_stall` and `trn_ctl_bound`, which took 520 s and 499 s on an idle machine, stopped at the limit again at steps 21 of 24 and 53 of 56 with no counterexample. Both read only training-unit files, which did not change since that CI run | `make formal` |
| Line and branch coverage | 99.8 % of lines (3054 of 3060) and 99.5 % of branches (1118 of 1124) of the controller's RTL, with 4 exclusions that have reasons, on the final RTL, in a run in which `cover_refresh_ab` failed on the refresh checker assertion that was then taken out and was not counted. The training unit is not measured (see Known issues) | `make coverage` |
| Test-plan cover points | the controller's 17 items: 16 with every bin hit on the final RTL in the same run, and the per-bank refresh item with 4 of 5 bins, its bin of a debt below -8 missed because `cover_refresh_ab`, which reaches it, was not counted in that run (all 17 were hit in the run before). The training unit's 8 items are not measured | `make coverage` |
| Equivalence | the synthesized netlist of the full controller was proved equal to the RTL in the last `make equiv`, and each routed netlist of `make pnr` to its RTL in the last layout run | `make equiv`, `make pnr` |
| Gate-level tests | `smoke` and `write_readback` pass on the controller's routed netlist of the reduced sizes, laid out from the RTL before the two-rank refresh change, and `trn_powerup` on the training unit's routed netlist, from unknown state, with every control output known after reset | `make gls`, `make gls TOP=fly_trn_top` |
| Murphi models of the queue ordering rules | pass: the message model in 212,185 states (9 s) and the pipeline model in 347,894 states (38 s), and each of the eight planted model faults, three in the pipeline model and five in the message model, gives its expected counterexample; the run took two minutes on a loaded machine | `make model` (outside CI) |

The coverage run rebuilds every testbench of the controller's two lists with Verilator and reruns their
full-size rows. The rows on the reduced sizes are listed as not run, because their points fall in a reduced
copy of the RTL and not in the shipped one. Its last run, on the final RTL with the refresh checker assertion
named above, counted 271 rows. Nine failed under Verilator: `cover_refresh_ab` on that assertion alone, and
eight rows that are listed as known issues, five of which pass under the simulator of `make test`
(`hp_2k_hot_sp1` 2, `hp_2k_hot_sp2` 1, `hp_2k_mr4_rise` 4 and 7, `hp_2k_rows_refresh_hot` 2), because the
random streams differ.

## Known issues

Failing tests and proofs, each with its reason, are listed in `dv/tests/known_issues.txt`, together with rows
that pass under the simulator of `make test` but failed in the Verilator run of `make coverage`, whose random
stream differs. The controller's rows there are these:

- `regress_hp_all_bank` decides on the requirement's high-priority bound in all-bank refresh mode and fails.
  `regress_hp_all_bank_refab` runs the same seed against the bound of the specification and passes.
- `hp_stream_age_cap`, at both sizes, fails because the bank marks are not released for age (below).
- `hp_marks_writes`, at both sizes, fails in its last step for the same reason. Writes held by the marks fill
  the write queues, and writes of another port to an idle bank get their B only after the stream ends (below).
- `hp_2k_rows_refresh_hot` seed 4, at the hottest MR4 rate, misses the high-priority bound (below).
- `hp_2k_hot_sp1` seed 1, at both sizes, misses the bound of set point 1 in the same way (below).
- `hp_2k_mr4_rise` seed 2 at the reduced sizes misses the bound when the MR4 rate rises during the read (below).
- `hp_long_read_hits` seeds 4 and 22, and 2 and 22 at the reduced sizes, miss the bound after an age escape
  closes the read's row under its last queued chunks (below).
- Under Verilator only: `hp_2k_mr4_rise` seeds 4 and 7, `hp_2k_hot_sp1` seed 2, `hp_2k_hot_sp2` seed 1 and
  `hp_2k_rows_refresh_hot` seed 2 pass under the simulator of `make test` and missed the bound, or failed, in
  the coverage run, in the ways above. At set point 2 and x0.25 a REFpb is due every 16 cycles, so a whole
  round passes within one read.

The training unit's rows there are `trn_sr_step_narrow`, which loses the data of writes after a step of the
write delay in self-refresh, and `trn_eye_keep_abort_finish`, a unit bench row of an abort that the unit's
runner never makes (both below).

Missed targets and weaknesses found by reasoning, probes or review, and not yet mended, for the controller:

- The requirement's high-priority bound is met for per-bank refresh only. In all-bank mode a read can also
  wait for one REFab of its rank and the PREab before it, and tRFCab (150 cycles at set point 0) is longer
  than the tRFCpb that the bound allows, so the bound is missed in that mode: up to 180 cycles at set point 0
  over `make regress` and 101 at set point 1 in `regress_hp_all_bank`, which fails. The specification states the all-bank
  bound with tRFCab instead (unloaded latency + tRC + tRFCab + 16), which holds while the scaled refresh
  interval is at least twice tRFCab + tRC + 16 cycles. A forced refresh waits for the rank's high-priority
  requests for that long after each REFab, so a debt above a lowered `POSTPONE_MAX` is paid one REFab at a
  time and never passes 8.
- The all-bank bound of the specification is checked in simulation only. No proof covers it, because the
  proofs of the high-priority bound model refresh as free unforced per-bank requests.
- The simulation checker of the high-priority bound leaves out every probe that overlaps a switch, from the
  request to the first traffic command after the switch's PHY handshake or its response, whichever is later.
  A switch that aborts before its handshake is taken to end at the first traffic command after its response,
  a few cycles after RELEASE, because RELEASE is not seen at the ports.
- The proof of mutant m40 assumes its neighbours' guarantees (a beat enters only an allocated write entry,
  allocation takes only a free one, and only live entries are issued), which the command queue's checker
  asserts in simulation but no proof covers.
- The proofs of the high-priority bound run at depth 20 with two read entries and timing values of at most 3
  (4 for the margin pair). Derating and the age escape are outside them and are checked in simulation only.
- A zero-time hang of the simulator appeared in `blackout_full_queues` on an intermediate tree while the front
  end's R order lists were changed, and was gone on a later tree without a change aimed at it. Its cause was
  not found.
- At the synthesis's default effort the estimate of the RTL before the last front-end change missed the clock
  by 5.4 ps, on the gate of
  `phy_rddata_en` by the reset input, a port-to-port path through the reset input's buffer tree, where the
  RTL before the last refresh change had 14.7 ps to spare. `make synth` therefore runs at high effort, which
  meets the clock with 0 ps to spare on the final RTL (4 ps before the two-rank refresh change, whose logic is not on the latest path) and spends the rest on area, so the latest paths of every kind lie within a few
  picoseconds of the limit and a small RTL change can move them either way. The layout of the reduced sizes
  keeps its own synthesis at the default effort.
- The 50 ps clock uncertainty also applies to hold, which makes the router add many hold buffers: a layout trial
  with 20 ps, on an earlier RTL and not recorded in the tree, gave 193,426 cells against 230,304 on the same RTL. The constraint was kept as it is.
- A steady stream of high-priority bursts on one bank keeps the bank marked with hardly a gap, and the marks
  hold best-effort ACT and PRE to that bank, over-age ones included, and start no age escape. A best-effort
  read of another row of the bank then waits for the whole stream, and best-effort writes held this way can
  fill the write queue and hold the writes of every port. `hp_stream_age_cap` fails on this (3,049 cycles
  against 2 x `AGE_CAP` = 512, and 3,081 at the reduced sizes), and so does `hp_marks_writes`, whose writes
  to an idle bank wait 2,178 cycles (2,786 at the reduced sizes) behind full write queues. With two 2 KB reads
  kept open back to back, best-effort reads of other rows of the bank were still open after 6,000 cycles in a
  probe. Letting an over-age entry pass a mark would
  cost a burst a second row cycle, which the high-priority bound does not allow. A release of the marks once
  for age, each time all marks of a bank end, was tried and withdrawn: an over-age PRE passed in an age escape
  that a best-effort hit to another bank ended during tRP, the burst reopened its row, and the next escape
  closed it again (46 times in one probe, with the over-age read still at 3,078 cycles). A release within
  the bound can only come before a burst's first ACT, which a stream of hits on one row never offers.
- The high-priority bound excludes a read of several chunks that keeps no banks (interface specification,
  Classes): a read whose port stalled R after its handshake, a read accepted while its port held an older
  read without marks of the same ID or of the high-priority class, and a read split while its port holds a
  high-priority read without marks. The last two cases take the bound from high-priority reads with IDs of
  their own while another high-priority read of their port waits by ID order behind a best-effort read.
- A row held for a high-priority read at a low lead, where the early REFpb went to another bank of the round
  or free banks were left, keeps its hold only until the debt is back at 8 with no room before the next
  expiry. That can be shorter than the read's row window at set points 1 and 2 and at the MR4 rates x0.5 and
  x0.25, and the forced REFpb then closes the read's row in series with the other channel's refresh:
  `hp_2k_rows_refresh_hot` seed 4 (refresh interval x0.25) takes 321 cycles against 280, with a hold of 67
  cycles, and seeds 13 and 19 of the same test, run outside the list with the simulator of `make test`, took 333 and 325. Seeds 1 to 3 of that
  row and both reduced-size seeds pass. At set point 1, where a REFpb is due every 32 cycles at x0.25,
  `hp_2k_hot_sp1` seed 1 takes 233 cycles against 217 (243 at the reduced sizes).
- An MR4 result that shortens the refresh interval during a read cuts the lead of its rank at once, and a row
  held for the row window at the old rate is then kept only until the debt reaches 8 at the new rate, so a
  REFpb can close it mid-read. `hp_2k_mr4_rise` at the reduced sizes, seed 2, shows it: one channel refreshes
  the read's bank before its ACT, and the other closes the read's open row for a REFpb after the new rate was
  polled, so the read takes 353 cycles against 280. Seeds 11, 12 and 14 of the same test at full size, run
  outside the list with the simulator of `make test` on the same RTL as the count below, took 294, 320 and 325
  cycles (3 of seeds 1 to 16). The
  interface specification does not exclude such a read from the bound.
- A channel queue clears a burst's bank marks when the burst's last chunk has entered, while chunks of the
  burst can still wait in the queue. An age escape can then let an over-age best-effort read close the burst's
  row under its last queued chunks, and with a forced REFpb and the over-age read's own ACT the read pays a
  second row cycle. Over seeds 1 to 30, run outside the list with the simulator of `make test` on the RTL before the last marks change, `hp_long_read_hits` misses the bound in 10 of 30 runs
  at full size and 3 of 30 at the reduced sizes (worst 290 and 301 cycles against 280), and the misses that
  were traced came about this way. The count was repeated on the RTL before the two-rank refresh change, which
  acts as the final RTL with one rank, as these tests run: at full size seeds
  4, 8, 18, 20, 22, 23, 24, 25, 26 and 29 miss (281 to 290 cycles), and at the reduced sizes seeds 2, 8 and 22
  (301, 295, 291). Seeds 4 and 22, and 2 and 22 at the reduced sizes, are rows and known issues. Keeping each
  marked chunk's bank marked until the chunk issues met the bound in seeds 1 to 30 at full size, but alone it
  made 9 of the 12 passing `hp_2k_mr4_rise` rows miss (298 to 337 cycles). Together with a lead counted at the
  hottest MR4 rate while polling is on and an early REFpb forced also while free banks are left, it met the
  bound in every `hp_long_read_hits`, `hp_2k_mr4_rise` and `hp_2k_rows_refresh_hot` row at full size, but made
  `hp_2k_rows_refresh_hot` seed 1 and `hp_2k_hot_sp2` seed 1 at the reduced sizes miss (353 and 187 cycles),
  so neither was taken.
- In per-bank mode a forced REFpb whose round has only banks with a row held for a high-priority read left
  waits while the debt is below 8, or is 8 with P cycles of room before the next expiry. Where the scaled
  interval is shorter than P (MR4 x0.25 at every set point, x0.5 at set point 2) that wait ends at the expiry
  that brings the debt to 8 with no room, and a REFpb that must first close the held row can then issue after
  the next expiry, one past the device's limit of eight postponed refreshes. With two ranks, whose forced
  REFpbs the arbiter passes one at a time, a held row is therefore kept only while the lead covers two forced
  REFpbs, and `refresh_hp_row_ranks` keeps both ranks at a debt of 8 or below. With one rank the case is found
  by reasoning only: after that expiry the REFpb needs about 40 of the 65 cycles of the interval at set point 0,
  26 of 32 at set point 1 and 16 of 16 at set point 2 (x0.25), so set point 2 has no margin, and no test drives
  it. Holding a row with one rank only while the lead is above P made `hp_2k_hot_sp2` seed 1 miss the
  high-priority bound (190 cycles against 185) and was not taken. By reasoning also, two ranks can line up at
  a debt of 8 at one expiry without held rows at a `POSTPONE_MAX` of 8, and the second forced REFpb can then
  issue after the next expiry.
- The refresh checker does not check a rank's debt against the device's limit of 8, because it cannot see a
  script's refresh hold, which may take the debt past 8 (`cover_refresh_ab` holds refresh for 3,600 cycles).
  The refresh unit's bench checks the debt of its own cases, and the device models count the intervals owed to
  each die on their own (`refresh_owed`, `dv/model/README.rst`).
- A row held for a high-priority read is kept by a flag per bank, which is cleared only when the bank has no
  high-priority request left, where the interface specification holds it per read until that read no longer
  counts as queued. Overlapping high-priority reads of one bank pass the hold from one to the next, also to a
  read that arrived at a low lead, which the specification leaves unheld, so a steady high-priority stream on
  the last bank of a round holds its REFpb to the lead limit in every round (found by reading the RTL).
- The refresh checker does not compute P, the lead or the row window itself: it reads the refresh unit's own
  room and early-bank signals, does not check the early forcing of a REFpb, and waives its hold and drop checks
  whenever a switch waits, where the RTL exempts only a switch that pays debt. The front end's checker repeats
  the RTL's own mark and stall logic, and nothing checks that a burst that should keep its banks keeps them
  (found by reading the checkers).
- A PHY update is dispatched without waiting for the refresh units, and a software script with a swap mark adds
  a unit of debt; either one while a rank holds its refresh at the limit can take the debt one past it (found
  by reasoning, not shown by a test).
- P leaves out tRTP and assumes tRC is at most tRAS + tRPpb. A timing bank programmed otherwise can need more
  room than P gives (found by reasoning; the specification's timing profiles are inside it).
- Best-effort write turns can still start in the gaps between the groups of chunks of a long high-priority
  read, because the turn logic sees only queued high-priority entries. No miss of the bound has been traced to
  it.
- A trial build with SLOTS 6 and SLOTS_HP 4, which is neither the built nor the layout size, never completed
  the 2 KB high-priority reads of `hp_2k_bank_conflict` (the bench's transaction timeout fired). The built
  sizes (16 and 6) and the layout sizes (8 and 6) pass. The RTL from before the high-priority burst marks hangs
  the same way at those sizes. The cause was not analysed.

Training unit:

- Its line and branch coverage and its cover points are not measured. The cover points are in the test plan
  and sampled by a monitor in its bench (`dv/trn_tb/trn_tb_cover.sv`, counts with `+COVER_TRACE`), but the
  bench does not build under Verilator, which runs out of memory when it inlines the test program's tasks, and
  the system bench's Verilator build alone takes longer than the whole coverage run. `make coverage` therefore
  measures the controller only. Until it measures the unit, the unit is not released.
- CI took 73 minutes in its last run against the aim of half an hour, most of it the controller's coverage
  builds, and `make synth` at high effort adds about ten minutes beside them.
  The `sys_random` rows take several minutes each, so on a machine shared with other builds they can pass the
  runner's 900 s wall-clock limit: six did so in one run on a clean clone and passed when run again.
- A step of a die's tDQS2DQ beyond `OSC_LIMIT`, as after a long self-refresh at another temperature, is held
  as a candidate until the confirming round, and writes to that rank keep the old write offset until then. If
  the step exceeds the margin of the write eye, the data of those writes is lost: `trn_sr_step_narrow` (a model
  seed whose write eyes are at their floor of 14 to 18 codes) loses the data of one write of rank 1 after the
  exit. The confirming round is requested at once, so the window lasts about one round.
- The eye finder ignores an abort in the last two cycles of a CA sweep that keeps its results for the CS sweep,
  so a following sweep that adds the kept results would write and report them (`trn_eye_keep_abort_finish`, a
  unit bench row). The unit's runner never starts such a sweep after a cut, so training is not affected.
- The formal proof of the eye finder ties its keep, add-kept and abort inputs low, so the rule that a CBT step
  reports its status only at its end is checked by simulation alone (the unit bench, the proof properties
  bound there, and the `trn_cut_status_*` rows).
- `make synth-trn`, `make pnr TOP=fly_trn_top` and `make gls TOP=fly_trn_top` run outside CI. They were run
  on the final RTL.
- A window cut at its deadline still completes the operation that an engine has taken (up to a whole point),
  and a CBT of another set point first moves the PLL back, so the bus is held past the deadline by that much.
- The proofs run at small sizes and, except the ownership, mux, divider, read-step and store proofs, to a
  bounded depth: the eye finder's with 3-bit codes and at most four codes a sweep, the window bound at depth
  56 with engines, comparators and the PLL assumed to answer within two cycles.
- After a switch from a slower set point, a read DQS or gate code can be one loop step of that set point
  away from the eye centre (up to 4 codes at set point 0 after tracking at set point 2), because the read
  loops follow the drift in steps of the set point at which they ran. The budget of the specification allows
  for it, and the measured worst is 6 codes with the drift since the last step.
- A step that is cut (deadline, `CMD.ABORT` or a withdrawn acknowledge) sends no CBT exit and none of the
  MR13, MR2 or MR14 writes that end it, so the DRAM can stay in command-bus training, in write leveling or at
  a trial VrefDQ, and must be initialized again, as the specification states.
- A reset of the unit alone while a step's results are going to the store stops them at once, so that step can
  be left partly written. A reset of the unit while a BASE round waits to write its references loses them for
  the dies not yet written, which keep their old d0 with the new D.
- A re-centring position below code 0 is taken as 0, so the drift sum stops at that clamp.
- `trn_two_dies` drives one die's tDQS2DQ to about 660 ps, past the 250 to 600 ps range over which the
  channel model keeps its write eyes within the code range at every set point. It stays at set point 0, where
  this does no harm.
- The tracking round's bus ownership at set point 0 is 751 cycles against 766. The release takes seven cycles
  after the last MR19 data, and a one-cycle shorter release was tried and only moved the rounds in time.
