Known issues
============

Each entry names a missing feature, a missed or unmeasured target, a failing
test or a known weakness, with its reason. Tests listed in
``dv/known_issues.txt`` run in every ``make test`` and are reported there, but
do not fail it.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - reason
   * - ``top`` suite: ``random``
     - Four reads of one page (channel 1, CE 2, LUN 1, block 203, page 0)
       return 16,315 of its 16,384 bytes different from the reference
       model's image, the same way every time, so either the page was
       programmed wrongly or the model expects the wrong version of it. After
       a channel is taken offline, ``CH_STATUS`` still shows SWEEP_BUSY when
       the test reads it. Neither is diagnosed yet.

Tests not yet run
-----------------

``commit``, ``commit_tables`` and ``commit_cost`` of the ``top`` suite and
``commit_cost_long`` of ``make test-long`` are written and build, but have not
been run to completion. They are listed in ``dv/known_issues.txt`` until they
have, so that a failure is reported without failing ``make test``. The planted
run of ``make plant-epoch`` has been run: both models reported the flipped
data-out cycles of channel 6 from clock 40,004 on.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
   * - stream build (``pnf_stream_top``)
     - Its ports and the data-request rule are specified, but the stream
       interface and the stream data path are not written yet. The ring build
       comes first.
   * - multi-plane grouping
     - The scheduler and the sequencer run a pair as two single-plane
       operations. The ``pair_*`` fields of the sequencer op are unused, and
       no top-level test runs a pair.
   * - coverage and formal targets
     - They join CI once every unit runs at the top level, which is not yet
       the case.
   * - layout (``make pnr``) and full-chip timing
     - Not run. Units are synthesized and timed one by one before placement
       (``doc/units/synthesis.rst``).
   * - scheduler synthesis
     - ABC did not finish mapping ``pnf_sched`` within 54 minutes, so it has no
       cell count or slack, and ``make synth`` does not finish.

Targets not measured
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - state
   * - commit cost under 1% on other channels
     - Measured by ``commit_cost`` (``top`` suite, six reads per LUN) and
       ``commit_cost_long`` (``make test-long``, sixteen reads per LUN), which
       have not been run to completion yet, so there is no figure.
   * - suspend latency at the top level
     - Measured at channel level only (328 clocks), because no top-level test
       suspends an erase yet.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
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
   * - die reset between retry steps
     - A die reset that lands while a read waits between two retry steps,
       with nothing of it in the sequencer, does not stop the read. Its loop
       continues and ends with its own restore, so no work runs at a retry
       offset, but the read completes with its decoded status instead of
       ABORTED_BY_RESET.
   * - suspend latency bound
     - The 600-clock figure is measured on random channel-level cases, not
       proved.
   * - busy timeout during polls
     - A poll already running when the timer expires finishes first, so the
       timeout can be late by one poll interval and one poll segment.
   * - ring interface throughput
     - One submission burst and one completion write are in flight at a time,
       so completions are posted at one per host-memory round trip.
   * - encoder reset mid-write
     - A reset while an encoder writes parity can leave part of words 32 to
       35 of the slot written.
   * - simulation cost
     - The full chip took about 12 minutes to build in Verilator and ran at
       about 1,000 clocks per second, most of it in the BCH decoder pool. The
       pool now verilates to 4 MB of C++ instead of 97 MB and idles at a
       sixteenth of its former cost, but the chip figures have not been
       measured again. The CI run is well over its ten-minute aim.
   * - CI time
     - ``make elab`` elaborates each unit alone and the top with the units as
       black boxes, because a flat elaboration of the chip ran past 30
       minutes. Loops that cross units are found by Verilator's lint of the
       whole chip.
