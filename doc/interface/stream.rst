Stream ports
------------

In the stream build an attached host, typically a hardware translation layer,
passes descriptors on ``s_cmd`` and receives completion entries and data
requests on ``m_cmpl``. Program data arrives on ``s_wdata`` and read data
leaves on ``m_rdata``. The ports are listed with the other ports of the stream
build. Every port follows the AXI4-Stream handshake: a transfer takes place in
a clock in which ``tvalid`` and ``tready`` are both high, and once ``tvalid``
is high it stays high with its payload unchanged until the transfer. The block
never lowers an output ``tvalid`` or changes its payload before the transfer.
``s_cmd`` and ``m_cmpl`` carry one descriptor or entry per transfer and have no
``tlast``.

The host must take transfers on ``m_cmpl`` and ``m_rdata`` without waiting for
a transfer of its own on ``s_cmd`` or ``s_wdata``. It may hold ``tready`` low
on either for any number of clocks.

Commands
~~~~~~~~

A transfer on ``s_cmd`` carries one 64-byte descriptor, dword 0 in bits 31:0,
in the format of the submission descriptor. The fields ``data_ptr``,
``sg_count`` and ``meta_ptr`` and the SG flag are ignored and taken as zero,
because program and read data travel on the data streams. The intake checks
are otherwise those of the ring build, so a READ or PROGRAM is never INVALID
because of its pointers.
The ECC field ``t_level`` is carried as it is, 1 to 9 for BCH and 10 for LDPC,
and a READ completion gives it back in ``info`` as in the ring build.

``s_cmd_tready`` is low until the configuration bank has loaded its reset
contents. After that the block holds up to two descriptors that the front end
has not yet taken, and ``s_cmd_tready`` is low while it holds two. The front
end takes a descriptor when it has a free tag for it, so the block accepts one
descriptor per clock while tags are free, and while no tag is free two
descriptors wait inside it.

Tags
~~~~

Every accepted descriptor takes a tag from a pool that works as a FIFO. The
n-th descriptor transferred on ``s_cmd`` after reset gets the n-th tag of this
sequence: tags 0 to 255 in order, followed by the tag of every completion
entry in the order in which the entries are transferred on ``m_cmpl``. A tag
is free again from the clock its completion entry is transferred. The host can
therefore keep its own copy of the pool and know the tag of every command from
the moment it is accepted, which it needs to sort the read data on
``m_rdata``.

Completion stream
~~~~~~~~~~~~~~~~~

A transfer on ``m_cmpl`` carries a 16-byte completion entry in the format of
the host memory structures, with ``phase`` and ``sq_head`` always 0. A data
request is an entry with status ``DATA_REQUEST`` (12), the ``cid`` and ``tag``
of its program, and every other field 0. Data requests are not completions.
They do not return a tag and are not counted by the interrupt.

The block sends one data request for a PROGRAM when it reserves the program's
page buffer, which is before any of its data is taken. A program that
completes without a buffer (INVALID, OFFLINE, ABORTED while queued or
LUN_FAILED) gets no data request. Buffers are reserved in the order of the
scheduler's staging rule, not in the order of the descriptors, so the order of
data requests is free with respect to the order of the descriptors. A program
to a LUN that is erasing, programming or holding a parked operation is not
staged, and a later program to an idle LUN can be requested first.

The completion entry of a program that had a data request is sent only after
all 513 beats of its page have been transferred on ``s_wdata``, whatever its
status. The completion entry of a read is sent only after the last beat of its
read data has been transferred on ``m_rdata``. Apart from these two rules the
order of entries on ``m_cmpl`` is free, between completions and between a
completion and a data request.

Write-data stream
~~~~~~~~~~~~~~~~~

The host sends one page on ``s_wdata`` for each data request, in the order in
which the data requests were transferred on ``m_cmpl``. A page is 513 beats.
Beat ``k`` (0 to 511) holds page bytes 32k to 32k + 31, the lowest byte in bits
7:0, and beat 512 is the metadata beat, which holds metadata pair ``k`` in bits
16k + 15 to 16k. ``s_wdata_tlast`` must be high on the metadata beat and low on
every other beat. The block counts beats to find the end of a page and does not
check ``tlast``.

``s_wdata_tready`` is low while every beat asked for has been transferred, so
a beat offered before its data request waits. The next page may follow the
metadata beat of the previous one in the next clock. A page is never held back
by a page of a later data request, and a program that waits for its LUN has
not been asked for its data, so it never holds the stream.

A page that was asked for must be sent in full even if its program is aborted
or its channel goes offline meanwhile, because the page buffer is released
only after the whole page has arrived. The block keeps taking an owed page in
that case as in any other. While any page is owed, a beat offered on
``s_wdata`` is taken within 4,096 clocks, not counting clocks in which
``m_rdata`` holds a beat that the host does not take. Once the last beat has
been taken, the program completes ABORTED without any NAND operation, and its
page buffer is free for later commands. A host that stops sending an owed page
holds that buffer, and every page requested after it waits as well.

Read-data stream
~~~~~~~~~~~~~~~~

A read sends one packet on ``m_rdata`` for each slot that decoded, in slot
order, and then one metadata packet. ``m_rdata_tuser`` holds the read's tag in
bits 7:0 on every beat.

=================  ======  ===========================================================  =========================================
packet             beats   ``m_rdata_tdata`` of beat ``j``                              ``m_rdata_tuser`` bits 12:9 and bit 8
=================  ======  ===========================================================  =========================================
slot ``k``         32      page bytes 1,024k + 32j to 1,024k + 32j + 31, lowest byte    slot ``k``, 0
                           in bits 7:0
metadata           1       metadata pair ``k`` in bits 16k + 15 to 16k                  0, 1
=================  ======  ===========================================================  =========================================

``m_rdata_tlast`` is high on the last beat of each packet. The beats of one
packet are consecutive transfers on ``m_rdata``. Packets of different reads
may interleave, and the order between reads is free.

A slot that is still uncorrectable after every retry step sends no packet. The
other slots are corrected and sent, and the metadata packet still follows. The
metadata pair of an uncorrectable slot holds the bytes as read from the array.
The read completes UNCORRECTABLE with the slot in ``fail_map``.

A read that completes ABORTED_BY_RESET or TIMEOUT may have sent the packets of
its first slots, in slot order, and sends no metadata packet. A read that
completes INVALID, OFFLINE, ABORTED or LUN_FAILED sends nothing.

Reset
~~~~~

While ``rst_n`` is low ``s_cmd_tready``, ``s_wdata_tready``,
``m_rdata_tvalid`` and ``m_cmpl_tvalid`` are low. After ``rst_n`` rises,
``s_cmd_tready`` stays low until the configuration bank has loaded its reset
contents, and ``s_wdata_tready`` stays low until a data request has been
transferred. A transfer offered in the first clock after ``rst_n`` rises is
held by the host and taken later.

A reset discards every descriptor, data request, page and packet in flight,
including a page or packet that was partly transferred. Commands accepted
before the reset get no completion, and the tag pool starts again from tags 0
to 255. The host's stream logic must be reset together with the block and
starts again with a new packet on every stream.

Registers and errors
~~~~~~~~~~~~~~~~~~~~

The ring registers keep their addresses in the stream build. They are stored,
read back and refused as in the ring build and have no other effect.
``SQ_HEAD`` and ``CQ_TAIL`` read 0, and the ``SQ_ERROR`` and ``CQ_ERROR`` bits
of ``GLOBAL_STATUS`` stay 0. The streams have no error response, so no command
completes HOST_ERROR.

Where stream transfers meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - case
     - outcome
   * - LUN 0 is erasing, then program A to LUN 0 and program B to LUN 1 of the
       same channel arrive
     - B is requested and its page is taken while A waits. A is requested
       after the erase has ended, and its page follows B's.
   * - data requests for programs A then B
     - the host sends A's page, then B's
   * - a descriptor on ``s_cmd`` and a completion on ``m_cmpl`` in the same
       clock
     - the completed tag joins the end of the tag sequence, and the
       descriptor gets its tag by its place in the sequence
   * - a data request and a completion ready together
     - either goes first
   * - slot packets of reads on different channels
     - they interleave at packet boundaries in any order
   * - a read's last packet and its completion
     - the completion follows the transfer of the last beat
