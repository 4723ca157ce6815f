Verification
============

The top-level testbench runs the ring build (``pnf_ring_top`` with eight
channels of eight CEs) against behavioral models of everything outside it. The
tests and the reference model are written from the interface specification
alone. Expected values come from the reference model, from the NAND model's
array, or from the specification's own tables, never from the design.

Testbench
---------

``tb_top`` instantiates the block with these models:

==========================  ================================================================
model                       role
==========================  ================================================================
``pnf_axi_mem_model``       sparse 256-bit AXI4 memory behind ``m_axi``, with random
                            back-pressure on every channel, random response latency,
                            reordering of responses between IDs and error responses on
                            chosen address ranges or at a random rate
``pnf_axil_master``         task-based AXI4-Lite master on ``s_axil``
``pnf_phy_model``           one per channel, checks every phase count, control vector and
                            gap against the profile of the cycle's epoch, and drives the
                            NAND targets behind it
``pnf_nand_model_pkg``      NAND targets of two LUNs with sparse arrays, page registers,
                            busy timers, write protect and injected faults
==========================  ================================================================

A write to host memory becomes visible only when its write response is sent.
A completion entry that is posted before the data it reports therefore fails
the data comparison whenever the response latencies reorder the two.

The test program (``pnf_top_test``) acts as the host. It writes descriptors
into a submission ring, rings the doorbell, polls the completion ring by phase
bit and returns the slots through ``CQ_HEAD``. Each command identifier is
unique among the commands in flight, and each command has its own data,
metadata and scatter-gather area in host memory. A read's destination is filled
with a poison pattern before the read is submitted.

Reference model
---------------

``pnf_ref_pkg`` predicts every completion from the descriptors and the
register settings that the test writes. It applies the intake checks in the
order the specification gives them, then the channel's offline and
write-protect state, then the faults that the test injected into the NAND
model. It keeps the history of
every page and block as a list of programs and erases in submission order.
Commands to one block complete in arrival order, so a read is judged against
the last program or erase submitted before it. A program or erase that failed,
timed out or was cut short by a reset leaves the page unknown, and a read of an
unknown or erased page may complete SUCCESS or UNCORRECTABLE without a data
comparison.

For a read of a known page the model gives the status, ``max_corrected`` and
``fail_map`` from the injected bit errors per slot and the command's t. The
comparison covers every host data byte and the metadata pair of every slot
that decoded. The bytes of a failed slot must still hold the poison pattern.

Checkers
--------

These checks run in every test:

* Every descriptor gets exactly one completion, with the command identifier of
  a command in flight and zero in the reserved fields. At the end nothing is
  outstanding, ``SQ_HEAD`` equals the tail, ``CQ_TAIL`` equals the head and
  ``GLOBAL_STATUS.TAGS_FREE`` is 256, so every accepted tag has returned.
* Read data equal the last programmed data unless the completion reports
  UNCORRECTABLE, in which case only the failed slots may differ.
* After a successful program the NAND array holds the host data and metadata
  at the slot layout of the specification, scrambled with the specified
  keystream when the SCRAMBLE flag is set, with FFh padding after the parity.
* No bus cycle of an operation carries another epoch. The PHY model checks this
  within each command sequence, and the NAND model checks it over each LUN's
  operation.
* No LUN receives a command other than status, reset or suspend while busy.
  The NAND model counts every violation.
* Every phase count, control vector and gap matches the profile of the cycle's
  epoch.
* Every AXI4 burst is INCR of 32-byte beats, aligned, and inside one 4 KiB
  page, and ``wlast`` matches the burst length.
* A cycle watchdog (``+WATCHDOG``, 2,000,000 clocks by default) ends a hung
  test as a failure. A command that does not complete within its own limit
  ends the test at once. Either way the log lists the missing commands and
  the host memory and NAND activity seen so far.

The epoch-mix check is itself tested by ``make plant-epoch`` (outside CI).
It runs ``commit`` with ``+PLANT_EPOCH=40000``, which makes ``tb_top`` invert
bit 0 of the epoch that channel 6's PHY model sees from the start of the first
data-out cycle after clock 40,000, and it passes only when the test fails with
channel 6's PHY model and NAND model both reporting cycles of another epoch
inside the running operation. Every test reaches these
checks, because the end of a test, a command that never completes and the
watchdog all end in the same model checks.

Tests
-----

``dv/run_top.sh`` builds the testbench once from ``rtl/pnf_ring.f`` into the
folder given as its first argument (``build/top`` by default) and runs the tests
named after it, or the whole table below, each as a plusarg of the same binary
with its fixed seed and its own watchdog. Every simulation starts from random
flop values (``+verilator+rand+reset+2``) and runs with assertions on. A test
passes when it prints ``TEST <name> PASS`` and its log holds no ``%Error``, so a
failing bound assertion fails the test. The script prints one line per test,
the throughput figures and a final ``N passed, N failed`` line, and exits
non-zero on any failure.

.. code-block:: text

   dv/run_top.sh build/top
   dv/run_top.sh build/top smoke random

.. list-table::
   :header-rows: 1
   :widths: 12 6 52 30

   * - test
     - seed
     - checks
     - covers
   * - ``smoke``
     - 1
     - Pin values during reset and in the first clock after it, the reset
       value of every global, channel and LUN register, both bank views of
       channels 0 and 7 against the reset profile, entry table and sequence
       table, SLVERR on unmapped, read-only, active-view, out-of-range and
       locked registers, one READ_ID with its ID bytes, the interrupt status
       and ``irq``.
     - register map, reset, rings
   * - ``main_path``
     - 2
     - On all eight channels at t = 72: erase, program four pages (direct
       and SG buffers, scrambling off and on), array contents, read back
       through the other buffer kind, READ_ID, READ_STATUS (C0h), erase and
       array check.
     - main path, scrambler, page layout
   * - ``random``
     - 3
     - Random programs, reads, erases, status, ID and malformed descriptors
       on all channels with every t, memory back-pressure and reordering,
       bit errors within t and past t, program and erase failures, random
       initial array pages, small rings that fill and wrap, and copies and
       commits of channel 0's bank under traffic (refused while the shadow
       bank is busy). Then, one channel each: a read and a program that hang
       until the shortened busy timeout of a committed bank, write protect,
       RESET_LUN while the CE mate programs with reads queued behind it, a
       read offset moved by SET_FEATURE, forty queued commands when the
       channel goes offline, and error responses on a program's data and on a
       read's data writes. At the end ``ERR_COUNT`` of every LUN.
     - invariants, error handling, epoch commit, DR-4, corner cases of FFh
       mid-program and offline with 40 queued
   * - ``reset``
     - 4
     - Three resets in mid-traffic. Pins during reset and in the first clock
       after it, a register write and read offered in that first clock and
       accepted only after the bank has loaded, no host memory access before
       the rings are set up, then every page completed before a reset read
       back.
     - reset under traffic, first-clock access
   * - ``review``
     - 6
     - DR-1 (program then read of the same page with doorbell gaps from 0 to
       6,000 clocks), DR-2 (reads and programs interleaved on both LUNs of one
       CE), DR-3 (read on a CE whose other LUN programs, completing before
       it), all with data compared.
     - DR-1, DR-2, DR-3
   * - ``throughput``
     - 5
     - Sustained reads on four LUNs per channel on separate CEs, tR = 4,000
       clocks, t = 72, all eight channels, no back-pressure. Prints each
       channel's data-bus busy fraction (DQ data beats per clock) and the
       largest release tail, from the page's last data-out beat to the write
       response of its metadata beat. A figure below 90% or a tail of 1,000
       clocks or more is reported, not failed.
     - read throughput target, DR-9
   * - ``commit``
     - 7
     - Programs and reads on CEs 4 to 7 of all eight channels throughout. On
       channel 3 a profile with longer phases (two clocks per data beat) is
       copied, staged and committed while a read of CE 0 is between beats
       1,024 and 3,584 of its data-out. The read ends under epoch 0 at one
       clock per beat, the next read of the LUN moves its 4,608 beats under
       epoch 1 in 9,216 clocks, and the PHY model checks at least that many
       epoch-1 cycles against the new profile. While the old bank is busy,
       ``CH_COMMIT``, ``CH_COPY`` and writes to the shadow profile, entry,
       sequence and retry tables respond SLVERR and change nothing, and the
       other channels' ``CH_STATUS`` is unchanged. After the drain the shadow
       bank takes a write and a copy, and a second commit runs the copied
       profile in bank 0. A program under the new profile is checked in the
       array and read back.
     - corner case of a profile commit during data-out, commit refused and
       accepted
   * - ``commit_tables``
     - 8
     - Same traffic. On channel 3 a sequence-table commit changes the
       READ_ID address to 20h, so READ_ID returns the ONFI signature
       (4946_4E4Fh) while channel 4 still returns the ID bytes. Then a
       retry-table commit adds ``EP_RETRY_READ`` and ``EP_RETRY_RESTORE``
       programs and three retry offsets, of which only step 2 reads the
       injected page cleanly. A read dispatched before that commit completes
       UNCORRECTABLE with no retry, the shadow retry writes are refused
       meanwhile, and two reads after it complete SUCCESS with
       ``retry_steps`` 2 and the die's offset restored to entry 0.
     - sequence-table and retry-table commit
   * - ``commit_cost``
     - 9
     - Two runs of the ``throughput`` traffic from reset, six reads per LUN,
       the second with a changed profile phase and retry entry committed on
       channel 0 whenever its shadow bank is free (tried every 3,000 clocks,
       a refused shadow write otherwise). Prints every channel's data-bus
       busy in both runs and fails if any of channels 1 to 7 loses 1% or
       more.
     - commit cost target

Cover points
------------

Every test prints one ``COVER`` line per cover point with its hit count, and
the table gives the test that must hit each one.

========================================  ================================================
cover point                               hit by
========================================  ================================================
every opcode 01h to 07h                   ``random``
reads and programs at every t (1 to 9)    ``random``
direct buffer, SG list of 1, 2 to 31      ``main_path``, ``random``
and 32 entries
scrambling on and off                     ``main_path``, ``random``
submission and completion ring wrap       ``random``, ``reset``
completion ring full                      ``random`` (12 entries)
every status except LUN_FAILED            ``random``
busy timeout and automatic die reset      ``random``
commit of a changed bank under traffic    ``random``, ``commit``, ``commit_cost``
commit during a read's data-out           ``commit``
commit refused while the shadow is busy   ``commit``, ``commit_tables``, ``commit_cost``
sequence-table and retry-table commit     ``commit_tables``
reset in mid-traffic, first-clock access  ``reset``
========================================  ================================================

Channel abort by ``CH_ABORT``, suspension and multi-plane pairs have no
top-level test yet, and read retry runs at the top level only in
``commit_tables``.

``make test-long`` runs ``commit_cost_long``, which is ``commit_cost`` with
sixteen reads per LUN, so that each channel's window runs from its fourth to
its sixtieth completion instead of its twentieth.

Unit suites and mutants
-----------------------

Each unit has its own testbench under ``dv/unit``, listed in
``dv/suites.txt`` with the top-level suite, and ``make test`` runs all of them.
The unit documents give what each suite checks.

``dv/mutants.csv`` holds 30 one-line RTL faults drawn with ``shuf`` from the
units' files (``dv/mutant_units.txt``). Half were drawn from lines that the
drawing script classes as control logic. Each row gives the file, the line,
the old and the new text, and the suite that must catch it. ``make mutants``
applies each fault to a copy of the tree and runs that suite there. A failing
test or an assertion that stops the simulation is a kill. A copy that does not
build, or a run that reaches its wall-clock limit, is reported as such and
fails the target. In the last run all 30 were killed and none is waived.
