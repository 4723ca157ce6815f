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

Suspension
----------

The reset contents hold no suspend or resume program, so the tests that
suspend load them through the shadow bank, commit it and load the other bank
too, so that every later epoch of the channel has them. They sit at the end
of the table, clear of the reset programs, and both act on the row of the
suspended operation:

=========  ====================================================================
entry      program
=========  ====================================================================
suspend    pc 56 to 60: CMD 61h, ADDR row, WAIT_READY ``TO_SUSPEND``,
           STATUS_POLL 78h recorded without a loop, END
resume     pc 61 to 63: CMD D2h, ADDR row, END
=========  ====================================================================

The NAND model takes 61h and D2h with three row cycles. For every LUN a test
watches, it records each 00h with its row and the number of the suspension it
fell in (0 when no operation was parked), the clock at which each erase or
program busy time ended, and every suspend and resume command. The reference
model (``pnf_ref_suspend_plan``) gives the suspension each read must fall in
from ``SUSPEND_LIMIT`` and ``READS_PER_SUSPEND``. Reads that arrive one at a
time, each after the previous one completed, take one suspension each up to
the limit. Reads queued together fill each suspension up to
``READS_PER_SUSPEND``. Every later read runs after the operation has ended.

The suspend latency is the time from the end of the model's suspend busy time
to the read's 00h, measured in clocks by the NAND model. It is measured with
the CE mate programming back to back and reads streaming data out on three
other CEs of the channel, under the reset profile and under a slow profile
written to the shadow bank and committed. A round fails when the figure reaches
600 clocks, and each test prints its worst figure per profile on a
``SUSPEND_LATENCY`` line. The slow profile differs from the reset profile in
these fields:

==========================  ==================================================
slow profile field          value
==========================  ==================================================
command cycle phases        5, 4 and 1 clocks
address cycle phases        5 and 4 clocks
data-in cycle               2 clocks
data-out cycle              two phases of 1 clock
status read phases          6 and 2 clocks
``T_WHR``, ``T_ADL``        30 clocks
``POLL_INTERVAL``           200 clocks
==========================  ==================================================

The same rounds check the bus hold of the fast path. The read's 00h must follow
the confirming 78h status read of its LUN directly, its five address cycles
and 30h must follow the 00h, and when the CE mate was busy at the end of the
suspend busy time, the 78h poll that found the LUN ready must come directly
before the confirming status read. A cycle of any other operation in between
fails the round.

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

Tests
-----

``dv/run_top.sh`` builds the testbench once from ``rtl/pnf_ring.f`` into the
folder given as its first argument (``build/top`` by default) and runs the tests
named after it, or the whole table below, each as a plusarg of the same binary
with its fixed seed and its own watchdog. Every simulation starts from random
flop values (``+verilator+rand+reset+2``) and runs with assertions on. A test
passes when it prints ``TEST <name> PASS`` and its log holds no ``%Error``, so a
failing bound assertion fails the test. The script prints one line per test,
the throughput and suspend latency figures and a final ``N passed, N failed``
line, and exits non-zero on any failure. An entry may add plusargs, and an
entry named ``test@label`` runs ``test`` under a log of its own, so that one
test can run at several seeds.

``make test-long`` runs the entries kept out of CI for their length
(``dv/run_top.sh --long``): ``random`` at seeds 11 and 12 with 60 commands per
channel, and ``suspend_latency`` (seed 21), which runs the latency rounds of
``suspend`` on all eight channels at once, eight rounds each, with the reset
profile on channels 0 to 3 and the slow profile on channels 4 to 7.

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
     - 3, 8, 9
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
       read's data writes. At the end ``ERR_COUNT`` of every LUN. The
       suspend and resume programs are loaded on every channel and half of
       the LUNs get random suspend limits, so random reads suspend erases and
       programs, and the run fails if none was suspended. The reads queued
       behind the program in the RESET_LUN case have a suspend limit of 0.
       ``+COMMANDS`` sets the commands per channel of the random phase (14).
     - invariants, error handling, epoch commit, suspension, DR-4, corner
       cases of FFh mid-program and offline with 40 queued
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
   * - ``suspend``
     - 7
     - One case per channel, all at once. Channel 0: an erase suspended for
       one read, then for two reads queued together (two suspensions). Channel
       1: a program suspended for a read, the array page and a read-back
       compared. Channels 2 and 3: the suspend-limit corner with
       ``SUSPEND_LIMIT`` 3 and 2 and one read per suspension, each read sent
       after the previous one completed, then a new erase that is suspended
       again. Channel 4: ten reads queued mid-erase with ``SUSPEND_LIMIT`` 3
       and ``READS_PER_SUSPEND`` 2, and an erase timeout of 30,000 clocks in a
       committed bank, below the time the erase spends parked. Channel 5: an
       erase and a program set to fail, ended by the testbench in the clock
       the suspend's 61h starts on the bus. Channels 6 and 7: three latency
       rounds each, reset and slow profile. Every case checks the suspension
       of each read against the reference model, the number of suspend and
       resume commands, that the operation ended once, its status and the
       read data.
     - erase and program suspension, corner case of the third suspension,
       DR-5, DR-6, DR-8, suspend latency target

Cover points
------------

Every test prints one ``COVER`` line per cover point with its hit count, and
the table gives the test that must hit each one.

========================================  ==========================
cover point                               hit by
========================================  ==========================
every opcode 01h to 07h                   ``random``
reads and programs at every t (1 to 9)    ``random``
direct buffer, SG list of 1, 2 to 31      ``main_path``, ``random``
and 32 entries
scrambling on and off                     ``main_path``, ``random``
submission and completion ring wrap       ``random``, ``reset``
completion ring full                      ``random`` (12 entries)
every status except LUN_FAILED            ``random``
busy timeout and automatic die reset      ``random``
commit of a changed bank under traffic    ``random``
reset in mid-traffic, first-clock access  ``reset``
erase and program suspension              ``suspend``, ``random``
suspend limit reached, reads wait         ``suspend``
suspend latency, reset and slow profile   ``suspend``
========================================  ==========================

Channel abort by ``CH_ABORT``, read retry and multi-plane pairs have no
top-level test yet. Multi-plane pairs are tested at unit level by the
``seq`` and ``chan`` suites (program, read and erase pairs, a failing half of a
program and of an erase pair, write protection, a timed-out read pair and a
reset abort of a busy pair), and the ``chan`` suite measures program throughput
with and without pairing.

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
