BCH code
========

Code and bit order
------------------

Every slot is protected by a binary, primitive, narrow-sense BCH code over
GF(2^14), shortened to a message of 8,208 bits (1,024 data bytes and 2 metadata
bytes). The field is built on the primitive polynomial
x^14 + x^7 + x^5 + x^3 + 1 (40A9h), the default of the Python package galois
for ``galois.GF(2**14)``, and alpha is its root x. The full length is 16,383
bits and the designed distance is 2t + 1, so the generator polynomial has the
roots alpha^1 to alpha^2t and their conjugates.

The correction capability is t = 8 * ``t_level`` for ``t_level`` 1 to 9. The
parity length p is 14t for t = 8 to 64. At t = 72 it is 1,001 bits and not
1,008, because the conjugacy class of alpha^129 has only seven members.

.. list-table::
   :header-rows: 1

   * - ``t_level``
     - t
     - parity bits p
     - codeword bits n = 8,208 + p
     - parity bytes
   * - 1 to 8
     - 8 to 64
     - 14t
     - 8,208 + 14t
     - 1.75t
   * - 9
     - 72
     - 1,001
     - 9,209
     - 126

The reference code at every level is
``galois.BCH(16383, d=2*t+1, extension_field=galois.GF(2**14))``, shortened.
The ``extension_field`` argument is needed because ``galois.BCH`` otherwise
builds its field on x^14 + x^10 + x^6 + x + 1, which gives a different code.
With the argument, ``galois.BCH(16383, 16383 - p)`` is the same code, and
``16383 - 14t`` names no code at t = 72.

A slot holds 1,152 bytes. Bytes 0 to 1023 are data, bytes 1024 and 1025 are
metadata, the parity follows from byte 1026, and the rest of the slot is
filled with FFh. The codeword bit stream is the slot bytes in order, each byte
most significant bit first. Bit j of this stream (j = 0 to n - 1) is the
coefficient of x^(n-1-j) of the codeword polynomial, and the stream is exactly
the codeword vector of galois, the message first and highest degree first, then
the parity. ``encode()`` applied to the 8,208 message bits gives the first n
bits of the slot. The vector generator of the decoder test checks this for
every level (message bits first, and the vector read as a polynomial is a
multiple of the generator polynomial). At t = 72 the parity ends on the most
significant bit of byte 1151, and the seven remaining bits of that byte are
padding ones.

In the page buffer, slot k occupies words 36k to 36k + 35, and slot byte b is
held in word 36k + b / 32 at bits 8 * (b mod 32) + 7 down to 8 * (b mod 32).

Failure rule
~~~~~~~~~~~~

The decoder reports a failure exactly where galois does. Let L be the linear
complexity that the Berlekamp-Massey algorithm finds for the syndromes S_1 to
S_2t, which is the length of the shortest linear feedback shift register that
generates them and can exceed the degree of the locator. galois fails the
decode when L > t, or when the number of distinct locator roots alpha^-i with
i from 0 to n - 1 differs from L. A root on a degree of the shortened part
(n to 16,382) is therefore a failure, and so is a locator of degree below L.
Otherwise the L located bits are flipped and L is the number of corrected
errors. A failed slot is left unchanged and reports zero corrected errors.

Encoder
-------

The encoder pool (``pnf_bch_enc_pool``) holds two encoders
(``pnf_bch_enc_core``). An encoder takes one job at a time, reads slot words 0
to 32 from the page buffer of the job's channel, computes the parity of slot
bytes 0 to 1025 at 64 bits per clock, and writes slot words 32 to 35. Every
``t_level`` from 1 to 9 is selected per job at run time. Beside each BCH
encoder the pool holds an LDPC encoder (``pnf_ldpc_enc``), which takes the jobs
with ``t_level`` equal to ``ECC_LDPC`` (10). The LDPC encoder is described in
the LDPC code and decoder document, section Encoder. A BCH encoder and its
LDPC encoder form an encoder slot, which runs one job at a time on one page
buffer client.

Division cascade
~~~~~~~~~~~~~~~~

The generator polynomial of level L is a product g_L = q_1 q_2 ... q_L. The
factor q_i is the product of the minimal polynomials of alpha^j for the odd j
from 16i - 15 to 16i - 1 whose conjugacy class does not appear at a smaller j.
Every q_i has degree 112 except q_9, which has degree 105 because the class of
alpha^129 has seven members. Since g_L divides g_9 at every level, one fixed
datapath serves all levels.

Nine division stages (``pnf_bch_enc_stage``) are chained. Stage i divides its
input stream by q_i one 64-bit word per clock, keeps the remainder r_i and
passes the quotient word to stage i + 1 one clock later. Stage 1 receives the
message followed by p zero bits, which is m(x) x^p. Stages above the job's
level receive zeros, so their remainders stay zero. When the last word has
left stage 9, the parity is

   r_1 + q_1 (r_2 + q_2 (r_3 + ... + q_(L-1) r_L))

which follows from expanding m(x) x^p through the quotients of the stages. A
chain of nine constant multipliers (``pnf_bch_enc_mul``) evaluates this Horner
form 64 bits per clock, least significant chunk first. Because the remainders
above the level are zero, the chain does not depend on the level, and only the
number of chunks changes.

Every flop input in the cascade and the chain is one XOR tree. With the present
tables a remainder bit of a stage is the XOR of at most 44 state bits and one
input bit, a quotient bit of at most 38 state bits, and a product bit of at most
59 window bits (the largest weight of a q_i) and one remainder bit.

Level table
~~~~~~~~~~~

The stage matrices and the level table are constants in
``pnf_bch_enc_tables_pkg``, which ``scripts/gen_bch_tables.py`` generates and
checks against the generator polynomials of galois. The stream of a job must be
a whole number of 64-bit words, so ``lead`` zero bits are placed in front of
the message. Leading zeros do not change a remainder. The chain output is
shifted up by ``align`` bits to place the parity at the top of the parity
field. The bits shifted in below the parity are ones, and at t = 72 they are
the seven padding bits of byte 1151.

.. list-table::
   :header-rows: 1

   * - ``t_level``
     - parity bits p
     - ``lead``
     - stream words
     - chunks
     - ``align``
     - parity bytes
   * - 1
     - 112
     - 0
     - 130
     - 2
     - 16
     - 14
   * - 2
     - 224
     - 16
     - 132
     - 4
     - 32
     - 28
   * - 3
     - 336
     - 32
     - 134
     - 6
     - 48
     - 42
   * - 4
     - 448
     - 48
     - 136
     - 7
     - 0
     - 56
   * - 5
     - 560
     - 0
     - 137
     - 9
     - 16
     - 70
   * - 6
     - 672
     - 16
     - 139
     - 11
     - 32
     - 84
   * - 7
     - 784
     - 32
     - 141
     - 13
     - 48
     - 98
   * - 8
     - 896
     - 48
     - 143
     - 14
     - 0
     - 112
   * - 9
     - 1,001
     - 7
     - 144
     - 16
     - 23
     - 126

A ``t_level`` of 0 or from 11 to 15 is encoded as level 9, and the bound
checker flags such a job.

Page buffer access
~~~~~~~~~~~~~~~~~~

An encoder issues the 33 reads of a slot in order and keeps at most two words
reserved, counting both reads in flight and words not yet consumed, so read
data never has to wait. It captures the data ``PBUF_RD_LATENCY`` clocks after
each accepted read. From word 32 it keeps only bytes 1024 and 1025. After the
parity is complete it writes words 32 to 35 in order. Word 32 carries the two
metadata bytes in lanes 0 and 1 and the parity from lane 2. Every byte after
the last parity byte is FFh.

Both encoder slots can work on one channel. The pool arbitrates each channel's
port round robin between the slots that request it. A request that is not
accepted keeps its grant and its payload until the port accepts it.

Jobs and results
~~~~~~~~~~~~~~~~

A job is taken by the lowest-numbered slot whose two encoders are idle, so
jobs start in arrival order. ``enc_dmover_job_ready`` is low in reset and in
the first clock after it, and high while a slot is idle. A finished encoder presents its job on
``enc_dmover_done`` once the page buffer has accepted its fourth write. When
both have finished, the pool returns them round robin, and the presented job
is held until accepted.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``dmover_enc_job_valid``, ``enc_dmover_job_ready``, ``dmover_enc_job``
     - in, out, in
     - job (``pnf_ecc_job_t``: channel, buffer, slot, ``t_level``)
   * - ``enc_dmover_done_valid``, ``dmover_enc_done_ready``, ``enc_dmover_done``
     - out, in, out
     - finished job, equal to the job taken
   * - ``enc_pbuf_valid``, ``pbuf_enc_ready``, ``enc_pbuf_req``
     - out, in, out
     - page buffer request per channel (``pnf_pbuf_req_t``)
   * - ``pbuf_enc_rvalid``, ``pbuf_enc_rdata``
     - in, in
     - read data per channel

The clocks from job acceptance to done acceptance, without back-pressure, are
given below. They were measured in the unit test with ``+smooth``.

.. list-table::
   :header-rows: 1

   * - ``t_level``
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
   * - clocks
     - 159
     - 163
     - 167
     - 170
     - 173
     - 177
     - 181
     - 184
     - 187

At t = 72 the two encoders finish a 16-slot page in about 1,500 clocks, while
the NAND transfer of a page takes 4,608 clocks, so the pool keeps up with three
channels programming at the full bus rate.

Reset
~~~~~

Reset drops every job in flight and returns nothing for it. A job dropped while
writing can leave some of words 32 to 35 written and the others unchanged, so
the data mover must run the job again. Read data that returns after reset is
ignored. In the chip the data mover and the scheduler share the reset, so the
program is forgotten with its buffer, and the next program staged in that
buffer writes words 0 to 32 of every slot before its own encoder jobs rewrite
words 32 to 35. Partly written parity therefore never reaches the NAND.

Checks and tests
~~~~~~~~~~~~~~~~

``pnf_bch_enc_chk`` is bound to the pool. It asserts that the pool is quiet in
reset, that requests and results hold their payload until accepted, that a job
names a slot with no job in flight and a level from 1 to 9 or ``ECC_LDPC``,
that at most two jobs are in flight, that reads touch only words 0 to 32 and
writes only words 32 to 35 of a slot with a job in flight, and that read data
returns exactly ``PBUF_RD_LATENCY`` clocks after the accepted read.

``dv/unit/bch_enc/run.sh`` builds the testbench and runs it. The expected slot
words come from ``galois.BCH(16383, d=2*t+1, extension_field=galois.GF(2**14))``
at test time, five messages per level (all FFh, all zeros and three random).
The testbench models every channel's page buffer port with random ready
stretches, runs every vector once on random channels, buffers and slots with
both encoders busy, then asserts reset six times in mid-traffic, offers a job in
the first clock after each reset, and runs the dropped jobs again. It checks
words 32 to 35 of every finished slot, and at the end that no other word of any
buffer has changed.

Synthesis
~~~~~~~~~

``syn/syn_unit.sh`` synthesizes one module with Yosys on the ASAP7 slow-corner
RVT libraries and reports cells and, with OpenSTA, the worst slack before
placement. The results for one encoder are given below. They come from
``syn/syn_unit.sh pnf_bch_enc_core`` with the package, the table package and
the encoder files, at a clock of 3,125 ps with an ideal clock and no wire load.
The figures of the pool with both BCH and both LDPC encoders are given in the
Synthesis and timing document, section Results. No
layout has been run.

.. list-table::
   :header-rows: 1

   * - module
     - cells
     - flip-flops
     - area
     - worst path
     - slack at 3,125 ps
   * - ``pnf_bch_enc_core``
     - 57,025
     - 4,869
     - 8,895 um^2
     - 709 ps
     - 2,396 ps

Decoder
-------

The decoder pool (``pnf_bch_dec_pool``) holds ``NUM_DECODERS`` decoders
(``pnf_bch_dec``), four in the ring build and two in the stream build. A
decoder is a pipeline of three stages, a syndrome stage (``pnf_bch_dec_syn``),
an inversionless Berlekamp-Massey stage (``pnf_bch_dec_bm``) and a Chien search
(``pnf_bch_dec_chien``), followed by a write-back unit (``pnf_bch_dec_fix``)
that corrects the slot in the page buffer. Each stage works on a different
codeword and takes 144 clocks at t = 72, so a decoder accepts a new codeword
every 144 clocks. Every ``t_level`` from 1 to 9 is selected per job.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``dmover_dec_job_valid``, ``dec_dmover_job_ready``, ``dmover_dec_job``
     - in, out, in
     - job (``pnf_ecc_job_t``: channel, buffer, slot, ``t_level``)
   * - ``dec_dmover_result_valid``, ``dmover_dec_result_ready``,
       ``dec_dmover_result``
     - out, in, out
     - result (``pnf_dec_result_t``: channel, buffer, slot, ``fail``,
       ``corrected``)
   * - ``dec_pbuf_valid``, ``pbuf_dec_ready``, ``dec_pbuf_req``
     - out, in, out
     - page buffer request per channel (``pnf_pbuf_req_t``)
   * - ``pbuf_dec_rvalid``, ``pbuf_dec_rdata``
     - in, in
     - read data per channel, ``PBUF_RD_LATENCY`` clocks after the accepted
       read

Jobs and results
~~~~~~~~~~~~~~~~

Jobs are taken in arrival order. A decoder can take a job when its syndrome
stage has issued every read of the previous one and holds at most one other
job. The pool gives a job to the lowest-numbered decoder whose syndrome stage
is empty, and otherwise to the lowest-numbered decoder that can take one.
``dec_dmover_job_ready`` is low in reset and in the first clock after it. A
``t_level`` of 0 or above 9 is decoded as level 9, and the bound checker flags
such a job.

A result is presented after the page buffer has accepted every correction
write of the slot. Results of different decoders can return out of job order.
The pool collects them round robin into one output register, which holds the
result until it is accepted. ``corrected`` is the number of flipped bits, and
zero on a failure.

Syndrome stage
~~~~~~~~~~~~~~

The stage reads the 36 words of the slot in order and keeps at most four words
reserved, counting reads in flight and words not yet used, so read data never
waits. It consumes 64 bits per clock and updates the 72 odd syndromes S_1 to
S_143 by Horner's rule, S_j = S_j alpha^(64j) + sum of c_q alpha^(jq) over the
64 chunk bits c_q. Each syndrome bit is one XOR tree over the 14 old syndrome
bits and the 64 chunk bits. Bits from position n onward are forced to zero.

The stage always runs the 144 chunks of the 9,216-bit slot, so it evaluates
x^(9216-n) r(x) instead of the received polynomial r(x). This multiplies every
syndrome S_j by alpha^(j(9216-n)), which shifts the locator roots by a constant
and leaves L and the root count unchanged. The Chien search uses the same
frame, so all levels share one datapath.

Berlekamp-Massey stage
~~~~~~~~~~~~~~~~~~~~~~

When the stage takes the odd syndromes it forms the even ones as Frobenius
powers, S_(o 2^a) = S_o^(2^a), each a fixed linear map. It then runs the
binary form of the inversionless algorithm for t iterations. Iteration r first
computes the discrepancy d as the sum of lambda_i S_(2r+1-i) over the 73
locator coefficients (73 multipliers and one XOR tree), and in the next clock
sets lambda to gamma lambda + d x B (146 multipliers). When d is not zero and
L <= r, B becomes x lambda, gamma becomes d and L becomes 2r + 1 - L, otherwise
B becomes x^2 B. A window of 73 syndromes and a feed of the remaining ones
shift by two per iteration. The stage takes 2t clocks and counts L exactly as
galois does. The locator is kept to degree 72, which is exact whenever the
final L is at most t.

Chien search
~~~~~~~~~~~~

The search evaluates the locator at 64 stream positions per clock over the 144
chunks of the frame. Term k holds lambda_k alpha^(k(64c-9215)) for chunk c, so
position 63 - q of the chunk is a root when the sum of the terms, each
multiplied by alpha^(kq), is zero, and every term is multiplied by
alpha^(64k) for the next chunk. All multipliers are constants. The first chunk
is evaluated in the clock that takes the locator, straight from the locator
through the start constants alpha^(-9215k), which keeps the stage at 144
clocks.

Roots on positions from n onward are ignored. The roots of four chunks make
the flip mask of one page-buffer word, and each word with at least one flip is
written to a flip list with its word number. After the last chunk the search
compares the root count with L and the length with t, as the failure rule
requires. The flip list is a ``pnf_ram_1r1w`` of 72 entries of 262 bits in two
banks, so the search can fill one bank while the write-back unit empties the
other.

Write-back
~~~~~~~~~~

For a slot that decoded, the write-back unit reads its flip list in order and
runs a read-modify-write for each listed word, with up to four reads ahead of
their writes. Every flip of a word is merged into one write, and only codeword
bits ever change. A write takes priority over the next read, so a word with
flips costs two port accesses. For a failed slot nothing is written. The result
is presented once the last write has been accepted, and the bank is then free.

Page buffer ports
~~~~~~~~~~~~~~~~~

Each decoder has two requesters, the syndrome stage and the write-back unit,
each holding one registered request until it is accepted. For every channel the
pool grants its port round robin among the requesters that address that
channel. A grant stays on its requester while the port is not ready, so the
request presented on ``dec_pbuf_req`` never changes before it is accepted. The
pool records the requester of each accepted read and routes the word that
returns ``PBUF_RD_LATENCY`` clocks later back to it.

Throughput and latency
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - stage
     - clocks per codeword
   * - syndrome
     - 144
   * - Berlekamp-Massey
     - 2t (144 at t = 72)
   * - Chien search
     - 144
   * - write-back
     - 2 per corrected word plus about 6, 80 at most

Without back-pressure a lone job takes about 292 + 2t clocks from job to
result, plus two clocks per corrected word. The unit test measures 447 clocks
at t = 72 for a slot whose 71 errors lie in one word, and a steady rate of one
codeword per decoder every 144 clocks at t = 72. A decoder holds up to six
codewords: two in the syndrome stage (one being read ahead), one in each of the
other two stages and two in the flip list banks.

Each decoder contains 219 general GF(2^14) multipliers in the Berlekamp-Massey
stage and about 4,800 constant multipliers in the Chien search. The deepest
paths are the discrepancy (one general multiply and a 73-term XOR tree) and the
first chunk of the Chien search (a start constant, the input select and the
evaluation tree over 1,022 term bits).

Simulation
~~~~~~~~~~

The constant XOR networks of the syndrome update, the Frobenius expansion, the
Berlekamp-Massey update and the Chien search are functions that are called
inside the enabled flops, so a stage without work costs a simulator no
evaluation. The netlist is the same as with separate next-state signals. The
masks are constants in ``pnf_bch_dec_tables_pkg``, which
``scripts/gen_bch_dec_tables.py`` generates. The Chien evaluation masks are one
flat table of 896 rows, one per output bit, so that Verilator keeps the
evaluation as a loop instead of unrolling it. ``verilator --cc`` of the ring
pool gives about 4 MB of C++.

Reset
~~~~~

Reset drops every job in flight and returns nothing for it. A job dropped
during its write-back can leave part of its flips written, so the data mover
must decode the slot again. Read data that returns after reset is ignored.

Checks and tests
~~~~~~~~~~~~~~~~

``pnf_bch_dec_chk`` is bound to the pool. It asserts that the ports are quiet
in reset, that jobs, requests and results hold their payload until accepted,
that a job has a valid channel and level and goes to exactly one decoder, that
a result reports zero corrections on a failure and at most 72 otherwise, that
requests address the buffer, and that read data returns exactly
``PBUF_RD_LATENCY`` clocks after the accepted read.

``dv/unit/bch_dec/run.sh`` generates vectors with galois, builds the ring and
stream geometries and runs both. It runs every level, with 12 cases at t = 72,
9 at t = 8 and t = 40 and 6 at each other level, among them t + 1 and t + 8
errors (66 cases). ``run.sh <folder> long`` runs every level
with more cases. Per level the cases have 0 to t errors and t + 1 to t + 8
errors on random positions, errors packed into one word, in the parity only,
on the first and last codeword bits, on the metadata bytes, and flips in the
padding that must be ignored. Two patterns aim at the failure rule. One has at
most t errors of which some lie on degrees of the shortened part, folded into
the parity by x^i mod g(x), so the locator has roots outside the codeword. The
other adds a single error to a word of the t - 1 code that the t code rejects,
so that L > t. The expected slot, failure and corrected count are galois's.

The testbench models every channel's page buffer port with random ready
stretches and random result back-pressure, runs the cases concurrently on
random channels, buffers and slots, and compares the slot and the result of
every job. It asserts reset in mid-traffic, offers a job in the first clock
after it, and runs the dropped jobs again. It then checks that no other
page-buffer word has changed, measures the latency of a lone job per level and
the steady-state rate at t = 72, and fails a write that changes a bit outside
the codeword.
