Data mover, AXI master and read recovery
========================================

The data mover (``pnf_dmover``) moves pages between host memory and the page
buffers. It stages program data into a buffer and runs the encoder over it, and
for a read it runs the decoder over each landed slot and writes the corrected
data to the host. The read-recovery manager (``pnf_rrm``) decides after each
pass over a page whether the read is final or needs another retry step, soft
step or soft decode. In the
ring build the data mover and the ring interface reach host memory through one
AXI4 master (``pnf_axi_master``).

Data mover
----------

Structure
~~~~~~~~~

The data mover keeps one context per page buffer (``pnf_dmover_buf``, 16 in
the ring build), indexed ``{ch, buf_id}``. A context holds the command, a
cursor into host memory and the counts of its outstanding requests. Shared
engines serve all contexts:

=====================  =======================================================
submodule              job
=====================  =======================================================
``pnf_dmover_buf``     per-buffer state, host cursor, burst offers, slot and
                       decode bookkeeping, completion and release
``pnf_dmover_rd``      host read data into the page buffer, the metadata beat
                       into word 32 of each slot, list beats into the list RAM
``pnf_dmover_wr``      page buffer reads behind each host write burst, one
                       read stream and data FIFO per channel, the metadata
                       gather and the write order
``pnf_dmover_arb``     round-robin arbiter with a registered pointer
``pnf_dmover_age``     oldest-first arbiter for host write bursts
``pnf_dmover_merge``   arbiter with an output register for result streams
``pnf_dmover_fifo``    flop FIFO
=====================  =======================================================

An assignment from the scheduler starts a context at once and then fetches the
descriptor through ``dmover_fe_desc``. Only one descriptor fetch is in flight,
so an assignment waits while the previous descriptor has not returned (four
clocks or more). Sequencer events are taken one per clock round robin over the
channels. A ``DM_SLOT_LANDED`` event whose tag matches the context queues a
decoder job in one of two 16-entry FIFOs, so jobs reach each decoder pool
oldest first. The FIFO is chosen by the command's code, as given under
"Reads and decoding".
Events for a tag that no context runs are accepted and dropped. The scheduler
hands a read to the sequencer only after the assignment has been taken, so a
landed slot always finds its context, and ``a_landed_known`` of
``pnf_dmover_chk`` asserts it.

Host memory is reached through the hmem client port. Each context offers one
burst at a time. A round-robin arbiter grants host reads and an oldest-first
arbiter grants host writes, each at most one burst per clock. A host write is
granted only to a context whose channel read stream can take another burst. Every burst gets
a free ID of the 32 that the port carries, separately for reads and writes, and
the ID returns to the pool with the last read beat or with the write response.
Read data can therefore return out of order between bursts. The data mover
never asks for more than 32 reads or 32 writes at once, and the AXI master
limits the total.

Bursts
~~~~~~

A context walks its page with a cursor (host address, words left in the current
segment, segment index). Without SG the page is one segment of 512 words at
``data_ptr``. A burst ends at the first of these points:

* the next 4 KiB boundary of host memory,
* the end of the current SG segment,
* the end of the slot (host writes) or of the page (host reads).

Host writes of a read are therefore at most 32 beats, and host reads of a
program at most 128 beats. When a segment is used up, the context reads the
next entry from the list RAM before it offers the next burst.

Scatter-gather lists
~~~~~~~~~~~~~~~~~~~~

With ``FLAG_SG`` set, the context first reads the list at ``data_ptr`` (one beat
per two entries, split at a 4 KiB boundary). Each beat is written to the list
RAM, a ``pnf_ram_1p`` of 256 words of 256 bits that holds 16 beats (32 entries)
per buffer, and its entries are checked as they arrive. An entry breaks the
rules when its address or length is not a multiple of 32, its length is 0 or
above 16,384, or the lengths do not add up to 16,384. A broken list, or an error
response on a list beat, makes the command complete without any host data
transfer:

==========  ==================================================================
command     outcome of a broken list
==========  ==================================================================
read        The NAND read and its decoding go on, so the recovery manager and
            the scheduler see the read end normally. No host write is issued
            and the done record has status ``INVALID`` (``HOST_ERROR`` if a
            list beat had an error response).
program     No data or metadata is read and no encoder job runs. The staged
            event carries ``host_error`` = 1, so the program completes
            ``HOST_ERROR``.
==========  ==================================================================

A list of more than 32 entries is rejected at intake, and the data mover treats
such a count as a broken list.

Program staging
~~~~~~~~~~~~~~~

A program context first reads the metadata beat at ``meta_ptr`` and then the
512 data words. Host word ``w`` of the page goes to buffer word
``36 * (w / 32) + w mod 32``. The metadata beat is written as 16 words: word 32
of slot ``k`` gets metadata bytes ``2k`` and ``2k+1`` in lanes 0 and 1 and zero
in the other 30 bytes. The metadata beat is read first so that slots complete
while the data arrives.

A slot is complete when its 33 words are in the buffer. Its encoder job is then
queued, in the order slots complete, in a FIFO of ``NUM_CH * 32`` entries. This
depth holds every slot of both buffers of every channel, so the FIFO cannot
fill even when the scheduler stages the two programs of a multi-plane pair on
every channel at once and the encoder pool takes no job. When the 16 encoder jobs are done and no host read is
outstanding, the context sends ``dmover_sched_staged`` with ``host_error`` set
if any read beat of the command had an error response. The data is staged even
after an error. The scheduler frees a program buffer itself.

Reads and decoding
~~~~~~~~~~~~~~~~~~

For a read, each landed slot is decoded and its result recorded per slot. A
slot of a command with ``t_level`` below ``ECC_LDPC`` goes to the BCH decoder
pool as a ``pnf_ecc_job_t``. A slot of a command with ``t_level`` =
``ECC_LDPC`` goes to the LDPC decoder pool as a ``pnf_ldpc_job_t`` with these
fields:

================  =============================================================
field             value
================  =============================================================
``kind``          ``LDPC_FIRST`` before the context has sent its first page
                  result, ``LDPC_RETRY`` after it
``hard_mag``      hard magnitude of ``LDPC_CFG`` in bank ``epoch[0]`` of the
                  command's epoch
``iter_limit``    hard iteration limit of the same register
================  =============================================================

The bank of the command's epoch is busy while the read runs, so these fields
cannot change between the first pass and the last retry step. Each retry step
of an LDPC read is decoded hard, like the first pass.

A ``DM_SLOT_LANDED`` event with ``soft_step`` set belongs to a soft step. Its
slot goes to the LDPC pool, whatever the command's code, as a combine job for
the soft store: ``kind`` = ``LDPC_COMBINE``, ``strobe0`` from the event, and
``hard_mag``, ``iter_limit`` and ``soft_mag`` 0. The soft store answers every
combine job with a result of kind ``LDPC_COMBINE`` and ``fail`` = 1, so the
page result of a soft step names the same slots as the one before it. The soft
decode pass that follows the last soft step has no landed events. Its jobs are
issued by the soft store, one per slot of the loop, and their ``LDPC_SOFT``
results are counted like any other, except that they are not part of the
context's count of outstanding decoder jobs, which only landed slots raise.

The two pools return their results on separate ports, and the data mover takes
one result per clock, alternating when both pools have one. An LDPC result's
corrected count saturates at 127 in the per-slot record, so ``max_corrected``
never exceeds 127.

Slots
are written to the host in slot order. Slot ``k`` is written once it and every
earlier slot have decoded without failure, so writing stops at the first failed
slot. The slot's 32 data words are read from the page buffer, one read per
clock while the write data FIFO has room, and each returned word becomes one W
beat.

When every slot expected in the current pass has a result, the context sends a
``pnf_page_result_t`` to the recovery manager. The first pass expects all 16
slots. A retry pass, a soft step and the soft decode pass expect the slots that
failed before, which are the slots the sequencer re-reads and the soft store
decodes. ``retry_step`` counts the page results already sent, saturating at 15,
so it is 0 only in the first pass. ``fail_map`` holds the slots still failing,
``max_corrected`` the largest corrected count of any slot that decoded and
``ldpc`` is set when the command's ``t_level`` is ``ECC_LDPC``.

The final record from the recovery manager lets the context write the remaining
slots. Failed slots of the final map are passed over without a write, the other
slots are written in order, and the metadata beat follows. It is gathered from
lanes 0 and 1 of word 32 of all 16 slots, so the pairs of failed slots hold what
the NAND returned. After the last write response the context posts its done
record:

=================  ============================================================
field              value
=================  ============================================================
``status``         ``HOST_ERROR`` if a write response had an error, else
                   ``INVALID`` for a broken list, else ``UNCORRECTABLE`` if the
                   final fail map is not zero, else ``SUCCESS``
``retry_steps``    ``retry_steps`` of the final record
``fail_map``       fail map of the final record
``max_corrected``  largest corrected count of a slot that decoded
``lun_valid``      1
``glun``           ``{ch, lun}``
``info``           ``t_level`` in bits 3:0, in bits 13:8 the largest LDPC
                   iteration count of the slots decoded in the last complete
                   decode pass (0 for BCH), and in bit 16 ``soft_done`` of the
                   final record
=================  ============================================================

The iteration count of a pass is recorded when its page result is sent. The
page result of a soft step leaves the recorded count as it was, because the
step's slots were combined and not decoded. A read stopped inside its soft loop
therefore reports the pass before the loop, and a read whose loop ends reports
the soft decode pass.

The release (``dmover_sched_release``) is offered only after the completion
unit has accepted the done record. By then no page buffer read, decoder job,
list read or host burst of the command is outstanding.

Aborted reads
~~~~~~~~~~~~~

``DM_DOUT_ABORT`` for the running tag stops the context. It queues no further
decoder job, offers no further burst and sends no page result. Decoder jobs
(combine jobs included), list reads and host writes already issued drain, and
their results are counted and dropped. The done record then carries the status
of the event (``TIMEOUT`` or ``ABORTED_BY_RESET``), a zero fail map, the largest
corrected count so far, ``info`` bit 16 clear and ``retry_steps`` equal to the
number of page results sent. A read stopped inside its soft loop reports the
retry steps that ran before the loop instead. The context marks the loop at its
first event with ``soft_step`` set, landed or abort, and keeps the page result
count of that moment less one.

Note that a read stopped in soft step 0 before any slot has landed, or withdrawn
while it waits for the store, is known to be in its soft loop only from its
``DM_DOUT_ABORT`` event. The sequencer must therefore set ``soft_step`` on the
abort event of a soft step, or the read reports one retry step too many.

The recovery manager is not told, and it needs no port for it. A read can be
stopped only while the sequencer runs its data-out or, in a soft loop, while it
waits for the store, and by then the scheduler has taken the recovery manager's
request. The recovery manager's context for the buffer is idle, apart from the
record of a soft loop in progress. The next read of the buffer starts with
``retry_step`` = 0, which clears that record, and its first page result is
decided afresh. Writing entry 0 back to the die after a stopped retry or soft
loop is the scheduler's part.

Host memory errors
~~~~~~~~~~~~~~~~~~

An error response (SLVERR or DECERR) never stops the host transfers of a
command. Its effect shows in the staged event or the done record:

========================================  ==========================================
error response on                         outcome
========================================  ==========================================
a read beat of a program's data or        staging goes on to the end, the staged
metadata                                  event carries ``host_error`` = 1
a read beat of a program's list           no data is read and no encoder job runs,
                                          the staged event carries ``host_error`` = 1
a write of a read's data or metadata      the remaining writes go on, the done record
                                          has ``HOST_ERROR`` after every write
                                          response has arrived
a read beat of a read's list              no host write is issued, the done record has
                                          ``HOST_ERROR``
========================================  ==========================================

The staged event of a program is sent only after the last beat of every host
read of the staging has arrived, with or without errors. The scheduler may
therefore free the buffer as soon as it takes the staged event, and no late
beat can land in the buffer's next use. In the same way a done record is sent
only after every write response of the read.

Reset
~~~~~

``pnf_dmover``, ``pnf_axi_master`` and ``pnf_rrm`` each hold every ready
output low while ``rst_n`` is low and in the first clock after it rises, so no
port accepts a transfer while the logic behind it is in reset. Every valid
output comes from a flop or a FIFO count and is low in reset. A request offered
in the first clock after reset is held by its sender and accepted from the
second clock on. Requests that were outstanding at the reset are forgotten, and
the host memory and the other units are reset with the block.

Host write path
~~~~~~~~~~~~~~~

Each channel has its own read stream in ``pnf_dmover_wr``. A granted write
burst goes to the stream of its channel, and its channel number goes to an
order FIFO of 16 entries that holds the write address order. The stream reads
the burst's words from its page buffer port, one per clock, into its own data
FIFO of twelve words. A read takes its place in the data FIFO when it is issued,
so returning data never waits. The sixteen reads of a metadata beat fill lanes
0 and 1 of one FIFO entry in place. W beats are taken from the data FIFO of the
channel at the head of the order FIFO, and the order FIFO advances with the
last beat of each burst.

A stream takes one burst at a time and reads ahead of the W channel as far as
its data FIFO allows. A page buffer port that is busy on one channel therefore
stalls only that channel's stream, while the other streams keep filling their
FIFOs. Because the oldest-first arbiter passes over a context whose stream is
full, the write order interleaves the channels whenever several have slots
ready, and each burst reaches the head of the order with up to twelve words
already read. Within that rule the command whose page landed first still
writes first, which keeps the release tail short.

Throughput
~~~~~~~~~~

The unit testbench measures the host write path in two runs, both with a memory
that never back-pressures. The sustained-read run lands pages on all eight
channels at 90% bus load with decoders of 432 clocks latency that read each slot
at one word per four clocks. The capacity run lands pages at twice the bus
rate, so that slots wait for the W channel, with decoder reads on 40% of the
clocks of every channel.

=============================  ==============================================
run                            result
=============================  ==============================================
sustained read                 0.80 beats per clock (206 of 256 bits), the
                               offered load
sustained read                 longest tail, last slot landed to release,
                               803 clocks (limit 1,000)
capacity                       0.998 beats per clock (limit 0.95)
=============================  ==============================================

Stream build
~~~~~~~~~~~~

``pnf_dmover`` has a parameter ``HOST_STREAM``, set only by ``pnf_stream_top``.
With it set, a context loads addresses built from its tag and the command's cid
(``stream_addr`` in ``pnf_dmover_pkg``) in place of the descriptor's pointers,
and never reads a scatter-gather list. The address layout is given with the
stream interface. The rest of the data mover is unchanged, and the stream
interface answers its host reads and writes.

Each context then keeps at most ``STREAM_RD_LIMIT`` (four) host reads open,
counted from the grant to the last beat of each burst. The write-data stream
delivers pages strictly in request order, so a burst of a later page is
answered only after every page before it. Without the limit, the reads of
later pages could take all 32 read IDs while the head page still waits for
one, and no burst would finish. With eight contexts and four reads each, the
head page always has an ID for its next burst. The ring build has no limit.

AXI master
----------

``pnf_axi_master`` joins two hmem clients (0 is the ring interface, 1 is the
data mover) on one AXI4 master. The AXI ID is ``{client, client id}``. Every
burst is INCR with ``size`` 5, ``cache`` 4'b0011 and ``prot`` 0. A client must
give 32-byte aligned addresses and never cross a 4 KiB boundary in one burst,
which the bound checker asserts.

Address requests of both clients, reads and writes, share one round-robin
arbiter with a registered pointer, so at most one burst is granted per clock.
The AR and AW channels each have a two-entry output FIFO.

Outstanding bursts
~~~~~~~~~~~~~~~~~~

At most 32 bursts are outstanding, reads and writes together. A burst counts
from its grant until the client takes its last read beat or its write response.
Each client has four slots in reserve. A client may take a slot only while the
free slots exceed what the other client still holds in reserve, so the ring
interface can always issue four bursts however many the data mover holds.

Write data
~~~~~~~~~~

The client number of each granted write is queued in address order (32
entries), and W beats are taken only from the client at the head of that queue
until its last beat. The number is queued at grant, before the slave takes the
address, because a slave may wait for write data before it accepts the address.
A client must therefore send the W beats of a burst only after its AW has been
accepted, and in the order of its AW requests. W goes out through a two-entry
FIFO.

Responses
~~~~~~~~~

Read beats and write responses are routed by the client bit of the ID into a
buffer per client. ``m_axi_rready`` and ``m_axi_bready`` depend on flip-flops
only, and no input of ``pnf_axi_master`` reaches any of its outputs in the same
clock.

``m_axi_bready`` is high whenever the port is open. Every write response
waiting in a client's buffer holds one of the client's slots, and the buffer
has an entry for every slot that one client can hold. A response therefore
always finds room.

``m_axi_rready`` is high while a one-beat spill register is empty or is being
emptied into its client's buffer. A taken beat goes straight into its client's
buffer when that has room and the spill holds no beat of the same client, and
into the spill otherwise. The R channel therefore takes one beat per clock
while the clients take their data.

================  =============================  ====================================
buffer            depth                          behaviour under client back-pressure
================  =============================  ====================================
read data         4 beats per client, and one    A client that holds ``r_ready`` low
                  shared spill beat              fills its buffer and then the spill.
                                                 The next beat that the slave sends
                                                 to it stalls the R channel, and the
                                                 other client's read data waits too.
                                                 Beats of the other client pass
                                                 until then.
write resp.       28 per client (32 less the     Never full, so ``m_axi_bready``
                  other client's reserve)        stays high and a stalled client
                                                 blocks no one.
================  =============================  ====================================

The read data limit is inherent, because an AXI slave must hold a beat it has
presented. Both clients take read data within a few clocks. The data mover
stalls only while a page buffer port is busy, and the ring interface always
accepts.

A read beat or write response taken in clock c while its client buffer is
empty is offered to the client in clock c + 1.

Read recovery
-------------

``pnf_rrm`` keeps one context per page buffer. A page result is accepted when
the context of its buffer is idle, which is always the case because the data
mover sends the next page result of a buffer only after the decision on the
previous one has been carried out. The decision uses the retry table length
``cfg_ch_retry_len[ch][epoch[0]]`` of the bank the read's epoch names, read when
the page result is accepted:

=============================================  ===================================
page result                                    action
=============================================  ===================================
``fail_map`` = 0                               final, ``retry_steps`` =
                                               ``retry_step``
``fail_map`` /= 0, ``retry_step`` < length     retry request for step
                                               ``retry_step + 1`` with
                                               ``slot_mask`` = ``fail_map``
``fail_map`` /= 0, ``retry_step`` >= length    final with the fail map
                                               (uncorrectable)
=============================================  ===================================

An LDPC read whose retry table ends with failed slots (``fail_map`` /= 0 and
``retry_step`` >= length) goes into its soft loop when ``soft_len`` of
``cfg_ch_ldpc[ch][epoch[0]]`` is above 0. The context then
records the loop (its slot mask, its bank and the retry steps so far), and the
following page results of the buffer are decided by the loop. A page result
with ``retry_step`` = 0 always starts a new read, because every soft pass
follows at least one other pass.

=============================================  ===================================
page result                                    action
=============================================  ===================================
end of the retry table, ``soft_len`` > 0       retry request with ``soft_step`` =
                                               1, ``retry_step`` = 0 and
                                               ``slot_mask`` = ``fail_map``
soft step k, k < ``soft_len``                  retry request with ``soft_step`` =
                                               1, ``retry_step`` = k + 1 and the
                                               loop's slot mask
soft step k, k = ``soft_len``                  soft decode command with the
                                               loop's slot mask and ``soft_mag``
                                               and ``soft_iter_limit`` of the
                                               loop's bank
soft decode pass                               restore, then final with
                                               ``soft_done`` = 1, ``retry_steps``
                                               = the retry steps before the loop
=============================================  ===================================

A final of a read with ``retry_step`` above 0 is preceded by a retry request
with ``restore`` = 1, ``retry_step`` = 0 and ``slot_mask`` = 0. The final is
offered only after the scheduler has accepted the restore, so the scheduler
always queues the restore of entry 0 before it ends the read's hold on the LUN.
The final record goes to the scheduler and to the data mover from one register,
and each side takes it at its own pace. The next final is loaded when both have
taken the previous one.

Retry requests, soft decode commands and finals of different buffers are
arbitrated round robin. Only the owner of the soft store reaches its soft
decode, so in operation one soft decode command is pending at most.

Verification
------------

Each unit has a testbench in ``dv/unit`` whose ``run.sh`` takes a build folder,
runs fixed seeds with the bound checkers on and prints the pass and fail counts.

=================  ============================================================
testbench          what it covers
=================  ============================================================
``axi_master``     Both clients issue random reads and writes (up to 128 and 32
                   beats) with random IDs against an AXI slave model that
                   reorders read data and write responses between IDs, injects
                   SLVERR and applies random back-pressure. Read data, final
                   memory contents, response codes, attributes, W order and the
                   32-burst limit are checked, and the limit must be reached.
                   A reset in mid-traffic is followed by requests offered in
                   the first clock after it. One client stalls its write
                   responses for 3,000 clocks while the other must keep
                   completing writes, and its read data for 1,000 clocks,
                   in which the other client's read beats must keep arriving
                   once the stalled client's buffer is full. In every clock
                   the bench changes ``m_axi_rvalid``, ``m_axi_rid``,
                   ``m_axi_bvalid`` and ``m_axi_bid`` between the edges, and
                   ``m_axi_rready`` and ``m_axi_bready`` must not move. While
                   both clients take every beat, the R channel must never
                   wait.
``dmover``         Eight ``pnf_pbuf`` channels with a sequencer model, decoder
                   and encoder models and an hmem model with reordering, errors
                   and back-pressure. 160 random reads and programs per seed,
                   direct and SG (1 to 32 segments, crossing 4 KiB), with
                   correctable slots, retries that succeed at step 1 to 4,
                   uncorrectable slots, reads stopped in the first pass or in a
                   retry pass, broken lists and error responses. Host memory,
                   page buffer contents, encoder jobs, page results and done
                   records are checked against the plan, and every staged event
                   and done record against the host requests still open. The
                   throughput and capacity runs measure the write path. The
                   reset run resets the block three times in mid-traffic, checks
                   every output in reset, offers an assignment in the first clock
                   after it, and runs new traffic. The directed run covers each
                   case of the host memory error table, reads stopped in retry
                   passes 1 and 2 followed by a new read of the same buffer, and
                   programs staged with 12% memory ready and 400 clocks read
                   latency, each followed by another program in the same
                   buffer. LDPC reads with two retry steps and a soft loop
                   of three strobes are stopped in retry step 2, in each soft
                   step or not at all. Last, all 16 buffers stage a program
                   while the encoder takes no job, and the block must hold all 256
                   encoder jobs at once. The decoder stall run is a random
                   run in which the decoders take no job for 3,000 of every
                   5,000 clocks, so the 16-entry decoder queue fills and holds
                   off the sequencer events. The assign wait run is a random
                   run in which descriptor fetches stall for 400 of every
                   1,400 clocks, so that assignments wait over 200 clocks,
                   longer than a read's command and address cycles. The
                   sequencer model starts a read's data-out only after the
                   assignment has been taken, as the scheduler does.
                   The LDPC run is a random run in which one read or program
                   in three uses ``ECC_LDPC``, with an LDPC pool model beside
                   the BCH model. It checks that every LDPC job comes from an
                   LDPC read, its kind against the pass, its hard settings
                   against the bank of the command's epoch, the saturation of
                   corrected counts above 127, and ``info`` of every done
                   record.
                   The soft run is a random run of LDPC reads (one in ten BCH)
                   with retry tables of 0 to 3 steps and soft loops of 0, 1, 6
                   or a random number of strobes, played by the testbench's
                   recovery manager. Its LDPC pool model answers combine jobs as
                   the soft store does and issues the soft decode results, with
                   the slot's message words written first. It checks the kind,
                   ``strobe0`` and settings of every combine job, the page
                   results of every soft pass, and ``retry_steps``,
                   ``fail_map``, ``info`` (bit 16 included) and the host data
                   of every done record. One read in five is stopped by a die
                   reset in a retry or soft pass, some before any slot of the
                   pass has landed, and must report the retry steps before its
                   soft loop. In every run the ``info`` of a stopped read must
                   give the iteration count of its last complete decode pass.
``rrm``            3,000 reads over 16 buffers with random fail maps, retry
                   table lengths that change under traffic and random ready on
                   all three outputs. Every retry, restore and final is checked
                   against a reference decision, and the restore must be taken
                   before either final. About one retry loop in twelve is
                   stopped after its retry request, and the buffer's next read
                   must be decided afresh. Seven reads in ten are LDPC reads,
                   and the soft length of each bank is 0, 1, 6 or random and
                   changes under traffic. Every soft step request, soft decode
                   command and soft final is checked against the reference
                   decision, written from the soft loop's rules. The run must
                   see soft loops at lengths 1 and 6 and after a retry table of
                   0 steps, loops that end clean and failed, loops stopped by a
                   reset, failed LDPC and BCH reads that end without a loop, and
                   two loops at once. The block is reset once in mid-traffic
                   and a page result is offered in the first clock after it.
=================  ============================================================
