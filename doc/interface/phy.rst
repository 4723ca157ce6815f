PHY interface timing
--------------------

The controller drives each channel's NAND bus as a stream of bus cycles. A
cycle has one type (``pnf_cyc_type_e``) and runs up to four phases taken from
the timing profile of bank ``epoch[0]``, where ``epoch`` is the epoch of the
operation that owns the cycle. Every PHY output is a flop output that changes
only after the rising edge of ``clk``. Inputs are sampled on the rising edge.
Clock numbers below count rising edges.

Control vectors and phases
~~~~~~~~~~~~~~~~~~~~~~~~~~

A phase is a 6-bit control vector and an 8-bit count. The cycle runs phase 0
for ``count`` clocks, then phase 1, and so on. The cycle ends after the last
phase whose count is not zero, and a phase with a count of zero ends the list.
If phase 0 has a count of zero, the cycle lasts one clock with the vector of
phase 0.

=====  =============  ==============================================================
bit    name           pin while the bit is 1
=====  =============  ==============================================================
0      ``VEC_CE``     ``phy_ce_n`` of the cycle's CE is low (the others are high)
1      ``VEC_CLE``    ``phy_cle`` high
2      ``VEC_ALE``    ``phy_ale`` high
3      ``VEC_WE_N``   ``phy_we_n`` high
4      ``VEC_RE_N``   ``phy_re_n`` high
5      ``VEC_DQ_OE``  ``phy_dq_oe`` high (the controller drives DQ)
=====  =============  ==============================================================

When ``VEC_CE`` is 0, every chip enable is high in that phase.

Signals in each clock
~~~~~~~~~~~~~~~~~~~~~

In every clock of a cycle the outputs carry the following.

======================  ===================================================================
signal                  value
======================  ===================================================================
``phy_ce_n``            from ``VEC_CE`` and the cycle's CE
``phy_cle`` ...         from the phase's vector, as in the table above
``phy_dq_oe``
``phy_cyc_type``        the cycle's type, for every clock of the cycle
``phy_epoch``           the cycle's epoch, for every clock of the cycle
``phy_phase``           index of the running phase (0 to 3)
``phy_phase_start``     high in the first clock of every phase
``phy_dq_out``          ``CYC_CMD`` and ``CYC_ADDR``: the command or address byte in bits 7:0
                        and zero above, in every clock. ``CYC_DIN``: the data beat, in every
                        clock. Other types: zero.
``phy_dq_out_valid``    high in the first clock of each ``CYC_DIN`` cycle, low otherwise
``phy_wp_n``            inverse of the configured write protect, one flop behind it
======================  ===================================================================

A new cycle therefore starts in the clock where ``phy_phase_start`` is high and
``phy_phase`` is 0. Cycles follow each other without a gap while the sequencer
keeps the queue filled, so with a one-clock data cycle (the reset profile) one
data beat moves in every clock. A cycle that the PHY interface accepts when it
is empty reaches the pins three clocks later.

Idle cycles and the unqueued state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A ``CYC_IDLE`` cycle lasts ``idle_count`` clocks (one clock if the count is 0).
Only the chip enable of its CE is low, CLE and ALE are low, WE# and RE# are
high, ``phy_dq_oe`` is low and ``phy_dq_out`` is zero. ``phy_cyc_type`` is
``CYC_IDLE``, ``phy_phase`` is 0 and ``phy_phase_start`` is high in its first
clock. The sequencer places the profile's ``t_wb``, ``t_whr``, ``t_adl``,
``t_ccs`` and ``t_rr`` gaps as idle cycles.

When no cycle is queued or running, every chip enable is high, CLE and ALE are
low, WE# and RE# are high, ``phy_dq_oe`` and ``phy_dq_out_valid`` are low,
``phy_cyc_type`` is ``CYC_IDLE``, ``phy_phase`` is 0, ``phy_phase_start`` is
low and ``phy_epoch`` keeps the epoch of the last cycle. The same holds while
``rst_n`` is low and in the first clock after it rises. ``phy_wp_n`` is low
during reset.

Returned words
~~~~~~~~~~~~~~

For every ``CYC_DOUT`` and every ``CYC_STAT`` cycle the PHY returns exactly one
32-bit word on ``phy_dq_in``, with ``phy_dq_in_valid`` high for one clock, in
cycle order. The word may come at any fixed or varying latency of at least one
clock after the cycle's last clock, and the testbench PHY uses four. A word
with no cycle to answer is an error. The PHY must be reset together with the
block, and it returns no word for a cycle sent before ``rst_n`` fell.

============================  ==========================================================
cycle                         word
============================  ==========================================================
data-out of a page            four consecutive page bytes, the lowest column in bits 7:0
data-out after 90h            four consecutive ID bytes, the first in bits 7:0
data-out after 70h or 78h     the status byte in every byte lane
status read (``CYC_STAT``)    the status byte in bits 7:0 (the testbench PHY copies it to
                              every lane)
============================  ==========================================================

The PHY interface passes each word to the sequencer one clock after it arrives.

Ready/busy
~~~~~~~~~~

``phy_rb_n`` has one bit per CE, low while any LUN of that CE is busy. The PHY
interface samples it every clock through one flop, so the sequencer sees a
change one clock after the pin. The PHY must present R/B# as a synchronous
input.

A part may drop R/B# in any clock from the first after the last clock of a
cycle that starts a busy time up to ``t_wb`` clocks after it. The sequencer
therefore takes R/B# as the state of an operation only from pin levels of
clocks after that operation's ``t_wb`` gap, and a level seen inside the gap
is never used for it.

A high level shows that every busy time whose gap has passed has
ended. A LUN that waits for its own busy time can take its ready from R/B#
while the other LUN of the CE has just started a busy time that is still inside
its ``t_wb`` gap and not yet on the pin. Whether such a ready comes from R/B#
or from a 78h poll is free.

Reset profile
~~~~~~~~~~~~~

Both banks hold this profile after reset (vector bits written
``dq_oe re_n we_n ale cle ce``).

==============  ========================  ========================
cycle type      phase 0                   phase 1
==============  ========================  ========================
``CYC_CMD``     ``110011`` for 4 clocks   ``111011`` for 3 clocks
``CYC_ADDR``    ``110101`` for 4 clocks   ``111101`` for 3 clocks
``CYC_DIN``     ``111001`` for 1 clock    none
``CYC_DOUT``    ``001001`` for 1 clock    none
``CYC_STAT``    ``001001`` for 4 clocks   ``011001`` for 3 clocks
==============  ========================  ========================

A command or address byte is latched by the NAND on the rising edge of WE#,
which the reset profile places at the start of phase 1. A data-in beat is taken
in the clock of ``phy_dq_out_valid``, and a data-out beat is requested by the
clock of RE# low.
