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
make tools lint test elab mutants
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the design, with and without the assertion checkers |
| `make test` | unit testbenches and the top-level suite (`dv/tests/list.txt`, `dv/unit/list.txt`) |
| `make elab` | the synthesis front end's check for latches, loops, undriven and multiply driven nets |
| `make synth` | synthesis of the full design at the slow corner |
| `make model` | the Murphi models of the queue ordering rules (outside CI) |
| `make mutants` | the mutant table `dv/mutants/mutants.tsv` (deliberate test bugs) against its tests |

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
| Data-bus use, 2 KB sequential reads, three ports | 85 % | 100 % of the cycles between the first and last read data, refresh excluded | `make test` (`bandwidth`) |
| Clock at the slow corner, before placement | 1875 ps | met with 43 ps to spare, by the synthesis estimate of wires, clock tree and port buffers | `make synth` |
| Size | | 418,643 cells, 79,147 registers, 58,610 um2, four 256 x 32 microcode RAM macros | `make synth` |
| Mutants | 30 one-line faults | 28 killed, 2 waived with reasons (`dv/mutants/waived.txt`) | `make mutants` |

Place and route, equivalence of the routed netlist and gate-level simulation have not been run.

## Known issues

Failing tests and their reasons are listed in `dv/tests/known_issues.txt`. Further known limits:

- The design has not been placed and routed, and its netlist has not been proved equal to the RTL.
