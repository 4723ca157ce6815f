# Paracas-NFC

Paracas-NFC is an eight-channel NAND flash controller subsystem in
SystemVerilog. Each channel has eight chip enables of two LUNs and a 32-bit
per clock interface to its PHY. Up to 256 commands are in flight, scheduled per
LUN, run by a microcoded channel sequencer and protected by a BCH code over
GF(2^14) that corrects 8 to 72 bits per 1 KiB codeword, chosen per command.
Timing profiles, sequence tables and read-retry tables are held in two banks per
channel, so one channel's configuration can change at a command boundary while
the other channels carry traffic.

```
                 AXI4-Lite                         AXI4 (256 bit)
                     |                                   |
                 +---v----+     +-----------+     +------v-------+
                 |  cfg   |     |  ring_if  |<--->|  axi_master  |<---+
                 +---+----+     +-----^-----+     +--------------+    |
   profiles, tables, |                |                               |
   epochs, limits    |          +-----v-----+     +-----------+  +----+-----+
                     +--------->|    fe     |---->|   sched   |  |  dmover  |
                     |          +-----^-----+     +-----+-----+  +-+--+--+--+
                     |                |                 |          |  |  |
                     |          +-----+-----+           |    enc pool |  rrm
                     |          |   cmpl    |<-- events-+    dec pool |
                     |          +-----------+           |             |
                     |              +-------------------v-------------v----+
                     +------------->|  channel x8: seq, phy_if, page bufs  |
                                    +------------------+-------------------+
                                                       | PHY, 32 bit per clock
```

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL by unit, the ring build's file list `pnf_ring.f`, lint waivers |
| `include/` | register header `pnf_regs.h` |
| `dv/unit/` | unit testbenches, one `run.sh` each |
| `dv/tb/`, `dv/tests/`, `dv/refmodel/` | top-level testbench, tests and reference model |
| `dv/models/` | NAND LUN, PHY, AXI memory and AXI4-Lite models |
| `doc/` | specification (`interface.rst`), microarchitecture, unit documents, design review, verification plan, known issues |
| `syn/` | elaboration, synthesis and timing scripts and constraints |
| `model/` | Murphi models of the scheduler |
| `scripts/` | lint, elaboration, test and mutant runners, BCH table generators |

## Use

| command | what it does |
|---|---|
| `make test` | runs every suite in `dv/suites.txt` and ends with `N passed, N failed` |
| `make lint` | Verilator `-Wall` and slang on the ring build |
| `make elab` | Yosys elaborates each unit and the top and fails on latches, logic loops, conflicting drivers and undriven nets |
| `make mutants` | applies the mutants of `dv/mutants.csv` for the suites in `MUTANT_SUITES` and runs each against its suite |
| `make model` | runs the Murphi models (Debian package `rumur`), outside CI |
| `make test-long` | long seeds and long measurements (`dv/suites_long.txt`, the `long` list of `dv/run_top.sh`), outside CI |
| `make plant-epoch` | runs `commit` with an epoch change planted on channel 6 and passes only if the epoch-mix check fails it, outside CI |
| `syn/syn_unit.sh TOP FILE...` | synthesizes and times one unit on ASAP7 |

`.ci/run` installs the Python package it needs (galois) and runs `make lint`,
`make elab`, `make mutants` and `make test`. Tests listed in
`dv/known_issues.txt` run but do not fail `make test`.

## Features

Built and tested at unit level:

- configuration bank with two banks per channel, epoch, commit and copy refused
  while the shadow bank is busy, reset contents loaded after reset (`cfg` suite)
- front end with 256 tags, intake checks, command RAM, interrupt coalescing,
  submission and completion rings, completion unit with per-LUN error counters
  (`fe` suite)
- die scheduler: atomic per-block chaining, read bypass with a bypass limit,
  buffer reservation and program staging, target-scope holds, die reset and
  automatic reset after a timeout, abort and offline sweeps, erase and program
  suspension with its limits, retry dispatch with one recovery per CE
  (`sched` suite, Murphi models)
- channel sequencer with two contexts per LUN, 256-clock data chunks, 06h and
  85h reselection, 78h polling, busy timeouts, die reset, suspend with one bus
  hold, scrambler (`seq` and `chan` suites)
- PHY interface driven from per-profile phase tables, page buffers with the
  NAND side first (`phy_if`, `pbuf` suites)
- data mover with scatter-gather, program staging, in-order host writes,
  host-memory error handling, AXI4 master with 32 outstanding bursts, read
  recovery manager (`dmover`, `axi_master`, `rrm` suites)
- BCH encoder and decoder pools with t chosen per job from 8 to 72, matched
  against galois (`bch_enc`, `bch_dec` suites)

End to end at the top level, with the NAND, PHY and AXI memory models and
the reference model (`top` suite): register reset values and access rules,
READ_ID through the rings (`smoke`); program, read back, erase, read ID and
status on all eight channels with SG lists and direct buffers, scrambling on
and off (`main_path`); reset under traffic and first-clock accesses
(`reset`); design-review cases DR-1 to DR-3 (`review`); sustained reads
(`throughput`). The random-traffic test fails (see the known issues). The
stream build is not built.

## Measured results

| measurement | target | result | measured by |
|---|---|---|---|
| data bus busy, sustained reads, all eight channels, four LUNs per channel on separate CEs, tR 4,000 clocks, 16 KiB pages | 90% on every channel | 96.0% on every channel | `top` suite (`throughput`) |
| buffer release tail at the top level | 1,000 clocks | 511 to 550 clocks | `top` suite (`throughput`) |
| data bus busy, one channel alone | 90% | 96.1% | `chan` suite (`tb_pnf_chan_perf`) |
| suspend to read command, CE mate busy, other CEs streaming | 600 clocks | 328 clocks (reset profile), 192 (two-clock data cycle) | `chan` suite (`tb_pnf_chan_perf`) |
| buffer release tail at 90% load on eight channels | 1,000 clocks | 803 clocks | `dmover` suite (`+throughput`) |
| host write capacity of the data mover | 0.95 beats per clock | 0.998 | `dmover` suite (`+capacity`) |
| decoder against galois, 0 to t+8 errors | same correction or failure | every case of t = 8, 40, 72 (all t with `long`) | `bch_dec` suite |
| encoder against galois | same parity | every t | `bch_enc` suite |
| scheduler protocol | no error, no deadlock | 3 model runs clean | `make model` |
| one-line RTL mutants caught by their unit suites | 30, at most two waived | 30 of 30 killed, none waived | `make mutants` |
| setup slack at 320 MHz, ASAP7 slow corner, before placement | 0 ps or more | +560 ps worst over every unit but the scheduler (not finished) | `syn/syn_unit.sh` per unit |
| standard cells of the ring build without the scheduler | none set | 2.57 million cells, 369,193 um² | `syn/syn_top.sh` (last step run by hand) |

The commit cost on other channels is measured by `commit_cost` (`top` suite)
and `commit_cost_long` (`make test-long`), which have not been run to
completion yet, so there is no figure. Synthesis results per
unit are in `doc/units/synthesis.rst`.

## Known issues

See `doc/known_issues.rst`.
