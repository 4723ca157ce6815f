# Paracas-NFC

Paracas-NFC is an eight-channel NAND flash controller subsystem in
SystemVerilog. Each channel has eight chip enables of two LUNs and a 32-bit
per clock interface to its PHY. Up to 256 commands are in flight, scheduled per
LUN, run by a microcoded channel sequencer and protected by a BCH code over
GF(2^14) that corrects 8 to 72 bits per 1 KiB codeword, or by a quasi-cyclic
LDPC code of the same slot size with hard-decision decoding and
soft-decision recovery from multi-strobe reads, chosen per command.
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
                     |          |   cmpl    |<-- events-+    dec pools|
                     |          +-----------+           |   soft store|
                     |                                  |             |
                     |              +-------------------v-------------v----+
                     +------------->|  channel x8: seq, phy_if, page bufs  |
                                    +------------------+-------------------+
                                                       | PHY, 32 bit per clock
```

The diagram shows the ring build (`pnf_ring_top`). In the stream build
(`pnf_stream_top`) the stream interface takes the place of `ring_if` and
`axi_master`, with AXI4-Stream command, write-data, read-data and completion
ports.

## Releases

Release 1.0 holds every feature of the requirements, each exercised by a
top-level test, and no known issue of it is a data corruption or a hang. Its
runs were:

| run | result |
|---|---|
| `.ci/run` (lint with the Verible layout check, elab, formal, unit and chip suites, mutants, coverage) | passed: 2,399 s, 3,810,860 checks, 58 chip tests, 12 formal tasks, 34 mutants, 99.6% of lines and 99.1% of branches |
| `make synth`, whole ring build at full size | 2.94 million cells, setup +331 ps and hold +35 ps at 320 MHz, no failing endpoint, made at commit 84bd92b |
| `make pnr` | 16 of the 17 units and reduced sizes of `syn/pnr/units.txt` routed with no violation and no negative slack at either corner; `pnf_chan` not laid out (miss) |
| `make gls` | 20 unit netlists leave reset with every control output known, the ring build's `pnf_cfg` and scheduler and both decoder pools at reduced sizes; every unit of the stream build, and the ring build's host units and encoder pool, passed top-level tests as netlists |

Release 1.1 is this tree: release 1.0 with its follow-ups and the LDPC work in
both builds, namely the code, its encoders, the hard-decision decoder pool and
soft-decision recovery from multi-strobe reads. Its closure runs were:

| run | result |
|---|---|
| `.ci/run` | passed on a clean clone of commit 5ab4b55 (later commits change only documents) with an empty `HOME`: 4,484 s of wall-clock time and 26,979 s of CPU time on an eight-core machine, lint, elab, formal (14 tasks), the unit suites (4,827,868 checks), 50 mutants (48 killed, M26 and M36 waived as equivalent), 81 chip tests and coverage (99.3% of lines, 99.0% of branches, every cover point hit); the listed `stream_ldpc_throughput`, `ldpc_throughput` and `ldpc_erased_load` fail as known |
| `make synth`, ring build at full size with four LDPC decoders and the soft store | 5.91 million cells, setup +606 ps and hold +35 ps at 320 MHz, no failing endpoint, no path from an input to an output, made at commit 4741111 (the unit netlists hold for the present RTL) |
| `make synth-stream` | 2.99 million cells, setup +1,006 ps and hold +35 ps, no failing endpoint, made at commit 4741111 |
| `make pnr` | 24 of the 27 entries of `syn/pnr/units.txt` routed on the present RTL with no violation and no negative slack at either corner, among them the LDPC decoder's reader, input stages and fill and the decoder port arbiter (`pnf_ldpc_dec_rd`, `pnf_ldpc_dec_llr`, `pnf_ldpc_dec_soft`, `pnf_ldpc_dec_fill`, `pnf_dec_port_arb`); misses: the page buffers (`pnf_pbuf`) and the decoder's write-back, whose detailed routings did not end, and the soft store, routed with no violation but with -27.7 ps of hold slack at the fast corner; the decoder's core and channel-value store are not laid out |
| `make gls`, LDPC units | the soft store, the decoder port arbiter and the LDPC pool with one decoder leave reset with every control output known in both builds; `stream_soft` with the soft store and the arbiter as netlists, and `stream_ldpc_main_path` with the LDPC pool at one decoder as a netlist (634,784 cells), passed at commit 310e338, every decoder, combine and soft decode job the same as the bit-exact model |
| `make mutants`, LDPC units | 16 rows drawn from the encoder, the decoder, the pool and the soft store: 15 killed by their unit suites and M36 waived as equivalent, 1,004 CPU seconds in all |
| cover points of the soft loop | 25 SVA cover points of the soft loop in both builds (`pnf_soft_cover`), with `soft_store_queue` for three reads waiting for the store at once; every point hit in the coverage step of `.ci/run` |

The misses of release 1.1 are the decoders' throughput and size against the
LDPC plan, the time of `.ci/run`, and the layouts that did not end, each
listed under Known issues with its best figure. `make test-long`,
`make formal-long` and `make model` were not run again for the release, and
their figures are from earlier runs on the present tests and models.

Other runs since release 1.0:

| run | result |
|---|---|
| R/B# of every new busy time dropped at a seeded clock anywhere inside the tWB gap, in every test | the whole `top` (38 tests) and `stream_tests` (14) suites passed with it; the `suspend_retry_mate` failure of the stricter model was the test's own check, which took the CE mate's busy state from the NAND model instead of R/B#; no RTL changed |
| `make planted` | 19 of the 26 rows run: 18 caught, three of them after a stronger test, and `epoch_per_channel` missed; 7 rows not run for time (known issues) |
| `make planted`, rows left out (`scripts/planted.py ID`) | `retry_entry` caught on the tree with the LDPC hard-decision units; `epoch_per_channel` caught on the tree with the soft recovery work by the busy-timeout check of `commit` (`die reset after the busy timeout: 1 bus cycles under epoch 0`); `tag_return` caught on the same tree by the tag-order check of `random` and then `a_alloc_free_tag`; `suspend_limit` caught on the same tree (`ch 3 suspend limit 2: read 2 (row 100a02) ran in suspension 3, expected 0`); `epoch_flip` caught on the same tree by the NAND model's epoch check of `commit`; `galois_decision` caught on the same tree by the `fail_map` check of `ecc_levels`; `commit_profile` caught on the same tree by the PHY model's phase-count check of `commit`; `block_hazard` stopped in its build, for time (known issues) |
| `make test-long`, `bch_dec_long` alone | passed, 424 checks: the decoder pool in the ring and the stream geometry, 176 cases against galois in each (48 at t = 72, 16 at each other level), random traffic with a reset under 11 and 6 jobs in flight, and the throughput pass |
| `make test-long` | every long test but `bch_dec_long` run; `random` fails at seeds 8 and 11 on a status byte with the FAIL bit, which its tag-wrap phase does not mask (known issues); `stream_commit_cost_long` run for the first time, 0.00% lost |
| `dv/run_top.sh --long` (`random` at seeds 8, 9, 11 and 12, `suspend_latency`) and `dv/run_top.sh` (`random`, `suspend`, `commit`), after the FAIL mask of the tag-wrap phase, the R/B# rule of the ready poll and the busy-timeout check of `commit`, on the tree before the soft recovery work | all 8 passed: `random` at seeds 3, 8, 9, 11 and 12, `suspend` (seed 7), `suspend_latency` (seed 21, 32 rounds per profile, worst 403 clocks with the reset profile and 191 with the slow one) and `commit` (seed 7), of which `random` at seeds 3, 8 and 9, `suspend` and `commit` ran past the wall-clock limits of `dv/run_top.sh` on the loaded machine, had those limits lifted, and are judged from their logs by the script's rule; then `random` at seeds 1, 2, 4 to 7 and 10, `suspend` at seeds 1 and 2 and `suspend_latency` at seed 22 (8 rounds, worst 403 and 191 clocks) passed on the same build, run with the script's plusargs, so `random` passes at seeds 1 to 12; at seed 4 a LUN whose last program failed reports FAIL through the tag-wrap phase, which the mask now allows; no round of `suspend` or `suspend_latency` met R/B# rising before the 00h with the CE mate busy |
| `make pnr`, the channel as its parts | `pnf_phy_if` passed; `pnf_seq_ce2` passed in its third detailed routing (setup +635 ps and hold +68.7 ps slow, setup +974 ps and hold +35.6 ps fast), laid out from the sequencer before its soft steps; `pnf_pbuf` passed global routing, and its detailed routing was stopped by the out-of-memory handler (miss, known issues) |
| `make pnr` on the present RTL, entries whose RTL changed since their layout | all ten passed, every net routed with no router violation and no negative slack: `pnf_sched_ch1_ce2` (setup +545 ps and hold +46.5 ps slow, setup +1,373 ps and hold +25.4 ps fast), `pnf_dmover_ch1` (+727 and +51.0 ps slow, +1,188 and +37.0 ps fast), `pnf_axi_master` (+1,121 and +59.8 ps slow, +1,685 and +47.1 ps fast), `pnf_rrm` (+742 and +46.8 ps slow, +984 and +36.2 ps fast), `pnf_sched_lun` (+790 and +52.6 ps slow, +1,041 and +44.1 ps fast), `pnf_cmpl` (+960 and +29.2 ps slow, +1,642 and +22.4 ps fast), `pnf_cfg_ch1` with its soft tables as register-file macros (+1,170 and +64.4 ps slow, +1,685 and +6.1 ps fast), `pnf_seq_ce2` (+667 and +50.3 ps slow, +976 and +36.1 ps fast), `pnf_fe` (+921 and +33.5 ps slow, +1,071 and +23.4 ps fast) and the encoder pool with its LDPC encoder at one channel and `T_LIMIT=8`, `pnf_bch_enc_pool_ch1_t8` (+1,220 and +58.2 ps slow, +1,703 and +23.5 ps fast) |
| `make pnr UNIT=pnf_ldpc_enc` | passed: 25,706 cells, setup +1,386 ps and hold +68.2 ps slow, setup +1,756 ps and hold +31.0 ps fast |
| LDPC, unit and top level | every decoder job of the LDPC unit and top-level tests matches the bit-exact model; the sustained-read targets of the LDPC plan are missed (59.7% against 90%) |
| iteration count of a read stopped in its soft loop, and registered host-port readies (`dv/run_top.sh` with `soft_stop_info`, `port_timing`, `smoke`, `main_path`, `soft_reset_step`, `soft_timeout_step`, `throughput`; `dv/run_stream.sh` with `stream_soft_stop_info`, `stream_port_timing`, `stream_main_path`, `stream_soft`) | all 11 passed; `soft_stop_info` and `stream_soft_stop_info` failed before the data mover's repair (info bits 13:8 read 0 after a stop in soft steps 1 and 2) and `port_timing` before the AXI master's (`m_axi_rready` moved half a clock after the rising edge); throughput 96.0% on every channel, release tail 512 to 551 clocks |
| input-to-output paths of the top ports (`syn/syn_unit.sh` and OpenSTA on `pnf_axi_master`, `pnf_cfg`, `pnf_phy_if`, `pnf_chan`, `pnf_fe`, `pnf_stream_if`, `pnf_cmpl`) | only `m_axi_rready` and `m_axi_bready` had one, and after the repair `pnf_axi_master` has none |
| soft-decision recovery, ring build (`dv/run_top.sh` with the twelve `soft_` tests, `recovery` and `die_reset`) | all 14 passed without coverage; 154 soft decode jobs and 924 combine jobs checked against the bit-exact model, none differ |
| soft-decision recovery, stream build (`dv/run_stream.sh` with `stream_soft` and `stream_ldpc_main_path`) | both passed without coverage; 13 soft decode jobs and 91 combine jobs checked against the bit-exact model, none differ |
| soft-decision recovery, unit level | `ldpc_soft` 146 passed (grant bench and data bench against the NAND model's soft bits), `ldpc_dec` 95 (543 long), `ldpc_pool` 46, `rrm` 49,945 checks, `dmover` 3,092,693, `sched` 78 runs, `seq` 170, `cfg` 351, `chan` 75, `fe` 111, `ldpc_model` 33 |
| `make formal`, the soft store's grant (`ldpc_soft_grant`) | proved at four contexts (abc pdr) with its cover task |
| soft loop latency, six strobes, 16 failed slots, tR = 4,000 clocks (`soft_latency`) | 67,822 clocks from the center feature write to the completion, 77,103 from the submission; no target |

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL by unit, the file lists of the ring build (`pnf_ring.f`) and the stream build (`pnf_stream.f`), lint waivers |
| `include/` | register header `pnf_regs.h` |
| `dv/unit/` | unit testbenches, one `run.sh` each |
| `dv/tb/`, `dv/tests/`, `dv/refmodel/` | top-level testbench, tests and reference model |
| `dv/models/` | NAND LUN, PHY, AXI memory and AXI4-Lite models |
| `doc/` | specification (`interface.rst`), microarchitecture, unit documents, design review, verification plan, known issues |
| `syn/` | elaboration, synthesis and timing scripts and constraints |
| `model/` | Murphi models of the scheduler |
| `scripts/` | lint, elaboration, test and mutant runners, BCH table generators, formatter flags |

## Use

| command | what it does |
|---|---|
| `make test` | runs every suite in `dv/suites.txt` and ends with `N passed, N failed` |
| `make lint` | Verilator `-Wall` and slang on every shipped build (`lint-ring`, `lint-stream`), and a check that `verible-verilog-format` with the flags of `scripts/verible_format.flags` would change no RTL file (`lint-format`) |
| `make format` | rewrites every RTL file with `verible-verilog-format` and the flags that `make lint` checks |
| `make elab` | Yosys elaborates each unit and the top of every shipped build and fails on latches, logic loops, conflicting drivers and undriven nets |
| `make mutants` | applies the mutants of `dv/mutants.csv` for the suites in `MUTANT_SUITES` and runs each against its suite, or against the tests of that suite that its row names |
| `make test-long` | runs the long suites of `dv/suites_long.txt` (further top-level seeds, long measurements, the decoder's long mode), outside CI |
| `make model` | runs the Murphi models (Debian package `rumur`), outside CI |
| `make synth` | synthesizes the ring build on ASAP7 unit by unit (the scheduler from its parts) and times the top with every unit netlist |
| `make synth-stream` | the same for the stream build, every unit at the stream top's parameters |
| `make coverage` | builds and runs every suite (or `SUITES=...`) with Verilator line and user coverage and reports the line and branch coverage of the RTL per unit and in total, with the SVA cover points of the top-level tests |
| `make coverage-report` | the same report on the coverage files of the last run (`make test COVERAGE=1`) |
| `make formal` | runs the SymbiYosys proofs of `dv/formal` (the scheduler's command table, the whole scheduler at one channel, the configuration epochs, the soft store's grant) and fails on any task that does not end PASS |
| `make formal-long` | runs the widened scheduler check to 25 clocks, outside CI |
| `make pnr` | stock OpenROAD flow on ASAP7 for every unit of `syn/pnr/units.txt` (`UNIT=name` for one, `PNR_JOBS=N` to run N units side by side), whole under 40,000 cells, at reduced sizes (`pnf_sched` at one channel of two CEs and 16 tags, `pnf_dmover` at one channel, `pnf_cfg` at one channel with its soft tables as macros, `pnf_bch_enc_pool` at one channel and one encoder slot with `T_LIMIT=8`) or as parts (`pnf_bch_dec` with its Berlekamp-Massey and Chien stages at `T_LIMIT=16` and `T_LIMIT=8`, `pnf_chan` as its sequencer at two CEs, PHY interface and page buffers) otherwise, outside CI; fails unless every net is routed, the router reports no violation and setup and hold slack, recovery and removal of `rst_n` included, are non-negative at the slow and fast corners |
| `make gls` | synthesizes every unit of both builds, simulates each netlist in Icarus from X through reset and checks that its control outputs are known, then makes the top-level runs of `syn/gls/top_runs.txt` with units as netlists (or one run of the `GLS_TOP_UNITS` of the `GLS_TOP_BUILD` chip with `GLS_TESTS`), outside CI |
| `make planted` | applies each deliberate test bug and RTL fault of `dv/planted.csv` to a copy of the tree and checks that its top-level test fails on the named check, outside CI |
| `syn/syn_unit.sh TOP FILE...` | synthesizes and times one unit on ASAP7 |

`.ci/run` installs galois and ldpc, and ccache where it is missing, and runs the test
command of this table through its suite runner: the whole-chip builds start
first, `make lint`, `make elab`, `make formal` and the unit suites run beside
them, the mutants of each unit suite start as soon as that suite has passed,
and the top-level suites run on the early builds. Every
test build collects coverage, and `make coverage-report` runs last on the
suites' coverage files. It ends with each
step's wall-clock and CPU time and `N passed, N failed`. Tests listed in
`dv/known_issues.txt` run but do not fail the run.

## Features

Built and tested at unit level:

- configuration bank with two banks per channel, epoch, commit and copy refused
  while the shadow bank is busy, 128-word sequence tables of both banks in one
  one-port RAM per channel with the sequencer's fetch first, reset contents
  with the basic, LUN-addressed, multi-plane, retry-read and restore programs
  and 65 free words, loaded after reset (`cfg` suite)
- front end with 256 tags, intake checks, command RAM, interrupt coalescing,
  submission and completion rings with completions written in bursts of up to
  eight entries and four bursts in flight, completion unit with per-LUN error
  counters (`fe` suite)
- die scheduler at 320 MHz: the picked LUN's state copied a stage ahead of the
  commit, stale picks cancelled, commits and retires written a clock later,
  atomic per-block chaining, read bypass with a bypass limit,
  a pick that rotates by tag so that no head is passed by more than 255
  dispatches, a read handed to its sequencer only after its buffer assignment,
  the restore owed by a retry loop kept as a record with its own bank count,
  buffer reservation and program staging, target-scope holds, die reset and
  automatic reset after a timeout (also between two retry steps), abort and
  offline sweeps with SWEEP_BUSY cleared by the last marked entry, erase and
  program suspension with its limits and no suspend once a pair's half has
  ended, the next free page buffer of a channel
  for a read waiting to suspend, retry dispatch with one recovery per CE, a
  retry loop that holds only its own LUN when its entries have LUN scope and
  lets the CE mate's running operation be suspended for a read until it
  starts when they have target scope,
  multi-plane pairs of reads, programs and erases with each half completing on
  its own (`sched` suite, Murphi models)
- channel sequencer with two contexts per LUN, 256-clock data chunks with at
  most one busy poll between two chunks and a started page first, 06h and
  85h reselection, 78h polling, busy timeouts, die reset, suspend with one bus
  hold, multi-plane read, program and erase pairs with per-plane status,
  scrambler (`seq` and `chan` suites)
- PHY interface driven from per-profile phase tables, page buffers with the
  NAND side first (`phy_if`, `pbuf` suites)
- data mover with scatter-gather, program staging, in-order host writes,
  host-memory error handling, AXI4 master with 32 outstanding bursts, read
  recovery manager (`dmover`, `axi_master`, `rrm` suites)
- BCH encoder and decoder pools with t chosen per job from 8 to 72, matched
  against galois (`bch_enc`, `bch_dec` suites)
- stream interface with the tag sequence, data requests and slot packets, and
  the whole requested page owed by the host after an abort (`stream` and
  `stream_top` suites)
- LDPC code (7 x 64 base matrix of 144-bit circulants, no 4- or 6-cycle, table
  written by `scripts/ldpc_code.py`), its bit-exact Python model checked
  against numpy, galois and the `ldpc` package (`ldpc_model` suite), an LDPC
  encoder beside each BCH encoder (`ldpc_enc` suite), the layered min-sum
  decoder matched bit for bit against the model (`ldpc_dec` suite), and the
  decoder pool with first-pass jobs ahead of retry jobs and a bound of 16
  passes (`ldpc_pool` suite)
- soft-decision recovery: per-LUN soft tables of a center and up to six strobe
  entries, `SOFT_LEN` and `SOFT_MAG` in both banks, the soft loop after the
  retry loop of an LDPC read, the soft store of 16 slots with its age-ordered
  grant (proved in `make formal`), the combine of each strobe into sign and
  count, and soft decode jobs that write every message word (`ldpc_soft`,
  `rrm`, `dmover`, `sched`, `seq`, `cfg`, `ldpc_dec` and `ldpc_pool` suites)

End to end on the ring build, with the NAND, PHY and AXI memory models and the
reference model (`top` suite): register reset values and access rules,
READ_ID through the rings and interrupt coalescing (`smoke`); program, read back, erase, read ID and
status on all eight channels with SG lists and direct buffers, scrambling on
and off, a read passing a program queued to another block (`main_path`); reset under traffic and first-clock accesses
(`reset`); design-review cases DR-1 to DR-3 (`review`); sustained reads
(`throughput`); malformed descriptors that point into queued commands'
buffers (`invalid_pointers`); random reads, programs, erases, suspensions,
commits, errors and back-pressure on every channel (`random`); the rotating
pick (`fair_pick`); erase and program suspension with the suspend limit on a
third erase suspension and the suspend latency (`suspend`); profile, sequence
table and retry table commits on one live channel, a profile commit during a
read's data-out and the commit cost (`commit`, `commit_tables`,
`commit_cost`); read recovery with a retry-table commit in step five, target
scope and per-die error counts (`recovery`); every t from 8 to 72 with errors
past t decided by galois (`ecc_levels`); die reset mid-program with reads
queued, after a busy timeout, during data-out and between retry steps
(`die_reset`); a channel taken offline with 40 commands queued and an abort
with a staged program (`abort`); fail, write-protect and timeout statuses
(`status`); multi-plane read, program and erase pairs with a failing half and
aborts (`pairs`); pairs under suspension, busy timeout and die reset, a read
meeting an erase pair's terminal events and a read waiting on a program pair
(`pair_faults`); a restore owed after a die reset in a retry step with copies
and shadow writes refused until it ends (`owed_restore`); intake during a
restore (`restore_intake`); the closure review cases (`closure_picks`,
`closure_epochs`); read, program and erase pairs, erase suspension and read
retry at once on one channel on the reset contents (`all_features`); sustained
reads with 300 clocks of host memory latency (`throughput_latency`); a read suspending an erase while its CE mate runs a retry loop (`suspend_retry_mate`); reads chained to one block inside a suspension (`suspend_chain`); slots that galois decodes to another codeword at t = 8, 40 and 72 (`ecc_miscorrect`); an erase or program that ends at swept clocks around a read's arrival (`suspend_sweep`); a busy timeout while status polls run (`timeout_poll`); the bypass limit at its reset value and three written values (`bypass_limit`); a busy timeout of the CE mate between two retry steps of a read (`timeout_retry`); the AXI master's 32 outstanding bursts, reached by program staging under 300 clocks of latency and checked in every test (`outstanding_bursts`); intake stopped with every tag held by long erases and 300 reads queued, then resumed (`tag_exhaust`); commands to a CE whose `CE_ENABLE` bit is clear, commands accepted before it was cleared, and the CE enabled again (`ce_enable`); a die reset that times out, LUN_FAILED and the clear of the failed mark (`lun_failed`); a read of the block being erased, which waits for the erase's end without a suspend (`erase_block_read`); tWB and tRR of a committed profile with large values (`trr_twb`). Every test checks that each accepted tag completes once and compares the
read data with the reference model. The PHY and NAND models check the epoch of
every cycle of a command sequence, except 78h status polls and idle cycles
(see the known issues), and the PHY model checks every setup, hold and gap
count of the active profile, tWB and tRR included.

End to end on the stream build (`pnf_stream_top`, file list
`rtl/pnf_stream.f`, four channels of four CEs, two decoders) with the same
models and reference model (`stream_tests` suite): main path on all four
channels at every t, the staging-order review case, random traffic with
back-pressure on every stream, reset in mid-traffic with an offer on every
port in the first clock after it, and sustained reads. The same build runs
read, program and erase pairs, erase suspension, read retry and commits of
the sequence table, the retry tables and a profile on one live channel while
the host holds back the read-data and completion streams
(`stream_all_features`), and the five corner cases: a
profile commit during data-out (`stream_commit_dout`), a retry-table swap in
step 5 (`stream_retry_swap`), the suspend limit on the third suspension
(`stream_suspend_limit`), FFh to a LUN mid-program with reads queued
(`stream_die_reset`) and a channel taken offline with 40 commands queued
(`stream_offline`). Program and erase fails, write protect, busy timeouts and
uncorrectable slots run in `stream_status`, the commit cost in
`stream_commit_cost`, and an abort while the host still owes a program's
page in `stream_abort_owed`.

LDPC end to end, with the bit-exact model checking every decoder job that
the tests make: programs and reads on all eight channels (`ldpc_main_path`),
BCH and LDPC traffic on one channel (`ldpc_mixed`), reads with the other code,
UNCORRECTABLE after the retry loop (`ldpc_wrong_code`), a retry loop that
decodes at step 3 (`ldpc_retry`), and in the stream build the main path
(`stream_ldpc_main_path`). The sustained-read tests `ldpc_throughput`,
`ldpc_erased_load` (design-review row LD-4) and `stream_ldpc_throughput` run
and are listed as failing in `dv/known_issues.txt`, because the decoders miss
the plan's throughput.

Soft-decision recovery end to end, with the job monitor checking every
combine and soft decode job against the bit-exact model and the NAND model's
soft errors and strobe-only flips: a page whose every slot fails hard decoding
and every retry step and is recovered (`soft_recover`), a loop with slots that
still fail (`soft_partial`), a commit during soft step 2 (`soft_commit`), a die
reset and a busy timeout during a soft step (`soft_reset_step`,
`soft_timeout_step`), three channels asking for the store at once beside
reads and programs (`soft_three_channels`), `SOFT_LEN` 0, 1 and 6
(`soft_len`), a read pair with one half going soft (`soft_pair`), an offline
during a loop (`soft_offline`), the design-review rows LD-1 to LD-3
(`soft_ld1`, `soft_ld2`, `soft_ld3`), and three reads waiting for the store at
once while another channel holds it (`soft_store_queue`). In the stream build `stream_soft` runs a
soft recovery with back-pressure on the read-data and completion streams.
Reads stopped by a die reset or a busy timeout in a retry or soft step must
report the iteration count of their last complete decode pass
(`soft_stop_info`, `stream_soft_stop_info`).

Port timing: with every input presented half a clock late, no output of
either top may change away from the rising clock edge, so that no ready or
valid follows an input within the clock (`port_timing`, `stream_port_timing`).

## Measured results

| measurement | target | result | measured by |
|---|---|---|---|
| data bus busy, ring build, sustained reads, all eight channels, four LUNs per channel on separate CEs, tR 4,000 clocks, 16 KiB pages | 90% on every channel | 96.0% on every channel | `make test` (`top` suite, `throughput`) |
| buffer release tail at the top level, every page of the window | 1,000 clocks | 512 to 551 clocks | `make test` (`top` suite, `throughput`) |
| data bus busy, ring build, sustained reads as above with 300 clocks of host memory latency on reads and writes and 5% back-pressure on every AXI channel | 90% on every channel | 93.5% on the lowest channel | `make test` (`top` suite, `throughput_latency`) |
| completions posted per 1,000 clocks, ring interface alone, 300 clocks of write latency | none set | 97 (3 with the earlier writer of one entry at a time) | `make test` (`fe` suite, `tb_pnf_ring_if`) |
| data bus busy, stream build, same traffic on all four channels | 90% on every channel | 96.0% on every channel | `make test` (`stream_tests` suite, `stream_throughput`) |
| commit cost, data bus busy lost by channels 1 to 7 while channel 0 copies its bank, rewrites a whole profile, the read, program and erase programs and 15 retry entries and commits, under sustained reads | under 1% | 0.00% to 0.01% (96.03% without, 96.03% with 4 commits) | `make test` (`top` suite, `commit_cost`) |
| commit cost, long run, 30 commits | under 1% | 0.03% at most | `make test-long` (`commit_cost_long`) |
| commit cost, stream build, data bus busy lost by channels 1 to 3 while channel 0 copies its bank, rewrites a whole profile, the read, program and erase programs and 15 retry entries and commits, under sustained reads | under 1% | 0.00% (96.03% without, 96.03% with 4 commits) | `make test` (`stream_tests` suite, `stream_commit_cost`) |
| commit cost, stream build, long run, 30 commits, 16 reads per LUN | under 1% | 0.00% (96.03% without, 96.23% to 96.26% with) | `make test-long` (`stream_commit_cost_long`) |
| commit cost on programs, program throughput of channels 1 to 7 (four LUNs per channel on separate CEs, tPROG 8,000 clocks, 320 MHz) with and without 23 commits on channel 0 | under 1% | 432.1 to 433.4 MB/s per channel both ways, 0.00% lost | `make test-long` (`commit_cost_programs`) |
| intake wait during a read's restore of retry entry 0, READ_ID doorbell to its 90h on an idle channel | none set (the test fails above the wait with no restore plus 300 clocks) | 41 clocks worst with a 30,000-clock restore running, 41 clocks with none | `make test` (`top` suite, `restore_intake`) |
| suspend to read command at the top level, CE mate erasing, three other CEs streaming, reset and slow profile | 600 clocks | 196 clocks (reset profile, channel 6) and 191 clocks (slow profile, channel 7), three rounds each | `make test` (`top` suite, `suspend`) |
| same, eight rounds on every channel, reset profile on channels 0 to 3 and slow profile on channels 4 to 7 | 600 clocks | 403 clocks (reset profile) and 191 clocks (slow profile), erase suspended in all 64 rounds | `make test-long` (`suspend_latency`) |
| suspend to read command, read to an erasing LUN while its CE mate runs a retry loop of LUN-scope entries, eight points of the loop on eight channels | 600 clocks | 204 clocks worst (channel 5), erase suspended in all 8 rounds | `make test` (`top` suite, `suspend_retry_mate`) |
| suspend to read command, stream build, one read at a time to an erasing LUN, suspend limits 3 and 2, host back-pressure on read data and completions | 600 clocks | 91 clocks in each of 7 suspensions | `make test` (`stream_tests` suite, `stream_suspend_limit`) |
| suspend to read command, the end of an erase or program placed from just before the read's arrival to 135 clocks after it in steps of 3, and at 600 and 3,000 clocks, 14 rounds on each channel | 600 clocks | 191 clocks worst, suspended in 29 of 56 erase and 28 of 56 program rounds | `make test` (`top` suite, `suspend_sweep`) |
| busy timeout with 78h polls every 200 clocks, FFh of the die reset after the timeout, four points of the poll interval | one poll interval and one poll segment late at most | FFh 139 to 169 clocks after the D0h and the timeout (60 clocks with R/B# and no polls) | `make test` (`top` suite, `timeout_poll`) |
| data bus busy, one channel alone | 90% | 96.1% | `make test` (`chan` suite, `tb_pnf_chan_perf`) |
| suspend to read command, CE mate busy, other CEs streaming, channel level | 600 clocks | 396 clocks (reset profile), 418 (two-clock data cycle), worst of 8 rounds each | `make test` (`chan` suite, `tb_pnf_chan_perf`) |
| program throughput, one channel, four LUNs on separate CEs, tPROG 30,000 clocks, at 320 MHz, sequencer alone | none set | 527 MB/s single-plane, 774 MB/s in plane pairs | `make test` (`chan` suite, `tb_pnf_chan_perf`) |
| program throughput at the top level, 16 programs on one LUN, tPROG 8,000 clocks, at 320 MHz | none set | 363.5 MB/s single-plane, 504.1 MB/s in plane pairs | `make test-long` (`pairs_throughput`) |
| buffer release tail at 90% load on eight channels | 1,000 clocks | 803 clocks | `make test` (`dmover` suite, `+throughput`) |
| host write capacity of the data mover | 0.95 beats per clock | 0.998 | `make test` (`dmover` suite, `+capacity`) |
| decoder against galois, 0 to t+8 errors | same correction or failure | same in all 66 cases of every level (12 at t = 72, 9 at t = 8 and t = 40, 6 at each other level), t + 1 and t + 8 errors among them; in the long mode the same in all 176 cases (48 at t = 72, 16 at each other level) of both the ring and the stream geometry, of which galois and the decoder fail the same 87 | `make test` (`bch_dec` suite), `make test-long` (`bch_dec_long`) |
| encoder against galois | same parity | every t | `make test` (`bch_enc` suite) |
| LDPC encoder, parity of 12 LDPC slots in both encoder slots beside BCH jobs | H c = 0 over GF(2) and the parity of a systematic solve in galois | same parity | `make test` (`ldpc_enc` suite) |
| LDPC decoder against the bit-exact model, 0 to 80 errors, limits 0 to 63, back-pressure | same outcome, iterations, corrections and written words on every job | 34 jobs twice, every one the same; 494 checks in the long mode | `make test` (`ldpc_dec` suite), `make test-long` (`ldpc_dec_long`) |
| LDPC decoder jobs of the top-level tests against the bit-exact model | every job the same | 1,152 (`ldpc_main_path`), 208 (`ldpc_mixed`), 208 (`ldpc_wrong_code`), 122 (`ldpc_retry`), 3,072 (`ldpc_throughput`), 384 (`stream_ldpc_main_path`) and 3,840 (`stream_ldpc_throughput`) jobs, none differ | `make test` (`top` and `stream_tests` suites) |
| bit-exact model against the `ldpc` package's min-sum decoder (serial schedule, scale 0.75), 1,000 slots of 0 to 80 errors | same codeword where both decode | 821 decoded by the model and 881 by the package, all 821 the same | `make test-long` (`ldpc_model_long`) |
| LDPC iterations at the design load (36 errors in every slot, hard magnitude 4), 2,000 slots | none set (sets the decoder width and the hard limit) | mean 6.76, 99th percentile 10, 1 of 2,000 failed at limit 63 | `make test-long` (`ldpc_model_long`) |
| soft loop latency, six strobes, 16 failed slots, tR = 4,000 clocks | none set | 67,822 clocks (212 us) from the center step's feature write to the completion, 77,103 clocks from the submission | `make test-long` (`top_long`, `soft_latency`) |
| LDPC decoder time per slot at the design load | 144 clocks on average (LDPC plan) | about 234 clocks (35 clocks per iteration at seven circulants per clock), missed | `make test` (`ldpc_dec` suite, back-to-back pass) |
| data bus busy, ring build, sustained LDPC reads at the design load, all eight channels | 90% on every channel (LDPC plan) | 59.7% on the lowest channel, release tail 4,657 clocks against 1,000, missed | `make test` (`top` suite, `ldpc_throughput`) |
| same on seven channels while channel 0 reads an erased page through its whole retry table (LD-4) | 90% (LDPC plan) | 62.2% on the lowest channel, missed | `make test` (`top` suite, `ldpc_erased_load`) |
| data bus busy, stream build, sustained LDPC reads at the design load | 90% (LDPC plan) | 59.5% on the lowest channel, missed | `make test` (`stream_tests` suite, `stream_ldpc_throughput`) |
| LDPC decoder, synthesis before placement at 320 MHz | 0 ps or more | 622,099 cells, 20,000 flip-flops, setup +1,297 ps, hold +45 ps | `make synth` (`pnf_ldpc_dec`), made at commit 4741111 |
| encoder pool with its LDPC encoders, same conditions | 0 ps or more | 170,706 cells, setup +1,338 ps | `make synth` (`pnf_bch_enc_pool`), made at commit 4741111 |
| configuration bank at the ring build's size, same conditions | none set | 442,998 cells and 81,500 flip-flops, 65,536 of them in the soft tables, which at 4,096 bits each are built from flip-flops instead of macros (known issues) | `make synth` (`pnf_cfg`), made at commit 4741111 |
| per-block order, table contents and eligible counts of the scheduler's command table, one channel, four tags, two LUNs, two blocks | proved at a small size | unbounded, k-induction (k = 3) | `make formal` (`sched_table prove`) |
| whole scheduler, one channel, one CE, four tags, no suspension, pairs, recovery or resets: a command goes to the sequencer once and only after its commit | proved at a small size | unbounded, abc pdr | `make formal` (`sched_whole dispatch`) |
| same size: a tag retires once and within 5 clocks of its end | proved at a small size | unbounded, k-induction (k = 8) | `make formal` (`sched_whole retire`) |
| same size: an eligible head is passed over by at most 3 commits of other tags of its LUN and group | proved at a small size | unbounded, k-induction (k = 8) | `make formal` (`sched_whole pick`) |
| same size: an eligible head on a free LUN, CE mate and channel sees a commit on its LUN within 42 clocks while no event, record, release, mark or epoch change arrives, the completion unit is ready and no staged program waits for its data | proved at a small size | unbounded, k-induction (k = 17) on a bound of 16 clocks, with the invariants proved by `sched_whole pick` assumed, 87 s of CPU time and 279 s of wall-clock time on a loaded machine (see the known issues) | `make formal` (`sched_whole live`) |
| same size with suspension, pairs, busy timeouts, die resets, failed LUNs, retry steps and restores: a command goes to the sequencer once and only after its commit, a tag retires once and within 5 clocks of its end, and an eligible head is passed over by at most 3 commits | proved at a small size | bounded, 20 clocks | `make formal` (`sched_wide bounded`) |
| same, to 25 clocks, past the end of a restore | proved at a small size | bounded, 25 clocks, 676 s of CPU time and 3,063 s of wall-clock time on a loaded machine | `make formal-long` (`sched_wide deep`) |
| epoch commit of the configuration bank, two channels: epoch moves only on its own channel's commit, a busy shadow bank refuses commit, copy and writes, busy and active banks never change | proved at a small size | unbounded, k-induction (k = 3) and abc pdr | `make formal` (`cfg_epoch banks`, `cfg_epoch transfers`) |
| layout at 320 MHz, slow and fast corners, port delays counted from a flip-flop of the unit: 24 of the 27 entries of `syn/pnr/units.txt`, units whole or at the reduced sizes it gives (`pnf_sched` at one channel of two CEs and 16 tags, `pnf_cfg` and `pnf_dmover` at one channel, the encoder pool and BCH decoder stages at lower t, the channel's PHY interface and its sequencer at two CEs, the LDPC encoder, the LDPC decoder's reader, input stages and fill, the decoder port arbiter), `pnf_bch_dec_syn` and `pnf_cmpl` at 25% and the port arbiter at 10% utilization | every net routed, no router violation, slack 0 ps or more | routed, 0 violations, worst setup +545 ps (`pnf_sched_ch1_ce2`) and worst hold +22.3 ps (slow), worst hold +6.1 ps (fast, `pnf_cfg_ch1`), worst removal of `rst_n` +22.3 ps (slow), each on the present RTL; misses: `pnf_pbuf` (the channel's page buffers) and `pnf_ldpc_dec_wb` (the LDPC decoder's write-back), whose detailed routings did not end, and `pnf_ldpc_soft` (the soft store), routed with no violation and setup +879 ps but hold -27.7 ps at the fast corner (see the known issues) | `make pnr UNIT=...` |
| unit netlists started from X, control outputs after reset | every control output known | at commit 94ad8bb, 12 of the 13 runs of `pnf_rrm`, `pnf_cmpl`, `pnf_cfg`, `pnf_fe`, `pnf_sched` (stream size only), `pnf_bch_enc_pool` and `pnf_chan` in both builds passed; the ring build's `pnf_cfg` (451,365 cells, 65,536 flip-flops in its soft tables) failed, its Icarus compile past the 3.8 GB limit; at commit 5dd46e7 `pnf_dmover` and `pnf_axi_master` of the ring build passed, and at commit 8a602bf `pnf_dmover` of the stream build, `pnf_ring_if`, `pnf_stream_if` and the ring build's `pnf_cfg` at four channels (225,971 cells) passed; `pnf_ldpc_soft` and `pnf_dec_port_arb` (commit 8cf3471) and `pnf_ldpc_dec_pool` with one decoder (commit 624d31d, 641,163 cells, 10 GB Icarus limit) passed in both builds; the BCH decoder pools passed on a tree from before the LDPC work and were not run again | `make gls` |
| `smoke`, `main_path`, `reset`, `random`, `status`, `abort` with `pnf_ring_if`, `pnf_rrm`, `pnf_cmpl`, `pnf_fe` and `pnf_axi_master` as netlists | pass | at commit 8a602bf, `smoke` passed (131,460 cells, 12,986 clocks, 1,097 checks); the six tests passed on a tree from before the LDPC work, and the other five were not run since | `make gls` (`ring_host`) |
| `smoke`, `main_path` and `ldpc_main_path` with `pnf_bch_enc_pool` (two BCH and two LDPC encoders, 175,004 cells) as a netlist | pass | at commit f6d5d3e, pass: 12,986, 149,481 and 125,090 clocks, all 512 LDPC slots programmed through the netlist are codewords of the bit-exact model | `make gls` (`ring_enc`) |
| `stream_main_path` and `stream_review` with `pnf_stream_if`, `pnf_fe`, `pnf_rrm`, `pnf_cmpl`, `pnf_cfg`, `pnf_chan`, `pnf_dmover` and `pnf_bch_enc_pool` of the stream build as netlists (637,887 cells); the ring build's `pnf_cfg`, `pnf_chan` and `pnf_dmover` are the same RTL and have run as netlists at this size only | pass | pass on the present RTL, judged from the logs after the runner's wall-clock limit was lifted (synthesis document) | `make gls` (`stream_main`) |
| `stream_main_path`, `stream_review`, `stream_random`, `stream_reset`, `stream_all_features`, `stream_retry_swap` and `stream_die_reset` with `pnf_sched` of the stream build as a netlist (299,447 cells); the ring build's scheduler is the same RTL and has run as a netlist at this size only | pass | pass on the present RTL, all seven tests | `make gls` (`stream_sched`) |
| `stream_retry_swap` and `stream_all_features` (pages with injected errors, retry loops) with `pnf_bch_dec_pool` as a netlist at one decoder instead of two, stream build ports (321,386 cells) | pass | pass on a tree from before the LDPC work, not run since | `make gls` (`stream_dec`) |
| `stream_soft` with `pnf_ldpc_soft` and `pnf_dec_port_arb` of the stream build as netlists (10,960 cells) | pass | pass at commit 310e338: 119,444 clocks, 190 checks, 13 soft decode and 91 combine jobs the same as the bit-exact model | `make gls` (`stream_soft`) |
| `stream_ldpc_main_path` with `pnf_ldpc_dec_pool` at one decoder instead of two as a netlist, stream build ports (634,784 cells) | pass | pass at commit 310e338: 134,509 clocks, 167 checks, 384 decoder jobs the same as the bit-exact model; the pick between two decoders and the soft input are not covered | `make gls` (`stream_ldpc`) |
| scheduler pick order | no tag passes a waiting entry twice | 49,393 states, no error | `make model` (`pipe_fair` run) |
| scheduler pick pipeline with its copy stage, cancels and deferred writes | no commit onto a busy LUN, per-block order, exact eligible counts | 578,476 states, no error | `make model` (`pipe` run) |
| one-line RTL mutants caught by their unit suites | 30, at most two waived | 48 of 50 killed, M26 and M36 waived as equivalent | `make mutants` |
| RTL line and branch coverage, every suite | 90% of lines and branches | 99.3% of lines (5,652 of 5,691), 99.0% of branches (2,344 of 2,367), every SVA cover point hit, the 25 of the soft loop among them | `make coverage` |
| `.ci/run` on a clean clone with an empty `HOME`, eight-core machine: lint with the Verible layout check, elab, formal, unit and chip suites, mutants, coverage | half an hour (aim), 45 minutes (limit) | 4,484 s wall-clock and 26,979 s of CPU time, missed: passed, with lint, elab, formal (14 tasks), the unit suites (4,827,868 checks), the mutants (50, M26 and M36 waived as equivalent), the stream and ring suites (81 chip tests) and coverage (99.3% of lines and 99.0% of branches); the listed `stream_ldpc_throughput`, `ldpc_throughput` and `ldpc_erased_load` fail as known. Release 1.0's tree took 2,399 s | `.ci/run` |
| setup slack at 320 MHz, ASAP7 slow corner, before placement, ring build, between flops and with the port budgets | 0 ps or more | +606 ps, inside `pnf_sched` (event register to a channel's bank count); no endpoint fails | `make synth`, made at commit 4741111 |
| setup and hold slack at 320 MHz, `pnf_sched` alone with the port budgets, ring size | 0 ps or more | setup +606 ps (between flops), +385 ps from inputs (the soft store's grant), hold +15 ps | `make synth` (`pnf_sched` and its parts), made at commit 4741111 |
| hold slack, same conditions, ring build | 0 ps or more | +35 ps | `make synth`, made at commit 4741111 |
| standard cells of the ring build | none set | 5.91 million cells, 449,523 flip-flops, 747,245 um² | `make synth`, made at commit 4741111 |
| setup and hold slack, stream build, same conditions | 0 ps or more | +1,006 ps setup, +35 ps hold; no endpoint fails | `make synth-stream`, made at commit 4741111 |
| standard cells of the stream build | none set | 2.99 million cells, 226,057 flip-flops, 378,588 um² | `make synth-stream`, made at commit 4741111 |

The `make synth` and `make synth-stream` rows were made at commit 4741111. The
only change to the RTL since then is one term of the LDPC pool's intake ready,
in the top level. "Synthesis and timing" gives the synthesis and layout
results per unit.

## Known issues

Every feature of the feature list is built and tested at the top level, and
no known issue is a data corruption or a hang. The LDPC decoders miss the
LDPC plan's throughput (about 234 clocks per slot against 144, so sustained
LDPC reads keep the data buses near 60% busy against 90%) and are twice the
plan's size, and `make elab` reads the decoder core as a black box.
`.ci/run` takes over 45 minutes, most of it in the top-level tests, which
simulate the four decoders. `make pnr` has passed 24 of the 27 entries of
`syn/pnr/units.txt`, each on the present RTL. The page buffers (`pnf_pbuf`)
and the LDPC decoder's write-back did not end their detailed routing, and the
soft store was routed with -27.7 ps of hold slack at the fast corner (misses).
The LDPC decoder's core and channel-value store, and the ring and stream
tops, are not laid out. The decoder pools have run top-level tests as
netlists with one decoder only, and the ring build's scheduler and decoder
pools were checked from X at reduced sizes. The Verible layout check keeps
the hand alignment of declarations, ports and assignments as written. The list is
in the known issues document (`doc/known_issues.rst`).
