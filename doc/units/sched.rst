Die scheduler
=============

``pnf_sched`` holds every command between intake and the channel
sequencers. It keeps the per-block order of commands, picks one LUN at a time
for dispatch, reserves page buffers, counts ops against the configuration
bank of their epoch and sweeps aborted channels. It is built from
``pnf_sched_table`` (command table and enqueue CAM), ``pnf_sched_rr``
(round-robin arbiters), a payload memory (``pnf_ram_1r1w``, 256 words) and
the control in ``pnf_sched`` itself. Its types are in ``pnf_sched_pkg``.

Command table
-------------

The table has one entry per tag. The fields that the CAMs compare are held in
flops, the rest of the descriptor (page, t, scramble flag, feature address and
parameter) is written to the payload memory at intake and read once, when the
entry is picked.

===============  ==============================================================
field            meaning
===============  ==============================================================
``valid``        the tag is in the table
``lun, block``   global LUN and block, the chain key
``class``        op class of the descriptor
``head``         no older entry of the same key is in the table
``tail``         youngest entry of its key
``next``         tag of the entry that follows in the chain
``phase``        ``QUEUED``, ``STAGED`` (program with a buffer) or ``RUNNING``
``marked``       swept by an abort or offline, never picked again
``counted``      holds a count on bank ``bank`` of its channel
===============  ==============================================================

Entries with the same (LUN, block) form a chain in arrival order. Intake is a
single clock: the CAM compares the new key with every valid tail, the matching
tail gives up its tail flag and points to the new tag, and the new entry
becomes the tail. It is a head when no tail matched, or when the matching tail
retires in the same clock, in which case the link is not written. Die-reset
descriptors (class ``RESET``) never join a chain.

An entry retires when its command is final. A read is final when ``pnf_rrm``
sends its final record, or when the sequencer ends it with ``EVT_TIMEOUT`` or
``EVT_RESET_ABORT``. Every other op is final at its terminal sequencer event.
Swept and refused entries are final when their ``sched_cmpl`` record is
loaded. At most one entry retires per clock, and a retiring entry makes its
successor a head.

``sched_fe_ready`` is low while a sequencer event, a final record or a staged
notice waits in its input register. A tag therefore always leaves the table
before the completion unit can return it to the front end.

Per-LUN state
-------------

Each of the ``NUM_CH * 16`` LUNs has the following state.

=======================  =======================================================
field                    meaning
=======================  =======================================================
``own_*``                op that holds the LUN: tag, class, epoch, buffer, page
``own_scope``            the op is target scope and also holds the CE mate
``seq_busy``             the sequencer has an op of this LUN in a context
``final_early``          rrm's final arrived before the read's last event
``mate_hold``            held by a target-scope op of the CE mate
``resetting``            a die reset covers this LUN
``reset_pending``        a busy timeout asks for an automatic die reset
``failed``               the die reset itself timed out
``consecutive_reads``    reads picked in a row, saturating at 15
``retry_*``              a retry request waiting for dispatch
=======================  =======================================================

A LUN is free when no op holds it, it is not held by its mate, no reset is
pending or running, it has not failed and its CE is not granted to a read
recovery. A read holds its LUN from dispatch until it is final, including the
decode and retry time after ``EVT_DOUT_DONE``.

Eligible counters per LUN (reads, programs, other ops, resets) count the
unmarked heads in phase ``QUEUED``. They rise when an entry enters as a head or
is released by its predecessor, fall when a head is picked or refused, and are
cleared for a whole channel while ``cfg_ch_abort`` or ``cfg_ch_offline`` is
high.

Pick pipeline
-------------

===========  ==================================================================
stage        work
===========  ==================================================================
P0           round robin over all LUNs that have an action, one grant a clock
P1           LUN CAM over the table for the groups of the chosen action
P2           priority encoder over the match vector, payload memory read
P3           all conditions checked again on the current state, then commit
===========  ==================================================================

A channel has at most one pick in flight, and P0 only considers channels whose
sequencer has finished initialization, whose op register is empty and that are
not being aborted or taken offline. P3 repeats every check of P0 against the
state of its own clock. A pick whose conditions no longer hold is dropped and
the LUN comes round again. Retires need no bypass into the pipeline, because an
entry in the match vector was eligible and cannot retire before P3 reads the
table again.

For the chosen LUN P0 takes the first action that applies:

1. refuse with ``LUN_FAILED`` when the LUN has failed,
2. die reset when a reset descriptor waits and neither LUN of the CE is being
   reset,
3. read when the LUN is free, a buffer and the assign register are free, and
   the bypass limit is not reached,
4. other op (erase, read ID, status, feature) when the LUN is free,
5. stage a program when the channel has no staged program, a buffer is free
   and the LUN is idle or busy with a read.

The bypass limit is reached when ``consecutive_reads`` is at least
``cfg_lun_limits[lun].bypass_limit`` and the LUN has an eligible non-read op or
a staged program. Any non-read dispatch clears the count. Note that a staged
program holds one of the two buffers of its channel, so reads of one LUN leave
a gap while their buffer drains, and a staged program usually goes in the first
gap, before the limit is reached.

Three per-channel paths bypass the pick pipeline and load the op register
directly when it is empty and P3 does not commit to that channel: the
automatic die reset after a timeout, retry steps, and staged programs. A staged
program goes when its LUN is free and no read of that LUN can go first (no
eligible read, no free buffer, or the bypass limit reached).

Buffers
-------

Each channel has two buffers. A read reserves the first free buffer when it
commits. The assign record goes out first and the read's op is held in the op
register, invisible to the sequencer, until the data mover has taken the
assign. A read's buffer returns with ``dmover_sched_release``.

A program is staged when it is picked with action 5. It reserves a buffer and
sends an assign with ``is_program`` set. ``dmover_sched_staged`` marks it
ready. The scheduler frees a program's buffer itself at the program's terminal
event, or when a staged program is refused: after a staged notice with
``host_error`` (completed with ``HOST_ERROR``), or when a ready staged program
is marked by an abort (``ABORTED``) or its LUN has failed (``LUN_FAILED``). A
staged program that is marked before its staged notice waits for the notice.

Epochs and bank counts
----------------------

At P3 the scheduler reads the entry point's scope from bank
``cfg_ch_epoch[ch][0]`` and latches ``cfg_ch_epoch[ch]`` into the op and the
assign record in the same clock. The entry then counts against that bank of
its channel until it retires. A program latches its epoch when it is staged and
keeps it until it runs, so a commit between staging and dispatch does not move
it to the new bank. Retry steps use the epoch of their read. An automatic die
reset counts against the bank of the epoch current at its dispatch until its
terminal event. ``sched_cfg_bank_busy[ch][b]`` is high while the count of bank
``b`` is not zero.

Target scope, die reset and failed LUNs
---------------------------------------

An op whose entry point has target scope is dispatched only when its own LUN
is free and its CE mate is free or failed. It holds both LUNs until its
terminal event.

A die-reset descriptor is dispatched at once, whatever the two LUNs are doing,
and marks both LUNs of the CE (when ``EP_RESET`` has target scope) as
resetting until the reset's own terminal event. Ops that the reset stops come
back as ``EVT_RESET_ABORT`` and are final. After ``EVT_TIMEOUT`` of any op the
scheduler dispatches ``EP_LUN_RESET`` with the timed-out op's tag as soon as no
reset covers the CE. When a reset ends with ``EVT_TIMEOUT`` the LUN is failed
(``sched_cfg_lun_failed``). Every later command to it, staged programs
included, completes with ``LUN_FAILED`` until ``cfg_lun_clear_failed``.

Abort and offline
-----------------

While ``cfg_ch_abort`` (a pulse) or ``cfg_ch_offline`` (a level) is high,
every entry of the channel that is not running is marked, including one that
enters in that clock, and nothing new is dispatched to the channel. Marked
entries never run. A marked entry is retired with ``ABORTED`` only when it is a
chain head, so an entry behind a running op keeps its tag and its place until
that op is final. The sweep retires one marked head a clock when no event
retires in that clock. ``sched_cfg_sweep_busy[ch]`` is high while marked
entries of the channel remain. Ops already handed to the sequencer finish
normally.

Read recovery
-------------

A retry request from ``pnf_rrm`` is stored on its LUN. Its CE is granted to one
recovery at a time, and while the grant stands no new op is dispatched to
either LUN of the CE. The retry step (``EP_RETRY_READ`` with ``retry_step`` and
``slot_mask``, or ``EP_RETRY_RESTORE`` when ``restore`` is set) is dispatched
once neither LUN of the CE has an op in the sequencer and no reset is pending.
The grant ends when the read is final. A final record that arrives while the
read or a retry step is still in the sequencer is held in ``final_early`` and
takes effect at that op's last event.

Not implemented
---------------

Suspension is not built. The scheduler never issues ``EP_SUSPEND`` or
``EP_RESUME``, a read waits for an erase or program of its LUN to finish, and
the suspend count, reads served per suspension and the parked record are not
kept. Multi-plane grouping is not built, so ``multi_plane`` is ignored and
``pair_valid`` is always low. The message model below covers suspension, so
the rules it checked are given there.

Models
------

Two Murphi models in ``model/`` are run by ``model/run.sh`` (``make model``).
Each run must end without error, and each takes well under five minutes with
eight threads.

=================  ================================================  ===========
run                contents                                          states
=================  ================================================  ===========
``msg_faults``     message model, two commands, every fault           461,214
``msg_three``      message model, three commands, aborts and retries  4,134,998
``pipe``           table and pick pipeline, clock by clock            414,340
=================  ================================================  ===========

The message model has two tags, one CE with two LUNs, two blocks, two buffers,
two epochs and two banks. The front end, scheduler, sequencer (active and
parked context per LUN, reset context per CE), data mover, recovery manager and
configuration bank exchange single-place messages, and a message that its
receiver does not expect in its state is an error. It checks that no op starts
ahead of an older op of its block, that no array op reaches a busy LUN, that a
buffer is never assigned while owned, that a program takes its own data and a
read returns what it read, that no op runs with a bank that was rewritten after
its dispatch, that every tag completes exactly once, and that the system always
drains. A drained system starts over, so a stuck state is reported as a
deadlock. ``msg_faults`` allows one busy timeout, reset timeouts, host errors,
one abort and one retry loop. ``msg_three`` has three commands and leaves out
timeouts and host errors, which would take it past five minutes. The model
makes the suspend and resume programs atomic, so a reset that lands during a
suspend program is not covered.

The pipeline model has three tags, two LUNs and two blocks and fires one rule
per clock, with an optional enqueue, retire and abort and a free choice of the
round-robin grant. It checks the eligible counters against the table, that
every waiting entry is named by a predecessor, that a block has one tail, that
a LUN runs one entry, per-block order, and that a committed pick reads the
payload of the entry it dispatches.

Decisions
~~~~~~~~~

The models found the following cases. Each is settled as described and has a
unit test.

=====================================================  ===============================================  ==========================
case                                                   rule                                             test
=====================================================  ===============================================  ==========================
the sequencer starts a read before the data mover      a read's op is held until its assign is taken    ``op_waits_assign``
knows its buffer
rrm's retry or final overtakes the read's              the request is kept and applied at the read's    ``final_before_dout``
``EVT_DOUT_DONE``                                      last sequencer event
a target-scope op waits for ever on a failed CE mate   a failed mate counts as quiet                    ``scope_failed_mate``
a staged program waits for ever on a failed LUN        it completes with ``LUN_FAILED``, buffer freed   ``staged_failed_lun``
a marked entry freed behind a running op; its reused   a marked entry retires only as a chain head      ``abort_stale_link``
tag joins no chain and runs ahead of an older op
an enqueue links to a tail that retires in its clock   the retire is forwarded, the new entry is a      ``dr1_retire_same_clock``
(pipeline model, with the forward removed)             head
recovery needs a quiet CE while a parked op waits for  grant the CE, resume parked ops, then retry      not built
the recovering read
the suspended op completes with                        a later ``EVT_DONE`` or the event itself ends    not built
``EVT_NOT_SUSPENDED``                                  the op, whichever comes
=====================================================  ===============================================  ==========================

The pipeline model also showed that no retire needs to be forwarded into the
pick stages, because P3 reads the table again.

Verification
------------

``dv/unit/sched/run.sh [build folder]`` builds the testbench with Verilator
(``--assert``, checker bound) and runs every test. The testbench has behavioral
sequencers, data mover, recovery manager and completion unit. It keeps its own
record of arrival order, finality and buffer owners, and it fails a dispatch
ahead of an unfinished older command of the same block, an array op to a busy
or held LUN, and an assign of an owned buffer.

=========================  ====================================================
test                       checks
=========================  ====================================================
``dr1_back_to_back``       same-block commands entered in consecutive clocks
``dr1_retire_same_clock``  enqueue in the clock its tail is swept
``read_bypass``            a read passes a queued program to another block
``no_bypass_same_block``   a read waits for the program of its block
``bypass_limit``           reads first, at most ``bypass_limit`` pass a program
``target_scope_hold``      read ID waits for the mate and holds it
``die_reset_at_once``      reset goes at once, stops both LUNs, queue resumes
``abort_stale_link``       marked chain behind a running op, staged program
``epoch_latched``          op keeps its epoch, bank busy until the read is final
``timeout_reset_failed``   automatic reset, failed LUN, clear
``op_waits_assign``        model case above
``final_before_dout``      model case above
``scope_failed_mate``      model case above
``staged_failed_lun``      model case above
``host_error``             staging error completes the program, chain goes on
``random`` (seeds 1 to 4)  mixed traffic on few blocks with aborts
=========================  ====================================================

The bound checker ``pnf_sched_chk`` asserts the held payloads of the op, assign
and completion outputs, intake onto a free entry only, that only unmarked heads
leave the queue, that a marked entry retires only as a head, per-block order,
that array ops go only to a LUN held by that op, buffer reservation and
release, and the range of the bank counts.
