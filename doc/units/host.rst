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
pointer, a write pointer and a count (``fe_cfg_tags_free``). Intake pops a tag,
and a tag returned by the host adapter on ``host_fe_free_valid`` and
``host_fe_free_tag`` is pushed back. The ring interface returns a tag when its
entry has been written, the stream interface when the entry is transferred on
``m_cmpl``.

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
returned since the status was last set and a 16-bit timer that runs while the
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

The completion writer keeps three ring pointers besides the head: the fill
pointer (next slot to be given to an entry), the issue pointer (first slot of
the next burst) and the tail (next slot to be passed). It works in three
stages.

The fill stage takes an entry from the front end while the ring is not full
(the slot after the fill pointer is not the head), the entry buffer has room
and no write error has been seen. It writes ``phase`` and ``sq_head`` into the
entry, places the entry in a 16-entry buffer and its tag in a 64-entry tag
FIFO, and advances the fill pointer, inverting the phase at the ring end.

The issue stage starts a burst when the entry buffer is not empty, the
previous burst has sent its address and its last data beat, and one of the
four burst records is free. The burst takes the smallest of the waiting
entries, eight, the slots to the ring end and the slots to the next 4 KiB
boundary. Only an eight-bit add of ``CQ_BASE`` bits 11:4 and the issue pointer
feeds the page limit, so the full 64-bit address add sits only in front of the
address register. The burst record holds the entry count, and the record index
is the AXI ID. Data beats are built one per clock from the head of the entry
buffer, two entries to a beat, except that a burst starting in the upper half
of a 32-byte word sends its first entry alone, and a burst whose last entry
falls in a lower half sends that entry alone.

The retire stage sets a record's done flag, or its error flag, when the
record's write response is taken (``ring_hmem_b_ready`` is high while any
record is in use). While the oldest record is done without error, one entry
per clock is passed: the tail advances, and the tag at the head of the FIFO is
returned to the front end on ``ring_fe_free_valid`` and ``ring_fe_free_tag``.
The record is freed with its last entry. An error flag on the oldest record
stops the retire stage until reset, and the error bit stops the fill and issue
stages at once.

At most 16 entries wait for a burst and 32 are in flight, so the tag FIFO
never holds more than 48 tags.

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
                           4 KiB page, completion bursts of at most five beats with
                           whole-entry strobes, buffer, burst record and tag bounds,
                           write responses only for open bursts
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
``tb_pnf_ring_if``     a host memory model with random latency and back-pressure that
                       lands each write when it sends the response, 400 commands
                       through a 13-entry submission ring and a 5-entry completion
                       ring, a doorbell in the clock the head wraps, the fetch rules
                       (one burst in flight, up to four descriptors from the head,
                       never past the tail or the ring end), a full completion ring,
                       read and write errors, reset, then the completion burst cases
                       listed below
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
``tb_pnf_ring_if``        44       0       400 commands, both rings wrapped, 2,000
                                           completions in bursts of every size
``tb_pnf_cmpl``           13       0       about 28,000 records, then 66,000 on one LUN,
                                           then random records around a reset
========================  =======  ======  ================================================

Completion bursts
~~~~~~~~~~~~~~~~~

The completion cases of ``tb_pnf_ring_if`` check every burst against the
bench's own model of the ring. Each entry written must be the next slot in
ring order and inside the space that software has released, and no burst may
cross the ring end or a 4 KiB boundary. Each returned tag must be that of the
next entry in ring order, and the entry must already be in memory with its
pass's phase. ``CQ_TAIL`` is compared with the count of returned tags in every
clock. The front end model gives every entry a random free tag, so tags return
in an order unrelated to their values, and software checks every entry's
fields against the order in which the entries were offered.

=================  ============================================  ==========================================
case               setup                                         checks
=================  ============================================  ==========================================
``sizes``          37-entry ring at ``...0F50h`` (first entry    every burst size from 1 to 8, a full
                   in an upper half, a 4 KiB boundary 11         ring, 2,000 entries in order, every tag
                   entries in), write latency 1 to 40 clocks,    returned
                   responses in any order
``lone_entry``     quiet ring, write latency 20 clocks           address raised within 2 clocks of the
                                                                 entry being taken, entry and tag
                                                                 returned
``latency``        256-entry ring, 300 clocks from the last      four bursts in flight, at least 80
                   data beat to the response, ready 67% of       completions per 1,000 clocks, contents
                   clocks on both channels, responses in any     and tags
                   order
``error``          as ``latency``, error response on the         ``CQ_ERROR``, ``CQ_TAIL`` at the failing
                   seventh burst                                 burst's first entry, only earlier tags
                                                                 returned, no address for 1,000 clocks
``error_reset``    reset after the error                         slot 0, phase 1, no error bit
=================  ============================================  ==========================================

The completion rate is measured by the ``latency`` case, where the front end
model offers an entry in every other clock and software releases every
written slot in the next clock. Entries passed by ``CQ_TAIL`` are counted over
20,000 clocks after 2,000 clocks of warm-up. The single-entry writer was
measured before the change with the same memory settings and a bench that
offered entries and released slots at the same rates.

==================================================  ===================================
completion writer                                   completions per 1,000 clocks
==================================================  ===================================
one entry in flight                                 3 (65 in 20,000 clocks)
bursts of up to 8 entries, four bursts in flight    97
==================================================  ===================================

Four bursts of eight entries per round trip of about 320 clocks allow about
100 per 1,000 clocks, and the case requires 80.

Limitations
-----------

The fetch engine has one burst in flight, so descriptors are fetched at up to
four per read round trip to host memory.
