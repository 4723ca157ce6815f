NAND and PHY models
===================

The testbench stands in for the PHY and the NAND parts of a channel with one
module, ``pnf_phy_model`` (``dv/models/pnf_phy_model.sv``). It watches one
channel's PHY pins, turns every bus cycle into a NAND event for the CE it
selects, returns data-out and status words, drives R/B# and checks the timing
of every cycle against the profile of the cycle's epoch. Behind each chip
enable sits a ``pnf_nand_target`` object holding two ``pnf_nand_lun`` objects.
The classes are in ``pnf_nand_model_pkg`` (``dv/models/pnf_nand_model_pkg.sv``).
Nothing in the models consumes simulation time outside the clock edge, and
pages are copied only on a read or a program, so a run of 8 channels of 8 CEs
stays cheap.

Every error of either model is printed with ``$error`` and counted. A test must
run with ``+verilator+error+limit+N`` (N above 1) to keep going after the first
one, and it reads the total with ``total_errors()``.

PHY model
---------

======================  ======================================================
parameter               meaning
======================  ======================================================
``NUM_CE``              chip enables of the channel (8)
``LATENCY``             clocks from a data-out or status cycle's last clock to
                        its returned word (4, at least 2)
``CHANNEL``             channel number, used in messages
======================  ======================================================

The ports are one channel's slice of the ``pnf_ring_top`` PHY ports, with
``clk`` and the controller's ``rst_n``. While ``rst_n`` is low the model drops
the cycle it was tracking and any word not yet returned, and keeps every NAND
state.

A cycle opens in the clock where ``phy_phase_start`` is high and ``phy_phase``
is 0. It closes in its own last clock once every phase has run its profile
count, and otherwise (an idle cycle, or an epoch with no profile) in the clock
after its last one. The NAND event is delivered when the cycle closes. A
data-out or status word is driven ``LATENCY`` clocks after the cycle's last
clock. R/B# of each CE is updated every clock from its target.

A new busy time of a LUN that was ready reaches R/B# in a clock of the
``t_wb`` gap that the model picks for each busy start, from the first clock
after the cycle's last one up to the last clock of the gap (``t_wb`` clocks
after it), both included. The pick is ``$urandom_range`` under the test's seed
unless ``rb_drop_clock`` or the plusarg ``+RB_DROP_CLOCK=n`` fixes it, and each
one is printed with the channel, CE, LUN and the clock of the gap. A busy time
that starts while the LUN is already busy (61h to an erasing LUN, FFh to a
programming one) keeps R/B# low throughout. The LUN's busy time itself starts
at the cycle, so the busy-LUN rule and the status byte do not depend on the
pick. A sequencer that samples R/B# inside the gap of its own busy start
therefore sees ready in a share of the operations and sends its next command
to a busy LUN.

=============================  ======================================================
member                         use
=============================  ======================================================
``target[ce]``                 the NAND target behind each chip enable
``times``                      busy times shared by the channel's targets
``set_profile(epoch, p)``      profile used by cycles of that epoch; epochs 0 and 1
                               start with the reset profile, any other epoch must be
                               given before it appears on the bus
``set_times(t)``               share one ``pnf_nand_times`` object
``set_row_layout(pb, bb)``     ``page_bits`` and ``block_bits`` of every target
                               (8 and 12)
``total_errors()``             errors of the PHY model and of every target
``din_beats``, ``dout_beats``  data-in and data-out cycles seen
``data_clocks``                clocks spent in data-in or data-out cycles
``clear_counters()``           zero the three counters above
``rr_checked``                 ``t_rr`` gaps checked
``wb_checked``                 ``t_wb`` gaps checked
``rr_closest``                 smallest margin of a checked ``t_rr`` gap
``wb_closest``                 smallest margin of a checked ``t_wb`` gap
``trace``                      print every command cycle
``rb_drop_clock``              clock of the ``t_wb`` gap at which R/B# drops for a
                               new busy time, 0 (the default) for a seeded random
                               pick per busy start, larger than ``t_wb`` for the
                               last clock
``rb_drop_quiet``              leave out the line printed for each pick
``rb_drops``                   new busy times given a drop clock
``rb_drops_first``             of those, dropped in the first clock of the gap
``rb_drops_last``              of those, dropped in the last clock of the gap
=============================  ======================================================

The model checks the following in every cycle.

* Each phase ran exactly the count of the profile of the cycle's epoch, the
  phases came in order, and the cycle ended after the last nonzero phase.
* In every clock CE#, CLE, ALE, WE#, RE# and DQ_OE match the phase's vector,
  with exactly the cycle's CE low when ``VEC_CE`` is set. Idle cycles must show
  the CE-only vector.
* Type and epoch are constant inside a cycle, a command or address byte is
  constant, and ``phy_dq_out_valid`` comes only in a data-in cycle's first
  clock.
* Epochs of a command sequence. On each CE, every cycle from a command that
  opens a sequence up to the next such command carries one epoch. Confirm
  bytes (30h, 32h, 10h, 11h, D0h, D1h, E0h) continue a sequence.
* Gaps on one CE, counted in clocks between the two cycles: ``t_adl`` from the
  last address of 80h, 85h, EFh or D5h to the next data-in, ``t_whr`` from 70h,
  or the last address of 78h or 90h, to the next data-out or status read, and
  ``t_ccs`` from E0h to the next data-out or status read.
* ``t_wb`` from a cycle that starts a busy time of a LUN (30h, 32h, 10h, 11h,
  D0h, D1h, FFh, the last address of FAh, 61h or D2h, or a feature parameter
  beat) to the
  first 70h on the CE, 78h addressed to that LUN, or data-out of the CE with
  no command in between, measured to the first clock of the 70h or 78h
  command.
* ``t_rr`` from the clock in which the model's R/B# rises to the next
  data-out of the CE, when the last cycle on the CE before the rise started
  the busy time and no other cycle came on the CE in between. A data-out
  that follows a preamble or a status read is held to ``t_ccs`` or
  ``t_whr`` instead.

Every test prints the number of checked gaps of each kind and their smallest
margin over the channels when it ends, so a test that never met a gap shows
zero.

NAND target
-----------

A target is one CE with two LUNs that share R/B#. R/B# is low while either LUN
is busy and its busy time has reached the pin (``rb_low_from`` of the LUN, which
the PHY model sets). A LUN holds a sparse array (an associative array of blocks, each an
associative array of 4,608-beat pages), one page register per plane, its
feature registers, its busy timer and its status. A page that was never
programmed, or whose block was erased, reads as all FFh.

The row address follows the interface specification. The LUN is row bit
``page_bits + block_bits``, the plane is block bit 0, and columns are bytes
(``column_unit_bytes`` = 1). A column must fall on a 4-byte beat.

================  ==============  =========================================================
command           address cycles  action
================  ==============  =========================================================
00h ... 30h       5               array read into the page register, busy ``t_r``, data
                                  output selected on the LUN
00h ... 32h       5               plane queued for a two-plane read, busy ``t_plane``
80h ... 10h       5               page register cleared to FFh, data-in beats, program,
                                  busy ``t_prog``
80h ... 11h       5               plane queued for a two-plane program, busy ``t_plane``
85h               5               change write column, selects LUN and plane, keeps data
60h ... D0h       3               block erase, busy ``t_bers`` (D1h queues a plane)
60h ... 60h       3               plane queued for a two-plane erase, no busy time
06h ... E0h       5               change read column, selects LUN and plane for data-out
05h ... E0h       2               change read column on the selected LUN
90h               1               ID bytes (address 20h gives "ONFI")
70h               0               status of the last selected LUN
78h               3               selects the LUN and reads the status of the row's plane
FFh               0               target reset, both LUNs, busy ``t_rst``
FAh               3               LUN reset, busy ``t_rst``
EFh               1               set features on both LUNs, one data-in beat (P1 in bits
                                  7:0), busy ``t_feat``
D5h               2               LUN set features, first cycle the LUN in bit 0, second
                                  the feature address
61h               3               suspend of a program or erase (``suspend_cmd``)
D2h               3               resume (``resume_cmd``)
================  ==============  =========================================================

A program or erase changes the array when its busy time ends, so a reset in
mid-program leaves the old page. After a data-out command the LUN stays in
data output until 70h or 78h switch it to status output, and only 06h-E0h,
05h-E0h or a new read switch it back. Feature address 89h holds the read
offset used by the error injection. Feature values survive a reset.

Status
~~~~~~

The status byte follows the reference thesis ("Design and Implementation of
Flash Control for Solid-State Disks", section 2.1.4): bit 0 FAIL, bit 6 RDY,
bit 7 WP (1 = not protected, the live WP# pin). The suspended flag goes to bit
``suspend_bit`` (2, as the reset profile's ``susp_bit``). After a reset with
WP# high the status is C0h. FAIL is reported only while the LUN is ready, and
a new read, program or erase clears it. A program or erase sets it when its
busy time ends, so a suspended operation shows the suspended bit without FAIL. Each plane has its own FAIL. A status
read after 78h shows the FAIL of the addressed plane, and one after 70h shows
FAIL when either plane failed. A single-plane program or erase sets FAIL on both
planes, and a plane of a pair that failed leaves its page or block unchanged
while the other plane is written.

Suspend and resume
~~~~~~~~~~~~~~~~~~

A suspend command to a LUN busy with a program or erase saves the remaining
busy time, sets the suspended flag and makes the LUN busy for ``t_susp``. The
LUN then takes reads. A resume clears the flag and restarts the saved time plus
``t_resume``. A suspend that finds the LUN ready, or busy with anything else,
changes nothing. ``suspend_ready_at`` keeps the clock at which the last
suspend busy time ended, and ``read_started_at`` the clock of the last 00h that
reached the LUN.

Busy times
~~~~~~~~~~

``pnf_nand_times`` holds the busy times in clocks.

=================  =======  =====================================
field              default  busy after
=================  =======  =====================================
``t_r``            4,000    30h
``t_prog``         20,000   10h
``t_bers``         100,000  D0h
``t_rst``          1,000    FFh, FAh
``t_feat``         200      the EFh or D5h parameter beat
``t_susp``         1,000    suspend
``t_resume``       50       resume, added to the saved time
``t_plane``        100      32h, 11h, D1h
``t_protected``    20       a program or erase with WP# low
=================  =======  =====================================

Write protect and injection
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A program or erase with WP# low does not change the array, and it ends with
FAIL set and status bit 7 clear.

===================================  ==================================================
target function                      effect
===================================  ==================================================
``fail_program(lun, row)``           every program of that page ends with FAIL
``fail_erase(lun, row)``             every erase of that block ends with FAIL
``hang_next(lun, kind)``             the next busy time of that kind never ends, until a
                                     reset of the LUN (``KIND_READ``, ``KIND_PROGRAM``,
                                     ``KIND_ERASE``, ``KIND_RESET``, ``KIND_FEATURE`` and
                                     the others)
``set_errors(lun, row, spec)``       raw bit errors on every read of that page
``lun[l].default_errors``            the same for every page without its own spec
``write_page``, ``read_page``,       backdoor access to the array
``page_written``
===================================  ==================================================

A ``pnf_nand_error_spec`` gives the errors per slot. With offset o (feature
89h, bits 7:0, signed) and the right offset r, slot k gets
``min(base[k], floor_errors + step * |o - r|)`` flipped bits, or ``base[k]``
when that is not above ``floor_errors``. The defaults (``step`` 1,000) give
``base[k]`` errors at every wrong offset and ``floor_errors`` at the right one.
The flips are spread with a stride of 1,009 bits over the first ``span_bytes``
(1,026) bytes of the slot, so they are distinct and fall inside the codeword at
every t. They are the same on every read with the same offset.

A slot whose bit in ``exact`` is set flips exactly the bits listed in
``exact_bits[k]`` instead, at every offset. A bit is numbered as slot byte
times 8 plus the bit within the byte (bit 0 the least significant), and the
list may reach into the parity bytes, so that a test can place a pattern that
it has computed, such as another codeword with a few flips.

Soft bits model the threshold voltage of single cells for the multi-strobe
reads of soft recovery. Each one has a read offset, its distance, at which it
changes. A soft error reads wrong while the signed offset o is below its
distance and right from the distance on. A marginal bit reads right below its
distance and wrong from it on, so only the strobes at or past the distance
see it. A soft bit is numbered as a codeword bit of the slot, slot byte times 8
plus 7 minus the bit within the byte, which is the bit order of the LDPC code.
Soft flips are applied after every other kind of the spec, so a soft bit that
also lies in ``exact_bits`` or among the stride flips cancels that flip.

===============================================================  =================================================
spec function                                                    effect
===============================================================  =================================================
``add_soft_error(slot, bit, distance)``                          the bit reads wrong while o < distance
``add_soft_marginal(slot, bit, distance)``                       the bit reads wrong while o >= distance
``add_soft_random(slot, errors, marginals, min, max, seed)``     that many soft errors, then marginal bits, at
                                                                 distinct bits of the slot that are not soft yet,
                                                                 each with a distance drawn from min to max
                                                                 (both included) by the spec's xorshift on seed
``soft_flips(slot, offset, bits)``                               the soft bits that read wrong at that offset
===============================================================  =================================================

Giving a bit that is already soft replaces its distance and kind. The draws of
``add_soft_random`` are made when it is called, so every read of the page sees
the same bits. With a soft table whose center entry has P1 = 0 and whose
strobe k has P1 = k, a soft error of distance d (1 to ``SOFT_LEN``) is right in
every strobe from k = d on, so its strobe count is ``SOFT_LEN`` - d + 1, and
an error of distance above ``SOFT_LEN`` is wrong in every strobe and keeps a
count of 0. A marginal bit of distance d has the same count with a right sign,
and one of distance 0 or less reads wrong at the center and at every strobe.

With ``log_events`` set, a target appends a ``pnf_nand_event_t`` to
``events`` for every array confirm (30h, 10h, D0h and their multi-plane forms),
every FFh and FAh, and every parameter beat of EFh or D5h. A record holds the
clock, the command byte, the LUN (-1 when the command acts on both), the
feature address, the parameter or the row, and the epoch. The tests use it to
check the order of retry feature writes, resets and array operations on a CE.

Checks
~~~~~~

=====================  ===============================================================
counter                error
=====================  ===============================================================
``busy_errors``        a command other than 70h, 78h, FFh, FAh or suspend, or a
                       data cycle, reaching a LUN that is busy; a target command
                       (90h, EFh) while either LUN is busy
``epoch_errors``       a cycle of an operation that carries another epoch than the
                       command that started it on the LUN (06h-E0h, 85h, confirms,
                       data cycles and suspend against the read, program or erase
                       start, resume against the suspend)
``errors``             every error above, plus unknown commands, address or data
                       cycles no command waits for, data-out with no read, status
                       cycles without 70h or 78h, columns off a beat, and transfers
                       past the page end
=====================  ===============================================================

Status reads carry no epoch rule of their own, because a read-status operation
of a newer epoch may poll a LUN whose last operation came from an older one.
