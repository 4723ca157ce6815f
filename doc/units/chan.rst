PHY interface and page buffers
==============================

Each channel holds, beside its sequencer, one timing and PHY interface
(``pnf_phy_if``) and one pair of page buffers (``pnf_pbuf``). Both are
instantiated by ``pnf_chan``. Their assertions are in ``pnf_phy_if_chk`` and
``pnf_pbuf_chk``, bound to the units.

Timing and PHY interface
------------------------

``pnf_phy_if`` turns the sequencer's bus cycles into per-clock pins. The pin
behaviour is specified in the PHY interface timing section of the interface
specification, and this section covers the implementation.

The unit is a three-stage pipeline.

============  ===================================================================
stage         contents
============  ===================================================================
intake        looks up the cycle type's four phases in bank ``epoch[0]``, finds
              the last phase with a nonzero count and writes the entry into a
              two-entry queue
runner        holds the running entry, the phase index, the clocks left in the
              phase and a first-clock flag
pin register  decodes the runner's vector and CE into the pins
============  ===================================================================

The phases are copied into the queue entry at intake, so the runner never
indexes the profile and a cycle keeps the bank it was accepted with. Idle
cycles get one phase with the CE-only vector and a 16-bit count taken from
``idle_count``. A zero count at phase 0, or an idle count of zero, is raised to
one clock.

The runner pops the queue in the last clock of the running cycle, so the pins
carry one cycle after another with no gap. ``phy_seq_ready`` is high when the
queue has room and the unit is out of reset, and it never looks at
``seq_phy_valid``. A two-entry queue sustains one cycle per clock because the
pop and the push of a clock cancel. A cycle accepted into an empty unit drives
the pins three clocks later. ``phy_seq_idle`` is high when the queue, the
runner and the pin register are all empty.

Returned words (``phy_dq_in``) and R/B# (``phy_rb_n``) each pass through one
flop on their way to the sequencer. ``phy_wp_n`` is the registered inverse of
``cfg_wp``.

The longest path runs from the runner's count through the last-clock compare to
the queue's read pointer and the runner's load enable, about a 16-bit compare
and a 2:1 select of a 130-bit entry.

=============================  ===================================================
assertion                      rule
=============================  ===================================================
``a_cyc_held``                 a cycle not accepted is held unchanged
``a_closed_after_reset``       no cycle is accepted in the first clock after reset
``a_one_ce``                   at most one chip enable is low
``a_idle_pins``                CLE, ALE, WE#, RE# and DQ_OE are idle in idle cycles
``a_unqueued_pins``            every chip enable is high while the unit is idle
``a_din_strobe``               ``phy_dq_out_valid`` only in a data-in cycle's
                               first clock
``a_phase_moves_at_start``     ``phy_phase`` changes only with ``phy_phase_start``
``a_wp``                       ``phy_wp_n`` follows ``cfg_wp`` by one clock
``a_rdata_delay``,             returned words and R/B# reach the sequencer one
``a_rb_delay``                 clock after the pins
``a_no_unasked_word``          the PHY never returns more words than there were
                               data-out and status cycles
=============================  ===================================================

Page buffers
------------

``pnf_pbuf`` holds the channel's two page buffers, each 576 words of 256 bits in
its own one-port RAM (``pnf_ram_1p``, a macro in synthesis). Four word ports
share them: the sequencer (NAND side), the decoder pool, the encoder pool and
the data mover. The two buffers are arbitrated separately, so two ports can
each access a different buffer in the same clock.

The NAND side always wins its buffer and its ready is high in every clock
after the first clock out of reset. The other three ports share each buffer
round robin. A shared port is ready when it would win the arbitration: no
NAND request for its buffer, and no port of higher round-robin rank with a
valid request for the same buffer. The test uses the other ports' valids and
the port's own buffer field, never its own valid. After a grant on a buffer the
granted port moves to the lowest rank for that buffer.

A read accepted in clock t addresses the RAM in clock t, the RAM word is
registered in clock t+1, and ``rvalid`` with the word is presented in clock
t+2 (``PBUF_RD_LATENCY``). Reads of one port therefore return in order. A write
has no response. Every port is closed while ``rst_n`` is low and in the first
clock after it rises. The RAM contents are not reset.

At full rate the NAND side takes one word every eight clocks, so a shared port
waits at most a few clocks. The unit test measures a worst wait of 10 clocks
with all three shared ports busy on random traffic.

=============================  ===================================================
assertion                      rule
=============================  ===================================================
``a_seq_never_stalled``        the NAND side is ready whenever it is valid
``a_closed_after_reset``       no port is ready in the first clock after reset
``a_one_access_buf0``, ``1``   at most one accepted access per buffer per clock
``a_read_latency``             every accepted read returns ``rvalid`` two clocks
                               later
``a_no_stray_rvalid``          no ``rvalid`` without a read two clocks before
``a_req_stable``               a request not accepted is held unchanged
``a_addr_range``               addresses stay below 576
=============================  ===================================================

Tests
-----

Each unit test takes a build folder and prints its counts.

==========================  ===========================================================
test                        what it checks
==========================  ===========================================================
``dv/unit/pbuf/run.sh``     random traffic on all four ports against a reference
                            memory, exact read latency, NAND side never stalled,
                            reset in mid-traffic, exact round robin of three ports
                            on one buffer, worst wait of the shared ports
``dv/unit/phy_if/run.sh``   random cycles, random profiles changed during traffic,
                            every pin of every clock against an independent
                            expansion, no bubble while cycles wait, returned words
                            at random latency, R/B# and WP# flops, reset under
                            traffic, 2,000 one-clock data cycles in 2,000 clocks
``dv/unit/chan/run.sh``     ``pnf_chan`` with the PHY and NAND models: each basic
                            sequence and its address bytes, program and erase fail
                            status, both banks with different profiles, a scrambled
                            round trip, interleaved programs and reads on both LUNs
                            of a CE with reselection, a read while the CE mate
                            programs, a busy timeout of read, program, erase,
                            set features and reset, and multi-plane pairs on the
                            slow profile beside a streaming CE mate (a program pair
                            whose second plane fails, a read pair into both
                            buffers, a write-protected erase pair, a read pair that
                            times out with a data-out abort per half, a program
                            pair aborted by a target reset), all data compared, and
                            in ``tb_pnf_chan_perf`` the suspend-to-read latency, the
                            data bus busy fraction of sustained reads and the
                            program throughput with and without pairing (figures in
                            the sequencer document)
==========================  ===========================================================
