Known issues
============

Each entry names a missing feature, a missed or unmeasured target, a failing
test or a known weakness, with its reason. Tests listed in
``dv/known_issues.txt`` run in every ``make test`` and are reported there, but
do not fail it.

Failing and unproven tests
--------------------------

Tests listed in ``dv/known_issues.txt`` run in every ``make test`` and are
reported, but do not fail it. Each new top-level test stays listed until it
has passed on the merged tree.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - state
   * - ``top`` suite: ``commit``, ``commit_tables``, ``commit_cost``
     - Each passed once on a build of the commit tests without the last
       scheduler and test changes, with a loss of 0.00% on channels 1 to 7
       for ten commits on channel 0 in ``commit_cost``. They have not yet run
       on the merged tree.
   * - ``top`` suite: ``suspend``
     - Fails on the three latency rounds of channel 7 (slow profile). The
       read to the erasing LUN is never suspended for: no 61h reaches the
       LUN, and the read's 00h comes 5,000 to 10,000 clocks after the erase
       has ended, 32,000 to 38,000 clocks after the read was sent. The cases
       of channels 0 to 6 pass. With the reset profile on channel 6 the 61h
       comes 5,800 to 20,900 clocks after the read was sent. The likely cause
       is that an armed suspend takes effect only in a clock in which the
       sequencer's arbiter grants nothing, and data-out from three other CEs
       leaves few or no such clocks.
   * - ``top`` suite: ``abort``
     - New and not yet run to completion. The builds that held it did not
       finish on a machine loaded far past its core count. Its checks are
       unverified and may still hold testbench errors.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
   * - stream interface mutants
     - The stream interface files are not in ``dv/mutant_units.txt`` yet, so
       no mutant is drawn from them.
   * - multi-plane reads and programs
     - The scheduler pairs erases only. Reads and programs with the
       ``MULTI_PLANE`` flag run as single-plane operations, because pairing
       them needs two buffer reservations, two staged programs per channel and
       a LUN that holds two reads through their retry loops. The sequencer
       runs pairs of every kind and is tested with them at unit level only.
       There is no top-level test of pairs.
   * - coverage and formal targets
     - They join CI once every unit runs at the top level, which is not yet
       the case.
   * - layout (``make pnr``) and full-chip timing
     - Not run. Units are synthesized and timed one by one before placement
       (``doc/units/synthesis.rst``).
   * - ``make synth`` end to end
     - The scheduler has been synthesized from its parts and timed, but the
       whole ring build has not been run through ``make synth`` with it, so no
       path between the scheduler and the other units is timed.

Targets not measured
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - state
   * - commit cost under 1% on other channels
     - ``commit_cost`` (``top`` suite) gave a loss of 0.00% on channels 1 to 7
       for ten commits on channel 0, on a build of the commit tests before the
       last merge. It has not run on the merged tree, and ``commit_cost_long``
       (``make test-long``) has not run.
   * - suspend latency at the top level, slow profile
     - With the reset profile, ``suspend`` (``top`` suite) measured a worst
       figure of 328 clocks over three rounds on channel 6, with the CE mate
       erasing and polled in every round and three other CEs streaming. With
       the slow profile and three streaming CEs no suspension takes place (see
       ``suspend`` above), so there is no figure. With one streaming CE,
       ``suspend_latency`` (seed 21) measured 328 clocks on channels 0 to 3
       (reset profile) and 222 clocks on channels 4 to 7 (slow profile) with
       ``+ROUNDS=2 +STREAMERS=1``, and 328 and 191 clocks with ``+ROUNDS=1
       +STREAMERS=1``, which passed.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
   * - stream command rate
     - ``s_cmd`` takes at most one descriptor every two clocks, because the
       descriptor waits in one register for the front end.
   * - stream write-data rate
     - Each burst of a page costs one clock to match its read in the burst
       table, so a page of 513 beats takes at least 518 clocks on
       ``s_wdata``.
   * - aborted programs in the stream build
     - A program that was asked for its data still needs its whole page on
       ``s_wdata`` after an abort or an offline, because its buffer is held
       until the page has arrived. A host that stops sending stalls the
       buffer and every later page.
   * - stream read-ID bound
     - The limit of four open reads per buffer keeps the head page from
       waiting for a read ID. It matters only when more than six programs
       fetch data at once. With one staged program per channel and no
       multi-plane grouping that should not happen, and the limit has been
       exercised only by the unit bench's model of the data mover.
   * - epoch of a status poll
     - The PHY model starts a new command sequence at every 78h, and the NAND
       model does not tie a status read to an operation, so a 78h poll of an
       operation's busy wait that carried another epoch would not be caught.
       Idle cycles (the profile's gaps) are not checked for their epoch
       either.
   * - retry length in the reference model
     - The reference model keeps one retry length per channel, not per epoch.
       ``commit_tables`` therefore sets the expected status and retry steps of
       the reads on either side of its retry-table commit itself.
   * - suspend latency bound
     - The 600-clock figure is measured on random channel-level and
       top-level cases, not proved.
   * - suspend that finds its operation finished, at the top level
     - The ``suspend`` test ends the operation in the clock its 61h starts on
       the bus, so the suspend program runs against a ready LUN. The narrower
       case of an operation that ends while its suspend waits to start, where
       the suspend sends no cycle at all, is covered by the ``sched`` and
       ``seq`` suites only.
   * - read chained behind a read of the same suspension
     - A read that becomes a chain head only when the read before it on the
       same block is final may lose the race against the resume, which is
       dispatched when no read can be picked. The top-level tests queue reads
       to different blocks, so this order is not checked there.
   * - FAIL during a suspension in the NAND model
     - While a failing erase or program is suspended and the LUN is ready,
       78h shows FAIL together with the suspended bit, because the model sets
       FAIL when the operation starts. The sequencer ignores FAIL when the
       suspended bit is set, so no test depends on it.
   * - busy timeout during polls
     - A poll already running when the timer expires finishes first, so the
       timeout can be late by one poll interval and one poll segment.
   * - sequence table space with pairs
     - The multi-plane code of the reset contents takes addresses 41 to 51,
       which leaves 12 free words. Suspend, resume, retry and retry-restore
       programs together with pairs may not fit, and software must then give
       up pairing in that bank or shorten its programs.
   * - miscorrection at the top level
     - ``ecc_levels`` checks a slot that galois decodes past t against the
       bytes its flips change, but the error bits of the NAND model have never
       given such a slot. Every one of its 81 slots with t + 1 to t + 8 errors
       failed in galois and in the decoder, so that branch of the check has
       not run.
   * - retry and suspend programs in one bank
     - The retry programs of the top-level tests take sequence words 52 to 62
       and the suspend programs 56 to 63, so no test loads both.
   * - ring interface throughput
     - One submission burst and one completion write are in flight at a time,
       so completions are posted at one per host-memory round trip.
   * - encoder reset mid-write
     - A reset while an encoder writes parity can leave part of words 32 to
       35 of the slot written.
   * - simulation cost
     - The chip runs at a few thousand clocks per second in Verilator, most
       of it in the BCH decoder pool and the NAND models, so a top-level test
       of a million clocks takes several minutes.
   * - scheduler at 320 MHz
     - Two paths of ``pnf_sched`` fail at 3,125 ps before placement, both
       through a linear priority encoder over the 256 entries: the sweep
       encoder to the table's LUN counters (-3,002 ps) and the pick encoder
       to ``p3_class_q`` and ``p3_block_q`` (-2,080 ps in
       ``pnf_sched_pick`` alone). The figures are from
       ``syn/syn_top.sh build/synth rtl/pnf_ring.f pnf_sched``. Both encoders
       have since been rebuilt as 16 x 16 trees and the pick gained a rotation
       pointer compare, and the scheduler has not been synthesized again, so
       its slack now is not known.
   * - CI time
     - ``make elab`` elaborates each unit alone and the top with the units as
       black boxes, because a flat elaboration of the chip ran past 30
       minutes. Loops that cross units are found by Verilator's lint of the
       whole chip.
