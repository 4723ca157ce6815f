Synthesis and timing
====================

Every unit is synthesized with Yosys, its ``read_slang`` front end and ABC
onto the ASAP7 RVT standard cells at the slow corner (SS, 0.63 V, 100 C), and
timed with OpenSTA at the core clock of 3,125 ps (320 MHz). The timing is taken
before placement, with an ideal clock and no wire load, so every slack given
here is an upper bound for layout.

Flow
----

``syn/syn_unit.sh TOP FILE...`` synthesizes one module and its submodules.
A file that ends in ``.f`` is read as a file list with paths from the
repository root, so ``syn/syn_unit.sh pnf_chan rtl/pnf_ring.f`` synthesizes one
channel. The script runs ``syn/synth.tcl`` in Yosys and ``syn/sta.tcl`` in
OpenSTA, both with the constraints of ``syn/pnf.sdc``. It is controlled by
these environment variables:

================  ==========================================  =====================
variable          meaning                                     default
================  ==========================================  =====================
``SYN_DIR``       build folder                                ``build/syn_unit/TOP``
``CLOCK_PS``      clock period in ps                          3125
``SYN_PARAMS``    parameter overrides of the top module
                  (``NAME=VALUE``, separated by spaces)
``SYN_BLACKBOX``  modules read as black boxes
``SYN_NETLISTS``  netlists of those modules from earlier
                  runs, timed together with this one
``SYN_ABC_FAST``  1 maps with the shorter ABC script          0
================  ==========================================  =====================

The design is read with its hierarchy kept. Every instance of ``pnf_ram_1p``
or ``pnf_ram_1r1w`` that holds more than 4,096 bits is turned into a black-box
macro named after its shape (``pnf_ram_1p_576x256``), and the smaller arrays
are built from flip-flops. The design is then flattened, its flip-flops are
mapped with ``dfflibmap`` and its logic with ``abc -D 3125``. Adders use the
Kogge-Stone carry tree of the flow. The macros are timed with the figures of
the platform's ``fakeram7`` macros (218 ps from clock to read data, 50 ps setup
and 50 ps hold on every input) until each RAM has a macro of its own, and
their area is not counted.

The build folder receives the netlist (``TOP.v``), the cell statistics
(``stat.txt``), the list of macros (``blackboxes.txt``), a summary
(``summary.txt``), the worst path of each path group in full
(``worst_path.txt``) and one line for each failing endpoint
(``failing.txt``).

``syn/syn_top.sh BUILD [FILELIST] [MODULE]`` synthesizes a module from its
parts and times them together. ``make synth`` (or ``make synth-ring``) runs
it on the ring build (``pnf_ring_top``) in ``build/synth/ring``, and
``make synth-stream`` on the stream build (``pnf_stream_top``) in
``build/synth/stream``. The flat design holds more than two million cells,
which is too large for one Yosys run, so every unit is synthesized on its
own, then the top with the units as black boxes, and the top netlist is timed
together with every unit netlist. For the stream build every unit is
synthesized with the parameters that the stream top gives it (four channels,
four CEs, two decoders, ``HOST_STREAM`` set in the data mover), read from the
``STREAM_*`` constants of ``pnf_pkg``. ``pnf_sched`` is built the same way one level down:
its entry table (``pnf_sched_table``), LUN state (``pnf_sched_lun``), channel
issue (``pnf_sched_chan``), pick pipeline (``pnf_sched_pick``) and event stage
(``pnf_sched_event``) are synthesized on their own and the scheduler with
them as black boxes. Its commit and retire stages (``pnf_sched_commit`` and
``pnf_sched_retire``) are synthesized inside ``pnf_sched``. A module that is
instantiated several times, such as ``pnf_chan``, ``pnf_bch_dec`` and ``pnf_sched_lun``, is synthesized once and
its netlist serves every instance. In the stream build half of the
scheduler's LUN slots are disabled, so ``pnf_sched_lun`` is synthesized
inside ``pnf_sched`` there, where the disabled slots are removed. Cell counts and areas are summed over the
instances, and the instance counts are read from the parent's netlist.
The entry table is mapped with a shorter ABC script (``SYN_ABC_FAST=1``),
which leaves out fraiging, sequential sweeping, retiming and choice
computation, because the default script had not finished it after an hour of
wall-clock time on a loaded machine. Its cell count and slack can therefore be
worse than the default mapping would give.

``syn/syn_top.sh`` is controlled by these environment variables:

=================  ====================================================  =======
variable           meaning                                               default
=================  ====================================================  =======
``SYN_JOBS``       modules synthesized at once                           1
``SYN_TIMEOUT``    wall-clock limit of one module, in seconds            5400
``SYN_REUSE``      set to 1 to keep every module that already has a      0
                   timed result in ``BUILD``
=================  ====================================================  =======

The build folder receives one folder per module, as written by
``syn/syn_unit.sh``, and ``total.txt``, which gives each module's instance
count, cells, flip-flops and area including its parts, and its own worst
setup and hold slack.

Constraints
-----------

``syn/pnf.sdc`` is written for every unit and for the top. The clock port is
``clk`` and the reset port ``rst_n`` in each of them.

======================  =====================================================
constraint              value
======================  =====================================================
clock ``clk``           3,125 ps, or ``CLOCK_PS``
input delay, max        30% of the period (938 ps)
input delay, min        50 ps
output delay, max       30% of the period (938 ps)
output delay, min       0 ps
input drive             ``BUFx2_ASAP7_75t_R``
output load             4 fF
``rst_n``               false path
======================  =====================================================

The port delays are a budget for unit boundaries. A path that runs from an
input straight to an output of a unit is given 40% of the period, which is
stricter than the real budget when either end is a flip-flop of the
neighbouring unit. ``rst_n`` is asynchronous and is released synchronously to
``clk`` outside the block. Before placement its net has no buffer tree, so its
recovery and removal checks are left to layout.

Results
-------

The table gives the units of the ring build at its default parameters (eight
channels of eight CEs, four BCH and four LDPC decoders, two encoder slots), as
synthesized by ``make synth`` at commit 4741111. Since then only the intake
ready of the LDPC decoder pool, which lies in the top level, has changed (see
"Gate-level checks"), so the unit rows hold for the present RTL. Cells and
area count standard cells only. The reg-to-reg column is the worst slack
between two flip-flops or macros of the unit, and the worst-slack column
covers the path groups reg2reg, in2reg, reg2out and in2out, so the port budget
enters it. The five ``pnf_sched_*`` rows are parts of ``pnf_sched``, whose row
sums them over their instances (one table, 128 LUNs, eight channels, one pick
pipeline and one event stage) with its own 34,003 cells. ``pnf_chan``
contains the sequencer, the PHY interface and the page buffers,
``pnf_bch_dec`` the four stages of one BCH decoder and ``pnf_ldpc_dec`` one
LDPC decoder. The encoder pool holds a BCH and an LDPC encoder in each slot.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - flip-flops
     - area (um^2)
     - reg-to-reg slack (ps)
     - worst slack (ps)
     - worst path
   * - ``pnf_fe``
     - 41,579
     - 8,182
     - 6,010
     - 2,139
     - 1,089
     - in2out: ``cfg_init_done`` to ``fe_cmpl_rec_ready``
   * - ``pnf_ring_if``
     - 27,025
     - 5,420
     - 3,996
     - 1,501
     - 690
     - in2reg: ``cfg_ring[1]`` to ``cq_issue_q[0]``
   * - ``pnf_cfg``
     - 442,998
     - 81,500
     - 63,348
     - 1,968
     - 1,292
     - in2reg: ``seq_cfg_retry_req[0]`` to a soft table's read register
   * - ``pnf_sched``
     - 466,860
     - 57,787
     - 60,322
     - 606
     - 385
     - in2reg: ``soft_sched_grant[13]`` to ``u_table/entry_phase[7]``
   * - ``pnf_sched_table``
     - 132,099
     - 17,159
     - 17,893
     - 1,695
     - 653
     - in2reg: ``retire_tag[0]`` to ``g_count[64].g_group[3].count_q[0]``
   * - ``pnf_sched_lun``
     - 1,569
     - 232
     - 207
     - 2,439
     - 808
     - in2out: ``ev_tag[2]`` to ``mate_out[11]``
   * - ``pnf_sched_chan``
     - 8,139
     - 817
     - 1,046
     - 1,829
     - 311
     - in2out: ``want_reset[3]`` to ``direct_clun[0]``
   * - ``pnf_sched_pick``
     - 29,259
     - 3,185
     - 3,539
     - 1,748
     - 328
     - in2out: ``query_match[10]`` to ``payload_raddr[2]``
   * - ``pnf_sched_event``
     - 5,694
     - 662
     - 716
     - 2,399
     - 816
     - in2out: ``cmpl_busy`` to ``staged_entering``
   * - ``pnf_chan``
     - 83,314
     - 13,423
     - 11,873
     - 1,318
     - 583
     - in2out: ``cfg_entries[268]`` to ``seq_sched_ready``
   * - ``pnf_dmover``
     - 196,106
     - 37,145
     - 28,952
     - 1,257
     - 942
     - in2reg: ``hmem_dmover_aw_ready`` to ``u_wr.g_stream[7].head[17]``
   * - ``pnf_axi_master``
     - 19,393
     - 3,779
     - 2,751
     - 2,327
     - 1,714
     - in2reg: ``client_hmem_ar_valid[1]`` to ``u_aw_fifo.count_q[0]``
   * - ``pnf_bch_enc_pool``
     - 170,706
     - 15,643
     - 25,277
     - 2,237
     - 1,338
     - reg2out: ``g_encoder[0].u_core.wr_word_q[1]`` to ``enc_pbuf_req[1206]``
   * - ``pnf_bch_dec``
     - 312,343
     - 10,030
     - 45,423
     - 1,542
     - 1,542
     - reg2reg: ``chien_ram_wdata[257]`` to ``u_chien.info_q[10]``
   * - ``pnf_ldpc_dec``
     - 622,099
     - 20,000
     - 65,755
     - 1,297
     - 1,297
     - reg2reg: ``u_core.b1_par_q`` to ``u_core.changed_q``
   * - ``pnf_ldpc_soft``
     - 10,607
     - 2,217
     - 1,610
     - 2,430
     - 819
     - in2out: ``ldpc_soft_load_valid[3]`` to ``soft_ldpc_load_ready[3]``
   * - ``pnf_rrm``
     - 9,023
     - 1,435
     - 1,280
     - 2,138
     - 859
     - in2out: ``dmover_rrm_page[48]`` to ``rrm_dmover_page_ready``
   * - ``pnf_cmpl``
     - 35,496
     - 7,002
     - 5,106
     - 1,829
     - 1,156
     - reg2out: ``rr_next_q[2]`` to ``cmpl_seq_evt_ready[7]``

The worst path of ``pnf_cfg`` ends at the read register of a soft table
(``g_chan[0].u_chan.g_bank[0].u_soft_ram.ram_rdata[2]``). The worst path of
``pnf_sched`` alone starts at the soft store's grant with the full input
budget. Inside the whole chip the same endpoint has more slack, and the chip's
worst path lies between flip-flops of the scheduler (see "Ring build").
``pnf_axi_master`` has no path from an input to an output.

The arrays that became macros are listed below. Every other array is built
from flip-flops. In ``pnf_cfg`` the 16 retry tables and the eight sequence
tables are macros, and the 16 soft tables of 4,096 bits are not (see
"Configuration bank"). Both banks of a channel's sequence table sit in one
256 x 32 ``pnf_ram_1p``, which the layout flow builds from one
``fakeram7_256x32``.

=================  ===========================  =====
unit               macro                        count
=================  ===========================  =====
``pnf_fe``         ``pnf_ram_1r1w_256x512``     1
``pnf_cfg``        ``pnf_ram_1r1w_256x32``      16
\                  ``pnf_ram_1p_256x32``        8
``pnf_chan``       ``pnf_ram_1p_576x256``       2
``pnf_dmover``     ``pnf_ram_1p_256x256``       1
``pnf_bch_dec``    ``pnf_ram_1r1w_72x262``      1
``pnf_ldpc_dec``   ``pnf_ram_1r1w_16x576``      14
\                  ``pnf_ram_1r1w_16x1008``     7
\                  ``pnf_ram_1r1w_16x1152``     7
\                  ``pnf_ram_1r1w_32x144``      7
\                  ``pnf_ram_1r1w_64x144``      7
\                  ``pnf_ram_1r1w_8x2304``      1
``pnf_ldpc_soft``  ``pnf_ram_1p_2304x256``      1
``pnf_cmpl``       ``pnf_ram_1r1w_256x68``      1
``pnf_sched``      ``pnf_ram_1r1w_256x61``      1
\                  ``pnf_ram_1r1w_256x21``      2
=================  ===========================  =====

Configuration bank
~~~~~~~~~~~~~~~~~~

Most of ``pnf_cfg`` is eight copies of ``pnf_cfg_chan``. At the ring build's
parameters it has 442,998 cells and 81,500 flip-flops, against 96,186 cells
and 14,812 flip-flops at commit 84bd92b, before the LDPC work. Nearly all of the growth is the
soft tables (``SOFT[lun][k]``). Each channel holds one table of 128 x 32 bits
per bank, eight entries for each of its 16 LUNs, in a ``pnf_ram_1r1w``. At
exactly 4,096 bits the table does not pass the limit above which synthesis
makes a macro, so the 16 tables are built from 65,536 flip-flops with their
write decoders and read multiplexers. The banked ``LDPC_CFG`` and
``SOFT_MAG`` settings add 624 flip-flops and the tables' read registers 512,
which with two control flip-flops per channel make up the 66,688 added.

The layout flow makes macros above the same limit by default. Its own
synthesis of the unit gave 58,156 cells at one channel (``NUM_CH=1``) and
58,863 at one channel of two CEs (``NUM_CH=1 NUM_CE=2``). A table has 16 LUNs
whatever ``NUM_CE`` is, because ``LUNS_PER_CH`` follows ``MAX_CE``, so the
growth does not shrink with ``NUM_CE``. The layout entry ``pnf_cfg_ch1``
therefore sets ``PNF_RAM_MACRO_BITS`` to 4,096 (see "RAM macros for layout"),
which makes each soft table one ``fakeregfile_128x64`` and takes the unit to
16,864 cells at one channel.

The breakdown below is older than the sequence tables' RAM and the soft
tables. It was taken from Yosys's generic synthesis (``synth -noabc``) of one
``pnf_cfg_chan`` and of ``pnf_cfg`` with its hierarchy kept, so it counts
generic gates, before mapping to ASAP7 cells. Its first row was made at
commit 3a7cac5 and the others at commit ef9822c, which made the change
described below.

=====================================  ==============  =============
part                                   generic cells   of which mux
=====================================  ==============  =============
channel logic, profiles and entries    11,728          9,367
(both banks), before the change
channel logic, after the change        6,871           4,335
one sequence table (64 x 32 bits)      4,254           2,016
global registers and LUN registers     7,289           4,048
=====================================  ==============  =============

The channel's profile and entry flops (about 1,560 per channel, both banks)
took six multiplexers per bit. A write went through
``profile_q[shadow_bank]``, so every bit of the written bank was fed from a
bank-select multiplexer instead of from its own output, and Yosys could not
turn the hold path into a flop enable. A copy read ``profile_q[active_bank]``
through a second bank-select multiplexer. Each bank is now written in its own
process from its own flops or from the other bank's, which removes both
multiplexers and leaves about three per bit: the copy source, the write data
and the read path. The behaviour at the ports and registers is unchanged and
the ``cfg`` suite passes unchanged. On ASAP7 the unit went from 286,133 cells
and 39,185 um^2 (made at commit 3a7cac5) to 262,104 cells and 36,942 um^2
(made at commit ef9822c), with the same 47,564 flip-flops.

The breakdown above was taken while the sequence tables were still flop
arrays of 64 words. They now sit in one 256 x 32 macro per channel, which
took the unit to 96,186 cells and 14,812 flip-flops (made at commit 84bd92b).
Apart from the soft tables, what remains is needed by the register map and
the ports. The profiles and entry tables leave the unit as flops because its
ports carry both banks of every channel, and the LUN registers need 128-to-1
read multiplexers for the limits, error counts, soft counts and failed flags.

LDPC decoder
~~~~~~~~~~~~

One LDPC decoder at its default of seven circulants per clock has 622,099
cells and 20,000 flip-flops (row ``pnf_ldpc_dec`` of Results, soft input stage
and soft write-back included). The worst setup slack is +1,297 ps, between
flip-flops of the core, and the hold slack is 45 ps. Its macros are fourteen
``pnf_ram_1r1w_16x576`` (channel values), seven ``pnf_ram_1r1w_16x1008``
(posteriors), seven ``pnf_ram_1r1w_16x1152`` (layer buffers), seven
``pnf_ram_1r1w_32x144`` (decisions), seven ``pnf_ram_1r1w_64x144`` (message
signs) and one ``pnf_ram_1r1w_8x2304`` (check minima).

The unit is about twice the 300,000 cells that the plan expects of one LDPC
decoder. By count, its fourteen rotators (one into check order and one back
per lane) hold 112,896 two-input multiplexers, and most of the rest is the
arithmetic of the 1,008 edges of an issue clock and the 144 check-node trees.
An earlier version (commit 6f9c010) kept the decision arrays of the two job
places apart, each small enough to be built from flip-flops, and came to
739,357 cells and 45,199 flip-flops with the same slack.

Ring build
~~~~~~~~~~

``make synth`` synthesizes the ring build from the unit netlists of Results.
The top level holds the logic outside the listed units: the BCH and LDPC
decoder pools' own logic with the decoders as black boxes, and a decoder port
arbiter per channel.

======================  =========  ==========  ===========  ==============
part                    instances  cells each  flip-flops   area (um^2)
                                               each         each
======================  =========  ==========  ===========  ==============
``pnf_ldpc_dec``                4     622,099       20,000          65,755
``pnf_bch_dec``                 4     312,343       10,030          45,423
``pnf_sched``                   1     466,860       57,787          60,322
``pnf_cfg``                     1     442,998       81,500          63,348
``pnf_dmover``                  1     196,106       37,145          28,952
``pnf_bch_enc_pool``            1     170,706       15,643          25,277
``pnf_chan``                    8      83,314       13,423          11,873
``pnf_fe``                      1      41,579        8,182           6,010
``pnf_cmpl``                    1      35,496        7,002           5,106
``pnf_ring_if``                 1      27,025        5,420           3,996
``pnf_axi_master``              1      19,393        3,779           2,751
``pnf_ldpc_soft``               1      10,607        2,217           1,610
``pnf_rrm``                     1       9,023        1,435           1,280
top level                       1      86,954        1,909           8,896
total                               5,911,027      449,523         747,245
======================  =========  ==========  ===========  ==============

The top netlist was timed together with every unit netlist, the scheduler's
included, and no endpoint failed. The worst setup slack was 606 ps, between
flip-flops inside the scheduler, from the event register (``u_core.u_sched``
``u_event/ev_q[48]``) to a channel's bank count
(``g_ch[0].u_chan/bank_count_q[19]``), 28 stages. From the inputs the worst
slack was 1,777 ps (``m_axi_rid[5]`` to a read buffer pointer of
``pnf_axi_master``) and to the outputs 1,833 ps (``m_axi_wdata[245]``). No
path runs from an input to an output. The worst hold slack was 35 ps.

The run kept the netlists of every unit but ``pnf_bch_dec``,
``pnf_ldpc_dec``, ``pnf_ldpc_soft`` and ``pnf_sched`` from an earlier run on
the same RTL (``SYN_REUSE=1``), synthesized those four with three at once, and
then the top. The LDPC decoder took 1,329 s of Yosys time and the BCH decoder
810 s. Timing the whole chip took OpenSTA past 17 GB of memory.

Stream build
~~~~~~~~~~~~

``make synth-stream`` synthesizes the stream build (four channels of four
CEs, two BCH and two LDPC decoders) in the same way, with every unit at the
stream top's parameters. The table below was made at commit 4741111, and
its unit rows hold for the present RTL, as in the ring build. ``pnf_bch_dec`` and ``pnf_ldpc_dec`` have no parameters that the
stream top sets, so their netlists were taken from the ring build's run.

======================  =========  ==========  ===========  ==============
part                    instances  cells each  flip-flops   area (um^2)
                                               each         each
======================  =========  ==========  ===========  ==============
``pnf_ldpc_dec``                2     622,099       20,000          65,755
``pnf_bch_dec``                 2     312,343       10,030          45,423
``pnf_sched``                   1     292,155       35,374          37,417
``pnf_cfg``                     1     222,355       40,904          31,769
``pnf_bch_enc_pool``            1     167,754       15,627          24,894
``pnf_dmover``                  1     100,380       19,181          14,789
``pnf_chan``                    4      53,431        8,571           7,568
``pnf_fe``                      1      41,557        8,182           6,007
``pnf_cmpl``                    1      23,624        4,753           3,489
``pnf_stream_if``               1      14,973        3,144           2,239
``pnf_ldpc_soft``               1      10,346        2,004           1,525
``pnf_rrm``                     1       4,487          782             656
top level                       1      28,129        1,762           3,173
total                               2,988,368      226,057         378,588
======================  =========  ==========  ===========  ==============

The top netlist was timed together with every unit netlist, and no endpoint
failed. The worst setup slack was 1,006 ps, from the read FIFO of the data
mover (``u_core.u_dmover`` ``u_rd.u_rfifo.rd_ptr_q``) through the decoder port
arbiter to the write-back of an LDPC decoder
(``u_core.u_ldpc_pool.g_dec[0].u_dec`` ``u_wb.hard_q[100]``), 49 stages. The
scheduler alone, with the input budget on its ports, had 473 ps from the soft
store's grant to a table entry's phase and 1,158 ps between flip-flops. From
the inputs the worst slack was 1,438 ps (``m_cmpl_tready``) and to the
outputs 1,724 ps (``m_cmpl_tdata[10]``). No path runs from an input to an
output. The worst hold slack was 35 ps.

Scheduler at 320 MHz
--------------------

The scheduler now copies the picked LUN's flags one stage before the commit,
writes its commits and retires a clock after the decision and registers
``cfg_ch_epoch``, as the die scheduler's unit document describes under Commit
and Stages.
It meets 3,125 ps with the port budgets of ``syn/pnf.sdc`` at the ring
build's eight channels of eight CEs. The figures below are those of
``make synth`` at commit 4741111, where the parts were synthesized alone, the
scheduler with them as black boxes, and all of them timed together
(``syn/syn_top.sh build/synth_sched rtl/pnf_ring.f pnf_sched`` runs the
scheduler alone in the same way).

=====================  =========  ==========  ==========  ==========  ==========  ==========
part                   instances  cells each  flip-flops  area        setup       hold
                                              each        (um^2)      slack (ps)  slack (ps)
=====================  =========  ==========  ==========  ==========  ==========  ==========
``pnf_sched_table``    1          132,099     17,159      17,893      653.4       80.0
``pnf_sched_lun``      128        1,569       232         207         807.9       46.5
``pnf_sched_chan``     8          8,139       817         1,046       310.6       56.2
``pnf_sched_pick``     1          29,259      3,185       3,539       327.9       80.5
``pnf_sched_event``    1          5,694       662         716         816.4       81.6
``pnf_sched``          1          466,860     57,787      60,322      384.7       15.1
=====================  =========  ==========  ==========  ==========  ==========  ==========

The ``pnf_sched`` row sums its parts over their instances with its own 34,003
cells. A part's slack is its own timing with the port budget, and the
scheduler's row is the slack of the whole. No endpoint failed.

==========  ==========  ======================================================================
group       slack (ps)  worst path
==========  ==========  ======================================================================
reg2reg     606.2       event register (``u_event/ev_q[48]``) to a channel's bank count
                        (``g_ch[0].u_chan/bank_count_q[19]``), 28 stages
in2reg      384.7       the soft store's grant (``soft_sched_grant[13]``) to a table
                        entry's phase (``u_table/entry_phase[7]``), 42 stages
reg2out     1,705.5     event input register (``u_event/evt_valid_q[0]``) to
                        ``sched_fe_ready``, 10 stages
in2out      none        no path runs from an input to an output
==========  ==========  ======================================================================

Two earlier versions, which decided the commit from the LUN flags of the
commit clock, failed by 918 ps and 831 ps between flops (made at commits
c453359 and bfc26d8), on paths from the event register through the LUN flags'
event bypass and the 128-to-1 selection of the committing LUN. A first version
of the present pipeline, which was not committed, failed by 188 ps from
``cfg_lun_limits`` with the input budget (128 endpoints). The path went
through a LUN's ``want_resume``, its channel's direct and staged requests and
the choice of the one staged dispatch among the channels, and then broadcast
the chosen channel's staged record to all 128 LUNs (fanout 129, 1,100 ps of
buffering) into their own-op fields. Each LUN now takes the staged record of
its own channel, and the choice reaches it only as its one-bit hit. Alone with
the port budgets, the scheduler then gave 385 ps between flops and 674 ps from
its inputs (made at commit 2b066e8). Making the retry loop's hold follow the
scope of its entries added a per-CE scope register and the LUN's conditions
ahead of the copy stage, and the soft loop added the store grant to the
LUN's conditions, which took the figures to those above. In the whole chip the
grant comes from a flip-flop of the soft store, and the scheduler's worst path
there is the reg2reg one.

In the runs of commits c453359 and 84bd92b and on the present RTL no unit
outside the scheduler had a negative setup slack at 3,125 ps. The tightest
reg-to-reg paths of the other units below were made at commit c453359, and
the reg-to-reg column under Results gives their present slack.

==================  ==========  ====================================================
unit                slack (ps)  path
==================  ==========  ====================================================
``pnf_dmover``      1,225       buffer state (``g_buf[15].u_buf.state_q``) to the
                                buffer's current address (``cur_addr_q``), 36 cells
``pnf_chan``        1,357       context timeout counter
                                (``u_seq.g_ctx[1].u_ctx.timeout_q``) to the scrambler
                                state handed to the executor (``u_seq.dp_exec_scram``),
                                35 cells
``pnf_ring_if``     1,520       submission fetch state (``sq_fetch_q``), 32 cells
``pnf_bch_dec``     1,542       Chien search RAM write data to its information
                                register (``u_chien.info_q``), 31 cells
==================  ==========  ====================================================

At commit c453359 the hold slack at the slow corner was at least 15 ps in
every unit timed alone (``pnf_fe`` and ``pnf_sched``), and 35 ps in the ring
build, from ``phy_rb_n`` with its 50 ps minimum input delay to the
sequencer's ready flop. On the present RTL it is 15 ps in ``pnf_fe`` and
``pnf_sched`` and 35 ps in the ring build. The fast corner has not been timed.

RAM macros for layout
---------------------

The layout flow (OpenROAD-flow-scripts) refuses a memory of more than 4,096
bits. When ``PNF_RAM_MACROS`` is defined, each instance of ``pnf_ram_1p`` or
``pnf_ram_1r1w`` above that size is built from the platform's macros instead
of its array, with the same ports and the same one-clock read latency.
Simulation, lint, ``make elab`` and ``make synth`` leave the macro undefined
and keep the array. A define of its own is used because Yosys's
``read_slang`` defines ``SYNTHESIS`` in every flow, which would send
``make synth`` and the gate-level checks to the macros as well.

A layout may also define ``PNF_RAM_MACRO_BITS``, the fewest bits that make a
macro. ``syn/pnr/pnf_cfg_ch1.mk`` sets it to 4,096, so that in the layout of
the configuration bank the two soft tables of one channel, 128 x 32 bits or
exactly 4,096 bits each, are register-file macros and not 8,192 flip-flops.
At the default the tables took that entry to 58,156 cells, past the 40,000
cells of one layout; with the macros it synthesizes to 16,864 cells. No other
entry sets it.

================  ========================  =====================================================
wrapper           macro                     tiling
================  ========================  =====================================================
``pnf_ram_1r1w``  ``fakeregfile_128x64``    rows of 128 words by columns of 64 bits
                                            (``pnf_ram_1r1w_macro``), write mask all ones
``pnf_ram_1p``    ``fakeram7_256x256``      rows of 256 words by columns of 256 bits
                                            (``pnf_ram_1p_macro``)
``pnf_ram_1p``    ``fakeram7_256x32``       rows of 256 words by columns of 32 bits,
                                            for RAMs of 32 bits or less
================  ========================  =====================================================

A 1r1w RAM is not built from the one-port macros because the wrappers read
and write in the same clock. In both tilings a write enables only the row of
its address, a read enables only the row of its address, and the row of the
last read selects the output, so the word read holds until the next read as
it does in the array. A read of the word written in the same clock returns
the old word.

The platform's Verilog views of these macros do not match their liberty
views, so ``syn/macros`` holds simulation models written from the liberty pin
lists: writes on the rising edge of ``wclk`` (``clk``), reads on the rising
edge of ``rclk`` (``clk``) with ``ren_in`` (``ce_in`` without ``we_in``), and
read data held between reads. The flow reads these models only to learn the
ports and takes the liberty view. ``syn/macros/pnf_ram_macros.f`` lists the
two tilings and the two models, which the layout flow adds to a build's file
list. The shapes above 4,096 bits, the soft tables, and their macros are these:

=========================  ================  ==============  ===========
array                      shape             macros each     instances
=========================  ================  ==============  ===========
``pnf_fe`` command RAM     1r1w 256 x 512    16              1
``pnf_cfg`` retry tables   1r1w 256 x 32     2               16
``pnf_cfg`` soft tables    1r1w 128 x 32     1               16, in the layout of
                                                             ``pnf_cfg_ch1`` only
``pnf_bch_dec`` flip list  1r1w 72 x 262     5               one per decoder
``pnf_cmpl`` records       1r1w 256 x 68     4               1
``pnf_sched`` payloads     1r1w 256 x 61     2               1
``pnf_sched`` partners     1r1w 256 x 21     2               2
``pnf_pbuf`` page buffers  1p 576 x 256      3               two per channel
``pnf_dmover`` SG RAM      1p 256 x 256      1               1
``pnf_dmover`` SG RAM      1p 128 x 256      1               1 (stream build)
=========================  ================  ==============  ===========

The ``ram`` suite (``dv/unit/ram/run.sh``) runs each tiling beside the array
at every shape of the table for 40,000 clocks of random reads and writes, one
read in eight at the address written in the same clock, and requires the
same read data in every clock after a read of a written word.

Gate-level checks
-----------------

``make gls`` (outside CI) synthesizes every unit of the ring build and of the
stream build, simulates each netlist in Icarus Verilog from unknown state
through reset, and then runs top-level tests with some units replaced by
their netlists. It is driven by ``scripts/gls.py``. ``GLS_ARGS=--reuse``
keeps the netlists of an earlier run. The top-level runs are listed in
``syn/gls/top_runs.txt`` (or the file named by ``GLS_TOP_RUNS``), one a line
with its name, build, tests and the units taken as netlists, and run one
after another. With ``GLS_TOP_UNITS`` set, a single run takes those units of
the ``GLS_TOP_BUILD`` build (``ring`` by default, or ``stream``) as netlists
into the tests of ``GLS_TESTS`` (``smoke`` in the ring build and
``stream_main_path`` in the stream build by default). Netlists and logs are
written to ``build/gls``, and each run of the list builds in a folder of its
own name there.

Reset from unknown state
~~~~~~~~~~~~~~~~~~~~~~~~

Each unit is synthesized by ``syn/syn_unit.sh`` with the parameters of
``syn/elab_units.txt`` or ``syn/elab_units_stream.txt``, with the shorter ABC
script and without the timing run (``SYN_ABC_FAST=1``, ``SYN_TIMING=0``), so
its cell count differs a little from the tables above. ``pnf_sched``,
``pnf_bch_dec_pool`` and ``pnf_ldpc_dec_pool`` are built from their parts as
in ``make synth``, and a part without parameters of its own (``pnf_bch_dec``,
``pnf_ldpc_dec``, ``pnf_sched_chan``) serves both builds. The netlist is
simulated with the platform's ASAP7 RVT cell models, without their timing
checks. Every RAM macro of the netlist is simulated with the behavioural
model of its wrapper (``pnf_ram_1p`` or ``pnf_ram_1r1w``), whose words start
at X like every flip-flop. Each Icarus compile and run is limited to 3.8 GB
of address space (``--memory``), or 10 GB for ``pnf_ldpc_dec_pool``, and
waits until the machine has 2 GB more than that available.

The testbench holds ``rst_n`` low for four clocks, releases it at a falling
edge and samples the outputs at each of the next 16 falling edges, the first
of them one clock after the release. The inputs are set once, before the
first clock, and keep their values. Every valid and request input is held
low. Every configuration input from ``pnf_cfg`` is held at 0, as a register
after reset, except ``cfg_init_done``, which is held high so that the readies
it gates are checked too. Readies and payloads from other units are left at
X, because the protocols allow any value while no transfer is offered. In
``pnf_cfg`` the status inputs from other units are held at 0 and
``seq_cfg_init_done`` at 1. In ``pnf_dmover`` the LDPC settings
(``cfg_ch_ldpc``) are held at ``LDPC_CFG_RESET``, the value that ``pnf_cfg``
loads into every bank in reset. The list of the unit in ``syn/gls`` (``pnf_fe.txt`` and so on) sets the inputs
and classifies every output with these rules:

==========================  ================================================
rule                        meaning
==========================  ================================================
``hold NAME VALUE``         input held at ``VALUE`` (0, 1 or X in every
                            bit, or a Verilog number), every other input X
``check NAME``              output 0 or 1 in every bit at every sample
``payload NAME VALID``      output known in every bit at every sample where
                            ``VALID`` is not 0
``skip NAME REASON``        output not checked, for the reason given
==========================  ================================================

Names may contain the wildcards ``*`` and ``?``, and the first rule of the
port's direction that matches applies. An output that matches no rule fails
the unit. The only outputs left out are the two table read ports of
``pnf_cfg``, whose data follow a request that is held low. With ``rst_n``
held high instead of low, the testbench of ``pnf_ring_if`` reported every
checked output as X from the first sample.

Every unit was checked over 16 clocks. The checked column counts the
outputs under ``check`` and those under ``payload``, and the time is the
Icarus compile and run. The tree column gives the commit that a row ran on.
Rows marked earlier ran on a tree from before the LDPC work and have not been
run again since. The scheduler of the ring build (about 420,000 cells) would
pass the memory limit at its full size, judging by its run at 299,050 cells,
so it runs at the stream build's size (four channels of four CEs). That is
the stream build's own scheduler netlist, which therefore has no row of its
own. The BCH decoder pool runs with one decoder in both builds, because the
ring build's four decoders (1.3 million cells) passed 11 GB in the Icarus
compile. The LDPC decoder pool runs with one decoder in both builds as well,
because a single LDPC decoder has 622,099 cells.
The ring build's ``pnf_cfg`` runs at four channels of its eight CEs, because
its sixteen soft tables of flip-flops took the Icarus compile past the limit
at full size.

.. list-table::
   :header-rows: 1

   * - build
     - unit
     - size
     - cells
     - checked
     - result
     - time (s)
     - memory (GB)
     - tree
   * - ring
     - ``pnf_cfg``
     -
     - 451,365
     -
     - fail, compile past 3.8 GB
     - 38
     - 3.8
     - 94ad8bb
   * - ring
     - ``pnf_cfg``
     - four channels
     - 225,971
     - 22 + 5
     - pass
     - 34
     - 2.4
     - 8a602bf
   * - ring
     - ``pnf_fe``
     -
     - 41,183
     - 10 + 4
     - pass
     - 9
     - 0.5
     - 94ad8bb
   * - ring
     - ``pnf_ring_if``
     -
     - 26,817
     - 10 + 5
     - pass
     - 4
     - 0.3
     - 8a602bf
   * - ring
     - ``pnf_sched``
     - four channels of four CEs
     - 299,440
     - 13 + 3
     - pass
     - 69
     - 3.4
     - 94ad8bb
   * - ring
     - ``pnf_chan``
     -
     - 83,359
     - 24 + 12
     - pass
     - 21
     - 1.1
     - 94ad8bb
   * - ring
     - ``pnf_dmover``
     -
     - 197,193
     - 20 + 12
     - pass
     - 39
     - 2.2
     - 5dd46e7
   * - ring
     - ``pnf_axi_master``
     -
     - 18,854
     - 7 + 22
     - pass
     - 2
     - 0.2
     - 5dd46e7
   * - ring
     - ``pnf_bch_enc_pool``
     -
     - 175,004
     - 3 + 2
     - pass
     - 30
     - 1.9
     - 94ad8bb
   * - ring
     - ``pnf_bch_dec_pool``
     - one decoder
     - 327,888
     - 3 + 2
     - pass
     - 151
     - 3.5
     - earlier
   * - ring
     - ``pnf_ldpc_dec_pool``
     - one decoder
     - 640,777
     -
     - fail, compile past 3.8 GB
     - 26
     - 3.8
     - 8cf3471
   * - ring
     - ``pnf_ldpc_dec_pool``
     - one decoder
     - 641,163
     - 9 + 5
     - pass
     - 97
     - 6.0
     - 624d31d
   * - ring
     - ``pnf_dec_port_arb``
     -
     - 630
     - 5 + 3
     - pass
     - 0
     - 0.0
     - 8cf3471
   * - ring
     - ``pnf_ldpc_soft``
     -
     - 10,839
     - 8 + 5
     - pass
     - 2
     - 0.1
     - 8cf3471
   * - ring
     - ``pnf_rrm``
     -
     - 9,162
     - 5 + 4
     - pass
     - 2
     - 0.1
     - 94ad8bb
   * - ring
     - ``pnf_cmpl``
     -
     - 35,444
     - 7 + 1
     - pass
     - 7
     - 0.5
     - 94ad8bb
   * - stream
     - ``pnf_cfg``
     -
     - 225,780
     - 22 + 5
     - pass
     - 47
     - 2.4
     - 94ad8bb
   * - stream
     - ``pnf_fe``
     -
     - 40,999
     - 10 + 4
     - pass
     - 10
     - 0.5
     - 94ad8bb
   * - stream
     - ``pnf_stream_if``
     -
     - 14,790
     - 12 + 8
     - pass
     - 2
     - 0.2
     - 8a602bf
   * - stream
     - ``pnf_chan``
     -
     - 54,514
     - 24 + 12
     - pass
     - 13
     - 0.7
     - 94ad8bb
   * - stream
     - ``pnf_dmover``
     -
     - 101,825
     - 20 + 12
     - pass
     - 17
     - 1.1
     - 8a602bf
   * - stream
     - ``pnf_bch_enc_pool``
     -
     - 171,731
     - 3 + 2
     - pass
     - 38
     - 1.8
     - 94ad8bb
   * - stream
     - ``pnf_bch_dec_pool``
     - one decoder
     - 321,385
     - 3 + 2
     - pass
     - 96
     - 3.4
     - earlier
   * - stream
     - ``pnf_ldpc_dec_pool``
     - one decoder
     - 634,801
     - 9 + 5
     - pass
     - 101
     - 5.9
     - 624d31d
   * - stream
     - ``pnf_dec_port_arb``
     -
     - 630
     - 5 + 3
     - pass
     - 0
     - 0.0
     - 8cf3471
   * - stream
     - ``pnf_ldpc_soft``
     -
     - 10,330
     - 8 + 5
     - pass
     - 2
     - 0.1
     - 8cf3471
   * - stream
     - ``pnf_rrm``
     -
     - 4,693
     - 5 + 4
     - pass
     - 1
     - 0.1
     - 94ad8bb
   * - stream
     - ``pnf_cmpl``
     -
     - 23,555
     - 7 + 1
     - pass
     - 4
     - 0.3
     - 94ad8bb

At full size the ring build's ``pnf_cfg`` fails because its netlist no longer
fits the memory limit, not because of an unknown output. It holds 81,500 flip-flops,
65,536 of them in the sixteen soft tables (one per channel and bank, 128
words of 32 bits). A soft table holds exactly 4,096 bits, so it stays a
flip-flop array under the macro rule of ``make synth`` (more than 4,096 bits). The
Icarus compile stopped at the 3.8 GB limit after 38 s with an allocation
failure. At four channels of eight CEs (40,920 flip-flops) it passed, like
the stream build's ``pnf_cfg`` at four channels of four CEs.

Each unit of a 94ad8bb row was synthesized afresh (the scheduler with its
parts), one unit at a time on a machine shared with layout runs. Synthesis
took from 5 s (``pnf_rrm`` of the stream build) to 291 s (the scheduler with
its parts), and a whole unit from 7 s to 361 s. The soft loop's outputs are
classified in the lists: ``rrm_soft_dec`` is a payload under
``rrm_soft_dec_valid``, and ``cmpl_cfg_soft_count`` and ``sched_soft_req``
are checked. ``cfg_ch_ldpc`` is held at 0 in ``pnf_rrm`` like the other
configuration inputs. In ``pnf_sched`` the soft store's grant
(``soft_sched_grant``) is held at 0, because the store drives it from a reset
flip-flop and raises it only on a request. No check of these units found an
unknown output.

The rows of 5dd46e7 and 8a602bf were made the same way, and the two trees
differ only in the reduced size of ``pnf_cfg``. Synthesis took from 5 s
(``pnf_stream_if``) to 118 s (``pnf_dmover`` of the ring build). The LDPC job
of ``pnf_dmover`` (``dmover_ldpc_job``) is a payload under
``dmover_ldpc_job_valid``, and its valid and ``dmover_ldpc_result_ready`` are
checked. No check of these units found an unknown output.

The rows of 8cf3471 are the LDPC units, on the RTL of d83483e. The soft
store and the arbiter were synthesized as above in 2 s to 7 s. The decoder
part was not synthesized for this check. Its netlist was taken from a
``make synth`` run of the ring build on the same RTL (622,099 cells, the
default ABC script, worst setup slack +1,297 ps) and read with ``--reuse``.
In ``pnf_ldpc_soft`` the requests (``sched_soft_req``) and the fire inputs of
the two release events are held low, and the store word (``soft_ldpc_word``)
is a payload under ``soft_ldpc_word_valid``, because it comes straight from
the store RAM. In ``pnf_dec_port_arb`` the page buffer's ready
(``pbuf_arb_ready``) is held at 1, because each pool's ready is that ready
gated by the arbiter's turn flip-flops, and ``pnf_chan`` drives it known
after reset. The soft store and the arbiter passed in both builds.

The intake ready of ``pnf_ldpc_dec_pool`` stays high while no job is
offered, so the kind field of an idle job, unknown after reset, never reaches
it. The pool passed in both builds at commit 624d31d. At the default
limit of 3.8 GB the ring build's compile stopped after 26 s with an
allocation failure, and with 10 GB it peaked at 6.0 GB. The BCH decoder pools
have not been run since the LDPC work.

Two outputs were unknown after reset because a ready was selected by a
payload field while its valid was low: ``m_axi_rready`` and ``m_axi_bready``
of ``pnf_axi_master`` followed ``m_axi_rid`` and ``m_axi_bid``, and
``rrm_dmover_page_ready`` of ``pnf_rrm`` followed the channel and buffer of
``dmover_rrm_page`` in the stream build. Neither came from a flip-flop.
``pnf_rrm`` now holds its ready high while the valid is low, which made it
pass. ``m_axi_rready`` and ``m_axi_bready`` now depend on reset flip-flops
only, and the table gives the present ``pnf_axi_master``. At the ring build's
size the ready of ``pnf_rrm`` had come out known before the change, because the netlist's selection there resolves when
every context is idle.
In the stream interface ``host_fe_cqe_ready`` is the host's
``m_cmpl_tready`` gated by a reset flip-flop, so that input is held at 1 in
its list.

Both interfaces have a tag return to the front end, so ``ring_fe_free_tag``
and ``host_fe_free_tag`` are payloads under ``ring_fe_free_valid`` and
``host_fe_free_valid`` in their lists.

Top-level tests with netlists
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Verilator cannot read the platform's cell models, whose flip-flops are
user-defined primitives. For the chip, ``scripts/gls.py`` therefore writes a
simulation model of each unit netlist into the run's folder, from the same
RVT Liberty files of the slow corner that synthesis used. Every standard cell
becomes one continuous assignment per output, the Liberty function of that
output with the nets on the cell's pins in place of the pin names. The
flip-flops of a module that share a clock and the same asynchronous clear and
preset are kept as one register vector in one always block, which follows the
cell's ``ff`` group (next state, clear, preset, and a clear that wins over a
preset). A clear or preset tied off by a tie cell is left out. A latch has
no model and stops the run. RAM
macros keep the behavioural model of their wrapper. Nothing of the model is
committed.

Each cell output is thus one statement, and the encoder pool's 9,775
flip-flops are three always blocks. The ``ring_host`` runs marked earlier
below used an older model, in which Yosys read the Liberty files and
flattened every cell into generic gates. That model gave each cell its function as a sum of
products of inverters and two-input gates, and each cell pin a wire of its
own, about seven assignments and seven wires per cell (35,500 of each for the
5,222 cells of ``pnf_rrm``), and one always block per flip-flop. With it, a
ring build with the encoder pool was stopped after 35 minutes in Verilator's
front end at 4.0 GB.

The netlist is given the parameter names that ``pnf_core`` passes and put in
place of the unit's RTL in the build's file list. A part synthesized on its
own (``pnf_bch_dec`` in a decoder pool, the parts of ``pnf_sched``) stays a
module of its own, so Verilator compiles one decoder for all of the pool's
instances. The netlist has the build's own size, so a unit that the reset
check runs smaller (the scheduler of the ring build, the decoder pool) is
synthesized again at full size for the chip. Every checker and cover module
bound into the unit or one of its parts is left out, because it reads
internal signals that the netlist no longer has, and a checker bound into a
module inside the unit (``pnf_seq`` inside ``pnf_chan``, for example) binds
nothing.

``dv/run_top.sh`` and ``dv/run_stream.sh`` take the file lists from
``PNF_RTL_F`` and ``PNF_CHK_F`` and the C++ optimization from
``PNF_OPT_FAST``, which ``scripts/gls.py`` sets to ``-O0`` because most of
the build time goes to the C++ compiler. Both multiply the wall-clock limit of
each test by ``PNF_TIME_SCALE`` (4 from ``scripts/gls.py``), and
``dv/run_top.sh`` also leaves out the covers named in ``PNF_COVER_SKIP``. Flip-flops and
RAM words start from random values (``+verilator+rand+reset+2``), as in every
top-level test. Each process of a build and run is limited to 8 GB of
address space (``--top-memory``), and a run waits until the machine has that
much memory available.

Runs
^^^^

The table gives every top-level run with netlists that has finished. The
units not named are RTL, with their checkers. The clock and the tests'
watchdogs are those of ``dv/run_top.sh`` and ``dv/run_stream.sh``. The tree
column gives the commit that a run was made on. Runs marked earlier were
made on a tree from before the LDPC work and have not been made again since,
so ``pnf_cfg``, ``pnf_chan`` and ``pnf_sched`` have not been netlists in a
top-level run since the LDPC work changed them, and ``pnf_rrm``,
``pnf_cmpl`` and ``pnf_fe`` only in ``smoke``.

.. list-table::
   :header-rows: 1

   * - run
     - build
     - units as netlists
     - cells
     - test
     - result
     - clocks
     - checks
     - tree
   * - ``ring_host``
     - ring
     - ``pnf_ring_if``, ``pnf_rrm``, ``pnf_cmpl``, ``pnf_fe``,
       ``pnf_axi_master``
     - 94,743
     - ``smoke``, ``main_path``, ``reset``, ``random``, ``status``,
       ``abort``
     - pass
     - below
     - below
     - earlier
   * - ``ring_host``
     - ring
     - ``pnf_ring_if``, ``pnf_rrm``, ``pnf_cmpl``, ``pnf_fe``,
       ``pnf_axi_master``
     - 131,460
     - ``smoke``
     - pass
     - 12,986
     - 1,097
     - 8a602bf
   * - ``ring_enc``
     - ring
     - ``pnf_bch_enc_pool``
     - 175,004
     - ``smoke``, ``main_path``, ``ldpc_main_path``
     - pass
     - 12,986, 149,481 and 125,090
     - 1,097, 197 and 463
     - f6d5d3e
   * - ``stream_main``
     - stream
     - ``pnf_stream_if``, ``pnf_fe``, ``pnf_rrm``, ``pnf_cmpl``,
       ``pnf_cfg``, ``pnf_chan``, ``pnf_dmover``, ``pnf_bch_enc_pool``
     - 637,887
     - ``stream_main_path``, ``stream_review``
     - pass
     - 114,573 and 87,789
     - 130 and 28
     - 24aeb04
   * - ``stream_sched``
     - stream
     - ``pnf_sched`` with its parts
     - 299,447
     - seven, below
     - pass
     - below
     - below
     - 24aeb04
   * - ``stream_dec``
     - stream
     - ``pnf_bch_dec_pool`` with one decoder
     - 321,386
     - ``stream_retry_swap``, ``stream_all_features``
     - pass
     - 91,030 and 320,727
     - 142 and 402
     - earlier
   * - ``stream_soft``
     - stream
     - ``pnf_ldpc_soft``, ``pnf_dec_port_arb``
     - 10,960
     - ``stream_soft``
     - pass
     - 119,444
     - 190
     - 310e338
   * - ``stream_ldpc``
     - stream
     - ``pnf_ldpc_dec_pool`` with one decoder
     - 634,784
     - ``stream_ldpc_main_path``
     - pass
     - 134,509
     - 167
     - 310e338

The ``ring_host`` runs marked earlier used the older model, with the C++ compiled at
``-O1``, the netlist of ``pnf_rrm`` from before
its ready change, and that of ``pnf_ring_if`` from before its tag return. Its ``smoke`` run passed with 7,142 clocks and 831 checks,
the figures of an RTL build, after a Verilator build of 59 minutes on a
loaded machine. A first run with ``pnf_ring_if`` and ``pnf_rrm`` alone as
netlists also passed. The other five tests of that run were started by hand
on the same build, with the seeds and watchdogs of ``dv/run_top.sh``:

=============  ====  =======  =========  =========  ======  ========
test           seed  clocks   submitted  completed  checks  time (s)
=============  ====  =======  =========  =========  ======  ========
``main_path``  2     99,866   96         96         159     117
``reset``      4     135,580  235        146        241     160
``random``     3     245,533  217        217        390     344
``status``     11    57,366   33         33         192     71
``abort``      10    206,026  110        110        154     265
=============  ====  =======  =========  =========  ======  ========

The ``reset`` test resets the block under traffic, so not every submitted
command completes.

The ``ring_host`` units were then taken again as netlists of the present RTL
(131,460 cells), synthesized as for the reset check. The run was made with
``scripts/gls.py --reuse --top-memory 8 --top-build ring --top``, the five
units and ``--tests smoke``, using two build jobs on a machine shared with
layout runs. It took 864 s with a peak of 2.8 GB. Verilator took 389 s to
elaborate and convert the design (2.9 GB) and wrote 295 MB of C++ in 540
files, whose compilation at ``-O0`` with two jobs took 335 s, and ``smoke``
ran in 120 s. It passed with no assertion error, 12,986 clocks and 1,097
checks, as in the ``ring_enc`` run, and its five commands completed. The
other five tests of the line have not been run on this tree.

The ``ring_enc`` build takes the encoder pool with its two BCH and two LDPC
encoders as a netlist (175,004 cells), the netlist of its reset check. It was
made at commit f6d5d3e, whose RTL and scripts are those of 94ad8bb, with
``scripts/gls.py --reuse --top-memory 8 --runs`` and a file holding the
``ring_enc`` line of ``syn/gls/top_runs.txt`` as it then was (``smoke``
only), with two build jobs on a machine shared with layout runs. The run took
858 s with a peak of 3.3 GB. Verilator took 431 s to elaborate and convert
the design (3.35 GB) and wrote 351 MB of C++ in 662 files, whose compilation
at ``-O0`` with two jobs took 285 s, and ``smoke`` ran in 122 s. ``smoke``
submits read IDs and no program, so the encoder pool sees reset and idle
inputs only.

``main_path`` and ``ldpc_main_path`` were then run side by side on the same
binary through ``dv/run_top.sh``, with the file lists, C++ optimization and
time scale that ``scripts/gls.py`` had set, so the build was found up to
date. Both passed with no assertion error:

===================  ====  =======  =========  =========  ======  ========
test                 seed  clocks   submitted  completed  checks  time (s)
===================  ====  =======  =========  =========  ======  ========
``main_path``        2     149,481  99         99         197     1,333
``ldpc_main_path``   40    125,090  136        136        463     1,087
===================  ====  =======  =========  =========  ======  ========

``main_path`` programs four pages on every channel at t = 72 through the BCH
encoders and reads them back. In ``ldpc_main_path`` the netlist's LDPC
encoders wrote 32 pages, and all 512 programmed slots were codewords of the
bit-exact model, while the 1,152 decoder jobs of the RTL decoder pool matched
the model. Both tests are now on the ``ring_enc`` line.

The ``stream_main`` build takes every unit of the stream build except the
scheduler and the decoder pool as a netlist, at the stream build's own size:
637,887 cells in the eight netlists, with one netlist of ``pnf_chan`` for the
four channels. The netlists were synthesized from the RTL of commit 24aeb04,
whose RTL is that of the present tree, and the build was made with
``scripts/gls.py --reuse --runs`` and the ``stream_main`` line of
``syn/gls/top_runs.txt``, with ``PNF_BUILD_JOBS=6`` and ``PNF_TIME_SCALE=4``.
Both tests ran through the runner at a low priority beside a run of
``.ci/run``, and went past the runner's wall-clock limit of 7,200 s, which was
then lifted for them. They are judged from their logs by the runner's rule. Both
passed with no assertion error:

=====================  =======  =========  =========  ======  ========
test                   clocks   submitted  completed  checks  time (s)
=====================  =======  =========  =========  ======  ========
``stream_main_path``   114,573  66         66         130     7,485
``stream_review``      87,789   5          5          28      7,103
=====================  =======  =========  =========  ======  ========

``stream_main_path``'s one uncorrectable completion is the read of the erased
page at its end, which the test allows. ``stream_review`` uses channel 1
only.

The bound checkers of the eight units (``pnf_stream_if_chk``,
``pnf_fe_chk``, ``pnf_rrm_chk``, ``pnf_cmpl_chk``, ``pnf_cfg_chk``,
``pnf_dmover_chk`` and ``pnf_bch_enc_chk``) are left out of this build, and
those bound into modules inside them (``pnf_cfg_epoch_chk`` in
``pnf_cfg_chan``, and ``pnf_seq_chk``, ``pnf_phy_if_chk`` and
``pnf_pbuf_chk`` in ``pnf_chan``) bind nothing. The build keeps the checkers of
the scheduler and the decoder pool, ``pnf_stream_owed_chk`` on the top and
the testbench's own checks against the reference model and the PHY model.

The ``stream_sched`` build takes the stream build's scheduler (four channels
of four CEs, 299,447 cells with its parts) as a netlist, synthesized from the
RTL of commit 24aeb04, whose RTL is that of the present tree. It was made
with ``scripts/gls.py --reuse --runs`` and the
``stream_sched`` line of ``syn/gls/top_runs.txt``, with ``PNF_BUILD_JOBS=2``,
beside layouts of the flow. All seven tests ran through the runner, side by
side, with the seeds and watchdogs of ``dv/run_stream.sh``; the whole run took
3,339 s and peaked at 2.8 GB. Every test passed with no assertion error:

========================  =======  =========  =========  ======  ========
test                      clocks   submitted  completed  checks  time (s)
========================  =======  =========  =========  ======  ========
``stream_main_path``      114,573  66         66         130     1,065
``stream_review``         87,789   5          5          28      800
``stream_random``         351,886  560        560        781     2,647
``stream_reset``          61,444   53         14         50      588
``stream_all_features``   303,918  200        200        493     2,329
``stream_retry_swap``     81,839   46         46         162     757
``stream_die_reset``      172,309  114        114        278     1,524
========================  =======  =========  =========  ======  ========

``stream_reset`` resets the block under traffic, so not every submitted
command completes.

The ``stream_dec`` build takes the decoder pool as a netlist with one decoder
(``NUM_DECODERS=1``) in place of the stream build's two, at the stream
build's four channels, so its ports are those of the stream build: 316,156
cells of the decoder and 5,230 of the pool's own logic. The pool was built
smaller to keep the build near the size of the others; a build with two
decoders was not tried. The line of ``syn/gls/top_runs.txt`` names
the unit as ``pnf_bch_dec_pool:NUM_DECODERS=1``: a unit written
``UNIT:NAME=VALUE,...`` is synthesized with those parameters over the
build's own, in a folder named after them. The build was made with
``scripts/gls.py --top-build stream --top pnf_bch_dec_pool:NUM_DECODERS=1
--tests stream_retry_swap stream_all_features`` with ``PNF_BUILD_JOBS=6``.
The decoder's synthesis took 359 s and Verilator 291 s (3.4 GB), and the whole
run 2,001 s with both tests through the runner. ``stream_retry_swap`` reads
pages with injected errors that fail the decoder at the first retry steps
and are corrected at a later one, and checks the error counts against the
reference model; ``stream_all_features`` runs retry loops, suspensions and
plane pairs with traffic. Both passed with no assertion error, every
completion with status success (48 and 206 completions, 481 s and 1,710 s).
With one decoder the clock counts differ from the RTL build, whose pool has
two. Logic that only exists with two decoders (the pick between them and the
sharing of the page-buffer ports) is not covered by this run.

The ``stream_soft`` build takes the soft store (10,330 cells) and the decoder
port arbiter (630 cells, one netlist for the four channels) of the stream
build as netlists, those of their reset checks. It was made at commit
310e338, whose RTL is that of d83483e, with ``scripts/gls.py --reuse
--build-only --runs`` and the ``stream_soft`` line of
``syn/gls/top_runs.txt`` with ``PNF_BUILD_JOBS=2``, and the test was then run
by the same command without ``--build-only`` on the build, which the runner
found up to date. Verilator took 335 s (1.2 GB) with the C++ compilation,
and the test ran in 492 s. ``stream_soft`` passed with no assertion error,
119,444 clocks, 66 of 66 commands completed and 190 checks. Its one
uncorrectable completion is the page with a failing slot, which the test
expects. The bit-exact model matched all 45 decoder jobs, 91 combine jobs
and 13 soft decode jobs, and the 32 programmed slots were codewords. Every
combine read and every decoder load of the soft loop thus went through the
store's netlist, and every LDPC page-buffer access through the arbiter's.
The checkers bound into the two units (``pnf_ldpc_soft_chk`` and
``pnf_dec_port_arb_chk``) are left out of this build.

The ``stream_ldpc`` build takes the LDPC decoder pool as a netlist with one
decoder in place of the stream build's two, at four channels, so its ports
are those of the stream build: 622,099 cells of the decoder and 12,685 of the
pool's own logic. The line of ``syn/gls/top_runs.txt`` names the unit as
``pnf_ldpc_dec_pool:NUM_DECODERS=1``, and the decoder is the netlist of the
reset check. It was made at commit 310e338 in the same two steps as
``stream_soft``, with ``--top-memory 12``. Verilator took 881 s (5.3 GB)
with the C++ compilation, and the test ran in 1,304 s. The unknown ready of
the reset check does not arise here, because Verilator has no X.
``stream_ldpc_main_path`` passed with no assertion error, 134,509 clocks, 52
of 52 commands completed with status success and 167 checks. The bit-exact
model matched all 384 decoder jobs in their results and page-buffer writes,
and the 192 programmed slots were codewords. With one decoder the clock
count differs from the RTL build. The pick between two decoders is not
covered by this run, and the soft input of the decoder is not used by this
test. The checkers bound into the pool and its decoder
(``pnf_ldpc_dec_pool_chk`` and ``pnf_ldpc_dec_chk``) are left out.

``pnf_cfg``, ``pnf_sched``, ``pnf_chan`` and ``pnf_dmover`` are the same RTL
in both builds, with other channel counts, so their netlists at the stream
build's size stand for the ring build's. The ring build's decoder pool
(four decoders) has not been a netlist in a top-level run.

An earlier ``stream_host`` build (``pnf_stream_if``, ``pnf_fe``,
``pnf_rrm`` and ``pnf_cmpl``, 70,296 cells) took 23 minutes. Verilator took
7 minutes (159 s of CPU time, 1.0 GB) and wrote 113 MB of C++ in 177 files,
whose compilation took 16 minutes. Its ``stream_main_path`` ran for 18
minutes (10.5 minutes of CPU time) and was stopped before it ended, so that
run has no result.

The scheduler and the decoder pool of the ring build are listed at full
size (about 420,000 cells, and one module of 312,343 cells for the four
decoders), and neither has been synthesized for the chip. The ring
testbench has the ring geometry built in, so a chip test of a smaller
scheduler is the stream build's run (``stream_sched``, four channels of four
CEs). The decoder pool has no ``T_LIMIT`` of its own, so it cannot be built
for the chip at a lower t without a change of its RTL. ``stream_main_path``
uses every t level, so it needs the full-strength decoder in any case.

Layout
------

``make pnr`` takes units through the stock OpenROAD flow on ASAP7, from the
RTL to a routed and filled layout. Every unit is run from one flow
configuration (``syn/pnr/config.mk``) and one constraint file
(``syn/pnr/pnf_pnr.sdc``). ``syn/pnr/units.txt`` lists each unit with its top
module, the build whose file list it is read from (``ring`` or ``stream``),
its core utilization and any top parameters. ``make pnr`` runs the units of
the list one after another in ``build/pnr/UNIT``, ``make pnr UNIT=name`` runs
one, and ``PNR_JOBS=N`` runs N units side by side in the order of the list.
``NUM_CORES`` sets the flow's threads of one unit (default 2).

The flow reads the RTL with its ``slang`` front end, defines
``PNF_RAM_MACROS`` so that the arrays above 4,096 bits become the macros of
the previous section, synthesizes with ``SYNTH_ARGS = -noabc`` and no adder
map, and times two corners (``CORNERS = WC BC``): the slow one (SS, 0.63 V,
100 C) and the fast one (FF, 0.77 V, 25 C). The macros have one liberty view,
which serves both corners. Placement, clock tree synthesis, the repair of
setup and hold after the clock tree and after global routing, detailed
routing and RC extraction are the flow's own steps with their defaults.

Pins are placed on M4 and M5 one track apart, instead of the default two,
because some units carry thousands of port bits for a few thousand cells
(2,533 bits in ``pnf_sched_event``). The clock tree step routes the root of
the clock with a rule of double spacing (``CTS_NDR_0``), so a pin one track
beside the clock pin leaves a spacing violation at the die edge. Before
global placement, ``syn/pnr/clock_pin.tcl`` moves every pin that lies within
two tracks of the clock pin to the nearest free track of the same edge and
layer. It moved two pins of ``pnf_stream_if`` and would move none of any
other unit, whose clock pins have no other pin within seven tracks in their
placed databases. The layouts made before the script was added are
therefore counted as made from the present configuration.

``pnf_bch_dec_syn`` is placed at 25% utilization, because at 40% its
detailed router still left four violations in its XOR trees after three
hours, and ``pnf_cmpl`` at 25%, because at 40% its global routing ended with
congestion. Every other unit is placed at 40%.

A unit can have settings of its own in ``syn/pnr/UNIT.mk``, named after its
entry in ``syn/pnr/units.txt``, which ``syn/pnr/config.mk`` reads after its
defaults. ``pnf_pbuf`` has one (see "Page buffer" below), and
``pnf_cfg_ch1`` one that sets ``PNF_RAM_MACRO_BITS`` (see "RAM macros for
layout" above). Every other unit is laid out with the same settings.

The detailed router needs far more memory than the steps before it, which
stay under 1.5 GB. It peaked at 16.6 GB for ``pnf_fe``, 10.5 GB for the
scheduler at its reduced size, 7.0 GB for ``pnf_cfg_ch1`` and 1.9 GB for
``pnf_sched_lun``. Three detailed routers side by side ran a machine with
24 GB out of memory, so ``PNR_JOBS`` must be chosen for the memory at
hand. For the runs below, each unit was first run to global routing, and its
detailed routing was started only while the routers already running and the
new one fitted in 21 GB by these figures. In the runs on the present RTL the
detailed router peaked at 14.3 GB for ``pnf_dmover_ch1``, 10.9 GB for
``pnf_sched_ch1_ce2``, 7.4 GB for ``pnf_axi_master``, 4.1 GB for ``pnf_rrm``,
1.6 GB for ``pnf_sched_lun``, 18.9 GB for ``pnf_cmpl``, 17.5 GB for
``pnf_fe``, 12.4 GB for ``pnf_bch_enc_pool_ch1_t8``, 12.2 GB for
``pnf_seq_ce2`` and 8.1 GB for ``pnf_cfg_ch1``. A detailed routing was started only while
the earlier peaks of the routers running and of the new one fitted in 19 GB,
or 21 GB for ``pnf_dmover_ch1``, which started beside the last iterations of
``pnf_axi_master``.

The channel's parts were not held back in this way. The first detailed
routing of ``pnf_seq_ce2`` was stopped by the out-of-memory handler at
8.5 GB, 40% into its first iteration, while the router of ``pnf_pbuf`` and
other builds ran beside it. The router of ``pnf_pbuf`` was stopped in the
same way at 12.8 GB in its second iteration, with the sequencer's router
suspended at 0.7 GB and other builds beside it. The second detailed routing
of ``pnf_seq_ce2``, resumed from its global routing with the same inputs,
ran beside other builds only and was stopped at 11.9 GB in its second
iteration, when a synthesis beside it grew past 20 GB. The page buffer has only
13,674 instances after global routing, but its core, set by the macros, is
43,900 um^2, nearly twice that of ``pnf_fe``.

Constraints
~~~~~~~~~~~

The constraints are those of ``syn/pnf.sdc`` with two changes. Every port
delay is counted from the clock's arrival at one flip-flop of the unit, the
first by instance name (``set_input_delay -reference_pin``), instead of from
the ideal edge at the clock port. ``rst_n`` is timed as an input port like
the others, so every port but the clock has its own minimum and maximum
delay.

======================  =====================================================
constraint              value
======================  =====================================================
clock ``clk``           3,125 ps
reference of the port   clock pin of the unit's first flip-flop by name
delays
input delay, max        938 ps
input delay, min        50 ps
output delay, max       938 ps
output delay, min       0 ps
input drive             ``BUFx2_ASAP7_75t_R``, ``rst_n`` included
output load             4 fF
======================  =====================================================

A flip-flop of the neighbouring unit sits on the same balanced clock tree as
the unit's own, so it sees the clock edge when the reference does. Before
clock tree synthesis the reference sees the ideal edge, as in synthesis, and
afterwards it sees the edge through the unit's own tree, so the port budgets
move with the insertion delay and the input-to-flop hold checks compare like
with like. The minimum input delay stands for the sending flip-flop's
clock-to-output time. The skew between the reference and the real sending
flip-flop is not modelled.

The earlier layouts counted the port delays from the ideal edge and added
80 ps of insertion delay to the minimum input delay. With those constraints
the clock tree step of ``pnf_chan_ce2`` found 5,223 endpoints short of hold,
by up to 442 ps, and that of ``pnf_fe`` 7,171, by up to 344 ps, behind clock
trees over 400 ps deep that reach their RAM macros as well. Both stopped when
the hold repair reached its limit on added buffers (``RSZ-0060``, after
11,131 and 9,244 buffers). With the present constraints the same steps found
156 and 230 endpoints and added 388 and 736 hold buffers.

The reset is released synchronously to ``clk`` outside the unit, so its
release is timed from the port with the data budget. OpenSTA checks recovery
(with the setup checks) and removal (with the hold checks) at every flip-flop
that ``rst_n`` clears or sets.

After the flow, ``syn/pnr/check.tcl`` loads the final layout with its
extracted parasitics and fails the unit unless every signal net with two or
more pins carries wire, the last iteration of the detailed router reports
zero violations and its violation report lists none, and the worst setup and
hold slack are zero or more at both corners. The setup and hold figures
include the recovery and removal checks, which the script also reports on
their own for each corner (the path group ``asynchronous``). A unit without
any recovery or removal check fails, because that means the reset is no
longer timed. A missing layout, parasitics file, router log or violation
report fails the unit, and so does a check that stops before it writes its
verdict. The figures are written to ``build/pnr/UNIT/summary.txt``.

Units
~~~~~

A unit under 40,000 cells is laid out whole. The cell counts below are those
of ``make synth``, made at commit 84bd92b.

======================  ==========  ==========================================
unit                    cells       layout
======================  ==========  ==========================================
``pnf_sched_lun``       1,540       whole
``pnf_sched_event``     5,670       whole
``pnf_rrm``             5,258       whole
``pnf_ring_if``         27,025      whole
``pnf_axi_master``      17,554      whole
``pnf_cmpl``            24,840      whole, with four ``fakeregfile_128x64``
``pnf_fe``              35,011      whole, with 16 ``fakeregfile_128x64``
======================  ==========  ==========================================

Larger units are laid out at reduced sizes or as their parts, where one of
these is under 40,000 cells. The counts below were taken with
``syn/syn_unit.sh`` at the given parameters, before the LDPC work.

======================  ======================================  ==========  ===========================
unit                    laid out as                             cells       macros
======================  ======================================  ==========  ===========================
``pnf_sched``           ``NUM_CH=1``, ``NUM_CE=2``,             29,250
                        ``NUM_TAGS=16``
``pnf_dmover``          ``NUM_CH=1``                            30,562      one ``fakeram7_256x256``
``pnf_cfg``             ``NUM_CH=1``                            13,546      one ``fakeram7_256x32``,
                                                                            four ``fakeregfile_128x64``
``pnf_chan``            ``pnf_seq``, ``NUM_CE=2``               35,234
\                       ``pnf_phy_if``                          2,852
\                       ``pnf_pbuf``                            6,221       six ``fakeram7_256x256``
``pnf_bch_dec``         ``pnf_bch_dec_syn``                     24,745
\                       ``pnf_bch_dec_fix``                     8,289
\                       ``pnf_bch_dec_bm``, ``T_LIMIT=16``      27,302
\                       ``pnf_bch_dec_chien``, ``T_LIMIT=8``    19,124
``pnf_bch_enc_pool``    ``NUM_CH=1``, ``NUM_ENCODERS=1``,       38,486
                        ``T_LIMIT=8``
``pnf_ldpc_dec``        ``pnf_ldpc_dec_rd``                     5,140
\                       ``pnf_ldpc_dec_llr``                    220
\                       ``pnf_ldpc_dec_soft``                   2,846
\                       ``pnf_ldpc_dec_fill``                   8,433
\                       ``pnf_ldpc_dec_wb``                     18,152
``pnf_ldpc_soft``       whole                                   10,607      nine ``fakeram7_256x256``
``pnf_dec_port_arb``    whole                                   632
======================  ======================================  ==========  ===========================

The flow's own synthesis of the present RTL in ``make pnr`` gave 1,699 cells
for ``pnf_sched_lun``, 10,249 for ``pnf_rrm``, 21,047 for ``pnf_axi_master``,
40,178 for ``pnf_cmpl``, 46,386 for ``pnf_fe``, 31,900 for the scheduler at
its reduced size, 37,351 for the data mover at one channel and 36,008 for the
sequencer at two CEs. The pool row above is of this synthesis as well. The
configuration bank at one channel gave 58,156 cells with its two soft tables
in flip-flops (see "Configuration bank" above), and 58,863 at one channel of
two CEs, because the tables do not depend on ``NUM_CE``; with the tables as
macros (``syn/pnr/pnf_cfg_ch1.mk``) it gives 16,864 cells and seven macros,
one ``fakeram7_256x32`` and six ``fakeregfile_128x64``. Each slot of the
encoder pool now holds an LDPC encoder beside its BCH encoder, so at one
encoder and ``T_LIMIT=32`` the pool is past 40,000 cells, and at
``T_LIMIT=8`` with the eight channels' page-buffer ports it gave 44,135. It
is laid out at one channel and ``T_LIMIT=8``, which keeps one BCH encoder,
one LDPC encoder and the pool's dispatch and port logic.

The LDPC decoder (622,099 cells) is laid out as the parts of its slot path:
the page-buffer reader (``pnf_ldpc_dec_rd``), the hard and soft input stages
(``pnf_ldpc_dec_llr``, ``pnf_ldpc_dec_soft``), the fill of the channel-value
columns (``pnf_ldpc_dec_fill``) and the write-back (``pnf_ldpc_dec_wb``).
The counts of these rows were taken with ``syn/syn_unit.sh`` on the present
RTL. The core (``pnf_ldpc_dec_core``, about 550,000 cells at seven
circulants per clock and 118,170 at one) and the store of channel values
(``pnf_ldpc_dec_store``, 21,425 cells and 21 RAMs that would become 147
register-file macros) are not laid out, and neither is a rotator alone, which
holds no flip-flop from which the port budget could be counted. The soft store
(``pnf_ldpc_soft``) is laid out whole at the ring build's size, its 2,304 x 256
store built from nine ``fakeram7_256x256`` stacked by depth (see "Runs not
finished" for its result). The decoder port
arbiter (``pnf_dec_port_arb``) of one channel has 1,583 port bits for its few
hundred cells, so it is laid out at 10% utilization, the least that places its
pins.

``pnf_chan`` holds no logic of its own. It contains three instances, the
sequencer (``pnf_seq``, with the scrambler ``pnf_scram`` inside it), the PHY
interface (``pnf_phy_if``) and the two page buffers (``pnf_pbuf``), wired
port to port, so it is laid out as these three parts. Their counts above are
those of the flow's own synthesis in ``make pnr``, macros included. In the
same synthesis the sequencer has 91,980 cells at the ring build's eight CEs
and 54,730 at four, so it is laid out at two. There it keeps four of its 16
LUN contexts, and its choice among the contexts is shorter than at full
size. The PHY interface, at eight CEs, and the page buffers, which do not
depend on ``NUM_CE``, are laid out whole at the ring build's sizes.

The scheduler is laid out whole at one channel of two CEs (four LUNs) and
16 tags. Its parts were laid out on their own before, but their dies were
set by their thousands of port bits, and the logic of ``pnf_sched`` itself,
which holds the full-size critical path, was in no layout. The reduced size
keeps every stage of the scheduler but shortens the selection of a LUN
(four LUN states instead of 128, and no channel selection) and of a tag
(16 entries instead of 256) in the copy, commit, retire and pick stages, so
its paths are shorter than at full size. At full size ``make synth`` gives
``pnf_sched`` a worst setup slack of +606 ps between flip-flops, from the
event register to a channel's bank count (28 stages), and the reduced size
gave +1,690 ps on the same kind of path in synthesis (27 stages).
The layout of the present RTL gives +545 ps overall, from the soft store's
grant (``soft_sched_grant[0]``, an input with the port budget) to a LUN state
(``g_lun[0].u_lun.lun_q``).

``T_LIMIT`` is the largest t that an encoder or a decoder stage is built for,
72 by default. An encoder keeps one division stage and one product stage per
eight of t, so ``T_LIMIT=8`` keeps one of the nine. The Berlekamp-Massey
stage keeps ``T_LIMIT`` + 1 locator coefficients with their multipliers, and
the Chien stage evaluates a locator of that length at the same 64 positions
per clock. A unit built with a lower limit handles only the levels up to it,
and its layout is run for timing and area alone. At the default the units are
unchanged. The ``bch_enc`` suite passed after the change (82 passed, 0
failed), and so did the ``bch_dec`` suite, built by hand with two compile jobs
instead of the eight of its script and run with its own vectors and seed (110
passed in the ring geometry, 94 in the stream geometry, none failed). At full
size the Berlekamp-Massey stage has 119,620 cells. The Chien stage was not
synthesized alone at full size, and the decoder's other three stages leave
about 160,000 of its 312,343 cells to it.

The stream interface (``pnf_stream_if``, 14,973 cells in
``make synth-stream``) is listed whole, read from the stream build's file
list.

Page buffer
~~~~~~~~~~~

A page buffer of 576 words of 256 bits is built from three
``fakeram7_256x256`` stacked by depth, so ``pnf_pbuf`` holds six macros of
33.25 x 84 um and a few thousand cells of port selection and read return.
Each macro has its 525 signal pins on M4 along its left edge, one every
three M4 tracks. The three macros of a buffer share their address, write
enable and write data, and their read data meet in one multiplexer.

The unit's settings are in ``syn/pnr/pnf_pbuf.mk``:

==========================  ==================================================
setting                     value
==========================  ==================================================
``MACRO_PLACEMENT_TCL``     ``syn/pnr/pnf_pbuf_macros.tcl``
``CORE_ASPECT_RATIO``       1.65 (core of 163 x 269 um at 40%)
``MACRO_ROWS_HALO_X``       5 um, instead of the platform's 2 um
``PLACE_PINS_ARGS``         left and right edges excluded
==========================  ==================================================

``syn/pnr/pnf_pbuf_macros.tcl`` places the macros before the flow's macro
placer runs, which then finds every macro fixed and places none. Each buffer
fills one column of three macros, 4 um apart and 2 um from the core edge,
the first buffer at the left edge and the second at the right. The left
column is mirrored (``MY``), so the pin edges of both columns face the logic
between them. In a column each bit's address and write data pins line up, so
those nets run straight along the column, and the read data of the three
macros reach their multiplexer from one side. The core is made tall enough
for three macros in a column at the usual 40% utilization. The standard cell
rows, and with them the core's M5 power stripes, stop 5 um from a macro's
sides, which leaves room beside the pin edges for the M4 wires to turn onto
M5. The ports are kept off the left and right edges, where they would sit
behind the macros.

The flow of this version has no setting for the channel between macros
(``MACRO_PLACE_CHANNEL``), so the gaps are set by the placement script.
``MACRO_PLACE_HALO`` stays at 2 um, because the flow's macro placer, which
is the only step that reads it, places no macro here.

With these settings ``make pnr UNIT=pnf_pbuf`` ended global routing with no
overflow (13.7% of the routing resources used, M3 the most at 34.7%), where
``pnf_chan`` at one CE had ended congested with the flow's own macro
placement. No run was made with only some of the settings, so it is not
known which of them the routing needs. The detailed routing of the page
buffer did not end in three runs (see "Runs not finished").

Layout results
~~~~~~~~~~~~~~

The table gives every unit that ``make pnr`` took to the end of the flow
with the present constraints. Cells and area count the standard cells and
macros of the final layout, including the buffers and hold cells that the
flow added, and leave out fill, decap and tap cells. Slack is the worst over
all endpoints of the extracted layout, at the slow (WC) and the fast (BC)
corner. The run time is the sum of the flow's steps, and the detailed router's
share is given beside it.

The first ten rows were laid out from the present RTL. ``pnf_sched_ch1_ce2``
and ``pnf_dmover_ch1`` ran with ``NUM_CORES=3``, and ``pnf_axi_master``,
``pnf_rrm``                  and ``pnf_sched_lun`` with 2, up to three layouts side by side
beside test builds, with the test builds made the out-of-memory handler's
first choice. ``pnf_cmpl``, ``pnf_cfg_ch1`` and ``pnf_seq_ce2`` ran with
``NUM_CORES=3``, and ``pnf_fe`` and ``pnf_bch_enc_pool_ch1_t8`` with 2, up
to four layouts side by side, each detailed routing started only while the
earlier router peaks of the routers running and of the new one fitted in
20 GB. ``pnf_cmpl`` and ``pnf_seq_ce2`` went on from global routings of the
same RTL and settings made before, so their run times add the steps of those
runs. The next nine rows are units whose RTL has not changed since their
layout, so they hold for the present RTL as well. Each of these ran with
``NUM_CORES=2`` up to global routing and with 2 or 3 from detailed routing
on, with at most two other layouts beside it. ``pnf_phy_if`` ran with
``NUM_CORES=2`` through the whole flow, and ``pnf_ldpc_enc`` beside one other
layout and test builds, with its detailed router peaking at 9.0 GB. The last
five rows are the decoder's parts and the port arbiter, laid out from the
present RTL with ``NUM_CORES=2``, up to three layouts side by side beside test
builds and the synthesis runs.

===========================  ======  ==========  ======  ========  ========  ========  ========  ==========  =========  ===============
unit                         cells   area        util.   setup WC  hold WC   setup BC  hold BC   router      wire       run time (min),
                                     (um^2)      (%)     (ps)      (ps)      (ps)      (ps)      violations  (um)       detailed router
===========================  ======  ==========  ======  ========  ========  ========  ========  ==========  =========  ===============
``pnf_sched_ch1_ce2``        33,518  4,482       41.9    545       46.5      1,373     25.4      0           157,603    79, 56
``pnf_dmover_ch1``           39,157  8,109       41.4    727       51.0      1,188     37.0      0           187,278    77, 47
``pnf_axi_master``           22,358  3,041       42.8    1,121     59.8      1,685     47.1      0           80,830     47, 33
``pnf_rrm``                  11,891  1,460       43.7    742       46.8      984       36.2      0           42,798     29, 22
``pnf_sched_lun``            2,446   272         49.9    790       52.6      1,041     44.1      0           6,977      7, 4
``pnf_cmpl``                 49,507  7,326       27.9    960       29.2      1,642     22.4      0           355,759    91, 62
``pnf_cfg_ch1``              21,939  4,585       43.7    1,170     64.4      1,685     6.1       0           167,871    51, 39
``pnf_seq_ce2``              39,583  5,023       42.7    667       50.3      976       36.1      0           173,228    79, 55
``pnf_fe``                   49,617  11,237      41.5    921       33.5      1,071     23.4      0           348,966    108, 70
``pnf_bch_enc_pool_ch1_t8``  36,674  5,306       40.2    1,220     58.2      1,703     23.5      0           206,846    92, 70
``pnf_ring_if``              32,775  4,514       41.7    632       46.3      957       35.6      0           126,802    63, 43
``pnf_bch_dec_bm_t16``       26,476  3,460       38.9    1,048     22.3      1,163     26.2      0           138,472    40, 25
``pnf_bch_dec_syn``          26,671  3,926       26.2    1,263     59.2      1,740     44.1      0           275,932    57, 43
``pnf_bch_dec_chien_t8``     19,930  3,011       41.8    700       40.2      1,493     37.8      0           302,565    67, 54
``pnf_stream_if``            18,966  2,574       44.5    1,030     38.3      1,149     38.1      0           69,166     36, 24
``pnf_bch_dec_fix``          11,130  1,571       41.6    929       41.8      1,108     37.7      0           47,297     23, 16
``pnf_sched_event``          8,572   926         49.4    738       40.2      1,014     41.9      0           38,965     18, 12
``pnf_phy_if``               3,566   444         46.6    1,464     40.1      1,830     40.9      0           11,186     7, 5
``pnf_ldpc_enc``             25,706  3,636       40.4    1,386     68.2      1,756     31.0      0           155,710    144, 118
``pnf_ldpc_dec_fill``        8,409   1,253       41.7    1,211     53.1      1,695     32.3      0           46,307     39, 31
``pnf_ldpc_dec_rd``          5,755   822         41.9    1,287     44.9      1,775     43.5      0           23,145     17, 12
``pnf_ldpc_dec_soft``        3,415   405         41.8    1,545     39.5      1,837     37.6      0           13,078     15, 12
``pnf_dec_port_arb``         1,397   116         11.5    652       53.8      957       31.1      0           8,130      4, 2
``pnf_ldpc_dec_llr``         550     63          48.9    1,846     30.4      2,037     38.3      0           1,193      3, 1
===========================  ======  ==========  ======  ========  ========  ========  ========  ==========  =========  ===============

Their recovery and removal slack, which the setup and hold figures above
include, were:

===========================  =============  =============  =============  =============
unit                         recovery WC    removal WC     recovery BC    removal BC
                             (ps)           (ps)           (ps)           (ps)
===========================  =============  =============  =============  =============
``pnf_sched_ch1_ce2``        1,442          47.9           1,844          49.1
``pnf_dmover_ch1``           1,468          51.0           1,820          50.6
``pnf_axi_master``           1,898          59.8           2,040          51.7
``pnf_rrm``                  1,524          46.8           1,870          48.5
``pnf_sched_lun``            1,854          52.6           2,022          49.8
``pnf_cmpl``                 1,249          29.2           1,719          36.5
``pnf_cfg_ch1``              1,456          118.8          1,804          71.6
``pnf_seq_ce2``              1,359          50.3           1,785          57.4
``pnf_fe``                   1,350          33.5           1,775          33.8
``pnf_bch_enc_pool_ch1_t8``  1,866          77.3           2,029          65.5
``pnf_ring_if``              1,627          55.6           1,892          54.6
``pnf_bch_dec_bm_t16``       2,134          22.3           2,165          26.2
``pnf_bch_dec_syn``          1,932          59.2           2,060          53.6
``pnf_bch_dec_chien_t8``     2,031          40.2           2,117          38.5
``pnf_stream_if``            1,546          38.3           1,871          39.8
``pnf_bch_dec_fix``          2,039          41.8           2,124          39.8
``pnf_sched_event``          2,060          40.2           2,133          41.9
``pnf_phy_if``               1,981          66.5           2,094          55.3
``pnf_ldpc_enc``             1,938          75.8           2,064          53.9
``pnf_ldpc_dec_fill``        2,133          53.1           2,163          47.5
``pnf_ldpc_dec_rd``          2,027          44.9           2,118          43.5
``pnf_ldpc_dec_soft``        2,164          39.5           2,176          40.5
``pnf_dec_port_arb``         2,170          53.8           2,179          49.4
``pnf_ldpc_dec_llr``         2,184          30.4           2,183          38.3
===========================  =============  =============  =============  =============

The clock tree step's hold repair and the detailed router went as follows.

===========================  ==============  ============  ==================================================
unit                         hold endpoints  hold buffers  router violations after each iteration
                             after the
                             clock tree
===========================  ==============  ============  ==================================================
``pnf_sched_ch1_ce2``        0               0             9,024, 1,221, 797, 9, 4, 4, 0
``pnf_dmover_ch1``           0               0             9,064, 828, 416, 6, 0
``pnf_axi_master``           0               0             4,536, 289, 99, 4, 4, 0
``pnf_rrm``                  0               0             2,986, 373, 233, 4, 0
``pnf_sched_lun``            0               0             347, 49, 39, 0
``pnf_cmpl``                 0               0             11,512, 1,313, 676, 12, 1, 1, 0
``pnf_cfg_ch1``              0               0             5,733, 585, 326, 1, 0
``pnf_seq_ce2``              0               0             9,238, 845, 495, 6, 0
``pnf_fe``                   129             186           11,292, 824, 285, 8, 1, 1, 0
``pnf_bch_enc_pool_ch1_t8``  0               0             12,999, 2,413, 1,655, 63, 6, 2, 2, 0
``pnf_ring_if``              0               0             6,623, 511, 185, 0
``pnf_bch_dec_bm_t16``       0               0             2,985, 260, 95, 0
``pnf_bch_dec_syn``          0               0             5,293, 965, 790, 19, 1, 1, 0
``pnf_bch_dec_chien_t8``     0               0             5,769, 1,872, 1,459, 23, 1, 1, 0
``pnf_stream_if``            0               0             3,587, 288, 120, 4, 1, 1, 0
``pnf_bch_dec_fix``          0               0             2,298, 150, 89, 7, 3, 3, 0
``pnf_sched_event``          0               0             2,132, 312, 177, 1, 1, 0
``pnf_phy_if``               0               0             583, 88, 36, 0
``pnf_ldpc_enc``             0               0             10,364, 1,897, 1,576, 52, 6, 6, 0
``pnf_ldpc_dec_fill``        0               0             3,142, 625, 389, 2, 0
``pnf_ldpc_dec_rd``          0               0             1,044, 147, 48, 3, 3, 0
``pnf_ldpc_dec_soft``        0               0             981, 159, 80, 6, 6, 0
``pnf_dec_port_arb``         0               0             216, 33, 17, 0
``pnf_ldpc_dec_llr``         0               0             72, 0
===========================  ==============  ============  ==================================================

Runs not finished
~~~~~~~~~~~~~~~~~

``pnf_chan`` is now laid out as its three parts (see "Units" above). Whole,
it had no layout. At ``NUM_CE=2`` its global routing passed, but the
detailed router was stopped by the out-of-memory handler of a machine with
24 GB in both runs, the second time while it ran alone, at a peak of 24.4 GB
in its first iteration. At ``NUM_CE=1`` the die keeps the six
``fakeram7_256x256`` of the two page buffers, and global routing ended with
congestion at 40% and at 25% utilization (530 and 452 overflows, most of them
on M6 and M4), with the macros placed by the flow's macro placer. The layers
were used to 18.5% and 10.9% on average, so the congestion was local and did
not ease with utilization.

Of the parts, ``pnf_phy_if`` and ``pnf_seq_ce2`` passed (see the tables
above). ``pnf_pbuf`` passed global routing as well, and its first detailed routing was stopped in the
same way after a first iteration that left 3,698 violations. Its second,
resumed from its global routing with the same inputs, left 3,698 and then
699 violations after its first two iterations and ended with the process
that ran it. The third, resumed the same way with ``NUM_CORES=4``, left 699
violations after its second iteration and was stopped by the out-of-memory
handler at 14.2 GB beside a run of ``.ci/run``. It is a miss, and its best
figure is that of global routing in the table below.

The units below were taken through global routing with the present
constraints, but their detailed routing was not run to the end.
The figures are those of the global routing step, with estimated
parasitics at the slow corner. Instances include tap cells and the buffers
that the flow added, and the macros of ``pnf_pbuf``.

========================  ======  ==========  ==========  ==========
unit                      util.   instances   setup (ps)  hold (ps)
                          (%)
========================  ======  ==========  ==========  ==========
``pnf_chan_ce2``          40      56,048      610         1.3
``pnf_pbuf``              40      13,674      874         20.4
========================  ======  ==========  ==========  ==========

``pnf_chan_ce2`` is no longer in ``syn/pnr/units.txt``.

The decoder's write-back (``pnf_ldpc_dec_wb``, 18,152 cells) passed global
routing twice, at 40% utilization (18,797 instances, setup +578 ps and hold
+45.0 ps) and at 25% (19,323 instances, setup +539 ps and hold +45.0 ps). Its
first detailed routing left 11,471, 2,947 and 2,812 violations after its
first three iterations and was stopped to give the soft store's router the
machine's memory. The second left 10,344 violations after its first iteration
and was stopped for time. It is a miss.

The soft store (``pnf_ldpc_soft``) was laid out four times, with its nine
macros in two columns at the core's left and right edges
(``syn/pnr/macro_columns.tcl``).

* At 35% utilization and an aspect ratio of 3, its detailed router, with two
  threads beside another layout, was stopped by the out-of-memory handler at
  19.3 GB, 40% into its first iteration.
* At 50% and an aspect ratio of 4, with four threads and alone, it ended
  with every net routed and no violation (4,411, 423, 184, 8 and 0 after the
  five iterations, peak 14.3 GB). The layout has 20,208 cells and macros and
  27,617 um^2. Setup slack is +879 ps (WC) and +1,084 ps (BC), and recovery
  and removal slack are positive, but hold slack at the fast corner is
  -27.7 ps (total -298 ps, +22.9 ps at the slow corner). The three worst
  paths end at macro inputs (the chip enable and the address). On the worst
  of them the clock reaches the macro through one buffer and 148 ps of wire,
  about 90 ps after it reaches the flip-flop that starts the path, and the
  hold repair of the clock tree step (342 endpoints, 740 buffers) was made
  before that wire existed.
* With a hold margin of 60 ps the clock tree step's repair stopped at its
  buffer limit after 4,844 buffers.
* With a hold margin of 30 ps (``syn/pnr/pnf_ldpc_soft.mk``) the detailed
  router left 4,372 and 365 violations after its first two iterations and
  was then stopped by the out-of-memory handler, which was set to take it
  first, when ``.ci/run`` started beside it.

It is a miss, and its best figure is that of the second layout.

``pnf_cmpl`` ended global routing with congestion at 40% (156 overflows, most
of them on M6 and M4, beside its four ``fakeregfile_128x64``) and passed it at
25%. The detailed router of
``pnf_bch_dec_syn`` at 25% ended with no violation after seven iterations.

Earlier runs
~~~~~~~~~~~~

Before the port delays were counted from a flip-flop of the unit, the units
below were laid out with port delays counted from the ideal edge, a minimum
input delay of 130 ps (50 ps for ``pnf_rrm``) and ``NUM_CORES`` of 2 or 3
beside test builds at a load average of 25 to 30. They are not counted as
passed with the present constraints.

=====================  ==========================================================
unit                   result
=====================  ==========================================================
``pnf_sched_lun``      passed: 2,431 cells, setup +769 ps and hold +26.6 ps (WC);
                       passed again with the present constraints
``pnf_sched_event``    passed: 8,571 cells, setup +754 ps and hold +15.3 ps (WC);
                       passed again with the present constraints
``pnf_rrm``            passed: 7,472 cells, setup +768 ps and hold +9.2 ps (WC);
                       passed again with the present constraints
``pnf_bch_dec_fix``    passed: 11,166 cells, setup +926 ps and hold +30.6 ps (WC);
                       passed again with the present constraints
``pnf_sched_chan``     every net routed and every slack positive, but two M5
                       spacing violations at the ``clk`` pin after 64 router
                       iterations in its second run (15% utilization); now
                       laid out inside the whole scheduler
``pnf_bch_dec_syn``    four violations left after three hours of detailed
                       routing at 40% (50 ps minimum input delay), and a
                       second run stopped in the detailed router; passed at
                       25% with the present constraints
``pnf_sched_pick``     stopped at the start of the detailed router (setup
                       +177 ps, hold +24.1 ps after global routing); now laid
                       out inside the whole scheduler
``pnf_stream_if``      stopped in the first iteration of the detailed router
                       (setup +994 ps, hold +17.6 ps after global routing);
                       with the present constraints, two M5 spacing
                       violations between the ``clk`` pin and the input pins
                       one track beside it (``dmover_hmem_aw[19]`` and
                       ``dmover_hmem_aw[45]``) in its first run, and passed
                       once ``syn/pnr/clock_pin.tcl`` moved those pins
``pnf_axi_master``     stopped in the clock tree step (``RSZ-0060``) with a
                       50 ps minimum input delay; passed with the present
                       constraints
``pnf_ring_if``        stopped in its first minutes; passed with the present
                       constraints
=====================  ==========================================================

The flow warns (STA-1111) that the fast library's XOR, XNOR and half-adder
cells carry timing arcs that the slow library's cells lack. These warnings
do not leave the fast corner on the slow tables: an ``XOR2x1_ASAP7_75t_R``
driving 2 fF timed in OpenSTA with both libraries gave 38.6 ps at WC and
17.4 ps at BC, in the same ratio as a ``NAND2x1_ASAP7_75t_R`` (21.8 ps and
9.6 ps).

Not run
-------

The following was not run:

* layout (``make pnr``) with the present constraints of every unit but those
  in the layout results, so the synthesis figures above carry no wire, clock
  tree or placement effect, and the ring and stream tops at any size;
* the fast corner, and hold after clock tree synthesis, outside the layout
  results;
* recovery and removal checks of ``rst_n`` in synthesis;
* ``pnf_bch_dec_pool`` as one flat module, which had not finished its coarse
  optimization after 31 minutes and was replaced by the decoder and its four
  stages on their own and by the top-level run;
* the Chien stage alone at full size, stopped after about seven minutes of
  generic synthesis to free the machine;
* the default ABC script on ``pnf_sched_table``;
* a gate-level simulation with timing (SDF) or of a routed netlist;
* the reset check of the ring build's scheduler at full size and of a
  decoder pool with more than one decoder;
* top-level tests of the ring build with ``pnf_cfg``, ``pnf_sched``,
  ``pnf_chan``, ``pnf_dmover`` or the decoder pool as netlists, the ring
  build's encoder pool as a netlist in any test but ``smoke``, and tests of
  the stream build with its decoder pool as a netlist at its full size of two
  decoders.
