LDPC code and decoder
=====================

A slot can be protected by a quasi-cyclic LDPC code instead of BCH. The code
is chosen per operation by the descriptor's ``t_level`` field: 1 to 9 select
BCH at t = 8 x ``t_level`` and 10 (``ECC_LDPC`` in ``pnf_pkg``) selects LDPC.
A page must be read with the code it was programmed with. A read with the
other code fails to decode in every slot and completes UNCORRECTABLE after its
recovery.

Code
----

The parity-check matrix H is built from a base matrix of 7 block rows and 64
block columns with circulant size Z = 144, so a codeword has n = 9,216 bits
and the rate is 57/64. Block columns 0 to 56 carry the 8,208 message bits
(1,024 data bytes and 2 metadata bytes) and block columns 57 to 63 the 1,008
parity bits (126 bytes). An LDPC slot therefore has the layout of a t = 72
BCH slot, and the parity fills it to the last bit.

A base entry is either empty (an all-zero block) or a shift s from 0 to 143.
The block of shift s is the 144 x 144 identity rotated so that row k has its
one in column (k + s) mod 144. Check k of block row r therefore contains
variable 144c + ((k + s(r, c)) mod 144) for every block column c with an entry
in row r.

Each message block column has three entries, in three block rows of which no
two are adjacent, counting row 6 and row 0 as adjacent. The parity part has the
dual-diagonal form:

* block column 57 has shift 1 in rows 0 and 6 and shift 0 in row 3;
* block column 58 + j (j = 0 to 5) has shift 0 in rows j and j + 1.

Two consecutive block rows therefore share exactly one block column, 58 + r
between rows r and r + 1 and column 57 between row 6 and row 0 of the next
iteration, and no message column.

The message rows and shifts are the constant table below. It is written,
together with the package ``pnf_ldpc_code_pkg``, by ``scripts/ldpc_code.py``
from a fixed seed. The generator rejects every choice that closes a 4-cycle
and keeps the choice that closes the fewest 6-cycles.

.. include:: ldpc_table.rst

Bit order
~~~~~~~~~

The codeword bit stream is the slot bytes in order, each byte most significant
bit first, as for BCH. Bit j of the stream (j = 0 to 9,215) is variable j of
H, in block column j / 144 at position j mod 144. Bits 0 to 8,207 are the
message (slot bytes 0 to 1,025) and bits 8,208 to 9,215 the parity (slot bytes
1,026 to 1,151).

Encoding
~~~~~~~~

With lambda_r the sum over the message columns of row r of the rotated message
blocks, the parity blocks follow by accumulation:

* p_0 (block column 57) is the sum of lambda_0 to lambda_6;
* p_1 (column 58) is lambda_0 plus p_0 rotated by 1;
* p_(r+1) is lambda_r plus p_r for r = 1 to 5, plus p_0 for r = 3.

Here the block v rotated by s is the vector whose element k is element
(k + s) mod 144 of v, and row 6 holds by construction.

Encoder
-------

Each slot of the encoder pool (``pnf_bch_enc_pool``) holds an LDPC encoder
(``pnf_ldpc_enc``) beside its BCH encoder, so the ring and stream builds both
have two. A slot runs one job at a time. The pool gives a job to the
lowest-numbered slot whose two encoders are both idle, and a job with
``t_level`` equal to ``ECC_LDPC`` starts that slot's LDPC encoder. The job,
done and page buffer ports of the pool are those of the BCH encoder pool, and
the two encoders of a slot share the slot's page buffer client.

Datapath
~~~~~~~~

The encoder reads slot words 0 to 32 of the job's buffer in order, exactly as
the BCH encoder does: at most two words are reserved, counting reads in
flight and words not yet used, and read data is captured ``PBUF_RD_LATENCY``
clocks after each accepted read. The message is taken 64 bits per clock in
129 beats. The last beat holds only bytes 1,024 and 1,025, which are also
kept for the write of word 32.

A gearbox collects the beats in 16-bit units and passes on one 144-bit block
column as soon as it is complete, which happens four times in nine beats.
Column 56 is completed by the metadata beat. The column is registered together
with the block rows and shifts of its three entries, looked up from
``LDPC_BASE_VALID`` and ``LDPC_BASE_SHIFT`` of ``pnf_ldpc_code_pkg``. In the
next clock three 144-bit rotators, each eight levels of two-input
multiplexers, rotate the column by the three shifts, and each result is added
into lambda_r of its row. Because the three rows of a column differ, every
lambda_r takes at most one term per clock.

One clock after the last column has been added, p_0 is formed as the sum of
the seven lambda_r and written to the parity register. In the clock after
that, p_1 to p_6 follow by accumulation as given under Encoding and are
written beside it. The encoder then writes slot words 32 to 35 in order. Word
32 carries the two metadata bytes in lanes 0 and 1 and the parity from lane
2, and the 1,008 parity bits end on the last bit of byte 1,151, so no FFh
padding is written.

A job takes 140 clocks from job acceptance to done acceptance without
back-pressure, measured in the ``ldpc_enc`` suite with ``+smooth``. It uses the page buffer port for 33 reads
and four writes, as a BCH job does. Reset drops a job in flight with the same
outcome as for the BCH encoder.

Checks and tests
~~~~~~~~~~~~~~~~

``pnf_ldpc_enc_chk`` is bound to every ``pnf_ldpc_enc``. It asserts that the
encoder is idle and quiet in reset and while idle, that a job starts only on
an idle encoder and with ``t_level`` equal to ``ECC_LDPC``, that requests and
the finished job hold their payload until accepted, that every request names
the job's channel and buffer, that reads go to slot words 0 to 32 in order and
then writes to words 32 to 35 in order, and that the finished job equals the
job taken and follows the fourth write. The pool's checker
(``pnf_bch_enc_chk``) accepts ``ECC_LDPC`` as a job level.

``dv/unit/ldpc_enc/run.sh`` builds the pool with both codes and runs it. The
expected words are made at test time by the reference model
(``dv/refmodel/pnf_ldpc_ref.py``), which builds H from the table above and
encodes by accumulation. Every expected codeword is checked for H c = 0 with
numpy, and its parity against the systematic solution of H_p p = H_m m over
GF(2) in galois, before the simulation starts. There are twelve LDPC messages (all zeros, all FFh and ten
random) and nine BCH vectors at ``t_level`` 1, 5 and 9 from the BCH
encoder's generator. The testbench models each channel's page buffer port
with random ready stretches and holds back the done port at random. It runs
every LDPC message alone, then all of them at once in both slots, then BCH and
LDPC jobs side by side in both orders, every vector once in random slots, and
six resets under mixed traffic with a job offered in the first clock after
each. It checks words 32 to 35 of every finished slot, reports whether each
slot ran LDPC jobs beside a BCH job and beside an LDPC job, and at the end
checks that no other word of any buffer has changed.

Synthesis
~~~~~~~~~

One encoder was synthesized on its own with ``syn/syn_unit.sh pnf_ldpc_enc
rtl/pnf_ring.f`` at 3,125 ps, before placement, as described in the Synthesis
and timing document. No endpoint fails. The worst reg-to-reg path runs from
the registered lane of a column through its rotator into lambda_r. The
figures of the whole pool are given in the Synthesis and timing document,
section Results.

.. list-table::
   :header-rows: 1

   * - module
     - cells
     - flip-flops
     - area (um^2)
     - reg-to-reg slack (ps)
     - worst slack (ps)
     - worst path
   * - ``pnf_ldpc_enc``
     - 25,038
     - 2,934
     - 3,373
     - 2,363
     - 1,628
     - reg2out: ``rd_word_q[2]`` to ``enc_pool_req[265]``

Decoder algorithm
-----------------

The decoder runs layered normalized min-sum. The results below are defined
by the strict sequential schedule, in which each block row (layer) reads the
posteriors after every update of the layers before it. The hardware must give
exactly these results, whatever its pipeline does.

Values
~~~~~~

======================  ======  =================================================
value                   width   form
======================  ======  =================================================
channel LLR             4 bits  sign and magnitude, -7 to +7
posterior L_v           7 bits  two's complement, saturated to -63 to +63
check message R_cv      5 bits  saturated to -15 to +15
======================  ======  =================================================

A positive value favours bit 0 and a negative one bit 1. The hard decision of
a value x is 1 when x < 0 and 0 otherwise, so zero decides 0.

For a hard job, the channel LLR of a bit b read from the page buffer is
+m for b = 0 and -m for b = 1, with m the job's hard magnitude (1 to 7). A
magnitude of 0 is taken as 1, because with a zero LLR every bit would decide 0
and the all-zero word would pass every check.

For a soft job, each bit comes from the soft store as a sign s and a strobe
count c (0 to 6), and its channel LLR is (1 - 2 x s) x m[c], with m the job's
table of seven magnitudes. A magnitude of 0 is taken as 1 here too.

Iteration
~~~~~~~~~

At the start of a job every L_v is the channel LLR and every R_cv is 0. An
iteration runs layers 0 to 6 in order. In layer r, for each of the 144 checks
c of the layer:

1. For every variable v of c, Q_v = sat63(L_v - R_cv).
2. The sign product S is the exclusive OR of the signs of all Q_v of c, the
   sign of Q being 1 when Q < 0.
3. m1 is the smallest ``|Q_v|`` of c and m2 the second smallest (m2 = m1 when the
   smallest value occurs twice).
4. For every v, the magnitude is m2 if ``|Q_v|`` = m1 and v is the first variable
   with that value, m1 otherwise. It is scaled to min(15, floor(3 x
   magnitude / 4)). The sign is S exclusive OR the sign of Q_v. This gives
   the new R_cv.
5. L_v = sat63(Q_v + R_cv) with the new R_cv.

Because m2 equals m1 whenever the smallest value occurs twice, the order in
which the variables of a check are taken does not change any result.

Stop rule
~~~~~~~~~

During iteration i two flags are kept:

* changed: some update of step 5 gave an L_v whose hard decision differs from
  that of the L_v it replaced;
* unsatisfied: in some layer, some check of that layer has odd parity over
  the hard decisions of its variables' L_v right after that layer's update.

At the end of iteration i the job succeeds if neither flag is set, and the
iteration count is i. Otherwise, if i equals the job's iteration limit, the
job fails with iteration count i. Every job runs at least one iteration, so a
limit of 0 acts as a limit of 1. A slot whose input already satisfies every
check succeeds after one iteration. When no hard decision changed during an
iteration, every layer's parity was taken over the same vector, so success
means that the decided vector is a codeword.

Outcome
~~~~~~~

The decided codeword is the hard decision of every L_v at success. The
corrected count is the number of message bits (0 to 8,207) whose decided value
differs from the hard decision of its channel LLR. A job that fails reports a
corrected count of 0.

On success of a hard job the decoder writes each of slot words 0 to 32 whose
decided bits differ from the loaded word, whole, with the decided bits. Word
32 holds metadata and parity bits, and both are written as decided. Words 33
to 35 are never written. On failure nothing is written.

A soft job writes every one of slot words 0 to 32, with the decided bits on
success and with the signs of its input on failure, because the page buffer
holds the last strobe's read by then. Its corrected count is taken against the
signs.

Throughput sizing
-----------------

The number of circulants that the decoder processes per clock was set from the
bit-exact model before the decoder RTL. The design load is a hard read with 36
random bit errors in every slot, hard magnitude 4 and an iteration limit of 63.
The figures below come from 2,000 slots per row on seed 1, measured by the
``ldpc_model_long`` suite of ``make test-long``, which runs
``python3 dv/refmodel/pnf_ldpc_ref.py sizing --slots 2000 --seed 1``.

==============  ===============  ===============  ========  ============
errors a slot   mean iterations  99th percentile  largest   failed slots
==============  ===============  ===============  ========  ============
0               1.00             1                1         0
18              3.72             5                6         0
36              6.76             10               63        1
54              15.97            63               63        112
72              56.53            63               63        1,641
==============  ===============  ===============  ========  ============

With C circulants per clock a layer of degree d takes ceil(d / C) clocks plus
one clock of pipeline turn-around, and an iteration is the sum over the seven
layers (degrees 26 and 27, 186 circulants). At the design load the average
decoder time per slot, with 20% margin, must be at most 144 clocks:

==========  ====================  ===================  ===============
C           clocks per iteration  mean clocks a slot   with 20% margin
==========  ====================  ===================  ===============
7           35                    236.6                284.0
9           28                    189.3                227.2
14          21                    142.0                170.4
26          18                    121.7                146.0
27          14                    94.7                 113.6
==========  ====================  ===================  ===============

The decoder therefore processes C = 27 circulants per clock, a whole layer, and
an iteration takes 14 clocks. A slot at the 99th-percentile count of the design
load takes 140 clocks. Note that the turn-around clock costs as much as the
width here: a pipeline that hides it would reach the same 14 clocks per
iteration with C = 14.

The reset value of the hard iteration limit is 10, the 99th-percentile count at
the design load. At that limit a failing slot costs 140 clocks of decoder time.

At the design load one slot of the 2,000 failed (0.05%) at the limit of 63.
Note that hard decoding fails in 6% of the slots at 54 errors and in 82% at 72
errors, counts that BCH at t = 72 still corrects, so such slots depend on the
retry and soft steps.

The sizing holds for the hard magnitude of the design load. The magnitude
changes the decoder's behaviour because the check messages are rounded and
saturated. At magnitude 1 every check message is floor(3 / 4) = 0, so a hard
job decodes only a slot that is already a codeword. The figures below come
from 600 slots per row on seed 9 (the same slots for every magnitude) in the
same suite, which runs ``python3 dv/refmodel/pnf_ldpc_ref.py sizing --slots
600 --seed 9 --loads 36 54 --magnitudes 1 2 3 4 5 6 7``:

=========  ===========================  ===========================  ==========
magnitude  36 errors: mean, 99th, fail  54 errors: mean, 99th, fail  C at 36 
=========  ===========================  ===========================  ==========
1          63.00, 63, 600               63.00, 63, 600               none
2          10.28, 63, 8                 58.63, 63, 509               none
3          7.79, 13, 0                  51.63, 63, 370               27
4          6.75, 10, 0                  15.95, 63, 34                27
5          4.60, 7, 0                   12.36, 63, 34                13
6          4.58, 7, 0                   10.11, 63, 20                13
7          4.58, 7, 0                   9.38, 63, 15                 13
=========  ===========================  ===========================  ==========

A hard magnitude of 5 to 7 therefore decodes in fewer iterations and fails
less often than 4, and with it C = 13 would meet the 144-clock budget.

Decoder
-------

One decoder (``pnf_ldpc_dec``) holds a load path, a channel-value store, the
layer engine (``pnf_ldpc_dec_core``) and a write-back stage
(``pnf_ldpc_dec_wb``). It keeps two job places, so that one slot is loaded
while the job of the other place is decoded or written back. The parameter
``CIRC_PER_CLK`` (C) sets the circulants processed per clock, and every
memory and table follows from it.

=========================  =========  ==================================================
port                       direction  meaning
=========================  =========  ==================================================
``pool_dec_job_valid``     in         a hard job (``LDPC_FIRST`` or ``LDPC_RETRY``) or a
                                      soft job (``LDPC_SOFT``) is offered
``dec_pool_job_ready``     out        a job place is free and no load is running
``pool_dec_job``           in         channel, buffer, slot, kind, hard magnitude, soft
                                      magnitudes and iteration limit
``dec_pbuf_valid``         out        a page-buffer request is offered
``pbuf_dec_ready``         in         the page buffer takes the request
``dec_pbuf_ch``            out        channel of the request
``dec_pbuf_req``           out        word request: write flag, buffer, word address and
                                      write data
``pbuf_dec_rvalid``        in         read data, ``PBUF_RD_LATENCY`` clocks after the read
                                      was taken, in order
``pbuf_dec_rdata``         in         256-bit read word
``dec_soft_load_valid``    out        a soft job asks the soft store for its slot
``soft_dec_load_ready``    in         the soft store takes the load request
``dec_soft_load_slot``     out        slot of the load
``soft_dec_word_valid``    in         a store word of the load is on ``soft_dec_word``
``soft_dec_word``          in         256-bit store word, shared by the decoders
``dec_pool_result_valid``  out        a result is offered, in job order
``pool_dec_result_ready``  in         the pool takes the result
``dec_pool_result``        out        fail, iterations, corrected message bits, and the
                                      job's channel, buffer, slot and kind
=========================  =========  ==================================================

``dec_pool_job_ready`` is low while ``rst_n`` is low and in the first clock
after it.

Load path
~~~~~~~~~

The reader (``pnf_ldpc_dec_rd``) reads words 36k to 36k + 35 of the job's
buffer through the page-buffer port, at most four words ahead of their use,
and passes 64 codeword bits a clock in bit order. ``pnf_ldpc_dec_llr`` forms
the channel value of each bit, a 4-bit sign and magnitude with the bit as
sign and the job's hard magnitude as magnitude. ``pnf_ldpc_dec_fill``
gathers the values into block columns of 144 and writes each column into the
channel-value store of the job's place. A load takes the 144 clocks of its
values and about ten clocks of latency. A soft job reads nothing from the page
buffer. Its values come from the soft store through ``pnf_ldpc_dec_soft``,
which feeds the same fill stage in place of ``pnf_ldpc_dec_llr``.

Memories
~~~~~~~~

The 64 block columns are spread over C banks by the constant function
``ldpc_placement`` of ``pnf_ldpc_dec_pkg``, which reads the code table at
elaboration. Each column goes to the bank where its block rows hold the
fewest columns so far, and later sweeps move or swap columns until no block
row holds more than ceil(27 / C) columns in one bank, where they can. A layer
is processed in N issue clocks, N being its largest column count in one bank,
and each issue clock takes one column from each bank at most. At C = 7 the
layers take 4, 4, 4, 4, 4, 5 and 4 issue clocks (29 in all), and a bank holds
at most 10 columns.

=====================  =====================  ===========================  =================
memory                 copies                 word                         depth
=====================  =====================  ===========================  =================
posterior              one per bank           144 posteriors of 7 bits     columns of a bank
channel values         one per bank and       144 values of 4 bits         columns of a bank
                       job place
decisions              one per bank           144 hard decisions           2 job places x
                                                                           columns of a bank
layer buffer           one per lane           144 x (Q_v of 7 bits and     2 layers x issues
                                              the old hard decision)
message signs          one per lane           144 signs of R_cv            7 layers x issues
check minima           one                    144 x (scaled m1, scaled     7 layers
                                              m2, index of m1)
=====================  =====================  ===========================  =================

All of them are ``pnf_ram_1r1w`` arrays. The check messages are kept in this
compressed form (one sign per edge, two magnitudes and an index per check),
from which R_cv is formed again when it is needed.

Layer engine
~~~~~~~~~~~~

The engine works on a layer in two halves. The first half reads the layer's
columns, rotates each into check order by its shift, takes the old message
off and saturates (Q_v), writes Q_v and the old hard decision into the layer
buffer, and in the next clock merges the magnitudes of the issue into the two
smallest magnitudes, the index of the smallest and the sign product of each
of the 144 checks (``pnf_ldpc_dec_cnu``, a tree over the lanes). At the last
issue of the layer the two minima are scaled by 3/4. The second half reads
the layer buffer, forms the new message and posterior of every edge, rotates
the posteriors back to column order and writes them and their hard decisions.
It stores the message signs and the scaled minima for the next iteration,
and keeps the changed and unsatisfied flags of the stop rule. In the first
iteration a column's first use reads the channel value instead of the
posterior, and every old message is 0.

=========================  =================================================
clock                      step
=========================  =================================================
t                          first-half issue: posterior, signs and minima read
t + 1                      rotate, subtract, saturate, write the layer buffer
t + 2                      merge into the check minima, scale at the layer's
                           last issue, and second-half issue of the layer
t + 3                      new messages and posteriors, rotate back, write
=========================  =================================================

Every column is marked pending from its first-half issue until the second
half of the same layer has written it back, and a first-half issue that names
a pending column waits. This rule alone keeps the results exact: every read
of a posterior sees every update before it in the sequential schedule.

The column shared by consecutive layers is scheduled so that it does not
wait. It is in the first issue of its first layer and in the last issue of
the next layer, whose first half runs while the second half of the layer
before it runs. Its update is written at the end of clock t + 3 after the
last first-half issue t of the layer, and read in the next layer's last issue
at t + N or later, so it never waits for N of 4 or more. For N below 4 the
next layer waits 4 - N clocks. Within a bank, columns that the layer two
ahead reads are issued early and columns that the layer two before writes are
issued late, which shortens the waits for those columns. The second half of
an iteration's first layer waits two clocks for the stop decision of the
iteration before it.

A layer therefore costs max(N, 4) clocks plus its waits for columns of the
layer two before, and an iteration costs the sum over the seven layers plus
two clocks. At C = 7 that is 31 clocks, and the waits add about four more.

Results and write-back
~~~~~~~~~~~~~~~~~~~~~~

A failed hard job posts its result at once and writes nothing. A job that
succeeds is written back while the next job is decoded. The write-back stage
reads the decisions and channel values of block columns 0 to 58, one column
a clock, assembles words 0 to 32 in bit order and writes each word whose
decided bits differ from the loaded bits. Corrections go ahead of loads on the
page-buffer port. The corrected count is taken over columns 0 to 56 as the
decided bits that differ from the hard decision of their channel value. The
result is posted when the last write has left the port, so a result never
comes before its writes. An iteration limit of 0 acts as a limit of 1, as in
the reference model.

Soft jobs
~~~~~~~~~

Combine jobs (``LDPC_COMBINE``) never reach a decoder, because the soft store
carries them out (section Soft store). A job of kind ``LDPC_SOFT`` decodes a
slot from the signs and strobe counts that the soft store holds for it. In
the clock after the job is taken, the decoder raises ``dec_soft_load_valid``
with the job's slot and holds both until ``soft_dec_load_ready`` is high. The store then sends the 144 words of the slot
in order on ``soft_dec_word_valid`` and ``soft_dec_word``, at most one a clock
and with any gaps between them. Word w carries codeword bits 64w to 64w + 63
in the layout below, so bit j of the word is codeword bit 64w + j.

==================  ==========================================================
word bits           content
==================  ==========================================================
j (0 to 63)         sign of codeword bit 64w + j, the bit of the center read
64 + 3j to 66 + 3j  strobe count c of codeword bit 64w + j (0 to 7), least
                    significant bit first
==================  ==========================================================

``pnf_ldpc_dec_soft`` registers the channel value of each bit with the sign as
its sign and element c of the job's ``soft_mag`` as its magnitude. A magnitude
of 0 is taken as 1, as for a hard job. A count of 7 takes element 6, because
it can only come from more strobes than the table has entries. The values then
go through the fill stage and are decoded exactly as a hard job's, with the
job's iteration limit and the algorithm above.

The page buffer holds the last strobe's read of the slot by then, not the
decoder's input. A soft job therefore writes each of words 0 to 32 of the slot,
whole, whatever it decided: the decided bits on success and the signs of its
input (the center read) on failure. Words 33 to 35 are never written. The
corrected count is the number of message bits whose decided value differs from
the input sign, and 0 on failure. The result is posted after the 33rd write has
left the port, so a failing soft job takes write-back time where a failing hard
job takes none. Hard jobs do not use the soft input, and their timing does not
depend on it.

Throughput
~~~~~~~~~~

The figures below were measured at C = 7 by the back-to-back pass of the
``ldpc_dec`` suite (``make test``), from the clocks between consecutive
results of failing jobs, which write nothing, at limits 12 and 63.

================================  ===================================
quantity                          clocks
================================  ===================================
one iteration                     35
a slot that succeeds at once      152, set by the load (144 clocks of
                                  values and the fill latency)
a slot of i iterations            about max(152, 35 x i)
design load, mean of 6.69         about 234
design load, 99th percentile 10   about 350
================================  ===================================

The plan's target of at most 144 clocks per slot on average at the design
load is missed. Four decoders carry about 4 x 9,216 / 234 = 158 bits per
clock against the 230 of eight channels at 90%.

The default is C = 7. The section "Throughput sizing" chose C = 27 for a
pipeline with one clock of turn-around per layer. This engine's turn-around
is four clocks, so its layer costs max(N, 4) clocks and C above 7 shortens
the iteration by the waits at most. C = 27 needs about four times the logic
of C = 7 (54 rotators of 144 x 7 bits against 14), its unit build in
Verilator ran more than eight minutes and its Yosys synthesis passed 10 GB
before each was stopped, so it was neither tested nor synthesized.

Synthesis
~~~~~~~~~

At C = 7, ``make synth`` gives the decoder 622,099 cells and 20,000
flip-flops with its soft input stage and soft write-back, and the worst setup
slack at 3,125 ps is +1,297 ps, between flip-flops of the core. The figures
and the macros are in "Synthesis and timing". The size is about twice the
plan's figure for one decoder. The soft input stage alone
(``syn/syn_unit.sh pnf_ldpc_dec_soft rtl/pnf_ring.f``) gives 2,846 cells and
262 flip-flops.

Verification
~~~~~~~~~~~~

The ``ldpc_dec`` suite of ``make test`` builds the decoder at its default
with ``pnf_ldpc_dec_chk`` bound and a page-buffer model behind its port. The
vector script encodes messages with the reference model's command line
(``encode``), places bit errors at random and takes every expected outcome
from the model's ``decode``. Each job is compared on fail, iteration count,
corrected count, echoed fields, the set of words written and every word of
the slot afterwards. The jobs cover 0 to 36 errors in steps of 4 at hard
magnitudes 3 to 7, 60, 70 and 80 errors, all-zero and all-one messages,
iteration limits 0, 1 and 63, and hard magnitudes 0 and 1.

Twelve soft jobs follow the hard jobs, drawn from a seed of their own so that
the hard jobs stay the same. Their signs and counts are made as the soft loop
reads a slot with strobe k at offset k: an error of distance d reads wrong
below offset d, a marginal bit reads wrong from offset d on, and a distance
past the last strobe is never counted. The jobs cover 0 to 400 center errors
with up to 100 marginal bits, 0 to 6 strobes, the reset magnitude table and
tables with magnitudes of 0, 40 bits with a count of 7, and iteration limits
0, 1 and 6 to 63. The page buffer holds random words in place of the last
strobe. The expected outcome comes from the model's ``decode`` on the channel
values (its ``llr`` jobs), and the testbench's store model sends the words
after a random wait for the load. Every soft job must write words 0 to 32 and
leave words 33 to 35 as they were.

The jobs run twice, once back to back with the page buffer and the store always
ready, and once with random back-pressure on the page-buffer port, the load and
the result, random gaps between store words and random gaps between jobs.
Three resets follow, one while the words of a soft job arrive, one while it
decodes and one during its write-back. Each is followed by the same soft job
offered in the first clock after the reset, which must give the model's
outcome, and no write may reach a slot after its job was dropped.
``ldpc_dec_long`` in ``make test-long`` runs every error count from 0 to 36
six times, 56 to 82 errors in steps of 2, and eleven more soft jobs at 40 to
240 center errors.

In the default mode the suite gives 95 passed checks on seed 1 (46 jobs twice
and the three jobs after the resets), and the long mode 543 on seed 7 (270
jobs twice and the three after the resets).

The checker asserts, as concurrent properties:

* no job is taken, no result offered and no request or load request made in
  reset;
* a job, a result, a page-buffer request and a load request are held until
  taken;
* a job is never a combine job, and a result has at least one iteration and
  a corrected count of 0 on failure and at most 8,208 on success;
* a failed hard job writes nothing, a soft job writes exactly 33 words before
  its result, and no job writes more than 33 words;
* no load is requested while words of the last load are owed, and no word
  arrives that a load does not owe;
* every write names one of words 0 to 32 of a slot, every address lies in
  the buffer, and read data arrive exactly ``PBUF_RD_LATENCY`` clocks after
  their read.

Decoder pool
------------

``pnf_ldpc_dec_pool`` holds ``NUM_DECODERS`` decoders (four in the ring build,
``STREAM_NUM_DEC`` = 2 in the stream build) and serves the data mover's LDPC
jobs. Its ports have the shape of the BCH pool's:

===================================  =========  ===============================
port                                 direction  meaning
===================================  =========  ===============================
``dmover_ldpc_job_*``                in         one ``pnf_ldpc_job_t`` per
                                                transfer
``ldpc_dmover_result_*``             out        one ``pnf_ldpc_result_t`` per
                                                job
``ldpc_pbuf_*``, ``pbuf_ldpc_*``     out, in    one page-buffer word port per
                                                channel, through the channel's
                                                decoder port arbiter
``ldpc_soft_comb_*``,                out, in    combine jobs to the soft store
``soft_ldpc_comb_ready``
``soft_ldpc_comb_done_*``,           in, out    combine results from the soft
``ldpc_soft_comb_done_ready``                   store
``soft_ldpc_pbuf_*``,                in, out    page-buffer client of the soft
``ldpc_soft_pbuf_*``                            store, in the form of a
                                                decoder's
``soft_ldpc_job_*``,                 in, out    soft decode jobs from the soft
``ldpc_soft_job_ready``                         store
``ldpc_soft_load_*``,                out, in    the decoders' soft input ports,
``soft_ldpc_load_ready``,                       one bit or slot per decoder and
``soft_ldpc_word_*``                            one shared word
===================================  =========  ===============================

Job order
~~~~~~~~~

Jobs are kept in three queues by kind. First-pass jobs (``LDPC_FIRST``) wait in
a queue of four entries. Recovery jobs wait in a queue of 16 entries, which
takes retry jobs (``LDPC_RETRY``) from the data mover and soft decode jobs
(``LDPC_SOFT``) from the soft store. When both offer a job in the same clock,
they take turns. Combine jobs (``LDPC_COMBINE``) wait in a queue of 16 entries,
one page of slots, and go from there to the soft store on
``ldpc_soft_comb_*``. They never go to a decoder, so a first-pass or retry job
never waits for a combine job. A job is taken from the data mover when the
queue of its kind has room, so a full queue holds back the data mover's LDPC
FIFO. Each queue is oldest first.

A job goes to a decoder whenever one is ready. The oldest first-pass job goes
first, unless no first-pass job waits or the oldest recovery job has been
passed 16 times, in which case the oldest recovery job goes. Each recovery job
counts the first-pass jobs dispatched after it entered the pool, which also
counts first-pass jobs that were already waiting when it came. The count can
only be too high, so no recovery job is ever passed by more than 16 first-pass
jobs that arrived after it. A recovery queue of k jobs therefore waits at most
16 + k - 1 dispatches for its last job. Soft decode jobs follow the same rule
as retry jobs. Among the ready decoders the pool rotates, starting after the
one that took the last job.

Page-buffer ports
~~~~~~~~~~~~~~~~~

Each decoder has one page-buffer client and names its channel on
``dec_pbuf_ch``. The soft store's client (``soft_ldpc_pbuf_*``), which reads the
slots of combine jobs, is one more client after the decoders. For each
channel the pool grants one client at a time, round robin, and a request that
was offered and not taken keeps the grant until the port takes it. Read data return to the decoder that asked by a record of the
owner of each read, ``PBUF_RD_LATENCY`` clocks deep, so each decoder sees its
data exactly ``PBUF_RD_LATENCY`` clocks after its request was taken.

Results leave through one output register. The soft store's combine results
(``soft_ldpc_comb_done_*``) are one more source after the decoders. When several
sources have a result, the pool rotates among them, so results can leave out of
job order.

The soft input ports of the decoders pass through the pool unchanged. Each
decoder has its own load request, slot, load ready and word valid, and the
store word is one bus for all of them.

A decoder must offer its result only after the page buffer has taken the last
write of the job. The data mover reads a slot for the host through its own
port as soon as the result arrives, and the page buffer orders the accesses
of different ports round robin, so a write still waiting at the decoder port
could reach the buffer after the host read of that word.

Decoder port arbiter
~~~~~~~~~~~~~~~~~~~~

Both decoder pools reach a channel's page buffer through one decoder port,
shared by ``pnf_dec_port_arb`` (one per channel). When both pools offer a
request, the pool that did not have the last transfer goes next. A request
offered and not taken keeps the port, so its payload holds until the page
buffer takes it. A read's data go back to the pool that made the read, by a
record of the owner that is ``PBUF_RD_LATENCY`` clocks deep, so each pool sees
the same read latency as with a port of its own. The port's share of each
buffer is unchanged. The data mover sends every slot to the pool of its
command's code, so a slot is decoded by one pool only.

Checks
~~~~~~

``pnf_ldpc_dec_pool_chk`` asserts that job and result payloads hold until
taken, that a job goes to one decoder at a time, that each class leaves in
arrival order, that no recovery job is passed by more than 16 first-pass jobs
that arrived after it, that a slot has one job in the pool at a time, that every
write at the pool's page-buffer ports falls into a slot with a job, and that a
failed hard job (``LDPC_FIRST`` or ``LDPC_RETRY``) has written nothing into its
slot. For the soft store's ports it asserts that no combine job reaches a
decoder, that combine jobs leave for the store in arrival order and hold until
taken, that a combine result is of kind ``LDPC_COMBINE`` and holds until taken,
that a soft decode job is of kind ``LDPC_SOFT``, holds until taken and finds its
slot without a job, that the recovery queue takes one job a clock, and that the
store's page-buffer client only reads. ``pnf_dec_port_arb_chk`` asserts that the arbiter serves one pool per
clock, that the pools take turns while both wait, that requests hold until
taken and that every read returns to exactly one pool.

Testbench
~~~~~~~~~

``dv/unit/ldpc_pool`` runs the pool with its decoders in both geometries
(eight channels and four decoders, four channels and two decoders) on 48 hard
jobs of the reference model: 24 at the design load with limit 10, six without
errors, six with 90 errors and limit 4 (which fail) and twelve with 10 errors
at magnitude 7. A page-buffer model per channel returns read data
``PBUF_RD_LATENCY`` clocks after a random ready. Every result, and the slot's
words after the job, must equal the model's, and every page-buffer request
must fall into a slot with a job on its own channel. The testbench checks the
dispatch order of each class and counts the passes of every recovery job as
the pool defines them. It runs three phases: every vector once with kinds
mixed and random back-pressure on every port, a burst of 72 first-pass jobs
with two retry jobs early in it while results are held back for 3,000 clocks
(the largest pass count must reach exactly 16), and 24 jobs on one channel
with the page buffer ready one clock in four.

The soft store is a behavioural model in the testbench. It takes combine jobs
at random, reads each slot through its page-buffer client, compares every word
with the page buffer and returns the combine result. It serves one load at a
time, the lowest requesting decoder first, and sends the words of the loaded
slot at random gaps. Twelve soft decode jobs come from ``soft_vectors.py``,
made as in the decoder's testbench and checked against the reference model.
Four more phases follow the hard ones:

* twelve combine jobs that the store does not take, with 16 hard jobs behind
  them, all of which must finish before any combine job is taken;
* the twelve soft decode jobs of one owner's buffer at random gaps, beside 24
  hard and combine jobs on every channel;
* the pass burst again, with two soft decode jobs in place of the retry jobs,
  whose largest pass count must reach exactly 16;
* a reset while a soft load, a combine read and hard jobs are in flight,
  after which a soft decode job, a combine job and a first-pass job offered
  right after the reset must finish as usual.

At the end every combine job must have come back with fail set, iteration
and corrected counts of 0 and its slot unchanged, and every soft job must have
been loaded once and match the model in its result and slot words.

Both geometries passed on seed 1 with the decoder at its default (C = 7),
297 jobs each of which 10 were dropped by the reset, in the ``ldpc_pool``
suite of ``make test`` (46 checks passed and none failed).

Soft store
----------

``pnf_ldpc_soft`` holds the sign and strobe count of every bit of up to 16
slots for one recovery at a time. It grants itself to one recovery context,
combines the strobe reads of that recovery's failed slots into the store,
issues one soft decode job per failed slot on the recovery manager's command,
and feeds the decoders that take those jobs. There is one store in each
build, instantiated beside the decoder pool. Its parameters are ``NUM_CH``
and ``NUM_DECODERS``.

======================================================  =========  =========================================================
port                                                    direction  meaning
======================================================  =========  =========================================================
``sched_soft_req``                                      in         one request bit per recovery context (channel and buffer)
``soft_sched_grant``                                    out        registered grant, at most one bit high
``rrm_final_fire``, ``rrm_final``                       in         a final record taken by the data mover
``dmover_release_fire``, ``dmover_release``             in         a buffer release taken by the scheduler
``ldpc_soft_comb_valid``, ``ldpc_soft_comb``            in         combine job from the pool
``soft_ldpc_comb_ready``                                out        the combine job is taken
``soft_ldpc_comb_done_valid``, ``soft_ldpc_comb_done``  out        combine result to the pool
``ldpc_soft_comb_done_ready``                           in         the pool takes the result
``soft_ldpc_pbuf_*``, ``ldpc_soft_pbuf_*``              out, in    page-buffer client, of the same form as a decoder's
``rrm_soft_dec_valid``, ``rrm_soft_dec``                in         soft decode command
``soft_rrm_dec_ready``                                  out        the command is taken
``soft_ldpc_job_valid``, ``soft_ldpc_job``              out        soft decode job into the pool's recovery queue
``ldpc_soft_job_ready``                                 in         the pool takes the job
``ldpc_soft_load_valid``, ``ldpc_soft_load_slot``       in         load request of each decoder, with its slot
``soft_ldpc_load_ready``                                out        the load request is taken
``soft_ldpc_word_valid``                                out        one bit per decoder, a store word for it
``soft_ldpc_word``                                      out        store word, shared by every decoder
======================================================  =========  =========================================================

Every ready output and the grant are low while ``rst_n`` is low and in the
first clock after it.

Word layout
~~~~~~~~~~~

The store is one ``pnf_ram_1p`` of 2,304 words of 256 bits (16 slots of 144
words), which the layout flow builds from nine 256 x 256 macros. Word w of
slot s is at address 144s + w and holds codeword bits 64w to 64w + 63 in the
bit order of section Bit order. For bit j of the chunk, word bit j is the sign
and word bits 64 + 3j + 2 to 64 + 3j are the count. Slot s of the store holds
slot s of the owner's page. The store is not cleared, because the combine job
of soft step 0 writes every bit of its slot.

Grant and release
~~~~~~~~~~~~~~~~~

A recovery context is the read's buffer, numbered ch x 2 + ``buf_id``. A
request is queued when its bit rises. Requests whose bits rise in the same
clock are queued in context order, lowest first. A bit that falls before its
grant withdraws the request. In a clock without an owner, the oldest request
whose bit is high is granted, and the grant bit rises at the end of that
clock. The grant consumes the request, so a bit that stays high after its
grant is not queued again until it has fallen and risen.

The store is released at the first of two events of the owner's channel and
buffer: a final record taken by the data mover, or a buffer release taken by
the scheduler. The grant falls at the end of the clock of that event. Events
of other buffers are ignored. The next grant can be decided in the clock after
the release, so it rises two clock edges after the release event.

When the scheduler drops a request in the clock in which the grant was
decided, the grant still rises and is held until the withdrawn read's final
record or buffer release.

Combine
~~~~~~~

A combine job is taken when the combine engine is idle and no decoder load
runs. The engine reads words 36k to 36k + 35 of the job's buffer for slot k
through its page-buffer client, at most four words ahead of their use, and
splits each word into four 64-bit chunks in bit order. Each pair of chunks
takes four clocks of the store port: the two store words are read, merged with
the chunks and written back. For soft step 0 (``strobe0``) the bit read
becomes the sign and the count becomes 0. Otherwise the count of a bit that
differs from its sign grows by 1 and stays at 7 once it gets there.

With the page buffer and the result always ready, the result comes 292 clocks
after the job is taken (288 clocks of store port and four of latency), and the
next job can be taken in the clock after the result. A slot of data-out also
takes 288 clocks, so each combine job falls five clocks further behind its
data-out, and the last of 16 slots ends about 80 clocks plus its own 292
clocks and the pool's latency after its data-out. The result names the job's channel, buffer and slot, kind
``LDPC_COMBINE``, fail 1, no iterations and no corrections.

Decoder loads
~~~~~~~~~~~~~

Loads are served one at a time. Among the decoders with a load request the
store takes the next one after the decoder it served last. A waiting combine
job goes ahead of a new load, and a load is not taken while the combine engine
is busy.

A load taken in clock t reads the store words of its slot in order, one a
clock, and delivers word w in clock t + 3 + w on the decoder's
``soft_ldpc_word_valid`` bit. The next load can be taken in clock t + 145, so
a decoder waits at most 145 clocks for each load ahead of it.

Soft decode jobs
~~~~~~~~~~~~~~~~

A soft decode command is taken when no job of the previous command is left.
The store then offers one ``LDPC_SOFT`` job for each slot of the command's
mask, lowest slot first, with the command's channel, buffer, magnitudes and
iteration limit. A command with an empty mask is taken and issues no job.

Checks
~~~~~~

``pnf_ldpc_soft_chk`` is bound to the store and asserts, as concurrent
properties:

* the ports stay shut in reset;
* at most one grant bit is high, a grant rises only for a request that was
  high in the clock before and has not been granted since it rose, a grant is
  held until a release of its own buffer, and no owner keeps the store for
  4,000,000 clocks;
* combine jobs, soft decode commands and soft decode jobs name the owner's
  channel and buffer;
* the combine engine never uses the store while a load runs, and the reverse;
* results, page-buffer requests and soft decode jobs hold until taken, and
  page-buffer requests are reads inside the buffer;
* one load is taken at a time, only after the words of the previous load have
  been read, one decoder gets a word in a clock, and no word comes without a
  load.

Testbench
~~~~~~~~~

``dv/unit/ldpc_soft/tb_pnf_ldpc_soft_grant.sv`` drives the store as the
scheduler, the recovery manager, the data mover and the decoders would, with
the checker bound. A reference of the grant order, written from the rules
above, is compared with the grant in every clock. Its tests are the grant
order with requests in different clocks and in one clock, a withdrawal and a
new request of the same context, a withdrawal in the clock of the grant, a bit
held high through its release, release by either event with events of other
buffers in between, 20,000 clocks of random requests, dispatches, withdrawals
and releases, soft decode commands with full, empty and random masks under
job back-pressure, and a reset in mid-traffic followed by a request in the
first clock after it.

The store tests run combine jobs of 7 and 10 strobes (the second drives
counts to saturation), and of 3 strobes with the page buffer ready 30% of the
time and results taken 40% of the time. A page-buffer model holds random
strobe reads, some of which repeat the center read. Every decoder then loads
every combined slot at once, and each word is compared with the sign and count
that the combine rule gives for the model's bits. With every ready high, a
combine result must come 292 clocks after its job, and word w of a load in
clock t + 3 + w.

The ``ldpc_soft`` suite of ``make test`` runs every ``tb_*.sv`` of the folder
at eight channels with four decoders and at four channels with two. Both
geometries passed all 11 tests on seed 1. The two random runs made 529 and
129 grants at eight channels, 7 and 0 of them racing a withdrawal, and 530 and
134 grants at four channels, with 5 and 2 races. ``make coverage
SUITES=ldpc_soft`` gave 100% of the store's 222 lines and 79 branches, after
the exclusion of the combine engine's spare state.

Formal
~~~~~~

``ldpc_soft_grant`` in ``make formal`` proves the grant alone
(``pnf_ldpc_soft_grant``) at four contexts, with free requests and an owner
that releases within 4 clocks. The ``prove`` task (abc pdr, unbounded) shows
that at most one context owns the store, that a grant goes only to a request
that was high in the clock before and has not been granted since it rose,
that a grant is held until a release, and that a request that stays high is
granted within 20 clocks. The ``cover`` task reaches a grant that races a
withdrawal, four waiting requests and a request granted after 12 clocks.

Synthesis
~~~~~~~~~

The store was synthesized alone at the ring build's defaults with the
command below. It gives 10,607 cells and 2,217 flip-flops, with the store RAM
as one black box.

.. code-block:: sh

   syn/syn_unit.sh pnf_ldpc_soft rtl/common/pnf_pkg.sv rtl/common/pnf_ram_1p.sv \
     rtl/common/pnf_ram_1p_macro.sv rtl/ldpc/pnf_ldpc_soft_grant.sv \
     rtl/ldpc/pnf_ldpc_soft_comb.sv rtl/ldpc/pnf_ldpc_soft_load.sv rtl/ldpc/pnf_ldpc_soft.sv

The worst setup slack at 3,125 ps is +819 ps, on the combinational path from a
decoder's load request to its ready. The worst path between registers has
+2,430 ps, from the round robin pointer of the loads to the store address.
