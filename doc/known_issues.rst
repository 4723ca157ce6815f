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
   * - ``top_long`` suite: ``suspend_latency``
     - Not run since the scheduler gives a read waiting to suspend the next
       free buffer and the sequencer limits busy polls. Before those changes,
       ``make test-long`` (eight rounds on all eight channels, three streaming
       CEs) suspended the erase in 22 of the 32 reset-profile rounds and in
       none of the 32 slow-profile rounds, for the buffer waits described
       under the suspend buffer rule in ``doc/units/sched.rst``.
   * - ``top`` suite: ``pair_faults``
     - Fails in the sweep of a read against the end of an erase pair (seed
       14). In 6 of 144 rounds, with the read's doorbell 50 or 121 to 126
       clocks after the end of the pair's busy time, the read gets a 61h to
       the ready LUN about 30 clocks after the pair's second status read,
       then the suspend's own status read, and its 00h comes about 150
       clocks late. The sequence table section sends no suspend cycle once
       the operation has ended. Both halves complete SUCCESS, the read
       returns its data and every tag completes once. The timing fits a
       suspend committed between the pair's two terminal events (the
       weakness "suspend between the two events of a pair"). The busy
       timeout of a read, program and erase pair, which sent two automatic
       die resets before the scheduler asked for one reset at the pair's
       last event, passes in the same run, as do the other cases. The
       plusargs ``+PAIRS_CH=7 +SWEEP_FROM=110 +SWEEP_ROUNDS=1`` give the
       failure in one round of about 29,000 clocks.

   * - ``sched`` suite: ``r5_reset_in_retry`` and ``reset_between_steps``
     - Both fail on the bound assertion ``a_busy_rises_active``. The read
       runs on epoch 4 (bank 0), the channel commits to epoch 5, and a die
       reset stops a retry step. The read then retires and its count on bank
       0 is released, so bank 0, now the shadow bank, is free until the owed
       restore is dispatched and counted against it. A copy or a shadow
       write in that gap would be accepted while the read's retry loop has
       not ended (see "owed restore and bank busy" below). While the suite
       has failing tests, CI does not run the scheduler's mutants.

Gate-level checks
-----------------

``make gls`` (outside CI) runs the checks below, described under gate-level
checks in ``doc/units/synthesis.rst``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - check
     - state
   * - reset check at reduced size
     - The ring build's decoder pool (four decoders, 1.3 million cells)
       passed 11 GB in the Icarus compile before it was stopped, and the
       ring build's ``pnf_sched`` (about 420,000 cells) would pass the 3.8 GB
       limit, judging by 3.3 GB at 299,050 cells. The scheduler therefore
       runs at the stream build's size (four channels of four CEs) and the
       decoder pool with one decoder. Logic that exists only at the full
       sizes is not checked.
   * - top-level tests with netlists
     - Only ``pnf_ring_if``, ``pnf_rrm``, ``pnf_cmpl``, ``pnf_fe`` and
       ``pnf_axi_master`` have been netlists in a finished top-level run, in
       the ring build, and their bound checkers were left out. Of the
       top-level tests only ``smoke``, ``main_path``, ``reset``, ``random``,
       ``status`` and ``abort`` have run on those netlists. A ring build with
       the encoder pool as a netlist was stopped in Verilator's front end for
       lack of time, and the decoder pool and the stream build have not been
       run with netlists.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
   * - formal proof of dispatch and progress
     - ``make formal`` proves the per-block order, the eligible counts and the
       marks on the scheduler's command table, and the epoch commit on the
       configuration bank (``doc/verification.rst``, "Formal proofs"). The
       whole scheduler is too large to prove, so that a committed entry is
       dispatched exactly once, that an eligible head is eventually picked,
       and that every accepted entry retires within a bound are not proved.
       They are checked in simulation only.
   * - layout (``make pnr``)
     - Partly run. ``make pnr`` lists 19 units (``syn/pnr/units.txt``), of
       which only those in the layout results of "Synthesis and timing"
       were taken through the flow. The rest were not run for lack of time
       or because their RTL was being changed, as listed under "Not run"
       there. On the shared machine the detailed router takes most of a
       run, and ``pnf_rrm`` (5,213 cells in synthesis) took 132 minutes in
       all at a load average near 30. ``pnf_sched_table`` is listed with a
       ``NUM_TAGS`` parameter that its RTL does not have yet, and the ring
       and stream tops are not laid out at any size.

Targets not measured
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - state
   * - suspend latency at the top level, eight rounds per channel
     - ``suspend`` (``top`` suite, seed 7) measured a worst figure of 196
       clocks over three reset-profile rounds on channel 6 and 191 clocks over
       three slow-profile rounds on channel 7, with the CE mate erasing and
       polled in every round and three other CEs streaming. The erase was
       suspended in every round. The 61h came 2,920 to 5,655 clocks
       (reset profile) and 5,216 to 11,125 clocks (slow profile) after the
       read was sent, the time until the first page buffer of the channel was
       released. The eight-round ``suspend_latency`` run has not been repeated
       since (see above).

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
   * - owed restore and bank busy
     - Found by reading the design, then seen in the ``sched`` suite (above).
       A read whose retry step is
       stopped by a die reset retires and releases its bank count, and the
       restore that its LUN then owes is counted against the read's bank only
       when it is dispatched. If software commits while the reset runs, the
       read's bank is the shadow bank and can be free for a while before the
       restore goes, so a copy or a shadow write in that gap is accepted and
       the restore runs on changed tables. The bound assertion
       ``a_busy_rises_active`` of ``pnf_sched_order_chk`` fires when this
       happens, and the configuration proof assumes that it never does.
   * - intake closed during a read's restore
     - The completion unit posts a read from the data mover's copy of
       ``pnf_rrm``'s final record, which ``pnf_rrm`` sends once the restore
       request has been taken. The scheduler holds that final until the
       restore has ended, and closes intake meanwhile so that a returned tag
       never lands on a live entry. Intake for the whole block therefore
       stops for the restore's busy time whenever a read ends a retry loop.
       Retiring the entry at the final and tracking the restore as an owed
       restore with its own bank count would remove the stall. Seen in the
       top-level ``die_reset`` case of a reset during a restore, whose
       descriptor waited at intake; the stall has not been measured.
   * - bank count of an owed restore
     - A read whose retry step is stopped by a die reset or a timeout retires
       and releases its bank count, and the restore it owes counts against
       the read's bank only from its dispatch. If software commits while the
       reset runs, the read's bank becomes the shadow bank and can be free in
       the clocks between the end of the reset and the restore's dispatch. A
       copy or a shadow write accepted then would change the tables that the
       restore runs on. Keeping the count from the moment the restore is owed
       until its terminal event would close the gap. Found by reading the
       design, not run.
   * - aborted programs in the stream build
     - A program that was asked for its data still needs its whole page on
       ``s_wdata`` after an abort or an offline, because its buffer is held
       until the page has arrived. A host that stops sending stalls the
       buffer and every later page.
   * - stream read-ID bound
     - The limit of four open reads per buffer keeps the head page from
       waiting for a read ID. It matters only when more than six programs
       fetch data at once, which program pairs make possible (two staged
       programs on each of the four channels). The limit has been exercised
       only by the unit bench's model of the data mover.
   * - epoch of a status poll
     - The PHY model starts a new command sequence at every 78h, and the NAND
       model does not tie a status read to an operation, so a 78h poll of an
       operation's busy wait that carried another epoch would not be caught.
       The pins alone cannot tie a 78h to an operation, because READ_STATUS
       sends the same 78h without waiting for ready and a status read may
       reach a busy LUN, so its epoch can differ from that of the operation
       on the LUN. Idle cycles (the profile's gaps)
       are not checked for their epoch either.
   * - commit cost on programs
     - ``commit_cost`` measures the loss on sustained reads only. The other
       channels' program throughput under commits is not measured.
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
   * - busy timeout during polls
     - A poll already running when the timer expires finishes first, so the
       timeout can be late by one poll interval and one poll segment.
   * - suspend between the two events of a pair
     - Between the two terminal events of a program or erase pair a suspend
       can be committed for a waiting read. ``pair_faults`` reaches it at the
       top level with a swept read against an erase pair: the suspend sends
       a 61h to the LUN after the pair's last status read, which the
       sequence table section rules out, and the read is delayed by about
       150 clocks. No completion is lost or duplicated in the rounds run.
       A program pair holds both buffers, so no read can suspend it, and
       that half of the case has not been run.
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
   * - data mover events before the assignment
     - The data mover accepts and drops a sequencer event whose tag no
       context runs. A read's first event must therefore come after the data
       mover has taken the read's assignment. The scheduler may offer the
       assignment in the clock it dispatches the read, and the assignment can
       wait a few clocks for an earlier descriptor fetch, while the read's
       command and address cycles take tens of clocks, so the order holds in
       practice. No assertion checks it. The ``dmover`` unit bench hung when
       its sequencer model aborted a read 32 clocks after its start and 13
       clocks before the assignment was taken, so the model now starts a read
       only after the assignment.
   * - ring interface throughput
     - One submission burst and one completion write are in flight at a time,
       so completions are posted at one per host-memory round trip.
   * - simulation cost
     - The chip runs at about 1,400 to 2,000 clocks per CPU second in
       Verilator with traffic on every channel, and a profile shows no single
       part of the design or testbench that dominates. A top-level test of
       200,000 to 300,000 clocks takes two to four CPU minutes, so long runs
       are kept in ``make test-long``.
   * - scheduler at 320 MHz
     - ``pnf_sched`` fails 3,125 ps before placement after two attempts.
       The best figure is from the second, after the counter update was
       taken from the pick registers and the staged dispatch was given its
       own table port: -831 ps between flops, from the event register
       through the LUN flags and ``commit_ok`` to the table's LUN counters,
       and -1,123 ps from ``cfg_ch_epoch`` with the 938 ps input budget
       (``syn/syn_top.sh build/synth_sched2 rtl/pnf_ring.f pnf_sched``).
       The first attempt gave -918 ps (``make synth``). In both, the parts
       meet timing alone and the tree encoders are on no failing path. In
       the first, every failing path starts at the event register
       (``u_event/ev_q``), passes the event bypass into a LUN's flags and the
       128-to-1 selection of the committing LUN, and ends in the entry table.
       The worst continued through ``commit_ok``, a channel's staged-dispatch
       request, the table's phase-port tag and the table's lookups at that
       tag to the LUN counters (-918 ps, all 4,608 counter bits). A second family
       goes through ``commit_fail`` and the retire port to the table's sweep
       flags (-457 ps), entry state (-392 ps to -159 ps) and the channels'
       bank counters (-104 ps). The pipelining proposed for them registers
       the committing LUN's flags one stage early, takes the counter update
       from the pick registers instead of the phase-port tag, and takes the
       staged dispatch off the commit decision. The last two were built
       before the second attempt. The first, which removes the event bypass
       and the 128-to-1 LUN selection from the head of every failing path,
       was not. The ring build's ``make synth`` figures include the first
       attempt's scheduler, while the stream build meets 3,125 ps by 13 ps
       with it (``make synth-stream``).
   * - cover points without SVA
     - Some rows of the test plan's cover points have no SVA cover point
       (``doc/verification.rst``, "Cover points"): retries on both LUNs of a
       CE, the retry of a read that suspended an erase, FFh with both LUNs
       programming, the place of a die reset in a read, offline with exactly
       40 commands queued, the failing half, retries and aborts of pairs,
       pairing refused and the fair pick. Their tests print them as
       ``COVER`` lines and check most of them themselves, but ``make
       coverage`` does not. The stream build has no SVA cover point.
   * - what line coverage counts
     - Verilator puts line points only in procedural code of modules, so
       continuous assignments and the functions of packages (``pnf_pkg``,
       ``pnf_seq_pkg``, ``pnf_bch_gf_pkg`` and others) are not measured, and
       no toggle coverage is taken. The report lists the RTL files that have
       no point. A line
       counts as covered when any instance in any suite reaches it, so a
       line reached in a unit bench only counts although the chip never
       reaches it.
   * - CI time
     - ``make elab`` elaborates each unit alone and the top with the units as
       black boxes, because a flat elaboration of the chip ran past 30
       minutes. Loops that cross units are found by Verilator's lint of the
       whole chip.
   * - input hold in layout
     - The minimum input delay of a layout includes 80 ps for the clock
       insertion delay of the sending flip-flop, the smallest insertion
       delay of the ``pnf_rrm`` layout. Hold at a unit input is therefore
       only as safe as that figure is for the sending unit's tree.
   * - macro timing at the fast corner
     - The platform gives ``fakeregfile_128x64`` and ``fakeram7_256x256`` one
       liberty view each, which ``make pnr`` uses at both corners, so hold
       at the fast corner is not checked against fast macro timing.
