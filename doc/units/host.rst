Host-side units
===============

Four units sit between the host and the scheduler: the configuration bank
(``pnf_cfg``), the command front end (``pnf_fe``), the ring interface
(``pnf_ring_if``, ring build only) and the completion unit (``pnf_cmpl``). In
the stream build the stream interface (``pnf_stream_if``) replaces the ring
interface and has its own document.
Their registers and ring behaviour are specified in the register map and the
rings section of the interface specification. This document covers how they
are built.

Configuration bank
------------------

``pnf_cfg`` holds the AXI4-Lite slave, the global and per-LUN registers and
one ``pnf_cfg_chan`` per channel. Register offsets and the profile and entry
encodings are in ``pnf_cfg_pkg``.

The slave keeps one accepted write address, one write data word and one read
address. Each ready is high only while its holding register is empty, after
``cfg_init_done``. A held operation moves through a decode clock (``ST_EXEC``),
where global and LUN registers are read or written, or is passed to its
channel as a one-clock request and waits for that channel's response
(``ST_CHAN``). The response is then held until the master takes it.

Each ``pnf_cfg_chan`` holds:

* the channel control registers and the epoch;
* the two profiles, entry tables and retry lengths in flops, reset directly to
  the contents of ``pnf_seq_default_pkg`` and driven on ``cfg_ch_profile``,
  ``cfg_ch_entries`` and ``cfg_ch_retry_len``;
* one ``pnf_ram_1p`` of 256 x 32 for the sequence tables of both banks,
  address ``{bank, pc}``;
* one ``pnf_ram_1r1w`` per bank for the retry tables (256 x 32, address
  ``{lun, step}``).

The sequencer's fetch drives the sequence RAM whenever it requests, so its
word is valid in the clock after the request. Every other user takes the port
only in a clock without a fetch, in this order: the reset load, the copy's
write, the copy's read, a slave write and a slave read. These never compete in
practice, because the reset load, a copy and a slave access belong to
different states of the channel unit. The executor never fetches in two
clocks in a row (``a_fetch_gap``), so a slave access waits at most one clock
(``a_table_wait``).

A copy moves one sequence word in two free clocks: the read of the active
bank, then the write of the shadow bank with the RAM output. When a fetch
takes the clock after the read, the fetch replaces the RAM output, so the word
is first kept in ``copy_seq_data_q`` and written in the next free clock. The
retry tables are copied at the same time, one word per clock that the
sequencer's retry read leaves free on the active bank.

The reset load writes word ``i`` of the sequence RAM and of both retry RAMs in
clock ``i`` for 256 clocks, the reset contents of ``pnf_seq_default_pkg`` for
both banks and zeros in the retry tables. The sequencer starts only after
``cfg_init_done``, so the load always has the port (``a_init_no_fetch``).

Command front end
-----------------

``pnf_fe`` has four parts.

Tag pool
~~~~~~~~

A free list of 256 tags in flops, filled with 0 to 255 at reset, with a read
pointer, a write pointer and a count (``fe_cfg_tags_free``). Intake pops a tag
and the host adapter's acceptance of a completion entry pushes it back.

Intake
~~~~~~

A descriptor is taken when ``cfg_init_done`` is set, a tag is free and the
single output stage is empty or draining. In that clock the descriptor is
written to the command RAM (``pnf_ram_1r1w``, 256 x 512) at the new tag, its
command identifier is written to the tag table (256 x 16 flops), and the
checks run on the incoming fields. The output stage then holds either a
``pnf_sched_entry_t`` for the scheduler or a ``pnf_done_t`` with INVALID or
OFFLINE for the completion unit. The checks sample ``cfg_ch_ce_enable`` and
``cfg_ch_offline`` in the clock the descriptor is taken.

Descriptor reads
~~~~~~~~~~~~~~~~

``fe_dmover_desc_ready`` is ``cfg_init_done``. An accepted read drives the
command RAM read port in the same clock, the RAM output is registered, and
``fe_dmover_desc_rvalid`` follows two clocks after the acceptance.

Completions and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~

A completion record is turned into a ``pnf_cqe_t`` in one output register, with
the command identifier read from the tag table, and ``phase`` and ``sq_head``
left 0 for the host adapter. ``fe_cmpl_rec_ready`` is high when that register
is empty or being taken. The coalescing logic keeps an 8-bit count of entries
taken since the status was last set and a 16-bit timer that runs while the
count is not zero.

Ring interface
--------------

``pnf_ring_if`` has a fetch engine and a completion writer that share no
state except the SQ head, which goes into every completion entry.

The fetch engine computes the burst size from registered pointers: the entries
to the tail or to the ring end (whichever comes first), the entries left in the
4 KiB page and the free slots of a four-descriptor buffer. It issues one burst
at a time, so the buffer space is reserved when the burst is issued. Pairs of
read beats are written into the buffer and handed to the front end in order,
and the head advances on each handshake. ``ring_hmem_r_ready`` is high while a
burst is outstanding.

The completion writer is a three-state machine. In ``CQ_IDLE`` it waits for an
entry from the front end and a free slot, fills in ``phase`` and ``sq_head``
and raises the write address and data together. ``CQ_WRITE`` waits for both
handshakes and the response. ``CQ_ACK`` accepts the entry from the front end,
which frees its tag, and advances the tail and the phase.

Neither ``pnf_ring_if`` port list carries an error or interrupt signal, so
errors are passed to the configuration bank in bit 15 of ``ring_cfg_sq_head``
and ``ring_cfg_cq_tail``. Ring pointers are 15 bits, which is why ring sizes
stop at 32,768.

Completion unit
---------------

``pnf_cmpl`` takes done records from eleven sources in the ring build: the
front end, the scheduler, the data mover and one sequencer event stream per
channel. Each source has a one-entry holding register, and its ready is high
when the register is empty or is being granted, so a ready never depends on
its own valid. Sequencer events are filtered on entry, an event that posts no
completion is accepted and dropped. A round-robin arbiter grants one held
record per clock.

A granted record is written to the record RAM (``pnf_ram_1r1w``, 256 x 68,
indexed by tag) and its tag is pushed into a 256-entry order queue in flops.
The queue can never overflow because a tag is in it at most once. The output
side pops a tag, reads its record (one clock), and places it into a two-entry
output buffer that drives ``cmpl_fe_rec``. A pop is issued only when the
buffer, counting the read in flight, has room. The path sustains one
completion per clock.

The unit relies on the sequencer sending no event for the reset programs it
runs at initialization, because such an event would post a completion for a
tag that no command holds.

The error counters are 128 flops of 16 bits. The count is updated one clock
after the grant, from a registered LUN index, and stops at FFFFh.

Checkers
--------

=========================  ============================================================
checker                    properties
=========================  ============================================================
``pnf_cfg_chk``            no ready before ``cfg_init_done``, responses held until
                           taken, one-clock pulses, epoch steps by one, a busy bank and
                           the active bank never change
``pnf_fe_chk``             a tag is never handed out twice or freed while free, free
                           count matches the busy tags, outputs held until taken,
                           descriptor data exactly two clocks after the request
``pnf_ring_if_chk``        requests held until taken, fetch bursts aligned and inside a
                           4 KiB page, completion writes single-beat with 16 strobes,
                           buffer bound
``pnf_cmpl_chk``           one pending record per tag, only pending tags sent, queue and
                           buffer bounds, output held until taken
=========================  ============================================================

Unit tests
----------

The tests run with ``dv/unit/cfg/run.sh`` and ``dv/unit/fe/run.sh``, each with
its build folder as the argument. Every bench checks against a model written
from the specification and runs with the checkers bound.

=====================  ============================================================
bench                  what it covers
=====================  ============================================================
``tb_pnf_cfg``         reset values of every register, read-only and unmapped
                       addresses, partial and empty write strobes, address bits
                       1:0, ring size, doorbell and lock rules, pulses, LUN
                       registers, bank writes against shadow, active and busy banks,
                       commit and copy with and without a busy shadow, writes of 0
                       to the command registers, 256 commits for the epoch wrap, a
                       read and a write waiting together (served alternately), the
                       sequencer ports at full load while the slave reads the same
                       tables, table writes, reads and a copy against their idle
                       times with a fetch in every other clock, the reset contents
                       against words typed from the specification, reset under
                       traffic and during a copy
``tb_pnf_fe``          every intake rule in order, disabled CEs and offline channels,
                       pool exhaustion and return, random traffic with
                       back-pressure, descriptor reads, the tag of every intake
                       against the tag sequence of the stream section, the
                       coalescing rule clock by clock, an entry pending longer than
                       the longest timer, reset under traffic; run in the ring and
                       the stream geometry
``tb_pnf_ring_if``     a host memory model with random latency and back-pressure,
                       400 commands through a 13-entry submission ring and a 5-entry
                       completion ring, a doorbell in the clock the head wraps, the
                       fetch rules (one burst in flight, up to four descriptors from
                       the head, never past the tail or the ring end), a full
                       completion ring, read and write errors, reset
``tb_pnf_cmpl``        random records from all eleven sources, event filtering,
                       per-source order, a stalled host with every tag held, counter
                       saturation, reset with every source offering, after which the
                       counters read 0 and the held offers are taken
=====================  ============================================================

Both scripts print the total of the check lines of their benches. The last run
gave these results.

========================  =======  ======  ================================================
bench                     checks   failed  main figures
========================  =======  ======  ================================================
``tb_pnf_cfg``            290      0       reset load 258 clocks; copy answered in 264 clocks
                                           with the sequencer idle and 519 clocks with a fetch
                                           in every other clock; table write 6 clocks idle
                                           and at most 7 under fetches, read 7 and 8;
                                           10,000 or more sequencer reads checked
``tb_pnf_fe`` (ring)      26       0       about 10,000 descriptors
``tb_pnf_fe`` (stream)    26       0       about 11,000 descriptors
``tb_pnf_ring_if``        24       0       400 commands, both rings wrapped
``tb_pnf_cmpl``           13       0       about 28,000 records, then 66,000 on one LUN,
                                           then random records around a reset
========================  =======  ======  ================================================

Limitations
-----------

The completion writer has one entry in flight, so the completion rate is one
entry per write round trip to host memory.
