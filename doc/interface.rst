Interface specification
=======================

Paracas-NFC is a NAND flash back end. It takes commands from firmware or from a
hardware translation layer, schedules them per LUN, runs each one on its
channel as a microcoded sequence of NAND bus cycles, protects every page with a
BCH code chosen per command, and reports each command's outcome exactly once.
Timing profiles, sequence tables and read-retry tables are held in two banks per
channel, so that software can change one channel's configuration while every
channel keeps carrying traffic.

This document gives everything that is visible at the ports and registers. The
register map, the ring protocol, the PHY interface and the sequence table are in
separate sections of this specification that follow the main text.

Builds
------

=============================  ==================  ==================
parameter                      ring build          stream build
=============================  ==================  ==================
top module                     ``pnf_ring_top``    ``pnf_stream_top``
channels (``NUM_CH``)          8                   4
CEs per channel (``NUM_CE``)   8                   4
LUNs per CE                    2                   2
command tags                   256                 256
BCH encoders / decoders        2 / 4               2 / 2
page buffers per channel       2                   2
host side                      AXI4 master, rings  AXI4-Stream ports
=============================  ==================  ==================

The two builds share every unit behind the host side. Their differences at the
ports are given in the stream section of this specification.

Clock and reset
---------------

The block has one clock, ``clk``, with a target of 320 MHz, and one
asynchronous active-low reset, ``rst_n``, which must be released synchronously
to ``clk``. There is no other clock or reset domain. No output depends on an
input in the same clock, in either build. Every output is driven
from a flop or a fixed value while ``rst_n`` is low: ready and valid outputs
are low, ``irq`` is low, every PHY chip enable is high (deasserted), CLE and ALE
are low, WE# and RE# are high and ``phy_dq_oe`` is low.

After ``rst_n`` rises the block initializes itself in this order:

1. The configuration bank loads the reset contents into both banks of every
   channel. ``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` stay
   low until this has finished and are first high in the 258th clock after
   ``rst_n`` rises, counting the first clock with ``rst_n`` high as the first.
   The ring interface fetches nothing before then.
2. Each channel runs the reset program (FFh, then a wait for ready) on every
   enabled CE. A channel takes no command before this has finished, and
   commands for it wait in the scheduler.

A transfer offered in the first clock after ``rst_n`` rises is held by the
master and accepted after step 1. ``GLOBAL_STATUS`` shows both steps.

Ports of the ring build
-----------------------

Configuration slave
~~~~~~~~~~~~~~~~~~~

An AXI4-Lite slave with 32-bit data and a 20-bit byte address. Each register
is 32 bits wide at an address that is a multiple of four. Write strobes other
than ``4'b1111`` are treated as full writes. A write or read of an unmapped
address, a write to a read-only register and a refused configuration change
respond SLVERR and change nothing. ``awprot`` and ``arprot`` are ignored.

===================  =====  ======  ========================================
port                 dir    width   meaning
===================  =====  ======  ========================================
``s_axil_awvalid``   in     1       write address valid
``s_axil_awready``   out    1       write address ready
``s_axil_awaddr``    in     20      byte address
``s_axil_awprot``    in     3       ignored
``s_axil_wvalid``    in     1       write data valid
``s_axil_wready``    out    1       write data ready
``s_axil_wdata``     in     32      write data
``s_axil_wstrb``     in     4       ignored, every write is a full word
``s_axil_bvalid``    out    1       write response valid
``s_axil_bready``    in     1       write response ready
``s_axil_bresp``     out    2       OKAY or SLVERR
``s_axil_arvalid``   in     1       read address valid
``s_axil_arready``   out    1       read address ready
``s_axil_araddr``    in     20      byte address
``s_axil_arprot``    in     3       ignored
``s_axil_rvalid``    out    1       read data valid
``s_axil_rready``    in     1       read data ready
``s_axil_rdata``     out    32      read data
``s_axil_rresp``     out    2       OKAY or SLVERR
===================  =====  ======  ========================================

Host memory master
~~~~~~~~~~~~~~~~~~

An AXI4 master with 256-bit data and 64-bit addresses. It fetches submission
descriptors and scatter-gather lists, reads program data, writes read data and
writes completion entries. Every burst is INCR with ``size`` 5 (32 bytes per
beat), starts at a 32-byte aligned address, and never crosses a 4 KiB boundary.
``awcache`` and ``arcache`` are ``4'b0011``, ``awprot`` and ``arprot`` are 0. At
most 32 bursts are outstanding, reads and writes together. Four of them are
kept for the ring interface's descriptor fetches and completion writes, so the
data mover's own transfers hold at most 28 at a time. Read data may return
out of order between IDs. Write data follows the order of the write addresses
with no interleaving. Every beat of a completion-entry write has strobes on the
16 bytes of each entry it carries. Every other write has all strobes set.

================  =====  =====  ============================================
port group        dir    width  meaning
================  =====  =====  ============================================
``m_axi_aw*``     out    --     ``awvalid``, ``awid`` (6), ``awaddr`` (64),
                                ``awlen`` (8), ``awsize`` (3), ``awburst``
                                (2), ``awcache`` (4), ``awprot`` (3), with
                                ``awready`` in
``m_axi_w*``      out    --     ``wvalid``, ``wdata`` (256), ``wstrb`` (32),
                                ``wlast``, with ``wready`` in
``m_axi_b*``      in     --     ``bvalid``, ``bid`` (6), ``bresp`` (2), with
                                ``bready`` out
``m_axi_ar*``     out    --     as ``aw*``
``m_axi_r*``      in     --     ``rvalid``, ``rid`` (6), ``rdata`` (256),
                                ``rresp`` (2), ``rlast``, with ``rready`` out
================  =====  =====  ============================================

The master accepts an error response (SLVERR or DECERR) on any beat. Its
effect is given in `Host memory errors`_.

Interrupt
~~~~~~~~~

``irq`` is a level output, high while the interrupt status is set and the
interrupt is enabled. Its coalescing is described with the rings.

PHY interface
~~~~~~~~~~~~~

Each channel has its own group of PHY signals, indexed by channel. The PHY
turns them into NAND bus activity. The signals are specified cycle by cycle in
the PHY interface section.

=======================  =====  ==========================  ========================================
port                     dir    width per channel           meaning
=======================  =====  ==========================  ========================================
``phy_ce_n``             out    ``NUM_CE``                  chip enables, active low
``phy_cle``              out    1                           command latch enable
``phy_ale``              out    1                           address latch enable
``phy_we_n``             out    1                           write enable, active low
``phy_re_n``             out    1                           read enable, active low
``phy_wp_n``             out    1                           write protect, active low
``phy_dq_oe``            out    1                           controller drives DQ
``phy_dq_out``           out    32                          command or address byte (bits 7:0) or
                                                            a data-in beat
``phy_dq_out_valid``     out    1                           first clock of a data-in cycle
``phy_dq_in``            in     32                          data-out beat or status byte
``phy_dq_in_valid``      in     1                           ``phy_dq_in`` carries a word
``phy_rb_n``             in     ``NUM_CE``                  ready/busy per CE, low when busy
``phy_epoch``            out    8                           epoch of the cycle's operation
``phy_cyc_type``         out    3                           cycle type (``pnf_cyc_type_e``)
``phy_phase``            out    2                           phase index within the cycle
``phy_phase_start``      out    1                           first clock of a phase
=======================  =====  ==========================  ========================================

Ports of the stream build
-------------------------

The stream build replaces the rings and the data master with four AXI4-Stream
ports. Its configuration slave, interrupt and PHY ports are those of the ring
build with ``NUM_CH`` = 4 and ``NUM_CE`` = 4.

=====================  =====  =======  ==============================================
port                   dir    width    meaning
=====================  =====  =======  ==============================================
``s_cmd_tvalid``       in     1        one descriptor per transfer
``s_cmd_tready``       out    1
``s_cmd_tdata``        in     512      descriptor, dword 0 in bits 31:0
``s_wdata_tvalid``     in     1        program data
``s_wdata_tready``     out    1
``s_wdata_tdata``      in     256      data beat
``s_wdata_tlast``      in     1        last beat of a page (the metadata beat)
``m_rdata_tvalid``     out    1        read data
``m_rdata_tready``     in     1
``m_rdata_tdata``      out    256      data beat
``m_rdata_tuser``      out    13       tag (bits 7:0) and slot (bits 12:9), bit 8
                                       set on the metadata beat
``m_rdata_tlast``      out    1        last beat of a slot or of the metadata beat
``m_cmpl_tvalid``      out    1        completion entries and data requests
``m_cmpl_tready``      in     1
``m_cmpl_tdata``       out    128      completion entry
=====================  =====  =======  ==============================================

A program's data is sent by the host only after the block asks for it. When the
block reserves a page buffer for a program, it sends a data-request entry on
``m_cmpl`` (a completion entry with status ``DATA_REQUEST`` and the program's
tag). The host then sends exactly 513 beats on ``s_wdata`` for that program (512
data beats and the metadata beat), and it must send the pages in the order of
the requests. This rule keeps a program that is waiting for its LUN from
holding the write-data stream while another program's data is at its head.
The transfers on each stream, the order of data requests and read data, and
the behaviour in reset are given in the stream section.

Host memory structures
----------------------

Submission descriptor
~~~~~~~~~~~~~~~~~~~~~

A descriptor is 64 bytes, little endian, dword 0 at the lowest address. It is
``pnf_desc_t`` in ``pnf_pkg`` and is given in the register header.

======  ======  ===============  ==============================================
dword   bits    field            meaning
======  ======  ===============  ==============================================
0       7:0     ``opcode``       operation (table below)
0       15:8    ``flags``        bit 0 SG, bit 1 SCRAMBLE, bit 2 MULTI_PLANE,
                                 others reserved
0       19:16   ``t_level``      ECC level, 1 to 9 BCH with t = 8 x
                                 ``t_level``, 10 LDPC
0       31:20   reserved         must be 0
1       15:0    ``cid``          command identifier, returned in the completion
1       31:16   reserved
2       2:0     ``ch``           channel
2       5:3     ``ce``           chip enable within the channel
2       6       ``lun``          LUN within the CE
2       31:7    reserved
3       15:0    ``page``         page within the block
3       31:16   ``block``        block, plane in bit 0
4-5     63:0    ``data_ptr``     page data address (direct) or SG list address
6       7:0     ``sg_count``     number of SG entries when SG is set, 1 to 32
6-7     --      reserved
8-9     63:0    ``meta_ptr``     address of the 32-byte metadata beat
10      7:0     ``feat_addr``    feature address of a set-features command
10      31:8    reserved
11      31:0    ``feat_param``   feature parameters P1 (bits 7:0) to P4
12-15   --      reserved
======  ======  ===============  ==============================================

==========  ===============  ==================================================
opcode      name             action
==========  ===============  ==================================================
01h         READ             read a page, correct it, write data and metadata
02h         PROGRAM          read data and metadata, encode, program a page
03h         ERASE            erase the block
04h         READ_ID          90h with address 00h, four ID bytes in ``info``
05h         READ_STATUS      78h status of the LUN, read once without waiting for
                             ready, the byte in ``info``
06h         RESET_LUN        die reset (FFh, acts on both LUNs of the CE)
07h         SET_FEATURE      EFh with ``feat_addr`` and ``feat_param``
==========  ===============  ==================================================

Intake checks run in this order. The first that fails completes the command at
once with status INVALID:

1. ``opcode`` is not in the table.
2. ``ch`` is not below ``NUM_CH``, or ``ce`` is not below ``NUM_CE``, or the CE is
   disabled in ``CH_CTRL``.
3. For READ and PROGRAM: ``t_level`` is not 1 to 10, ``data_ptr`` or ``meta_ptr``
   is not 32-byte aligned, or SG is set and ``sg_count`` is 0 or above 32.

A command that passes and names an offline channel completes at once with
status OFFLINE.

Page data and scatter-gather lists
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A page is 16,384 data bytes and one 32-byte metadata beat. Without SG,
``data_ptr`` is the address of the 16,384 contiguous bytes. With SG,
``data_ptr`` is the address of ``sg_count`` 16-byte entries, two per 32-byte
beat, and the list must be 32-byte aligned.

=====  ==========  ================================================
dword  field       meaning
=====  ==========  ================================================
0-1    address     start of the segment, 32-byte aligned
2      length      bytes, a multiple of 32
3      reserved
=====  ==========  ================================================

The segments are used in list order. Their lengths must add up to 16,384. A
list that breaks these rules completes the command with INVALID (a read) or
HOST_ERROR (a program, whose list is read while it is staged). Metadata byte
pair ``k`` (bytes ``2k`` and ``2k+1`` of the metadata beat) belongs to codeword
slot ``k``.

Completion entry
~~~~~~~~~~~~~~~~

A completion entry is 16 bytes (``pnf_cqe_t``).

======  ======  ==================  ===========================================
dword   bits    field               meaning
======  ======  ==================  ===========================================
0       15:0    ``cid``             command identifier of the descriptor
0       23:16   ``tag``             tag the block gave the command
0       27:24   ``status``          status code (table below)
0       30:28   reserved            0
0       31      ``phase``           phase bit of the completion ring
1       7:0     ``retry_steps``     read-retry steps used by a read, soft
                                    steps not counted (k for a read stopped
                                    by a die reset or busy timeout inside
                                    retry step k)
1       15:8    ``max_corrected``   largest corrected bit count of any slot,
                                    at most 127 (an LDPC slot's count
                                    saturates there)
1       31:16   ``fail_map``        slots still uncorrectable, bit k = slot k
2       31:0    ``info``            ID bytes (byte 0 in bits 7:0) for READ_ID,
                                    status byte for READ_STATUS, the read
                                    information below for READ, else 0
3       15:0    ``sq_head``         submission-ring head when the entry was
                                    written
3       31:16   reserved            0
======  ======  ==================  ===========================================

======  ====================  ===========================================================
code    name                  meaning
======  ====================  ===========================================================
0       SUCCESS               done; a read's data and metadata are in host memory
1       PROGRAM_FAIL          the NAND status after program showed FAIL
2       ERASE_FAIL            the NAND status after erase showed FAIL
3       TIMEOUT               the LUN stayed busy past the profile's timeout; the
                              block reset the die
4       UNCORRECTABLE         at least one slot failed to decode after every retry
                              step and the soft loop, if any; good slots' data were
                              written
5       WRITE_PROTECTED       program or erase with WP# asserted
6       INVALID               the descriptor or its SG list broke a rule
7       ABORTED               removed from the queue by a channel abort or offline
8       OFFLINE               the channel was offline at intake
9       LUN_FAILED            the LUN is marked failed after a reset that timed out
10      ABORTED_BY_RESET      stopped by a die reset of its LUN or CE
11      HOST_ERROR            a host memory access of the command got an error
                              response
12      DATA_REQUEST          stream build only, a data request, not a completion
======  ====================  ===========================================================

Every accepted descriptor gets exactly one completion entry (a data request is
not a completion).

The ``info`` of a READ completion, whatever its status, holds:

=================  ==================================================================
bits               meaning
=================  ==================================================================
3:0                ``t_level`` of the descriptor
13:8               largest LDPC iteration count of the slots decoded in the read's
                   last complete decode pass (the first pass, the last retry step or
                   the soft decode pass), 0 for a BCH read and for a read with no
                   complete pass
16                 soft flag, 1 when the read went through its soft loop to the soft
                   decode pass, else 0 (always 0 for ABORTED_BY_RESET and TIMEOUT)
7:4, 15:14, 31:17  0
=================  ==================================================================

A decode pass is complete when every slot that it decodes has a result. A read
stopped in its first pass, or refused at intake, has no complete pass. The
steps of a soft loop are not decode passes, because their slots are only
combined in the soft store, so after a soft loop bits 13:8 cover the soft
decode pass. A read stopped inside its soft loop reports in ``retry_steps`` the
retry steps that ran before the loop.

Page layout and error correction
--------------------------------

A page in the array holds 16 codeword slots of 1,152 bytes (18,432 bytes). Slot
``k`` starts at column 1,152·k and holds 1,024 data bytes (host bytes
1,024·k to 1,024·k + 1,023), the two metadata bytes of pair ``k``, and a
parity field of 1.75·t bytes (14 at t = 8, 126 at t = 72), padded with FFh to
the slot end. A 32-bit data beat on DQ carries four consecutive bytes of the page, the
lowest column in bits 7:0.

The code is the binary narrow-sense BCH code of length 16,383 over GF(2^14)
with the field polynomial x^14 + x^7 + x^5 + x^3 + 1, shortened to an 8,208-bit
message (the 1,026 data and metadata bytes). Its parity has the degree of the
generator polynomial, 14·t bits for t up to 64 and 1,001 bits at t = 72,
because the conjugate class of alpha^129 has only seven members. The parity
fills the parity field from its first byte, most significant bit first, and
the rest of the field is ones. The bit order and the decoder's failure rule are
given in the BCH unit document. A slot that decodes is corrected in the page
buffer before it is written to the host. A slot that fails is left as read and
is retried, and if it still fails its data are not written to the host and the
command completes UNCORRECTABLE with the slot in ``fail_map``.

When the SCRAMBLE flag is set, every data byte of the page on the NAND bus
(data, metadata, parity and padding) is XORed with the keystream given in the
sequence table section. A page must be read with the SCRAMBLE flag it was
programmed with.

An erased page reads as all FFh, which is not a codeword of the code. A read of
an erased page completes UNCORRECTABLE, or SUCCESS with arbitrary data if the
decoder finds a codeword within t bits, and no test relies on either.

NAND addressing and status
--------------------------

Addresses follow the five-cycle layout of the reference thesis ("Design and
Implementation of Flash Control for Solid-State Disks", table 2.2): two column
cycles, then three row cycles, each least significant byte first. Erase uses
the three row cycles alone. The row address packs page, block and LUN with
widths from the timing profile:

``row = lun << (page_bits + block_bits) | block << page_bits | page``

where ``page`` and ``block`` are truncated to ``page_bits`` and ``block_bits``
bits. The reset profile has ``page_bits`` = 8 and ``block_bits`` = 12. The plane
of a block is its bit 0.

The status register bits are those of the reference thesis (section 2.1.4,
read status): bit 0 FAIL (1 = the last program or erase failed), bit 6 RDY
(1 = ready), bit 7 WP. The thesis once calls bit 7 "1 = protected" and then
gives C0h as the status after reset with WP# high. This specification follows
the second reading, bit 7 = 1 means not protected, because it agrees with C0h.
A profile field names the status bit that a part uses to report "suspended".

Configuration, epochs and banks
-------------------------------

Every channel has an 8-bit epoch register. Bit 0 of the epoch selects the
active bank of the channel's timing profile, entry-point table, sequence table
and retry tables. The other bank is the shadow bank. The active bank is read
only. A write of 1 to ``CH_COMMIT`` increments the epoch at once, so the shadow
bank becomes active. ``CH_COPY`` copies the active bank into the shadow bank.

An operation takes the epoch of its channel when the scheduler decides to
dispatch it, and every bus cycle of the operation, including its suspend,
resume, reselection and retry steps, uses that epoch's bank and carries that
epoch on ``phy_epoch``. A bank is busy while any operation that took an epoch
selecting it is still on the channel (a read until its retry loop has ended).
A read that ran retry steps owes a write of retry entry 0 of its epoch's bank
to its LUN, and the bank is also busy from the moment that restore is owed
(the end of the retry loop, or the die reset or busy timeout that stopped one
of its retry steps) until the restore has ended, even after the read has
completed.
While the shadow bank is busy, a commit, a copy and any write to the shadow
bank respond SLVERR and change nothing. Software polls ``CH_STATUS`` for the
shadow bank to become free. A commit on one channel changes nothing on the
other channels and stalls no operation.

Scheduling
----------

Commands to the same block of a LUN run in arrival order. A command starts
only after the one before it is final, and a read is final when its retry loop
has ended and every slot has decoded or failed, which can be before its
completion entry is written. Every other command is final when its status has
been read. The completion entry of a command can therefore come after that of
the next command of its block when the first is a read or the second was
aborted. Otherwise the completions of one block come in arrival order.
Commands of one LUN to different blocks carry no order, so a read may pass a
queued program or erase to another block. When a read and a non-read of one
LUN may both go, the read goes first while a page buffer of the channel is free,
until ``BYPASS_LIMIT`` reads have gone in a row on the LUN. A queued non-read
then goes next.

Every read and program has its page buffer reserved and assigned to it before
its first bus cycle. A program is staged (its page buffer reserved and its data
fetched) before it goes to the NAND. It is staged when no other program of its
channel is staged, a buffer of the channel is free, and its LUN is idle or runs
a read. A program is never staged while its LUN runs an erase or program or has
one suspended. A staged program goes to the NAND when its LUN is idle and no
read of the LUN may go first.

Among the commands of one LUN that may go next, each kind (reads, programs and
other operations) is taken in rotation by tag. A dispatch moves the LUN's
pointer for that kind to the tag after the dispatched one, and the next
dispatch of the kind takes the first waiting tag at or above the pointer,
wrapping from 255 to 0. A pick can be cancelled after it has chosen its tag,
when the state of its LUN, its CE or its channel changed while it was checked.
A cancelled pick dispatches nothing and leaves the pointer where it was. A
command that may go is therefore passed over at most once by every other tag of
its LUN and kind, at most 255 dispatches in all, whatever tags the later
commands carry. Cancelled picks, of the waiting command or of any other, are
not counted, so the bound limits how many commands go first and not the time
the command waits.

Suspension
~~~~~~~~~~

A read to another block of a LUN that is busy with an erase or program
suspends that operation when all of the following hold:

* the operation's suspend count is below ``SUSPEND_LIMIT``,
* ``READS_PER_SUSPEND`` is not 0,
* ``EP_SUSPEND`` and ``EP_RESUME`` are valid in the bank of the operation's
  epoch.

The read's page buffer is reserved before the suspend is sent. Up to
``READS_PER_SUSPEND`` reads run in one suspension, one after another, and the
operation is then resumed even if reads still wait. It is also resumed when no
read may go. Every suspension increments the count, which is cleared when the
next non-read operation starts on the LUN. At the limit, reads wait until the
operation has finished and its status has been read. The operation completes
once, with its own status. Which waiting reads fall into which suspension
follows the rotation above.

A read that may suspend an operation but finds both page buffers of its
channel taken waits for a buffer. While it waits, a read that would start
outside a suspension, a program stage and a multi-plane pair on the same
channel each take a buffer only when both buffers of the channel are free. The
suspend therefore takes the first buffer released on its channel from the
second clock after the read became eligible, unless a read inside another
suspension or the suspend of another LUN of the channel takes it first. Outside
this wait a running erase or program does not hold a buffer back, so reads of
other LUNs use both buffers.

When the suspend finds that the operation had already finished, the operation
completes with the status of that status read (ERASE_FAIL for a failing erase),
nothing is parked, no resume is sent, and the read runs after the status read.
No suspend cycle is ever sent after the last status read of the operation it
names. For an erase or program pair that is the status read of either plane:
once either half has ended, the pair is not suspended, and a suspend already on
its way sends no cycle. The read then runs after the pair. The busy timeout of
a parked operation counts only the time in which it is not parked. A die reset
of the LUN ends a parked operation with ABORTED_BY_RESET, and nothing is
resumed.

Multi-plane operations
~~~~~~~~~~~~~~~~~~~~~~

Two reads, two programs or two erases are issued as one multi-plane operation
when all of the following hold at the moment the first of them is dispatched
(for a program, when it is staged):

* both descriptors set the ``MULTI_PLANE`` flag and have the same opcode,
* both go to the same LUN, and their blocks are in different planes (block
  bit 0 differs),
* for reads and programs, both have the same page and the same ``SCRAMBLE``
  flag,
* each is the oldest waiting command of its block and could be dispatched
  alone,
* ``EP_MP_FIRST`` is valid in the bank of the channel's current epoch,
* for reads and programs, both page buffers of the channel are free, and for
  reads the LUN is idle with nothing suspended on it.

The first command of a pair is the one that the rotation of the Scheduling
section selects. Its partner is the waiting command with the lowest tag among
those with the flag, the same opcode and the same LUN on the other plane. If
that command has another page or another ``SCRAMBLE`` flag, the first command
runs alone. A command whose partner is not there or not eligible runs alone.
The t of each half is its own. A pair counts as one read or one non-read toward
``BYPASS_LIMIT``.

The sequencer runs the pair with the multi-plane programs of the sequence table
and reads the status of each plane with 78h. Each command of a pair completes
on its own, with its own status, and the order of the two completions is free.
A program or erase pair can therefore complete PROGRAM_FAIL or ERASE_FAIL on
one plane and SUCCESS on the other.

Both programs of a pair are staged before either reaches the NAND. The stream
build sends the two data requests in the order of the pair's first and second
command. A program whose staging meets a host memory error completes
HOST_ERROR, and its partner then runs alone as a single-plane program. A
program pair holds both buffers of its channel from its staging until its
status has been read, so reads on the channel wait for a buffer meanwhile.

The two pages of a read pair are decoded separately. A half whose slots all
decode completes with its own status. A half with a failed slot goes through
read recovery alone, after the pair's data-out has ended, and its retry steps
are single-plane retry reads of its own block. When both halves need recovery,
their retry loops run one after the other and never interleave, and the order
of the two loops is free.

A pair is suspended, resumed, timed out and reset as one operation, and both
halves then complete with the same outcome. A read pair never suspends an
operation and is never issued while an operation is suspended on its LUN, and
no read can suspend a program pair, because the pair holds both buffers. Only
erase pairs are suspended. A die reset during the retry loop of one half of a
read pair ends that half with ABORTED_BY_RESET, and the other half goes on with
its own decode and recovery.

Where requests meet
-------------------

=============================================  ================================================================
case                                           outcome
=============================================  ================================================================
two commands to the same block of a LUN        run in arrival order and complete in arrival order, except after a
                                               read or before an aborted command (see Scheduling)
read to a block, program queued to another     the read may run first; order of the two completions is free
block of the same LUN
read queued behind a program to the same       the read runs after the program and returns its data
block
several reads to one LUN with a program or     after ``bypass_limit`` consecutive reads, a queued non-read goes
erase queued                                   next
COMMIT in the clock the scheduler takes the    the operation runs entirely with the epoch before the commit; the
epoch for a dispatch                           next dispatch on the channel takes the new epoch
abort or offline in the clock the scheduler    the operation is dispatched and completes normally; every
dispatches an entry of that channel            command still queued completes ABORTED
abort or offline while a program is staged     the program completes ABORTED once its outstanding host reads
(buffer reserved, no bus cycle yet)            have drained; it never reaches the NAND, and its buffer takes new
                                               work only after the drain
abort of a command that waits behind a         the command completes ABORTED only after the running command
running command to the same block              is final; its tag is held until then; its ABORTED completion can
                                               come before the running command's own completion
die reset (RESET_LUN or after a timeout)       the transfer stops at the next bus-cycle boundary; every
during data-out                                operation on both LUNs of the CE completes ABORTED_BY_RESET;
                                               queued commands then run
die reset during a read's retry loop, in a     the read completes ABORTED_BY_RESET; the default retry entry 0 of
retry step or between two steps                the read's epoch is written to the LUN before it takes new work;
                                               between two steps the reset waits until the read's next step has
                                               been sent to the sequencer, which it then stops
die reset when the read's last retry step has  the read completes with its decoded status; entry 0 is written
decoded and only its restore is left           again before the LUN takes new work; intake stays open; a
                                               RESET_LUN descriptor submitted while the restore's cycles or
                                               busy time are under way goes to the bus only after the restore
                                               has ended, finds the read final and rewrites nothing; one
                                               submitted while the restore still waits goes first, and the
                                               restore follows it
die reset that times out, automatic or from    only the LUN of the timed-out operation or of the RESET_LUN
a RESET_LUN descriptor                         descriptor is marked failed, not its CE mate; that LUN's queued
                                               and later commands complete LUN_FAILED with no bus cycle until
                                               ``LUN_CLEAR`` is written
``CE_ENABLE`` bit cleared while commands to    the bit is read by the intake checks only; accepted commands run
that CE are queued or running                  and complete as usual; a command fetched after the write completes
                                               INVALID; an abort of the channel stops the queued ones
busy timeout of a read's retry step            the read completes TIMEOUT; one automatic die reset follows; entry
                                               0 of the read's epoch is then written before the LUN takes new
                                               work
busy timeout of the restore of retry entry 0   the restore ends; one automatic die reset of the CE follows;
                                               entry 0 is not written again
COMMIT while a read's restore of entry 0 is    the restore writes entry 0 of the read's epoch; that bank stays
owed or under way                              busy, so COPY, shadow writes and a further COMMIT respond SLVERR,
                                               until the restore has ended
CE mate busy when a restore of entry 0 is      with LUN-scope retry entries the mate's operations other than
owed                                           retry steps, suspensions included, go on while the restore waits
                                               or runs; with a target-scope entry a suspend, a read inside its
                                               suspension or a resume on the mate finishes first, and the mate
                                               takes no new work until the restore has ended
a read to a LUN whose erase or program pair    no suspend cycle follows either half's status read; the read runs
ends                                           after the pair
a read with a high tag while lower-tag reads   the read is dispatched after at most one read of every other tag
keep arriving for other blocks of its LUN      of the LUN (see Scheduling)
abort or offline of a channel                  ``SWEEP_BUSY`` is set while any aborted command of the channel is
                                               still in the block and clears when the last one has completed,
                                               also while the channel stays offline
erase pair suspended for a read                the pair is suspended and resumed as one operation; both halves
                                               complete with their own status
abort or offline while one command of a        an unstarted half completes ABORTED; a started pair completes
multi-plane pair is queued                     normally with both halves
abort or offline while a program pair is       each half completes ABORTED once its own host reads have
staged                                         drained; neither reaches the NAND
host memory error on the data of one half of   that half completes HOST_ERROR; the other half runs alone as a
a program pair                                 single-plane program
one half of a read pair fails to decode        that half runs its retry loop alone after the pair's data-out;
                                               the other half completes with its own status; the order of the
                                               two completions is free
both halves of a read pair fail to decode      the two retry loops run one after the other, in either order
one plane of a program or erase pair fails     that half completes PROGRAM_FAIL or ERASE_FAIL, the other
                                               SUCCESS
timeout or die reset while a pair is in the    both halves complete TIMEOUT or ABORTED_BY_RESET, and a
sequencer                                      timeout is followed by one automatic die reset
read on the channel while a program pair is    the read waits for a buffer until the program pair's status
staged or running                              has been read
flagged read or program whose lowest-tag       the command runs alone
partner on the other plane has another page
completion ring full                           completions wait in the block, tags stay held, intake stops when
                                               no tag is free; nothing is lost
doorbell write in the clock the submission     the new tail is taken; descriptors are fetched up to it across
ring wraps                                     the wrap
read needing retries on a CE where the retry   the CE is granted to one recovery at a time; a parked operation
feature write has target scope                 on the LUN is resumed and finished before the loop starts
read to a LUN mid-erase or mid-program while   the read suspends the operation as on any other LUN, also between
its CE mate runs a retry loop whose            and during the loop's steps; the loop goes on and ends with its
``EP_RETRY_READ`` has LUN scope                restore
read to a LUN mid-erase or mid-program while   the read suspends the operation, which is resumed after the read;
its CE mate's retry loop, whose                the loop starts once the operation has ended, and the LUN takes
``EP_RETRY_READ`` has target scope, waits for  no new operation until the looping read is final (and a
that operation to end                          target-scope restore has ended)
die reset during a soft step, or between two   as for a retry step, the read completes ABORTED_BY_RESET and entry
soft steps                                     0 is written before the LUN takes new work; between two steps the
                                               reset waits until the next step has been sent to the sequencer,
                                               and after the last step until the read is final; the soft store
                                               is released once the buffer's jobs have drained
busy timeout of a soft step                    the read completes TIMEOUT, one automatic die reset follows and
                                               entry 0 is written; the soft store is released once the buffer's
                                               jobs have drained
die reset or timeout reset reaching a read     the read completes ABORTED_BY_RESET, or TIMEOUT when the reset
that waits for the soft store                  follows a busy timeout; its store request is withdrawn; entry 0 is
                                               written only if a retry step of the read ran; later store
                                               requests are served
COMMIT during a soft loop                      the loop keeps its epoch; the bank stays busy until the restore
                                               has ended
slots that still fail after the soft decode    the read completes UNCORRECTABLE with ``fail_map``; the good
pass                                           slots are written to the host; a failed slot holds the center
                                               read's bits in the page buffer
abort or offline of a channel during a soft    the loop runs to its end, as a retry loop does
loop
several reads need the soft store at once      the store serves one loop at a time, in the order the requests
                                               were raised; a read waits with its LUN and CE grant held
``SOFT_LEN`` = 0, or a BCH read                no soft loop; the read ends after its retry table as before
=============================================  ================================================================

Host memory errors
------------------

When a command meets more than one of these outcomes, its status is the first
that applies of ABORTED_BY_RESET or TIMEOUT, HOST_ERROR, INVALID and
UNCORRECTABLE.

==========================================  =====================================================
error response on                           outcome
==========================================  =====================================================
a program's data, metadata or SG list       the program is never started; it completes HOST_ERROR
a read's data or metadata write             the read completes HOST_ERROR after every write has
                                            its response
a read's SG list                            the read completes HOST_ERROR
a descriptor fetch                          fetching stops, ``GLOBAL_STATUS.SQ_ERROR`` is set and
                                            the interrupt status is set; a block reset clears it
a completion-entry write                    posting stops, ``GLOBAL_STATUS.CQ_ERROR`` is set and
                                            the interrupt status is set; a block reset clears it
==========================================  =====================================================

.. include:: interface/registers.rst

.. include:: interface/host.rst

.. include:: interface/stream.rst

.. include:: interface/sequence.rst

.. include:: interface/phy.rst
