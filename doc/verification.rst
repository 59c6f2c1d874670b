Darjeeling-LDPC verification plan
=================================

The block is verified against one transaction-level reference model, written in
Python with NumPy from the interface specification alone. A SystemVerilog
testbench drives the ports with behavioral models (an AXI4-Lite host, an AWGN and
BPSK demodulator on fixed seeds, a framer sink with random backpressure) and asks
the model, frame by frame, what the block must deliver. The project's own codes
are built by a separate script with galois, which checks their rank and derives
the encoder data.

Reference model
---------------

The model (``dv/model/dj_model.py``) is parameterized by the lane count ``L``,
the partition count ``P`` and the message width ``W`` of the build under test.
It keeps the state that is visible at the ports and nothing of the pipeline.

================== ==========================================================================
State              Model
================== ==========================================================================
code table         8 slots of two banks, every region as written, a valid bit and a
                   reference count per bank, the active bank number per slot
ITER_LIMIT         reset value 8, writes of 0 refused
job queue          jobs in push order, each bound at the push to its bank, limit, mode,
                   early-termination and completion bits, or marked as a reject job
output list        jobs whose frame has been seen, in push order, until the testbench
                   reports that they left the decoded stream
================== ==========================================================================

A frame is paired with the oldest job that has not yet had one. For a decodable
job the model requantizes the LLRs, inserts the shortened and punctured values,
decodes, and returns the status word and the information bits. A reject job's
frame is dropped and its result is the reject status with no data. The encoder of
the model works from the table contents (the circulant generator rotated per
lane, then the dense rows), not from the code builder, so a table image that is
loaded wrongly gives codewords that fail H·c = 0.

The decoder follows the interface specification, section Decoding rules, step by
step. It is vectorized over frames, block rows and lanes. Its row-order arrays
group the block columns by partition (column ``j`` in partition ``j mod P`` at
column slot ``j div P``), so the split-mode minima are taken over exactly the
columns of one row part. A 5,256-bit frame at 8 iterations takes about 20 ms.
The same function runs with real-valued messages and ``S = k/8`` as the
floating-point decoder of the accuracy measurement, with the same partitioning
and schedule and without rounding or saturation.

Points of the specification on which the model had to choose are listed below.
They are to be settled in the interface specification.

=============================================== ==============================================
Point                                           Model
=============================================== ==============================================
status of a reject job                          iterations, pass, short, long and flips all 0
generator region range                          row ``t`` below the lane count ``L``, words
                                                below 14
shift of ``Z`` or more and below ``L``          taken modulo ``Z``
encoder frames holding a bank                   not tracked, the protocol does not report them
=============================================== ==============================================

Codes
-----

The codes are the project's own. ``dv/model/dj_codes.py`` draws the shifts on
fixed seeds and keeps the first seed whose shift set meets every condition of
the interface specification, section Codes.

* No 4-cycle: for every pair of block rows the shift differences over the block
  columns are all distinct modulo ``Z``. For a prime ``Z`` the shifts are
  ``a(i)·b(j) + c(i) + e(j) mod Z`` with distinct ``a`` and ``b``. Otherwise they
  are drawn column by column and a column is kept only when it adds no repeated
  difference.
* The rank deficiency ``d = Mb·Z - rank(H)`` is at most 8, and the ``Mb``
  parity block columns have the rank of H. Every block row sums to the all-ones
  vector, so ``d >= Mb - 1``.
* The positions F are the pivots of the reduced null space of the parity part,
  taken in a seeded column order. The reduced basis is the identity on F and
  gives the dense rows.
* The generator ``g(j,m)`` is a particular solution of
  ``H_parity·p = H_info·e(j,0)``, reduced to zero on F.

The builder then loads each case through its table image into the model, encodes
random messages and checks H·c = 0 and that the codeword carries the message,
and decodes noiseless codewords at ``P`` of 1, 2 and 4 and ``W`` of 4 to 6, each
in one iteration. It also finds the largest puncture count ``q_peel`` for which
erasure (peeling) decoding recovers all punctured bits.

======= ===== ==== ==== ====== === ===== ======= =============================================
Case    Z     Nb   Mb   rank   d   K     q_peel  Use
======= ===== ==== ==== ====== === ===== ======= =============================================
c2048   64    32   6    379    5   1669  8       reference code, 2,048 bits
c5256   73    72   6    433    5   4823  4       reference code, 5,256 bits
s8      31    8    6    181    5   67    30      smallest legal code at 4 partitions
s4      31    4    3    91     2   33    30      smallest legal code at 2 partitions
c1920   64    30   6    379    5   1541  10      ``Nb`` not divisible by 4, 100 bits shortened
w4      64    32   4    253    3   1795  6       column weight 4
z80     80    24   6    475    5   1445  15      circulant of 80
======= ===== ==== ==== ====== === ===== ======= =============================================

Each case is a JSON file in ``dv/tests/cases``. It holds the shifts, the
positions F as ``[m, lane]``, the generator rows (row ``t`` as a 432-bit hex
value whose bit ``j·6 + m`` is ``g(j,m)[t]``), the dense rows (per row and parity
block column, the lanes as a hex value), the seed and the default slot fields.
Running ``python3 dv/model/dj_codes.py --out dv/tests/cases`` rebuilds the files
identically.

Testbench-to-model protocol
---------------------------

The testbench starts ``python3 dv/model/dj_server.py --lanes L --parts P
--msg-w W --cases dv/tests/cases`` as a child process with two pipes. Every
request is one line and gets exactly one reply line, except ``image``, whose
reply is a count line followed by that many lines. Fields are separated by
spaces. Slots, regions, indices, counts, tags and seeds are decimal. Descriptors,
table data, status words and bit vectors are lowercase hex without ``0x``. A bit
vector of ``n`` bits is ``ceil(n/4)`` hex digits, most significant first, so
element 0 is the least significant bit of the last digit. An empty vector is
written as ``-``. LLR bytes are two hex digits each, the first LLR in the last
two digits, as on TDATA.

============================================ ==================================================
Request                                      Reply
============================================ ==================================================
``reset``                                    ``ok``, the model returns to its reset state
``image <case> [key=value ...]``             ``n``, then ``n`` lines ``<region> <index> <data>``
                                             that load the case into a shadow bank
``tab <slot> <region> <index> <data>``       ``ok``, or ``err`` when the write must get SLVERR
``commit <slot>``                            ``ok`` or ``err``
``limit <value>``                            ``ok`` or ``err`` for an ITER_LIMIT write
``push <desc>``                              ``ok <reject>`` for a push the block accepted
``frame <nllr> <llr>``                       ``exp <tag> <user> <nbits> <data>`` for the next
                                             job in push order
``done <tag>``                               ``ok``, the job has left the decoded stream
``encode <slot> <seed> [zero]``              ``cw <kout> <info> <t> <tx>``
``check <slot> <nbits> <codeword>``          ``ok <1 when H·c = 0>``
``quit``                                     none, the process exits with status 0
============================================ ==================================================

The overrides of ``image`` are ``k_split``, ``k_full``, ``mode``, ``llr_shift``,
``n_short``, ``q``, ``z``, ``nb``, ``mb`` and ``nfix``. They change the parameter
words only, and the shifts, generator and dense rows are written for the case as
built. ``nllr`` is 64 times the beats between the TUSER beat and TLAST, so it
includes the ignored lanes of the last beat. ``user`` is the 48-bit status word
in the layout of TUSER. Any malformed request or internal failure is answered
with ``error`` and a reason, and the testbench fails the test.

Invariants
----------

These are checked on every job of every test.

* The decoded data and the TUSER word equal the model's, and every completion
  entry equals the TUSER word of its job.
* Tags leave the decoded stream and the completion queue in push order, each
  exactly once, and no job is left when the test ends.
* A job whose codeword the testbench knows reports pass exactly when that
  codeword position by position satisfies H·c = 0 (``check``), and in the model
  pass is the syndrome of the delivered hard decisions.
* Every encoder codeword satisfies H·c = 0 and carries its information bits.
* The first output beat of a job that found the block idle comes at most
  ``iters·(C + 10) + 96`` cycles after the last beat of its LLR frame.
* Every SLVERR of a table write, commit or ITER_LIMIT write equals the model's
  answer for the same access, and the ERR_STATUS and TAB_STATUS bits follow from
  the same answers.

Tests
-----

Each test runs on every build that can load its codes, with random backpressure
on the decoded stream unless it says otherwise.

==================== =================================================================== =============
Test                 Stimulus                                                            Covers
==================== =================================================================== =============
t_regs               reset values, every register read and written                       registers
t_regs_ro_wo         writes of read-only and reads of write-only registers               registers
t_clean              noiseless codewords of both reference codes                         smoke
t_random             random traffic on several slots, modes, limits and SNRs             model match
t_b2b                back-to-back jobs on different codes across a commit                corner case
t_sq_full            pushes to a full submission queue, retried                          R1
t_cq_full            completion queue left full while the output is held                 ordering
t_reject             invalid slot and mode 3 between valid jobs                          R1
t_commit_busy        commit while the old bank is bound, writes to the busy shadow       banks
t_tab_range          out-of-range table writes and the index increment past the end      table
t_commit_invalid     each commit validation rule, Nb = 2P - 1 included                   R4
t_commit_twice       second commit before the old bank drains                            banks
t_zero_llr           an all-zero-LLR frame                                               corner case
t_tied               LLR magnitudes from a small set, so minima tie inside a part        corner case
t_interleave         one frame ends at iteration 1 while its partner runs to the limit   R2, corner
t_out_stall          output held stalled for a whole frame                               corner case
t_reset_queued       reset with jobs queued                                              reset
t_reset_traffic      reset in mid-frame, the rest of the frame dropped as stray beats    reset
t_reset_first        every port in the first cycle after reset                           reset
t_et_shift           early termination and the LLR shift changed between pushes          R3
t_small_code         smallest legal code, Nb not divisible by P                          R4
t_z_codes            Z = 64 and Z = 73 at 80 lanes, column weight 4, Z = 80              R5
t_shortened          heavy shortening at low SNR, no shortened bit decided 1             R8
t_limits             limits 0, 1 and 31, ITER_LIMIT changed between pushes               R9
t_puncture           punctured lanes in every information column                         puncturing
t_short_long         short and long LLR frames                                           errors
t_full_mode          one code in both modes                                              R11, R12
t_throughput         cycles per frame at 8 fixed iterations, both codes and modes        targets, R6
t_activity           enables per frame with early termination against 8 iterations       targets
t_stats              statistics counters against the model's results                     statistics
==================== =================================================================== =============

Cover points
------------

=========================================== =================================================
Cover point                                 Bins
=========================================== =================================================
iterations reported                         1, 2 to 7, 8, 9 to 30, 31
pass                                        0 and 1, each with early termination on and off
mode                                        split and full, from the descriptor and the slot
code                                        every case, on every slot number
shortening and puncturing                   none, shortening only, puncturing only, both
frame length                                exact, short, long, a single beat
reject cause                                invalid slot, mode 3
table write result                          accepted, busy shadow, out of range
commit result                               accepted, refused, second commit while bound
completion bit                              set and clear, with the completion queue full
output backpressure                         none, random, stalled for a whole frame
reset                                       idle, with jobs queued, in mid-frame
=========================================== =================================================

Model self-test
---------------

``python3 dv/model/selftest.py`` checks the model without the testbench. A second
decoder in the same script, written edge by edge with plain loops from the
decoding rules, is compared with the vectorized decoder on noisy frames of the
s8, s4 and c1920 cases at ``P`` of 2 and 4, ``W`` of 4 to 6, both modes, two
values of ``k``, with and without early termination, with shortening and
puncturing, and with tied minima. Hard decisions, iterations and pass must agree,
and pass must equal the syndrome check of the delivered bits. The script also
checks the requantization against its formula for every input, the hex
conventions, the encoder and noiseless decoding of every case, the table and job
rules, and one end-to-end exchange with the server.

Split-Row mode treats a punctured bit, whose channel value is zero, as a
positive sign in the other partitions, which send their own larger minima back.
Punctured frames therefore decode far worse in split mode than in full min-sum
mode, and a noiseless punctured frame can fail in split mode at 2 or 4
partitions. The builder checks erasure recovery of punctured frames in full mode
only.

Accuracy
--------

``python3 dv/model/dj_accuracy.py`` (``make accuracy``, outside CI) measures the
fixed-point decoder against the floating-point decoder of the same mode on both
reference codes. Codewords are random and encoded by the model, BPSK maps bit 0
to +1, and the channel LLR ``2y/σ²`` is rounded in steps of 1/8 and saturated to
8 bits as the demodulator would send it. Decoding uses 4 partitions, 5-bit
messages and a limit of 8 iterations with early termination. The scale ``k`` is
swept from 1 to 8 for each mode and code, for the floating-point decoder and for
the fixed-point decoder at ``llr_shift`` 2 and 3, at an Eb/N0 where the best
``k`` gives a frame error rate near 1e-2. The Eb/N0 at a frame error rate of
1e-3 is interpolated on a log scale between the two sweep points that bracket it,
each point run to at least 30 frame errors or 60,000 frames. The run uses 6
worker processes.

=========== ====== ======= ======= ============ ============ ========
Code        Mode   k float k fixed float Eb/N0  fixed Eb/N0  Gap
=========== ====== ======= ======= ============ ============ ========
c2048       split  2       2       4.93 dB      4.89 dB      -0.04 dB
c2048       full   5       5       4.24 dB      4.28 dB      0.04 dB
c5256       split  2       2       5.48 dB      5.50 dB      0.02 dB
c5256       full   5       5       4.97 dB      5.03 dB      0.06 dB
=========== ====== ======= ======= ============ ============ ========

The fixed-point decoder is within 0.25 dB of the floating-point decoder in every
case, with ``llr_shift`` 2 (a message step of 0.5 in LLR units), which beat
``llr_shift`` 3 in every sweep. In split mode the best scale is ``k = 2`` on
both codes, far below the best full-mode scale of ``k = 5``, because a row
part's own minimum overstates the row's minimum. The code cases carry these
values as their defaults (``k_split`` 2, ``k_full`` 5, ``llr_shift`` 2), so a
testbench demodulator that reproduces this quantization sends ``2y/σ²`` in
steps of 1/8. The figures come from one run of 51 minutes on a shared machine
with other jobs running, above the 30 minutes planned for it.
