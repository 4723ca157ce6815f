Design review
=============

The architecture was given, with the requirements, to reviewers who had no part
in it. They worked concrete cases through it and reported only faults they could
show with a failing case. A second reading of the plan against the requirements
added the cases R-1 to R-6. A review of the revisions made for timing closure
added CR-1 to CR-5, and a review of the LDPC plan added the LD rows. Faults that
tests, checkers, the Murphi models and the gate-level check found later, and
that changed the design, are listed as L-1 to L-16 in the same form. Each row gives the case, its severity, the fix
that is now part of the design, and the test or run that covers it. Every test
named here is in its suite's list and drives the row's case, unless the row
says what it leaves out.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - DR-1
     - A read to one block enters a pipelined CAM compare while the chain tail
       of that block retires, so it links to a retired entry and never becomes
       a chain head. In the mirror case a read posted two clocks after a
       program to the same block misses it, passes it and returns the old data.
     - high
     - Enqueue is one atomic clock. Intake is closed while a retire waits in
       the retire register, so an enqueue never meets the retire of its tail,
       and the table still forwards a retire of the same clock.
     - ``sched`` suite: ``dr1_back_to_back``, ``dr1_retire_same_clock``
       (enqueue in the first clock after its tail's retire, and a failure if
       an enqueue and a retire meet); ``make formal``, ``sched_table prove``
       (per-block order, enqueue and retire in one clock allowed); Murphi
       model ``pipe``; ``top`` suite, ``review`` (doorbell gaps of 0 to 6,000
       clocks)
   * - DR-2
     - Two LUNs share a CE. LUN 0's data-out is preempted by LUN 1's read
       command and resumes with 05h-column-E0h, which addresses LUN 1, so the
       rest of the page comes from the wrong LUN. A data-in resumed with 85h
       and a column alone writes LUN 1's page register.
     - high
     - Data-out resumes with 06h, five address cycles and E0h. Data-in resumes
       with 85h and five address cycles.
     - ``chan`` suite, ``tb_pnf_chan``: interleaved LUNs, at least one 06h and
       one 85h required, data compared, with the NAND model's busy-LUN check;
       ``top`` suite, ``review`` (data compared, but it does not check that a
       preemption happened)
   * - DR-3
     - A read whose wait for ready ended with a 70h poll starts data-out with
       the die still in status mode and reads C0h for the whole page.
     - high
     - Ready is polled with 78h and the row address, and every data-out after
       a status read starts with the 06h reselect.
     - ``chan`` suite, ``tb_pnf_chan``: read finished while the CE mate was
       still busy, so R/B# stayed low and ready had to come from status
       polls, data compared (the number of 78h polls is printed, not
       checked); ``top`` suite, ``review``
   * - DR-4
     - READ_ID or a retry EFh for LUN 1 goes out while LUN 0 of the CE is
       erasing. An FFh die reset to one LUN also resets its CE mate, whose
       program then completes as a success although it was lost.
     - high
     - Entry points carry a LUN or target scope. Target-scope operations wait
       for both LUNs and hold both. A target reset ends every operation on both
       LUNs with ABORTED_BY_RESET.
     - ``sched`` suite: ``target_scope_hold``, ``retry_mate_busy`` (retry
       step of LUN 0 held until LUN 1's erase ends), ``die_reset_at_once``;
       ``top`` suite: ``die_reset`` (FFh with both LUNs of the CE
       programming and five reads queued), ``closure_picks`` (READ_ID beside
       the CE mate's erase), ``recovery`` (the mate's read and program kept
       off the array during a target-scope loop)
   * - DR-5
     - Reads to a LUN arrive faster than they finish, so one erase suspension
       never ends, or the frozen erase times out and a healthy die is reset.
     - high
     - A per-LUN cap on reads per suspension, then resume. The parked
       operation's busy timer is frozen. A program is never staged while its
       LUN runs an erase or program or has one suspended.
     - ``sched`` suite: ``dr5_suspend_cap``, ``random_suspend``; ``top`` suite,
       ``suspend`` (ten reads mid-erase, limit 3, two reads per suspension,
       and an erase whose busy and parked time together exceed its timeout
       completes SUCCESS). ``a_stage_lun_quiet`` in ``pnf_sched_chk``
       asserts the staging rule in the first clock of each program's assign.
       It was run in the 68 runs of the ``sched`` suite and did not fire. The
       top-level suites bind it but have not been run with it.
   * - DR-6
     - The erase finishes with FAIL just before the suspend command lands. The
       operation is parked anyway and the resumed erase completes as a success.
     - high
     - Status is read after the suspend program. If the part does not report
       "suspended", the operation completes with that status and the read runs
       without park or resume.
     - ``sched`` suite, ``dr6_suspend_finds_done``; ``seq`` suite (suspend
       after the operation finished); ``top`` suite, ``suspend`` (erase and
       program set to fail, ended as the 61h starts on the bus)
   * - DR-7
     - A staged program under memory back-pressure is aborted with read bursts
       outstanding. Its buffer is reused and the late bursts land in the next
       program's data.
     - high
     - Buffers and tags are released only after every request that targets
       them has drained. Late data of an aborted command is dropped.
     - ``dmover`` suite, ``+directed`` run (three programs in turn in each
       of four buffers under 12% memory ready and 400-clock read latency);
       ``top`` suite, ``abort`` (``CH_ABORT`` while a program's staging
       reads are outstanding under 85% back-pressure, the aborted program
       kept off the array, then a new program on the channel written and
       read back, and offline with forty queued on another channel). The
       data mover's own bench aborts no staged program. The top-level
       staged case is aborted, not taken offline, and both go through the
       same sweep. ``abort`` does not check that the new program takes the
       aborted program's buffer.
   * - DR-8
     - With R/B# held low by the CE mate, the read after a suspend waits for a
       poll interval, a running chunk, the poll and another chunk, well over the
       600-clock limit.
     - high
     - Data chunks end at a fixed 256-clock budget. A LUN waiting for its
       suspension polls every 32 clocks at most. The ready poll, the confirming
       status and the read's command are one bus hold ahead of other short
       segments.
     - ``chan`` suite, ``tb_pnf_chan_perf`` (CE mate busy in at least half
       the rounds, other CEs streaming, reset and slow profiles); ``top``
       suite, ``suspend`` (the same at the top level, bus hold checked);
       ``make test-long``, ``suspend_latency``
   * - DR-9
     - With two buffers per channel, a buffer release tail of 1,400 clocks
       already misses the 90% data-bus target.
     - medium
     - The release tail stays under 1,000 clocks. Decoders take jobs oldest
       first, host writes of a slot start when it is corrected, and the buffer
       is released when its last beat has left.
     - ``chan`` suite, ``tb_pnf_chan_perf`` (data bus busy, with a fixed
       600-clock release tail in place of decoding and host writes); ``dmover``
       suite, ``+throughput`` and ``+capacity`` runs; ``top`` suite,
       ``throughput`` (fails below 90% busy or at a 1,000-clock tail)
   * - R-1
     - A read needing retries on a CE whose retry feature write has target
       scope waits for both LUNs to be idle, while its own LUN holds a parked
       erase that cannot resume until the read ends. The same happens when
       reads on both LUNs of one CE fail together.
     - high
     - Each CE is granted to one recovery at a time, and new dispatches to it
       wait. A parked operation is resumed and finished before the retry loop
       starts.
     - ``sched`` suite: ``r1_parked_retry``, ``r1_both_luns_fail``; ``top``
       suite, ``recovery`` (reads on both LUNs of a CE needing retries, and a
       retry of a read that suspended an erase)
   * - R-2
     - An abort retires a program chained behind a running erase. Its table
       entry is reused by a later read to another block, which the erase then
       releases early as its stale successor, so the read passes a program to
       its own block.
     - high
     - A marked entry retires only once it is a chain head, and keeps its
       table entry and tag until then. A marked entry is never picked.
     - ``sched`` suite, ``abort_stale_link``; Murphi model ``msg_faults``
   * - R-3
     - In the stream build a program that waits for its LUN holds the channel's
       staging place, while the head of the write-data stream belongs to
       another program that cannot be staged.
     - high
     - The block asks for each program's data with a data-request entry on the
       completion stream, and the host sends write data in request order. The
       stream interface accepts every read of the data mover at once and
       serves the head page's bursts by tag and word, and each buffer keeps at
       most four reads open so that the head page always has a read ID.
     - ``stream`` suite, ``review_order``; ``stream_top`` suite,
       ``review_erase_then_programs``; ``stream_tests`` suite,
       ``stream_review`` (LUN 0 erasing, program A to LUN 0, then program B
       to LUN 1, B requested first)
   * - R-4
     - An AXI error response on program data or on a read's data write has no
       outcome, so bad data is programmed, or a read reports success for data
       that never reached memory.
     - high
     - Status HOST_ERROR. A program with a read error is never started. A read
       with a write error completes HOST_ERROR. Descriptor-fetch and
       completion-write errors stop the ring and raise an error bit.
     - ``dmover`` suite, ``+directed`` run (the program and read rows of the
       table in the section "Host memory errors" of "Interface
       specification"); ``top`` suite, ``random`` (error responses on a
       program's data and a read's data writes) and ``pairs`` (error on one
       half's data).
       Descriptor-fetch and completion-write errors are driven in the ``fe``
       suite only (``tb_pnf_ring_if``, the ``sq_error`` and ``cq_error``
       checks and the ``error`` and ``error_reset`` cases).
   * - R-5
     - A die reset during a retry loop leaves the die at a retry offset, and
       the next read of a healthy page runs at that offset.
     - medium
     - After a die reset that interrupts a recovery, entry 0 of the read's
       epoch is written to the LUN before it takes new work.
     - ``sched`` suite: ``r5_reset_in_retry``, ``reset_between_steps``,
       ``restore_reset_commit``, ``restore_after_timeout``; ``top`` suite,
       ``die_reset`` (reset after the second step's data-out and during the
       restore) and ``owed_restore`` (reset in the third step)
   * - R-6
     - A commit lands between the scheduler's scope check and the sequencer's
       first fetch, so the operation runs with the scope of the other bank and
       a target-scope feature write reaches a busy CE mate.
     - high
     - The scheduler takes the epoch in the clock it checks the scope and
       passes it with the operation. The sequencer never reads the channel's
       current epoch.
     - ``sched`` suite: ``r6_epoch_scope``, ``epoch_latched``; ``top`` suite,
       ``closure_epochs``
   * - CR-1
     - The scheduler's state for a LUN is written one clock after the commit
       that changes it. An erase of LUN 6 commits at clock N, and at N + 1 a
       target-scope READ_ID of LUN 7 copies LUN 6 as idle and commits at
       N + 2, so 90h reaches an erasing LUN. Two reads copied around one
       commit can likewise take the same last buffer of a channel.
     - high
     - A commit marks its LUN, its CE mate and its channel as changed from
       its own clock until its deferred write has landed, and a pick copied
       in that time is cancelled and picked again.
     - ``sched`` suite: ``cr1_mate_commits``, ``cancelled_pick``; ``top``
       suite, ``closure_picks`` (an erase and a READ_ID of its CE mate under
       one doorbell in both orders, two reads of other CEs for the last
       buffer, with the NAND model's busy-LUN check)
   * - CR-2
     - A suspend commits at clock N and the erase's terminal event arrives at
       N + 1. The deferred write computed at N overwrites the event, so the
       LUN stays suspending, the read never completes and its buffer is
       never freed.
     - high
     - Deferred updates are merged with the events of their clock in the one
       process that owns each register. A suspend that reaches the sequencer
       after its operation's last status read sends no bus cycle and reports
       the operation finished.
     - ``sched`` suite: ``cr2_suspend_write``, ``cr2_final_write``,
       ``cr2_event_after_commit``, ``suspend_meets_end``,
       ``pair_suspend_meets_end``; ``seq`` suite (suspend after the last
       status read, no 61h); ``top`` suite, ``pair_faults`` (reads swept
       around the terminal events of erase pairs). No top-level test checks
       that a suspend with no bus cycle occurred.
   * - CR-3
     - With the table update a clock late, the offline sweep selects the same
       entry twice, or aborts an entry whose take is still pending while its
       read runs, so a tag completes twice.
     - high
     - An entry in the retire register or with a pending take counts as in
       flight, and neither the sweep nor the channel mark selects it.
     - ``sched`` suite, ``cr3_offline_sweep``; ``top`` suite,
       ``closure_picks`` (a channel taken offline three times with forty
       commands queued while picks commit, every tag once and no array
       command for an aborted one) and ``abort``
   * - CR-4
     - A restore that holds the whole CE after a LUN-scope retry loop keeps
       the CE mate's confirming status read and 00h waiting for the
       restore's feature busy time, past the 600-clock suspend limit.
     - medium
     - The restore holds only the LUNs that its loop's feature write held.
       A CE mate inside a suspension finishes that step before a
       target-scope restore starts.
     - ``sched`` suite, ``restore_mate_suspend``; ``top`` suite,
       ``closure_epochs`` (suspend of the CE mate's erase beside a LUN-scope
       restore, five rounds, at least one inside the restore's busy time)
   * - CR-5
     - The pick checks scope and validity in one epoch while the sequencer,
       which takes the epoch at its first fetch, runs another. A target-scope
       EFh then reaches a busy CE mate, or a suspend runs with a bank that
       has no suspend entry.
     - medium
     - The operation carries the epoch that the pick checked and is counted
       on that bank from its commit. Suspend and resume are checked against
       the running operation's own epoch.
     - ``sched`` suite, ``cr5_epoch_between``; ``top`` suite,
       ``closure_epochs`` (commits 0 to 440 clocks after a doorbell, with
       banks that differ in suspend entries, ``EP_READ`` scope and feature
       program)
   * - L-1
     - Message model. The sequencer starts a read before the data mover has
       its buffer assignment, so a slot can land in a buffer that the data
       mover does not yet tie to the read's tag.
     - high
     - A read's operation goes to the sequencer only after the data mover has
       taken its assignment.
     - ``sched`` suite: ``op_waits_assign``, ``assign_wait_long``;
       ``dmover`` suite, ``+assign_wait`` run (``a_landed_known``);
       ``a_assign_before_op`` bound in every build
   * - L-2
     - Message model. The recovery manager's retry request or final record
       overtakes the read's ``EVT_DOUT_DONE``, so the LUN is released while
       the read is still in the sequencer.
     - high
     - The request is kept and applied at the read's last sequencer event.
     - ``sched`` suite: ``final_before_dout``, ``final_before_restore``
   * - L-3
     - Message model. A target-scope operation waits for ever for a CE mate
       that has failed.
     - high
     - A failed CE mate counts as quiet.
     - ``sched`` suite, ``scope_failed_mate``
   * - L-4
     - Message model. A program staged on a LUN that then fails waits for
       ever and holds its buffer.
     - high
     - The program completes LUN_FAILED and its buffer is freed.
     - ``sched`` suite, ``staged_failed_lun``
   * - L-5
     - Message model. The operation that a suspend found finished completes
       on ``EVT_NOT_SUSPENDED`` and again on its own ``EVT_DONE``.
     - high
     - The operation ends only at its own ``EVT_DONE``, which carries the
       status. ``EVT_NOT_SUSPENDED`` only cancels the park.
     - ``sched`` suite, ``dr6_suspend_finds_done``; ``seq`` suite; ``top``
       suite, ``suspend`` (channel 5)
   * - L-6
     - With the lowest matching tag picked first, a head with a high tag
       waits without bound while lower-tag reads to other blocks of its LUN
       keep arriving.
     - medium
     - Each LUN keeps a rotation pointer per group, so a head is passed over
       by at most one commit of every other tag of its LUN and group.
     - ``sched`` suite, ``fair_pick``; ``top`` suite, ``fair_pick`` (tag 255
       among lower-tag reads); Murphi model ``pipe_fair``; ``make formal``,
       ``sched_whole pick`` (the pick bound at four tags, unbounded) and
       ``sched_wide bounded`` (the same to 20 clocks with suspension and
       retries); ``a_pick_bound`` bound in every build
   * - L-7
     - ``suspend`` test, slow profile. Busy polls of two erasing LUNs took
       about 40% of the bus and two pages in data-out alternated chunk by
       chunk, so reads held their buffers for about 35,000 clocks and a read
       that could suspend an erase found no buffer until the erase ended.
     - medium
     - A poll credit allows at most one busy poll between two chunks, a page
       that has started streaming goes first, and while a read waits to
       suspend, other reads, stages and pairs of the channel take a buffer
       only when both are free.
     - ``top`` suite, ``suspend`` (channel 7, slow profile); ``make
       test-long``, ``suspend_latency``; ``sched`` suite,
       ``suspend_next_buffer``
   * - L-8
     - Design reading, then ``a_busy_rises_active`` in the ``sched`` suite. A
       read whose retry step is stopped by a die reset retires and releases
       its bank count, and the restore it owes is counted only from its
       dispatch. A commit during the reset leaves the read's bank free in
       between, so a copy or shadow write changes the tables that the
       restore runs on.
     - high
     - The owed restore is a record of its own and holds a count on the
       read's bank from the moment it is owed until its terminal event.
     - ``sched`` suite: ``restore_reset_commit``, ``restore_after_timeout``,
       ``r5_reset_in_retry``; ``top`` suite, ``owed_restore`` (``CH_COPY``
       and shadow writes refused until the restore ends)
   * - L-9
     - ``die_reset`` test. The scheduler closed intake while a read's restore
       ran, so every descriptor of the block waited for the restore's busy
       time.
     - medium
     - The read retires at its final and the restore runs as its own record,
       so intake stays open.
     - ``sched`` suite, ``intake_during_restore``; ``top`` suite,
       ``restore_intake`` (fails when intake during a restore is more than
       300 clocks slower)
   * - L-10
     - ``pair_faults`` test. A read that reaches the scheduler between the two
       terminal events of an erase pair gets a 61h to the ready LUN after the
       pair's status read, and its 00h comes about 150 clocks late.
     - medium
     - A suspend is committed only while every half of the operation is
       busy, and a suspend that arrives after the last status read sends no
       bus cycle.
     - ``sched`` suite, ``pair_suspend_meets_end``; ``seq`` suite; ``top``
       suite, ``pair_faults`` (144 offsets, no 61h after both status reads)
   * - L-11
     - ``pair_faults`` test. A pair whose busy time never ends gives two
       ``EVT_TIMEOUT`` events and the CE receives two automatic FFh, where
       the specification resets a pair as one operation.
     - medium
     - One automatic die reset is asked for at the pair's last event.
     - ``sched`` suite, ``mp_pair_timeout``; ``top`` suite, ``pair_faults``
       (channels 1 to 3, exactly one FFh)
   * - L-12
     - The encoder job FIFO held every slot of one staged program per
       channel, but a program pair stages two programs on a channel, so the
       FIFO can fill while the encoder pool takes no job.
     - high
     - The FIFO holds every slot of both buffers of every channel.
     - ``dmover`` suite, ``+directed`` run (all 16 buffers stage a program
       while the encoder takes no job)
   * - L-13
     - ``make gls`` reset check. ``m_axi_rready`` and ``m_axi_bready`` of
       ``pnf_axi_master`` followed the response ID, and the page ready of
       ``pnf_rrm`` followed the page's channel and buffer, while their valid
       was low, so the netlists left reset with those outputs unknown.
     - medium
     - ``pnf_rrm`` holds its ready high while the valid is low. The readies
       of ``pnf_axi_master`` come from reset flip-flops only (L-15).
     - ``make gls``, reset check of ``pnf_axi_master``, and of ``pnf_rrm`` in
       both builds
   * - L-14
     - ``random`` test. ``SWEEP_BUSY`` followed the offline level, so it stayed
       set after the last aborted command of an offline channel had
       completed.
     - medium
     - ``SWEEP_BUSY`` is registered from the marked entries alone.
     - ``sched`` suite, ``sweep_offline_clear``; ``top`` suite, ``abort``
       (``SWEEP_BUSY`` clears with the channel offline)
   * - L-15
     - Unit timing. ``m_axi_rready`` was decoded from ``m_axi_rvalid`` and
       the client bit of ``m_axi_rid``, and ``m_axi_bready`` from
       ``m_axi_bvalid`` and ``m_axi_bid``, a combinational path from input
       to output that the AXI protocol does not allow. A read beat for a
       client with a full buffer dropped ``m_axi_rready`` in the same clock.
     - medium
     - A one-beat spill register takes a read beat whose client buffer is
       full, and ``m_axi_rready`` is high while the spill is free or drains.
       ``m_axi_bready`` is high whenever the port is open, because the
       response buffers hold every slot a client can take.
     - ``axi_master`` suite (inputs changed between clock edges, a stalled
       client with a full buffer, a drain phase without R waits);
       ``syn/syn_unit.sh pnf_axi_master`` (no input-to-output path);
       ``top`` suite, ``port_timing``
   * - L-16
     - An LDPC read whose two failing slots end both retry steps at the
       iteration limit of 10 enters its soft loop and is stopped by a die
       reset or a busy timeout in soft step 1 or 2. Its completion gives
       ``info`` bits 13:8 as 0, because the page result of soft step 0, whose
       slots return as combine results of 0 iterations, replaced the count
       of the last retry step.
     - low
     - The data buffer keeps the iteration count at the page result of a
       pass whose slots landed as soft-step slots, so the count stays that
       of the last complete decode pass.
     - ``dmover`` suite (reads stopped in retry step 2 and soft steps 0 to
       3); ``top`` suite, ``soft_stop_info``; ``stream_tests`` suite,
       ``stream_soft_stop_info``
   * - LD-1
     - After seven soft steps the page buffer holds the last strobe's read of
       a slot. The soft decode succeeds and writes only the words that differ
       from its own input (the center read), so the other words reach the
       host as strobe data with status SUCCESS.
     - high
     - A soft job writes every message word of its slot (words 0 to 32): the
       decided bits on success and the signs of its input (the center read)
       on failure.
     - ``top`` suite: ``soft_ld1`` (strobe-only flips in every word of every
       slot at every strobe, every word of the page compared, every soft job
       required to write words 0 to 32), ``soft_partial`` (a failed slot's
       written words compared with the center read)
   * - LD-2
     - Read A on LUN 2 waits for the store holding LUN 2, read C on LUN 3
       fails and its target-scope loop waits for LUN 2, and A, once granted
       the store, waits for LUN 3, so both hang with every later store
       request. In a pair whose halves both fail, the first half's restore
       released the LUN before the second half's soft steps.
     - high
     - The recovery keeps its buffer, LUN and, for target scope, CE from its
       first step to the end of its restore, and takes the CE's recovery
       grant before it asks for the store. The LUN of a pair stays held until
       the second half's restore has ended, and each half asks for the store
       on its own.
     - ``top`` suite, ``soft_ld2`` (two reads on CE mates failing at once
       with target-scope entries while channel 0 owns the store, and a read
       pair with both halves going soft; the cycle watchdog is the check)
   * - LD-3
     - A RESET_LUN, or the FFh after a busy timeout, reaches a read waiting
       for the store. The die reset ended only active and parked operations,
       so the read stayed queued on a reset die, or ended with its request
       left in the queue and the store later granted to a dead context and
       never released.
     - high
     - The reset ends the waiting read with ABORTED_BY_RESET or TIMEOUT and
       withdraws its request, and the restore is owed if a retry step of the
       read ran. Requests are one bit per recovery context with an age order,
       so a grant goes only to a live request.
     - ``top`` suite, ``soft_ld3`` (RESET_LUN of the CE mate, then an erase
       timeout of the CE mate, each reaching a read that waits while channel
       0 owns the store, followed by soft recoveries on two channels)
   * - LD-4
     - A failing LDPC job runs to its iteration limit, about four times the
       decoder time of a BCH slot, so a read of an erased page or with the
       wrong code adds a backlog of thousands of clocks per pass, and after a
       whole retry table every channel's data bus falls far below its target.
     - medium
     - First-pass jobs go ahead of retry-step, combine and soft jobs, a
       recovery job is passed by at most 16 first-pass jobs, and the hard
       iteration limit resets to the 99th-percentile count that sized the
       pool.
     - ``ldpc_pool`` suite (priority and pass limit); ``top`` suite,
       ``ldpc_erased_load`` (seven channels of sustained reads while channel
       0 reads an erased page through its whole retry table), listed as
       failing for the missed throughput target of the LDPC plan
