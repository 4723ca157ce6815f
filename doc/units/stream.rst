Stream interface
================

In the stream build ``pnf_stream_if`` takes the place of the ring interface
and the AXI4 master. It feeds descriptors to the front end, merges completion
entries with data requests on the completion stream, and serves the data
mover's host memory port from the two data streams. The data mover is the one
of the ring build with ``HOST_STREAM`` set, so its reads and writes still name
host addresses, and the stream interface takes each address apart to find the
command and the position of the burst. The stream port rules are in the
stream section of the interface specification.

==========================  =====================================================
module                      contents
==========================  =====================================================
``pnf_stream_if``           command register, completion-stream select, the two
                            data paths
``pnf_stream_wdata``        read-burst table, data-request and page FIFOs,
                            write-data credit and ingress FIFO, burst matching
``pnf_stream_rdata``        write-address FIFO, read-data output FIFO, write
                            responses
``pnf_stream_if_chk``       bound checker of the stream interface
``pnf_stream_owed_chk``     bound checker of aborted programs, on
                            ``pnf_stream_top``
``pnf_stream_top``          ``pnf_core`` with ``HOST_STREAM`` set and
                            ``pnf_stream_if``
==========================  =====================================================

Host addresses
--------------

With ``HOST_STREAM`` set the data mover builds a command's addresses from its
tag and cid when it loads the descriptor, and it never reads a scatter-gather
list. The stream interface clears the pointers and the SG flag before the
front end sees a descriptor, so the intake checks on them always pass.

=======  ==============================================
bits     field
=======  ==============================================
4:0      0
13:5     word of the page (0 to 511)
21:14    tag
22       1 for the metadata beat
47:32    cid
=======  ==============================================

The data mover issues every program the same way: one metadata read of one
beat, then data reads that end at 4 KiB boundaries, which are four bursts of
128 beats. A read's data leaves as one 32-beat write per slot in slot order and
a one-beat metadata write, each burst inside one slot.

Commands
--------

A descriptor on ``s_cmd`` is cleared of its pointers and held in a head
register until the front end takes it. A descriptor that arrives while the head
waits goes to a skid register and moves to the head when the head leaves.
``s_cmd_tready`` is high while the skid register is empty and ``cfg_init_done``
is set. It is therefore a flop output, the port takes one descriptor per clock
while the front end keeps up, and two descriptors that wait for free tags hold
the port. The front end allocates tags from its FIFO pool and frees a
tag in the clock its completion entry is taken, which gives the tag order that
the specification states.

Completion stream
-----------------

``m_cmpl`` is driven directly from the front end's completion register or from
the head of the data-request FIFO, chosen by ``cmpl_sel_q``. The select moves
only in a clock in which nothing waits on the port, and it alternates when both
sources have an entry. The front end's ready is the port's ``tready`` while the
select points at it, so a tag returns to the pool in the clock of the transfer.

Program data
------------

Every read address is accepted at once and kept by its ID, because the data
mover can issue the reads of a later page before those of the page at the head
of the write-data stream. A metadata read is the first read of every program,
so it marks the reserved buffer. Its tag, cid and ID go into the data-request
FIFO, and the burst itself is answered last, with the metadata beat. A data
read is stored in a 32-entry table with its tag, first word and length.

When a data request is taken on ``m_cmpl``, its tag and metadata ID move to
the page FIFO, and the write-data credit grows by 513 beats. ``s_wdata_tready``
is high while the credit is not zero and the two-entry ingress FIFO has room,
so beats are taken only for requested pages.

The page at the head of the page FIFO is served one burst at a time. Every
table entry is compared with the head tag and the next word, which is the
current word while no burst is open and the word after the last beat while
that beat is offered. The single match opens a burst in the clock the
previous burst ends. The beats go from the ingress FIFO to the data mover's
read data channel with the burst's ID, and the last beat frees the table
entry. At word 512 the metadata ID opens a one-beat burst, and its transfer
ends the page. Only the change of page costs a clock, so a page takes at least
514 clocks on ``s_wdata``.

=======================  ======  ==============================================
structure                depth   bound
=======================  ======  ==============================================
data-request FIFO        8       one entry per page buffer of the build
page FIFO                8       one entry per page buffer of the build
read-burst table         32      one entry per read ID
ingress FIFO             2       registered ``tready``
=======================  ======  ==============================================

The data mover keeps at most four reads open per buffer (``STREAM_RD_LIMIT``).
Without this limit the reads of later pages could hold all 32 read IDs while
the page at the head of the stream still needs one, and neither could finish.
With eight buffers and four reads each, the head page always finds a free ID
for its next burst.

Read data
---------

Write addresses go into a four-entry FIFO that holds the burst's ID and the
``tuser`` value taken from the address (tag, metadata bit, slot). Write data
beats are paired with the head entry and go to a two-entry output FIFO that
drives ``m_rdata``. The write response of a burst is queued when its last beat
is transferred on ``m_rdata``, not when it enters the output FIFO, so the data
mover posts a read's completion only after the host has taken every beat. A
count of last beats between the output FIFO and the response FIFO holds back a
last beat while two responses wait, so the response FIFO never overflows.

Reset
-----

Every register, FIFO count and table valid bit is reset by ``rst_n``. The
readies of ``s_cmd`` and ``s_wdata`` come from ``cfg_init_done``, the skid
register and the credit, and the valids of ``m_rdata`` and ``m_cmpl`` come from
FIFO counts and the front end's completion register, so all four ports are
closed while ``rst_n`` is low.

Checker
-------

=========================  =====================================================
checker                    properties
=========================  =====================================================
``pnf_stream_if_chk``      stream ports closed in reset, output payloads held
                           until taken, the host's descriptor held and its
                           ``tlast`` on the 513th beat only, no metadata read
                           waits on a full request FIFO, page and response FIFOs
                           never pushed when full, a data read never reuses an
                           open ID, at most one table match, a beat offered
                           while a page is owed taken within 4,096 clocks that
                           ``m_rdata`` does not wait on the host
``pnf_stream_owed_chk``    a program that holds a buffer, was swept by an abort
                           or an offline of its channel and has not started on
                           the NAND completes within 600 clocks of its staged
                           notice, which is when the scheduler frees its buffer
=========================  =====================================================

The owed-data checker counts a clock only while a page is owed, a beat is
offered and not taken, and ``m_rdata`` is not stalled by the host, because the
data mover can fall behind on its reads while its writes wait for ``m_rdata``.
``pnf_stream_owed_chk`` watches the assign, staged, dispatch and done records
between the units inside ``pnf_core``, so it runs only at the stream top.

Unit tests
----------

``dv/unit/stream/run.sh`` runs ``tb_pnf_stream_if`` on four seeds.
``dv/unit/stream/run_top.sh`` builds ``pnf_stream_top`` with the PHY and NAND
models and runs ``tb_pnf_stream_top``. Both end with ``N passed, N failed``.

The bench ``tb_pnf_stream_if`` replaces the front end and the data mover with
models. The data-mover model issues programs as the data mover does (a metadata
read, then four 128-beat reads, at most four open per buffer, eight buffers
round robin) and checks every beat it receives against the page that the host
sent for that request. Its read side sends slot and metadata bursts for reads
with random failed slots and checks that each write response comes after the
host took the burst's last beat. The host checks every data request,
completion, descriptor and read-data beat.

==========================  ==========================================================
test                        what it covers
==========================  ==========================================================
``commands``                60 random descriptors, pointers cleared, nothing taken
                            before ``cfg_init_done``
``command_rate``            100 descriptors in 100 clocks with the front end ready,
                            exactly two held while it is stalled
``wdata_rate``              12 programs with every valid and ready high, each page
                            after the first within 514 clocks on ``s_wdata``
``programs``                40 programs, eight buffers in flight, back-pressure on
                            every port
``review_order``            B's metadata read first, then A's data reads take the
                            open places before B's, while B's page is at the head of
                            the stream
``reads``                   40 reads, 30% with random failed slots
``mixed_backpressure``      30 descriptors, programs and reads and 60 completions
                            with 50% valid and ready on every port
``mixed_full_rate``         the same with every valid and ready high
``reset_mid_traffic``       reset in mid-traffic with packets half sent, every port
                            checked closed in reset, then an offer on every input
                            port in the first clock (the descriptor, a beat before
                            its request), a completion and a read burst from the
                            first clock on, and a full mixed run after
==========================  ==========================================================

``tb_pnf_stream_top`` programs one page on each of the four channels through
the streams, reads the four pages back and compares every beat and the metadata
with what was sent. It checks that each read's packets came in slot order
before its completion and that the PHY models saw no timing error. It then runs
the review case at the top: an erase on LUN 0 of CE 0, program A to another
block of that LUN and program B to LUN 1, where B must be asked for its data
before A. The ``owed_data_after_abort`` case follows, as the stream build
section of the verification document describes it, with the completions checked
to come after the last beat of every requested page. Last, it programs one page
on each of the four CEs of every channel and reads each page six times, two
reads in flight per LUN, with no back-pressure on the streams, and measures
each channel's data bus busy fraction (a DQ data beat in either direction)
between the 4th and the 20th completion on that channel.

The last run of ``stream_top`` passed all six tests, with the data bus busy
96.0% of 76,774 clocks on every channel (target 90%).
