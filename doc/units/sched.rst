Die scheduler
=============

``pnf_sched`` holds every command between intake and the channel
sequencers. It keeps the per-block order of commands, picks one LUN at a time
for dispatch, suspends erases and programs for waiting reads, reserves page
buffers, counts ops against the configuration bank of their epoch and sweeps
aborted channels. Its types are in ``pnf_sched_pkg``.

=====================  ==============================================================
module                 contents
=====================  ==============================================================
``pnf_sched``          payload memory, staged run choice, change marks, CE recovery
                       grants, soft store requests, epoch registers
``pnf_sched_table``    command table, enqueue CAM, eligible counters, pick CAM, sweep
``pnf_sched_event``    input registers, event arbitration and the event stage register
``pnf_sched_retire``   event decode, staged drops and sweep, retire and completion
                       registers
``pnf_sched_pick``     request round robin and pick stages P1 to P3
``pnf_sched_commit``   copy in P2, commit decision in P3, commit register, buffer
                       assign register
``pnf_sched_lun``      state of one LUN, its next-state logic and its pick request
``pnf_sched_chan``     op and follow registers, staged program, buffers and bank
                       counts of one channel, owed restores of its CEs, direct
                       dispatch
``pnf_sched_rr``       round-robin arbiter
``pnf_sched_chk``      bound assertions
=====================  ==============================================================

Every LUN and every table entry has its own flops and next-state logic in a
generate loop. Updates reach them as strobes decoded from the event, commit and
dispatch indices, so no state array is written through a variable index.

Command table
-------------

The table has one entry per tag. The fields that the CAMs compare are held in
flops, and the rest of the descriptor (page, t, scramble flag, feature address
and parameter) is written to the payload memory at intake and read once, when
the entry is picked.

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
single clock. The CAM compares the new key with every valid tail, the matching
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
notice waits in its input register or in the event stage, while the retire
register holds a retire, and while any LUN
holds a final record in ``final_early`` or ``pair_final_early``. The
completion unit posts a read from the data mover's copy of the final record,
so a held final would otherwise let the tag come back while its entry is
still in the table. A tag therefore always leaves the table before the
completion unit can return it to the front end. A final record is held only
until the read's last sequencer event, so intake stays open while a restore is
owed or running.

Per-LUN state
-------------

Each of the ``NUM_CH * 16`` LUNs has the following state.

=======================  =======================================================
field                    meaning
=======================  =======================================================
``own_*``                op in the LUN's active context: tag, class, epoch,
                         buffer, block, page
``own_pair_*``           second half of a multi-plane pair: tag, buffer, block
``pair_running``         a read pair is in the sequencer, before its second event
``pair_final_early``     rrm's final of the second half arrived before that event
``pair_retry_*``         a retry or soft request of the second half, waiting for
                         the LUN
``own_scope``            the op is target scope and also holds the CE mate
``own_retried``          a retry or soft step of the read has been dispatched
                         (a withdrawn soft step does not count)
``seq_busy``             the sequencer has the active op in a context
``final_early``          rrm's final arrived before the read's last event
``mate_hold``            held by a target-scope op of the CE mate
``resetting``            a die reset covers this LUN
``reset_pending``        a busy timeout asks for an automatic die reset (a pair
                         asks once, at the event of its second half)
``failed``               the die reset itself timed out
``consecutive_reads``    reads picked in a row, saturating at 15
``retry_*``              a retry request waiting for dispatch, a soft step when
                         ``retry_soft`` is set
``park_*``               erase or program moved aside by a suspension: tag,
                         class, epoch, buffer, block, page and ``park_state``
``suspend_count``        suspensions of the current erase or program
``reads_served``         reads dispatched in the current suspension
``half_ended``           the first half of the erase or program pair has ended
=======================  =======================================================

A LUN is free when no op holds it, nothing is parked on it, it is not held by
its mate, no reset is pending or running, it has not failed, and neither an
owed restore nor a read recovery of its CE holds it. A read
holds its LUN from dispatch until it is final, including the decode and retry
time after ``EVT_DOUT_DONE``.

Eligible counters per LUN (reads, programs, other ops, resets) count the
unmarked heads in phase ``QUEUED``. They rise when an entry enters as a head or
is released by its predecessor, fall when a head is picked or refused, and are
cleared for a whole channel while ``cfg_ch_abort`` or ``cfg_ch_offline`` is
high.

Pick pipeline
-------------

Each LUN registers a pick request and its action every clock. A channel takes
part in the round robin when its sequencer has finished initialization, its op
and follow registers are empty, no pick of it is in flight and it is not being
aborted or taken offline. The round robin runs inside each channel over its 16
LUNs and then over the channels, and only the granted channel's pointer moves.

For its request a LUN takes the first action that applies:

1. refuse with ``LUN_FAILED`` when the LUN has failed,
2. die reset when a reset descriptor waits and neither LUN of the CE is being
   reset,
3. read when the LUN is free or serves reads in a suspension, a buffer is free
   (both buffers for a read outside a suspension while ``suspend_wait_q`` is
   set) and the bypass limit is not reached,
4. suspend for a read under the same buffer and bypass conditions, when the
   LUN runs an erase or program that may be suspended,
5. other op (erase, read ID, status, feature) when the LUN is free,
6. stage a program when the channel has no staged program, a buffer is free
   (both while ``suspend_wait_q`` is set) and the LUN is idle or busy with a
   read, with nothing parked and no owed restore holding it.

A read or suspend request is held back while the assign register is busy, and
the LUN then requests nothing rather than a later action, so that a non-read
never passes a read only because another channel's assign was in flight.

P1 compares the LUN with every table entry in the groups of the chosen action,
P2 encodes the first matching tag in rotation order, reads the payload memory
and takes the entry's class and block, and P3 decides the commit. The
committed pick's writes land one clock later, in W. Retires need no bypass into
the pipeline, because an entry in the match vector was eligible and cannot
retire before P3 reads the table again.

Commit
~~~~~~

In P2 the flags that P3 tests are copied into the pick registers
(``copy_q``): the LUN's free, read, suspend, stage and reset flags, its CE
mate's reset state, whether a target-scope op would find the mate free, the
channel's buffers, op register and staged record, ``suspend_wait_q``, the
channel's registered epoch and the valid and scope bits of every entry point in
that epoch's bank. The LUN limits enter through the copied flags.

P3 commits when the copied flags allow the action, the entry at ``p3_tag_q`` is
still a valid, unmarked, queued head of the LUN, and nothing changed since the
copy. A change is any of the following in the P2 clock or the P3 clock:

* a sequencer event or final record of either LUN of the CE, a retry request of
  either LUN, a recovery grant of the CE or ``cfg_lun_clear_failed`` of either
  LUN,
* a staged notice, a staged drop or a buffer release of the channel,
* a commit write (W) on the channel,
* a move of the channel's registered epoch away from the copied one.

A pick that fails any check is cancelled. It writes nothing, leaves the
rotation pointer alone and the LUN is picked again later. A read, suspend or
stage is also cancelled while the assign register is full or another of them
is in W, and any pick when its entry is in the retire register. A pair partner
that fails its checks, or is in the retire register, leaves the picked entry
to go alone.

The commit register (``commit_q``) holds the grant and the op. In W it drives
the table's phase and take ports, the LUN's commit update, the channel's op,
follow, staged, buffer and bank registers, the assign register and the rotation
pointer. Each of these registers has one process that merges the write with
the events, finals and releases of the same clock, and no record is written
whole. A LUN applies the clock's events first and the commit after them, so a
suspend parks the op that is still running after that clock's events and parks
nothing when the op has just ended. A channel counts as having a pick in flight
from P1 until W, so commits of one channel are at least five clocks apart,
and its direct and staged loads wait from P2 to W. A commit therefore
marks its LUN, its CE mate and its channel from its own clock until its write
has landed.

Each LUN has a rotation pointer for each of three groups: reads (actions 3 and
4), staged programs (action 6) and other ops (action 5). P1 registers, beside
the match vector, the matches whose tag is at or above the pointer of the
action's group. P2 takes the lowest of those, or the lowest match when there
is none, and a commit sets the pointer to the committed tag plus one, modulo
``NUM_TAGS``. Resets and refusals use no pointer and take the lowest tag. A
head that stays eligible is therefore passed over by at most one commit of
every other tag of its LUN and group, at most 255 commits, however its tag
compares with the tags that keep arriving. Cancelled picks commit nothing and
are not counted, so the bound counts commits and not clocks. A commit that was
picked before the head became eligible and lands in the next three clocks is
not counted either.

The bypass limit is reached when ``consecutive_reads`` is at least
``cfg_lun_limits[lun].bypass_limit`` and the LUN has an eligible non-read op or
a staged program. Any non-read dispatch clears the count, and reads served in a
suspension count as well. Note that a staged program holds one of the two
buffers of its channel, so reads of one LUN leave a gap while their buffer
drains, and a staged program usually goes in the first gap, before the limit is
reached.

Direct dispatch
~~~~~~~~~~~~~~~

Some ops are loaded into a channel's op register without the pick pipeline,
when the register is empty and no pick of that channel is in P2, P3 or W,
whether or not that pick commits, so that no direct load depends on the commit
decision or changes the state that a copy has taken. In order of priority:

======================  ============================================================
op                      when
======================  ============================================================
``EP_LUN_RESET``        after a busy timeout, as soon as no reset covers the CE
owed restore            no reset covers the CE and the LUNs that the restore holds
                        are quiet (see Owed restore)
``EP_RESUME``           the parked op's suspension has ended (see below)
retry or soft step      a retry request waits, its LUN holds the CE's recovery
                        grant and the LUNs that the loop holds are idle (see
                        Read recovery), and for soft step 0 the store is granted
                        or the step is withdrawn (see Soft recovery)
staged program          the LUN is free and no read of that LUN can go first
======================  ============================================================

Within one kind the lowest LUN of the channel goes first. At most one staged
program is dispatched per clock over all channels, because the table has one
run port, which moves a staged entry and its pair partner to ``PH_RUNNING``.
The commit write has its own phase port, and the eligible counters take a
commit's decrement from the LUN and class of the commit register rather than
through the phase port's lookups.

Stages
~~~~~~

The event path and the pick path are pipelined so that no stage holds more
than one wide reduction or one wide one-hot write.

==========  ===================================================================
stage       contents
==========  ===================================================================
input       one register per event source (sequencer events of each channel,
            rrm final, staged notice), retry requests and buffer releases
E0          round robin over the event sources, LUN index of the event (for a
            final, from the table entry of its tag) into the event stage register
E1          LUN update from the decoded LUN strobe, read finalize, retire
            decision into the retire register
E2          table retire, bank count and completion register load from the
            retire register
R           per-LUN pick request and action registers
P0          round robin over 16 LUNs per channel, then over channels
P1          LUN CAM over the 256 table entries, registered match vector
P2          256-input priority encoders for the matches at or above the
            pointer, all matches and the two partner vectors, payload read,
            class and block of the found entry, copy of the LUN, channel and
            configuration flags
P3          check of the copy, the change marks and the entry, commit register
W           table, LUN, channel, assign and pointer writes of the commit
==========  ===================================================================

Every 256-input priority encoder (P2 and the sweep) is a tree of 16 groups
of 16 bits, the lowest group with a set bit selecting its group's index, so
that its depth is that of two 16-input encoders and a 16-to-1 mux.

An event reaches the LUN state one clock later than it would without E0, and a
pick request is one clock old when it is granted. Neither changes a decision,
because E1 reads the state of its own clock and P3 cancels a pick whose copy
has gone stale.

An entry whose take (in W) or retire (in E2) is being written counts as in
flight. The pick CAM, the sweep candidates and the abort and offline marks all
skip it in that clock, so a query of its LUN finds it one clock later in its new
state, the sweep never selects it twice and a mark never lands on an entry that
is being dispatched. The sweep and the other secondary retires also skip every
clock in which the retire register is full.

Buffers
-------

Each channel has two buffers. A read reserves the first free buffer when it
commits. The assign record goes out first and the read's op is held in the op
register, invisible to the sequencer, until the data mover has taken the
assign. The data mover loads the buffer's tag in the clock it takes the assign,
so no sequencer event of the read can come before it, however long the assign
waits. With the data mover ready the hold costs one clock: the assign is
offered in the clock after the commit, and the op is shown in the clock after
the assign is taken. The same holds for a suspend and the read behind it, and a
pair's op waits for both assigns. A read's buffer returns with
``dmover_sched_release``.

A LUN signals ``lun_suspend_wait`` while it has an eligible read and its erase
or program may be suspended (the conditions of the next section). The OR of
these flags over a channel's 16 LUNs is registered as ``suspend_wait_q``. While
it is set, a read that is not served in a suspension, a program stage and a
read or program pair of the channel need both buffers free, both in the LUN's
request and in the check at P3. A read in a suspension and the suspend itself
still need only one. The first buffer released from the clock after
``suspend_wait_q`` rises therefore goes to the suspend, unless another LUN of
the channel is serving reads in a suspension or waiting to suspend as well.
The flag lags the LUN state by one clock, which can let one read of another
LUN take the last buffer in the clock the waiting read becomes eligible. Only
an actual waiting read holds a buffer back, so while an erase or program runs
with no read for it, the reads of the other LUNs use both buffers.

A program is staged when it is picked with action 6. It reserves a buffer and
sends an assign with ``is_program`` set. ``dmover_sched_staged`` marks it
ready. The scheduler frees a program's buffer itself at the program's terminal
event, parked or not, or when a staged program is refused: after a staged
notice with ``host_error`` (completed with ``HOST_ERROR``), or when a ready
staged program is marked by an abort (``ABORTED``) or its LUN has failed
(``LUN_FAILED``). A staged program that is marked before its staged notice
waits for the notice.

Suspension
----------

A LUN may suspend its erase or program for a read when all of the following
hold:

* the op is in the sequencer, or has been resumed and the LUN holds no read,
* neither half of an erase or program pair has ended (``half_ended`` clear),
* an eligible read waits for the LUN (it is to another block, because a read
  to the op's block is chained behind it),
* ``suspend_count`` is below ``cfg_lun_limits[lun].suspend_limit`` and
  ``reads_per_suspend`` is not zero,
* ``EP_SUSPEND`` and ``EP_RESUME`` are valid in the bank of the op's epoch,
* the LUN is not resetting, failed or held by an owed restore.

The commit reserves the read's buffer and loads the assign register, moves the
op into the LUN's park record, increments ``suspend_count``, sets
``reads_served`` to 1 and makes the read the LUN's active op. The channel's op
register receives ``EP_SUSPEND`` with the parked op's tag, epoch and row, and
the follow register the read. The suspend waits for the assign to be taken,
and the read is moved into the op register as soon as the suspend has been
taken, so the sequencer holds it until the suspension is confirmed.

=================  ========================  ==========================================
park state         entered on                next
=================  ========================  ==========================================
``SUSPENDING``     suspend commit            ``EVT_SUSPENDED`` or ``EVT_NOT_SUSPENDED``
``PARKED``         ``EVT_SUSPENDED``         ``EP_RESUME`` dispatched
``RESUMING``       ``EP_RESUME``             ``EVT_RESUMED``
``RUNNING``        ``EVT_RESUMED``           another suspension, or the op's end
``FINISHING``      ``EVT_NOT_SUSPENDED``     the op's end
=================  ========================  ==========================================

While the op is parked, further reads of the LUN are dispatched one at a time
as ordinary picks, each after the previous read is final, until
``reads_served`` reaches ``reads_per_suspend``. ``EP_RESUME`` is dispatched
when nothing holds the LUN and either that cap is reached or no read may be
picked, even if reads still wait. It is also dispatched when a read recovery
of the CE holds the LUN, as soon as the LUN's read is not in the sequencer.
A resumed op may be suspended again while ``suspend_count`` is below the limit.
At the limit, reads wait until the op ends. The count is cleared when the next
erase or program takes the LUN.

``EVT_NOT_SUSPENDED`` means the op finished before the suspend took effect. Its
status travels on the op's own ``EVT_DONE``, which the sequencer sends after
it and which the completion unit posts, so the scheduler retires the op at that
event only. No resume is sent, and the read runs after the op's status read.

A terminal event of the op in the P2 or P3 clock of a suspend pick cancels
it. When the event lands in the suspend's W clock, the LUN ends the op first
and the suspend then parks nothing, so no park record is left that would never
be cleared. The sequencer still receives the suspend and reports the op as not
suspended.

The first terminal event of an erase or program pair sets ``half_ended``, and
from the next clock no suspend is committed for the pair. Together with the
rule above, no suspend is committed once either half's event has reached the
LUN. The flag is cleared when the next erase or program takes the LUN. An event
still in its input register or in the event stage has not reached the LUN, so a
suspend can commit in the two clocks after the sequencer has sent the op's
last event. The sequencer answers such a suspend with ``EVT_NOT_SUSPENDED`` and
no bus cycle, because the op's context has ended or is already free (interface
specification, "Sequence table", under ``WAIT_READY``). The op's own event has
then already cleared the park record, so the late ``EVT_NOT_SUSPENDED`` changes
nothing, and the read runs next.

The op leaves the park record at its terminal event (``EVT_DONE``,
``EVT_TIMEOUT`` or ``EVT_RESET_ABORT``) in any park state. A die reset of the
LUN therefore ends a parked op with ``ABORTED_BY_RESET`` and nothing is
resumed. A timeout of the suspend or resume op itself requests the automatic
die reset with the parked op's tag. Staged programs are never picked for a LUN
that is erasing, programming or parked, and a free LUN excludes a parked one,
so no other op can reach the die while its op is parked.

Multi-plane pairs
-----------------

Each table entry keeps the descriptor's ``multi_plane`` flag. Beside the match
vector, P1 registers two partner vectors, the matching reads, programs or
erases with the flag set whose block bit 0 is 0 and 1. Since each pick group
holds one pairable class, the group filter of the CAM already gives the kind.
P2 encodes the lowest tag of each vector and reads the page, t and scramble
flag of both candidates from two copies of those payload fields, one per plane,
so that neither read waits for the picked entry's plane. P3 takes the
candidate of the other plane than the picked entry.

=========  ==========  ===========================================================
kind       action      further conditions at P3
=========  ==========  ===========================================================
erase      5 (other)   none
read       3 (read)    LUN free (not a read in a suspension), both buffers free,
                       ``suspend_wait_q`` clear, same page and scramble flag
program    6 (stage)   both buffers free, ``suspend_wait_q`` clear, same page and
                       scramble flag
=========  ==========  ===========================================================

In every case the picked entry has the flag, the partner is still an unmarked
queued head of the same LUN and class on the other plane, and ``EP_MP_FIRST``
is valid in the bank of the commit's epoch. Otherwise the picked entry goes
alone. A candidate with another page makes the picked entry go alone, and no
other candidate is searched.

The commit sets the partner's phase through the table's second phase port
(``PH_RUNNING``, or ``PH_STAGED`` for a program pair), takes it off the LUN's
eligible count of its group and adds two to the bank count. The op carries the
partner in ``pair_valid``, ``pair_tag``, ``pair_block`` and ``pair_buf_id``.
A read or program pair reserves both buffers, the first half taking the lower
one. The assign register then holds the first half's record and a second
register the partner's, which moves up when the first is taken, and the op
waits until both have been taken.

A program pair is staged as one staged record with a second half (tag, block,
ready flag). Each staged notice belongs to the half whose buffer it names. The
record is dispatched when both halves are ready. When the first half leaves
early (a host error, a drop after an abort, a failed LUN), the second half
moves into its place and goes on as a single staged program. When the second
half leaves early, the first goes on alone.

Erase and program pairs end with two terminal events back to back, first
``tag`` and then ``pair_tag``. The first retires its entry, frees a program's
first buffer and hands the LUN's op over to the partner (tag, buffer and
block), and the second ends the op as for a single op. Suspend and resume
events of an erase pair carry the first tag, which the park record holds until
the first terminal event.

A read pair stays in the sequencer until its second ``EVT_DOUT_DONE`` (or
both stopped events), while its two halves become final separately through
``pnf_rrm``. The LUN holds the first half as its own op and the second in
``own_pair_*``:

* a final record of the first half that arrives while the pair is in the
  sequencer is held in ``final_early`` and applied at the first event, which
  then retires the first half and hands the op over to the second,
* a final record of the second half is held in ``pair_final_early`` while the
  pair is in the sequencer and applied at the second event, and retires the
  second half at once otherwise,
* a retry request of the second half is kept in ``pair_retry_*`` until the
  first half is final, and moves into ``retry_*`` with the handover, so a
  half's retry steps go out as single reads of its own block and buffer, and
  the two loops never overlap.

So each event and each final record retires at most one entry, and the CE's
recovery grant ends with the half that held it.

Epochs and bank counts
----------------------

``cfg_ch_epoch`` is registered in ``epoch_q`` before any use. P2 copies the
channel's ``epoch_q`` with the valid and scope bits of that epoch's bank, and P3
checks the pick against them. The op and the assign record carry this checked
epoch, and the entry counts against its bank from the commit's write until it
retires, so an op always runs with the epoch under which its scope and
validity were checked, even when a commit moves the channel between the pick
and the sequencer's first fetch. A program latches its epoch when it is staged
and keeps it until it runs. Retry steps, suspend and resume use the epoch of
the op they belong to, and a suspend is allowed only when ``EP_SUSPEND`` and
``EP_RESUME`` are valid in the bank of the running op's own epoch. An automatic
die reset counts against the bank of ``epoch_q`` at its dispatch until its
terminal event. An owed restore counts against the bank of its read's epoch
from the clock in which it is owed until its terminal event (see Owed
restore).

``sched_cfg_bank_busy[ch][b]`` is high while the count of bank ``b`` is not
zero. It is also high for bank ``b`` in the first clock in which
``epoch_q[ch]`` holds a new epoch of the other bank, because a commit decided
on the old epoch in the clock before writes its count only then. The
configuration bank therefore refuses shadow writes to the old bank until the
count has taken over.

Target scope, die reset and failed LUNs
---------------------------------------

An op whose entry point has target scope is dispatched only when its own LUN
is free and its CE mate is free or failed. It holds both LUNs until its
terminal event.

A die-reset descriptor is dispatched at once, whatever the two LUNs are doing
(with the one exception below), and marks both LUNs of the CE (when ``EP_RESET`` has target scope) as
resetting until the reset's own terminal event. Ops that the reset stops come
back as ``EVT_RESET_ABORT`` and are final, parked ops included. After
``EVT_TIMEOUT`` of any op the scheduler dispatches ``EP_LUN_RESET`` with the
timed-out op's tag as soon as no reset covers the CE. When a reset ends with
``EVT_TIMEOUT`` the LUN is failed (``sched_cfg_lun_failed``). Every later
command to it, staged programs included, completes with ``LUN_FAILED`` until
``cfg_lun_clear_failed``.

A read that has dispatched a retry step and now waits for the next one, with
nothing in the sequencer, has no context that a reset could stop. While such a
read holds either LUN of a CE, a die reset of that CE (descriptor or
automatic) is held back. The read's next step is dispatched as soon as
``pnf_rrm`` asks for it, even while a reset is pending on the CE, and the reset
follows in the next free slot of the op register. The reset then stops that
step in the sequencer, which ends the read with ``ABORTED_BY_RESET`` (the
sequencer's abort reaches the data mover) and leaves a restore owed. The hold
lasts at most the decode of the last step's slots and the rest of any op of the
CE mate already in the sequencer. A die reset is also held back while the CE's
owed restore is in the sequencer, and goes at the restore's terminal event.
A read that waits for the soft store holds a die reset back in the same way,
and its soft step 0 is then sent withdrawn ahead of the reset (see Soft
recovery).

Owed restore
------------

A read that has run a retry step leaves the die at a retry offset, and entry 0
of the retry table in the bank of the read's epoch must be written back before
the LUN takes new work. This restore is a record of its own, one per CE in
``pnf_sched_chan``, and not part of the read. It is owed from the clock in
which ``pnf_rrm``'s request with ``restore`` set reaches the read's LUN, or in
which a die reset or a busy timeout stops a retry step of the read
(``EVT_RESET_ABORT`` or ``EVT_TIMEOUT`` after ``own_retried`` was set). A reset
can stop a step whose slots have all decoded after ``pnf_rrm`` has asked for
the restore, and no second restore is then owed.

=========================  =======================================================
field                      meaning
=========================  =======================================================
``valid``                  a restore is owed on the CE
``busy``                   its ``EP_RETRY_RESTORE`` is in the sequencer
``lun``                    LUN of the read within the CE
``scope``                  the restore also holds the CE mate
``tag``, ``epoch``,        taken from the read when the restore is owed
``block``, ``page``
=========================  =======================================================

The record holds the read's LUN, and also the CE mate when ``EP_RETRY_READ`` or
``EP_RETRY_RESTORE`` has target scope in the bank of the read's epoch. A held
LUN is not free, stages no program, serves no further read of a suspension and
resumes no parked op. While the record is valid no retry step of either LUN of
the CE is dispatched, so a CE owes at most one restore.

The record counts against the bank of the read's epoch from the clock in which
it is owed. When a reset or a timeout stops a retry step, the read retires and
releases its own count in that same clock, so the bank never goes free in
between. A commit while the restore is owed or running moves only the epoch.
The restore runs with the read's epoch, so with entry 0 of the old bank, and
that bank stays busy, with copies and shadow writes refused, until the
restore's terminal event.

The read itself retires at its final record, as a read without retries does,
so intake does not close for the restore. The tag can come back through intake
while the restore still carries it. The restore's events are told apart by
their entry point, and no other unit acts on them.

``EP_RETRY_RESTORE`` is dispatched with the record's tag, epoch, block and page
when the channel's op register is free and all of the following hold:

* no reset is pending or running on either LUN of the CE,
* the read's LUN has not failed,
* the read's LUN has no op in the sequencer and no suspend, resume or resumed
  op,
* for a target-scope restore, the CE mate has none of these either.

A CE mate inside a suspension (suspend sent and its status not yet read, or a
read of the suspension dispatched) therefore finishes that step before a
target-scope restore starts, and takes no further step while the restore holds
it. A LUN-scope restore leaves the mate free, so the mate's suspend, status
read and read go on while the restore waits or runs. A target-scope loop holds
the mate until the read is final, so its restore finds the mate idle. After a
LUN-scope loop whose ``EP_RETRY_RESTORE`` alone has target scope, the restore
can find the mate inside a suspension and waits as described above.

=====================  ==========================================================
terminal event         record
=====================  ==========================================================
``EVT_DONE``           ends, count released
``EVT_TIMEOUT``        ends, count released, automatic die reset requested; the
                       restore is not repeated
``EVT_RESET_ABORT``    stays owed and is dispatched again
=====================  ==========================================================

The record is dropped, and its count released, when its LUN fails.

Abort and offline
-----------------

While ``cfg_ch_abort`` (a pulse) or ``cfg_ch_offline`` (a level) is high,
every entry of the channel that is not running is marked, including one that
enters in that clock, and nothing new is picked on the channel. Marked entries
never run. A marked entry is retired with ``ABORTED`` only when it is a chain
head, so an entry behind a running op keeps its tag and its place until that
op is final. The sweep retires one marked head a clock when the event stage is
empty, and so do the refusals of staged programs and of commands to failed
LUNs, so that none of them waits on the event decode of the LUNs. ``sched_cfg_sweep_busy[ch]`` is registered from the next
state of the marks and is high exactly while at least one marked entry of the
channel is in the table. It does not follow ``cfg_ch_offline``, and clears
once the last marked entry has retired while the channel stays offline. Ops
already handed to the sequencer finish normally, and so do suspensions,
resumes and restores, which are not table entries.

Read recovery
-------------

A retry request from ``pnf_rrm`` is stored on its LUN. Its CE is granted to one
recovery at a time (``recovery_q``), and the grant takes the scope of
``EP_RETRY_READ`` in the bank of the read's epoch (``recovery_scope_q``). The
grant holds the read's own LUN until the read is final. A parked op of that
LUN is resumed as soon as the read is not in the sequencer and runs to its
end before the first step.

A LUN-scope loop holds nothing else. The CE mate is scheduled as beside any
other op of the CE, so its picks, suspensions, reads inside a suspension and
resumes go on before, between and during the loop's steps. A target-scope loop
also holds the mate, which then takes no new op, because its steps need both
LUNs idle and would otherwise wait for ever. An erase or program
that the mate already runs can still be suspended for a read while the loop
waits to start, and the mate's parked op is resumed as soon as that read is not
in the sequencer. Each such suspension delays the start of the loop, at most
``suspend_limit`` times for one op.

The retry step (``EP_RETRY_READ`` with ``retry_step`` and ``slot_mask``) is
dispatched once the read's LUN has no op in the sequencer and no parked op, no
reset is pending or running on the CE and no restore is owed on the CE. A
target-scope step also waits until the mate has no op in the sequencer and
nothing parked, so its loop starts only after the mate's erase or program has
ended. ``pnf_sched_chk`` asserts this for every target-scope step.

A request with ``restore`` set creates the CE's owed restore instead (see Owed
restore). A request of the second half of a read pair is never a restore,
because that half runs its steps only after the handover. The grant ends when
the read is final. A final record that arrives while the read or a retry step
is still in the sequencer is held in ``final_early`` and takes effect at that
op's last event. When both LUNs of a CE need recovery, the second waits for
the first read to be final and for the first read's restore to end.

Soft recovery
-------------

An LDPC read that still has failed slots after its retry loop runs a soft loop
when the bank of its epoch has ``SOFT_LEN`` above 0. ``pnf_rrm`` asks for each
soft step with a retry request that has ``soft_step`` set and the soft entry k
(0 to ``SOFT_LEN``) in ``retry_step``. The request is stored on the LUN like a
retry request, with ``retry_soft`` set (``pair_retry_soft`` for the second half
of a pair), and the step goes out as ``EP_RETRY_READ`` with ``soft_step`` set,
k in ``retry_step`` and the failed slots in ``slot_mask``. The sequencer then
takes the feature parameters from the soft table instead of the retry table.

A soft step is dispatched under the conditions of a retry step, holds the same
LUNs and sets ``own_retried``. A die reset between two soft steps, a die reset
or busy timeout during one, the owed restore and a commit during the loop
therefore behave as for a retry loop, and the loop keeps its epoch and its bank
count until the restore has ended. The LUN, and the CE mate for target scope,
stay held from the first step to the end of the restore. The buffer returns
with the data mover's release after the final record, as after a retry loop,
so another read of the channel can take it while the restore is still owed. An
abort or offline of the channel does not stop the loop. Steps 1 to
``SOFT_LEN`` wait for nothing more than a retry step.

Soft step 0 also needs the soft store, which ``pnf_ldpc_soft`` grants to one
recovery at a time. The scheduler has one request bit per recovery context,
that is per buffer of a channel.

==============================  ======  ==================================================
port                            dir     meaning
==============================  ======  ==================================================
``sched_soft_req[ch][buf]``     out     the read that holds buffer ``buf`` of channel
                                        ``ch`` waits to run soft step 0
``soft_sched_grant[ch][buf]``   in      the store belongs to that read, registered in the
                                        store and held until it is released
==============================  ======  ==================================================

The bit is high while the read's LUN holds a soft step 0 request and the CE's
recovery grant (``recovery_q``) names that LUN. It is decoded from flops only,
so it rises in the clock after the later of the two is stored. Because the CE
grant is taken first, no read holds the store while it waits for its CE, and a
read that waits for the store holds nothing that the store's owner needs. Soft
step 0 is loaded only while ``soft_sched_grant`` of its buffer is high, in
addition to every condition of a retry step, and the bit is low from the clock
after that load. It also falls when the read becomes final in another way. The
store is released by ``pnf_rrm``'s final record or by the buffer release, so
the scheduler never drops a grant itself.

When both halves of a read pair need the soft loop, their loops run one after
the other as retry loops do. The second half's requests wait in
``pair_retry_*`` until the first half is final, and its steps wait until the
first half's restore has ended. The second half holds the LUN in between and
its own restore holds it after its loop, so the LUN takes no other work until
the second half's restore has ended. Each half raises the bit of its own
buffer.

A read that waits for the store (its bit high, no grant and nothing in the
sequencer) has no context that a die reset could stop. It holds back a die
reset of its CE as a read between two retry steps does (``held_read``), whether
or not it has run a retry step. As soon as a die reset is due on the CE, that
is a reset descriptor is an eligible head on either LUN or ``reset_pending`` is
set after a busy timeout, the read's soft step 0 is dispatched at once with
``withdraw`` set, without the grant and without waiting for the CE mate.
``withdraw_timeout`` is set as well when the reset follows a busy timeout. The
request bit falls with that load, and the reset is no longer held and goes as
usual after it.

The sequencer ends a withdrawn op without any bus cycle with
``EVT_RESET_ABORT`` (status ``ABORTED_BY_RESET``, or ``TIMEOUT`` with
``withdraw_timeout``), and the read is final as after a stopped retry step. A
withdrawn op does not set ``own_retried``, so a restore is owed only if a retry
step of the read had been dispatched. An owed restore is a direct load and can
reach the sequencer before the pick of a reset descriptor commits, as after a
retry loop that ends while a descriptor waits, and the reset then follows the
restore's terminal event. When the store grants the request in the clock in
which the withdraw is loaded, the grant is released by the buffer release that
follows the abort. A reset descriptor that an abort sweeps after the withdrawn
step has been loaded does not bring the read back, so the read then ends
``ABORTED_BY_RESET`` although no reset runs.

=========================================  ==============================================
event                                      outcome in the scheduler
=========================================  ==============================================
die reset or busy timeout during a soft    read final with ``ABORTED_BY_RESET`` or
step                                       ``TIMEOUT``, restore owed
die reset between two soft steps           held until the next step is loaded, which
                                           the reset then stops
die reset or timeout reset reaching a      soft step 0 withdrawn ahead of the reset, read
read that waits for the store              final with ``ABORTED_BY_RESET`` or
                                           ``TIMEOUT``, restore owed only after a retry
                                           step
commit during the loop                     no change, the bank stays busy until the
                                           restore has ended
abort or offline of the channel            the loop runs to its end
=========================================  ==============================================

The Murphi models do not contain the soft loop or the store. The rules of this
section are covered by the unit tests whose names begin with ``soft_`` and by
the assertions of ``pnf_sched_chk`` listed under Verification.

Not implemented
---------------

The scheduler cannot tell whether the sequencer has reached the busy wait of the
op it suspends, so it relies on the sequencer to suspend only an op that waits
for ready.

Models
------

Two Murphi models in ``model/`` are run by ``model/run.sh`` (``make model``) in
four runs. Each run must end without error within five minutes. Their state
counts and times are given in the Verification document, section Murphi models.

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
suspend program is not covered. Its restore is part of the read, and its
recovery manager sends a read's final record after the restore has ended. The
owed restore as a record of its own, with its own bank count and the read
retired at its final, is covered by the unit tests ``final_before_restore``,
``restore_reset_commit``, ``restore_after_timeout``, ``restore_mate_suspend``
and ``intake_during_restore`` only. It does not contain multi-plane pairs, and
its die reset still goes at once when a read waits between two retry steps, so
the hold described under die reset is covered by the unit tests only.

The pipeline model has three tags, two LUNs of one CE and two blocks and fires
one rule per clock, with an optional enqueue, retire decision and abort and a
free choice of the round-robin grant. It holds the stages of the RTL: P1 with
its CAM, P2 with the rotating encode and the copy of the LUN flags, P3 with the
commit decision, the commit register (W) and the retire register. A change of
either LUN (a commit write, a retire that frees a LUN, an abort) in the copy
clock or the P3 clock cancels the pick, and entries with a write in flight are
neither matched nor retired. Class 1 has target scope when ``TARGET`` is set,
so it needs both LUNs free and holds both. Picks of the two LUNs can be in
flight at once, which is more than the RTL allows on one channel, so the marks
alone must keep the commits apart. The model checks the eligible counters
against the table, that every waiting entry is named by a predecessor, that a
block has one tail, that a LUN is held by at most one entry and its busy flag
follows the entries that hold it, that no commit is written onto a busy LUN,
that no take or retire is written for an entry in the wrong state, per-block
order, that a committed pick reads the payload of the entry it dispatches, and
that no tag passes over a waiting entry of tag 2 (the one a lowest-first pick
would starve) twice. To keep the state count down only tag 2 is watched.

The full model, four commands with target scope and aborts, runs past five
minutes, so it is cut in two runs. ``pipe`` has three commands, which is too
few for any tag to pass tag 2 twice, so it checks everything but the pass
rule. ``pipe_fair`` has four commands on one LUN, without target scope and
without aborts, so the pass rule is checked with the deferred pointer update,
but the CE mate's marks, target-scope holds and aborts are not combined with a
fourth command.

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
recovery needs a quiet CE while a parked op waits for  grant the CE, resume parked ops, then retry      ``r1_parked_retry``
the recovering read
the suspended op completes with                        a later ``EVT_DONE`` or the event itself ends    ``dr6_suspend_finds_done``
``EVT_NOT_SUSPENDED``                                  the op, whichever comes
=====================================================  ===============================================  ==========================

The pipeline model also showed that no retire needs to be forwarded into the
pick stages, because P3 reads the table again. Since intake is closed while
the retire register is full, the table's same-clock forward is no longer
reached in the scheduler. It stays in the table, where the formal proof
drives an enqueue and a retire in one clock.

The sequencer always sends the finished op's own ``EVT_DONE`` after
``EVT_NOT_SUSPENDED``, so the RTL ends the op only at that event, which
carries the status the completion unit posts. ``EVT_NOT_SUSPENDED`` only
cancels the park. The message model still allows either event to end the op
and has not been changed, so it also covers a sequencer that reports the
status only once. Neither model contains the event stage or the registered
pick requests described above, because both only delay decisions that P3 and
the event stage check again on current state.

Verification
------------

``dv/unit/sched/run.sh [build folder]`` builds the testbench with Verilator
(``--assert``, checker bound) and runs every test. The testbench has behavioral
sequencers (with suspend, resume and the follow register), data mover,
recovery manager (retry steps, then soft steps 0 to the read's planned
``SOFT_LEN`` where it has one, then a restore with ``restore`` = 1, then the
final once the restore has been taken), soft store (one owner, requests granted
oldest first a clock after they are seen, released by the owner's final record
or buffer release) and completion unit. The sequencer stub ends a withdrawn op
at once with ``EVT_RESET_ABORT``. The testbench keeps its own record of arrival
order, finality and buffer owners, and it fails a dispatch ahead of an
unfinished older command of the same block, an array op to a busy or held LUN,
a non-read to a LUN with a parked op, a target-scope op (by the bank of the
op's own epoch) while the mate is busy, an assign of an owned buffer, a soft
step 0 that is not withdrawn while the store belongs to another buffer, and a
soft step out of order.

============================  ===================================================
test                          checks
============================  ===================================================
``dr1_back_to_back``          same-block commands entered in consecutive clocks
``dr1_retire_same_clock``     enqueue in the first clock after its tail's sweep
                              retire is written, never in that clock
``read_bypass``               a read passes a queued program to another block
``no_bypass_same_block``      a read waits for the program of its block
``bypass_limit``              reads first, at most ``bypass_limit`` pass a program
``target_scope_hold``         read ID waits for the mate and holds it
``die_reset_at_once``         reset goes at once, stops both LUNs, queue resumes
``abort_stale_link``          marked chain behind a running op, staged program
``epoch_latched``             op keeps its epoch, bank busy until the read is final
``timeout_reset_failed``      automatic reset, failed LUN, clear
``op_waits_assign``           model case above
``final_before_dout``         model case above
``final_before_restore``      the final reaches the LUN while its restore waits
                              behind another LUN's op: the read retires, the
                              restore still holds the LUN and is sent, and a
                              target-scope op of the CE mate waits for it; then
                              the restore request and the final overtake the last
                              step's own event, the restore is still sent and the
                              read retires once
``scope_failed_mate``         model case above
``staged_failed_lun``         model case above
``host_error``                staging error completes the program, chain goes on
``dr5_suspend_cap``           ten reads to a LUN mid-erase with ``suspend_limit``
                              3 and ``reads_per_suspend`` 2: three suspensions,
                              two reads each, three resumes, the erase completes
                              once and the last four reads run after it
``suspend_limit_third``       one read per suspension, the read arriving after the
                              third suspension waits for the erase
``dr6_suspend_finds_done``    the suspend finds the erase finished with FAIL: one
                              ``ERASE_FAIL``, one retire, no resume, the read
                              enters after the erase's status
``reset_while_parked``        die reset with an erase parked and a read running:
                              both end once, nothing resumes, the queue goes on
``retry_steps``               three steps with rising ``retry_step``, restore,
                              final, all on the read's epoch across a commit
``r1_parked_retry``           target-scope retry on a LUN with a parked erase: the
                              erase is resumed and ends before the first step, and
                              nothing else runs during the loop
``r1_both_luns_fail``         both LUNs of a CE need retries: the loops do not
                              overlap and both finish
``retry_mate_busy``           a read of LUN 0 needs two target-scope retry steps
                              while LUN 1 erases: no step goes before the erase
                              ends, then the loop and its restore run
``retry_lun_scope_suspend``   a read of LUN 0 runs four LUN-scope retry steps
                              while LUN 1 erases: the loop starts during the
                              erase, a read of LUN 1 suspends it between two
                              steps within 200 clocks of its arrival, the erase
                              is resumed, and the loop ends with its restore
``retry_wait_suspend``        a target-scope loop of LUN 0 waits for the erase of
                              LUN 1: a read of LUN 1 in that wait suspends the
                              erase within 200 clocks, the erase is resumed and
                              ends, then the two steps and the restore run with
                              no other op between them
``r5_reset_in_retry``         target reset stops a retry step after a commit:
                              restore of the read's epoch goes before the LUN's
                              next read, with ``a_busy_rises_active`` bound
``r6_epoch_scope``            commit while a feature op waits for the sequencer:
                              its epoch and scope stay, the next op takes the new
                              bank's target scope
``sweep_offline_clear``       offline with entries queued and one behind a running
                              erase: ``sched_cfg_sweep_busy`` stays high until
                              the last marked entry retires, then clears with the
                              channel still offline, and an abort with nothing
                              queued does not set it
``fair_pick``                 a read with tag 255 among a stream of reads with
                              tags 0 to 9 to other blocks of its LUN: it is
                              dispatched after at most nine other reads
``suspend_next_buffer``       an erase runs on LUN 0 while reads of CEs 1 to 3
                              stream with one read always waiting for a buffer;
                              a read to LUN 0 arrives with both buffers taken:
                              its suspend is dispatched within 20 cycles of the
                              next buffer release, ahead of the waiting read of
                              CE 3, and the read runs before the erase ends
``reads_beside_erase``        an erase with no read for it runs on LUN 0: two
                              reads of other CEs hold both buffers at once
``suspend_meets_end``         a read enqueued at 24 offsets around the end of an
                              erase, so that a suspend pick reaches P3 in the
                              clock the erase's ``EVT_DONE`` lands: the erase
                              retires once and no park record is left
``mp_erase_pair``             two flagged erases on different planes go as one
                              op and complete with their own statuses (one
                              ``ERASE_FAIL``); same-plane erases, a missing flag
                              and an invalid ``EP_MP_FIRST`` give no pair
``mp_pair_abort``             abort with a pair queued aborts both halves, abort
                              with a pair running lets both end normally and
                              aborts the read chained behind it
``mp_pair_timeout``           an erase pair times out with its two events 30
                              cycles apart: each half retires once and one
                              automatic die reset is dispatched
``mp_pair_suspend``           a read suspends a running pair, which is resumed
                              and ends once per half
``reset_between_steps``       target reset while a read waits between retry
                              steps 2 and 3: step 3 goes, the reset follows and
                              stops it, the read ends with ``EVT_RESET_ABORT``,
                              the restore of the read's epoch goes before the
                              LUN's next read
``random`` (seeds 1 to 4)     mixed traffic on few blocks with aborts
``random_suspend``            the same with suspension enabled and random limits
(seeds 1 to 3)
``random_mp`` (seeds 1, 2)    the same with every erase flagged for pairing
``mp_read_pair``              two flagged reads of one page on both planes go as
                              one op on both buffers and retire once each;
                              another page, the same plane and an invalid
                              ``EP_MP_FIRST`` give no pair; both finals arrive
                              before the pair's events, and the LUN is released
                              only after them
``mp_program_pair``           two flagged programs are staged in both buffers and
                              go as one op, one half ``PROGRAM_FAIL``; a staging
                              error on either half completes it ``HOST_ERROR``
                              and the other half runs alone
``mp_pair_half_fails``        one half of a read pair needs two retry steps: only
                              that half retries, alone, after the pair; then both
                              halves need retries and the loops do not overlap
``mp_pair_staged_abort``      abort while a program pair is staged: both halves
                              complete ``ABORTED`` at their staged notices, no
                              program op is sent, both buffers return
``mp_pair_one_buffer``        a read of another LUN holds one buffer: two flagged
                              reads and two flagged programs run alone
``random_mp_all``             mixed traffic with suspension, every read, program
(seeds 1 to 3)                and erase flagged, half of them followed at once by
                              a partner, some reads retried; at least one read
                              or program pair must form
``restore_reset_commit``      a target reset stops retry step 2 of a read on
                              epoch 4 and the channel commits to epoch 5 during
                              the reset: bank 0 is busy in every clock until the
                              restore's terminal event and free after it, the
                              restore runs on epoch 4, and the LUN's next read
                              goes after it on epoch 5
``restore_after_timeout``     a retry step times out: one automatic die reset,
                              then the restore on the read's epoch across a
                              commit, bank 0 busy until it ends, the LUN's next
                              read after it
``restore_mate_suspend``      a LUN-scope restore held 600 clocks in the
                              sequencer: the CE mate's erase, suspend and read go
                              meanwhile; then a target-scope loop starts while the
                              mate is inside a suspension: the mate's read, resume
                              and erase end first, and a mate erase queued later
                              waits for the restore's end
``intake_during_restore``     ``sched_fe_ready`` stays high while the restore
                              runs, three descriptors (one reusing the read's
                              tag) enter at once, reads of other CEs run during
                              the restore and the LUN's own read after it
``pair_suspend_meets_end``    a read enqueued at 24 offsets around the first
                              terminal event of an erase pair, whose second event
                              is held 30 clocks: suspend picks reach P3 in the
                              clock of the first event and after it, no suspend
                              commits from that clock on, each half retires once
``cr2_event_after_commit``    an erase's terminal event in the clock after its
                              suspend commit, and a read's final that releases its
                              chain successor in the clock after a program stage
                              on the same LUN (16 offsets): nothing is lost and
                              every command retires once
``assign_wait_long``          the data mover takes no assign for 300 clocks: the
                              read's op is not shown until the clock after the
                              assign is taken, and a read with a ready data mover
                              reaches the sequencer one clock after its assign
``cr1_mate_commits``          an erase and a target-scope read ID of one CE
                              enqueued 0 to 7 clocks apart, in both orders: they
                              never overlap; then two reads of other LUNs
                              enqueued 0 to 3 clocks apart while one buffer is
                              held: exactly one takes the last buffer
``cr2_suspend_write``         a read enqueued at 32 offsets around the end of an
                              erase, so that the erase's ``EVT_DONE`` lands in
                              the clock of a suspend's write at least once: the
                              erase and the read retire once, no park record,
                              hold or buffer is left
``cr2_final_write``           a read's final, which releases a read chained
                              behind it, lands at 16 offsets around the write of
                              a program stage of the same LUN, at least once in
                              that clock: every tag retires once, the successor
                              runs after the final and the program runs once
``cr3_offline_sweep``         40 commands on one channel, offline raised at 12
                              points while the first ones are picked and
                              committed: every tag retires once and completes at
                              most once
``cr5_epoch_between``         the epoch moves 0 to 9 clocks after a read ID is
                              enqueued, with its entry LUN scope in one bank and
                              target scope in the other and the mate erasing: a
                              read ID checked in the old bank runs with that
                              epoch and counts on that bank, one checked in the
                              new bank waits for the mate, and both cases occur;
                              an erase of a bank without ``EP_SUSPEND`` is not
                              suspended after the epoch moves to a bank with it,
                              and one of a bank with it is suspended after the
                              epoch moves away
``cancelled_pick``            a read of LUN 0 picked at 16 offsets around the
                              end of an erase of its CE mate: some picks are
                              cancelled, no cancelled pick is written, the read
                              is dispatched and retires once
``soft_after_retry``          two retry steps, then soft steps 0 to 4 in order
                              on the read's epoch, soft step 0 after the grant,
                              one request that falls after the grant and by the
                              step's load, the restore after the last step and
                              the LUN's next read after the restore
``soft_no_retry``             ``RETRY_LEN`` 0 with target scope: soft steps 0 to
                              2 follow the first read, then the restore
``soft_grant_delayed``        the store stays owned for 600 clocks: the request
                              stays up, soft step 0 waits and goes within 30
                              clocks of the grant
``soft_ce_mates_wait``        a read of channel 1 owns the store with its soft
                              step 1 held, and reads of both LUNs of a CE of
                              channel 0 fail at once with target-scope entries:
                              one request of the CE is up, neither read ends
                              while the store is owned, then all three loops
                              complete, the store goes to the owner first and
                              the two recoveries of the CE do not overlap
``soft_pair_both``            both halves of a read pair go soft: two grants on
                              two buffers, the second loop starts after the first
                              restore has ended and a later read of the LUN goes
                              after the second restore
``soft_reset_waiting``        a reset descriptor of the CE reaches a read that
                              waits for the store after two retry steps, then one
                              without retry steps: soft step 0 is withdrawn
                              before the reset, the read ends
                              ``ABORTED_BY_RESET``, the request falls without a
                              grant and a restore follows only the first read;
                              two soft recoveries are then served
``soft_timeout_waiting``      the CE mate's erase times out while a read waits
                              for the store, with and without a retry step:
                              withdrawn with ``withdraw_timeout``, status
                              ``TIMEOUT``, the automatic reset after the
                              withdrawn step and a restore only after a retry
                              step
``soft_reset_in_step``        a die reset stops soft step 2 after a commit: no
                              withdraw, no later step, the restore on the read's
                              epoch after the reset, the store released, the
                              LUN's next read after the restore on the new epoch
``soft_commit_step2``         a commit during soft step 2: every step and the
                              restore keep the read's epoch, bank 0 is busy in
                              every clock until the restore's terminal event and
                              the LUN's next read goes after it
``soft_withdraw_race``        the CE mate's erase times out at 40 offsets
                              around the rise of a read's store request, with
                              the store free: every command retires once, a
                              withdrawn read runs no later step and the store
                              is released each time; both the withdraw and the
                              grant occur, and once both in the same clock
============================  ===================================================

The bound checker ``pnf_sched_chk`` asserts the held payloads of the op, assign
and completion outputs, that a read or program reaches the sequencer only after
the data mover has taken the assign of its buffer with its tag
(``a_assign_before_op``, pair halves included), intake onto a free entry only,
that only unmarked heads leave the queue, that a marked entry retires only as a
head, per-block order, that array ops go only to a LUN held by that op, that
``sched_cfg_sweep_busy`` equals the presence of marked entries of its channel,
that suspend and resume name the LUN's parked op in the matching park state,
that only a read runs beside a parked op, buffer reservation and release, the
range of the bank counts, and the wait bound of a head (at most 255 commits of
other tags of its LUN and group, counted as described under the pick
pipeline). ``pnf_sched_order_chk`` also asserts that a bank's count rises only
for an epoch that ``epoch_q`` held one or two clocks earlier, and that the old
bank reads busy in the clock the epoch moves.

For the soft loop ``pnf_sched_chk`` asserts that soft step 0 reaches the
sequencer only with the grant of its buffer unless it is withdrawn
(``a_soft_step0_grant``), that only a soft step 0 is withdrawn
(``a_withdraw_step0``), that each request bit comes from exactly one read
(``a_soft_request_owner``), that a read raises it only under its CE's
recovery grant (``a_soft_request_ce``), that it falls only with the load of
soft step 0 or the read's finalize (``a_soft_request_held``), and that a step
is withdrawn only while a die reset is due on the CE and the read waits for
the store (``a_withdraw_reset``).

``a_stage_lun_quiet`` in ``pnf_sched_chk`` asserts the staging rule of the
interface specification (Scheduling) in the first clock in which a program's
assign is offered. The program's LUN must then run no erase or program and have
no op parked. The LUN may take an erase or program of another block after that
clock, while the program waits for its data or its dispatch, so the rule is not
checked later. The second half of a program pair is offered right after the
first and is checked through it. Three cover points go with the assertion:

===========================  ==================================================
cover point                  hit when
===========================  ==================================================
``cover_stage_beside_read``  a program is staged while its LUN runs a read
``cover_stage_mate_busy``    a program is staged while its CE mate runs or has
                             parked an erase or program
``cover_staged_lun_busy``    the LUN of a staged program has taken an erase or
                             program
===========================  ==================================================

With coverage on, ``random_1``, ``random_suspend_1``, ``random_mp_1`` and
``random_mp_all_2`` each hit all three. They are in a design checker, so the
cover report of ``make coverage``, which lists the testbench's cover points,
leaves them out.

Elaboration of ``pnf_sched`` alone at eight channels of eight CEs takes under
a minute in Yosys (``scripts/elab.sh``) and reports no latch or driver
problem.
