Verification
============

The top-level testbench runs the ring build (``pnf_ring_top`` with eight
channels of eight CEs) against behavioral models of everything outside it. The
tests and the reference model are written from the interface specification
alone. Expected values come from the reference model, from the NAND model's
array, or from the specification's own tables, never from the design.

Testbench
---------

``tb_top`` instantiates the block with these models:

==========================  ================================================================
model                       role
==========================  ================================================================
``pnf_axi_mem_model``       sparse 256-bit AXI4 memory behind ``m_axi``, with random
                            back-pressure on every channel, random response latency or a
                            fixed read and write latency (``set_latency``), reordering
                            of responses between IDs and error responses on chosen
                            address ranges or at a random rate
``pnf_axil_master``         task-based AXI4-Lite master on ``s_axil``
``pnf_phy_model``           one per channel, checks every phase count, control vector and
                            gap against the profile of the cycle's epoch, and drives the
                            NAND targets behind it
``pnf_nand_model_pkg``      NAND targets of two LUNs with sparse arrays, page registers,
                            busy timers, write protect and injected faults
==========================  ================================================================

A write to host memory becomes visible only when its write response is sent.
A completion entry that is posted before the data it reports therefore fails
the data comparison whenever the response latencies reorder the two.

Every input of the block passes through ``pnf_port_skew`` on its way from the
models. When a test sets ``port_skew``, the block sees each input from the
falling edge on instead of the rising edge. The value at the next rising edge
is the same, so the block behaves as before, but an output that follows an
input within the clock then changes half a clock after the edge. ``tb_top``
watches every output of the block and counts, by name, each change that falls
neither at a rising edge nor in reset. The AMBA AXI protocol specification
(section "Handshake process") allows no combinational path between the input
and output signals of an interface, and the tests that set ``port_skew``
require the count to be zero. ``tb_stream_top`` holds the stream build's
ports to the same rule.

The test program (``pnf_top_test``) acts as the host. It writes descriptors
into a submission ring, rings the doorbell, polls the completion ring by phase
bit and returns the slots through ``CQ_HEAD``. Each command identifier is
unique among the commands in flight, and each command has its own data,
metadata and scatter-gather area in host memory. A read's destination is filled
with a poison pattern before the read is submitted.

The tests and their helpers are static methods of one class inside the test
program (``pnf_top_suite``), each test in its own include file. Verilator
inlines a module's tasks at every call, which once made the test program
hundreds of megabytes of C++, while a class method is compiled once. A new
test is one include file, one line in the test program's ``case`` and one line
in the suite list of ``dv/run_top.sh``.

Reference model
---------------

``pnf_ref_pkg`` predicts every completion from the descriptors and the
register settings that the test writes. It applies the intake checks in the
order the specification gives them, then the channel's offline and
write-protect state, then the faults that the test injected into the NAND
model. It keeps the history of
every page and block as a list of programs and erases in submission order.
Commands to one block complete in arrival order, so a read is judged against
the last program or erase submitted before it. A program or erase that failed,
timed out or was cut short by a reset leaves the page unknown, and a read of an
unknown or erased page may complete SUCCESS or UNCORRECTABLE without a data
comparison.

For a read of a known page the model gives the status, ``max_corrected`` and
``fail_map`` from the injected bit errors per slot and the command's t. The
comparison covers every host data byte and the metadata pair of every slot
that decoded. The bytes of a failed slot must still hold the poison pattern.

When the test has loaded retry tables and committed them, a read takes the bank
of its channel's epoch at submission, and the model runs the retry loop of the
specification over the NAND model's offset rule. Step 0 uses entry 0, step k
re-reads the slots still failing at entry k, and the loop ends at the first step
where none fails or at ``RETRY_LEN``. This gives ``retry_steps``, ``fail_map``
and ``max_corrected`` (the largest count of any slot when it decoded).

Slots given t + 1 to t + 8 errors are decided by galois. The NAND model gives
the bits it flips in each slot, and ``dv/tests/bch_decide.py`` decodes that
pattern alone, as if added to the zero codeword, because a decode depends only
on the syndromes. A failure puts the slot in the expected ``fail_map``. A
decode that succeeds is a miscorrection, and the injected bits together with
galois's flips give the bytes in which the host data must differ from the
programmed data. The test writes the patterns at its start and galois runs in
the background while the first reads run, so it needs the ``galois`` package on
the path of ``python3``. ``ecc_miscorrect`` has galois build its patterns
as well. ``dv/tests/bch_miscorrect.py`` writes the codeword of another
message plus at most t flips for each slot, and the NAND model flips exactly
those bits, so that the decoder must take the slot to that other codeword.

LDPC reads
~~~~~~~~~~

The model records the ``t_level`` of every program. A read whose code is not
the code of the page it sees (BCH against LDPC, either way) fails to decode in
every slot at every step, so it must complete UNCORRECTABLE with ``fail_map``
FFFFh, no correction, and ``retry_steps`` equal to the length of its bank's
table. A read of a BCH page at another BCH level is not modelled.

The outcome of an LDPC slot is not a function of its error count alone, so
the model uses two bounds: a slot with at most 12 injected errors decodes and
a slot with 300 or more fails, and a slot between them may go either way. A
slot of the second kind leaves the read's status, ``retry_steps`` and
``max_corrected`` open, and the slot's bit in ``fail_map`` free. Tests that
need an exact retry loop build their patterns from the two bounds only.
``python3 dv/tests/ldpc_jobs_check.py --bounds`` checks the bounds on the
bit-exact model at hard magnitude 4: at iteration limits 10 (the reset value)
and 12, all of 200 slots with 12 random errors in the message bits decoded, in
at most 4 iterations, all of 100 slots with 300 random errors failed, and an
erased slot failed. Errors
go into the 8,208 message bits unless a test asks for the whole slot, so that
the corrected count of a decoded slot is its error count.

When ``pnf_core`` has the LDPC pool (the test scripts then define
``PNF_LDPC``),
``info`` of every read that completes SUCCESS or UNCORRECTABLE must hold its
``t_level`` in bits 3:0, zero in bits 13:8 for BCH, and for LDPC the largest
iteration count of the last decode pass, nonzero. Bit 16 must be set only for a
read that a test expects to go through its soft loop. A read of a clean LDPC page
must give 1, since a codeword costs one iteration. For a read that runs alone
on its channel the tests take the expected count from the decoder jobs that
the job monitor saw, which are checked against the bit-exact model themselves.
In a build without the pool ``t_level`` 10 is INVALID at intake and ``info`` of
a read is not checked.

LDPC decoder jobs
~~~~~~~~~~~~~~~~~

``pnf_ldpc_job_mon`` watches only the job, result and per-channel page-buffer
ports of ``pnf_ldpc_dec_pool``. It is bound to the pool by
``dv/tb/pnf_ldpc_job_bind.sv``, which the test scripts compile when it exists.
That file is not yet written, since the pool's ports are not yet in the tree,
and an LDPC test fails while the monitor is not bound. A job opens a record on its
channel, buffer and slot. Every word that the pool reads from that slot is
stored in the record when its data return, every write is kept with its word
and data, and the result closes the record. Each job is written as it ends to
``<build>/<test>.ldpc_jobs``: its job fields, the 36 words it read, its
outcome, iteration count and corrected count, and its writes. A read or write
outside an open job, a second job on an open slot, a result with no job, or a
job that did not read each word of its slot exactly once is an error of the
monitor and fails the test.

The monitor also records combine jobs, which read their slot like a hard job,
and soft decode jobs. A soft job enters the pool from the soft store rather
than from the data mover, and reads no page-buffer word. Its record takes the
job's magnitude table at dispatch and the 144 store words that the decoder
loading its slot receives. The decoder interfaces are tapped at the pool's
soft load ports (``ldpc_soft_load_*``, ``soft_ldpc_word_valid`` and
``soft_ldpc_word``), and a load is matched to the one open soft job on its
slot. A load with no such job, a store word outside a load and a soft job that
did not load exactly 144 words are errors of the monitor. These ports are
inputs with a default of 0, so the monitor runs unchanged on a pool without
them. The pool does not have them yet and the bind leaves them open, so no
soft decode job of a top-level test is checked against the model until the
bind connects them. Combine jobs and soft jobs go to the dump as lines of their own, with
the strobe 0 flag of a combine job and the magnitude table of a soft job.

After a test has passed in the simulator, ``dv/run_top.sh`` and
``dv/run_stream.sh`` run ``dv/tests/ldpc_jobs_check.py`` on these files
whenever they exist, and always after an LDPC test. The script decodes every
job's input with the bit-exact model, at the job's magnitude and iteration
limit, and requires the same outcome, iteration count and corrected count,
and on success exactly the writes of slot words 0 to 32 that the model's
decided slot changes, with the decided data. A failed job must write nothing.
A combine job must have read its whole slot and must end with fail set, no
iteration, no correction and no write. The input of a soft job must equal,
bit for bit, the combine rule applied to the slot words that the combine jobs
of its channel, buffer and slot read, from the last one of strobe 0 on. Its
outcome, iteration count and corrected count must equal the model's decode of
that input with its magnitude table and limit, and it must write each of slot
words 0 to 32 once, with the model's decided bits on success and the signs on
failure. The script counts combine and soft jobs in its summary line.
The tests also write every slot of each programmed LDPC page as the array
holds it, descrambled, to ``<build>/<test>.ldpc_programs``, and the script
requires each to be the model's codeword of its message. A mismatch, an
unreadable line, a job kind that the model has no form for, missing files or a
model that cannot be imported fail the test, with the details in
``<build>/<test>.ldpc_check``. Its summary line (``LDPC_JOBS``) is printed
with the throughput figures. The LDPC
top-level tests have not yet run on a build with the LDPC pool, which is in
neither build, so they stop at their first check and are listed as known
issues.

Soft store data
~~~~~~~~~~~~~~~

The ``ldpc_soft`` suite of ``make test`` also builds
``tb_pnf_ldpc_soft_data`` around ``pnf_ldpc_soft`` in both geometries (eight
channels and four decoders, four channels and two decoders). The testbench
takes the store with one request bit, then for each strobe k reads a page of
random data through a NAND model LUN at the offset of soft entry k, places the
slots of the mask into a behavioural page buffer and sends one combine job per
slot in slot order. Every slot carries soft errors and marginal bits at its
first and last bits and at word and chunk edges, and random ones with
distances from -1 to ``SOFT_LEN`` + 2, so that some lie beyond every strobe
and some never read wrong. The next strobe starts only when every combine
result of the last one has arrived. The soft decode command then brings one
soft job per slot, which must come in ascending slot order with the command's
table and limit, and every decoder loads slots at once. Each of the 144 words
of every load must equal the sign and count that the NAND spec and the soft
table give, the center read's bit as the sign and one count for each strobe
that reads the bit otherwise. The testbench also checks the fields of every
combine result, 36 page-buffer reads per combine job and none outside the
owner's buffer, at most one decoder receiving a word in a clock, and that the
grant falls after the release. The loops are:

===================  =========  ======  ==================================  =====================
loop                 SOFT_LEN   slots   strobe offsets (P1)                 release
===================  =========  ======  ==================================  =====================
``len0``             0          all     0                                   final record
``len1``             1          0, 2,   0, 1                                buffer release
                                5, 15
``len6``             6          all     0 to 6, random back-pressure on     final record
                                        the page buffer, results and jobs
``len6_both_ways``   6          all     0, -1, 1, -2, 2, -3, 3              buffer release
===================  =========  ======  ==================================  =====================

Every loop passed in both geometries on seed 1 (62 checks each), run by
``dv/unit/ldpc_soft/run.sh``.

The NAND model can also flip exactly N bits at fresh random places in every
slot of every read, over the whole slot of 9,216 bits, from a seeded xorshift
state of its own (``random_count`` of an error spec, or ``set_random_errors``
for every page of a LUN). The tests use N = 36, the design load. An erased
page reads as FFh in every byte. Block rows 2, 3, 4 and 6 of the LDPC base
matrix have odd degree, so the all-ones word is not a codeword, and the tests
expect an unscrambled erased page read with LDPC to fail in every slot.

Soft recovery reads
~~~~~~~~~~~~~~~~~~~

The soft tests load each LUN's retry table with entry 0 at FEh and entry k at
F0h x k, so that every retry offset is negative, and its soft table with
``P1`` = k at entry k. The NAND model's soft bits (``add_soft_error``,
``add_soft_marginal``) then make every retry read equal the center read, and a
soft error of distance d reads right at every strobe k >= d. The slot patterns
are built by a formula shared by ``dv/tests/soft_patterns.svh`` and
``dv/tests/soft_cases.py``. Error i of slot s sits at codeword bit
(577 s + 61 i) mod 9,216.

======================  =======================================================
pattern                 bits
======================  =======================================================
recover                 120 errors at distances 1, 2 and 3 in turn
fail                    400 errors at distance 9, beyond every strobe
marginal                the recover errors, and two strobe-only flips of
                        distance 1 in each of the slot's 36 words
near                    120 errors at distance 1
======================  =======================================================

Before the first soft test of a run, the scripts run ``soft_cases.py``, which
decodes all 16 slots of each pattern with the bit-exact model on the all-zero
codeword. Every pattern must fail hard decoding at the reset settings
(magnitude 4, limit 10). The soft decode, at the soft limit of 40, must
succeed in every slot for recover, marginal and near at ``SOFT_LEN`` 6 with
the reset magnitudes and for near at ``SOFT_LEN`` 1 with a magnitude of 1 for
a count of 1 (``SOFT_MAG`` 0005_394Fh), and fail in every slot for fail. A
pattern that ends otherwise fails every soft test of the run. The run prints
one ``SOFT_CASE`` line per check.

The reference model keeps a page with soft bits clean, and the test gives the
read's outcome itself: ``retry_steps`` equal to the bank's ``RETRY_LEN``,
``fail_map`` the slots of pattern fail, SUCCESS or UNCORRECTABLE to match, and
the soft flag in ``info`` bit 16. ``max_corrected`` and the iteration count in
``info`` are left to the job check. Data of the decoded slots are compared with
the programmed page as for any read. The tests also require, from the NAND
model's event log, the read-offset writes of the loop in order (retry entries,
the center entry, the strobes, then entry 0) in the read's epoch, the LUN left
at entry 0, every soft job of the read writing message words 0 to 32, a failed
slot's words equal to its center read, and ``LUN_SOFT`` of every LUN equal to
the reads that completed SUCCESS through a soft loop. ``info`` bit 16 of every
other read must be 0.

The soft tests need the NAND model's soft bits. The test scripts define
``PNF_SOFT_MODEL`` when the model has them, and without it every soft test
fails at its start.

``soft_cases.py`` ends all five checks as required. Every soft test of both
builds has passed on the present tree (``dv/run_top.sh`` and
``dv/run_stream.sh`` without coverage), with every combine and soft decode
job equal to the model, and none is listed as a known issue.

LDPC reference model
--------------------

``dv/refmodel/pnf_ldpc_ref.py`` is the reference for the LDPC code and decoder,
in Python with numpy, galois and the ``ldpc`` package. It builds H from the
base matrix table in section "Code" of "LDPC code and decoder", never from
the RTL package, and implements the encoder by accumulation, the slot bit
order and the decoder algorithm of that document bit for bit. The 144 checks of a layer
share no variable, so the model updates a whole layer at once and decodes a
batch of slots together.

A testbench uses it through a job file, one job a line (lines starting with
``#`` are skipped):

=========================================  ==================================================
line                                       meaning
=========================================  ==================================================
``hard <limit> <magnitude> <slot>``        hard job, slot bytes 0 to 1,151 as 2,304 hex digits
``llr <limit> <llrs>``                     job on given LLRs, 9,216 hex digits of 4-bit sign and
                                           magnitude (``8`` to ``f`` are -0 to -7), bit 0 first
``soft <limit> <table> <signs> <counts>``  soft job, the magnitudes of strobe counts 0 to 6 as
                                           seven hex digits, the signs packed as a slot (2,304
                                           hex digits) and one strobe count per bit (9,216 hex
                                           digits, bit 0 first)
=========================================  ==================================================

``python3 dv/refmodel/pnf_ldpc_ref.py decode <jobs> <results>`` writes one
line per job, ``<ok|fail> <iterations> <corrected> <words> <slot>``. The
words field is 9 hex digits with bit w set when slot word w (256 bits) is
written. For a hard job the slot is the slot after the decoder's writes. An
LLR job has no slot of its own, so its words field is 0 and its slot is the
decided codeword on success and the signs of the input on failure. A soft job
gives the same slot and the words field ``1ffffffff``, since it writes words 0
to 32. ``encode`` turns messages (slot bytes 0 to 1,025 as hex, one a
line) into slots, and ``jobs`` writes hard jobs of random codewords with a
given number of random bit errors. ``softjobs`` writes soft jobs of random
codewords read at strobes 0 to 6 (see the soft agreement check below).

The ``ldpc_model`` suite runs the model's self-checks (each listed by name in
its log), 100 slots of the agreement check below and a job file through the
command line. The self-checks are:

* the constants of ``pnf_ldpc_code_pkg`` against the table, with each layer's
  columns in the schedule order that the package states;
* the row degrees, column weights and layer overlaps of H;
* no 4-cycle (two checks share at most one variable), and the same 6-cycle count
  from the check graph of H as from the base matrix;
* H c = 0 over GF(2) in numpy for 20 encoded words, and the parity of four of
  them against a systematic solve by GF(2) row reduction in galois;
* the slot packing and the LLR hex format;
* the layer-wide decoder against a check-by-check transcription of the
  algorithm on four jobs (hard, soft, success and failure), and batched
  against single decodes;
* the outcome rules: a codeword succeeds in one iteration, every success is a
  codeword, 20 slots of 36 errors decode to the sent word, the corrected count,
  a failure at the limit and the words written;
* the soft input: the combine rule, the mapping of sign and count to an LLR
  with a magnitude of 0 taken as 1, the register form of ``SOFT_MAG``, the
  layout of a soft store word, a clean soft slot, four slots of 200 errors and
  40 marginal bits that decode soft and fail hard, their corrected counts, a
  soft job check by check, and the words and data of a soft job that succeeds
  and of one that fails.

The agreement check decodes slots of 0 to 80 random bit errors (hard
magnitude 4, limit 63) with the model and with the ``ldpc`` package's
floating-point min-sum decoder (scale 0.75, limit 63). The package has no
layered schedule: its serial schedule updates one variable at a time, and that
is the one used. Where both decode they must give the same codeword. The
``ldpc_model_long`` suite of ``make test-long`` runs it on 1,000 slots (seed
1) and measured:

==================================  ======
figure                              slots
==================================  ======
slots                               1,000
decoded by the model                821
decoded by the ``ldpc`` package     881
decoded by both                     821
same codeword                       821
==================================  ======

The agreement rate is therefore 100%, and every decode of either decoder gave
the sent word. The package decodes more slots because it works in floating
point without saturation.

The soft agreement check (``agree --soft``) does the same on soft jobs. Each
slot holds 40 to 240 random soft errors and a quarter as many marginal bits,
with distances drawn from 1 to 8. Six strobes at offsets 1 to 6 are combined
by the combine rule, so the errors of distance 7 and 8 lie beyond every strobe
with a count of 0. The model decodes with the reset magnitudes of
``SOFT_MAG`` and limit 40. The package is given the signs as the received word
and, for each bit, the error probability 1 / (1 + e^m) of its magnitude m, so
that its channel LLR equals the model's. The default suite runs 100 slots
(seed 2), and ``ldpc_model_long`` measured on 1,000 slots (seed 1):

==================================  ======
figure                              slots
==================================  ======
slots                               1,000
hard decode of the signs, limit 40  126
decoded by the model                409
decoded by the ``ldpc`` package     432
decoded by both                     409
same codeword                       409
==================================  ======

The soft agreement rate is therefore 100%, and every decode gave the sent word.

Suspension
----------

The reset contents hold no suspend or resume program, so the tests that
suspend load them through the shadow bank, commit it and load the other bank
too, so that every later epoch of the channel has them. They sit in the free
range of the table, clear of the reset programs, and both act on the row of
the suspended operation:

=========  ====================================================================
entry      program
=========  ====================================================================
suspend    pc 56 to 60: CMD 61h, ADDR row, WAIT_READY ``TO_SUSPEND``,
           STATUS_POLL 78h recorded without a loop, END
resume     pc 61 to 63: CMD D2h, ADDR row, END
=========  ====================================================================

The NAND model takes 61h and D2h with three row cycles. For every LUN a test
watches, it records each 00h with its row and the number of the suspension it
fell in (0 when no operation was parked), the clock at which each erase or
program busy time ended, and every suspend and resume command. The reference
model (``pnf_ref_suspend_plan``) gives the suspension each read must fall in
from ``SUSPEND_LIMIT`` and ``READS_PER_SUSPEND``. Reads that arrive one at a
time, each after the previous one completed, take one suspension each up to
the limit. Reads queued together fill each suspension up to
``READS_PER_SUSPEND``. Every later read runs after the operation has ended.

The suspend latency is the time from the end of the model's suspend busy time
to the read's 00h, measured in clocks by the NAND model. It is measured with
the CE mate erasing back to back and reads streaming data out on three other
CEs of the channel, under the reset profile and under a slow profile
written to the shadow bank and committed. A round fails when the figure reaches
600 clocks, and each test prints its worst figure per profile on a
``SUSPEND_LATENCY`` line. The CE mate erases rather than programs because an
erase holds no page buffer. A program holds one of the two buffers of the
channel through data-in and tPROG and can keep the read waiting for a buffer
until the erase has ended, so that nothing is suspended. The slow profile
differs from the reset profile in these fields:

==========================  ==================================================
slow profile field          value
==========================  ==================================================
command cycle phases        5, 4 and 1 clocks
address cycle phases        5 and 4 clocks
data-in cycle               2 clocks
data-out cycle              two phases of 1 clock
status read phases          6 and 2 clocks
``T_WHR``, ``T_ADL``        30 clocks
``POLL_INTERVAL``           200 clocks
==========================  ==================================================

The same rounds check the bus hold of the fast path. The read's 00h must follow
the confirming 78h status read of its LUN directly, its five address cycles
and 30h must follow the 00h, and when the CE mate was busy at the end of the
suspend busy time, the 78h poll that found the LUN ready must come directly
before the confirming status read. A cycle of any other operation in between
fails the round. The poll is required only while R/B# stays low from the end
of the suspend busy time to the read's 00h. A busy time that the CE mate
starts inside its ``t_wb`` gap is not on R/B# yet, so R/B# can show LUN 0
ready and the sequencer rightly sends no poll. The rounds take the mate's
busy state from the NAND model and R/B# from the pins, as
``suspend_retry_mate`` does, and the per-channel note gives the number of
rounds in which R/B# rose before the 00h with the mate busy.

Sequence table
--------------

The sequence table's port and reset contents are checked at unit level. The
expected words of the reset contents are typed from the sequence table section
in ``tb_pnf_cfg`` and in ``reset_mi`` of the top-level register package, and
the programs' bus cycles are judged by the NAND model.

================================  =======  ==================================================
case                              suite    expected
================================  =======  ==================================================
reset load                        ``cfg``  ``cfg_init_done`` 256 to 300 clocks after reset
                                           (258 measured); the words of the new format, the
                                           retry programs and entries 8 and 14 read as typed,
                                           and words 52 to 116 read as END in both banks
table write and read under a      ``cfg``  64 writes and 64 reads of random ``SEQ`` words at
fetch in every other clock                 random phases take at most one clock more than
                                           with the sequencer idle, at least one of each
                                           waits, and every fetch returns its word a clock
                                           after the request
copy under a fetch in every       ``cfg``  answered at most 256 clocks later than the same
other clock                                copy with the sequencer idle, shadow bank equal to
                                           the active bank, no fetch disturbed
slave read with the sequencer     ``cfg``  the read returns the word within 200 clocks
fetching the same bank as often
as it can
retry step and restore of the     ``seq``  as listed in the channel sequencer document
reset contents
read pair of the reset contents   ``seq``  as listed in the channel sequencer document,
                                           through the 7-bit pair branch
fetch gap                         every    ``a_fetch_gap`` in ``pnf_seq_chk`` and
                                  build    ``pnf_cfg_epoch_chk``, ``a_retry_gap``,
                                           ``a_table_wait`` and ``a_init_no_fetch`` in
                                           ``pnf_cfg_epoch_chk``
================================  =======  ==================================================

The ``cfg``, ``seq``, ``chan`` and ``ram`` suites passed on the 128-word table,
with 290, 93, 75 and 10 checks. ``dv/formal/run.sh`` passed the five tasks that
``make formal`` then had, and ``make lint`` and ``make elab`` were clean on both builds.

At the top level ``smoke``, ``main_path``, ``commit_tables``, ``commit_cost``,
``recovery``, ``pairs`` and ``suspend`` were run with ``dv/run_top.sh``. On a
machine with a load of about 36 for its 8 cores, every test but ``smoke``
reached the 15-minute limit of ``run_one`` without a result, so those six were
run again with the command line of ``run_one`` and no time limit.
All six passed. ``suspend`` gave a worst suspend latency of 196 clocks with
the reset profile and 191 clocks with the slow profile, and ``commit_cost`` gave a largest loss of 0.01% on channels 1 to 7 (mean 0.00%)
and 0.02% on channel 0, with 4 commits and 22 refused shadow writes.
``recovery`` then loaded its own retry programs on every channel and, on
channel 3, turned pairing off to place them in the words of the pair code, so
it did not run the retry programs of the reset contents. It now runs them on
channels 0 to 2 (see the top-level tests).

Checkers
--------

These checks run in every test:

* Every descriptor gets exactly one completion, with the command identifier of
  a command in flight and zero in the reserved fields. At the end nothing is
  outstanding, ``SQ_HEAD`` equals the tail, ``CQ_TAIL`` equals the head and
  ``GLOBAL_STATUS.TAGS_FREE`` is 256, so every accepted tag has returned.
* Read data equal the last programmed data unless the completion reports
  UNCORRECTABLE, in which case only the failed slots may differ.
* After a successful program the NAND array holds the host data and metadata
  at the slot layout of the specification, scrambled with the specified
  keystream when the SCRAMBLE flag is set, with FFh padding after the parity.
* No bus cycle of an operation carries another epoch. The PHY model checks this
  within each command sequence, and the NAND model checks it over each LUN's
  operation.
* No LUN receives a command other than status, reset or suspend while busy.
  The NAND model counts every violation.
* Every phase count, control vector and gap matches the profile of the cycle's
  epoch. The gaps include ``t_wb`` and ``t_rr`` around R/B#, and every test
  prints how many of these two it checked.
* Every AXI4 burst is INCR of 32-byte beats, aligned, and inside one 4 KiB
  page, and ``wlast`` matches the burst length.
* A cycle watchdog (``+WATCHDOG``, 2,000,000 clocks by default) ends a hung
  test as a failure. A command that does not complete within its own limit
  ends the test at once. Either way the log lists the missing commands and
  the host memory and NAND activity seen so far.

Every test reaches these checks, because the end of a test, a command that
never completes and the watchdog all end in the same model checks.

Gate-level checks
-----------------

``make gls`` (outside CI) simulates the synthesized netlist of every unit in
Icarus from X through reset and checks that its control outputs are known
from the first clock after reset, and runs top-level tests of both builds
with units as netlists. The stimulus, the lists of control outputs, the runs
and the results are given in the section "Gate-level checks" of "Synthesis
and timing".

Planted test bugs
-----------------

``make planted`` (outside CI) shows that the checks of the top-level tests
fail when what they check breaks. ``dv/planted.csv`` lists deliberate test
bugs and RTL faults, one edit of one line each. None of them is a switch or a
parameter of the product. ``scripts/planted.py`` applies each row to a copy of
the tree, builds the chip in that copy and runs the row's test there. A row is
caught only when the test fails and its log holds the check that the row
names. A build error or a wall-clock time-out is not a catch, and the
testbench's cycle watchdog is. A run with an assertion error counts as a
failing test, as in ``dv/run_top.sh``.

Each worker of the script (``--jobs``) builds its rows one after another in
one copy at a fixed path, because Verilator writes file names into its C++
and the compiler cache can serve a file only to a build at the same path.
With ``ccache`` installed the script sets ``OBJCACHE=ccache`` as ``.ci/run``
does. ``--jobs 2`` gives each build one compile job, and
``scripts/planted.py ID...`` runs chosen rows.

The results below are those of the last run of each row. Most rows last ran
on the tree of release 1.0, with the checks added to ``stream_random``,
``commit``, ``pairs`` and ``throughput_latency`` for the missed rows (see
below). The rows ran two at a time, each with two compile jobs, on the
eight-core machine beside other work at load averages of 11 to 25. A row took
4 to 32 minutes of wall-clock time, its build included. The compiler cache
served 44% of the compilations of the pass, most files of some rows and next
to none of others. ``retry_entry`` last ran on the tree with the LDPC
hard-decision units, before the soft recovery work, and took 28 minutes from its start with one compile
job at load averages of 17 to 22, the wait for a build slot included.
The rows run after it ran one at a time with two compile jobs on the tree
with the soft recovery work, at the lowest scheduling priority beside CI runs
at load averages of 10 to 42. ``epoch_per_channel`` and ``tag_return`` took
17 minutes each, ``suspend_limit`` 11 minutes, ``epoch_flip`` and
``commit_profile`` 12 minutes each and ``galois_decision`` 8 minutes, the
build included. The first run of
``galois_decision`` had no galois in its Python, so ``ecc_levels`` stopped on
its own check that galois gave no decisions, which is not a catch. The row
was run again with galois installed.

.. list-table::
   :header-rows: 1
   :widths: 18 14 40 28

   * - row
     - test
     - test bug, and the check that must fail
     - result
   * - ``retry_entry``
     - ``recovery``
     - the reference model's retry entry 1 differs from the one loaded; the
       feature-write check
     - caught, ``two slots recover at step 3 (ch 0 ce 0 lun 0 t 72): feature write 0 sets offset 10 in epoch 1, expected 11 in epoch 1``
   * - ``galois_decision``
     - ``ecc_levels``
     - galois's first decision past t is turned around; the ``fail_map``
       check
     - caught, ``cid 55 opcode 1 ch 0 ce 0 lun 0 block 51 page 0: fail_map 0222, expected 0220``
   * - ``epoch_flip``
     - ``commit``
     - channel 6's PHY model sees bit 0 of the epoch inverted in data-out
       cycles after clock 40,000; the NAND model's epoch check
     - caught, ``ch6.ce5: data output on lun 1 carries epoch 1, its op started in epoch 0``
   * - ``commit_profile``
     - ``commit``
     - the PHY model is given the old profile for epoch 1; its phase-count
       check
     - caught, ``ch3 phy at 24045: CYC_CMD cycle epoch 1 phase 0 ran 6 clocks, profile gives 4``
   * - ``commit_stall``
     - ``commit_cost``
     - host writes stall for 2,000 clocks after each commit; the 1% loss
       check
     - caught, ``channel 1 loses 18.05% of its data-bus busy to commits on channel 0``

Planted RTL faults
~~~~~~~~~~~~~~~~~~

The second group of ``dv/planted.csv`` holds one deliberate fault of the RTL
for each feature of the feature list. Each changes one line of a copy, so that
the feature breaks where a host would see it.

.. list-table::
   :header-rows: 1
   :widths: 18 14 40 28

   * - row
     - test
     - fault
     - result
   * - ``suspend_limit``
     - ``suspend``
     - a LUN takes one suspension more than its suspend limit
     - caught, ``ch 3 suspend limit 2: read 2 (row 100a02) ran in suspension 3, expected 0``
   * - ``read_bypass``
     - ``main_path``
     - every command of a LUN is chained behind the one before it, whatever its block
     - caught, assertion ``a_head_oldest`` of ``pnf_sched_order_chk``
   * - ``block_hazard``
     - ``review``
     - every command enters the table as a head, so commands to one block are not ordered
     - not run, see below
   * - ``epoch_per_channel``
     - ``commit``
     - every channel's scheduler takes the epoch of channel 0
     - missed twice, then caught with the stronger test, ``die reset after the busy timeout: 1 bus cycles under epoch 0 and 32314 under epoch 2, expected none under epoch 0``
   * - ``retry_table_end``
     - ``recovery``
     - a read retries once past the end of its retry table
     - caught, ``retry_steps 8, expected 7``
   * - ``plane_pairs``
     - ``pairs``
     - no entry is offered as the plane 0 half of a pair
     - missed in the first run, then caught with the stronger test, ``ch 0 erase pair of blocks 60 and 61, plane 1 first: no multi-plane sequence for rows 003d00 and 003c00``
   * - ``program_suspend``
     - ``suspend``
     - a running program is never suspended for a read
     - caught, ``ch 1 program suspension: the read ran in the suspension``
   * - ``offline_sweep``
     - ``abort``
     - ``OFFLINE`` no longer marks the channel's queued commands
     - caught, ``ch 2: no queued command was left to abort at the offline write``
   * - ``die_reset_status``
     - ``die_reset``
     - an operation stopped by a die reset completes SUCCESS
     - caught, ``status SUCCESS, expected ABORTED_BY_RESET``
   * - ``sequence_table_bank``
     - ``commit_tables``
     - the sequencer fetches from bank 0 in every epoch
     - caught, ``info b655d7ec, expected 49464e4f`` (READ_ID of channel 3)
   * - ``scrambler_seed``
     - ``main_path``
     - the slot seed leaves out the row constant
     - caught, ``array page ch 0 ce 0 lun 0 block 20 page 2 t_level 9 scramble 1: 16368 bytes differ from the programmed data``
   * - ``encoder_level``
     - ``ecc_levels``
     - the encoder runs every page at t = 72
     - caught, ``array page ch 0 ce 0 lun 0 block 51 page 0 t_level 1 scramble 0: 1777 bytes differ from the programmed data``
   * - ``uncorrectable_report``
     - ``recovery``
     - a read with failed slots completes SUCCESS
     - caught, ``status SUCCESS, expected UNCORRECTABLE``
   * - ``busy_timeout_status``
     - ``status``
     - an operation that timed out completes SUCCESS
     - caught, ``status SUCCESS, expected TIMEOUT``
   * - ``error_count``
     - ``status``
     - program failures are left out of ``ERR_COUNT``
     - caught, ``LUN_STATUS.ERR_COUNT of ch 3 ce 2 lun 0`` reads 0, expected 1
   * - ``irq_coalescing``
     - ``smoke``
     - ``THRESHOLD`` is taken as 1
     - caught, ``register IRQ_STATUS.PENDING after 1 of 3 completions (00058) reads 00000001``
   * - ``cq_burst_length``
     - ``throughput_latency``
     - a completion burst that starts in the upper half of a beat is one beat short
     - missed in the first run, then caught with the stronger test, ``AXI memory saw 3 protocol errors``
   * - ``sg_entries``
     - ``main_path``
     - the data mover stays on the first scatter-gather entry
     - caught, ``array page ch 0 ce 0 lun 0 block 20 page 1 t_level 9 scramble 0: 8859 bytes differ from the programmed data``
   * - ``tag_return``
     - ``random``
     - a returned tag is written to the free list as the slot's own index
     - caught, ``cid 257 carries tag 0, expected 3 from the tag pool order``, then assertion ``a_alloc_free_tag`` of ``pnf_fe_chk``

Stream rows
~~~~~~~~~~~

The third group of ``dv/planted.csv`` holds faults of the stream interface
(``pnf_stream_if``). A row whose test name starts with ``stream_`` is built
with ``dv/run_stream.sh`` and run on the stream build.

.. list-table::
   :header-rows: 1
   :widths: 18 14 40 28

   * - row
     - test
     - fault
     - result
   * - ``stream_skid``
     - ``stream_random``
     - a descriptor that arrives while the head waits keeps the skid
       register's old contents, so the block runs an old descriptor again
     - missed in the first run, then caught with the stronger test, ``completion for cid 0 (tag 45, status INVALID) that is not in flight``
   * - ``stream_request_drop``
     - ``stream_main_path``
     - a data request is taken from the completion select while
       ``m_cmpl_tready`` is low, so it leaves the port before the host takes it
     - caught, assertion ``a_cmpl_stable`` of ``pnf_stream_if_chk``

Missed rows
~~~~~~~~~~~

``stream_skid`` passed ``stream_random`` in its first run, with all 240
commands completed. The host offered descriptors with random gaps, so no
descriptor was taken while the head waited and the skid register was never
loaded. ``stream_random`` now ends with 320 READ_STATUS offered one per clock,
more than the 256 tags, so that two descriptors wait inside the block while no
tag is free, as the stream interface section of the specification gives it.
The test checks that ``s_cmd_tready`` went low with exactly two descriptors
waiting for a tag, and that every command completes. With the fault the second
descriptor is replaced by the skid register's reset contents, which completes
INVALID for a command identifier that is not in flight. The second run of
the row failed on that completion.

``epoch_per_channel`` passed ``commit`` twice. The faulted port carries
the channel's epoch only into the scheduler's own die reset after a busy
timeout, because every command takes its epoch at the pick, and a retry step,
restore or resume that of its own operation. No read of ``commit`` could
therefore change its timing, which is what the row's pattern names. Before the
second run ``commit`` was given a RESET_LUN to channel 3 after the old bank has
drained, with a check that none of its bus cycles carries epoch 0
(``RESET_LUN after the drain: N bus cycles under epoch 0``). That check passes
on the product, but a RESET_LUN from the host is dispatched like any command
and takes its epoch at the pick, so it did not reach the fault either.
``commit`` now ends with a busy timeout on channel 3, which does reach it. The
second commit also shortens the read timeout, a read of CE 0 then hangs in the
NAND model, and the die reset that the scheduler sends after the timeout must
put no bus cycle of channel 3 under epoch 0, while channel 3 is in epoch 2
and channel 0 in epoch 0 (``die reset after the busy timeout: N bus cycles
under epoch 0``). The row now names that check. ``commit`` passes with it on
the product (seed 7, 264,687 clocks, with one TIMEOUT completion on channel
3). The row's third run, with the new check, ended in its build, where
Verilator was stopped by the machine's out-of-memory handler (signal 9)
beside other work. The fourth run failed on the new check at clock 217,677.
The PHY model also flagged the command cycle of that die reset on channel 3,
whose phase counts came from the epoch 0 profile.

``plane_pairs`` passed ``pairs``. The fault clears only the plane 0
candidates of the partner query. In every pair of the test the plane 0 command
was submitted first, so it was the first command of the pair and found its
partner among the plane 1 candidates, which the fault leaves alone. ``pairs``
now also runs an erase pair on every channel with the plane 1 command
submitted first, so that its lower tag makes it the first command of the
pair, as the multi-plane section of the specification orders it, and checks
that order of the tags. The second run of the row failed on the new erase
pair of channel 0, whose two erases ran alone.

``cq_burst_length`` passed ``throughput_latency`` in its first run. Under
sustained reads every completion was posted alone, and a burst of one entry
is one beat long with or without the fault, which shortens only a burst of an
even number of entries that starts in the upper half of a beat.
``throughput_latency`` now ends with eight rounds of status reads under slow
write responses, so that entries wait behind four bursts in flight. The
second run of the row failed on the AXI memory model's burst check
(``AXI memory saw 3 protocol errors``).

``retry_entry``, ``galois_decision``, ``epoch_flip``, ``commit_profile``,
``suspend_limit``, ``block_hazard`` and ``tag_return`` were not run in that
pass, which ran the rows that had never run and the second runs of the missed
rows first and was then cut short. Of them ``retry_entry``, ``tag_return``,
``suspend_limit``, ``epoch_flip`` and ``galois_decision`` have run since, and
all five were caught, as was ``commit_profile``. ``block_hazard`` was
started after them and stopped in its build, for time, so it has not run again.

The ``read_bypass`` and ``block_hazard`` rows failed in an earlier run on the
bound assertion ``a_head_oldest`` of ``pnf_sched_order_chk`` (chain head
differs from the oldest entry of its block), which reached the error limit and
stopped the simulation before the test's own check (the bypass check of
``main_path`` and the data comparison of ``review``). Each row then named only
the test's check, so ``scripts/planted.py`` reported both as missed. The rows
now name the assertion as well. ``read_bypass`` ran again in this pass and
was caught on the assertion, which again stopped the simulation at the error
limit. ``block_hazard`` has not been run again. The bypass check of
``main_path`` and the coalescing checks of ``smoke`` were added for the
``read_bypass`` and ``irq_coalescing`` rows, and both tests pass without the
faults.

The ``tag_return`` fault gives the same tags as the design until the pool has
handed out all 256 tags, and after that it still gives distinct tags unless a
command is held while 256 others are taken. ``random`` submitted 215
commands, so its checks could not see the fault. The test now follows the tag
pool's order as the host unit's document gives it: 0 to 255 after reset, then
every returned tag in the order the ring returned it, which is the order of
the completion ring. A completion whose tag differs fails the test
(``carries tag N, expected M from the tag pool order``). The test also ends with
a phase that holds an erase on channel 7 for 60,000 clocks while 272 status
reads pass through the other channels, so the pool wraps with a tag held, and
the fault hands that tag out again (``a_alloc_free_tag`` of ``pnf_fe_chk``).
With both, ``random`` (seed 3) passes on the product in ``dv/run_top.sh
build/top random``, with 488 commands in 310,192 clocks, and the erase was
still held 56,730 clocks after the last of the 272 reads was submitted. The
fault's run failed first on the tag order, in the wrap phase, and then on
``a_alloc_free_tag``.

Tests
-----

``dv/run_top.sh`` builds the testbench once from ``rtl/pnf_ring.f`` into the
folder given as its first argument (``build/top`` by default) and runs the tests
named after it, or the whole table below, each as a plusarg of the same binary
with its fixed seed and its own watchdog. Every simulation starts from random
flop values (``+verilator+rand+reset+2``) and runs with assertions on. A test
passes when it prints ``TEST <name> PASS`` and its log holds no ``%Error``, so a
failing bound assertion fails the test. The script prints one line per test,
the throughput and suspend latency figures and a final ``N passed, N failed``
line, and exits non-zero on any failure. An entry may add plusargs, and an
entry named ``test@label`` runs ``test`` under a log of its own, so that one
test can run at several seeds.

``make test-long`` runs the entries kept out of CI for their length
(``dv/run_top.sh --long``): ``random`` at seeds 8 and 9, and at seeds 11 and
12 with 60 commands per channel, ``suspend_latency`` (seed 21), which runs the
latency rounds of ``suspend`` on all eight channels at once, eight rounds each,
with the reset profile on channels 0 to 3 and the slow profile on channels 4
to 7, ``commit_cost_long``, ``pairs_throughput`` and
``commit_cost_programs``, which are described after the cover points, and
``soft_latency`` (seed 62). It runs one soft loop of six strobes over 16
recover slots with no retry step at tR 4,000 clocks on channel 0 and prints
``SOFT_LATENCY``, the clocks from the center entry's offset write to the
completion and from the submission. It has no target.

.. code-block:: text

   dv/run_top.sh build/top
   dv/run_top.sh build/top smoke random

.. list-table::
   :header-rows: 1
   :widths: 12 6 52 30

   * - test
     - seed
     - checks
     - covers
   * - ``smoke``
     - 1
     - Pin values during reset and in the first clock after it, the reset
       value of every global, channel and LUN register, both bank views of
       channels 0 and 7 against the reset profile, entry table and sequence
       table, SLVERR on unmapped, read-only, active-view, out-of-range and
       locked registers, one READ_ID with its ID bytes, the interrupt status
       and ``irq``, and interrupt coalescing by count (``THRESHOLD`` 3) and by
       ``IRQ_TIMER``.
     - register map, reset, rings
   * - ``main_path``
     - 2
     - On all eight channels at t = 72: erase, program four pages (direct
       and SG buffers, scrambling off and on), array contents, read back
       through the other buffer kind, READ_ID, READ_STATUS (C0h), erase and
       array check. On channel 1 a read must complete before a program to
       another block of its LUN that was queued ahead of it.
     - main path, scrambler, page layout
   * - ``random``
     - 3 (8, 9, 11 and 12 in ``make test-long``)
     - Random programs, reads, erases, status, ID and malformed descriptors
       on all channels with every t, memory back-pressure and reordering,
       bit errors within t and past t, program and erase failures, random
       initial array pages, small rings that fill and wrap, and copies and
       commits of channel 0's bank under traffic (refused while the shadow
       bank is busy). Then, one channel each: a read and a program that hang
       until the shortened busy timeout of a committed bank, write protect,
       RESET_LUN while the CE mate programs with reads queued behind it, a
       read offset moved by SET_FEATURE, forty queued commands when the
       channel goes offline, and error responses on a program's data and on a
       read's data writes. Last, an erase is held on channel 7 for 60,000
       clocks while 272 READ_STATUS commands pass through LUN 0 of CEs 0 to
       3 of the other channels, so that the tag pool wraps with a tag held.
       Every READ_STATUS compares the status byte without its FAIL bit,
       because the random traffic fails programs and erases and a LUN
       reports FAIL until its next array operation. Those of the random
       phase leave out RDY as well, since their LUNs may be busy. The test
       notes each LUN that reports FAIL when the tag-wrap phase starts. At
       the end ``ERR_COUNT`` of every LUN. The suspend and resume programs
       are loaded on every channel and half of the LUNs get random suspend
       limits. Each random erase is followed, once
       its LUN is busy with it, by a read to another block of the LUN (the
       last page programmed there, or a page of the random initial array), so
       random reads suspend erases and programs, and the run fails if none was
       suspended. The reads queued
       behind the program in the RESET_LUN case have a suspend limit of 0.
       ``+COMMANDS`` sets the commands per channel of the random phase (14).
     - invariants, error handling, epoch commit, suspension, DR-4, corner
       cases of FFh mid-program and offline with 40 queued
   * - ``reset``
     - 4
     - Three resets in mid-traffic. Pins during reset and in the first clock
       after it, a register write and read offered in that first clock and
       accepted only after the bank has loaded, no host memory access before
       the rings are set up, then every page completed before a reset read
       back.
     - reset under traffic, first-clock access
   * - ``review``
     - 6
     - DR-1 (program then read of the same page with doorbell gaps from 0 to
       6,000 clocks), DR-2 (reads and programs interleaved on both LUNs of one
       CE), DR-3 (read on a CE whose other LUN programs, completing before
       it), all with data compared.
     - DR-1, DR-2, DR-3
   * - ``throughput``
     - 5
     - Sustained reads on four LUNs per channel on separate CEs, tR = 4,000
       clocks, t = 72, all eight channels, no back-pressure. Prints each
       channel's data-bus busy fraction (DQ data beats per clock) over the
       window from the 4th to the 20th completed read of the channel, and the
       mean and largest release tail over every page whose data-out ends in
       that window, from the page's last data-out beat to the write response
       of its metadata beat. The test fails when a channel is below 90% busy,
       a tail reaches 1,000 clocks, or a page in the window has no tail.
     - read throughput target, DR-9
   * - ``invalid_pointers``
     - 7
     - Two programs (direct and SG) not yet fetched, then three descriptors
       that fail intake and point into their buffers (a misaligned data
       pointer, a misaligned metadata pointer, an SG count of 40), all under
       one doorbell. The malformed ones complete INVALID, and both array pages
       and their read-back data match what was programmed.
     - malformed descriptors touch no host memory
   * - ``suspend``
     - 7
     - One case per channel, all at once. Channel 0: an erase suspended for
       one read, then for two reads queued together (two suspensions). Channel
       1: a program suspended for a read, the array page and a read-back
       compared. Channels 2 and 3: the suspend-limit corner with
       ``SUSPEND_LIMIT`` 3 and 2 and one read per suspension, each read sent
       after the previous one completed, then a new erase that is suspended
       again. Channel 4: ten reads queued mid-erase with ``SUSPEND_LIMIT`` 3
       and ``READS_PER_SUSPEND`` 2, and an erase timeout of 30,000 clocks in a
       committed bank, below the time the erase spends parked. Channel 5: an
       erase and a program set to fail, ended by the testbench in the clock
       the suspend's 61h starts on the bus. Channels 6 and 7: three latency
       rounds each, reset and slow profile (``+STREAMERS`` sets the number of
       streaming CEs, 3). Each round prints when the read was sent, when its
       61h and its 00h started and how many reads of other CEs started in
       between. Every case checks the suspension
       of each read against the reference model, the number of suspend and
       resume commands, that the operation ended once, its status and the
       read data.
     - erase and program suspension, corner case of the third suspension,
       DR-5, DR-6, DR-8, suspend latency target
   * - ``fair_pick``
     - 12
     - Reads to eight blocks of one LUN, one in flight per block and each
       replaced as soon as it completes, while READ_ID commands on the other
       channels use up the low tags. The 256th command after reset is a read
       to a ninth block of the LUN and takes tag 255, so every stream read
       sent after it carries a lower tag. The stream goes on until that read
       has completed and eight more stream reads have been sent. Each 00h on the
       LUN is matched to the read of its block then in flight. The test fails
       when the read with tag 255 is not the 256th tag, never reaches the LUN,
       or is passed by a stream read whose tag had passed it before or by 256
       stream reads.
     - dispatch rotation, read with a high tag among lower-tag reads
   * - ``commit``
     - 7
     - Programs and reads on CEs 4 to 7 of all eight channels throughout. On
       channel 3 a profile with longer phases (two clocks per data beat) is
       copied, staged and committed while a read of CE 0 is between beats
       1,024 and 3,584 of its data-out. The read ends under epoch 0 at one
       clock per beat, the next read of the LUN moves its 4,608 beats under
       epoch 1 in 9,216 clocks, and the PHY model checks at least that many
       epoch-1 cycles against the new profile. While the old bank is busy,
       ``CH_COMMIT``, ``CH_COPY`` and writes to the shadow profile, entry,
       sequence and retry tables respond SLVERR and change nothing, and the
       other channels' ``CH_STATUS`` is unchanged. After the drain a
       RESET_LUN to CE 0 must put no bus cycle of channel 3 under epoch 0,
       because it is dispatched as a new command of epoch 1.
       The shadow bank then takes a write and a copy, and a second commit runs
       the copied profile in bank 0. A program under the new profile is
       checked in the array and read back. The second commit also shortens
       the read timeout to 30,000 clocks. A read of CE 0 that hangs in the
       NAND model must then complete TIMEOUT, and the die reset that the
       scheduler sends after the timeout must reach the LUN with no bus cycle
       of channel 3 under epoch 0, since channel 0 is still in epoch 0 and
       channel 3 in epoch 2. The page is read again afterwards.
     - corner case of a profile commit during data-out, commit refused and
       accepted, epoch of the die reset after a busy timeout
   * - ``commit_tables``
     - 8
     - Same traffic. On channel 3 a sequence-table commit changes the
       READ_ID address to 20h, so READ_ID returns the ONFI signature
       (4946_4E4Fh) while channel 4 still returns the ID bytes. Then a
       retry-table commit adds ``EP_RETRY_READ`` and ``EP_RETRY_RESTORE``
       programs and three retry offsets, of which only step 2 reads the
       injected page cleanly. A read dispatched before that commit completes
       UNCORRECTABLE with no retry, the shadow retry writes are refused
       meanwhile, and two reads after it complete SUCCESS with
       ``retry_steps`` 2 and the die's offset restored to entry 0.
     - sequence-table and retry-table commit
   * - ``commit_cost``
     - 9
     - One page programmed on each of four LUNs per channel, then two runs
       of the ``throughput`` traffic reading them, three reads per LUN, the
       second with a bank change committed on channel 0 whenever its shadow
       bank is free (tried every 1,500 clocks, a refused shadow write
       otherwise). A change is a copy of the active bank, the whole profile
       with a changed command phase, the read, program and erase programs of
       the sequence table and steps 1 to 15 of one retry table, then the
       commit. Busy is measured from each channel's 4th to its 8th completed
       read. Prints every channel's data-bus busy in both runs and fails if
       any of channels 1 to 7 loses 1% or more, or fewer than three commits
       land.
     - commit cost target
   * - ``recovery``
     - 7
     - Retry tables are committed on channels 0 to 2, whose loops run the
       retry read and the restore of the reset contents (target-scope EFh of
       feature 89h with entry k, read, data-out of the failed slots, and a
       restore of entry 0), and the active bank must show their entry points
       and ``EP_MP_FIRST`` as reset. Reads whose failed slots
       decode only near the right read offset recover at step 3 with t = 72
       and t = 16, at step 1 with all sixteen slots failing, and at steps 5
       and 6 for one page read at t = 24 and t = 16. One loop reaches the end
       of its seven-step table (UNCORRECTABLE, good slots written), and one
       read needs no retry. The feature writes in the NAND model's event log
       must be entries 1 to the predicted step in order, then entry 0, all in
       the read's epoch, with one array read per step, and the data-out of
       each step must move only the slots still failing. New tables are
       committed during step five of a nine-step loop (after its fifth
       feature write and before its sixth). The old bank must then show as
       busy in ``CH_STATUS.SHADOW_BUSY`` and refuse a write to its retry
       table, the loop must finish with the entries and epoch of the old
       bank, and a loop started after the commit must use the new ones. In
       a target-scope loop on LUN 0, a read and a program queued for LUN 1
       must not reach the array between the loop's first feature write and
       its restore. When reads on both LUNs of one CE need retries, one loop
       must run whole, restore included, before the other starts, and
       neither LUN reads the array inside the other's loop. A read that
       suspends an erase and then needs retries must see the erase resumed
       and finished before the first feature write. For these two cases
       channel 3 also holds the suspend programs in the free range of both
       banks, with pairing left on. At the end ``ERR_COUNT`` of every LUN.
     - read recovery, retry-table swap during step five, target-scope retry,
       R-1, per-die error counts
   * - ``ecc_levels``
     - 8
     - On three channels, one page at every t from 8 to 72, the nine in
       flight together with t chosen per command and scrambling alternating.
       The array image after each program. A read with up to t errors in
       every slot and exactly t in one (SUCCESS, ``max_corrected`` = t), then
       a read with t + 1, t + 8 and a random count in between in three
       slots, each decided by galois on the NAND model's error bits. The
       status, ``fail_map`` and ``max_corrected`` must follow galois, a
       failed slot keeps the poison pattern, and every other slot carries
       the programmed data, or for a miscorrection the data with galois's
       flips.
     - runtime t at every level, errors past t
   * - ``die_reset``
     - 9
     - RESET_LUN to LUN 0 while both LUNs of its CE program, with five reads
       queued behind them and another CE of the channel carrying programs
       and reads. Both programs complete ABORTED_BY_RESET and leave the array
       unchanged, and every queued read reaches the array after the FFh and
       returns the reference model's data. The read queued behind the
       stopped program finds its page erased and may retry at every step, so
       the CE sees between five and five plus the retry length array reads.
       RESET_LUN to LUN 1 while LUN 0 is in data-out (ABORTED_BY_RESET, its
       data-out ends short of the page), with a read queued behind it. A
       program that never finishes times out (TIMEOUT, counted), and the
       automatic reset stops the CE mate's program. A die reset submitted
       once the second retry step's data-out has ended: the read completes
       ABORTED_BY_RESET, and entry 0 of its epoch is written before the next
       array read on the CE. A die reset submitted while the restore of a
       loop that decoded at step 1 waits out a feature busy time of 6,000
       clocks: the read completes SUCCESS with one retry step, the FFh comes
       only after the restore's busy time, no entry 0 is written after it,
       and the restore comes before the next array read on the CE.
     - FFh mid-program with reads queued, DR-4, R-5, busy timeout and
       automatic reset
   * - ``abort``
     - 10
     - Channel 2 goes offline with forty commands queued on four LUNs, once
       ``SQ_HEAD`` shows that all of them have passed intake. Every command
       completes once, at most one per LUN runs after the offline write and
       the rest are ABORTED (at least one), an aborted command behind a
       running one to the same block completes no earlier than that one can
       be final (its array command, its busy time and, for a read, a whole
       data-out), commands submitted while offline complete OFFLINE, no more
       array operations start than commands ran, SWEEP_BUSY clears, no chip
       enable is asserted for 5,000 clocks, and the channel carries programs
       and reads once back in service. On channel 5 a long erase holds the CE mate, three reads and
       three erases for the CE mate and then a program for LUN 0 are given
       under one doorbell, and ``CH_ABORT`` is written at the program's first
       staging read, with the memory at 85% back-pressure. The staging reads
       must not all have returned by then. The running erase completes
       SUCCESS, the program completes ABORTED and never reaches the array, at
       least one queued command is ABORTED, and the next program, in the
       freed buffer, writes and reads back its own data. Channels 0, 1 and 3
       carry traffic throughout.
     - offline with 40 queued, channel abort, DR-7
   * - ``status``
     - 11
     - PROGRAM_FAIL and ERASE_FAIL on two channels, each followed by good
       work on the same LUN. WRITE_PROTECTED for a program and an erase with
       ``CH_CTRL.WP`` set, READ_STATUS without bit 7, a read that succeeds,
       and a program once WP is cleared. An erase that never ends, under an
       erase timeout of 20,000 clocks in a committed bank, completes TIMEOUT
       with exactly one FFh, and the LUN then reads back a page and erases
       the block. At the end ``ERR_COUNT`` of every LUN.
     - fail, write-protect and erase timeout statuses, per-die error counts
   * - ``pairs``
     - 12
     - Multi-plane pairs, one channel per case, all at once, with a testbench
       log of every bus cycle. Both commands of a pair are queued under one
       doorbell behind an unflagged erase of their LUN, so that both wait
       when the LUN becomes free (a program is not staged while its LUN
       erases). On every channel an erase pair of two programmed
       blocks: the bus carries 60h, first row, 60h, second row, D0h and a
       78h status read per plane, both halves complete SUCCESS and both
       blocks are erased. A second erase pair on every channel is submitted
       with its plane 1 command first, which must get the lower tag, so that
       the plane 1 command is the first of the pair and its partner is on
       plane 0. A program pair and a read pair of the same pages
       on channels 0 and 7 (scrambling off and on), with the bus sequences
       of the sequence table's pair section, the array pages and the read
       data checked by the reference model. An erase pair and a program pair
       with one failing plane (ERASE_FAIL or PROGRAM_FAIL on that half,
       SUCCESS and written data on the other), a read pair with one half
       past t (UNCORRECTABLE with its fail map, the other half SUCCESS), and
       a host error on one half's data (HOST_ERROR, the other half runs
       alone with 80h and 10h). On channel 2, once a retry program above the
       pair code and a seven-step table are committed, a read pair whose
       halves recover at steps 2 and 4: the read-offset writes must be the
       two loops one after the other in either order (10h, 20h, 00h and
       10h to 40h, 00h), with one 32h and seven 30h array reads. ``CH_ABORT`` with a program pair staged
       under 90% memory back-pressure (both ABORTED, neither reaches the
       array, then the channel pairs again) and with an erase pair on the
       NAND and a read chained behind it (both halves SUCCESS, the read
       ABORTED). On channel 7 a read of another CE, submitted once both
       programs of a pair are staged, must send its 00h only after the
       pair's second status read. Commands that must not pair: erases of one
       plane, one erase without the flag, reads of different pages, a read
       whose partner waits behind an erase of its block, and two erases on
       channel 6 after a commit that clears ``EP_MP_FIRST``. At the end ``ERR_COUNT``
       of every LUN.
     - erase, read and program pairs, failing half, retries on both halves
       of a read pair, abort of a staged and of a running pair, pairing
       refused
   * - ``pair_faults``
     - 14
     - Pairs meeting suspension, busy timeouts and die resets, one channel
       per case, all at once, with host memory free of back-pressure. Each
       pair is queued behind an unflagged erase as in ``pairs``. On channel
       0, with the suspend programs loaded, a read to a third block of the
       LUN arrives 2,000 clocks into a 30,000-clock erase pair whose second
       block fails: one 61h and one D2h reach the LUN, the read's 00h lies
       between them, the erase ends once after the read, a status read of
       each plane follows the resume, and the halves complete SUCCESS and
       ERASE_FAIL. Then, with ``SUSPEND_LIMIT`` 2 and one read per
       suspension, three reads one after another against a 25,000-clock
       erase pair: the first two each take a suspension, the third waits
       until the pair has completed (``pnf_ref_suspend_plan``). On channels
       1 to 3 a read, program or erase pair whose array busy time never
       ends, under read, program and erase timeouts of 20,000 clocks in a
       committed bank: both halves complete TIMEOUT, exactly one FFh reaches
       the CE, and a read of another block and a read of the first half's
       page, queued behind the pair, reach the array only after the FFh.
       On channels 4 and 5 RESET_LUN while a program or erase pair is in its
       40,000-clock busy time, with three reads queued behind it: both halves
       complete ABORTED_BY_RESET, the array is unchanged, one FFh, and the
       reads reach the array only after it. On channel 6 a read pair whose
       first half fails at every step of a seven-step table and whose second
       half decodes at step 2, with RESET_LUN submitted at the first half's
       second retry read: the first half completes ABORTED_BY_RESET, the
       second SUCCESS with two steps, entry 0 is the first offset written
       after the FFh and comes before the next array read, and the second
       half's loop (10h, 20h, 00h) is whole on the bus. On channel 7, with
       the suspend programs loaded, a read of a third block of the LUN is
       rung 4,000 clocks before the end of a program pair's 6,000-clock
       busy time, and then 100, 0 and 40 clocks from its end in three more
       pairs. Because the pair holds both buffers, no 61h may reach the LUN,
       the read's 00h must follow the status read of each plane, both halves
       complete SUCCESS and both pages are written. Each channel then
       runs erase pairs on CE 7 with a read of the LUN whose doorbell is
       rung at a swept offset from the end of the pair's 3,000-clock busy
       time (``+SWEEP_FROM``, ``+SWEEP_STEP``, ``+SWEEP_ROUNDS``, by default
       0 to 143 clocks in steps of one, over all channels), so that the
       read reaches the scheduler around the pair's two status reads and
       two terminal events. Every round must complete both halves SUCCESS
       and the read with its data, end the erase once, resume every
       suspension that took effect, send at most one 61h, and never send a
       61h after both status reads of the pair. At the end ``ERR_COUNT`` of
       every LUN.
     - erase pair suspension and suspend limit, busy timeout and die reset
       of a pair, die reset in one half's retry loop, read meeting the
       terminal events of a pair, read on the LUN of a program pair
   * - ``throughput_latency``
     - 15
     - The pages of ``throughput`` are programmed, then the AXI memory model
       answers every read 300 clocks after its address and every write 300
       clocks after its last data beat, with 5% random back-pressure on
       every AXI channel. Sustained reads on four LUNs per channel on
       separate CEs, three in flight per LUN, all eight channels. Busy is
       measured as in ``throughput``, from each channel's 4th to its 20th
       completed read. The release tail is printed but not checked, because
       it ends at the metadata beat's write response and so holds one memory
       latency. The test fails when a channel is below 90% busy.
       ``+LATENCY`` and ``+STALL_PCT`` change the latency and the
       back-pressure. The last run (``top`` suite, seed 15) gave 93.5% on
       every channel with completion bursts and mean release tails of 813 to
       856 clocks. An earlier run with the writer of one entry at
       a time gave 93.2%, because eight channels at 90% complete only about
       1.6 reads per 1,000 clocks. The test then answers writes after 1,000
       clocks and reads at once, and runs eight rounds of 8 to 32 status
       reads across the channels under one doorbell each, so that entries
       wait while four completion bursts are in flight and bursts of every
       length start on either half of a beat. The AXI memory model's checks
       of every burst (``WLAST`` against the burst length) must pass.
     - read throughput target under host memory latency, completion posting
   * - ``all_features``
     - 17
     - Every feature at once on channel 5, while channels 0 to 4, 6 and 7
       carry programs and read-backs on CEs 4 to 7. The suspend and resume
       programs of the suspension tests, retry tables of seven steps
       (offsets 10h apart) and ``RETRY_LEN`` are written to the shadow bank
       of channel 5 and committed once. The active bank must then hold the
       loaded entries, every other word of the reset contents and their
       entry points for read, program, erase, retry read, pairing, both
       reselects and retry restore. Four cases run together on CEs 0 to 3:
       an erase pair of two programmed blocks queued behind an erase (bus
       sequence, both blocks erased), an erase with a busy time of 40,000
       clocks suspended by one read and then by two reads queued together
       (the first read in suspension 1, the second in suspension 2, the third
       in 2 or 3 because the other CEs can hold the second buffer, one resume
       per suspension, the erase ended once after the reads), and two reads
       that recover at step 3 (t = 72) and step 2 (t = 16, scrambled) with
       the reset contents' retry read and restore. Each loop's feature writes
       must be entries 1 to the predicted step then entry 0 in the read's
       epoch, with one array read per step and a data-out of the page and
       the re-read slots on its CE. Then a program pair and a read pair of
       the same pages run alone on the channel, checked on the bus, in the
       array and against the reference model. At the end ``ERR_COUNT`` of
       every LUN.
     - pairs, erase suspension and read retry in one bank of the reset
       contents
   * - ``owed_restore``
     - 15
     - On channels 0 to 3 a retry program (feature 89h, target-scope EFh on
       channels 0 and 2, LUN-scope D5h with one LUN cycle on channels 1 and
       3) and a seven-step table with entry 0 = 04h are committed, and the
       other bank gets the same program with entry 0 = A4h. A read that
       decodes only at step 6 is stopped in its third step by RESET_LUN, in
       the step's busy time (channels 0 and 1) or in its data-out (channels
       2 and 3), with a read of another page of the LUN queued behind. The
       channel commits while the FFh busy time (4,000 clocks) runs. From
       then until 1,000 clocks after the restore's feature busy time (2,500
       clocks), ``CH_COPY`` and a write of the LUN's retry entry 0 in the
       shadow view alternate, and every one answered before the restore has
       ended must respond SLVERR. Afterwards ``SHADOW_BUSY`` must clear, and
       the copy and the write must be taken. On the bus the three steps
       before the FFh carry entries 1 to 3 of the old bank, and after it
       exactly one feature write of the loop's form and scope carries the
       old bank's entry 0 (04h) in the read's epoch, ahead of the next
       array read. The read completes ABORTED_BY_RESET.
     - owed restore after a die reset, bank held by the owed restore, R-5
   * - ``restore_intake``
     - 16
     - Four READ_ID commands to idle CEs of channel 3, each rung alone, give
       the clocks from the doorbell write to the 90h on the bus with nothing
       else running. A read on channel 0 then decodes at retry step 1, and
       its restore is given a feature busy time of 30,000 clocks. Four more
       READ_ID commands to channel 3 are rung while that restore runs. The
       test prints both figures on a ``RESTORE_INTAKE`` line and fails when
       a sample during the restore exceeds the worst sample without one by
       more than 300 clocks. Its last run, on the scheduler with the owed
       restore record and the deferred commit, gave 40 clocks on average and
       41 at worst without a restore, and 41 clocks for every sample during
       it.
     - intake during a restore
   * - ``closure_picks``
     - 17
     - CR-1 on channels 0 and 1: an erase of LUN 0 and a target-scope
       READ_ID of LUN 1 of one CE under one doorbell, in either order and
       with zero to three READ_STATUS commands of other CEs between them,
       sixteen rounds each. No command may reach a busy LUN, and whichever
       goes second must follow the other's last cycle (ID byte or status
       read). CR-1 on channels 2 and 3: a read in a 40,000-clock busy time
       holds one buffer while two reads of other CEs arrive under one
       doorbell or two, four rounds each. Both must complete before the
       holding read, and the second may send its 00h only after the first
       has moved all its data. CR-3 on channels 4 and 5: three rounds of
       forty erases, reads, READ_STATUS and READ_ID commands over all
       sixteen LUNs with short busy times, and the channel taken offline
       0, 300 or 900 clocks after ``SQ_HEAD`` shows all forty taken. Every
       command completes once, ABORTED or with its own status, and the NAND
       model's array commands and 90h cycles per LUN and CE must match the
       commands that were not aborted.
     - CR-1, CR-3, offline while picks commit
   * - ``closure_epochs``
     - 18
     - CR-4 on channels 0 and 1: LUN 1 of CE 0 runs a LUN-scope retry loop
       (two steps, 3,000-clock feature busy time) while LUN 0 erases, and a
       read of LUN 0 is rung 500 to 1,300 clocks after the loop's last
       array read, five rounds in all. Each read must suspend the erase
       and send its 00h within 600 clocks of the suspend busy end, and at
       least one round must place the suspend beside the restore's busy
       time. CR-5 on channels 2 to 7: two banks that differ in one point
       (suspend entries, the scope of ``EP_READ``, or an EFh or a LUN-scope
       D5h feature program), and a command rung while LUN 0 erases, with a
       commit 0 to 440 clocks after the doorbell, six rounds per channel.
       A read of LUN 0 suspends the erase exactly when the erase's own bank
       has suspend entries. A read or SET_FEATURE of LUN 1 that ran in the
       epoch of a target-scope entry must reach the CE only after the erase
       ended, and the feature write must be the form of its epoch's bank.
       At least half the commits of a channel must land before the
       command's first bus cycle.
     - CR-4, CR-5
   * - ``suspend_retry_mate``
     - 19
     - On every channel LUN 1 of CE 1 runs a retry loop with LUN-scope D5h
       entries (feature 89h at pc 80, six steps, 2,500-clock feature busy
       time) while LUN 0 erases for 90,000 clocks, with the suspend programs
       of ``suspend`` in both banks and a suspend limit of 3 with one read
       per suspension on LUN 0. A read of LUN 0 is rung at a different point
       of the loop on each channel: after the first or third feature write
       (channels 0 and 1), at data beat 3,400, 4,000, 4,300 or 4,500 of the
       first read's 4,608 (channels 2 to 5, so that the loop starts while the
       suspend is under way), and after the sixth step's or the restore's
       feature write (channels 6 and 7). Each read must suspend the erase,
       send its 00h less than 600 clocks after the suspend busy end, and
       keep the fast path's bus hold. With the CE mate busy at that end, a
       78h ready poll must come right before the confirming status read,
       unless R/B# was high at some clock between the end and the 00h. That
       happens when the mate has just started a busy time (a D5h or 30h of
       its loop) that is still inside its ``t_wb`` gap and not yet on R/B#,
       so R/B# rightly shows LUN 0 ready and no poll is needed. The check
       first took the mate's busy state from the NAND model alone, which
       matched R/B# only while the PHY model dropped R/B# at once, and it
       failed on channel 3 at clock 138,088 when R/B# dropped late in the
       gap: the suspend busy time ended 11 clocks after the mate's 30h, and
       the mate's busy time reached R/B# only 16 clocks after it. The loop must recover at step 6 with
       entries 1 to 6 and then entry 0, each a D5h to LUN 1 in the read's
       epoch. The test prints the worst figure on a ``SUSPEND_LATENCY``
       line.
     - suspend latency with the CE mate in a LUN-scope retry loop
   * - ``suspend_chain``
     - 20
     - Reads queued under one doorbell while LUN 0 of CE 2 erases or
       programs (60,000 clocks), several of them to one block, so that each
       read of the block waits in its chain for the one before it. Channels
       0 to 5 vary the suspend limit (2 to 4), the reads per suspension (1
       to 4) and the mix of blocks and pages, with a program suspended on
       channel 3 and four reads of one page on channel 4. The reads of one
       block must reach the LUN in arrival order. The first read falls in
       suspension 1, each later one in the suspension of the read before it
       or the next one, no suspension takes more than
       ``READS_PER_SUSPEND`` reads, and a read may wait for the end of the
       operation only after every suspension allowed has been used. Every
       read inside a suspension must send its 00h before the operation
       ends, the operation must end once with one resume per suspension,
       and every read is compared with the reference model. The test prints
       the suspension of each read in the order the LUN took them. Its first
       run passed in 152,528 clocks, and only channel 1, where a read of
       another block kept the suspension open, placed two reads of one
       block in the same suspension.
     - reads chained behind a read of the same suspension
   * - ``ecc_miscorrect``
     - 21
     - On channels 1, 4 and 6, one page at t = 8, 40 and 72 each, with the
       level rotated per channel. Two slots of every page read back as the
       programmed codeword plus the codeword of another message (one or two
       data bits set, and one metadata bit in the first slot), with t
       further flips in the first slot and 1 to t - 1 in the second.
       ``dv/tests/bch_miscorrect.py`` builds these patterns with galois at
       test time and ``bch_decide.py`` decides them, and the NAND model
       flips exactly those bits. Every other slot gets up to t errors. The
       array image after each program, then the read, which must complete
       SUCCESS with ``max_corrected`` and every data and metadata byte as
       galois decides, so that both slots carry the other message's bits.
       Galois must decide every pattern as a correction of exactly its flip
       count.
     - miscorrection at three values of t
   * - ``suspend_sweep``
     - 22
     - On every channel LUN 0 of CE 0 runs 14 rounds of an erase (channels
       0 to 3) or a program (channels 4 to 7) to a new block, every other
       one set to fail, and a read of a programmed page of another block.
       The operation's busy time is cut so that it ends a set number of
       clocks after the read's arrival (the last beat of its submission
       entry on ``m_axi``): 3,000 and 600 clocks in the first two rounds,
       then -6 to 135 clocks in steps of 3 over the four channels of each
       kind. On odd channels the CE mate erases all the time, so that
       ready comes from 78h polls. Each round is counted as suspended, as a
       61h that found the operation ended when its address cycles were done,
       as a round with no suspend cycle although the read arrived before the
       end, or as a read that arrived after the end. Every round must give one 00h of the read and
       one end of the operation, each command completes once with the
       reference model's status and data, no 61h may follow a 78h status
       read of the LUN that started after the end, a suspended round must
       send its 00h within 600 clocks of the suspend busy end with one
       resume, and any other round must send no resume and its 00h after
       the end. Each kind must have at least one suspended round and one
       round with no suspend cycle. The test prints the counts, the latest
       start of a 61h after the end and the worst latency per kind on
       ``SUSPEND_SWEEP`` lines. The pins do not show whether the scheduler
       had committed a suspend in a round without a suspend cycle. On the
       channels where R/B# tells, every 61h that was sent started 22 to 25
       clocks after the read's arrival, and rounds that ended the operation
       6 clocks after the arrival sent none while rounds that ended it 12
       clocks after sent one. The suspend is therefore committed within
       about 12 clocks of the arrival, long before the operation's status
       read, in the rounds counted as having no suspend cycle. In its run 29
       of 56 erase rounds and 28 of 56 program rounds suspended the
       operation, 4 and 6 rounds sent no suspend cycle, and the worst latency
       was 191 clocks. A 61h that found the operation ended started at most
       10 clocks after the end where R/B# tells and 78 clocks after it where
       polls run, always before a status read of the LUN that found it
       ready.
     - suspend that finds its operation finished, suspend latency
   * - ``timeout_poll``
     - 23
     - On channels 0 to 3 an erase of LUN 0 of CE 0 never ends while LUN 1
       of the CE programs, so that ready comes from 78h polls every 200
       clocks. The erase timeout is 20,000 clocks plus 50 times the channel
       number, which places the deadline at another point of the poll
       interval on each channel. Channel 4 has no busy mate, so R/B# tells.
       The erase must complete TIMEOUT and the mate's program
       ABORTED_BY_RESET. The die reset's FFh must not come before the
       timeout after the D0h, and not later than the timeout after D0h and
       ``T_WB`` (16 clocks allowed for the D0h cycle itself), plus one poll
       interval and one poll segment where polls run, plus 64 clocks for
       the reset's dispatch, which the specification does not bound. No poll
       of the LUN may start more than one poll interval after that deadline.
     - busy timeout during status polls
   * - ``bypass_limit``
     - 24
     - On channels 0 to 4 an erase of LUN 0 of CE 1 holds the LUN for 12,000
       clocks while another command to a different block of the LUN and
       ``BYPASS_LIMIT`` + 1 reads queue behind it. The reads alternate
       between two programmed blocks, so that one of them is always a head
       that may go. The queued command is an erase on channels 0, 2 and 4
       and a program on channels 1 and 3. ``BYPASS_LIMIT`` is the reset
       value 4 on channels 0 and 1, where ``LUN_LIMITS`` must read 00000423h,
       and 2, 1 and 0 on channels 2, 3 and 4. In the NAND model's event log
       exactly ``BYPASS_LIMIT`` array reads of the LUN must lie between the
       first erase's D0h and the queued erase's D0h. A queued program is
       staged only once a read runs on its LUN and then holds a buffer, so
       one to ``BYPASS_LIMIT`` array reads must come before its 10h. Every
       read returns its data. In its first run each erase followed exactly
       ``BYPASS_LIMIT`` reads, and each program followed one read.
     - read bypass limit
   * - ``timeout_retry``
     - 25
     - On channels 0 to 3 a read of LUN 0 of CE 0 fails slot 0 at every
       step of a seven-step loop of LUN-scope D5h entries (feature busy time
       1,000 clocks) while LUN 1 of the CE erases. A first round, with an
       erase that ends on its own, gives the time from the erase's D0h to the
       end of step 2's data-out and the wait from there to step 3's D5h. A
       committed erase timeout then places the deadline of a second erase,
       which never ends, at 50%, 30% and 70% of that wait on channels 0 to 2
       and in step 3's feature busy time on channel 3. The erase must
       complete TIMEOUT and the read ABORTED_BY_RESET, with exactly one FFh,
       and a D5h of retry entry 0 to LUN 0 in the read's epoch must follow
       the FFh and come before the next array read of LUN 0. That read
       returns its data, and an erase of LUN 1 completes SUCCESS. A round
       counts as between the steps when the deadline and the 48 clocks
       before its count starts lie in the wait with 24 clocks to spare. The
       reset is then held until step 3 is in the sequencer, so its FFh must
       not come more than 24 clocks before step 3 was due, and no array
       read of LUN 0 may come between step 2's data-out and the FFh. The
       reset may stop step 3 before its first bus cycle. At least one round
       must count. In its first run channels 0 to 2 counted, and each FFh
       came 14 clocks after step 3 was due, with no D5h of step 3 on the
       bus, while channel 3's FFh came 82 to 130 clocks after its deadline.
     - busy timeout between two retry steps, automatic die reset
   * - ``outstanding_bursts``
     - 26
     - The AXI memory model answers every read 300 clocks after its address
       and every write 300 clocks after its last beat. Two programs per
       channel, on CEs 0 and 1, direct and through a one-entry SG list, are
       given under one doorbell and then read back. The memory model counts
       each burst from its address handshake to its last read beat or its
       write response and fails any test in which more than 32 are
       outstanding. The data mover may hold every slot but the four that the
       AXI master keeps for the ring interface, so the staging must reach a
       peak of at least 28. The peaks are printed on ``OUTSTANDING`` lines,
       and ``throughput_latency`` prints its peak too. In the first runs the
       staging reached 29 bursts and the sustained reads of
       ``throughput_latency`` reached 14.
     - 32 outstanding bursts, reserve of the ring interface
   * - ``tag_exhaust``
     - 27
     - With rings of 512 entries, an erase of 40,000 clocks holds both LUNs
       of CE 0 on every channel, and 300 reads of two programmed pages per
       LUN are then given under one doorbell. With only the erases running
       ``GLOBAL_STATUS.TAGS_FREE`` must read 240. Intake must then stop with
       ``SQ_HEAD`` 256 descriptors past the first erase and ``TAGS_FREE`` at
       0, and both must hold for 4,000 clocks in which no entry is written
       and every erase is still busy. Every command then completes once with
       the status and data of the reference model. The ``sq_head`` of each
       completion entry must lie past its own descriptor and at most 256
       plus the number of earlier entries past the first erase, and the 256
       commands held at the stop must carry 256 different tags. In its
       first run intake stopped 1,036 clocks after the doorbell, and the
       third completion entry already showed intake past the stop.
     - intake stopped with no tag free, and resumed
   * - ``ce_enable``
     - 28
     - ``CE_ENABLE`` bit 2 of channel 3 is cleared while the CE is idle, and
       every opcode is sent to both of its LUNs while CEs 1 and 3 of the
       channel and CE 2 of channel 4 program and read. Each must complete
       INVALID, also with the channel offline, where a read to CE 1
       completes OFFLINE. The CE's chip enable must stay high and its NAND
       model must take no command until the bit is set again. The CE's two
       pages must then be unchanged in the array and read back, and a new
       program, its read-back and READ_ID must succeed. The last case
       clears the bit while an erase runs and three reads wait on the CE.
       The bit is read at intake only, so the four commands must complete
       with the status and data of the reference model within the 40,000
       clocks before the bit is set again, and a read sent to the CE in that
       window must complete INVALID. The test prints the clocks in which the
       chip enable was asserted. In its first run all four completed SUCCESS
       while the bit was clear, and the chip enable was asserted in 14,146
       clocks of the window.
     - ``CE_ENABLE`` at intake, enabling a CE again
   * - ``lun_failed``
     - 29
     - On channels 2 and 6 an erase on one LUN never ends and neither does
       the die reset that follows its timeout, under erase and reset
       timeouts of 30,000 clocks in a committed bank. A read, a program and
       an erase of other blocks and a read of the erased block are queued
       behind the erase. The FFh must come at least the erase timeout after
       D0h, ``LUN_STATUS.FAILED`` must still be clear halfway through the
       reset's timeout, and it must read as set no earlier than the reset
       timeout after the FFh. The erase completes TIMEOUT and every queued
       command LUN_FAILED, and so do a read, a program and an erase
       submitted once the mark is set. None of them reaches the array, and
       ``LUN_STATUS`` reads 00010001h. ``LUN_CLEAR`` reads as 0 and a write
       of 0 leaves the mark, and a write of 1 clears it and leaves
       ``ERR_COUNT``. RESET_LUN, a read of the page programmed before the
       hang, an erase of the hung block, a program and its read then
       complete SUCCESS. Programs with read-back run on another CE of the
       channel and on the next channel throughout, and each must complete
       at least two commands while the LUN hangs, and the CE mate must not
       be marked failed. In its first run the FFh came about 30,100 clocks
       after D0h and the mark read as set about 30,060 clocks after the
       FFh.
     - LUN_FAILED, the failed mark and its clear
   * - ``erase_block_read``
     - 30
     - With the suspend programs loaded, block 40 page 0 and block 41 page
       0 are programmed and a 40,000-clock erase of block 40 starts on
       channel 0 (LUN 0 of CE 0) and channel 3 (LUN 1 of CE 2). A read of
       block 40 page 0 is submitted 2,000 clocks into the erase and must
       send no 61h in the next 6,000 clocks, and a read of block 41 then
       follows. Exactly one 61h reaches the bus, after the second read's
       submission, with one D2h, and the block 41 read's 00h lies inside
       the suspension. The block 40 read's 00h and 30h come after the
       erase's end, behind a 78h status read of the erase. The erase
       completes SUCCESS ahead of the block 40 read, which completes
       SUCCESS or UNCORRECTABLE with none of the programmed slots in its
       buffer, and the block 41 read returns its data. In its first run
       each read of block 40 sent its 00h about 100 clocks after the erase
       ended and completed UNCORRECTABLE.
     - read of the block being erased
   * - ``trr_twb``
     - 31
     - Channel 1 commits the reset profile with ``T_WB`` 150 and ``T_RR``
       200. A program and a read of LUN 0 of CE 0 run alone, so that ready
       comes from R/B#, and then programs and reads of both LUNs of CE 1 run
       at once, so that polls may tell ready. The PHY model holds each gap
       to the committed values, and the lone read must give at least one
       checked ``t_rr`` gap and the lone program and read two checked
       ``t_wb`` gaps, the LUN pairs four more. In its first run the closest
       gaps were 12 clocks over ``T_RR`` and 76 clocks over ``T_WB``.
     - ``t_wb`` and ``t_rr`` against a committed profile
   * - ``port_timing``
     - 32
     - With ``port_skew`` set, three rounds of a program and its read-back on
       both CEs of every channel, one LDPC page in three and BCH at every
       other t, SG lists of one to eight entries and direct buffers. The
       memory model answers reads at once and reorders responses between IDs,
       so a program's staging competes with its own encoder jobs for the page
       buffer while the ring interface fetches descriptors. Read beats and
       write responses must have been taken for both clients (the top bit of
       the ID), the block must have held off at least one read beat, and no
       output may change away from a rising edge. The test prints the beats
       and responses taken and held off per client.
     - ready of the host port decoded from the ID in the same clock
   * - ``ldpc_main_path``
     - 40
     - On every channel one LUN's block is erased and four pages are
       programmed with LDPC, direct and through SG lists, scrambled and not.
       Each array page must hold the host data and metadata, and each slot
       must be the bit-exact model's codeword. The pages are read back one
       at a time, clean (SUCCESS, ``info`` 1 iteration), then with up to 12
       errors in every slot and exactly 12 in one (SUCCESS, 12 corrected),
       then one page at the design load of 36 random errors in every slot,
       whose outcome comes from the model. READ_ID, READ_STATUS and the
       erase of the block follow. The error counts of every LUN must match
       the completions.
     - LDPC program and read on every channel
   * - ``ldpc_mixed``
     - 41
     - On channel 2, six LUNs each get an LDPC page and a BCH page (levels 1,
       5 and 9 in turn) in one block, with all twelve programs in flight
       together. All twelve pages are read at once clean, then again with up
       to t errors per slot for BCH and up to 12 for LDPC, and every read
       must complete SUCCESS with its data. The first LUN's block is then
       erased, its two pages programmed with the other code and read back.
     - BCH and LDPC commands mixed on one channel and in one block
   * - ``ldpc_wrong_code``
     - 42
     - Channel 4 commits retry tables of three steps. An LDPC page is read
       with BCH levels 9 and 1, a BCH page of level 9 and one of level 2 are
       read with LDPC, and an erased page is read with LDPC. Each read must
       complete UNCORRECTABLE with ``fail_map`` FFFFh after three retry
       steps, with the offset feature writes of the table, four array reads
       and four pages of data-out on the bus. Every LDPC job of such a read
       must fail at the hard iteration limit read from ``LDPC_CFG`` and
       write nothing. The three pages then read back SUCCESS with their own
       codes.
     - a read with the other code, an erased page read with LDPC
   * - ``ldpc_retry``
     - 43
     - Channel 6 commits retry tables of seven steps with offset 10h x k at
       step k, and ``LDPC_CFG`` with hard magnitude 3 and hard iteration
       limit 12, which the active view must then show. LDPC pages get errors that fall with the read offset: 600 in
       the failing slots, 4 at the right offset, and 300 or more at every
       other step. Two slots decode at step 3 (scrambled and not), every slot
       at step 1, two slots never (UNCORRECTABLE at the table end) and no
       slot fails. The steps, the offset writes, the array reads and the
       data beats (a page and the re-read slots) must match the reference
       model, and so must the data and ``info``. Each read must give sixteen
       first-pass jobs and one retry-step job per re-read slot, all with the
       committed magnitude and limit.
     - LDPC retry loop, decode at a retry step
   * - ``ldpc_throughput``
     - 44
     - The BCH ``throughput`` measurement with LDPC pages: one page per LUN
       on four CEs of every channel, 36 random errors in every slot of every
       read, six reads per LUN with two in flight and the memory model
       without back-pressure. Every channel's data bus must be busy at least
       90% of the clocks between its 4th and 20th completion, and the release
       tail of every page whose data-out ended in that window must stay under
       1,000 clocks. The test also prints the first-pass jobs' mean and
       largest iteration counts and failures, and the reads that completed
       UNCORRECTABLE.
     - sustained LDPC reads at the design load
   * - ``ldpc_erased_load``
     - 45
     - Design-review case LD-4. Channels 1 to 7 run the ``ldpc_throughput``
       reads while channel 0, with a retry table of 15 steps, reads an erased
       page with LDPC again and again as long as any of the seven channels is
       inside its window. Every erased read must complete UNCORRECTABLE with
       ``fail_map`` FFFFh after 15 steps and the hard iteration limit in
       ``info``, and the seven channels' busy figures and release tails are
       printed and held to the same targets. The soft loop of the plan is not
       built, so it is not run.
     - failing LDPC jobs beside sustained first-pass jobs
   * - ``soft_recover``
     - 50
     - Channel 2 commits two retry steps and ``SOFT_LEN`` 6. A scrambled page
       with the recover pattern in all 16 slots must complete SUCCESS after
       both retry steps and the soft loop, with its data, the soft flag and
       ``LUN_SOFT`` 1. The page then reads clean, and an unscrambled page
       with four recover slots goes through a second loop.
     - soft recovery of a page whose every slot fails
   * - ``soft_partial``
     - 51
     - Channel 3, one retry step, ``SOFT_LEN`` 6. A page with four recover
       slots and three fail slots, and a page with one fail slot, must
       complete UNCORRECTABLE with exactly the fail slots in ``fail_map``.
       The good slots' data are compared, and each failed slot's soft job
       must write the slot's center read into words 0 to 32.
     - a soft loop in which slots still fail
   * - ``soft_commit``
     - 52
     - Channel 4 holds a second bank with the strobes at 11h to 16h. A
       COMMIT lands after soft step 2's offset write. The loop must finish
       with the old strobes in the old epoch, ``SHADOW_BUSY`` must be set,
       and shadow writes of ``SOFT``, ``SOFT_MAG`` and ``LDPC_CFG`` must be
       refused until the restore has ended and change nothing. A second
       soft read then runs with the new strobes in the new epoch.
     - soft table commit during soft step 2
   * - ``soft_reset_step``
     - 53
     - Channel 5. RESET_LUN after soft step 3's offset write ends the read
       with ABORTED_BY_RESET and no soft flag. Entry 0 must be written after
       the FFh and be the LUN's offset, the page must then read clean, and a
       later soft loop on CE 1 must recover its page.
     - die reset during a soft step
   * - ``soft_timeout_step``
     - 54
     - Channel 6 commits a read timeout of 30,000 clocks. The array read of
       soft step 2 never ends, so the read completes TIMEOUT after five array
       reads. The restore, the clean read and the later soft loop are
       checked as in ``soft_reset_step``.
     - busy timeout during a soft step
   * - ``soft_three_channels``
     - 55
     - Channels 1 to 3 submit a read with eight recover slots together,
       while each channel also reads a clean LDPC page and programs one on CE
       1. Every command must complete correctly, and in the NAND logs each
       loop's center write must come after the last strobe write of the loop
       before it.
     - three channels asking for the store at once
   * - ``soft_len``
     - 56
     - Channel 7. ``SOFT_MAG`` and ``SOFT_LEN`` must read their reset values,
       and a ``SOFT_LEN`` of 7 must read back as 6. With ``SOFT_LEN`` 0 two
       recover slots complete UNCORRECTABLE after two retry steps with no
       soft write. With ``SOFT_LEN`` 1 and ``SOFT_MAG`` 0005_394Fh two near
       slots, and with ``SOFT_LEN`` 6 two recover slots, complete SUCCESS.
     - ``SOFT_LEN`` 0, 1 and 6
   * - ``soft_pair``
     - 57
     - Channel 0. A read pair queued behind an erase has two recover slots in
       one half, first plane 0 and then plane 1. Both halves must complete
       SUCCESS, the soft flag only on the half that went soft.
     - a read pair with one half going soft
   * - ``soft_offline``
     - 58
     - Channel 5 is taken offline after soft step 1's offset write, with
       reads queued behind the loop on its LUN and on CE 1. The loop must run
       to its end (SUCCESS, soft flag, every offset write and entry 0), the
       read queued on the LUN completes ABORTED, and after the channel is
       back the page reads clean.
     - offline during a soft loop
   * - ``soft_ld1``
     - 59
     - Design-review case LD-1. All 16 slots of a page carry the marginal
       pattern, so every strobe differs from the center read in every word.
       The read must complete SUCCESS with every word of the page compared,
       and every soft job must write words 0 to 32.
     - soft jobs write every message word
   * - ``soft_ld2``
     - 60
     - Design-review case LD-2. Channel 0 owns the store with a 16-slot loop
       at tR 8,000 clocks. Meanwhile two reads on the LUNs of one CE of
       channel 1 fail at once with target-scope retry entries, and a read
       pair on channel 2 has both halves going soft. Every command must
       complete SUCCESS with the soft flag, within the cycle watchdog.
     - no hang between store waits and CE holds
   * - ``soft_ld3``
     - 61
     - Design-review case LD-3. While channel 0 owns the store, a read of
       channel 1 (LUN-scope retry entries) that has finished its retry step
       is reached by RESET_LUN of its CE mate, and then a second such read by
       the erase timeout (20,000 clocks) of its CE mate. The reads must end
       ABORTED_BY_RESET and TIMEOUT with entry 0 restored, the erase TIMEOUT,
       and later soft loops on channels 2 and 1 must recover their pages.
     - die reset and timeout of a read waiting for the store
   * - ``soft_stop_info``
     - 63
     - Channels 0 to 5 each commit ``RETRY_LEN`` 2, ``LDPC_CFG`` 0328_0A04h
       (hard magnitude 4, hard limit 10, ``SOFT_LEN`` 3) and a read timeout
       of 30,000 clocks where the case needs it. A read with recover slots 0
       and 7, which fail every hard pass at 10 iterations, is stopped after
       the offset write of its step: by RESET_LUN in soft step 1 and in soft
       step 2, by a busy timeout in soft step 1 and in soft step 2, and, as
       controls, by RESET_LUN in retry step 2 and a timeout in soft step 0.
       Each completion must give its status, no soft flag, ``retry_steps`` 2
       (the steps before the soft loop, or the retry step that was stopped),
       and in ``info`` bits 13:8 the largest iteration count of the read's
       last complete decode pass, taken from the jobs that the job monitor
       saw, which must be 10. The restore and a clean read follow as in
       ``soft_reset_step``.
     - the iteration count of a read stopped in its soft loop
   * - ``soft_store_queue``
     - 64
     - Channel 0 owns the store with a 16-slot loop at tR 8,000 clocks.
       Reads with two recover slots on channels 1, 2 and 3 end their retry
       step one after another, so that all three wait for the store at once.
       Each must complete SUCCESS with the soft flag, and each loop's center
       write must come after the last strobe write of the loop requested
       before it.
     - several reads waiting for the store, served in request order

Cover points
------------

Every test prints one ``COVER`` line per cover point of its own with its hit
count, and the table gives the test that must hit each one.

========================================  ================================================
cover point                               hit by
========================================  ================================================
every opcode 01h to 07h                   ``random``
reads and programs at every t (1 to 9)    ``random``
direct buffer, SG list of 1, 2 to 31      ``main_path``, ``random``
and 32 entries
scrambling on and off                     ``main_path``, ``random``
submission and completion ring wrap       ``random``, ``reset``
completion ring full                      ``random`` (12 entries)
every status except LUN_FAILED            ``random``
commit of a changed bank under traffic    ``random``, ``commit``, ``commit_cost``
commit during a read's data-out           ``commit``
commit refused while the shadow is busy   ``commit``, ``commit_tables``, ``commit_cost``
sequence-table and retry-table commit     ``commit_tables``
busy timeout and automatic die reset      ``random``, ``die_reset``, ``status``
retry steps 0, 1, 2, 3, 5, 6 and 7        ``recovery``
commit in retry step 5                    ``recovery``
retries on both LUNs of a CE              ``recovery``
retry of a read that suspended an erase   ``recovery``
corrected and beyond-t reads at every t   ``ecc_levels``
FFh with both LUNs of the CE programming  ``die_reset``
die reset in data-out, in a retry loop    ``die_reset``
and in its restore
offline with 40 queued, staged abort      ``abort``
intake stopped with no tag free           ``tag_exhaust``
CE disabled at intake, enabled again      ``ce_enable``
reset in mid-traffic, first-clock access  ``reset``
erase and program suspension              ``suspend``, ``random``
suspend limit reached, reads wait         ``suspend``
suspend latency, reset and slow profile   ``suspend``
erase, read and program pairs             ``pairs``
failing half of each pair kind            ``pairs``
retry loops of both halves of a read      ``pairs``
pair
abort of a staged and a running pair      ``pairs``
read waiting while a program pair holds   ``pairs``
both buffers
pairing refused (plane, flag, page,       ``pairs``
chain head, ``EP_MP_FIRST`` invalid)
erase pair suspended for a read, and at   ``pair_faults``
the suspend limit
busy timeout of a read, program and       ``pair_faults``
erase pair
die reset of a running program and        ``pair_faults``
erase pair, and in one half's retry loop
read arriving at a pair's terminal        ``pair_faults``
events
program throughput with and without       ``pairs_throughput``
pairing
read with tag 255 passed over by lower    ``fair_pick``
tags
read on the LUN of a program pair         ``pair_faults``
owed restore after a die reset, target    ``owed_restore``
and LUN scope, commit during the reset
intake while a restore runs               ``restore_intake``
READ_ID beside a committing erase, two    ``closure_picks``
reads for the last buffer
offline while picks commit                ``closure_picks``
suspend beside the CE mate's restore      ``closure_epochs``
commit between a doorbell and the         ``closure_epochs``
command's first bus cycle
suspend beside a LUN-scope retry loop     ``suspend_retry_mate``
of the CE mate
reads chained in one suspension           ``suspend_chain``
LUN_FAILED, the failed mark and its       ``lun_failed``
clear
read of the block being erased waits      ``erase_block_read``
for the erase
three reads waiting for the soft store    ``soft_store_queue``
at once, served in request order
========================================  ================================================

The ring build's testbench collects most of these as SVA ``cover property``
statements in checker modules of the testbench, bound into the design
(``dv/tb/*_cover.sv``). Verilator counts them with ``--coverage-user``, and
``make coverage`` reports every one with its hit count over all top-level
tests. A cover point that was never hit fails the report unless
``dv/known_issues.txt`` lists it as ``coverage:<name>`` with its reason. A
cover point inside a generate loop over the channels or LUNs counts the hits
of every instance. ``cover_`` is left off the names below.

==================================  ============================================================
SVA cover point                     hit when
==================================  ============================================================
``read``, ``program``, ``erase``,   the front end passes a command of that class to the
``read_id``, ``read_status``,       scheduler
``reset_lun``, ``set_feature``
``read_t1`` to ``read_t9``,         a read or program of that t level reaches the scheduler
``program_t1`` to ``program_t9``
``direct_buffer``, ``sg_1``,        the data mover reads the descriptor of a read or program
``sg_2_to_31``, ``sg_32``           with a direct buffer, or with an SG list of that length
``scramble_on``, ``scramble_off``   a program with and without the SCRAMBLE flag
``status_<status>``                 a completion of that status, every status except
                                    LUN_FAILED and DATA_REQUEST
``retry_steps_<n>``                 a completion with that retry step count, for 0 (with
                                    SUCCESS), 1, 2, 3, 5, 6 and 7
``retry_restore``                   the recovery manager asks for a retry-restore program
``decode_corrected``,               a decoder result that corrected bits, or that failed
``decode_failed``
``reset_in_traffic``                ``rst_n`` falls while tags are in flight
``first_clock_access``              an AXI4-Lite request in the first clock after reset
``commit_under_traffic``            a channel's epoch changes while tags are in flight
``commit_in_data_out``              a channel's epoch changes in a data-out cycle
``commit_in_retry_step_5``          a channel's epoch changes after retry step 5 was sent there
``offline``, ``abort``              a channel goes offline, or is aborted, with tags in flight
``busy_timeout``                    the sequencer reports a busy timeout
``reset_abort``                     the sequencer reports an operation cut by a die reset
``suspended``, ``not_suspended``,   the sequencer reports a suspension, a suspend that found
``resumed``                         its operation finished, and a resume
``suspend_erase``,                  an erase or a program is parked in a LUN of the scheduler
``suspend_program``
``suspend_limit_reached``           a read waits on a LUN whose running erase or program has
                                    used its suspend limit
``lun_reset_dispatch``              the scheduler sends a die reset to a sequencer
``pair_read``, ``pair_program``,    the scheduler sends a multi-plane pair
``pair_erase``
``commit_refused_busy``,            a commit or a copy refused because the shadow bank is busy
``copy_refused_busy``
``commit_sequence_table``,          a commit after a write to the shadow bank's sequence table
``commit_retry_table``              or retry table
``sq_wrap``, ``cq_wrap``,           the submission ring's head or the completion ring's tail
``cq_full``                         wraps, or a completion waits on a full ring
==================================  ============================================================

The rows of the test plan on recovery, die reset, offline, pairs and the fair
pick have cover points of their own in ``pnf_sched_cover``, which is bound to
``pnf_sched``, and one in ``pnf_core_cover``. Each was hit by the test named
below, run alone with coverage on the scheduler with its owed restore record,
and every one was hit again in the last run of ``.ci/run`` on the scheduler
whose commit is split over two clocks.

==================================  ============================================================  ==============
SVA cover point                     hit when                                                      test
==================================  ============================================================  ==============
``retry_both_luns``                 a retry request waits on one LUN while its CE mate holds the  ``recovery``
                                    CE's recovery grant
``retry_parked_erase``              a retry request waits on a LUN whose erase is parked          ``recovery``
``reset_both_programming``          a die reset goes to the sequencer while both LUNs of its CE   ``die_reset``
                                    run a program
``reset_in_data_out``               a die reset stops a read or retry step after a slot of it     ``die_reset``
                                    has landed and before its data-out ended
``reset_between_steps``             a die reset waits while a read of its CE is between two       ``die_reset``
                                    retry steps
``reset_in_retry_step``             a die reset stops a retry step                                ``die_reset``
``reset_in_restore``                a die reset descriptor is offered while a restore of its CE   ``die_reset``
                                    runs
``offline_40_queued``               a channel goes offline with 40 or more of its entries in the  ``abort``
                                    command table
``pair_erase_fail_half``,           one half of an erase or program pair ends with                ``pairs``
``pair_program_fail_half``          ``ERASE_FAIL`` or ``PROGRAM_FAIL``
``pair_read_fail_half``             the final record of one half of a read pair has failed slots  ``pairs``
``pair_retry_both``                 both halves of one read pair have asked for a retry step      ``pairs``
``pair_abort_staged``               a channel is aborted or taken offline with a program pair     ``pairs``
                                    staged
``pair_abort_running``              a channel is aborted while a pair runs on one of its LUNs     ``pairs``
``no_pair_same_plane``              a flagged read, program or erase goes alone while a flagged   ``pairs``
                                    head of the same LUN and class waits on the same plane
``no_pair_flag_off``                a read, program or erase goes alone while a head of the same  ``pairs``
                                    LUN and class waits on the other plane, with the flag on one
                                    of the two only
``no_pair_page``                    a flagged read or program goes alone while a flagged head of  ``pairs``
                                    the other plane waits with another page
``no_pair_not_head``                a flagged command goes alone while a flagged entry of the     ``pairs``
                                    other plane and the same page waits behind an older entry
``no_pair_mp_first_invalid``        a flagged command goes alone with a flagged partner waiting,  ``pairs``
                                    in an epoch whose ``EP_MP_FIRST`` is invalid
``fair_pick_passed_over``           a read goes to the sequencer while the read with tag 255      ``fair_pick``
                                    waits as an eligible head of the same LUN
==================================  ============================================================  ==============

The soft loop has its cover points in ``pnf_soft_cover``, which is bound to
``pnf_core`` in both builds. It sees the store's request and grant bits, the
ops and events between the scheduler and the sequencers, the LDPC pool's
job, combine and result ports, the buffer releases and the completion
records. A stop inside the loop is a die reset or busy timeout of an op that
was sent as a soft step. A stop of a read that waits for the store is the
event of its withdrawn soft step 0. The table names a test that hits each
point.

==================================  ============================================================  ========================
SVA cover point                     hit when                                                      test
==================================  ============================================================  ========================
``soft_grant_at_once``              a grant rises for a request during whose wait no other        ``soft_recover``
                                    context held the store
``soft_grant_after_wait``           a grant rises for a request that waited while another         ``soft_ld2``
                                    context held the store
``soft_two_requests``,              exactly two or three request bits are high in one clock       ``soft_three_channels``,
``soft_three_requests``                                                                           ``soft_store_queue``
``soft_step_0`` to ``soft_step_6``  the scheduler sends soft step k, not withdrawn                ``soft_recover``
``soft_combine_strobe0``,           the store takes a combine job of soft step 0, or of a later   ``soft_recover``
``soft_combine_later``              step
``soft_decode_success``,            a soft decode result that decoded, or that failed, leaves     ``soft_partial``
``soft_decode_fail``                the pool
``soft_read_success``,              a read completes SUCCESS, or UNCORRECTABLE, with the soft     ``soft_recover``,
``soft_read_uncorrectable``         flag                                                          ``soft_partial``
``soft_len0_uncorrectable``         an LDPC read of a bank with ``SOFT_LEN`` 0 completes          ``soft_len``
                                    UNCORRECTABLE without the soft flag
``soft_reset_in_loop``,             a soft step ends with ``EVT_RESET_ABORT``, or with            ``soft_reset_step``,
``soft_timeout_in_loop``            ``EVT_TIMEOUT``                                               ``soft_timeout_step``
``soft_reset_waiting``,             a withdrawn soft step 0 ends ABORTED_BY_RESET, or TIMEOUT     ``soft_ld3``
``soft_timeout_waiting``
``soft_commit_in_loop``             a channel's epoch changes after a soft step was sent there,   ``soft_commit``
                                    while one of its buffers holds the store
``soft_pair_both_halves``           a read pair half sends soft step 0 after the other half has   ``soft_ld2``
                                    run a soft step
``soft_release_after_drain``        the data mover releases the owner's buffer while its grant    ``soft_reset_step``,
                                    is high, after LDPC jobs of the buffer and with none of them  ``soft_timeout_step``
                                    left in the pool
==================================  ============================================================  ========================

``soft_three_channels`` has at most two requests high at once, because the
first read to end its retry step is granted and sends soft step 0 before the
other two have ended theirs. ``soft_store_queue`` holds the store on another
channel while the three reads end their retry steps, and hits
``soft_three_requests``.

Every point of ``pnf_soft_cover`` was hit in the coverage step of the last
``.ci/run``. In the stream build ``stream_soft`` hits the soft steps, both
kinds of combine and decode results, a grant at once and both soft read
completions.

The suspend latency and the pair throughput rows are measurements that their
tests print, and have no cover point.

The stream build binds ``pnf_stream_cover`` to ``pnf_stream_top``. Its cover
points see only the stream ports and ``rst_n``. The module is bound in the
stream build's top-level suite (``stream_tests``) and in the whole-top bench
of the ``stream_top`` suite, and ``make coverage`` adds the hits of both.

==================================  ============================================================  ==================
SVA cover point                     hit when                                                      test
==================================  ============================================================  ==================
``cmd_transfer``,                   a transfer on ``s_cmd``, ``s_wdata`` and ``m_rdata``, the     ``stream_main_path``
``wdata_transfer``,                 metadata beat on ``s_wdata``, and a completion entry on
``wdata_page_end``,                 ``m_cmpl``
``rdata_transfer``,
``cmpl_transfer``
``data_request``                    a data request on ``m_cmpl``                                  ``stream_main_path``
``slot_packet``,                    the last beat of a slot packet or of a metadata packet on     ``stream_main_path``
``metadata_packet``                 ``m_rdata``
``wdata_backpressure``,             ``tvalid`` high and ``tready`` low on that port               ``stream_main_path``
``rdata_backpressure``,
``cmpl_backpressure``
``cmd_backpressure``                ``s_cmd_tvalid`` high and ``s_cmd_tready`` low                ``stream_reset``
``stream_reset_in_traffic``         ``rst_n`` falls with commands accepted and not completed      ``stream_reset``
``stream_first_clock_offer``        a descriptor and a page beat are offered at the first edge    ``stream_reset``
                                    at which a stream master may drive ``tvalid`` after reset
                                    (``tvalid`` raised on the first edge with ``rst_n`` high)
``abort_with_data_owed``            a program that had a data request completes ``ABORTED``       ``stream_top``
                                                                                                  (``owed_data_after_abort``)
==================================  ============================================================  ==================

``make test-long`` runs ``commit_cost_long``, which is ``commit_cost`` with
sixteen reads per LUN, so that each channel's window runs from its fourth to
its sixtieth completion instead of its eighth.

``commit_cost_programs`` (seed 16) also runs in ``make test-long``. It
measures the commit cost on sustained programs instead of reads. Every channel
programs twelve pages on each of four LUNs on separate CEs (LUN 0 of CEs 0 to
3), two in flight per LUN, each program to a page of its own, with tPROG =
8,000 clocks and the memory free of back-pressure. The second run adds the bank
changes of ``commit_cost`` on channel 0. A channel's program rate is 16,384
bytes per completed program between its fourth and its last four completions,
in MB/s at 320 MHz. The test prints both rates of every channel and fails if
any of channels 1 to 7 loses 1% or more, or fewer than three commits land. The
last page of every LUN is read back and compared at the end. ``+PROGRAMS``
sets the programs per LUN. Its last run, on the 128-word sequence table and
the completion bursts, took 1,212,733 clocks and gave the same figures as the
run before those changes:

====================================  =========================================
figure                                value
====================================  =========================================
program rate, channels 1 to 7         432.1 to 433.4 MB/s in both runs
commits landed on channel 0           23 (329 shadow writes refused while busy)
loss of channels 1 to 7               0.00% (target under 1%)
====================================  =========================================

Multi-plane pairs are tested at the top level by ``pairs`` and
``pair_faults`` and at unit level
by the ``seq`` and ``chan`` suites (program, read and erase pairs, a failing
half of a program and of an erase pair, write protection, a timed-out read
pair and a reset abort of a busy pair). The ``sched`` suite forms read,
program and erase pairs and checks the pair rule, a read pair with one or both
halves in recovery, final records that overtake the pair's events, a staging
error and an abort of a staged program pair, and that nothing pairs with one
buffer free (its cases are listed in the scheduler's unit document). The
``chan`` suite and the top-level
``pairs_throughput`` measure program throughput with and without pairing.
``pairs_throughput`` runs in ``make test-long`` for its length. It queues
sixteen programs to two blocks of one LUN of channel 0 under one doorbell
behind an unflagged erase, first without and then with the ``MULTI_PLANE``
flag, with tPROG = 8,000 clocks, and prints the clocks from the erase's
completion to the last program completion of each run. It fails unless the
flagged run sent eight multi-plane programs (11h) and the other none. Its
last run (seed 13) gave these figures:

==============  ===============  ==========================
run             clocks           MB/s at 320 MHz
==============  ===============  ==========================
single-plane    230,752          363.5
paired          166,407          504.1 (1.39 times)
==============  ===============  ==========================

Stream build
------------

``tb_stream_top`` runs ``pnf_stream_top`` (four channels of four CEs) with the
PHY and NAND models of the ring testbench and the same reference model. The
test program (``pnf_stream_test``) acts as the attached host. It keeps its own
copy of the tag sequence, so it knows the tag of every command from the clock
its descriptor is taken, and it checks the tag of every completion entry and
data request against it. It sends one page on ``s_wdata`` per data request,
in request order, and collects ``m_rdata`` packets by tag. A completion is
judged one clock after its transfer, so that every beat transferred in the
same clock is already collected. Throughout every test a checker counts any
clock in which a ready or valid of the streams is high in reset, or an output
stream changes its payload or drops its valid before the transfer.

The stream tests are static methods of one class (``pnf_stream_suite``) for
the same reason as the ring build's tests, each test in its own include file,
and their helpers for commits, retry tables, suspension and the NAND event log
(``stream_env.svh``) follow those of the ring build. The tests that run a case
on one channel keep programs and read-backs at every t level on the other
channels throughout.

For a read, every slot outside ``fail_map`` must have sent exactly one packet,
in slot order, of 32 consecutive beats with ``tlast`` on the last, and no
failed slot may have sent one. The metadata packet must follow the slot
packets for SUCCESS and UNCORRECTABLE and be absent otherwise, and the
completion must come after the last beat. The data and metadata pairs of the
decoded slots are compared with the reference model's page. A program's
completion must come after the last beat of its page, and a program that
completed SUCCESS or PROGRAM_FAIL must have had a data request.

===========================  ====  ================================================================
test                         seed  what it does
===========================  ====  ================================================================
``stream_main_path``         21    READ_ID and READ_STATUS on every channel, erases, then programs
                                   and reads back three pages on two LUNs of every channel with
                                   every t level and scrambling on and off, with back-pressure on
                                   ``m_rdata`` and ``m_cmpl``
``stream_review``            22    LUN 0 of CE 0 erasing, program A to LUN 0, then program B to
                                   LUN 1. B's data request must come first, B must complete while
                                   the erase runs and A only after it. Both pages are read back.
``stream_random``            23    240 random reads, programs, erases, READ_ID and READ_STATUS on
                                   few blocks of every LUN, with random gaps on ``s_cmd`` and
                                   ``s_wdata`` and random ``tready`` on ``m_rdata`` and ``m_cmpl``.
                                   Then 320 READ_STATUS are offered one per clock and run out of
                                   tags: ``s_cmd_tready`` must go low with exactly two descriptors
                                   waiting for a tag, and every command must complete.
``stream_reset``             24    40 commands cut by a reset in mid-traffic. In the first clock
                                   after the reset a descriptor and the first beat of its page are
                                   offered; ``s_wdata`` must not take the beat before the data
                                   request. The block then carries traffic again.
``stream_throughput``        25    sustained reads with four LUNs per channel on separate CEs,
                                   tR = 4,000 clocks, t = 72, two reads in flight per LUN, no
                                   back-pressure. Each channel's data-bus busy over reads 13 to 52
                                   of the channel must be 90% or more.
``stream_all_features``      26    Suspend and resume programs, retry tables of seven steps and the
                                   retry length are committed on channel 1 while eight commands of
                                   the channel are in flight. An erase pair, an erase of another CE
                                   suspended by one read and then by two queued reads, and two reads
                                   that recover at retry steps 3 (t = 72) and 2 (t = 16) run at once.
                                   A slower profile is then committed while a read is in its
                                   data-out, and a program pair and a read pair follow under it.
                                   The other channels carry programs and read-backs at every t level
                                   throughout, and the host holds ``m_rdata`` and ``m_cmpl`` back
                                   in 30% of clocks.
``stream_commit_dout``       27    A slower profile committed on channel 2 at data-out beat 1,024 of
                                   a read, with ``m_rdata`` held back in 40% of clocks. The read must
                                   end in its old epoch at one clock a beat, SHADOW_BUSY must be set
                                   and COMMIT, COPY and a shadow write must respond SLVERR until it
                                   ends, the epochs of the other channels must not change, the next
                                   read must run at two clocks a beat, and a copy and a second commit
                                   are taken after the drain.
``stream_retry_swap``        28    New retry tables committed on channel 2 while a read is in step 5
                                   of its loop. The loop must finish at step 7 with the offsets and
                                   epoch of its own bank, and a read after the commit must recover at
                                   step 3 of the new table.
``stream_suspend_limit``     29    One read at a time sent to a LUN mid-erase, with a suspend limit of
                                   3 on channel 0 and 2 on channel 1. The reads up to the limit must
                                   each run in a suspension of their own and issue 00h within 600
                                   clocks after the suspend busy ends, the next read must wait for
                                   the erase, and the next erase must be suspended again.
``stream_die_reset``         30    RESET_LUN to LUN 0 of channel 3, CE 1 while both LUNs of the CE
                                   are programming and five reads are queued behind them, with
                                   traffic on CE 2. Both programs must complete ABORTED_BY_RESET and
                                   leave their pages unwritten, and no queued read may reach the
                                   array before the FFh.
``stream_offline``           31    Channel 1 taken offline with 40 reads and programs queued on four
                                   LUNs while the host sends pages slowly. Queued commands complete
                                   ABORTED or normally, at most six complete normally after the
                                   write, later commands complete OFFLINE without a data request,
                                   SWEEP_BUSY clears, no CE is selected for 5,000 clocks, and the
                                   channel carries traffic again once it is back in service.
``stream_commit_cost``       32    Sustained reads on four LUNs of every channel, tR = 4,000 clocks,
                                   three reads per LUN, run once without and once with a
                                   copy-and-commit on channel 0 every 1,500 clocks. Each other
                                   channel must lose under 1% of its data-bus busy.
``stream_commit_cost_long``  33    The same with 16 reads per LUN, in the long list
                                   (``dv/run_stream.sh --long``, ``make test-long``). It has not
                                   been run.
``stream_status``            34    PROGRAM_FAIL and ERASE_FAIL on channel 0, program and erase
                                   refused under write protect on channel 1, an erase and a read
                                   that never end time out on channel 2 (one FFh follows, and the
                                   read sends no metadata packet), and a read with two slots far
                                   past t on channel 3 completes UNCORRECTABLE with fail map 0208h
                                   and no packet for those slots. ERR_COUNT of every LUN must match
                                   the completions.
``stream_abort_owed``        35    On channel 2 a program has asked for its page and taken 200
                                   beats of it when ``CH_ABORT`` is written, with a read chained
                                   behind it, a program not yet staged and a read waiting for an
                                   erase of its LUN. The host holds the rest of the page back for
                                   3,000 clocks. Meanwhile the program must not complete, and the
                                   unstaged program completes ABORTED without a data request. Every
                                   later beat must be taken within 4,096 clocks, and the program
                                   completes ABORTED after its last beat without reaching the
                                   array. The queued reads complete ABORTED, the erase SUCCESS, and
                                   SWEEP_BUSY clears. Two programs and a read then run at once on
                                   the channel, and both pages read back.
``stream_ldpc_main_path``    36    On every channel three LDPC pages of one LUN are programmed, each
                                   slot checked as the model's codeword, read back clean, two of
                                   them with up to 12 errors per slot, and the third at the design
                                   load, with back-pressure on ``m_rdata`` and ``m_cmpl``
``stream_ldpc_throughput``   37    ``stream_throughput`` with LDPC pages at the design load: every
                                   channel's data bus must be busy at least 90% over 40 reads, and
                                   the time from a page's last data-out beat to its last beat on
                                   ``m_rdata`` must stay under 1,000 clocks for every page whose
                                   data-out ended in that window
``stream_soft``              38    Channel 1 with one retry step and ``SOFT_LEN`` 6, with 40%
                                   back-pressure on ``m_rdata`` and ``m_cmpl`` and traffic on the
                                   other channels. A page with eight recover slots completes
                                   SUCCESS with the soft flag, and a page with four recover slots
                                   and one fail slot UNCORRECTABLE with that slot in ``fail_map``.
                                   Both loops must leave the LUN at entry 0, and ``LUN_SOFT``
                                   counts only the first
``stream_soft_stop_info``    39    The cases of ``soft_stop_info`` on the four channels, with the
                                   same bank, slots and checks. After each stop the LUN must be back
                                   at entry 0 and the page must read clean
``stream_port_timing``       40    With ``port_skew`` set, three rounds of a program and its
                                   read-back on every CE of every channel, one LDPC page in three,
                                   with gaps of 20% on ``s_cmd`` and ``s_wdata`` and 40%
                                   back-pressure on ``m_rdata`` and ``m_cmpl``, then 300 READ_ID
                                   descriptors behind erases of 30,000 clocks, so that every tag is
                                   held. Each stream must have been held off at least once, and no
                                   output may change away from a rising edge, so no ready follows
                                   its valid or data and no valid or data follows its ready within
                                   a clock
===========================  ====  ================================================================

The stream build's top-level tests do not run a die reset during data-out
or a retry loop, program suspension, CE_ENABLE, the failed mark of a LUN,
SET_FEATURE descriptors or the interrupt. These share their logic with the
ring build, whose top-level tests run them. The abort of a program with its
page owed also runs in the ``stream_top`` suite below.

The ``stream`` suite tests the stream interface alone against models of the
front end and the data mover, with random back-pressure on every port, the
review order and a reset in mid-traffic. Its ``command_rate`` case requires
100 descriptors in 100 clocks on ``s_cmd`` while the front end is ready, and
exactly two descriptors held while the front end is stalled. Its
``wdata_rate`` case requires each page after the first to cross ``s_wdata`` in
514 clocks or fewer at full rate. The ``stream_top`` suite runs one
program and read per channel through the whole stream top, the same review
case, the ``owed_data_after_abort`` case and a sustained-read measurement,
checked against the data it sent. In ``owed_data_after_abort`` two programs
have asked for their pages while the host holds the pages back, and then one
channel is aborted and the other taken offline. Neither program may complete
in the next 3,000 clocks. The host then sends both pages, both programs must
complete ABORTED after their last beats, and two programs and two concurrent
reads on each channel must return their data, with a later command on each
channel using the buffer of the aborted program.

Unit suites and mutants
-----------------------

Each unit has its own testbench under ``dv/unit``, listed in
``dv/suites.txt`` with the top-level suite, and ``make test`` runs all of them.
The unit documents give what each suite checks, in the sections below.

==============  ======================================================  ==============================
suite           benches and runs of its script                          cases listed in
==============  ======================================================  ==============================
``pbuf``        ``tb_pnf_pbuf``                                         PHY interface and page
                                                                        buffers, Tests
``phy_if``      ``tb_pnf_phy_if``                                       the same
``chan``        ``tb_pnf_chan``, ``tb_pnf_chan_perf``                   the same
``seq``         ``tb_pnf_seq``, ``tb_pnf_seq_chan``,                    Channel sequencer,
                ``tb_pnf_seq_twb``                                      Verification
``cfg``         ``tb_pnf_cfg``                                          Host-side units, Unit tests
``fe``          ``tb_pnf_fe`` in the ring and the stream geometry,      the same
                ``tb_pnf_ring_if``, ``tb_pnf_cmpl``
``bch_enc``     ``tb_bch_enc`` on galois vectors                        BCH code, Encoder, Checks
                                                                        and tests
``bch_dec``     ``tb_pnf_bch_dec_pool`` in both geometries on galois    BCH code, Decoder, Checks
                vectors                                                 and tests
``sched``       ``tb_sched``: the 66 named tests of its list,           Die scheduler, Verification
                ``random`` (seeds 1 to 4), ``random_suspend`` and
                ``random_mp_all`` (seeds 1 to 3), ``random_mp``
                (seeds 1 and 2)
``axi_master``  ``tb_pnf_axi_master``, seeds 1 to 3                     Data mover, AXI master and
                                                                        read recovery, Verification
``dmover``      ``tb_pnf_dmover``, seeds 1 to 3 and the runs            the same
                ``+throughput``, ``+capacity``, ``+reset``,
                ``+directed``, ``+decoder_stall``, ``+assign_wait``,
                ``+ldpc`` and ``+soft``
``rrm``         ``tb_pnf_rrm``, seeds 1 to 3                            the same
``ram``         ``tb_pnf_ram``                                          Synthesis and timing, RAM
                                                                        macros for layout
``stream``      ``tb_pnf_stream_if``, seeds 1 to 4                      Stream interface, Unit tests
``stream_top``  ``tb_pnf_stream_top``                                   the same
``ldpc_dec``    ``tb_pnf_ldpc_dec`` on jobs decoded by the LDPC         LDPC code and decoder,
                reference model, back to back and with back-pressure    Decoder, Verification
``ldpc_model``  ``pnf_ldpc_ref.py``: self-checks, 100 slots against     Verification, LDPC reference
                the ``ldpc`` package, a job file                        model
``ldpc_pool``   ``tb_pnf_ldpc_pool`` in both geometries on jobs and     LDPC code and decoder,
                outcomes of the reference model                         Decoder pool
``ldpc_soft``   every bench of ``dv/unit/ldpc_soft`` in both            LDPC code and decoder,
                geometries (``tb_pnf_ldpc_soft_grant``)                 Soft store
==============  ======================================================  ==============================

The ring interface bench of
the ``fe`` suite has five completion cases (``sizes``, ``lone_entry``,
``latency``, ``error`` and ``error_reset``), which the host units document
describes with the completion rate that ``latency`` measures. The ``ram``
suite compares the macro tilings that the layout flow uses for large RAMs with
the wrappers' arrays, as the synthesis document describes.

The owed restore of a read's retry loop, the suspend decision at the end of an
erase or program pair and the order of a read's buffer assignment and dispatch
are checked at unit level. The ``sched`` suite runs ``restore_reset_commit``,
``restore_after_timeout``, ``restore_mate_suspend``,
``intake_during_restore``, ``pair_suspend_meets_end``,
``cr2_event_after_commit`` and ``assign_wait_long``, described in the
scheduler's unit document, with ``a_assign_before_op`` and
``a_busy_rises_active`` bound. The ``seq`` suite sends a suspend after its
erase's last status read, with a read behind it, and checks that no 61h reaches
the NAND model and that the read runs. The ``dmover`` suite's ``assign_wait``
run stalls descriptor fetches for 400 of every 1,400 clocks, so that
assignments wait over 200 clocks, while ``a_landed_known`` of
``pnf_dmover_chk`` checks that no landed slot meets a buffer without its tag.
At the top level, ``die_reset`` submits a die reset during a restore and
``pair_faults`` sends reads against the end of an erase pair.
``pnf_soft_core_chk``, bound to ``pnf_core`` in both builds, checks that no
slot of a soft step lands while the combine job of the same slot from the step
before has not returned its result, so that a combine never reads a slot that
the next step's data-out is writing, and that no combine result comes for a
slot that has not landed.

``dv/mutants.csv`` holds 50 one-line RTL faults drawn with ``shuf`` from the
units' files (``dv/mutant_units.txt``). The first draw gave 30 rows across the
ring build's units. The stream interface (``pnf_stream_if``,
``pnf_stream_wdata`` and ``pnf_stream_rdata``) was added later with four rows
of its own, drawn with ``scripts/mutants.py draw --count 4 --only stream``,
which keeps every earlier row. Its share by candidate lines would have been one
row, so four were drawn to give two of each kind. The LDPC encoder, decoder,
decoder pool and soft store were added in the same way, with one draw of four
rows for each unit in that order (M35 to M50). Half of each draw comes from
lines that the drawing script classes as control logic. Each row gives the
file, the line, the old and the new text, and the suite that must catch it.
``make mutants`` applies each fault to a copy of the tree and runs that suite
there. A failing test or an assertion that stops the simulation is a kill. A
copy that does not build, or a run that reaches its wall-clock limit, is
reported as such and fails the target. The script reports the CPU time of each
row's suite with its children. In the last run of each suite every row was
killed but M26 and M36, which are waived as equivalent. M26 clears the error of
an unmapped word in a LUN's register block, and since ``LUN_SOFT`` took offset
0Ch every one of the four words is a register, so the arm it changes is never
reached. M36 sets the LDPC encoder's last-column flag in reset, but the flag is
read only together with the column valid flag, which reset clears and which is
loaded in the same clock. The four ``stream`` rows were killed by ``make
mutants MUTANT_SUITES=stream JOBS=2``, which took 16 seconds on a warm compiler
cache.

A row may also name, in its ``tests`` column, tests of its suite that killed
the mutant in a run of the whole suite. Only those are then built and run, and
a mutant that they do not kill is a survivor. A name that the suite does not
know is reported as such and fails the target. The ``sched``, ``fe`` and
``seq`` suite scripts take such names after their build folder: runs of the
scheduler bench by log name (``read_bypass``, ``random_2``), the benches of
``fe`` (``fe_ring``, ``fe_stream``, ``ring_if`` and ``cmpl``) and those of
``seq`` (``tb_pnf_seq``, ``tb_pnf_seq_chan`` and ``tb_pnf_seq_twb``). The four
``fe`` rows, the five ``sched`` rows and the ``seq`` rows M02, M03 and M04 name
tests. In the
whole-suite runs of M18 and M19 every one of the 65 runs failed, and in that
of M25 three (``staged_failed_lun``, which the row names, ``random_3`` and
``random_mp_all_3``). Those of M06 and M23 were stopped once 10 and 5 runs had
failed, because their failing runs go on to the bench's drain limit, and the
rows name runs that had failed by then. ``fe_ring`` and ``fe_stream`` both
killed M15, whose row names ``fe_ring``, and the other ``fe`` rows were run
against the one bench that compiles their file, since the rest of the suite
does not compile it. In the whole-suite runs of M02, M03 and M04 both ``seq``
benches failed. M03 and M04 name ``tb_pnf_seq``, the smaller build, and M02
names ``tb_pnf_seq_chan``, whose run took 46 s of CPU time against 186 s for
``tb_pnf_seq``, which ran to its watchdog. The other four ``seq`` rows name no
test yet and run the whole suite. ``scripts/mutants.py run --jobs 2 fe``, with
one compile job per bench, killed all four ``fe`` rows in 415 s of wall-clock
time and 314 s of CPU time on the loaded machine.

The LDPC suite scripts take names as well: the runs ``back_to_back``,
``back_pressure`` and ``resets`` of the decoder bench, the pool's geometries
``pool_8ch_4dec`` and ``pool_4ch_2dec``, and the soft store's runs by log name
(``pnf_ldpc_soft_data_4ch_2dec``). The encoder suite is one bench, so its rows
name no test. In whole-suite runs, ``back_to_back`` failed for every decoder
row, and ``pnf_ldpc_soft_data_4ch_2dec`` for every store row (M48 in the two
data runs only, the other three in all four runs). The rows name those runs.
The pool rows were run against ``pool_4ch_2dec`` alone, which killed all four,
and name it. Most of the time of a decoder or pool row is spent in Verilator's
conversion of the decoder, which the compiler cache does not save.
``scripts/mutants.py run --jobs 2 ldpc_enc ldpc_dec ldpc_pool ldpc_soft``, with
``PNF_BUILD_JOBS=1`` and ``PNF_OPT_FAST=-O1`` as CI sets them, killed 15 rows
and left the waived M36 alive in 1,004 s of CPU time on a warm compiler cache.

=========  ==================  ===============================
suite      rows                CPU time of the rows (s)
=========  ==================  ===============================
ldpc_enc   M35 to M38          48, 51, 48, 46
ldpc_dec   M39 to M42          53, 52, 112, 111
ldpc_pool  M43 to M46          111, 123, 102, 107
ldpc_soft  M47 to M50          4, 7, 14, 13
=========  ==================  ===============================

Coverage
--------

Coverage is taken from the builds and runs of ``make test``. With
``--coverage`` the suite runner hands every suite script the Verilator options
``--coverage-line --coverage-user`` (environment variable ``PNF_COVERAGE``),
and every simulation writes its own coverage file next to its log
(``+verilator+coverage+file+``). ``scripts/coverage.py`` merges the files of
all suites with ``verilator_coverage``, writes the merged file and an lcov file
(``build/test/coverage.dat``, ``build/test/coverage.info``) and prints the
report. A suite folder holding no coverage file fails the report, so does a
line of a coverage file that cannot be parsed.

==============================  ====================================================
command                         what it does
==============================  ====================================================
``make coverage``               builds and runs every suite with coverage, then the
                                report
``make coverage SUITES=sched``  the same for the named suites alone
``make test COVERAGE=1``        the suites with coverage, without the report
``make coverage-report``        the report on the files of the last run
==============================  ====================================================

Only the RTL counts: the files under ``rtl/`` except the checker modules
(``*_chk.sv``). The testbenches, models and the reference model are
instrumented but not counted. A line counts when a Verilator coverage point
covers it, which holds for the statements of ``always`` blocks and of the
functions and tasks of modules. Continuous assignments and the functions of
packages carry no point, and the report lists the RTL files of the file lists
that have none. The branches are both arms of
every ``if`` (an ``if`` without ``else`` included) and of every ``?:``, and
every item of a ``case``. A point is hit when any instance in any suite hits
it, and the report gives every unit folder of ``rtl/`` and the total. The
lines of the merged points must equal the lines of the lcov file, or the
report fails.

The chip builds (``dv/run_top.sh``, ``dv/run_stream.sh`` and the
``stream_top`` bench) read the Verilator control file
``dv/tb/pnf_chip_cover.vlt`` before their sources. It turns off the line and
branch points of the testbench, the models, the checker modules and every RTL
file whose unit suites hit each point that the chip tests hit, so the report
counts those files from their unit suites alone. Cover points stay on in every
build. A file may be listed only when the per-file figures of a full report
show that the chip tests add no hit to it, and a file with lines that only
the chip tests reach must stay off the list. The chip builds still instrument
``pnf_cfg_chan``, ``pnf_seq_dec``, ``pnf_seq_exec``, ``pnf_dmover``,
``pnf_dec_port_arb``, ``pnf_sched_lun`` and ``pnf_sched_retire``. Note that
``make coverage SUITES=top`` therefore reports the listed files as having no
point.

Exclusions
~~~~~~~~~~

``dv/coverage_exclusions.txt`` lists the exclusions, one a line, as the file,
a regular expression and the reason, separated by bars with a space on each
side. An exclusion
removes every point of the file whose first line, joined with the two lines
after it, matches the expression from its start. The report prints the lines
and branches that each one removed, and an exclusion without a reason or one
that removes nothing fails.

Nine exclusions are the default items of state-machine ``case`` statements
that list every state of a reset state register, so that only an encoding the
register never holds can reach them. In ``pnf_bch_dec_bm`` the four states
fill the two-bit register and no other value exists. Two more remove
decisions that no input can make true. ``pnf_cfg`` hands ``pnf_cfg_chan`` a
channel-control word zero-extended from three address bits, so the check of
the upper word bits never fires, and a scatter-gather count of 0 or above 32
is completed INVALID by the front end's intake check, so the data mover's
check of it never fires either.

============================  =====  ========
file                          lines  branches
============================  =====  ========
``pnf_bch_dec_bm.sv``         2      1
``pnf_bch_dec_fix.sv``        2      1
``pnf_bch_enc_core.sv``       2      1
``pnf_cfg.sv``                1      1
``pnf_cfg_chan.sv``           1      1
``pnf_dmover.sv``             1      1
``pnf_dmover_buf.sv``         1      1
``pnf_ldpc_soft_comb.sv``     1      1
``pnf_ring_if.sv``            1      1
``pnf_cfg_chan.sv``, word     5      2
``pnf_dmover_buf.sv``, count  3      2
============================  =====  ========

Figures
~~~~~~~

The target is 90% of the RTL's lines and 90% of its branches, taken over
the whole RTL. The report prints every unit's figures as well, but checks the
totals only. A total below 90% fails the report unless it is listed in
``dv/known_issues.txt`` as ``coverage:lines`` or ``coverage:branches`` with
the listed figure as the first percentage of its reason. A listed figure is a
floor, and a total that falls below it fails.

The full figures come from the coverage report of a ``.ci/run`` of the
present tree, which merged every suite: 99.6% of the lines (4,319 of
4,337) and 99.1% of the branches (1,891 of 1,909), with every cover point hit
(``coverage: 143 passed, 0 failed``). The figures per unit below are older. They come from ``make
coverage-report`` with ``SUITES`` set to the suites of a partial run, made on
a machine shared with other long jobs, in which not every suite finished. It merged the unit suites ``pbuf``,
``phy_if``, ``chan``, ``seq``, ``cfg``, ``fe``, ``bch_enc``, ``axi_master``,
``dmover``, ``rrm``, ``stream`` and ``sched`` and every test of the top-level
suite. The ``bch_dec`` and ``ram`` suites and the stream build's two suites
were not merged, so the full run can only add hits, except for the lines of
files that only those suites instrument. The top-level tests were run by
hand with the command line of ``run_one`` in ``dv/run_top.sh`` but without
its 15-minute limit, which the loaded machine would have exceeded, and
``suspend`` failed in that run. The runs were made
on the RTL before the RAM wrappers and ``pnf_axi_master`` last changed.

==========  =========================  =========================
unit        lines hit / total          branches hit / total
==========  =========================  =========================
``bch``     702 / 703 (99.9%)          274 / 276 (99.3%)
``cfg``     456 / 456 (100.0%)         183 / 183 (100.0%)
``chan``    939 / 950 (98.8%)          588 / 612 (96.1%)
``cmpl``    115 / 115 (100.0%)         38 / 38 (100.0%)
``common``  12 / 12 (100.0%)           8 / 8 (100.0%)
``dmover``  608 / 610 (99.7%)          255 / 256 (99.6%)
``fe``      341 / 341 (100.0%)         154 / 155 (99.4%)
``rrm``     53 / 53 (100.0%)           24 / 24 (100.0%)
``sched``   849 / 861 (98.6%)          278 / 286 (97.2%)
**total**   4,075 / 4,101 (99.4%)      1,802 / 1,838 (98.0%)
==========  =========================  =========================

The same run hit all 78 SVA cover points, and the report ended with
``coverage: 105 passed, 0 failed``.

Cost
~~~~

The cost of coverage was measured, before the LDPC decoder was added, on the
same machine with and without the coverage options. The machine was shared with other long jobs (load average
20 to 30 on eight cores), so wall-clock times are not comparable, and the
table gives CPU time (user and system). The compiler cache was off for the
builds without coverage and cold for those with it. The chip was built with
two jobs. The build without coverage already held the cover modules, which
compile to nothing without ``--coverage-user``.

==============================  ==============  ===========================
item                            without, CPU s  with, CPU s
==============================  ==============  ===========================
ring chip build                 973             1,033 without the cover
                                                modules, 1,174 with them
top-level ``smoke``             10.0            9.7 and 12.6
top-level ``main_path``         145             121 and 116
``pbuf`` suite                  27.4            31.6
``phy_if`` suite                22.6            26.2
``axi_master`` suite            28.6            45.6
``rrm`` suite                   25.3            32.1
==============================  ==============  ===========================

A chip build costs 6% to 21% more with coverage, a unit suite 15% to 60%
more (mostly its build), and the top-level runs show no difference above the
spread of the loaded machine. The coverage files of the chip's runs are about
1.1 MB each, and the report takes about 30 s. In the last CI run without
coverage (1,904 s) the chip builds and the top-level suite ended after
1,195 s, and the unit suites (953 s) and the mutants (929 s) formed the
longest path. With a quarter more on the chip and two thirds more on the unit
suites, the longest path stays below 2,600 s, under 45 minutes, so every chip
build and every top-level test collects coverage and no subset is taken.
The first ``.ci/run`` with coverage took 2,292 s.

The LDPC decoder pool made line and branch points far more costly in the chip.
Under coverage Verilator turns every ``?:`` into a branch with a counter, and
the decoders' rotators, check-node units and core are evaluated every clock,
idle or not. In a ``main_path`` run of the chip with every point on, 74% of
the 40 billion counter increments fell in ``pnf_ldpc_dec_core``,
``pnf_ldpc_dec_rot`` and ``pnf_ldpc_dec_cnu``, and a profile put 54% of the
CPU time in the decoders, though that test decodes no LDPC page. The chip
builds' control file (above) removes these points. The table gives CPU time
(user and system) with every point on and with the control file, with the
seeds of the suites. Each pair of runs was made at the same time on the shared
machine, and the builds one after the other with two jobs and without the
compiler cache. The logs, the LDPC job and program dumps and every point that the
control file keeps were the same in each pair, apart from the evaluation
counts of a few ``always_comb`` blocks of ``pnf_sched_lun`` and
``pnf_dmover``, which follow Verilator's evaluation order.

===============================  ===============  ======================
run                              every point, s   with control file, s
===============================  ===============  ======================
``top`` ``main_path``            514              184
``top`` ``soft_recover``         455              161
``top`` ``throughput``           616              210
``stream_main_path``             158              63
``stream_soft``                  161              70
``stream_top`` bench             428              204
ring chip build                  1,028            1,216
stream chip build                582              579
``stream_top`` bench build       641              494
===============================  ===============  ======================

The ring build takes more CPU time with the control file, 271 s against
185 s in Verilator itself and the rest in gcc, although it writes less C++
(245 MB against 378 MB).

Taken over the coverage files of the last ``.ci/run``, removing the points that
the control file turns off from the chip suites' files gives the same report,
every unit's and every file's figures and every cover point's hits included.

Murphi models
-------------

``make model`` runs the two Murphi models of the scheduler (``model/``,
described in the scheduler's unit document, section Models) with rumur. Every
run must end without error within five minutes.

=================  ==================================================  ===========  ==================
run                contents                                            states       result
=================  ==================================================  ===========  ==================
``msg_faults``     message model, two commands, every fault            461,214      no error
``msg_three``      message model, three commands, aborts and retries   4,134,998    no error
``pipe``           pick pipeline with copy, commit and retire          578,476      no error, 240 s
                   registers, three commands, target scope, aborts
``pipe_fair``      the same, four commands, one LUN, LUN scope only,   49,393       no error, 19 s
                   no aborts
=================  ==================================================  ===========  ==================

The two ``pipe`` runs are from this version of the pipeline model, each on two
threads of a loaded machine. The ``msg_*`` figures are from the last run of the
message model, which this version does not change, and were not run again.

Formal proofs
-------------

``make formal`` runs ``dv/formal/run.sh``, which runs each SymbiYosys task
below from its own ``.sby`` file in ``dv/formal`` and its harness in the same
folder. A task passes only when SymbiYosys reports PASS. A failed or undecided
proof, a task that runs past an hour of wall-clock time and a missing tool
each fail the target.
The harness drives every input of the design freely, states the rules of the
design's neighbours as assumptions, and asserts the properties with immediate
assertions. Reset is applied in the first clock, and the netlist is given the
state after that clock as its initial state (``sim -w`` in the Yosys script)
before the proof, so that flops which the small size never uses become constant
and are removed.

=========================  ============================  ============  ==================  =====  ======
task                       design and size               engine        result              CPU s  wall s
=========================  ============================  ============  ==================  =====  ======
``sched_table prove``      ``pnf_sched_table``, one      smtbmc yices  unbounded,          134    927
                           channel, tags 0 to 3, LUNs 0                k-induction, k = 3
                           and 1, blocks 0 and 1
``sched_table cover``      same                          smtbmc yices  every cover hit     29     179
                                                                       within 12 clocks
``sched_whole dispatch``   ``pnf_sched``, one channel,   abc pdr       unbounded           397    440
                           one CE, ``NUM_TAGS`` = 4,
                           blocks 0 and 1
``sched_whole retire``     same                          smtbmc yices  unbounded,          164    445
                                                                       k-induction, k = 8
``sched_whole pick``       same                          smtbmc yices  unbounded,          181    777
                                                                       k-induction, k = 8
``sched_whole cover``      same                          smtbmc yices  every cover hit     176    743
                                                                       within 29 clocks
``sched_whole live``       same                          smtbmc yices  unbounded,          87     279
                                                                       k-induction,
                                                                       k = 17
``sched_wide bounded``     same, widened environment     abc bmc3      bounded, 20 clocks  69     535
``sched_wide deep``        same                          abc bmc3      bounded, 25 clocks  676    3063
``sched_wide cover``       same                          smtbmc yices  every cover hit     133    487
                                                                       within 22 clocks
``cfg_epoch banks``        ``pnf_cfg``, two channels of  smtbmc yices  unbounded,          146    339
                           one CE                                      k-induction, k = 3
``cfg_epoch transfers``    same                          abc pdr       unbounded           26     32
``cfg_epoch cover``        same                          smtbmc yices  every cover hit     149    201
                                                                       within 280 clocks
``ldpc_soft_grant prove``  ``pnf_ldpc_soft_grant``,      abc pdr       unbounded           1      6
                           four contexts, owner release
                           within 4 clocks
``ldpc_soft_grant cover``  same                          smtbmc yices  every cover hit     0      2
                                                                       within 14 clocks
=========================  ============================  ============  ==================  =====  ======

The task ``sched_wide deep`` runs only in ``make formal-long``, outside CI,
for its time.
The ``ldpc_soft_grant`` figures are from a run of its two tasks together,
on a machine loaded by other builds.
Their figures, and those of ``sched_whole retire``, ``sched_whole pick``,
``sched_whole cover``, ``sched_wide bounded`` and ``sched_wide cover``, are
from runs of their own on the present harnesses, two at a time, on a
machine with a load average between 25 and 38 for its 8 cores.
The ``sched_table`` figures are from a run of its two tasks alone, one at a
time, after the table's pick CAM, sweep candidates and marks learned to skip
an entry with a write in flight, on a machine loaded by other builds.
The ``sched_whole dispatch`` and ``cfg_epoch transfers`` figures are from a
run of the two tasks together beside a layout, at a load average near 8, with
the CPU time that pdr gives for its proof. The other ``cfg_epoch`` figures are
from an earlier whole ``make formal`` run (9 minutes 55 seconds of wall-clock
time).

Both pdr tasks give ``-l`` to the engine, which turns off the anytime
schedule that SymbiYosys sets by default. That schedule moves pdr from one
property output to the next on wall-clock slices, so the same netlist took
different paths from run to run. Four runs of ``sched_whole dispatch`` with
it, on one netlist and a lightly loaded machine, proved the properties after
75 s, 256 s, 334 s and about 12 minutes, and in one ``.ci/run`` the task
reached the hour of ``dv/formal/run.sh`` and failed. Three runs without it
took 397 s to 434 s of pdr time.

Wall-clock times of the same tasks varied by more than a factor of two
between runs. A whole ``make formal`` run with two jobs on the
previous version, on the same machine at a load average near 35, passed
``sched_table prove``, ``sched_table cover``, ``sched_whole retire`` (1,698 s
of wall-clock time and 176 s of CPU time), ``sched_whole pick`` (1,592 s and
170 s), ``sched_whole cover``, ``sched_wide bounded`` and ``sched_wide
cover``, and the 30-minute limit of ``dv/formal/run.sh`` stopped
``sched_whole dispatch`` at frame 17 of abc pdr. The run was stopped before
the ``cfg_epoch`` tasks ended. In a later ``.ci/run``, with
two jobs beside the other CI steps and a synthesis run, the whole
``make formal`` passed every task in 2,163 s of wall-clock time and 1,955 s
of CPU time. In a ``.ci/run`` after that, with the liveness
proof and the widened harness with retry steps and restores, the whole
``make formal`` passed all 12 tasks in 2,530 s of wall-clock time and 1,675 s
of CPU time. In a ``.ci/run`` on an otherwise idle eight-core
machine, it passed all 12 tasks in 1,411 s of wall-clock time and 1,008 s of
CPU time. These runs were made with the anytime schedule of pdr.

Scheduler table
~~~~~~~~~~~~~~~

The per-block order lives in the command table, so the proof is made on
``pnf_sched_table`` alone, at the full 256 entries. Tag inputs are folded onto
tags 0 to 3, so the other 252 entries are never written. Arrival order comes from a model in
the harness that keeps, for every tag in the table, the number of older
entries of the same (LUN, block). The harness assumes what the rest of the
scheduler does at the table's ports:

* a tag enters only when it is not in the table;
* only an entry that is a head, or that has left the queue, retires;
* a commit takes an unmarked queued head, a pair partner is another such head
  of the same LUN and class, and the eligible counters are taken for the
  committed entries only;
* a run takes a staged entry, and no two ports name one tag in a clock, except
  that an enqueue may meet any retire.

=================================================  ==========================================
property                                           twin in ``pnf_sched_order_chk``
=================================================  ==========================================
the table holds exactly the accepted tags that     ``a_table_exact``
have not retired (none lost, none twice)
an entry is a chain head exactly when no older     ``a_head_oldest``
entry of its (LUN, block) is in the table, so a
successor becomes eligible in the clock after the
last older entry retires
an entry that has left the queue is a head         ``a_queue_heads``
the eligible counters of each LUN and group        ``a_work_exact``
are exact, so a LUN requests work exactly when it
has an eligible head
``SWEEP_BUSY`` is high exactly while a marked      ``a_sweep_exact``
entry is in the table
=================================================  ==========================================

Further assertions in the harness tie the chain links (tail flag, successor
pointer) to the model, which makes the properties inductive. The table proof
does not cover the pick pipeline, the LUN state or the channels, which the
whole-scheduler proof below takes in. The assumptions above are
checked in every simulation by ``pnf_sched_order_chk``, which is bound to
``pnf_sched`` (``a_enq_free``, ``a_retire_head``, ``a_dispatch_once``,
``a_take_commit``, ``a_take_only_commit``, ``a_pair_partner``,
``a_run_staged``), and the
``sched`` suite's own record of arrival order checks every dispatch.

Whole scheduler
~~~~~~~~~~~~~~~

``pnf_sched_fv`` proves the whole ``pnf_sched`` at one channel of one CE
(LUNs 0 and 1) with ``NUM_TAGS`` = 4, so the command table has four entries.
Blocks are 0 and 1. The payload and partner memories are replaced by the
free-read model, so pages, t and the feature fields take any value. The
harness keeps its own record of every tag (in the scheduler or not, class,
LUN, entry point sent, final record owed, buffer) and of each buffer (staged
notice owed, release owed), and it builds the sequencer events and the final
records from that record, so an event always names an op that the sequencer
holds. The environment is restricted to the scheduler's normal operation:

* a tag enters only when the harness has nothing of it outstanding: it is not
  in the scheduler, has no op in the sequencer and no final record owed;
* descriptors are reads, programs, erases, read IDs, read statuses and set
  features; die-reset descriptors are not offered;
* the sequencer has finished its initialization and takes ops freely; it sends
  an event only for a command that it holds, with that command's tag, LUN and
  entry point, ``EVT_DOUT_DONE`` for a read and ``EVT_DONE`` with a free status
  for every other command; no timeout, reset abort, suspend or resume event is
  sent;
* the data mover takes assigns freely, sends a staged notice (with a free
  host-error flag) only for a buffer assigned to a program that has had none,
  and releases a buffer only after the data-out of the read assigned to it;
* the recovery manager sends no retry request and one final record for each
  read after the read's dispatch, before or after its data-out ends;
* ``EP_SUSPEND`` and ``EP_MP_FIRST`` are invalid in both banks, so nothing is
  suspended and nothing pairs;
* the epoch, the validity and scope of every other entry point, the LUN limits,
  abort, offline and the completion unit's ready are free in every clock.

Suspension, pairs, read recovery, die resets, busy timeouts and failed LUNs are
outside these proofs. The widened harness below takes in all of them, to a
bounded depth.

=====================================================  ==================================
property                                               twin in
                                                       ``pnf_sched_progress_chk``
=====================================================  ==================================
a command (read, program, erase, read ID, status,      ``a_command_once``
feature or die reset) goes to the sequencer only
after its commit, which is a pick committed to run
or a staged program's dispatch, and only once
an entry committed to run has gone to the sequencer    ``a_committed_sent``
before it retires
a tag retires only while it is in the scheduler, so    ``a_retire_once``
never twice
a tag retires within 5 clocks (``NUM_CH`` + 4) after   ``a_retire_soon``
its end, which is its terminal event, or for a read
both its final record and the end of its last read
op in the sequencer
an unmarked queued head is passed over by at most 3    ``a_pick_bound``
commits (``NUM_TAGS`` - 1) of other entries of its
LUN and group while it stays one
an unmarked queued head whose LUN and CE mate are      ``a_pick_soon``
free, whose channel has finished its reset load and
has no op waiting and whose
assign register is empty (and, for a read or a
program, whose channel has a buffer for it and, for
a program, no staged program) sees a commit on its
LUN within 42 clocks, unless a sequencer event, a
final record, a staged notice, a buffer release, a
retry request, a mark, an epoch change or a cleared
failure reaches the scheduler first. Clocks in which
a staged program of its channel still waits for its
data, or the completion unit is not ready, are not
counted.
=====================================================  ==================================

The pick bound is the specification's at the small size. The specification
allows at most 255 dispatches of other commands of the head's LUN and kind
ahead of it and counts no cancelled pick, so the bound is 3 at four tags. A
cancelled pick takes nothing, so cancelled picks of the head or of any other
entry leave the count as it is, and the bound limits how many commands go
first, not the time the head waits. The last property is the liveness that goes with it, written as
a bound on a counter of quiet clocks. Its bound is 8 x ``NUM_CE`` x (``NUM_CH``
+ 4) + 2 clocks (770 in the ring build, 258 in the stream build, 42 here)
because a pick of a channel takes at most ``NUM_CH`` + 4 clocks, the round
robin serves the channel's 2 x ``NUM_CE`` LUNs in turn, and at most three
picks of the head's LUN are cancelled: one in flight when the quiet stretch
begins, whose copy a change before the stretch made stale, and two in the
stretch, by a recovery grant and by a staged program dropped from a marked or
failed LUN. That gives four rounds. A commit on the LUN ends the count,
whichever entry it takes, so the property says that the LUN makes progress,
and the pick bound limits how often the head's own kind passes it.

Two waits are set by the neighbours and not by the scheduler, so they are not
counted. Past the bypass limit a read waits for a program queued on its LUN,
and that program cannot stage while another program of the channel is staged
and still waits for its data from the data mover. A staged program of a marked
or failed LUN is dropped through the completion register, which waits while
the completion unit is not ready, and a read of its LUN that has reached the
bypass limit waits for the drop. Both waits were found by the proof below
(see the known issues), and neither breaks the specification, which puts the
program first after ``bypass_limit`` reads and stages one program per channel.

The task ``dispatch`` proves the first two properties with no bound by abc
pdr. The task ``retire`` proves the retire properties with no bound by
k-induction at k = 8. The task ``pick`` proves the pick bound with no bound by
k-induction at k = 8. The task ``live`` proves the liveness property with no bound by k-induction at k = 17. It
proves a bound of 16 quiet clocks (``LIVE_CLOCKS``), which implies the bound of
42. The induction has to span a whole wait, so the smaller bound is what lets
it close at a depth that can be run. The task sets the harness parameter
``ASSUME_STATE``, which turns the invariants below and the pick bound into
assumptions. That is sound because the ``pick`` task proves all of them with no
bound on the same harness and environment, and ``make formal`` runs it
beside ``live``. With the invariants asserted instead, the same proof passed in
740 s of CPU time and 2,273 s of wall-clock time.
The cover task reaches a read and a
program in the sequencer, the sweep of a marked entry, a head passed over by
exactly three commits (at clock 29), so the pick bound is reached, and a head
that waits three quiet clocks on a free LUN.

The induction closes because the harness also asserts invariants over its own
record and the scheduler's registers, which are proved together with the
properties (the ``CHECK_STATE`` assertions, never part of the RTL):

* nothing of suspension, pairs, recovery, restores, die resets or failed LUNs
  is ever set, and LUNs 2 to 15 of the channel keep their reset state;
* the table holds exactly the tags that the harness has in the scheduler,
  with their LUN and class; a successor link names a valid entry of the same
  (LUN, block) that is not a head, no two links name one entry, every entry
  that is not a head has a predecessor, a key has one tail, and each eligible
  counter equals the number of eligible heads of its LUN and group;
* at most one pick of the channel is in flight, on LUN 0 or 1, with an action
  that matches its class, and a copy that no change mark has made stale equals
  the LUN, CE mate, buffer and staged state that it was taken from (the
  channel's busy flag can only have dropped);
* the commit, op, assign and staged registers and the event stage each name a
  tag in the scheduler with its LUN, class and entry point; a commit finds its
  entry queued and unmarked, its LUN and op register free and its buffer idle;
* every busy buffer has exactly one holder (a staged program, a running
  program, a read's waiting assign or a read whose release is owed or in
  flight), and two reads that hold buffers hold different ones;
* each tag is in exactly one place of its life (queued, committed, staged, in
  the op register, in the sequencer, in the event input register, in the
  event stage or in the retire register), a read's data-out event and final
  record are each in one place, and the LUN's busy and early-final flags agree
  with them.

For the pick bound the harness adds that every rotation pointer is below
``NUM_TAGS``, that a pick vector in flight was found from the pointer that is
still in place, and that for every eligible head the passes counted so far
plus its rotation distance from the pointer of its LUN and group stay below
``NUM_TAGS``, and one below from the tag after a pick of the same LUN and group
in flight.

``pnf_sched_progress_chk`` is bound to ``pnf_sched`` in every build and in the
``sched`` suite's bench. It keeps the same record for all 256 tags and takes
every event of the sequencers and the recovery manager, including retry steps,
restores, stopped reads and pairs. A read's end there waits for each of its
read ops in the sequencer (the read, every retry step and restore, and the
other half of a pair) and for each retry request not yet sent. Its quiet clocks
for ``a_pick_soon`` exclude an event or record offered on any input of the
scheduler, anything in its event stage, a release or retry strobe, a mark or
epoch change on any channel, a cleared failure, a clock in which the completion
unit is not ready and, for a head, a clock in which a staged program of its
channel waits for its data. With
``a_pick_soon`` it passed all runs of the ``sched`` suite and the whole
``top`` suite. The last two exclusions came with the unbounded proof, and the
``sched`` suite (68 tests) and the ``top`` test ``smoke`` passed with them.
Its first run in the stream build failed in ``stream_reset`` and in the ``stream_top`` bench, where a head waited 258 clocks, the stream
build's bound, while its channel's sequencer reloaded its table after reset.
The check now counts a wait only while the channel has finished that load
(``seq_sched_init_done``), as the scheduler's own channel-ready condition
does, and ``stream_reset``, ``stream_main_path``, ``stream_random`` and the
``stream_top`` bench passed with it.

Widened environment
~~~~~~~~~~~~~~~~~~~

``pnf_sched_wide_fv`` drives the same scheduler size without the restrictions
of the normal-operation harness. Die-reset
descriptors are offered, multi-plane flags are free, ``EP_SUSPEND``,
``EP_RESUME`` and ``EP_MP_FIRST`` take any validity and scope in both banks,
and software may clear a failed LUN in any clock. The harness keeps a record
of every op that the sequencer holds and answers each one with an event that
a sequencer can send:

* a command ends with its terminal event (``EVT_DOUT_DONE`` for a read,
  ``EVT_DONE`` for any other) or ``EVT_TIMEOUT``, or with ``EVT_RESET_ABORT``
  while a die reset is in the sequencer, and a die reset command is never
  aborted;
* the second half of a pair ends only after the first;
* a suspend answers ``EVT_SUSPENDED``, ``EVT_NOT_SUSPENDED`` or
  ``EVT_TIMEOUT``, a resume ``EVT_RESUMED`` or ``EVT_TIMEOUT``, and a LUN reset
  ``EVT_DONE`` or ``EVT_TIMEOUT``;
* a parked op ends only by a reset abort until its resume has answered;
* a read whose data-out has ended, or that was stopped, may have its buffer
  released;
* a retry step ends with ``EVT_DOUT_DONE`` or ``EVT_TIMEOUT``, or with
  ``EVT_RESET_ABORT`` while a die reset is in the sequencer, and a restore in
  the sequencer ends the same way with ``EVT_DONE`` in place of
  ``EVT_DOUT_DONE``;
* after each data-out of a read or retry step whose final record is still
  owed, the recovery manager may send one retry request with a free step and
  slot mask, and once a retry step has run, the request may instead be the
  restore;
* the recovery manager sends one final record for each read, and for each
  half of a read pair, after its dispatch, and once a retry step has run,
  only after the restore has been requested.

The recovery manager in the harness asks for a retry step or the restore only
after the data-out event has reached the scheduler, as the ``sched`` suite's
bench does, so a request that overtakes its data-out event is not part of the
check.

The task ``sched_wide bounded`` checks the properties of the table above except
``a_pick_soon``: a command goes to the sequencer once and only after its
commit, a committed entry has gone to the sequencer before it retires, a tag
retires only while it is in the scheduler and within 5 clocks of its end, and
an unmarked queued head is passed over by at most 3 commits of its LUN and
group. The end of a read waits, as in ``pnf_sched_progress_chk``, for its read
ops and restore in the sequencer and its retry requests not yet sent. It is a
bounded check by abc bmc3 to a depth of 20 clocks, and the task
``sched_wide deep`` of ``make formal-long`` runs the same check to 25 clocks.
The task ``sched_wide cover`` reaches a pair in the sequencer, a timeout, a LUN
reset in the sequencer, a reset abort, a retry step in the sequencer, a
suspension that parks its op and a restore that ends, at clocks 9, 10, 14, 16,
16, 17 and 22. The 20-clock check therefore runs at least three clocks past
each of them but the restore's end, and the 25-clock check runs three clocks
past that too. The liveness property is not checked in the widened
environment.

Configuration epochs
~~~~~~~~~~~~~~~~~~~~

The harness of ``pnf_cfg`` replaces the RAM wrappers with models whose reads
return free values (``dv/formal/pnf_ram_1p_free.sv`` and
``dv/formal/pnf_ram_1r1w_free.sv``), so the sequence and retry table contents
are not part of the proof. The write enables of the shared sequence RAM count
against the bank in the top bit of their address. Their write enables are
observed instead. The AXI4-Lite inputs, the sequencer's read ports and the
scheduler's busy flags are free, with one assumption: a bank's busy flag rises
only when that bank was the channel's active bank in the clock before, because
the scheduler counts an op against the epoch it reads at its commit. The same
rule is checked in simulation by ``a_busy_rises_active`` in
``pnf_sched_order_chk``.

====================================================  ================================
property                                              twin
====================================================  ================================
the epoch of a channel moves by one, once, and only   ``a_epoch_commit``
during an accepted ``CH_COMMIT`` write of that
channel with bit 0 set
a commit answers OKAY exactly when it moved the       ``a_commit_response``
epoch
a commit, copy or shadow-view write that saw a busy   ``a_busy_refused``
shadow bank through the whole transfer answers
SLVERR
the epoch does not move in the clock after one in     ``a_busy_epoch``
which the shadow bank was busy
after the reset contents are loaded, a busy bank and  ``a_busy_tables`` (table writes),
the active bank change neither their profile, entry   ``pnf_cfg_chk``
table and retry length nor their sequence and retry   ``a_busy_bank_frozen`` and
tables, so the bank of an op's epoch is fixed while   ``a_active_bank_frozen`` (flops)
the op runs
====================================================  ================================

A ``CH_STATUS`` read showing the epoch, and no ``SHADOW_BUSY`` when the bank
stayed free through the read, is checked in simulation only
(``a_status_epoch``). As a proof property it brings the read data path, and
with it every profile flop, into the proof, which then did not finish within
15 minutes on a loaded machine.

The twins other than those of ``pnf_cfg_chk`` are in ``pnf_cfg_epoch_chk``,
bound to every ``pnf_cfg_chan``. ``SHADOW_BUSY`` is a direct copy of the
scheduler's busy flag, so it clears in the clock the scheduler's count of the
bank reaches zero. How long the count stays above zero after the last op of
the bank is final depends on the scheduler's bank counts, which are not part
of either proof. The cover task reaches a successful commit on channel 1, a
refused commit and a refused copy on channel 0, and the start of a copy on
channel 1. The reset contents take 258 clocks, so its depth is 280 clocks,
which is too short for a copy to finish.

Long runs
---------

``make test-long`` runs the suites of ``dv/suites_long.txt``, which CI never
runs: further seeds of the top-level tests with longer watchdogs
(``dv/run_top.sh --long``, the ``long`` list in that script) and the decoder
suite's long mode, which checks every t with more cases. In a suite list, ``{build}`` marks
where the runner puts the suite's build folder, and it is added last
otherwise. A long top-level run gets one second of wall-clock time for every
200 clocks of its watchdog.

Continuous integration
----------------------

``.ci/run`` installs galois in a virtual environment and then runs five groups
of steps at once:

* the whole-chip Verilator build (``dv/run_top.sh --build-only``), then the
  top-level suite on that build;
* ``make lint``;
* ``make elab``;
* every unit suite, and beside them the mutants of each suite in
  ``MUTANT_SUITES``, which start once that suite's own run has passed with no
  failure;
* ``make formal``, two tasks at a time.

Besides Verilator and slang, ``make lint`` fails when ``verible-verilog-format``
with the flags of ``scripts/verible_format.flags`` would change a file under
``rtl/``, and ``make format`` applies those flags.

The chip builds and every suite run with coverage, and once the five groups
have ended, ``make coverage-report`` reports on their coverage files as one
more step. The mutants are built without coverage.

The chip build is started first because it and the longest top-level test
form the longest path. ``dv/run_top.sh`` keeps a hash of its sources and its
own text next to the build and skips the build when they have not changed,
so the suite run reuses the early build. It starts its tests eight at a time,
longest first by their wall-clock times in the last CI run, and a test that
this order does not name starts after the others. ``dv/run_stream.sh`` lists
its tests in the same order. In the last CI run, with this order and the chip
control file, the chip step took 2,740 s of wall-clock time and 13,246 s of
CPU time for 81 tests.
``make elab`` elaborates every unit
of a build alone and then the top with the units as black boxes. The ring
build's units (``syn/elab_units.txt``) are elaborated at their default
parameters, which are the ring build's, and the stream build's units
(``syn/elab_units_stream.txt``) at the parameters that the stream top gives
them, so no unit is elaborated twice at the same parameters. With two jobs
the stream build takes 3.0 minutes of CPU time, most of it in the
two-decoder pool, and the ring build 6.1 minutes. Elaborated alone, the
ring build's ``pnf_bch_dec_pool`` took 310 s of CPU time and ``pnf_sched``
80 s, so each build is one long serial chain, and CI lints and elaborates the
two builds at once (``make -j2``).

``.ci/run`` installs ``ccache`` where it is missing, and all Verilator builds
share one ``ccache`` folder inside the build folder. Verilator writes the
paths of its sources into its C++, so a copy of the tree at a new path misses
the cache. The mutant runner therefore gives a suite one copy for every three
of its rows, and each copy takes the suite's rows one after another from a
shared queue, putting the line back after each row. A row after the first in
a copy recompiles only the C++ that its line changes. On the machine at a load
average near 25, the ``cfg`` bench without coverage took 132 s of CPU time to
build from an empty cache (``dv/unit/cfg/run.sh``). The eight ``cfg`` rows,
run in one copy by ``scripts/mutants.py run --jobs 1 cfg``, took 749 s of CPU
time, 335 s of it in simulation, so each row after the first took about 40 s
to build. Without ``ccache`` every row gets a copy of its own.

The ``cfg``, ``seq`` and ``ldpc_dec`` suite scripts compile their benches'
fast code at ``PNF_OPT_FAST`` (default ``-O0``), and the mutant step of CI sets
it to ``-O1``, because a mutant that runs one of these benches to its watchdog
spends most of its CPU time in simulation. At ``-O1`` the ``cfg`` bench without
coverage took 160 s of CPU time to build against 132 s at ``-O0``, and the run
of M05, which reaches the watchdog, took 24 s against 149 s. The
``tb_pnf_seq_chan`` bench with coverage (``dv/unit/seq/run.sh``) took 154 s to
build against 130 s and 16 s to run against 59 s. With the eight ``cfg``
rows in one copy at ``-O1``, ``scripts/mutants.py run --jobs 1 cfg`` took
677 s of CPU time against 749 s at ``-O0``, 41 s of it in simulation, and
killed every row. The LDPC decoder bench ran in 45 s of CPU time at ``-O0``
and in 7 s at ``-O1``, and its ``back_to_back`` run in 22 s and 3 s. The unit
suites themselves stay at ``-O0``.

The chip builds compile their fast C++ at ``-O1`` (``PNF_OPT_FAST``) and the
rest at gcc's default ``-O0``. Neither ``-O2`` nor ``-Os`` makes the chip run
faster. With the chip control file, and each pair run at the same time,
``main_path`` took 182 s of CPU time at ``-O2`` against 173 s at ``-O1``, and
``soft_recover`` 161 s against 148 s. At ``-Os`` they took 171 s against
168 s and 141 s against 146 s, and the ring build without the compiler cache
took 1,531 s of CPU time against 1,216 s at ``-O1``.

Verilator inlines a bench's test tasks into its initial process, which gives
the ``sched`` bench one coroutine of about 75,000 lines of C++ and the
``cfg``, ``dmover`` and ``seq`` benches coroutines of 15,000 to 64,000 lines.
gcc compiled the file holding the scheduler's coroutine in 340 s at the
default ``-Os`` and in 54 s at ``-O0`` on the same loaded machine, and took
222 s at ``-O1`` without the precompiled header. The benches of the ``sched``,
``cfg``, ``dmover``, ``seq``, ``chan`` and ``fe`` suites are therefore
compiled at ``-O0``, with functions split at 2,000 statements, and with
``PNF_BUILD_JOBS`` compile jobs each (default 2). The table compares the last
CI run with each suite run alone with coverage on the same machine under a
load average of 25 to 28. The ``seq`` and ``chan`` suites build their two
benches at once, and were run with one job each. Both suites also run their
two benches at once, which the table's runs did not. The ``chan`` benches hold no
long coroutine, and their two runs took 207 s of CPU time at ``-O0`` against
50 s in the last CI run, so that suite gains least.

==========  ===================  ======================  =====================
suite       last CI run, wall s  at ``-O0``, wall s      at ``-O0``, CPU s
==========  ===================  ======================  =====================
``sched``   2,174                562                     498
``dmover``  1,044                320                     199
``cfg``     707                  208                     177
``seq``     705                  450                     211
``chan``    675                  543                     467
``fe``      436                  263                     228
==========  ===================  ======================  =====================

Every step keeps its log, exit status, wall-clock time and CPU time in
``build/ci``. The run ends with a table of the steps, the total wall-clock
time, the sum of the steps' CPU time and the line ``N passed, N failed``,
which counts the tests of every suite, the mutants, the formal tasks and one
check each for lint and elab. A step that cannot run, such as a suite whose build failed,
counts as failed. ``CI_JOBS`` (default 4) sets the job count of the suite
runners, ``CI_BUILD_JOBS`` (default, the number of cores) that of each chip
build, and ``CI_MUTANT_JOBS`` (default, the number of cores) that of the
mutant runner. The mutant runner starts with the unit suites, and it starts a
suite's rows once the suite runner has written that suite's name to the file
of passed suites (``--wait``). The rows of a suite that is still missing from
that file when the unit suites have ended are not run (``--until``), and the
run's summary names their suites. The mutant
runner runs at nice 10, so that it takes the cores that the other steps leave
idle and does not slow the top-level tests, and builds each mutant's bench
with one compile job. The unit suites start in the order of
``dv/suites.txt``, which begins with ``sched``, the longest.

An earlier run of ``.ci/run`` on a clean clone ran on an
eight-core machine that carried one layout flow with two threads for its
first 27 minutes, so its times are upper bounds: 2,830 s of wall-clock time and
18,351 s of CPU time in its steps. The longest path was the ring chip's build
(1,521 s, of which Verilator's conversion took 392 s and the C++ compile 1,068
s, with 1,486 s of CPU time while the other steps held the cores) and then the
chip suites (1,274 s). The unit suites ended after 1,887 s, the mutants after
2,043 s, ``make elab`` after 1,721 s, ``make formal`` after 2,530 s and
``make lint`` after 373 s, and the coverage report took 12 s. Every step
passed: the 12 formal tasks, 34 of 34 mutants killed, every unit suite, 30 top
tests, 13 stream tests and the 6 tests of the ``stream_top`` bench, and the
coverage totals under Coverage. The steps' CPU time divided by the eight cores
is 2,294 s, so the run is bound by CPU rather than by one step, and the
last test to start, ``suspend_sweep``, ran alone for its final four minutes.
It now starts in the first round.

The release run of ``.ci/run``, on a clean clone with an empty ``HOME``
and ``CI=true`` on an eight-core machine with nothing else running, took
2,399 s of wall-clock time and 18,015 s of CPU time in its steps, and every
step passed: ``make lint`` with the Verible layout check (270 s), the chip
builds (ring 1,131 s, ``stream_top`` 452 s, ``stream_tests`` 729 s),
``make elab`` (1,324 s), the unit suites (1,467 s), the chip suites (1,231 s,
58 of 58), the mutants (1,617 s, 34 of 34 killed), ``make formal`` (2,183 s,
12 of 12, ``sched_whole dispatch`` 1,721 s) and the coverage report (11 s,
99.6% of lines and 99.1% of branches, 143 cover points). Every step used
about twice the CPU time of the run below, the chip builds and the unit
suites included, which the five added tests do not explain. The cause was not
found. A run of the tree before the PHY model's R/B# change was undone took
2,417 s and failed one chip test, ``suspend_retry_mate``, whose check is
explained in its entry of the top-level test list.

With the PHY model's drop of R/B# picked in each ``t_wb`` gap, the ``seq``,
``chan`` and ``phy_if`` suites passed, and so did the whole ``top`` suite (38 of
38), the whole ``stream_tests`` suite (14 of 14) and ``stream_top`` (6 of 6),
each chip built and run alone, outside ``.ci/run``, on a machine shared with
other work. The two tests that call galois ran with it on ``PATH``. The runs of
``top`` and ``stream_tests`` printed 11,779 picks, 372 of them in the first
clock of the gap and 386 in the last. ``suspend_retry_mate`` also passed with
every drop in the last clock (``+RB_DROP_CLOCK=9999``).

An earlier run of ``.ci/run`` was made on a clean clone of the tree with an
empty ``HOME`` and ``CI=true``, on an eight-core machine with nothing else
running, after the ``bypass_limit``, ``timeout_retry``,
``outstanding_bursts`` and ``stream_abort_owed`` tests were added. It took
1,147 s of wall-clock time and 8,702 s of CPU time in its steps, and every
step passed: ``make lint`` (149 s), the chip builds (ring 538 s,
``stream_top`` 311 s, ``stream_tests`` 337 s), ``make elab`` (578 s), the unit
suites (742 s), the chip suites (593 s, 53 of 53), the mutants (830 s, 34 of
34 killed), ``make formal`` (923 s, 12 of 12) and the coverage report (5 s,
99.6% of lines and 99.1% of branches, 143 cover points).

A run before that was made on a clean clone of the tree with an
empty ``HOME`` and ``CI=true``, on an eight-core machine with nothing else
running, and took 1,732 s of wall-clock time and 12,985 s of CPU time in its
steps. Every step passed: ``make lint`` (231 s), the chip builds (ring 837 s,
``stream_top`` 388 s, ``stream_tests`` 563 s), ``make elab`` (862 s), the unit
suites (1,106 s), the chip suites (865 s, 49 of 49), the mutants (1,210 s,
34 of 34 killed), ``make formal`` (1,411 s, 12 of 12) and the coverage report
(7 s). The times are those of each step from the start of the run to its
end, with the steps side by side.
