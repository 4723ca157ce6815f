Sequence table
--------------

Every NAND operation runs as a small program. Each bank of each channel holds
a sequence table of 128 microinstructions and an entry-point table of 16
entries. An operation starts at the program counter of its entry point in the
bank of its epoch, and it runs until it reaches END. Every fetch, retry-table
read and bus cycle of the operation uses that bank, including the reselection
preambles that the sequencer inserts, so one operation never mixes two
epochs.

Entry points
~~~~~~~~~~~~

An entry holds a valid bit, a scope bit and a 7-bit program counter. An
operation whose entry is not valid does nothing on the bus and ends with
``EVT_DONE`` and status ``INVALID``. A target-scope entry acts on both LUNs of
its CE. The scheduler dispatches it only when both LUNs are idle, except a
reset, and a reset of target scope stops the operations of both LUNs.

=======  ======================  ===============  ======  ===========================
number   entry point             reset program    scope   used for
=======  ======================  ===============  ======  ===========================
0        ``EP_READ``             0                LUN     page read
1        ``EP_PROGRAM``          6                LUN     page program
2        ``EP_ERASE``            13               LUN     block erase
3        ``EP_READ_ID``          19               target  90h read ID
4        ``EP_READ_STATUS``      23               LUN     78h read status
5        ``EP_RESET``            25               target  FFh reset, initialization
6        ``EP_SUSPEND``          not valid        LUN     suspend of a program or erase
7        ``EP_RESUME``           not valid        LUN     resume of a parked operation
8        ``EP_RETRY_READ``       117              target  one read-retry step
9        ``EP_MP_FIRST``         41               LUN     pairing enable, never run
10       ``EP_MP_SECOND``        not valid        LUN     not used
11       ``EP_FEATURE``          35               target  EFh set features
12       ``EP_RESEL_DOUT``       28               LUN     preamble of a resumed data-out
13       ``EP_RESEL_DIN``        32               LUN     preamble of a resumed data-in
14       ``EP_RETRY_RESTORE``    125              target  default retry entry after a loop
15       ``EP_LUN_RESET``        38               target  reset after a busy timeout
=======  ======================  ===============  ======  ===========================

Entries 12 and 13 are never dispatched. The sequencer runs them as preambles of
a data transfer, and their END returns to the transfer. Entry 9 is never run
either. The scheduler forms multi-plane pairs only in an epoch whose bank has it
valid, so software turns pairing off for a bank by clearing its valid bit.

Microinstruction format
~~~~~~~~~~~~~~~~~~~~~~~

A microinstruction is 32 bits. Bits 31:28 hold the opcode and bits 27:0 the
argument. Argument bits that the table does not name must be zero. An opcode
that the table does not list ends the operation with ``EVT_DONE`` and status
``INVALID``.

======  ==================  =========================================================
opcode  name                argument
======  ==================  =========================================================
0       ``END``             none
1       ``CMD``             7:0 command byte, 15:8 pair byte, 22:16 pair program
                            counter, 23 pair branch
2       ``ADDR``            13:12 plane, 9:8 mode (0 full, 1 row, 2 literal,
                            3 column), 7:0 literal
3       ``DIN``             13:12 plane
4       ``DOUT``            13:12 plane, 9:8 destination (0 page, 1 failed slots,
                            2 result)
5       ``WAIT_READY``      2:0 timeout class
6       ``STATUS_POLL``     13:12 plane, 0 use 78h with the row address (else 70h),
                            1 loop until RDY, 2 record the status
7       ``FEATURE_WRITE``   7:0 command byte, 15:8 feature address, 17:16 parameter
                            source, 18 one LUN address cycle before the feature address
8       ``DELAY``           15:0 clocks
======  ==================  =========================================================

Microinstructions
~~~~~~~~~~~~~~~~~

``CMD`` sends one command cycle. When bit 23 is set and the operation is a
multi-plane pair, it sends the pair byte instead and the operation continues at
the pair program counter.

``ADDR`` sends address cycles, each least significant byte first. A full
address is the two column cycles followed by the three row cycles, a row
address is the three row cycles alone, a column address is the two column
cycles, and a literal is one cycle carrying bits 7:0. The row is
``row_address`` of the operation's LUN bit, block and page with ``page_bits``
and ``block_bits`` of the operation's profile. The column is the byte column of
the operation's transfer position, 1,152 * slot + 32 * word, which is 0 until
a transfer has been cut.

``DIN`` sends the 4,608 beats of the page from the operation's page buffer.
``DOUT`` with destination 0 reads the 4,608 beats of the page into the page
buffer. With destination 1 it reads only the slots set in the operation's
``slot_mask``, starting each slot that does not follow the previous one with
the data-out reselect preamble at the slot's column, and the other slots of the
buffer are left untouched. With destination 2 it reads one beat into the
operation's result (the ID bytes of a read ID, byte 0 in bits 7:0). A page
beat carries page bytes 4j to 4j + 3 of the beat's column, the lowest in bits
7:0, and beat j of slot k is bits 32 * (j mod 8) + 31 to 32 * (j mod 8) of
buffer word 36k + j / 8.

``WAIT_READY`` waits until the LUN is ready. The timeout class selects the
profile's ``timeout`` field. When that many clocks pass first, the operation
ends with ``EVT_TIMEOUT`` and status ``TIMEOUT``, and a read also gets a
``DM_DOUT_ABORT``. Ready is taken from the CE's R/B# when the other LUN of the
CE has no operation waiting. Otherwise the sequencer sends 78h with the row
address and a status read every ``poll_interval`` clocks and takes RDY
(bit 6). A poll that is under way when the time runs out is finished first,
and a poll that waits for the bus does not delay the timeout. While a data
transfer of the channel runs or waits for the bus, at most one such busy poll
is sent between two of its 256-clock chunks, so busy polls take at most one
poll segment (78h, the row address, ``t_whr`` and the status read) per chunk
of data. A busy poll can therefore wait up to one chunk for every poll ahead of
it. A suspend operation polls at least every 32 clocks, and its polls are not
limited. Its program starts only
after the operation it suspends has sent its last cycle before the busy wait
and its ``t_wb`` gap has passed. If that operation ends first, the suspend sends
no cycle and ends with ``EVT_NOT_SUSPENDED`` and the operation's own status,
ahead of the operation's own event. A suspend that reaches the sequencer after
the operation's last status read, when the operation's event has already been
sent, also sends no cycle and ends with ``EVT_NOT_SUSPENDED`` and status
SUCCESS, after the operation's event. An operation behind it then starts as if
no suspend had been sent. An operation for a LUN whose suspend is
still running is held until the suspend ends. When the suspend reports the
operation suspended, the held operation starts in the same bus hold as the
suspend's last status read, ahead of every other waiting operation.

``STATUS_POLL`` sends 70h, or 78h and the row address, and reads the status
byte. With bit 1 set and RDY clear it repeats after ``poll_interval`` clocks,
and the operation times out after ``timeout[TO_STATUS]`` clocks without RDY.
With bit 2 set the byte is recorded. The last recorded byte is reported as
``nand_status`` and decides the outcome.

``FEATURE_WRITE`` sends the command byte, the optional LUN address cycle (0 or
1, the LUN within its CE), the feature address and one data-in beat that
carries the four parameter bytes, P1 in bits 7:0. With parameter source 0 the
feature address and the parameter are the operation's ``feat_addr`` and
``feat_param``, and bits 15:8 are ignored. With source 1 the parameter is the
retry-table entry of the LUN at the operation's ``retry_step``, with source 2
it is entry 0, and with source 3 it is zero. For a soft step (an operation with
``soft_step`` set) source 1 takes the soft entry ``SOFT[lun][retry_step]`` of
the operation's epoch instead of the retry entry, and source 2 still takes
retry entry 0. Sources 1 to 3 take the feature
address from bits 15:8.

``DELAY`` waits the given number of clocks without holding the bus. A delay of
zero does nothing.

``END`` ends the operation and sends its event.

Implicit gaps
~~~~~~~~~~~~~

The sequencer places the profile's gaps itself, as idle cycles with only the
operation's chip enable asserted. A gap of zero is left out.

=========  ==========================================================================
gap        placed
=========  ==========================================================================
``t_wb``   at the start of every ``WAIT_READY``, before R/B# or a poll is looked at,
           and after the last cycle of a resume operation
``t_whr``  between a status command (and its address) and the status read, and before
           a result read
``t_adl``  between the last address cycle and the first data-in beat, also before the
           parameter beat of a feature write
``t_ccs``  between the closing command of the data-out reselect preamble and data-out
``t_rr``   before a data-out that starts without a preamble
=========  ==========================================================================

Data transfers and reselection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A transfer runs in chunks of 256 clocks, preamble and gap included, and a
chunk always ends on a 32-byte word boundary and holds at least one word. When
a chunk ends and another operation of the channel waits to send commands,
addresses or a status read (a busy poll only within the limit given under
``WAIT_READY``), the transfer stops and resumes later. Another waiting transfer
never stops it. Among transfers that wait for the bus, one that has stopped
part-way goes first. A transfer whose CE has since carried another
operation's bus cycles, or whose LUN has read status, starts again with a
preamble. For
data-out this is ``EP_RESEL_DOUT`` (06h, the full address of the resume
column, E0h) followed by ``t_ccs``. For data-in it is ``EP_RESEL_DIN`` (85h and
the full address) followed by ``t_adl``. Software that replaces these entries
must leave the LUN selected with its column pointer at the resume column. The
same preamble starts a data-out that follows a 78h poll, because the LUN is
then in status mode.

Multi-plane pairs
~~~~~~~~~~~~~~~~~

A pair is one operation that carries two commands of the same kind (read,
program or erase) to one LUN, on blocks of different planes. The scheduler
sends it with the entry of its kind and ``pair_valid`` set. The first plane is
the operation's ``tag``, ``block`` and ``buf_id``, and the second plane is
``pair_tag``, ``pair_block`` and ``pair_buf_id``. Both planes share the page,
the epoch and the SCRAMBLE flag, and the keystream of each plane is seeded from
its own row address. The sequencer does not check the planes. The pair fields
of any other entry are ignored.

A pair runs the program of its kind, and two argument fields let one program
serve single operations and pairs. The pair branch of ``CMD`` (bit 23) leads a
pair into the code of its second plane. The plane field (bits 13:12) of
``ADDR``, ``DIN``, ``DOUT`` and ``STATUS_POLL`` selects the row, page buffer,
tag and status register of a pair:

=====  ==================================================================
plane  meaning
=====  ==================================================================
0      the first plane
1      the second plane
2      each plane in turn for ``DOUT`` and ``STATUS_POLL``, the first
       plane for ``ADDR`` and ``DIN``
=====  ==================================================================

For an operation that is not a pair every plane value names its own block.

Each plane has its own recorded status byte, and a ``STATUS_POLL`` records into
the byte of the plane it addresses. With plane 2 the first plane's poll runs as
usual, and when it ends the second plane's 78h and status read follow in the
same bus hold. With plane 2 a ``DOUT`` transfers the first
plane's page and then the second plane's page. If short segments wait when the
first page ends, the operation leaves the bus before the second page, as it
does after a cut chunk.

A transfer of a plane other than the one last addressed on the LUN starts with
its reselect preamble, and the ``ADDR`` of a preamble addresses the plane of the
transfer it serves. The data-out of each plane of a read pair therefore starts
with 06h, that plane's full address and E0h. With the reset contents the bus
carries:

=======  ===================================================================
kind     cycles
=======  ===================================================================
read     00h, first address, 32h and a wait, then 00h, second address,
         30h and a wait, then 06h, first address, E0h and the first page,
         then 06h, second address, E0h and the second page
program  80h, first address, first page, 11h and a wait, then 80h, second
         address, second page, 10h and a wait, then 78h and a status read
         for each plane
erase    60h, first row, 60h, second row, D0h and a wait, then 78h and a
         status read for each plane
=======  ===================================================================

The waits after 32h and 11h are ordinary ``WAIT_READY`` steps with the read and
program timeout classes.

Outcome
~~~~~~~

Each operation ends with exactly one event. A read or retry read that reaches
END gives ``EVT_DOUT_DONE``, a suspend gives ``EVT_SUSPENDED`` when the
recorded status has the profile's ``susp_bit`` set and ``EVT_NOT_SUSPENDED``
otherwise, a resume gives ``EVT_RESUMED``, and every other operation gives
``EVT_DONE``. The status of a program, erase or multi-plane operation, and of a
suspend that found the operation finished after its status read, comes from
the recorded status byte:

=================================  =====================
recorded status byte               status
=================================  =====================
bit 7 (WP) is 0                    ``WRITE_PROTECTED``
else bit 0 (FAIL) is 1             ``PROGRAM_FAIL`` or ``ERASE_FAIL``
else, or nothing recorded          ``SUCCESS``
=================================  =====================

The result of a read status operation is the recorded status byte, and that
of a read ID is the beat read with destination 2.

A pair gives two events, first the one for ``tag`` and then the one for
``pair_tag``, with no other event between them. Both carry the operation's entry
and kind, and the second carries the second plane's recorded status byte as
``nand_status``. When a program or erase pair reaches END, each half takes its
status from its own recorded byte by the table above, so a plane that failed
reports ``PROGRAM_FAIL`` or ``ERASE_FAIL`` while the other reports ``SUCCESS``.
A half with no recorded byte takes the status of the first half. A timeout or a
reset abort gives both halves the same kind and status, and a read pair then
sends a ``DM_DOUT_ABORT`` for each half, the first half first. The suspend
events of a LUN busy with a pair carry ``tag`` and the first plane's status, as
for a single operation.

Reset contents
~~~~~~~~~~~~~~

Both banks of every channel start with the same table. It holds every program
that the features use at once, so multi-plane pairs, read retry and software's
suspend and resume programs fit together in one bank. Every word that no
program uses holds END.

===========  =========================================  ========================
addresses    program                                    entry points
===========  =========================================  ========================
0 to 5       page read, 00h and 30h                     ``EP_READ``
6 to 12      page program, 80h and 10h                  ``EP_PROGRAM``
13 to 18     block erase, 60h and D0h                   ``EP_ERASE``
19 to 22     read ID, 90h                               ``EP_READ_ID``
23 to 24     read status, 78h                           ``EP_READ_STATUS``
25 to 27     reset, FFh                                 ``EP_RESET``
28 to 31     data-out reselect, 06h and E0h             ``EP_RESEL_DOUT``
32 to 34     data-in reselect, 85h                      ``EP_RESEL_DIN``
35 to 37     set features, EFh                          ``EP_FEATURE``
38 to 40     die reset after a timeout, FFh             ``EP_LUN_RESET``
41 to 51     second planes of read, program and erase   ``EP_MP_FIRST``
             pairs
52 to 116    free                                       none
117 to 124   retry step, EFh and a read of the failed   ``EP_RETRY_READ``
             slots
125 to 127   restore of retry entry 0, EFh              ``EP_RETRY_RESTORE``
===========  =========================================  ========================

The retry programs are placed at the top of the table so that the 65 free words
form one range. Suspend and resume have no reset program, because their
commands are vendor specific, and software loads them into the free range with
their entry points.

===  ==================================  ===  ==================================
pc   microinstruction                    pc   microinstruction
===  ==================================  ===  ==================================
0    CMD 00h                             26   WAIT_READY ``TO_RESET``
1    ADDR full                           27   END
2    CMD 30h, pair 32h to 41             28   CMD 06h
3    WAIT_READY ``TO_READ``              29   ADDR full
4    DOUT page, each plane               30   CMD E0h
5    END                                 31   END
6    CMD 80h                             32   CMD 85h
7    ADDR full                           33   ADDR full
8    DIN                                 34   END
9    CMD 10h, pair 11h to 45             35   FEATURE_WRITE EFh, operand
10   WAIT_READY ``TO_PROGRAM``           36   WAIT_READY ``TO_FEATURE``
11   STATUS_POLL 78h, loop, record,      37   END
     each plane
12   END                                 38   CMD FFh
13   CMD 60h                             39   WAIT_READY ``TO_RESET``
14   ADDR row                            40   END
15   CMD D0h, pair 60h to 50             41   WAIT_READY ``TO_READ``
16   WAIT_READY ``TO_ERASE``             42   CMD 00h
17   STATUS_POLL 78h, loop, record,      43   ADDR full, second plane
     each plane
18   END                                 44   CMD 30h, pair 30h to 3
19   CMD 90h                             45   WAIT_READY ``TO_PROGRAM``
20   ADDR literal 00h                    46   CMD 80h
21   DOUT result                         47   ADDR full, second plane
22   END                                 48   DIN, second plane
23   STATUS_POLL 78h, record             49   CMD 10h, pair 10h to 10
24   END                                 50   ADDR row, second plane
25   CMD FFh                             51   CMD D0h, pair D0h to 16
117  FEATURE_WRITE EFh, 89h, retry step  123  DOUT failed slots
118  WAIT_READY ``TO_FEATURE``           124  END
119  CMD 00h                             125  FEATURE_WRITE EFh, 89h, retry
                                              entry 0
120  ADDR full                           126  WAIT_READY ``TO_FEATURE``
121  CMD 30h                             127  END
122  WAIT_READY ``TO_READ``
===  ==================================  ===  ==================================

The retry programs write feature address 89h, the read-offset feature of the
testbench NAND model, with target scope. For a part that keeps its read offset
elsewhere, or sets it per LUN with D5h, software rewrites words 117 and 125
(bits 15:8 hold the feature address) or loads programs of its own and points
``EP_RETRY_READ`` and ``EP_RETRY_RESTORE`` at them.

The timeout classes are ``TO_READ`` 0, ``TO_PROGRAM`` 1, ``TO_ERASE`` 2,
``TO_RESET`` 3, ``TO_FEATURE`` 4, ``TO_SUSPEND`` 5, ``TO_RESUME`` 6 and
``TO_STATUS`` 7.

Scrambler
~~~~~~~~~

When an operation has the SCRAMBLE flag, every page beat of ``DIN`` and of
``DOUT`` to the page buffer is XORed with a 32-bit keystream word. Command,
address, status, feature and result cycles are never scrambled. The keystream
restarts at every slot, so it depends only on the row address and on the
position within the page, and not on how the transfer was cut.

The generator is a 32-bit Galois shift register with the primitive polynomial
x^32 + x^22 + x^2 + x + 1. One step of the register value s is::

   s = (s >> 1) ^ (s[0] ? 32'hE000_0200 : 32'h0)

and A(s) denotes 32 such steps. The seed of slot k (0 to 15) of the page at
row address r is::

   seed = {r[23:0] ^ 24'h9E_3779, k[3:0], 4'b0001}

which is never zero. Beat j of the slot (j = 0 to 287, page column
1,152 * k + 4 * j) is XORed with A^(j+1)(seed), so the first beat of a slot
uses the seed advanced once. For example, with r = 0 and k = 0 the seed is
9E37_7901h and the first two keystream words are 6ED2_1D8Eh and BEF7_3DD3h.
