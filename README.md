# Fernley-DMC

Fernley-DMC is a two-channel LPDDR4/LPDDR4X memory controller in SystemVerilog, 32 bits wide at up to
4266 MT/s, with three AXI4 ports, per-channel FR-FCFS schedulers, refresh and power management, and a
microcoded sequencer that runs initialization, mode-register and frequency-change scripts. It runs from one
533 MHz clock at a 1:4 PHY ratio and is written for ASAP7.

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

- Three AXI4 slave ports, 128-bit data, 16 IDs, 32 outstanding reads and 16 writes each, per-ID ordering,
  INCR, WRAP, narrow and unaligned bursts, and a high-priority read class selected by QoS.
- Two 16-bit channels, one or two ranks, x16 or byte-mode dies, chosen at run time.
- Per channel 32 read and 16 write queue entries with same-address hazard checks and write-to-read
  forwarding, a programmable address map with bank XOR, and a capacity check.
- First-ready first-come scheduling with an age cap and a reserved path for high-priority reads, one timing
  checker per channel that every command passes.
- All-bank and per-bank refresh with postpone and pull-in, MR4 polling and derating, power-down and
  self-refresh.
- A microcoded sequencer with a 1,024-word RAM, quiesce handshake, PHY handshakes with timeouts, and an
  atomic set-point swap at a marked command. Three timing banks.
- APB4 registers and a C header (`sw/fly_regs.h`).

The ports and registers are specified in `doc/interface.rst`, the design in `doc/design.rst`, the tests in
`doc/testplan.rst` and the review of the plan in `doc/design_review.rst`.

## Build and test

The test command, which CI runs:

```
make tools lint test elab mutants formal coverage
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the design, with and without the assertion checkers |
| `make test` | unit testbenches and the top-level suite (`dv/tests/list.txt`, `dv/unit/list.txt`) |
| `make elab` | the synthesis front end's check for latches, loops, undriven and multiply driven nets |
| `make synth` | synthesis of the full design at the slow corner |
| `make model` | the Murphi models of the queue ordering rules (outside CI) |
| `make mutants` | the mutant table `dv/mutants/mutants.tsv` (deliberate test bugs) against its tests |
| `make formal` | SymbiYosys proofs at small sizes (`formal/README.rst`) |
| `make coverage` | line and branch coverage of the RTL and the test plan's cover points, with Verilator (`dv/coverage/README.rst`) |

The tools and their versions are listed in `tools/README.rst`.

## Measured results

Measured on the test plan's timing profile (`doc/testplan.rst`), seed 1.

| Target | Limit | Measured | Make target (test) |
|---|---|---|---|
| AXI AR to ACT | 4 cycles | 4 | `make test` (`latency`) |
| PHY read data to R | 3 cycles | 3 | `make test` (`latency`) |
| High-priority read, one chunk, under load | unloaded + tRC + tRFCpb + 16 = 154 | 31 to 87 | `make test` (`hp_*`) |
| High-priority 2 KB read under load | 280 | 230 | `make test` (`hp_long_read`) |
| Switch blackout, 0 to 1, 1 to 2, 2 to 0 | script + 64 = 402, 274, 325 | 198, 163, 263 | `make test` (`fswitch`) |
| Switch blackout after a refresh | script + 64 = 352 to 389 | 159 to 223 | `make test` (`switch_after_refab`) |
| Switch blackout after a self-refresh exit | script + 64 = 397 | 344 | `make test` (`switch_after_srx`) |
| Data-bus use, 2 KB sequential reads, three ports | 85 % | 100 % of the cycles between the first and last read data, refresh excluded | `make test` (`bandwidth`) |
| Clock at the slow corner, before placement | 1875 ps | met with 41 ps to spare, by the synthesis estimate of wires, clock tree and port buffers | `make synth` |
| Size | | 416,888 cells, 78,918 registers, 58,457 um2, four 256 x 32 microcode RAM macros | `make synth` |
| Mutants | 30 one-line faults | 28 killed, 2 waived with reasons (`dv/mutants/waived.txt`) | `make mutants` |

Place and route, equivalence of the routed netlist and gate-level simulation have not been run.

## Verification status

| Check | Result | Make target |
|---|---|---|
| Lint | clean with Verilator `-Wall` and slang, with and without the checkers | `make lint` |
| Elaboration | no latch, loop, undriven or multiply driven net | `make elab` |
| Unit and top-level tests | all listed tests pass except the known issues below | `make test` |
| Mutants | 28 of 30 killed, 2 waived | `make mutants` |
| Formal proofs | 8 of 10 pass (depths in `formal/README.rst`), the two high-priority bound proofs fail | `make formal` |
| Line and branch coverage | 99.7 % of lines and 99.0 % of branches of the RTL, 4 exclusions with reasons | `make coverage` |
| Test-plan cover points | 14 of 17 items with every bin hit | `make coverage` |
| Murphi models of the queue ordering rules | both complete without error | `make model` (outside CI) |

CI runs `make tools lint test elab mutants formal coverage`. The last coverage run, with four jobs on the shared
eight-core machine, spent 8 minutes building the top-level testbench and 46 minutes in all, so CI misses its
half-hour aim. That run failed. The three items not hit in that run are reached only by `cover_seq`, which stopped in
Verilator at its PHY-update step (since changed), and by `cover_latency_rden0` and `cover_latency_wrlat0`,
which failed on a latency of 0 and pass in the simulator since the data-path and timing-monitor fixes. The run
has not been repeated since those changes.

## Known issues

Failing tests and proofs, each with its reason, are listed in `dv/tests/known_issues.txt`:

- The high-priority bound fails in two formal proofs at small timing values: the high-priority rules reach
  the pick stage two cycles after the read's own ACT or PRE, and in that window a best-effort PRE or ACT, a
  forward, a write or an unforced MR4 read can pass and restart a timer. The directed high-priority tests and
  `rand_traffic_hp` meet the bound in simulation.
- `modes_mixed` seed 3: a switch dispatched while a rank is at the postpone limit under a quarter refresh
  interval raises REF_OVERDUE, as the present rules specify.

Further weaknesses, found by reasoning, probes or review, and not yet mended:

- Derating starts at the MR4 poll request, so an ACT just before the poll and a CAS just after a hotter MR4
  result can be spaced by the non-derated tRCD or tRP. The device model reported this once under Verilator
  (`modes_byte`, another random stream) and in a trial with changed arbitration.
- An unforced MR4 poll waiting for a traffic gap can hold back the same rank's owed refresh, and another
  rank's refresh behind it.
- The switch blackout figure starts at the end of the script's own refresh when the script pays refresh debt,
  so the quiesce part is not measured in that case.
- The specification does not yet say what a controller reset in the middle of a frequency switch does at the
  PHY (`phy_init_freq`, a withdrawn request while `phy_init_complete` is low), nor how a PHY-update request
  that rose during reset is served.
- A frequency change whose script faults after its swap mark and keeps the buses gets no response on the
  request port. Software learns of it through SEQ_FAULT.
- The scheduler fixes for an age-escape deadlock and for a write turn with every write blocked have no
  directed test.
- The illegal script words RD, WR, MWR and MRR to both ranks have no directed test.
- The data-bus figure counts the cycles between the first and the last read data of the run.
- The design has not been placed and routed, its netlist has not been proved equal to the RTL, and no
  gate-level simulation has been run.
