Microarchitecture
=================

Paracas-NFC runs on one clock (``clk``) with one asynchronous active-low reset
(``rst_n``). Both builds instantiate ``pnf_core``, which holds every unit except
the host adapter. The ring build adds ``pnf_ring_if`` and ``pnf_axi_master``.
Shared types, widths and enumerations are in ``pnf_pkg``. The reset contents of
the sequence table, the entry-point table and the timing profile are in
``pnf_seq_default_pkg``.

.. code-block:: text

   AXI4-Lite --> pnf_cfg ---- profiles, tables, epochs, limits ----+
                                                                    |
   AXI4 <--> pnf_axi_master <--> pnf_ring_if <--> pnf_fe --> pnf_sched --> pnf_chan x8
                    ^                               ^          ^  |          (pnf_seq,
                    |                               |          |  |           pnf_phy_if,
                    +------------- pnf_dmover ------+----------+  |           pnf_pbuf)
                                   |     |     |                  |              |
                        pnf_bch_enc_pool |  pnf_rrm          pnf_cmpl <-- events -+
                                         |                                       |
                      pnf_bch_dec_pool --+-- pnf_ldpc_dec_pool                   |
                              |                    |                             |
                              +-- pnf_dec_port_arb x8 -- decoder port -----------+

Conventions
-----------

Every unit-to-unit transfer uses a valid/ready pair. A transfer happens in a
clock where both are high. Once valid is high, the payload is held and valid
stays high until the transfer. A ready never depends combinationally on the
valid of the same interface, so a fork (one producer, two consumers) can be
built from the two readies alone. Signals are named
``source_destination_meaning``.

LUNs are numbered three ways. Within a CE a LUN is 0 or 1. Within a channel a
LUN is ``{ce, lun}`` (``CLUN_W`` bits). Across the block a LUN is
``{channel, ce, lun}`` (``GLUN_W`` bits), and every per-LUN array has
``NUM_CH * 16`` entries indexed this way, so a stream build leaves the entries of
CEs 4 to 7 unused.

Command path
------------

Intake
~~~~~~

``pnf_fe`` takes 64-byte descriptors (``pnf_desc_t``) from the host adapter,
allocates a tag from a free pool of 256, stores the descriptor in the command
RAM and the command identifier in a tag-indexed table, and checks it. A
descriptor that fails a check is sent to ``pnf_cmpl`` as a done record with
status ``INVALID`` and never reaches the scheduler. A descriptor for an offline
channel completes the same way with status ``OFFLINE``. Every other descriptor
becomes a ``pnf_sched_entry_t`` for ``pnf_sched``. Intake stops while the tag
pool is empty. The host adapter is not ready until ``cfg_init_done``.

The data mover reads a stored descriptor by tag through the
``dmover_fe_desc`` port. The descriptor returns on ``fe_dmover_desc`` with
``fe_dmover_desc_rvalid`` two clocks after the accepted request, in request
order, with no back-pressure.

Scheduling and dispatch
~~~~~~~~~~~~~~~~~~~~~~~

``pnf_sched`` owns the command table, the per-block chains, the per-LUN state
and the page-buffer reservations. It sends at most one ``pnf_seq_op_t`` per
channel per clock on ``sched_seq_op``. The op names the entry point
(``pnf_entry_e``) that the sequencer runs:

================  ==============================================
op class          entry point
================  ==============================================
read              ``EP_READ`` (``EP_RETRY_READ`` for a retry)
program           ``EP_PROGRAM``
erase             ``EP_ERASE``
read ID           ``EP_READ_ID``
read status       ``EP_READ_STATUS``
die reset         ``EP_RESET``
set features      ``EP_FEATURE``
================  ==============================================

The scheduler also creates internal ops that no descriptor names:
``EP_SUSPEND`` and ``EP_RESUME`` (carrying the tag of the op they act on),
``EP_RETRY_RESTORE`` at the end of a retry loop, and ``EP_LUN_RESET`` for the
automatic die reset after a busy timeout (carrying the tag of the timed-out op).

The scheduler latches the channel's epoch into ``op.epoch`` in the clock in
which it reads the entry point's scope to decide the dispatch, and counts the op
against bank ``epoch[0]`` from then until the op is final. The sequencer uses
``op.epoch`` for every microinstruction fetch, table read and bus cycle of the
op. A commit that lands between the scope check and the sequencer's first fetch
therefore cannot change the scope or the bank that the op runs with.
``sched_cfg_bank_busy[ch][b]`` is high while any such op of bank ``b`` is on
channel ``ch``. A read counts until its retry loop ends.

Suspension is dispatched as two ops. The scheduler sends the ``EP_SUSPEND`` op
and then, without waiting for its event, the read for the same LUN. The
sequencer keeps the read in a follow register until the suspension is
confirmed, so that the confirming status read and the read's command cycles are
one bus hold. If the suspend ends with ``EVT_NOT_SUSPENDED``, the read runs
after the finished op's own status read. A read that is sent only after
``EVT_SUSPENDED`` also runs, without the bus hold.

Sequencer events
~~~~~~~~~~~~~~~~

Each channel's sequencer reports on ``seq_sched_evt``. ``pnf_core`` forks this
stream to the scheduler and to the completion unit, and it advances only when
both are ready. Every op gets exactly one terminal event:

===================  ============================================================
event                meaning
===================  ============================================================
``EVT_DONE``         op finished. ``status`` is ``SUCCESS``, ``PROGRAM_FAIL``,
                     ``ERASE_FAIL`` or ``WRITE_PROTECTED``. ``result`` holds the
                     ID bytes (byte 0 in bits 7:0) or the status byte.
``EVT_DOUT_DONE``    terminal event of a read or retry read. The last slot has
                     been written to the page buffer. The LUN stays held by the
                     scheduler until the read is final.
``EVT_TIMEOUT``      busy timeout, ``status`` is ``TIMEOUT``.
``EVT_RESET_ABORT``  the op was stopped by a die reset of its LUN or CE,
                     ``status`` is ``ABORTED_BY_RESET``.
===================  ============================================================

Suspend ops end with ``EVT_SUSPENDED`` or ``EVT_NOT_SUSPENDED`` (the status of
the finished op in ``status``), resume ops with ``EVT_RESUMED``. The completion
unit posts a completion for ``EVT_DONE``, ``EVT_TIMEOUT`` and
``EVT_RESET_ABORT`` of ``EP_PROGRAM``, ``EP_ERASE``, ``EP_READ_ID``,
``EP_READ_STATUS``, ``EP_RESET`` and ``EP_FEATURE`` ops, and ignores every event
of the other entry points. A read's completion always comes from the data mover.

Page buffers
------------

Each channel has two page buffers of 576 words of 256 bits, each a separate
one-port memory, in ``pnf_pbuf``. Slot ``k`` occupies words ``36k`` to
``36k+35``. Slot byte ``b`` is in word ``36k + b/32``, bits
``8*(b%32)+7 : 8*(b%32)``. A 32-bit NAND beat ``j`` of a slot carries slot bytes
``4j`` to ``4j+3``, byte ``4j`` in bits 7:0. Host data bytes ``1024k`` to
``1024k+1023`` of a page are slot ``k``'s bytes 0 to 1023. Metadata byte pair
``k`` (host metadata beat bytes ``2k`` and ``2k+1``) is slot ``k``'s bytes 1024
and 1025.

``pnf_pbuf`` has four word ports: the sequencer (NAND side), the decoder port,
the encoder pool and the data mover. The BCH and LDPC decoder pools share the
decoder port of each channel through ``pnf_dec_port_arb``, which alternates
between them and returns each read to the pool that made it, with the same
latency. A port request is a ``pnf_pbuf_req_t``
with valid/ready. A read returns its word on ``rdata`` with ``rvalid`` exactly
``PBUF_RD_LATENCY`` (2) clocks after the accepting clock. Writes have no
response. The two buffers are arbitrated separately. For each buffer the NAND
side always wins and its ready is always high. The other three ports share the
remaining clocks round robin, one access per clock.

Reservation and release
~~~~~~~~~~~~~~~~~~~~~~~

The scheduler reserves a buffer before any NAND operation that needs one and
tells the data mover with a ``pnf_buf_assign_t``.

A read reserves its buffer when it is dispatched, and the assign is sent before
the op. The data mover fetches the descriptor, then follows the sequencer's
``DM_SLOT_LANDED`` events. It releases the buffer to the scheduler
(``dmover_sched_release``) after the read's completion record has been accepted
by the completion unit and no request that targets the buffer is outstanding.

A program reserves its buffer when it is staged. The data mover fetches the
descriptor, reads the page and the metadata beat from host memory into the
buffer, runs an encoder job for each of the 16 slots, and then sends
``dmover_sched_staged``. That ends the data mover's part. If any host read of the
staging returned an error response, ``host_error`` is set. The scheduler then
completes the program with ``HOST_ERROR`` and never dispatches it. The scheduler
frees a program's buffer itself, when the program's terminal sequencer event
arrives, or when a staged program that was never dispatched is aborted or fails
its staging. A staged program is aborted only after its staged event has
arrived, so no host read can land in a reused buffer.

Sequencer to data mover
~~~~~~~~~~~~~~~~~~~~~~~

``DM_SLOT_LANDED`` names the tag, the buffer and the slot whose 36 words the
page buffer has accepted. For a retry read only the re-read slots are reported.
``DM_DOUT_ABORT`` ends a read whose data-out will not finish, with the status
(``TIMEOUT`` or ``ABORTED_BY_RESET``). The data mover then lets its outstanding
requests for the buffer drain, posts the read's completion with that status and
releases the buffer.

Reads, decoding and recovery
----------------------------

For every landed slot the data mover queues a decode job in the pool of the
command's code: a ``pnf_ecc_job_t`` in the BCH decoder pool for ``t_level`` 1
to 9, a ``pnf_ldpc_job_t`` in the LDPC decoder pool for ``t_level`` =
``ECC_LDPC``. The BCH pool takes jobs oldest first. The LDPC pool
(``pnf_ldpc_dec_pool``, ``NUM_DEC`` decoders) takes first-pass jobs ahead of
recovery jobs (retry-step, combine and soft jobs), oldest first within each
class, and lets a recovery job be passed by at most 16 first-pass jobs. An LDPC
job carries the hard magnitude and hard iteration limit of ``LDPC_CFG`` in the
bank of the read's epoch, except the combine job of a soft step, described
below. Each pool corrects the slot in the page buffer and returns its result
(``pnf_dec_result_t`` or ``pnf_ldpc_result_t``), and the data mover takes one
result per clock. The data mover writes slots
to host memory in slot order, each as soon as it and every earlier slot are
decoded, and stops at the first failed slot. When every slot of the page has a
result, the data mover sends a ``pnf_page_result_t`` to ``pnf_rrm``.

``pnf_rrm`` decides. With no failed slot, or at the end of the retry table, it
sends a ``pnf_read_final_t`` to the scheduler (which ends the read's hold on the
LUN and releases its chain successor) and to the data mover. Otherwise it
requests the next retry step from the scheduler with a ``pnf_retry_req_t``. An
LDPC read at the end of its retry table goes on to a soft loop when its bank
allows one, as described below. The data mover, on the final record, writes the
remaining good slots and the metadata beat, waits for every write response, and
posts the read's done record with the step count, the failed-slot map and the
largest corrected count. Any write response with an error gives
``HOST_ERROR``.

Soft loop
~~~~~~~~~

An LDPC read that still has failed slots at the end of its retry table, in a
bank whose ``SOFT_LEN`` is above 0, runs a soft loop before its restore. The
loop reads the failed slots ``SOFT_LEN`` + 1 times with the soft entries of the
read's epoch. The soft store (``pnf_ldpc_soft``) keeps for every bit the value
of the center read (its sign) and the number of later strobes that read it
differently (its count), and each failed slot is then decoded once from the
store. The store serves one loop at a time. The steps are:

#. ``pnf_rrm`` sends the scheduler a retry request with ``soft_step`` = 1,
   ``retry_step`` = 0, ``restore`` = 0 and the failed slots in ``slot_mask``.
   The scheduler stores it on the read's LUN like a retry request and, once the
   CE's recovery grant is the read's, raises ``sched_soft_req[ch][buf_id]``.
#. The store grants one request at a time, oldest first, on
   ``soft_sched_grant``. Soft step 0 is dispatched only with the grant, and the
   request bit drops in the clock of that dispatch.
#. Soft step k is an ``EP_RETRY_READ`` operation with ``soft_step`` = 1 and
   ``retry_step`` = k. Its feature write takes ``SOFT[lun][k]`` of the read's
   epoch (``seq_cfg_retry_soft``), and its data-out re-reads the failed slots
   into the page buffer. Every ``DM_SLOT_LANDED`` event of the step carries
   ``soft_step`` = 1 and ``strobe0`` = (k = 0).
#. The data mover turns each landed slot into an ``LDPC_COMBINE`` job. The pool
   passes it to the store, which reads the slot through the pool's page-buffer
   port, updates signs and counts and returns a failing result. The page result
   of the step therefore names the loop's slots again.
#. On that page result ``pnf_rrm`` requests soft step k + 1, so a step starts
   only after every combine job of the step before has read its slot. After
   step ``SOFT_LEN`` it sends the store a ``pnf_soft_dec_cmd_t`` with the
   loop's slots and the soft magnitudes and soft iteration limit of the read's
   bank.
#. The store issues one ``LDPC_SOFT`` job per slot into the pool's recovery
   queue, in slot order. A decoder loads the slot's signs and counts from the
   store, maps each bit to (1 - 2 x sign) x ``soft_mag[count]``, decodes, and
   writes all 33 message words of the slot, the decoded data on success and the
   center read on failure. The page buffer holds the last strobe's read by
   then, so no word of it may reach the host.
#. The data mover counts the soft results as one more pass and sends its page
   result. ``pnf_rrm`` requests the restore of entry 0 and then sends the final
   record with ``soft_done`` = 1 and the retry steps that ran before the loop.
   The done record carries ``soft_done`` in ``info`` bit 16, and ``pnf_cmpl``
   counts each read that completes ``SUCCESS`` with that bit in ``LUN_SOFT`` of
   its LUN.
#. The store is released by the final record of its owner's buffer or by the
   data mover's release of that buffer, whichever comes first. A read stopped
   inside the loop sends no final record, and the data mover releases its
   buffer only after the buffer's combine and decode jobs have drained.

The loop is part of the read's recovery. Its buffer, its LUN and, for a
target-scope entry point, both LUNs of the CE stay held from the first retry or
soft step until the restore has ended, and the CE's recovery grant is taken
before the store request. A die reset or busy timeout that reaches a read
waiting for the store withdraws the request. The scheduler dispatches that
read's soft step 0 with ``withdraw`` set, and the sequencer ends it without a
bus cycle with ``EVT_RESET_ABORT`` and ``DM_DOUT_ABORT``. The data mover and
``pnf_rrm`` treat the read as one stopped in a soft step.

Encoding
--------

The encoder pool takes ``pnf_ecc_job_t`` jobs oldest first. It reads slot words
0 to 32, computes the parity of slot bytes 0 to 1025 and writes slot words 32
to 35 (metadata bytes kept, parity, then FFh to the slot end). It returns the
job on ``enc_dmover_done`` after the page buffer has accepted the last write.

Channel
-------

``pnf_chan`` holds the sequencer, the timing and PHY interface and the page
buffers of one channel.

Sequencer to PHY interface
~~~~~~~~~~~~~~~~~~~~~~~~~~

The sequencer sends bus cycles (``pnf_bus_cyc_t``) to ``pnf_phy_if``, at most
one per clock. The PHY interface runs them in order. A cycle of type
``CYC_CMD``, ``CYC_ADDR``, ``CYC_DIN``, ``CYC_DOUT`` or ``CYC_STAT`` runs the
phases of that cycle type from the profile of bank ``epoch[0]``, in order from
phase 0, and ends after the last phase whose count is not zero. A phase with a
count of zero ends the list. A ``CYC_IDLE`` cycle lasts ``idle_count`` clocks
with only the chip enable of ``ce`` asserted. The sequencer places the profile's
``t_wb``, ``t_whr``, ``t_adl``, ``t_ccs`` and ``t_rr`` gaps as idle cycles.
With a data cycle of one clock the PHY interface accepts a new cycle every clock.
Data-out and status words come back on ``phy_seq_rdata`` with
``phy_seq_rdata_valid``, one per ``CYC_DOUT`` or ``CYC_STAT`` cycle, in order.
``phy_seq_rb_n`` is ``phy_rb_n`` through one flop. ``phy_seq_idle`` is high when
no cycle is queued or running.

Configuration reads
~~~~~~~~~~~~~~~~~~~

The sequencer fetches microinstructions with ``seq_cfg_mi_req`` (bank and
program counter) and retry entries with ``seq_cfg_retry_req`` (bank, LUN and
step). In both cases the data is valid in the clock after the request. The
profiles and entry tables of both banks are always present on
``cfg_ch_profile`` and ``cfg_ch_entries``.

Completion
----------

``pnf_cmpl`` accepts done records from the front end (intake rejects), the
scheduler (swept entries, host errors of staging, failed LUNs), the sequencer
events and the data mover (reads). It keeps one done record per tag, so none of
these sources waits on the host, counts errors and soft recoveries per LUN, and sends
``pnf_cmpl_rec_t`` records to the front end. The front end adds the command
identifier, hands the entry to the host adapter, returns the tag to the pool
when the adapter accepts the entry, and runs the interrupt coalescing.

Reset and initialization
------------------------

After ``rst_n`` rises, ``pnf_cfg`` loads the reset contents into both banks of
every channel's sequence table and raises ``cfg_init_done``. Each sequencer then
runs the reset program (``EP_RESET`` of bank 0) on every enabled CE and raises
``seq_init_done``. The scheduler dispatches nothing to a channel before its
``seq_init_done``. No port accepts a transfer before the logic behind it has
finished this initialization.
