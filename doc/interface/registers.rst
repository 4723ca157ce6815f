Register map
------------

The configuration slave decodes a 20-bit byte address into four regions. Every
register is 32 bits wide at a multiple of four, and address bits 1:0 are
ignored. Reserved bits read as 0 and ignore writes.

=====================  ===========================================================
address                region
=====================  ===========================================================
00000h to 000FFh       global registers
01000h to 010FFh       channel control, 20h bytes per channel
04000h to 047FFh       LUN registers, 10h bytes per LUN
10000h to 1FFFFh       banked configuration, 2000h bytes per channel
=====================  ===========================================================

A transfer completes with SLVERR, and changes nothing, in these cases:

* the address is not a register of this map, including the holes inside each
  region and every channel or LUN at or above ``NUM_CH`` or ``NUM_CH * 16``;
* a write to a read-only register;
* a write to the active view of a bank;
* a commit, a copy or a write to the shadow view while the shadow bank is
  busy;
* a write to a ring base or size register after the first accepted
  ``SQ_TAIL`` write;
* a ring size outside 2 to 32,768, or a doorbell value not below the ring size.

In the stream build the LUN registers of CEs 4 to 7, and the ``RETRY`` and
``SOFT`` words of those CEs, are decoded like those of the CEs that exist, with
the same access rules, and have no effect.

The slave handles one transfer at a time. When a read and a write wait
together, they are served alternately. A write has taken effect when its
response is given, and a ``CH_COPY`` write is answered only when the copy has
finished.

Global registers
~~~~~~~~~~~~~~~~

======  ===================  ======  ============  ==============================================
offset  name                 access  reset         fields
======  ===================  ======  ============  ==============================================
000h    ``ID``               RO      504E0100h     block identifier and version 1.0
004h    ``GEOMETRY``         RO      build         7:0 channels, 15:8 CEs per channel,
                                                   23:16 LUNs per CE (00020808h in the ring build)
008h    ``GLOBAL_STATUS``    RO      see fields    0 ``CFG_INIT_DONE``, 1 ``SEQ_INIT_DONE`` (every
                                                   channel), 2 ``SQ_ERROR``, 3 ``CQ_ERROR``,
                                                   24:16 ``TAGS_FREE``
010h    ``SQ_BASE_LO``       RW      0             31:6 submission ring base, 5:0 read as 0
014h    ``SQ_BASE_HI``       RW      0             31:0 base bits 63:32
018h    ``SQ_SIZE``          RW      0             15:0 entries, 2 to 32,768
01Ch    ``SQ_TAIL``          RW      0             15:0 tail doorbell
020h    ``SQ_HEAD``          RO      0             14:0 head
030h    ``CQ_BASE_LO``       RW      0             31:4 completion ring base, 3:0 read as 0
034h    ``CQ_BASE_HI``       RW      0             31:0 base bits 63:32
038h    ``CQ_SIZE``          RW      0             15:0 entries, 2 to 32,768
03Ch    ``CQ_HEAD``          RW      0             15:0 head doorbell
040h    ``CQ_TAIL``          RO      0             14:0 tail
050h    ``IRQ_CTRL``         RW      0             0 ``ENABLE``, 15:8 ``THRESHOLD``
054h    ``IRQ_TIMER``        RW      0             15:0 clocks, 0 turns the timer off
058h    ``IRQ_STATUS``       W1C     0             0 ``PENDING``
======  ===================  ======  ============  ==============================================

After reset ``GLOBAL_STATUS`` reads 01000001h until the channels finish their
reset programs, when bit 1 is set as well.

A write to ``SQ_TAIL`` passes the new tail to the ring interface and reads back
as the last value written. The first such write locks the six ring base and
size registers until the next reset, because the ring interface cannot restart
a ring that is in use. A write to ``CQ_HEAD`` passes the new head to the ring
interface in the same way. A write of 1 to ``IRQ_STATUS`` bit 0 clears the
interrupt status, and a write of 0 does nothing.

Channel control
~~~~~~~~~~~~~~~

Channel ``c`` uses the 20h bytes from 01000h + 20h * ``c``.

======  ===================  ======  ============  ==============================================
offset  name                 access  reset         fields
======  ===================  ======  ============  ==============================================
00h     ``CH_CTRL``          RW      0000FF00h     0 ``OFFLINE``, 1 ``WP`` (write protect),
                                                   15:8 ``CE_ENABLE``, one bit per CE
04h     ``CH_ABORT``         WO      0             0 ``GO``, reads as 0
08h     ``CH_STATUS``        RO      see fields    7:0 ``EPOCH``, 8 ``OFFLINE``, 9
                                                   ``SHADOW_BUSY``, 10 ``ACTIVE_BUSY``, 11
                                                   ``SWEEP_BUSY``, 12 ``SEQ_INIT_DONE``
0Ch     ``CH_COMMIT``        WO      0             0 ``GO``, reads as 0
10h     ``CH_COPY``          WO      0             0 ``GO``, reads as 0
======  ===================  ======  ============  ==============================================

In the stream build ``CE_ENABLE`` has four bits and resets to 0Fh. A write of 1
to ``CH_ABORT`` bit 0 aborts the channel's queue. ``CH_COMMIT`` with bit 0 set
increments ``EPOCH`` by one (modulo 256) at once, which makes the shadow bank
active. ``CH_COPY`` with bit 0 set copies the whole
active bank into the shadow bank: the profile, the retry length, the entry
table, the sequence table and the retry tables. Its timing is given under
table ports below. A write of 0 to bit 0 of these three registers does nothing
and responds OKAY.

Bank ``b`` is busy while any operation counted against it is on the channel.
``SHADOW_BUSY`` and ``ACTIVE_BUSY`` show this for the two banks, and
``SWEEP_BUSY`` is high while any command of the channel that an abort or
offline marked is still in the scheduler. It clears when the last one has
completed, even while ``OFFLINE`` stays set.

LUN registers
~~~~~~~~~~~~~

LUN ``{channel, ce, lun}`` with index ``g = 16 * channel + 2 * ce + lun`` uses
the 10h bytes from 04000h + 10h * ``g``.

======  ===================  ======  ============  ==============================================
offset  name                 access  reset         fields
======  ===================  ======  ============  ==============================================
0h      ``LUN_LIMITS``       RW      00000423h     2:0 ``SUSPEND_LIMIT``, 6:4
                                                   ``READS_PER_SUSPEND``, 11:8 ``BYPASS_LIMIT``
4h      ``LUN_STATUS``       RO      0             15:0 ``ERR_COUNT``, 16 ``FAILED``
8h      ``LUN_CLEAR``        WO      0             0 ``FAILED``, reads as 0
Ch      ``LUN_SOFT``         RO      0             15:0 ``SOFT_COUNT``
======  ===================  ======  ============  ==============================================

``ERR_COUNT`` counts the completions of the LUN with status PROGRAM_FAIL,
ERASE_FAIL, TIMEOUT or UNCORRECTABLE, stops at FFFFh and is cleared only by a
reset. A write of 1 to ``LUN_CLEAR`` bit 0 clears the LUN's failed mark.
``SOFT_COUNT`` counts the LUN's reads that completed with status SUCCESS and
the soft flag set. It also stops at FFFFh and is cleared only by a reset.

Banked configuration
~~~~~~~~~~~~~~~~~~~~

Channel ``c`` has a shadow view at 10000h + 2000h * ``c`` and an active view
1000h above it. Both views have the layout below. The view names the bank
relative to the epoch, so after a commit the same addresses show the other
bank. The active view is read only. The shadow view is writable while the
shadow bank is not busy.

===========  =====================  ====================================================
offset       name                   fields
===========  =====================  ====================================================
000h-04Ch    ``PHASE[cyc][ph]``     at 000h + 10h * ``cyc`` + 4 * ``ph``, 7:0 count,
                                    13:8 control vector
050h         ``T_WB``               15:0 clocks
054h         ``T_WHR``              15:0 clocks
058h         ``T_ADL``              15:0 clocks
05Ch         ``T_CCS``              15:0 clocks
060h         ``T_RR``               15:0 clocks
064h         ``POLL_INTERVAL``      15:0 clocks
068h         ``ADDR_FORMAT``        3:0 ``page_bits``, 12:8 ``block_bits``
06Ch         ``SUSP_BIT``           2:0 status bit that reports "suspended"
070h         ``RETRY_LEN``          3:0 last retry step of the bank's tables
074h         ``LDPC_CFG``           2:0 hard magnitude, 13:8 hard iteration limit,
                                    21:16 soft iteration limit, 26:24 ``SOFT_LEN``
078h         ``SOFT_MAG``           3c+2:3c magnitude of strobe count c, c = 0 to 6
080h-09Ch    ``TIMEOUT[class]``     at 080h + 4 * class, 23:0 clocks
100h-13Ch    ``ENTRY[ep]``          at 100h + 4 * ep, 6:0 program counter, 8 target
                                    scope, 31 valid
200h-3FCh    ``SEQ[pc]``            at 200h + 4 * pc, one microinstruction
800h-BFCh    ``RETRY[lun][step]``   at 800h + 40h * lun + 4 * step, one retry entry
C00h-DFCh    ``SOFT[lun][k]``       at C00h + 20h * lun + 4 * k, one soft entry
===========  =====================  ====================================================

``cyc`` is the cycle type (0 command, 1 address, 2 data in, 3 data out, 4
status) and ``ph`` the phase 0 to 3. ``class`` is the timeout class (0 read, 1
program, 2 erase, 3 reset, 4 feature, 5 suspend, 6 resume, 7 status). ``ep`` is
the entry point number of the sequence table section. In ``RETRY``, ``lun`` is
the LUN within the channel (``2 * ce + lun``), step 0 holds the default read
offset and steps 1 to ``RETRY_LEN`` the retry offsets. A retry entry carries
the four feature parameters, P1 in bits 7:0. ``SOFT`` has the same ``lun``
and the form of a retry entry. Entry 0 is the center read of a soft loop and
entries 1 to ``SOFT_LEN`` are its strobes. Entry 7 is stored and read back but
never used.

``LDPC_CFG`` sets the hard decoding of every LDPC read whose epoch uses the
bank. The hard magnitude is the channel LLR magnitude of a bit read from the
page buffer (a written 0 is used as 1 by the decoder and reads back as 0), and
the hard iteration limit is the iteration at which a hard job stops and fails.
Both take effect at the first slot of a read and hold for its whole retry loop,
because the bank stays busy until the loop ends. The soft iteration limit is
the limit of every soft decoding job. ``SOFT_LEN`` is the number of strobe
entries after the center entry, and 0 turns soft recovery off for reads of the
bank. A write above 6 is stored as 6. ``SOFT_MAG`` holds the LLR magnitude
given to a bit whose strobe count is c. As for the hard magnitude, a magnitude
of 0 is used as 1 by the decoder and reads back as 0. The soft settings and the
soft table of a loop are those of the read's epoch, and they too hold for its
whole loop. Bits outside the fields of both registers read as 0. The hard limit
resets to the 99th-percentile iteration count at the design load of the LDPC
unit document (section "Throughput sizing").

After reset both banks hold the reset profile, the reset entry table and
sequence table of the sequence table section, zero in every retry entry and
soft entry, and ``RETRY_LEN`` 0. The reset profile's phases are given in the
PHY interface section. Its other fields and ``LDPC_CFG`` reset to these values:

=================================  ==============
field                              reset value
=================================  ==============
``T_WB``                           32
``T_WHR``                          20
``T_ADL``                          24
``T_CCS``                          24
``T_RR``                           8
``POLL_INTERVAL``                  32
``page_bits``                      8
``block_bits``                     12
``SUSP_BIT``                       2
``LDPC_CFG`` hard magnitude        4
``LDPC_CFG`` hard iteration limit  10
``LDPC_CFG`` soft iteration limit  40
``SOFT_LEN``                       0
``SOFT_MAG``                       00053977h (counts 0 to 6 give 7 down to 1)
``TIMEOUT[0]`` read                100,000
``TIMEOUT[1]`` program             400,000
``TIMEOUT[2]`` erase               4,000,000
``TIMEOUT[3]`` reset               400,000
``TIMEOUT[4]`` feature             10,000
``TIMEOUT[5]`` suspend             100,000
``TIMEOUT[6]`` resume              100,000
``TIMEOUT[7]`` status              10,000
=================================  ==============

The slave accepts no address and no data until they have loaded, and the
first clock in which it can is given under "Clock and reset".

Table ports
~~~~~~~~~~~

Both banks of a channel's sequence table share one single-port RAM of 256
words, with the bank in address bit 7. The sequencer's fetch has priority on
this port and always gets its word one clock after the request. Slave reads
and writes of ``SEQ``, the copy and the reset load use the clocks that the
sequencer leaves free. Every fetch is followed by a decode clock in which the
sequencer makes no request, so at least every other clock is free while the
channel runs. No channel ever stalls for a configuration access, and every
access that needs the port waits a bounded time:

=========================  =========================================================
access                     time
=========================  =========================================================
read or write of ``SEQ``   at most one clock longer than with the sequencer idle
``CH_COPY``                at most 256 clocks longer than with the sequencer idle
reset load                 256 clocks, which end before the sequencer starts
=========================  =========================================================

A copy moves each of the 128 sequence words with a read clock and a write clock
of the port, and copies the retry tables and soft tables through their own
ports at the same time. The soft table is copied in step with the first 128
retry words, so it does not lengthen the copy. It takes 257 clocks with the
sequencer idle and at most 513 clocks while the sequencer fetches.

A transfer that waits for the port holds its response until the access has
been made and is never refused for waiting. The busy check of a shadow write
is made in the clock of the write.

The retry tables keep one RAM per bank with a read port and a write port, and
so do the soft tables. The sequencer reads a retry entry or a soft entry at
most every other clock and always gets it one clock after the request. Its
lookup names the bank, the LUN, the step and the table, and reads ``SOFT``
instead of ``RETRY`` when the op is a soft step. A slave read of a retry or
soft table waits for a clock in which the sequencer does not read the same
table of the same bank, so it too waits at most one clock, and a write never
waits. Reads of the profile and the entry table take no extra time.
