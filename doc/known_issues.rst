Known issues
============

Each entry names a missing feature, a missed or unmeasured target, a failing
test or a known weakness, with its reason.

Failing and unproven tests
--------------------------

Tests listed in ``dv/known_issues.txt`` run in every ``make test`` and are
reported, but do not fail it. Each new top-level test stays listed until it
has passed on the present tree. Three LDPC tests are listed, each for a
missed throughput target of the LDPC plan (see "Missed targets"):
``ldpc_throughput`` and ``ldpc_erased_load`` of the ring build and
``stream_ldpc_throughput`` of the stream build. The last also expects every
slot of 36 errors to decode, while the hard iteration limit of 10 lets a few
fail, so its expectation needs the same open outcome that the ring tests
allow. Every decoder job of the three tests matches the bit-exact model.
``lun_failed`` and ``erase_block_read`` were taken off the list once they had
passed on the merged tree.

Gate-level checks
-----------------

``make gls`` (outside CI) runs the checks below, which are described in the
section "Gate-level checks" of "Synthesis and timing".

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - check
     - state
   * - reset check at reduced size
     - The ring build's decoder pool (four decoders, 1.3 million cells)
       passed 11 GB in the Icarus compile before it was stopped, and the
       ring build's ``pnf_sched`` (about 420,000 cells) would pass the 3.8 GB
       limit, judging by 3.3 GB at 299,050 cells. The ring build's
       ``pnf_cfg`` at full size (451,365 cells, 65,536 of its 81,500
       flip-flops in the sixteen soft tables of 4,096 bits, which stay
       flip-flop arrays) ran out of the 3.8 GB limit in the Icarus compile.
       The scheduler therefore runs at the stream build's size (four
       channels of four CEs), the ring build's ``pnf_cfg`` at four channels
       of eight CEs (225,971 cells, passed at commit 8a602bf) and the
       BCH decoder pool with one decoder. The LDPC decoder pool also runs
       with one decoder, because a single decoder has 622,099 cells, and
       its Icarus runs get 10 GB of address space, because at 3.8 GB the
       ring build's compile failed with an allocation error. Logic that
       exists only at the full sizes is not checked.
   * - reset check of the LDPC units
     - ``pnf_ldpc_soft`` and ``pnf_dec_port_arb`` (at commit 8cf3471) and
       ``pnf_ldpc_dec_pool`` with one decoder (at commit 624d31d) pass in
       both builds. The BCH decoder pools were last checked on a tree from
       before the LDPC work.
   * - top-level tests with netlists
     - Every unit of the stream build has been a netlist in passing
       top-level runs: ``pnf_sched`` in seven stream tests
       (``stream_sched``), the BCH decoder pool, with one decoder in place
       of two at the stream build's ports, in ``stream_retry_swap`` and
       ``stream_all_features`` (``stream_dec``), and, at commit 310e338,
       the soft store and the decoder port arbiter in ``stream_soft``
       (``stream_soft``) and the LDPC decoder pool with one decoder in
       ``stream_ldpc_main_path`` (``stream_ldpc``). Logic that exists only
       with two or more decoders is not covered by a netlist run, and the
       LDPC decoder netlist has not decoded a soft job. In the
       ring build ``pnf_ring_if``, ``pnf_rrm``, ``pnf_cmpl``, ``pnf_fe``,
       ``pnf_axi_master`` and ``pnf_bch_enc_pool`` have been netlists in
       passing runs; the ring build's ``pnf_cfg``, ``pnf_sched``,
       ``pnf_chan`` and ``pnf_dmover`` only at the stream build's size, as
       the two builds share their RTL. Since the LDPC work only ``ring_enc``,
       (the encoder pool with its LDPC encoders in ``smoke``, ``main_path``
       and ``ldpc_main_path``), ``smoke`` of ``ring_host`` (at commit
       8a602bf), ``stream_sched`` and ``stream_main`` on the present RTL, and
       ``stream_soft`` and ``stream_ldpc`` at commit 310e338, before the
       LDPC pool's ready fix, have been made. The other five tests of
       ``ring_host`` and the ``stream_dec`` run are from a tree before that
       work. The ring build's decoder pools (four decoders each) have not
       been netlists in a top-level run. The bound
       checkers of a unit that is a netlist, and those bound into modules
       inside it, are left out of every such run.

Features not built
------------------

Every feature of the feature list in the README is built and exercised by a
top-level test. Of the LDPC work, the code, the encoders, the hard-decision
decoder pool, soft-decision recovery from multi-strobe reads (the soft store,
the soft loop, its registers and the soft decode jobs) and their integration
are built in both builds, and the closure runs of release 1.1 have been made,
with the misses listed below. The sign-off runs below are not finished.

Sign-off runs not finished
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - state
   * - formal proof of the scheduler's progress
     - ``make formal`` proves on the whole scheduler, at one channel of one
       CE with four tags, that a command goes to the sequencer once and only
       after its commit, that a tag retires once and within five clocks of
       its end, and the pick bound, all with no bound, but in an environment
       that sends no suspension, pair, retry step, die reset or timeout. The
       liveness property (a commit on an eligible head's LUN within 42 quiet
       clocks) is proved with no bound in the same environment by
       k-induction at k = 17, as a bound of 16 clocks, by ``make formal``.
       With the invariants of the pick task assumed it took 87 s of
       CPU time and 279 s of wall-clock time on a loaded machine, and 740 s
       and 2,273 s with them asserted. Quiet clocks no longer include those in
       which a staged program of the channel waits for its data, or the
       completion unit is not ready, in the proof and in
       ``pnf_sched_progress_chk`` alike. A bounded check of the property as
       first written found a read past the bypass limit that waited, with no
       input, for a program that could
       not stage while another program waited for its data (a wait of 16
       clocks at clock 26, and it never ends without the staged notice), and
       k-induction found a read that waited for a marked staged program to
       be dropped while the completion unit held back. Both waits follow the
       specification and are set by the neighbours. The widened environment
       adds suspension, pairs, busy timeouts, die resets, failed LUNs, retry
       steps and restores, and is checked by ``make formal`` only to a depth
       of 20 clocks, for the dispatch properties, for retiring once and
       within five clocks and for the pick bound. The first restore ends at
       clock 22, so ``make formal-long`` runs the same check to 25 clocks,
       which passed in 3,063 s of wall-clock time on a loaded machine, close
       to the hour that ``dv/formal/run.sh`` gives a task. The harness's
       recovery manager never sends a retry request ahead of the data-out
       event it answers, and the liveness property is not checked there. The
       whole ``make formal``, with the liveness proof and the widened check
       with retry steps, passed all 12 tasks in a ``.ci/run`` in 2,530 s of
       wall-clock time and 1,675 s of CPU time with two jobs beside the other
       CI steps, and in 1,411 s of wall-clock time in a ``.ci/run`` on an
       idle machine. An earlier run beside two layouts
       at a load average near 30 had stopped ``sched_whole dispatch`` at a
       30-minute limit, so each task has an hour and the dispatch proof
       starts first. A later ``.ci/run`` reached that hour on the same task,
       because the anytime schedule that SymbiYosys gives pdr made its run
       time vary from 75 s to past an hour. Both pdr tasks now run
       without it, and three runs of the dispatch proof took 397 s to 434 s
       of pdr time.
   * - elaboration of the LDPC decoder
     - ``make elab`` reads ``pnf_ldpc_dec_pool`` with the decoder core
       (``pnf_ldpc_dec``) as a black box, and the tops with the pool as one.
       Read whole, the ring build's pool of four decoders grew past 21 GB in
       Yosys and was stopped by the machine's memory limit, and one decoder
       alone ran out of 9 GB in the ``check`` pass. The decoder core is
       therefore not checked by ``make elab`` for latches, loops and undriven
       nets.
   * - layout (``make pnr``)
     - Partly run. With the present constraints, which count every port delay
       from the clock at one flip-flop of the unit, 24 of the 27 entries of
       ``syn/pnr/units.txt`` have passed, each on the present RTL.
       ``pnf_cfg_ch1`` is laid out with its two soft tables as register-file
       macros (``syn/pnr/pnf_cfg_ch1.mk``); with them in flip-flops it had
       58,156 cells, past the 40,000 at which a unit is laid out whole. The
       encoder pool is laid out at one channel and ``T_LIMIT=8``
       (``pnf_bch_enc_pool_ch1_t8``), because with its LDPC encoder it is past
       40,000 cells at ``T_LIMIT=32``. ``pnf_chan`` holds no logic of its own and is laid out as
       its sequencer at two CEs (``pnf_seq_ce2``), its PHY interface and its
       page buffers (``pnf_pbuf``, with the six RAM macros). ``pnf_pbuf``
       passed global routing, but all three of its detailed routings were
       stopped by the out-of-memory handler beside other builds (the first at
       12.8 GB, the third at 14.2 GB) or ended with the process that ran it,
       each after a second iteration that left 699 violations. It is a miss,
       and its best figure is that after global routing, with estimated
       parasitics at the slow corner: setup +874 ps and hold +20.4 ps. The
       LDPC decoder is laid out as the parts of its slot path (reader, input
       stages, fill and write-back). Its core (about 550,000 cells) and its
       store of channel values (21 RAMs) are not laid out at any size. The
       write-back (``pnf_ldpc_dec_wb``) passed global routing at 40% and 25%
       utilization, but neither detailed routing was run to its end (2,812
       violations after three iterations in the first). The soft store
       (``pnf_ldpc_soft``, nine RAM macros) was routed with no violation and
       setup slack of +879 ps, but its hold slack at the fast corner is
       -27.7 ps at macro inputs, where the clock arrives late through long
       wires, and the two runs with a hold margin did not end. Both are
       misses. The ring and stream tops are not laid out at any size. The figures are in
       "Synthesis and timing".

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - state
   * - LDPC decoder time per slot at the design load
     - The plan asks for at most 144 clocks per slot on average with 36
       errors per slot. One decoder at its default of seven circulants per
       clock takes 35 clocks per iteration, about 234 clocks per slot at the
       mean of 6.69 iterations, because each layer costs at least the four
       clocks of its turn-around (section "Decoder" of "LDPC code and
       decoder"). The 27 circulants per clock of the throughput sizing were
       not built, since they would not shorten the iteration of this
       pipeline.
   * - sustained LDPC reads at the design load
     - The plan asks for every data bus at least 90% busy and a release tail
       under 1,000 clocks. With 36 random errors in every slot the lowest
       channel reached 59.7% with a largest tail of 4,657 clocks in the ring
       build (``ldpc_throughput``), 62.2% and 4,112 clocks on the seven
       channels beside an erased-page read (``ldpc_erased_load``), and 59.5%
       in the stream build (``stream_ldpc_throughput``), because four
       decoders at about 234 clocks per slot carry about 158 bits per clock
       against the 230 needed. A hard magnitude of 7 takes the mean to 4.58
       iterations (section "Throughput sizing" of "LDPC code and decoder"),
       which would bring the decoders near 230 bits per clock, but the
       reset value stays at the magnitude that sized the pool, and this was
       not run at the top level.
   * - ``.ci/run`` time
     - The aim is half an hour and the limit 45 minutes on an eight-core
       machine. The last run took 4,484 s of wall-clock time and 26,979 s of
       CPU time, of which the chip step took 2,740 s after a ring chip build
       of 1,703 s, on a machine that also ran test builds at low priority.
       The idle LDPC decoders, which Verilator evaluates every clock, are
       the main cost of the chip tests.
   * - LDPC decoder size
     - The plan expects about 300,000 cells for one decoder and about 4.3
       million for the ring build. At seven circulants per clock one decoder
       synthesizes to 622,099 cells, so the four decoders hold 2.49 million
       cells and ``make synth`` gives 5.91 million for the ring build
       (section "Ring build" of "Synthesis and timing").
   * - LDPC decoder synthesis at 27 circulants per clock
     - Not run. Yosys passed 10 GB in its first steps and was stopped on the
       shared machine. Only the default of seven circulants per clock is
       synthesized and tested.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
   * - reset descriptor swept after a withdraw
     - A read that waits for the soft store is withdrawn when a die reset
       becomes pending on its CE. If an abort or offline then sweeps the
       reset descriptor after the withdrawn step has been loaded, the read
       still ends ABORTED_BY_RESET although no reset runs (section "Soft
       recovery" of the scheduler document). No test reaches this order.
   * - recovery context after an aborted soft loop
     - ``pnf_rrm`` has no abort input. A soft loop whose read was stopped by
       a reset or a timeout leaves its context marked, and the mark is
       cleared by the buffer's next first-pass page result, which the data
       mover counts as pass 0. The store itself is released at the buffer's
       release. This relies on the data mover's pass count and is checked
       only by the unit benches of the two units.
   * - soft tables in flip-flops
     - Each channel's soft tables (``SOFT[lun][k]``, one of 128 x 32 bits
       per bank) are ``pnf_ram_1r1w`` arrays of exactly 4,096 bits, and
       ``make synth`` and the gate-level checks make macros only of larger
       arrays, so there the tables are built from flip-flops (65,536 in the
       ring build). They took the configuration bank from about 96,000 to
       about 443,000 cells in the ring build (section "Configuration bank" of
       "Synthesis and timing"). Only the layout of ``pnf_cfg_ch1`` takes them
       as macros, through ``PNF_RAM_MACRO_BITS``; a chip would need a memory
       of this size for them.
   * - small LDPC hard magnitudes
     - A hard magnitude of 0 is taken as 1 by the decoder, because with zero
       LLRs the all-zero word would pass every check and overwrite the slot.
       The decoder rounds every check message down after scaling by 3/4, so
       with a magnitude of 1 all check messages are 0 and a hard job decodes
       only a slot that is already a codeword. Magnitudes 2 and 3 decode far fewer slots than 4
       (section "Throughput sizing" of "LDPC code and decoder"). The banked
       hard magnitude can still be set to any of them.
   * - LDPC units repeat BCH code
     - The LDPC pool's routing of decoder clients to the channels' page-buffer
       ports and read returns repeats about 60 lines of the BCH decoder
       pool, and the LDPC encoder's page-buffer read and write sequence
       repeats about 60 lines of the BCH encoder core. One shared client
       router and one shared slot sequencer would serve both codes.
       The soft store's combine engine keeps its own page-buffer read queue
       (credits, pointers and count), about 25 lines in the form of the
       decoder's slot reader ``pnf_ldpc_dec_rd``.
   * - port timing monitor in two testbenches
     - ``tb_top`` and ``tb_stream_top`` each keep their own copy of the
       monitor that counts top outputs changing away from the rising edge
       (about 20 lines). One shared module would serve both.
   * - shared decode event stage
     - The data mover takes one sequencer event per clock for all channels and
       queues landed slots in a BCH and an LDPC FIFO of 16 entries each. When
       the FIFO of one code is full, the event at the head waits, and events
       of every channel wait behind it, so a backlog of LDPC recovery jobs
       (an erased page read through a whole retry table) can also hold up
       BCH slots of other channels. Inside the LDPC pool a full recovery
       queue of 16 entries likewise holds back the first-pass jobs behind it
       in the data mover's FIFO. No test measures this case yet.
   * - RTL layout check
     - ``make lint`` runs ``verible-verilog-format`` with every alignment
       flag set to ``preserve``, so the spacing inside groups of
       declarations, ports and assignments stays as written and is not
       checked. Every other part of the layout is the formatter's.
   * - stream read-ID bound
     - The limit of four open reads per buffer keeps the head page from
       waiting for a read ID. It matters only when more than six programs
       fetch data at once, which program pairs make possible (two staged
       programs on each of the four channels). The limit has been exercised
       only by the unit bench's model of the data mover.
   * - epoch of a status poll
     - The PHY model starts a new command sequence at every 78h, and the NAND
       model does not tie a status read to an operation, so a 78h poll of an
       operation's busy wait that carried another epoch would not be caught.
       The pins alone cannot tie a 78h to an operation, because READ_STATUS
       sends the same 78h without waiting for ready and a status read may
       reach a busy LUN, so its epoch can differ from that of the operation
       on the LUN. Idle cycles (the profile's gaps)
       are not checked for their epoch either.
   * - retry length in the reference model
     - The reference model keeps the retry length of each bank only when a
       test loads it through the recovery environment, which tracks the bank
       that new reads use. A test that writes ``RETRY_LEN`` itself sets one
       length for the channel, not tied to an epoch. ``commit_tables`` does
       so, and therefore sets the expected status and retry steps of the
       reads on either side of its retry-table commit itself.
   * - suspend latency bound
     - The 600-clock figure is measured on random channel-level and
       top-level cases, not proved.
   * - suspend that finds its operation finished, at the top level
     - ``suspend_sweep`` ends an erase or program at swept clocks around a
       read's arrival, and its rounds with no suspend cycle are counted from
       the pins alone. Whether the scheduler had committed a suspend in such
       a round is inferred from the 22 to 25 clocks between the arrival and a
       61h on the channels where R/B# tells, not observed. The ``sched``
       and ``seq`` suites check the suspend that sends no cycle directly.
   * - suspend against events still in the scheduler's input stage
     - The scheduler stops committing a suspend once the operation's terminal
       event, or that of either half of a pair, has reached the LUN. An event
       spends two clocks in the input register and the event stage before
       that, so a suspend can still be committed in those clocks. The
       sequencer then answers it with ``EVT_NOT_SUSPENDED`` and no bus
       cycle, so the LUN and the buffer are released, but the read waits for
       the suspend's turn in the channel's op register. Looking into the
       input stage from the commit was left out because the commit is the
       scheduler's failing timing path.
   * - tag of an owed restore
     - The read retires at its final record while its restore may still be
       owed or running with the read's tag, so intake can give the tag to a
       new command meanwhile. The scheduler tells the restore's events apart
       by their entry point, and the completion unit, the data mover and
       ``pnf_rrm`` ignore ``EP_RETRY_RESTORE`` events. A checker that follows
       a command into the sequencer's ops and events by its tag must leave
       ``EP_RETRY_RESTORE`` aside.
   * - read chained behind a read of the same suspension
     - A read that becomes a chain head only when the read before it on the
       same block is final loses the race against the resume, which is
       dispatched when no read can be picked. ``suspend_chain`` (``top``
       suite, seed 20) passed with every such read in the next suspension,
       so a chain of reads to one block gets one read per suspension
       whatever ``READS_PER_SUSPEND`` allows, and once the suspend limit is
       reached the rest of the chain waits for the end of the operation
       (four reads of one block, limit 3 and two reads per suspension, gave
       suspensions 1, 2, 3 and then the end of the erase). The
       specification allows this, because it resumes the operation when no
       read may go. A chained read joined the running suspension only when a
       read of another block kept it open.
   * - busy timeout during polls
     - A poll already running when the timer expires finishes first, so the
       timeout can be late by one poll interval and one poll segment.
       ``timeout_poll`` checks that bound with a 200-clock poll interval at
       four points of the interval. The die reset's FFh came 139 to 169
       clocks after the timeout with polls running and 60 clocks with R/B#.
       The test allows the reset 64 clocks for its dispatch, a figure that
       the specification does not give.
   * - miscorrection at the top level
     - The error bits of the NAND model have never given ``ecc_levels`` a
       slot that galois decodes past t to another codeword. Every one of its
       81 slots with t + 1 to t + 8 errors failed in galois and in the
       decoder, so its own reading of galois's flips has not run.
       ``ecc_miscorrect`` runs the same comparison on 18 slots at t = 8, 40
       and 72 that galois decodes to another codeword, with patterns that
       galois builds, and the ``bch_dec`` suite compares the decoder's slot
       with galois's in its sampled cases of t + 1 to t + 8 errors at every
       level.
   * - descriptor fetch rate
     - One submission burst is in flight at a time, so descriptors are fetched
       at up to four per host-memory round trip, about 12 per 1,000 clocks at
       300 clocks of read latency. Sustained reads on eight channels need
       about 1.6 per 1,000 clocks, and ``throughput_latency`` (``top`` suite)
       keeps every channel 93.5% busy at that latency, but commands
       shorter than a page read (status, ID, feature) would be limited by the
       fetch before the channels.
   * - runs of ``make test-long`` and ``make planted``
     - ``make test-long`` ran on the tree of release 1.0 except
       ``bch_dec_long`` (the decoder's long mode), which compiles with four
       jobs beside nine galois processes and was later run alone
       (``scripts/run_suites.py --list dv/suites_long.txt --only
       bch_dec_long``) and passed. Every other
       test passed except ``random`` at seeds 8 and 11, whose tag-wrap phase
       did not mask the FAIL bit of the status byte. With that bit masked,
       seeds 1 to 12 pass on the tree with the LDPC hard-decision units,
       before the soft recovery work. The figures are in the README. The results of ``make planted`` are in the
       section "Planted test bugs" of the verification plan. Of its 26 rows,
       19 ran in the first pass, 18 of them caught and ``epoch_per_channel``
       missed. Since then ``retry_entry``, ``tag_return``,
       ``suspend_limit``, ``epoch_flip``, ``galois_decision`` and
       ``commit_profile`` were caught, and ``epoch_per_channel`` was caught
       by the busy-timeout check added to ``commit``. ``block_hazard`` has
       not run since, for time, because each row builds a whole chip
       on a loaded machine.
   * - simulation cost
     - The ring chip runs at about 800 clocks per CPU second in its
       coverage build with traffic on every channel (``main_path``,
       ``soft_recover`` and ``throughput``). The four LDPC decoders are
       evaluated every clock, idle or not, and took 39% of the CPU time of a
       ``main_path`` run, which decodes no LDPC page. A top-level test of
       150,000 to 180,000 clocks takes about three CPU minutes, so long runs
       are kept in ``make test-long``.
   * - what line coverage counts
     - Verilator puts line points only in procedural code of modules, so
       continuous assignments and the functions of packages (``pnf_pkg``,
       ``pnf_seq_pkg``, ``pnf_bch_gf_pkg`` and others) are not measured, and
       no toggle coverage is taken. The report lists the RTL files that have
       no point. A line
       counts as covered when any instance in any suite reaches it, so a
       line reached in a unit bench only counts although the chip never
       reaches it.
   * - CI time
     - ``make elab`` elaborates each unit alone and the top with the units as
       black boxes, because a flat elaboration of the chip ran past 30
       minutes. Loops that cross units are found by Verilator's lint of the
       whole chip.
   * - port timing in layout
     - The port delays of a layout are counted from the clock at one
       flip-flop of the unit, which assumes that the neighbouring unit's
       flip-flop sees the clock edge at the same time. The skew between the
       units' trees in a chip is not modelled, and the 50 ps minimum input
       delay is the only margin for it on hold.
   * - macro timing at the fast corner
     - The platform gives ``fakeregfile_128x64``, ``fakeram7_256x256`` and
       ``fakeram7_256x32`` one liberty view each, which ``make pnr`` uses at
       both corners, so hold at the fast corner is not checked against fast
       macro timing.
