Channel sequencer
=================

Each channel has one sequencer, ``pnf_seq``. It keeps a context for every
operation that the scheduler has handed to the channel, runs the operation's
microcode from the sequence table of the operation's epoch, and drives the one
PHY bus that the channel's 16 LUNs share. The sequence table, the implicit gaps
and the scrambler keystream seen by software are specified in the sequence
table section of the interface specification. This document describes how the
sequencer implements them.

Structure
---------

=====================  ==============================================================
module                 contents
=====================  ==============================================================
``pnf_seq``            op register, dispatch, initialization, contexts, segment
                       arbiter, event unit
``pnf_seq_ctx``        one context: state, busy timers, fields saved between runs
``pnf_seq_exec``       microcode executor, bus cycle queue, chunking, reselection
``pnf_seq_dec``        microinstruction decode for the executor
``pnf_seq_dp``         page-buffer side of data transfers, data-mover event queue
``pnf_scram``          keystream register
``pnf_seq_rr``         round-robin priority encoder
``pnf_seq_pkg``        types, constants, column and address helpers, keystream step
``pnf_seq_chk``        bound assertions
=====================  ==============================================================

One executor runs one context at a time and owns the bus while it does. A
context runs from the point where it becomes runnable to the point where it
must wait (``WAIT_READY``, ``DELAY``, a looping ``STATUS_POLL`` that saw busy,
the end of a data chunk) or ends. Such a run is a bus segment. Every context
waits on its own timers in parallel, so the executor is never blocked by a
LUN that is busy.

Contexts
--------

A context is indexed ``{ce, lun, k}``, with two contexts (k = 0 and 1) for each
of the 16 LUNs. Normally a LUN uses one of them. The second holds a suspend or
resume operation, or the read that runs while a program or erase is parked.
The fixed fields of the op (tag, entry, epoch, row address, buffer, scramble
flag, feature fields, retry step, slot mask and an internal flag) are written
at dispatch. The row address is computed there from ``page_bits`` and
``block_bits`` of the op's profile.

=================  ===============================================================
state              meaning
=================  ===============================================================
``CTX_FREE``       no operation
``CTX_RUN``        waiting for the bus, as a short segment or as a data chunk
``CTX_EXEC``       owned by the executor
``CTX_WAIT_RDY``   LUN busy, watching R/B#, the poll interval and the timeout
``CTX_POLL_WAIT``  looping status poll saw busy, waiting ``poll_interval``
``CTX_DELAY``      counting a ``DELAY``
``CTX_HOLD``       busy operation frozen while a suspend runs on the other context
``CTX_PARKED``     suspended operation, timeout frozen
``CTX_ARMED``      suspend operation waiting for its operation to reach the busy wait
``CTX_DONE``       event waiting for the event unit
=================  ===============================================================

The executor loads the variable fields of a context when it takes it (program
counter, transfer position, saved keystream, positioned flag, recorded status
byte, result) and writes them back when the run ends, together with the next
state and its timer values.

Dispatch
--------

``seq_sched_ready`` is high when initialization has finished and the op
register is empty or its op leaves in the same clock, so one op is taken every
clock while the ops find their contexts free. The ready never looks at
``sched_seq_valid`` or at the offered op. An op leaves the register for a free
context of its LUN. A reset (``EP_RESET`` or
``EP_LUN_RESET``) first requests an abort of every busy context of its LUN, and
of the other LUN of the CE when its entry has target scope, and waits until
those contexts are free before it starts. A suspend is installed into the free
context of its LUN in ``CTX_ARMED`` and is described under suspend and resume.
Dispatch changes another context only in a clock in which the arbiter grants
nothing, so a grant and a hold or abort never meet.

An op for a LUN with a suspend in progress moves from the op register to a
follow register, one per channel, so that ops for other LUNs are not blocked
behind it. It is installed when the suspend context is free and the other
context of the LUN is free or parked. A read therefore never overtakes the
status read of an operation that finished before its suspend took effect. A
second op behind a suspend waits in the op register.

Arbitration
-----------

The arbiter grants a context when the executor is idle or releasing. Contexts
that need the bus for commands, addresses, status polls or the busy polls of
``WAIT_READY`` are short requests, and data chunks are long requests. A read
that leaves ``WAIT_READY`` on R/B# asks as a long request, because its next
step is the data-out. Each class has a round-robin priority encoder. A short
request wins over a long one, except that after four short grants in a row
while a long request waits, the long request is granted.

Busy polls of ``WAIT_READY`` are limited by a poll credit. The credit is set
at reset and whenever a data chunk reaches its 256-clock budget, and a granted
poll that is not urgent clears it. Without the credit, a poll is granted only
when no long request waits, and it does not count as a waiting short request
for the cut of a running chunk. Between two chunks of a transfer there is
therefore at most one busy poll.

Among long requests, a transfer that has moved part of its page (a saved
position other than zero) goes first, so a page that has started streaming
finishes before another waiting page starts. A program's data-in that reaches
the bus in a short run can still start while a read's page waits.

Both rules were added after a probe of the top-level ``suspend`` test on its
slow-profile channel, where both LUNs of CE 0 erase and CEs 1 and 2 read. Each
of the two erasing LUNs polled about every 435 clocks, and the polls (about 86
clocks each with the 30-clock ``t_whr``) took about 40% of the bus. The two
pages in data-out alternated chunk by chunk and got about 28% of the bus each,
so a page's 9,216 clocks of data-out took about 29,000 to 30,000 clocks. The
reads held their buffers for 33,400 and 35,400 clocks: 174 clocks to the 00h,
4,000 clocks of array read, the data-out, and under 1,000 clocks to the
release.

A context that runs a suspend operation is urgent. Its short and poll requests
go ahead of every other request, the starving long request included, and they
need no poll credit.

A run that was granted as short and reaches ``DIN`` or ``DOUT`` releases the bus
as a long request if a short request waits, so that waiting commands go ahead
of the first chunk.

Suspend hold
~~~~~~~~~~~~

When a suspend operation ends with ``EVT_SUSPENDED`` and the follow register
holds an op for the same LUN, the arbiter grants nothing else, from the clock in
which the executor releases the suspend until that op has been installed into
the freed context, and then grants it at once. The ready poll or R/B# rise, the
confirming status read and the read's 00h, address and 30h thus form one bus
hold, which can be stretched only by ``sched_seq_evt_ready`` being low, because
the suspend context is freed by its event.

Executor
--------

The executor fetches a microinstruction with ``seq_cfg_mi_req``, decodes it in
the next clock and pushes the resulting bus cycles into a two-entry queue in
front of ``pnf_phy_if``. The decode clock never fetches, so the executor never
requests the sequence table in two clocks in a row, and the configuration bank
uses the clocks between fetches for table writes and copies. The retry-table
read of a ``FEATURE_WRITE`` is made in the decode clock and keeps the same gap. Address bytes come from a shift register loaded at
decode. A fetch of the next microinstruction takes one clock, which costs
nothing beside the seven-clock command and address cycles of the reset profile.

Before a run ends in ``WAIT_READY`` the executor pushes ``t_wb`` and then waits
until the cycle queue is empty and ``phy_seq_idle`` has been high for three
clocks. Only then may the context look at R/B#, because ``phy_seq_rb_n`` lags
the bus by a flop and the PHY may report idle one clock late. A resume
operation ends the same way, so that the parked operation does not take the
suspended LUN's R/B# as the end of its busy time.

Status and result reads wait for their data word before the executor goes on.
Data-out and status words return in order with no back-pressure. The executor
counts read cycles that have not returned and routes a returning word to
itself during a status or result read and to the data path otherwise.

Chunking and reselection
------------------------

A data transfer counts clocks from the start of its chunk, the reselect
preamble included. At every word boundary after the first word of the chunk it
checks whether another word (eight beats at the profile's data cycle) still
fits in 256 clocks. When it does not and a short request waits, the chunk
stops. A waiting data transfer never cuts a running one, so a page that has
started streaming finishes before the next page starts and the page buffers
free up in the order they were filled. The executor then waits until every data-out word has returned
and been written, saves the transfer position and the keystream register in
the context, and releases the bus as a long request. When nobody is
requesting, the chunk count restarts and the transfer goes on without a break.

A grant clears the positioned flag of every other context on the granted
context's CE, because any command to that CE can move the column pointer or
change the LUN that drives data. Traffic on other CEs leaves the flag alone. The flag is
also cleared by a status read and by a skip between masked slots, and it is
set by a full or column address. A chunk that starts without the flag runs the
``EP_RESEL_DOUT`` or ``EP_RESEL_DIN`` preamble from the op's bank and then
``t_ccs`` or ``t_adl``. A chunk that starts with the flag set runs ``t_rr``
(data-out) or ``t_adl`` (data-in).

Multi-plane pairs
-----------------

A pair occupies one context. At dispatch the context also stores the second
plane's tag, buffer and row address, computed with the same profile fields as
the first. The dynamic state holds the plane that the LUN's column pointer was
last set to, a plane-step bit for plane-2 microinstructions and the second
plane's status byte.

The executor resolves the plane field at decode. Inside a reselect preamble the
plane is that of the transfer being served, which the executor latches when the
transfer starts, because the preamble's own microinstructions replace the
transfer's in the decode register. For the same reason the second page of a
plane-2 ``DOUT`` fetches its microinstruction again before it starts. A
transfer whose plane differs from the positioned plane runs the preamble even
when the positioned flag is set. A plane-2 ``STATUS_POLL`` reloads the address
register with the second row and goes back to the command state when the first
status is ready, so the second poll needs no fetch.

The tag, buffer and row that the data path latches at the start of a transfer
come from the transfer's plane, so slot events and the keystream seed follow the
plane without any change to ``pnf_seq_dp``.

A soft step is a retry read with ``soft_step`` set. Its table lookup for
parameter source 1 drives ``seq_cfg_retry_soft`` high, so the configuration
bank answers from the soft table in the same clock as a retry lookup. The data
path also latches ``soft_step`` and ``strobe0`` (``soft_step`` with
``retry_step`` 0) at the start of the transfer, and every ``DM_SLOT_LANDED`` of
the op carries them. Nothing else in the run of a soft step differs from a
retry step.

Data path
---------

For data-out the data path XORs each returned beat with the keystream (when
the op scrambles), packs eight beats into a word and writes word 36k + w of
the op's buffer. After the page buffer accepts the 36th word of a slot, it
queues ``DM_SLOT_LANDED``. The NAND side of the page buffer is always ready, so
one write register is enough, because a word takes at least eight clocks to
fill.

For data-in it reads words ahead into a four-word queue, keeping reads in
flight and queued words at four or fewer, and hands out one beat per clock.
When a chunk stops, the queue is emptied and reads still in flight are dropped,
and the next chunk reads again from its resume word.

The data-mover event queue holds four entries. The executor starts a slot only
when at most two entries are used and no landed event is waiting, and a read
abort from the event unit is queued only when two entries stay free for
landing slots. A read abort therefore always follows the landed events of the
same read.

The keystream register holds the word for the next beat. At the start of a
chunk it is loaded from the seed of the slot (at word 0) or from the value
saved in the context. Every beat advances it by 32 steps, and the last beat of
a slot loads it with the next slot's seed advanced once. The 32-step advance is
a fixed XOR network of at most 32 inputs per bit.

Busy tracking and timeouts
--------------------------

A context waiting in ``CTX_WAIT_RDY`` ignores R/B# for three clocks after it
enters the state. After that, R/B# high ends the wait. The first pin level that
a context takes is at the earliest that of the seventh clock after the ``t_wb``
gap, so no level from inside the gap of its own busy start is ever used. A
level from inside the gap of the CE mate's new busy time can be, and it is
right for the waiting LUN, whose own busy time has been on R/B# since its gap.
When R/B# is low and the
other LUN of the CE is busy, the context requests a poll segment each time its
interval counter reaches zero. The poll sends 78h, the row address, ``t_whr``
and a status read. RDY set continues the run at the next microinstruction, RDY
clear returns the context to waiting with a new interval. A LUN counts as busy
from the end of its ``WAIT_READY`` or looping poll until ready is seen, and
not while parked.

The timeout counter is loaded with the profile's ``timeout`` of the class when
``WAIT_READY`` releases the bus, or with ``timeout[TO_STATUS]`` when a looping
``STATUS_POLL`` first sees busy. It counts down in every clock of the busy wait,
including the clocks spent waiting for a poll grant and in the poll segment
itself, until ready is seen. It stops in ``CTX_HOLD`` and ``CTX_PARKED``. At
zero the context ends with ``EVT_TIMEOUT`` when it is next waiting. No poll is
requested once the counter is zero, but a poll that is running when it reaches
zero finishes first. An operation that waits by polls therefore raises
``EVT_TIMEOUT`` at most the profile's timeout, one ``poll_interval`` and one poll
segment (78h, three address cycles, ``t_whr`` and the status cycle) after its
busy wait began.

Die reset
---------

An abort request is a sticky flag per context. A context that is waiting,
delayed, held or parked ends at once with ``EVT_RESET_ABORT``. The context in
the executor stops before its next bus cycle, in a data chunk before its next
beat, waits for returning words and the data-in flush, and then ends the same
way. The event unit sends ``DM_DOUT_ABORT`` with the same status for a read or
retry read that ends with ``EVT_TIMEOUT`` or ``EVT_RESET_ABORT``. The reset
operation itself starts only when all affected contexts are free, so its
event follows theirs.

The scheduler withdraws a read that waits for the soft store when a die reset
reaches its CE, by sending its soft step 0 with ``withdraw`` set ahead of the
reset. Such an op is installed like any other but enters ``CTX_DONE`` at once
with ``EVT_RESET_ABORT`` and status ABORTED_BY_RESET (TIMEOUT when
``withdraw_timeout`` is set). It is never granted the bus, makes no table
lookup and lands no slot, and the event unit sends its ``DM_DOUT_ABORT`` with
the same status as for any aborted read. The reset behind it waits for the
context to be free as usual.

Suspend and resume
------------------

A suspend operation is installed in ``CTX_ARMED`` and requests nothing. It
takes effect only when the operation in the other context of the LUN is in
``CTX_WAIT_RDY``, which it enters after its ``t_wb`` gap. In the first clock in
which the arbiter grants nothing and that holds, the operation moves to
``CTX_HOLD`` and the suspend to ``CTX_RUN``. Until then the operation runs on,
so the suspend program never falls between the command, address and data
cycles of a program or erase, nor between its ready and its status poll. The
held operation's R/B#, poll and timeout watching stop with the hold.

The suspend program then runs in the second context. At its END the recorded
status decides. With the profile's ``susp_bit`` set, the event is
``EVT_SUSPENDED`` and the held context is parked. Otherwise the event is
``EVT_NOT_SUSPENDED`` with the status that the finished operation would report,
and the held context goes back to waiting. It then sees ready, reads status and
ends with its own ``EVT_DONE``.

An operation can also end while its suspend is armed, for example after its
ready was seen and before its status poll. The suspend then ends at once with
``EVT_NOT_SUSPENDED`` and the operation's own status and status byte, and it
sends no bus cycle. When the other context is already free at that point, the
suspend program runs against the idle LUN and its status read decides as above.

A finished context whose other context holds an unfinished suspend is not
picked by the event unit, so ``EVT_NOT_SUSPENDED`` comes before the
``EVT_DONE`` of the operation it names. The exception is an operation whose
event had already been picked when the suspend was installed.

A resume operation runs its program and ends with ``EVT_RESUMED``, and the
parked context goes back to waiting with its remaining timeout.

Initialization
--------------

After ``cfg_init_done`` the sequencer puts an internal ``EP_RESET`` op with
epoch 0 into the op register for each CE enabled in ``cfg_ce_enable``, in CE
order. These ops run like any other but raise no event. ``seq_init_done``
rises when the last of them has finished, and ``seq_sched_ready`` stays low
until then.

Events
------

A round-robin encoder picks one context in ``CTX_DONE`` that is not held back
behind a suspend of its LUN. In the next clock the event is built from that
context and placed in the output register, and the context is freed. Internal ops are freed without an event. One event leaves at
most every third clock, which is far above the rate at which operations end.
A pair keeps the picked context for a second event, built with the second
plane's tag, buffer and status once the first event has left the output
register, and only then frees the context. A data-out abort for the second half
waits the same way, so the data mover never sees the halves out of order.

Assertions
----------

``pnf_seq_chk`` is bound into ``pnf_seq``. It checks the following:

* every valid/ready payload of the sequencer's interfaces is held until it is
  taken, and ready is low before ``seq_init_done``,
* every bus cycle pushed by the executor carries the epoch and CE of the
  context that runs,
* no command other than 70h, 78h or FFh reaches a LUN whose other context is
  busy (reset, suspend, resume and read status excepted, and for read ID and
  set features the other LUN of the CE too),
* a finished context is freed only by its event, and an operation's event is
  not picked while a suspend of its LUN is unfinished,
* an op enters the follow register only while its LUN has a suspend, stays
  there unchanged, and is installed only into a free context of that LUN once
  the suspend has ended and the other context is free or parked,
* from the release of a suspend that starts the bus hold, no bus cycle is
  pushed and no context but the follow op's own is granted,
* a suspend pushes bus cycles only while the other context of its LUN is held
  or free, and a context is held only from ``CTX_WAIT_RDY``,
* no data word or landed event is overwritten, the data-mover queue never
  overflows and no word returns unrequested.

Verification
------------

``dv/unit/seq/run.sh`` builds the unit testbench with Verilator and runs it.
The testbench contains its own PHY stub (cycle lengths from the profile, read
data four clocks after the cycle, R/B# per CE through one flop, busy starting
ten clocks after the confirm command) and a NAND command decoder that checks
command and address sequences, the busy-LUN rule, the ``t_wb``, ``t_whr``,
``t_adl``, ``t_ccs`` and ``t_rr`` gaps, and data against a sparse array. The
scrambled data are checked against the keystream computed independently from
the interface specification. The tests cover initialization with a disabled
CE, scrambled program and read, two reads on one CE with commands of other
CEs cutting their data-out, erase and program failure, write protection, read
ID, read status, an invalid entry (the bench clears ``EP_RETRY_RESTORE``,
which the reset contents make valid), the 78h poll path, a retry read of three
slots, a busy timeout followed by the automatic die reset, a busy timeout of a
read that waits by 78h polls beside an erasing CE mate, a target reset in mid
data-out with a program on the other LUN, a suspend and resume around a read,
and a suspend that arrives after the program has finished. The polled timeout
must end no earlier than the bank's ``timeout[TO_READ]`` and no later than the
bound given under busy tracking, measured from the end of the ``t_wb`` gap.

The same script runs ``tb_pnf_seq_chan``, which drives ``pnf_chan`` with the NAND
and PHY models. Besides a program, reads on both LUNs of a CE, an erase, read ID
and read status, it offers suspends at the three points where the operation is
not yet in its busy wait:

====================================  ================================================
case                                  expected
====================================  ================================================
suspend during a program's data-in,   ``EVT_SUSPENDED`` after the program's 10h, the
with the chunk cut by another CE      read runs, the resumed program writes its data
suspend while an erase waits for the  ``EVT_SUSPENDED`` after the erase's D0h, the
bus behind a data-out on another CE   read runs inside the suspension, the resumed
                                      erase completes
suspend after a program has turned    ``EVT_NOT_SUSPENDED`` ahead of the program's
ready, before its status poll         ``EVT_DONE``, no 61h on the bus, the read runs
                                      after the program
suspend of an erase set to fail,      the read runs, the resumed erase ends with
with a read inside                    ``ERASE_FAIL`` and leaves the block unchanged
suspend of a program set to fail      status shows RDY and the suspended bit without
                                      FAIL in the suspension, the resumed program
                                      ends with ``PROGRAM_FAIL`` and FAIL set
====================================  ================================================

It then runs multi-plane pairs on one LUN, with the expected data taken from
the NAND model's array and the keystream computed from the specification:

====================================  ================================================
case                                  expected
====================================  ================================================
scrambled program pair                two ``EVT_DONE`` with ``SUCCESS``, first half
                                      first, each plane's page scrambled with its own
                                      row, two 80h, one 11h, one 10h, two 78h
read pair with plane 1 as the first   two ``EVT_DOUT_DONE``, 16 slots landed for each
half                                  tag, both buffers hold their plane's page, one
                                      32h, one 30h, a 06h for each plane
erase pair whose second plane fails   ``SUCCESS`` and ``ERASE_FAIL`` with FAIL only in
                                      the second ``nand_status``, two 60h and one D0h,
                                      only the first block erased
program pair whose first plane fails  ``PROGRAM_FAIL`` and ``SUCCESS``, only the
                                      second page written
====================================  ================================================

The retry programs of the reset contents run on LUN 1 of CE 2, with a retry
table model whose entry names its bank, LUN and step:

====================================  ================================================
case                                  expected
====================================  ================================================
``EP_RETRY_READ`` at step 3 with      ``EVT_DOUT_DONE``, slots 0 and 7 landed and equal
slots 0 and 7 failed                  to the array page, the other 14 slots of the
                                      buffer unchanged, one EFh and one 30h, feature
                                      89h of both LUNs of the CE set to the step 3
                                      entry
``EP_RETRY_RESTORE``                  ``EVT_DONE`` with ``SUCCESS``, feature 89h of
                                      both LUNs set to entry 0
====================================  ================================================

A last case erases both LUNs of CE 0, so that each waits by 78h polls every
``poll_interval`` (32 clocks in the reset profile), and reads a page on CE 1.
From the read's first data-out cycle to its ``EVT_DOUT_DONE`` the 78h polls of
CE 0 must number at most three more than the page's 256-clock chunks (18), and
the data-out must take less than 1.25 times its 4,608 clocks plus 1,000. Both
erases must then complete.

Every case checks the read data, exactly one terminal event per operation, and
that the NAND model saw no command to a busy LUN and no protocol error.

The script runs ``tb_pnf_seq_twb`` last. It builds the same channel, but the
PHY model drops R/B# for every new busy time only in the last clock of the
``t_wb`` gap, the latest that a part may. Each cycle that starts a busy time
runs on its own CE (LUN 0, or LUN 1 while LUN 0 is busy), three times: with
the CE mate idle, with the CE mate erasing through the whole case, and with the
CE mate's erase cut by the bench so that it ends halfway through the ``t_wb``
gap of the busy start under test. R/B# is then high in that gap although the
new busy time has begun. Target-scope programs (FFh, EFh) run only with the
mate idle, and bank 1 holds LUN-scope forms (FAh, D5h) for the other two.

====================================  ================================================
busy start                            expected
====================================  ================================================
30h of a read                         ``EVT_DOUT_DONE``, the buffer holds the page
10h of a program                      ``EVT_DONE`` with ``SUCCESS``, the array holds
                                      the buffer
D0h of an erase                       ``EVT_DONE`` with ``SUCCESS``, the block erased
FFh or FAh of a reset                 ``EVT_DONE`` with ``SUCCESS``, one reset command,
                                      the LUN ready
61h of a suspend, erase running       ``EVT_SUSPENDED``, a read runs after the suspend
                                      busy time, the resumed erase completes
D2h of a resume                       the same sequence, the busy start under test
                                      being the resume's
feature parameter of EFh or D5h       ``EVT_DONE`` with ``SUCCESS``, the feature set
                                      on the LUN (and on the mate for EFh)
feature parameter and 30h of a retry  ``EVT_DOUT_DONE``, slots 0, 5, 10 and 15 landed
step                                  and equal to the array page, feature 89h set to
                                      the step's entry
====================================  ================================================

Each of the 24 cases checks that the NAND model saw no cycle to a busy LUN
other than status, reset or suspend, and no other model error, and the run
checks that every new busy time was shown on R/B# in the last clock of its gap.
With ``t_wb`` removed from ``WAIT_READY`` (a trial edit of ``pnf_seq_dec``, not
kept) the bench stopped at the first case with a read sent to a LUN still busy
with its reset.

``dv/unit/chan/run.sh`` also runs ``tb_pnf_chan_perf``, which measures the two
channel targets with ``pnf_chan`` and the NAND and PHY models. The suspend case
erases LUN 0 of CE 0 while LUN 1 of the same CE programs and CEs 1 and 2
stream data-out, then sends ``EP_SUSPEND`` and the read back to back, eight
times at random offsets per profile. It measures the clocks from the model's
``suspend_ready_at`` to ``read_started_at`` of the LUN. The throughput case
reads 24 pages on LUN 0 of CEs 4 to 7 with ``t_r`` of 4,000 clocks. A stand-in
scheduler sends the next read as soon as one of the two buffers is free, and a
buffer is freed 600 clocks after its last slot has landed. Busy clocks are those
that start a data-in or data-out cycle, counted from the fifth page on. The
program case runs four programs back to back on LUN 1 of each of CEs 0 to 3
with ``t_prog`` of 30,000 clocks, once as single-plane programs and once as
pairs, and divides the host data (16,384 bytes a page) by the clocks from the
first issue to the last event. Buffers are assumed staged, so the figures show
the channel and the array alone.

======================================  =========  ===========
measurement                             limit      result
======================================  =========  ===========
suspend to read, reset profile          600        396 clocks
suspend to read, two-clock data cycle   600        418 clocks
data bus busy, sustained reads          90% min    96.1%
program throughput, single plane        none       527 MB/s
program throughput, plane pairs         none       773 MB/s
======================================  =========  ===========

The figures come from ``bash dv/unit/chan/run.sh <build>``, which prints them.
Program throughput is given at 320 MHz.

Known limitations
-----------------

==============================================  ==========================================
limitation                                      reason
==============================================  ==========================================
The follow register holds one op per channel.   a second suspension on the channel waits
                                                for the first read to be installed
==============================================  ==========================================
