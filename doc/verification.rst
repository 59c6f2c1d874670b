Darjeeling-LDPC verification plan
=================================

The block is verified against one transaction-level reference model, written in
Python with NumPy from the interface specification alone. A SystemVerilog
testbench drives the ports with behavioral models (an AXI4-Lite host, an AWGN and
BPSK demodulator on fixed seeds, a framer sink with random backpressure, an
encoder source and an encoder sink) and asks the model, frame by frame and
codeword by codeword, what the block must deliver. The project's own codes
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
code table         8 slots of two banks, every region as written, a written flag per
                   parameter word, a valid bit and a reference count per bank, the active
                   bank number per slot
ITER_LIMIT         reset value 8, writes of 0 refused
job queue          jobs in push order, each bound at the push to its bank, limit, mode,
                   check node, early-termination and completion bits, or marked as a
                   reject job
output list        jobs whose frame has been seen, in push order, until the testbench
                   reports that they left the decoded stream
================== ==========================================================================

A frame is paired with the oldest job that has not yet had one. For a decodable
job the model requantizes the LLRs, inserts the shortened and punctured values,
decodes, and returns the status word and the information bits. A reject job's
frame is dropped and its result is the reject status with no data. The encoder of
the model works from the table contents (the circulant generator rotated per
lane, then the dense rows), not from the code builder, so a table image that is
loaded wrongly gives codewords that fail H·c = 0. An encoder codeword binds the
slot's active bank at its first input beat and frees it when the testbench
reports its last output beat, so a table write to a shadow bank that an encoder
codeword still holds is refused like one to a bank bound to a job.

The decoder follows the interface specification, section Decoding rules, step by
step. It is vectorized over frames, block rows and lanes. Its row-order arrays
group the block columns by partition (column ``j`` in partition ``j mod P`` at
column slot ``j div P``), so the split-mode minima are taken over exactly the
columns of one row part. A 5,256-bit frame at 8 iterations takes about 20 ms.
The same function runs with real-valued messages and ``S = k/8`` as the
floating-point decoder of the accuracy measurement, with the same partitioning
and schedule and without rounding or saturation. For a job on the approximate
check node the function forms each part's min2 from its min1 and the offset of
the job's mode, in fixed point only.

Points of the specification on which the model had to choose are listed below.
They are to be settled in the interface specification.

=============================================== ==============================================
Point                                           Model
=============================================== ==============================================
status of a reject job                          iterations, pass, short, long and flips all 0
generator region range                          row ``t`` below the lane count ``L``, words
                                                below 14
shift of ``Z`` or more and below ``L``          taken modulo ``Z``
encoder input bits past ``Kout`` in the last    ignored, like the lanes of the last LLR beat
beat
TUSER on later beats of an encoder input on a   ignored, the input is dropped up to TLAST
slot without a valid active bank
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
block column, the lanes as a hex value), the seed and the default slot fields,
the offsets ``d_split`` and ``d_full`` of the approximate check node among them.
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
``enc_start <slot>``                         ``ok`` when the first beat of an encoder codeword
                                             binds the slot's active bank, ``drop`` when the
                                             slot has no valid active bank
``enc_data <beats> <bits>``                  ``ecw <wrong> <t> <tx>``, the transmitted bits of
                                             the open codeword and its length flag
``enc_done``                                 ``ok``, the oldest encoder codeword has left the
                                             output and frees its bank
``quit``                                     none, the process exits with status 0
============================================ ==================================================

The overrides of ``image`` are ``k_split``, ``k_full``, ``mode``, ``llr_shift``,
``n_short``, ``q``, ``z``, ``nb``, ``mb``, ``nfix``, ``d_split``, ``d_full`` and
``approx`` (the default bit of index 4). They change the parameter words
only, and the shifts, generator and dense rows are written for the case as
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
* Encoder codewords leave in input order, and each equals the model's in its
  data, its TLAST position and its TUSER flag on every beat.
* Every encoder codeword satisfies H·c = 0 and carries its information bits. The
  check is computed in the testbench from the shift table it wrote, not from the
  generator. The full codeword is rebuilt from the output, with shortened bits
  zero and punctured bits taken from the input.
* While an encoder codeword is queued, in the input, in the encoder or on the
  output, the block is not idle. At every other idle cycle no clock-gate enable
  and no RAM enable fires.
* The first output beat of a job that found the block idle comes at most
  ``iters·(C + C' + 10) + 160`` cycles after the last beat of its LLR frame,
  with ``C'`` the longest pass of the later jobs whose frames end before that
  beat.
* Every job leaves the decoded stream within its watchdog bound, see
  `Progress watchdog`_.
* A decode result and the job's TUSER report pass exactly when the hard decisions
  written for the job satisfy H·c = 0, and the delivered information bits are
  those hard decisions, see `Hard-decision monitor`_.
* Every SLVERR of a table write, commit or ITER_LIMIT write equals the model's
  answer for the same access, and the ERR_STATUS and TAB_STATUS bits follow from
  the same answers.
* No ``u_min2_gate`` enable of dj_cnu fires while stage C carries an approximate
  pass (assertion ``min2_idle_in_approx``), and no min2 flop of dj_cnu changes
  at the end of such a cycle (assertion ``min2_held_in_approx``). A copy of
  dj_cnu whose min2 flops were clocked by the accumulator gate, planted outside
  the tree as a deliberate test bug, failed ``approx_interleave`` on p2 (seed 2)
  at this assertion. ``min2_idle_in_approx`` cannot see that fault, because the
  enable itself is unchanged.
* Every block-row copy of the stage X flag and offset in dj_part equals the
  stage X context (assertion ``x_copy_matches_context``), and the min1 operand
  of every offset adder of dj_cnu is zero while its row's flag copy is low
  (assertion ``offset_adder_idle_in_exact``). No automated check covers the
  keep attribute of the copies. A synthesis of dj_part at 4 lanes through flop
  mapping kept all 6 flag and 24 offset flops, and with the attribute on the
  variables instead of the processes it kept one flag and one 4-bit offset.

Hard-decision monitor
---------------------

A monitor bound into dj_out checks the pass rule on every decoded job without the
reference model. It watches three interfaces of dj_out at its ports: the
admissions from dj_sched, the hard-decision buffer writes of the partitions,
which it sees a cycle before the write stage of dj_out writes them, and the
decode results. A fault of the write stage that changes a delivered bit
therefore fails the comparison with the monitor's copy.

The monitor keeps its own copy of every hard-decision buffer. A write names the
buffer, the partition ``p`` and the column slot ``c``, and carries the hard
decisions of block column ``c·P + p`` in lane order, so lane ``l`` is codeword bit
``(c·P + p)·Z + l``. A later write of a column replaces an earlier one, so the
copy holds the last iteration when the result arrives. A column of the code that
has not been written since the buffer's previous result fails the test.

When a decode result arrives, the monitor takes the job admitted to the named
buffer and forms its codeword from the buffer, with shortened bits as 0 and lanes
at or above ``Z`` left out. It computes H·c from the shifts that the testbench
loaded into the job's code slot and bank. The result's pass bit must be 1 when
every check row is satisfied and 0 when any row is not. When the job leaves the
decoded stream, the same rule is applied to the pass bit in TUSER, and every
delivered information bit must equal the hard decision at its codeword position.
The completion entry is compared with TUSER by the scoreboard, so it is covered
as well. The counts of these checks are printed at the end of every test.

Progress watchdog
-----------------

Two checks in simulated cycles stop a hung design within a few thousand cycles,
well ahead of the global limit of 400,000 cycles (``+MAX_CYCLES``), which stays as
a backstop. Either prints ``TEST <name> FAIL watchdog: ...``.

The oldest job that has not left the decoded stream must deliver its last beat
within a bound counted from the latest of its frame's last LLR beat, the last
output beat of the job ahead of it and the end of the last reset. The bound is
``limit·(C + C_max + 10) + 160 + beats``, where ``C_max = ceil(72 / P)`` allows for a partner job of the largest
code and ``beats`` is the job's output beat count. Every cycle in which the
testbench holds the decoded stream's TREADY low, or in which the completion queue
is full and the job posts an entry, is added to the bound. A reject job gets 161
cycles.

While a pushed job has its frame sent or queued and has not left the decoded
stream, some transfer or decode result must happen at least every 4,000 cycles
(``+SILENT_LIMIT``). Transfers on the LLR, decoded and encoder streams, AXI4-Lite
AW, W and B transfers and decode results count. Host reads do not, because the
completion reader polls Q_STATUS while jobs run. Cycles in which the decoded
stream is held by the testbench, or in which the completion queue is full and
the oldest job posts an entry, are not counted.

Tests
-----

The decoded stream is always ready unless a test holds it. The tests random,
b2b, reject, out_stall_full, reset_out, et_shift, nfix_zero, slots_high,
et_limit, stats_sat, spec_llr, spec_tab_bits, spec_stream_len, tab_traffic_dec,
tab_banks, tab_landing, enc_shared_slot, soak, approx_interleave,
approx_offsets, approx_random, race_admit, race_intake and race_table apply
random backpressure to it for part or all of their traffic.

==================== =================================================================== =============
Test                 Stimulus                                                            Covers
==================== =================================================================== =============
regs                 reset values, every register read and written                       registers
regs_ro_wo           writes of read-only and reads of write-only registers               registers
clean                two noiseless 2,048-bit codewords with completion entries, one at   smoke
                     the default limit with early termination and one at limit 8 in
                     split mode
random               random traffic on several slots, modes, limits and SNRs             model match
b2b                  back-to-back jobs on two codes, one slot committed to a third code  corner case
                     while six jobs are bound to its old bank
sq_full              pushes to a full submission queue, retried                          R1
cq_full              completion queue left full while the output is held                 ordering
reject               invalid slot and mode 3 between valid jobs                          R1
commit_busy          commit while the old bank is bound, writes to the busy shadow       banks
tab_range            out-of-range table writes and the index increment past the end      table
commit_invalid       each commit validation rule, Nb = 2P - 1 included                   R4
commit_twice         second commit before the old bank drains                            banks
zero_llr             all-zero-LLR frames on plain, shortened and punctured codes         corner case
tied                 LLR magnitudes from a small set, so minima tie inside a part        corner case
interleave           one frame ends at iteration 1 while its partner runs to the limit   R2, corner
out_stall            output held stalled for a whole frame, then long random holds       corner case
out_stall_full       output held until every LLR and hard-decision buffer holds a frame  corner case
reset_queued         reset with jobs queued and a job held on the decoded stream         reset
reset_traffic        reset in mid-frame, the rest of the frame dropped as stray beats    reset
reset_first          every port in the first cycle after reset                           reset
reset_axi            write address, write data, write response and read data each cut    reset
                     by reset, then accesses in the first cycle after it
reset_llr            LLR beats held through reset and a table load, taken only after     reset
                     the first push
reset_out            reset with a job part-way out of the decoded stream                 reset
et_shift             early termination and the LLR shift changed between pushes          R3
small_code           smallest legal code, Nb not divisible by P                          R4
z_codes              Z = 64 and Z = 73 at 80 lanes, column weight 4, Z = 80              R5
shortened            heavy shortening at low SNR, no shortened bit decided 1             R8
limits               limits 0, 1 and 31, ITER_LIMIT changed between pushes               R9
puncture             punctured lanes in every information column                         puncturing
short_long           short and long LLR frames                                           errors
nfix_zero            codes with no listed positions, also shortened and punctured        corner case
slots_high           a code in each of the eight slots, jobs on slots 4 to 7 mixed with  table
                     slots 0 to 3, slot 5 committed to a new code while jobs are bound
et_limit             frames that the model passes at exactly iteration 8 with early      R3
                     termination, at limits 12 and 31 and at the default limit 8, and
                     one that it passes at iteration 7 at limit 12
full_mode            one code in both modes                                              R11, R12
throughput           cycles per 2,048-bit frame at 8 fixed iterations in split mode,     targets, R16
                     output always ready, at most 72 on builds of four partitions, with
                     the exact and with the approximate check node, the approximate
                     rate no worse than the exact one on every build
throughput_full      the same in full min-sum mode                                       targets, R6
throughput_long      cycles per 5,256-bit frame at 8 fixed iterations in split and in    targets
                     full min-sum mode, at most 160 on builds of four partitions,
                     skipped below 73 lanes, each with the exact and with the
                     approximate check node, the approximate rate no worse than the
                     exact one
activity             enables per frame with early termination against 8 iterations       targets
activity_approx      the same frames with the exact and the approximate check node at    targets, A2
                     8 fixed iterations in both modes, whose activity must differ by
                     exactly ``D`` (see the microarchitecture, section Approximate
                     second minimum), then with early termination, where both figures
                     are reported
approx_interleave    the two decoding slots on different check nodes and modes at once,  approximate
                     with early termination and a partner that ends at iteration 1,
                     then noisy pairs whose partner stops at limit 4 and must finish
                     first, each frame decoded again on the other check node and at
                     least 4 pairs per mode decoding differently, then a random mix
approx_offsets       offsets ``d = 0``, ``M``, ``M + 1`` (where the field holds it) and  A3
                     31 in each mode and a random round, each accepted by the commit
                     and needing a pair of the same frames on the two check nodes
                     that decodes differently. ``M + 1`` on one slot against 0 on
                     another. Check value 3 rejected in order among valid jobs. A
                     commit that changes the slot's default and offsets while jobs
                     on the old bank wait for their frames, with at least one such
                     frame sent after the commit
approx_ties          frames whose two smallest magnitudes of a row tie inside one        A4
                     partition, across partitions, or inside the partition that holds
                     the row minimum alone, in split and full min-sum mode, each with
                     a wrong sign so that iteration 2 runs, and pairs on the two check
                     nodes that must decode differently
approx_reset         reset with approximate jobs queued, then again with a long          reset
                     approximate job admitted and another queued behind it
approx_random        long random traffic with random check values                        model match
stats                statistics counters against the model's results                     statistics
enc_idle             encoder enables counted while encoding, none while idle             activity
enc_codes            two codewords on every project code that loads on the build and on  encoder
                     shortened and punctured versions, random input gaps and stalls
enc_loopback         encoder output through the demodulator into the decoder at 7 dB,    encoder
                     both reference codes, split and full min-sum mode
enc_backpressure     random output stalls, output held for several codewords, input gaps corner case
enc_b2b              codewords on two slots without a gap, one slot committed twice      banks
enc_commit           commit with a codeword in flight, writes to its bank until its      banks
                     last output beat
enc_r10              generator and dense-row writes to another slot's shadow while the   R10
                     encoder streams, each taken within its bound
enc_length           short, long and single-beat encoder input                           errors
enc_slot             encoder input on slots never loaded, with the interrupt             errors
enc_stray            stray beats while idle and between codewords                        errors
enc_reset            reset in mid-codeword, the rest dropped as stray beats              reset
enc_reset_first      an encoder beat held through reset                                  reset
enc_reset_out        reset with a codeword part-way out of the encoder output            reset
enc_throughput       cycles per codeword with the input always valid and the output      targets
                     always ready, both reference codes
enc_length_flag      inputs driven beat by beat with pauses. ERR_STATUS is read before   errors
                     and after the first extra beat of a long input, then cleared and
                     read again after its TLAST, and before and after the TLAST of short
                     and right-length inputs, also on a code that fills its last beat
                     and on a single-beat code. Long inputs of 64, 65, 130 and 200
                     beats, each followed at once by a right-length codeword. Inputs
                     of 1 and 150 beats on a slot whose only commit was refused and on
                     a slot never committed leave bit 7 clear
enc_list_ends        codes built by the testbench with ``|F| = 0`` (``Mb = 1``, up to    encoder
                     ``Nb = 72`` at ``Z = L``) and ``|F| = 8`` (``Mb = 2``, the list in
                     shuffled order over both parity columns), then the same shapes at
                     ``Z = L - 8`` with random data in every table location that the
                     code does not use, parameter words 4 to 7 left zero. The
                     unpunctured codewords are decoded noiseless in both modes
enc_short_punct      the largest ``n_short`` at ``q = 0`` and at ``q = Z - 1``,          puncturing
                     ``q = Z - 1`` alone, ``n_short`` ending on a column boundary and,
                     where the 5,256-bit code loads, with bit 12 set, then the first
                     refused ``n_short`` and ``q``
enc_shared_slot      codewords and jobs on one slot at once. A commit to a code of       banks
                     another generator and length in the middle of an input, then the
                     old bank held by the encoder alone and by the decoder alone, with
                     a shadow write and a TAB_STATUS read one output beat before the
                     end, after it and between jobs. Encoder output decoded on the same
                     slot while the encoder streams
enc_stall_beats      output held at each beat position of a codeword, once for 3,000     corner case
                     cycles with four more codewords offered, then released one beat at
                     a time. A reset with the output held part-way and the input
                     blocked, then codes of another shape
stats_sat            counters written near all ones in the flops, in a state traffic     statistics
                     can reach, then frames, fails, rejects, flips and the bin of
                     iteration 3 driven past the top, then the clear control
r13                  a frame that never converges at limit 31 ahead of 12                R13
                     one-iteration frames, three times, output always ready, against
                     the head frame alone and the 12 frames alone
tab_traffic_enc      every word of another code written in random order, back to back,   table, R10
                     into the shadow of the slot the encoder streams on, then six
                     commits alternating the two codes, with spoiled words written
                     again under an output stall, while idle and while streaming. Each
                     last word (generator, dense-row or parameter) and its commit go at
                     the shortest spacing, and the next codeword is offered right after
                     the commit. Every generator and dense-row write made while
                     codewords stream is checked against the code-table write wait
tab_traffic_dec      shifts and parameters of another code written in random order,      table
                     back to back, into the shadow of the slot that decodes noiseless
                     and noisy frames, then six commits alternating the two codes, with
                     spoiled shifts or a spoiled parameter written again. Each last
                     word, its commit and the next push go at the shortest spacing
tab_commit_bind      commits of one slot alternating two codes, each behind a spoiled    banks
                     generator or shift word written again, two with an encoder start
                     beat and two with a push for each delay. The delay counts from the
                     cycle in which the commit's AW and W are offered and runs from 0
                     to at least 9, until the latest start beat or push comes two cycles
                     after the commit's response. The cycle in which BVALID is first
                     high is taken from the port, the model takes the commit in that
                     cycle, and each codeword and job is checked against it. Every
                     start beat offset from the commit's acceptance to two cycles after
                     its response must be reached. The block takes no push before the
                     commit's response has been transferred, so pushes are checked only
                     from the cycle after it
tab_written          both banks of every slot loaded, then a reset. Each of parameter    table
                     words 0 to 3 left out on its own slot, in both banks, with the
                     other three slots written before any commit. The last list word
                     left out and then written. Indices 4 to 7 and a position past
                     ``|F|`` left out, and ``|F| = 0``. A commit right after the reset
                     and after words 0 to 7 alone. After a second reset each left-out
                     word written only at index 16 above it, at index 4080 above it and
                     in a region from 4 to 7, and the last list word written only while
                     its bank was busy. Every commit is checked for its response,
                     ERR_STATUS and all of TAB_STATUS, a refused commit on a slot
                     without a valid bank is followed by a reject job, and every slot
                     that commits decodes a noiseless and a noisy frame
tab_banks            sixteen codes of differing shape and parameters, two in each slot,  banks
                     loaded back to back with the parameter words last, then new
                     parameters in every bank. A code that repeats a case has its
                     information columns rotated, so no two banks share an H. Every
                     commit is followed by a noisy frame on its slot, and some by a
                     noiseless frame or an encoder codeword. Commits come right after
                     the slot's last parameter word or right after words 0 to 2 written
                     to another slot. In the first round that other shadow then lacks
                     word 3, and where the commit must be refused it is complete. Each
                     second bank first leaves out one word that the commit uses, a
                     parameter word or a list word, and that commit is refused. On the
                     even slots the word after the missing one goes to the old bank
                     right behind the accepted commit, while a held job is bound to it,
                     and is refused. Two more commits then decode on that bank
                     unchanged. On the same slots the word behind the commit of new
                     parameters goes to the new shadow, which is free, and the later
                     commit of that bank depends on it. TAB_STATUS and ERR_STATUS are
                     read after every burst
tab_landing          parameter words of 24 codes in the eight slots, each written right  table
                     ahead of a commit of its own slot at the shortest spacing. A valid
                     word that replaces an invalid one must let the commit pass, and an
                     invalid word that replaces a valid one in an otherwise complete
                     bank must refuse it. In the first two loads of every slot, a word
                     at the same index goes to the next slot's shadow between one such
                     word and its commit, invalid ahead of a commit that must pass and
                     valid ahead of one that must be refused. Every accepted commit is
                     followed by a noisy frame on its slot, some by a noiseless frame or
                     an encoder codeword, and TAB_STATUS and ERR_STATUS are read after
                     every burst
edge_sq              32 pushes at the shortest spacing, Q_STATUS and STATUS read in the  queues
                     cycle after a response. The push after the one that fills the
                     queue, offered right after its response or right after a count
                     read, gets SLVERR, and ERR_STATUS bit 0 and irq are read at once. A
                     reject push and its error bit at the next read
edge_cq              a one-beat job with a completion entry released on a chosen cycle,  ordering
                     then Q_STATUS, CQ_HEAD0, IRQ_STATUS or CQ_POP three cycles after
                     its last beat.
                     Pops from two cycles before to two after a post with one entry and
                     with 31 entries queued. With 32 entries the next job stays off the
                     stream until a pop
edge_err             encoder and LLR stray beats from four cycles before to four after   errors
                     an ERR_STATUS clear is accepted, the bit read once the event has
                     landed. A beat from the clear's response on must survive, and for
                     each source the bit switches from cleared to kept at one offset.
                     irq is compared with every read
edge_bank            a job on the shadow bank released on a chosen cycle, with a         banks
                     TAB_STATUS read one, two and three cycles after its last beat, a
                     TAB_DATA write to that bank one cycle before it, in its cycle and
                     one and two cycles after it, or a second commit
                     answered from two cycles before to three after it, then the busy
                     bit and a write of the other bank
edge_stats           statistics read right after a job's completion entry is seen,       statistics
                     register reads back to back and with gaps, ITER_LIMIT written and
                     read in the same cycle and one cycle apart, a statistics clear with
                     a read in the same cycle and the next
spec_regs            writes with every strobe pattern, accesses to unaligned addresses,  registers
                     ITER_LIMIT written with high bits set, CTRL with bit 0 clear,
                     CQ_POP with data
spec_irq             each ERR_STATUS bit raised by its own event and enabled alone, then errors
                     cleared one at a time in random order with irq and IRQ_STATUS read
                     after each clear, and the completion bit against ERR_STATUS writes
spec_reset           reset after traffic with entries queued and errors, enables, limit  reset
                     and TAB_ADDR set, irq at the assertion, every register after it,
                     pushes on slots loaded before it, a first TAB_DATA write without
                     TAB_ADDR
spec_llr             LLR frames and a stray beat offered before their push, frames with  corner case, A3
                     TUSER high on every beat, descriptors with every value of bits
                     13:12, which are honoured, and with bits 15:14 set, which are
                     ignored
spec_tab_bits        parameter and shift words with their unused bits set, index 4 with  table, A3
                     its fields honoured and its other bits set, random words at
                     indices 5 to 7, then jobs and encoder codewords on them, and shift
                     writes of L, 127 and L - 1
spec_axi_order       40 writes back to back with the write response held 0 to 7 cycles   registers
                     and W up to 3 cycles after AW
soak                 decoder jobs on five slots in both modes with random limits and     soak
                     early termination, reject jobs, short and long frames, and encoder
                     codewords on two other slots, wrong-length, stray and slot 7
                     codewords among them, all at once for 50,000 to 90,000 cycles with
                     random gaps and backpressure on both output streams. Meanwhile new
                     codes and parameters are loaded into free shadows and committed,
                     at times behind a parameter that validation refuses, slots are
                     committed again while bound, some twice before the old bank
                     drains, and words of busy shadows, out-of-range words and
                     ITER_LIMIT values (0 included) are written. Every table write and
                     commit is answered as the model decides at the cycle the
                     specification names, each generator and dense-row write is held
                     to the code-table write wait, and random reads of STATUS,
                     Q_STATUS, ERR_STATUS, IRQ_STATUS, TAB_STATUS and the counters are
                     checked against bounds from the transfers seen before them
spec_axi_map         every word address read after traffic, then each unmapped address   registers
                     and each read-only register written, with counters, completion
                     entries, errors and enables away from their reset values, and a
                     read of IRQ_EN, TAB_ADDR or ERR_STATUS offered one cycle before its
                     write, in the same cycle and up to two cycles after it. Then a code
                     image, commits, pushes, ERR_STATUS clears, completion pops and
                     refused ITER_LIMIT writes, each with partial or no strobes
spec_axi_hold        reads of counts and counters with the read response held up to 400  registers
                     cycles while jobs leave, write responses of pushes, a refused push
                     and a pop held up to 300 cycles, and pushes, TAB_DATA writes,
                     pops and an ERR_STATUS clear with AW and W up to 200 cycles apart
spec_stream_len      reject jobs with LLR frames from one beat to 302 beats, long frames  errors
                     with TUSER on their extra beats, one of them 130 beats too long,
                     stray beats with only a reject job queued, a frame start or a stray
                     beat held for 300 cycles right behind the frame of the last queued
                     job, and codes whose Kout is 128k - 1, 128k or 128k + 1 and whose
                     T is 64k or 64k + 1, each with frames that are exact, one beat
                     short and one beat long
spec_stream_cq       decoded and reject jobs without a completion entry behind a full    ordering
                     completion queue, then a job and a reject job with entries, each
                     waiting for a pop of its own
spec_iter_edges      ITER_LIMIT at 1 and 31 for descriptors with limit 0, ITER_LIMIT     R9
                     written right before and right after a push, descriptor limits 1
                     and 31, early termination at iteration 1
spec_stats_clear     a statistics clear accepted from 4 cycles before to 14 cycles after statistics
                     the last beat of a job, with an earlier job counted. Every counter
                     reads zero or the job alone, all alike, and the clear removes the
                     job from one offset on
race_admit           jobs that end right after admission (noiseless frames stopping at   ordering
                     iteration 1, limit 1 and reject jobs) mixed with jobs of limit 16
                     to 31 at 0 to 1.5 dB. First in eight groups that find the block
                     idle, each first job held to the latency bound, then 48 jobs under
                     decoded-stream backpressure with random completion entries and
                     pops, then a full completion queue that holds the next job needing
                     an entry for 2,500 cycles while eight jobs are admitted behind it.
                     At least 20 one-iteration, 8 long and 10 reject jobs, and twice a
                     one-iteration job decoded ahead of the long job pushed before it
race_intake          every project code that loads on the build and two shortened and    targets
                     punctured versions, in batches pushed ahead of their frames. Frames
                     back to back or with random TVALID gaps, short and long frames, and
                     one to three stray beats between frames, with and without
                     decoded-stream backpressure. Intake of a 2,048-bit and a 5,256-bit
                     frame with the source always valid and the decoder idle, from the
                     first beat's transfer to the last, must stay below ``ceil(Nb /
                     P)·8`` cycles
race_table           jobs on two slots and codewords on two slots, one slot shared, with banks, table
                     random backpressure on both outputs, while every word that the next
                     code reads goes into the shared slot's shadow. Each write is
                     answered as the model decides at its AW and W and is retried while
                     the shadow is busy, and generator and dense-row writes are held to
                     the code-table write wait. Six commits rotate three codes, each
                     right after its last word (parameter word 0 or a shift), with a
                     push offered in the cycle of the commit's response and a start beat
                     offered in the cycle before it, in it or after it. Commits come
                     between jobs, with jobs on the old bank, or right before a second
                     commit. Each start beat and push is checked for the bank that the
                     response cycle gives it, and TAB_STATUS after each commit
==================== =================================================================== =============

The corner cases of the requirements map to tests as follows. Each runs on the
shipped build and on p2.

=============================================== ==================== =====================================================
Corner case                                     Test                 Asserted beyond the model match
=============================================== ==================== =====================================================
all-zero-LLR frame                              zero_llr             pass, zero data and no flips, one iteration with
                                                                     early termination
tied minima inside one partition                tied                 every frame has row parts whose smallest input
                                                                     magnitude is held by two or more edges
back-to-back jobs on different codes across a   b2b                  the shadow reads busy after the commit, and slot 0
commit                                                               decodes at least three jobs of each code
one interleaved frame ending at iteration 1     interleave           20 and 1 iterations, and the short frame's decode
while its partner runs to the limit                                  result comes first
output held stalled for a whole frame           out_stall,           TREADY low for 1,000 cycles with TVALID high while
                                                out_stall_full       frames decode behind it, and with every buffer in
                                                                     use the LLR stream stops after exactly 7 frames
reset asserted with jobs queued                 reset_queued         at least two descriptors queued and a job held on
                                                                     the stream at reset, nothing out after it
=============================================== ==================== =====================================================

Builds and seeds
----------------

The datapath tests are random, tied, interleave, full_mode, zero_llr, shortened,
puncture, et_shift, limits, small_code, z_codes, b2b, out_stall, out_stall_full
and reset_queued. A run passes only when its log holds the test's pass line and
the simulator exits with status 0, so a pass line from a run that then stops on
an error or an assertion counts as a failure. A run is stopped after 900 s of
wall time and then fails. CI runs the tests below. ``make test-matrix``, outside CI,
runs every test on every build with seeds 1 to 3. A test whose check cannot
run on a build ends with the verdict SKIP and its reason (throughput_long on a
build of fewer than 73 lanes), which the matrix counts apart from passes and
which fails CI. The throughput tests check their limits only at 4 partitions
and report the measured figure on the other builds. The test builds p2, m4 and
m6 have 2 partitions of 80 lanes and z64 has 4 partitions of 64 lanes (interface
specification, section Build parameters), so only the shipped build has 4
partitions of 80 lanes.

===== ==== ==========================================================================
Build Seed Tests in CI
===== ==== ==========================================================================
ship  1    every test but the ones that run on p2 only: soak, spec_axi_map,
           spec_axi_hold, spec_stream_len, spec_stream_cq, spec_iter_edges,
           spec_stats_clear, enc_length_flag, enc_list_ends, enc_short_punct,
           enc_shared_slot and enc_stall_beats
p2    2    the datapath tests, regs, clean, nfix_zero, enc_codes, enc_length,
           tab_written, tab_banks, tab_landing, approx_interleave, approx_offsets,
           approx_ties, approx_reset, approx_random, race_admit, race_intake,
           race_table and the tests that run on p2 only
z64   3    regs, clean, random, full_mode, puncture, small_code, out_stall, enc_codes,
           enc_length, approx_interleave, approx_random and activity_approx
m4    3    regs, clean, tied, zero_llr, et_shift, z_codes, out_stall_full, enc_codes,
           approx_ties, approx_offsets and activity_approx
m6    3    regs, clean, interleave, shortened, limits, b2b, reset_queued, enc_codes,
           approx_ties, approx_offsets and activity_approx
===== ==== ==========================================================================

The tests that run in CI on p2 only were also run once on the shipped build
with seed 1, outside CI, on the testbench binary of a CI run (``dv/tb/run.sh``
with build ship, the same runs ``make test-matrix`` makes for these tests with
seed 1). All twelve passed: soak, spec_axi_map, spec_axi_hold, spec_stream_len,
spec_stream_cq, spec_iter_edges, spec_stats_clear, enc_length_flag,
enc_list_ends, enc_short_punct, enc_shared_slot and enc_stall_beats. That binary
was built from an earlier RTL, before the hard-decision write stage of dj_out
and the registered dense-row read request of dj_enc_core. Seeds 2 and 3 of these
tests on the shipped build have not run.

A test in the known-failing list of the testbench makefile runs and
is reported with the verdict KNOWN-FAIL in place of FAIL, so it does not fail CI,
and the coverage runs leave it out. It stays in the list, with its reason, until
it passes.

Coverage
--------

``make coverage`` builds the shipped configuration a second time with Verilator
line coverage, which counts every statement block and both arms of every ``if``,
``case`` item and conditional operator, and with user coverage for cover
properties. Sources and flags are those of the testbench build, with the cover
points of ``dv/coverage/dj_tb_cover.sv`` bound into the design in this build
only. Every test of the shipped build in the CI list runs on it with seed 1 and
writes its own data file, and ``verilator_coverage`` merges the files. Toggle
coverage is not collected.

Only the files in ``rtl/`` count. A point is a statement block or a branch arm
of the source, and it is covered when any instance of its module reached it.
The target passes when at least 90 % of the line and branch points together are
covered after exclusions, and every cover point was hit at least once. A failed
test, a missing data file or a data line that cannot be read fails the target.
The report gives the figures per file, the missed cover points and the 20
largest uncovered regions, and lists every uncovered point in ``holes.txt`` in
the build folder.

=========================================== ==============================================
Setting                                     Reason
=========================================== ==============================================
no coverage in ``dv/tb`` and ``dv/formal``  testbench code does not count, and its points
                                            would slow every test
``split_var`` on the stage arrays of        with line coverage Verilator sees each array
dj_shift                                    as one combinational loop (UNOPTFLAT) and
                                            stops
=========================================== ==============================================

Exclusions
~~~~~~~~~~

Exclusions are listed in ``dv/coverage/exclusions.txt``, one to a line, as a file
pattern, a pattern for the first and for the last source line, and a reason.
The patterns match source text rather than line numbers, and an entry that
matches no code fails the target. Only code that cannot be reached in the
shipped build, or that only assertions use, is excluded.

================ ============================================= ============================================
File             Code                                          Reason
================ ============================================= ============================================
every RTL file   each ``ifndef SYNTHESIS`` block               simulation-only: the assertions and their
                                                               helper logic, and the random power-up
                                                               contents of the RAM models
dj_sched         ``default`` arm of the slot state case        the slot state has four encodings, each a
                                                               case item of its own
dj_llrin         ``default`` arm of the TREADY case            the stream state is only loaded with its
                                                               three named states
dj_enc_in        ``default`` arms of the TREADY and state      the state is only loaded with its three
                 cases                                         named states
dj_synd          lane guard of the group popcount              80 lanes fill five groups of 16 exactly, so
                                                               the guard is always true
dj_out,          ``default`` arm of the walk state case        the walk state has four encodings, each a
dj_enc_out                                                     case item of its own
================ ============================================= ============================================

Verilator 5.052 never counts a branch arm that ends in ``return``, because the
count is placed after the return. Such arms are reached but stay in the figure
as uncovered points. They are the two saturating returns of the requantization
in dj_llrin and the early return of the TREADY function in dj_enc_in.

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements in modules bound into
dj_ldpc, dj_sched, dj_codetab and dj_cnu. Decode results and admissions count
decodable jobs only, and a reset counts only after the block has once left
reset.

================================================= ========================================================
Cover point                                       Hit when
================================================= ========================================================
iters_1, iters_2_to_7, iters_8                    a decoded job leaves the output with 1, 2 to 7 or 8
                                                  iterations
iters_9_to_30, iters_31                           a decoded job leaves the output with 9 to 30 or 31
                                                  iterations
pass_with_et, pass_without_et                     a decode ends with pass 1, with early termination on or
                                                  off
fail_with_et, fail_without_et                     a decode ends with pass 0, with early termination on or
                                                  off
early_stop_at_1 to early_stop_at_8                early termination stops a decode at that iteration
partner_ends_first_iteration                      a decode runs to its limit (above 1) while the job in
                                                  the other decoding slot ends at iteration 1
mode_split_by_descriptor, mode_full_by_descriptor a decodable push names split or full mode
mode_split_by_slot, mode_full_by_slot             a decodable push takes the default mode of its slot,
                                                  split or full
case_c2048, case_c1920, case_w4, case_s8          a job is admitted on a code with the Z, Nb and Mb of
                                                  that case
case_c5256, case_z80                              the same (case s4 needs 2 partitions, so it has no point)
decoded_on_slot_0 to decoded_on_slot_7            a job is admitted on that code slot
plain_frame, shortened_frame                      a job is admitted on a code with neither shortening nor
                                                  puncturing, or with shortening only
punctured_frame, shortened_and_punctured_frame    a job is admitted on a code with puncturing only, or
                                                  with both
frame_exact, frame_short, frame_long              a job is admitted with an LLR frame of the exact length,
                                                  a short one or a long one
frame_single_beat                                 an LLR frame of one beat is taken
all_zero_llr_frame                                an LLR frame is taken whose beats all carry zero data
reject_invalid_slot, reject_mode_3                a push names a slot without a valid active bank, or mode
                                                  3 on a valid slot
push_to_full_queue                                a push is refused because the submission queue is full
table_write_accepted                              a TAB_DATA write is stored
table_write_busy_shadow, table_write_out_of_range a TAB_DATA write is refused for a busy shadow, or as out
                                                  of range
commit_accepted, commit_refused                   a commit passes or fails validation
commit_with_frame_in_flight                       a commit passes while the old active bank is bound to a
                                                  job or an encoder codeword
second_commit_while_bound                         a commit passes while its shadow is still bound, so the
                                                  old bank becomes active again
completion_set, completion_clear                  a job with the completion bit set or clear leaves the
                                                  output
completion_queue_full                             the completion queue is full while the oldest job on the
                                                  output has the completion bit set
output_no_stall, output_stalled                   a job leaves the output without a stall cycle, or after
                                                  at least one
output_stalled_whole_frame                        a job is admitted and decoded within one unbroken stall
                                                  of the output
output_stalled_buffers_full                       with the output stalled, every hard-decision buffer is
                                                  busy, no LLR buffer is free and the LLR stream is held
reset_idle, reset_jobs_queued, reset_mid_frame    reset is asserted while the block is idle, with
                                                  descriptors in the submission queue, or inside an LLR
                                                  frame
tied_minima_in_row_part                           an exact pass ends with a row part whose min1 equals
                                                  min2, below the largest magnitude
encoder_output_stalled                            the encoder output is stalled
encoder_stall_reaches_input                       the encoder output has been stalled for 64 cycles and
                                                  the encoder input is held
================================================= ========================================================

Mutation testing
----------------

The test set is checked against deliberate one-line faults in the RTL, kept in
``dv/mutants/mutants.tsv`` as old text, new text and the test that must fail.
``dv/mutants/draw.sh`` draws the lines with ``shuf`` on a fixed random source,
half in control units and half in datapath units, from the candidate lines that
``dv/mutants/candidates.py`` lists, and each line takes the first operator of a
fixed list that applies to it. The control units are dj_regs, dj_jobq, dj_codetab,
dj_codetab_ram, dj_stats, dj_sched, dj_out, dj_fifo and dj_enc_in, and every other
unit counts as datapath. The table is committed before any run. A later draw only adds rows,
and a row leaves the table only when its line is gone or the fault does not
build. A test column may be changed to a test that is meant to catch the fault.

Faults are applied to copies of the tree and never to ``rtl/``. The runner
(``make mutants`` for every row, ``make mutants-ci`` for the units listed in
``dv/mutants/ci_units.txt``) takes one snapshot of the tree and makes a schema
copy of it, in which each row that can be switched at run time is rewritten as
a choice between its new and its old text. The choice reads a package variable
that is set once from the plusarg ``+MUTANT=<id>`` and exists only in that copy,
so one build serves every row. A statement wrapped over several lines is joined
onto its first line first.

====================== ==========================================================
Line                   Schema form
====================== ==========================================================
procedural statement   ``begin if (sel) <new> else <old> end``
continuous assignment  ``assign <lhs> = sel ? (<new value>) : (<old value>);``
``if`` condition        ``if (sel ? |(<new>) : |(<old>))``
====================== ==========================================================

The reduction in the ``if`` form keeps each condition self-determined, as in the
original line. A continuous assignment whose fault drops a ``!`` is not
rewritten, because the wider operand would change the context width of the other
branch. Such a row, a row on a declaration or a labelled generate condition, a
row that shares its statement with another row, and a row whose schema line
breaks the build each get a copy of their own, which is built separately.

The Verilator flags and file lists are read from the snapshot's testbench
makefile, with warnings made non-fatal because a fault may well trip lint.
Every selected test also runs on the schema build with no row selected, which is
the unmutated design, in the same pool as the faults. A row is judged only when
its test passes there.

================== ================================================================
Verdict            Meaning
================== ================================================================
KILLED             the test fails with the fault, by a check, an assertion or a
                   testbench watchdog in simulated cycles
SURVIVED           the test passes, and the run fails
KNOWN-SURVIVED     the test passes and the row is listed in
                   ``dv/mutants/known_survivors.txt``, whose reason the line repeats
WAIVED             the test passes and the waiver column gives a reason (two rows at
                   most, and a third waived row fails the run)
TIMEOUT            the wall-clock limit of 900 s per test ran out, which is no kill and
                   fails the run
KNOWN-TIMEOUT      the wall-clock limit ran out and the row is listed in
                   ``dv/mutants/known_survivors.txt``, whose reason the line repeats
NOBUILD            the copy of its own did not build, which is no kill
GONE               the line is no longer in the file
FAIL               the test fails on the unmutated design, and the run fails
KNOWN-FAIL         the test fails on the unmutated design and is in the testbench's
                   known-failing list, so the row waits for that test to be fixed
================== ================================================================

Results
~~~~~~~

The table holds 41 rows in 13 units, 23 of them in control units and 18 in
datapath units. Every unit of the table is listed in ``dv/mutants/ci_units.txt``,
so ``make mutants-ci`` runs the whole table from one schema build of the shipped
testbench. A row is killed only when its test fails with the fault at the seed
of the row and passes at that seed without it. A stop by the progress watchdog
is a kill, because the watchdog counts simulated cycles, but a run past the
wall-clock limit or a copy that does not build is not. Where the first test of a
row missed the fault, the row names a test that catches it, for example
``out_stall_full`` for M22 and ``shortened`` for M17.

Each run ends with one line that counts the rows of every verdict, known
survivors and known time-outs apart from the others. The README, section
Measured results, gives the check totals of the latest CI run, in which every
killed row is a passed check and every surviving row a failed one. A known
survivor or known time-out is neither, so it is reported without failing the
run, and it is never counted as a kill.

Release 1.1 adds four rows drawn by ``dv/mutants/draw.sh`` from the lines that
the approximate second minimum changed (``DRAW_SINCE`` set to the release 1.0
commit), two in control units and two in datapath units: M37 on the write of
index 4 in dj_codetab, M38 on the check-node selection in dj_jobq, M39 on the
min2 enable in dj_cnu and M40 on the min1 compare of the dj_cnu accumulators.
All four name ``approx_interleave`` and all four are killed by it on the
shipped build: M37 and M40 by a frame that differs from the model, M38 by
assertion ``jobq_job_in_place`` and M39 by assertion ``min2_idle_in_approx``.

The approximate check node makes the strict compare of min1 in the dj_cnu
accumulators observable on ties (design review, finding A4). M40, the only
row of the table on a compare line of dj_cnu, turns that compare into
less-or-equal. By reasoning it is equivalent in exact passes, where a tie gives
min1 and min2 the same magnitude whichever index is kept, and visible in
approximate passes, where the lane at the kept index receives
``min(min1 + d, M)``. The
random LLRs of ``approx_interleave`` tie often enough at 5 bits to kill it;
``approx_ties`` was not run against it.

When the code-table request was registered, M02 followed its line from the
default of ``tab_req_ready_o`` to the default of ``req_answer``, which loads the
ready flop. It was run on its own on the p2 build, with seeds 1 and 2, both in a
copy of its own and in the schema form behind ``+MUTANT=M02``. The test passes
on the same builds without the fault.

===== ============ =============== ================ ===============================================
Row   Unit         Test            Verdict          Result
===== ============ =============== ================ ===============================================
M02   dj_codetab   tab_range       KILLED           p2 build: the ready flop rises without a
                                                    request and assertion ``answered_once`` fails
                                                    at 75 ns. With assertion stops ignored
                                                    (``+verilator+error+limit``), the test fails
                                                    its own check, because a table write that
                                                    must be refused is answered with RESP_OKAY
M36   dj_enc_in    enc_length      WAIVED           a committed code has Z at most L, so a column
                                                    needs at most L bits and both arms of the
                                                    ready compare agree
===== ============ =============== ================ ===============================================

Rows M12, M16, M31, M32 and M33 left the table because their lines are gone: the
code table's commit check was given a register stage of its own, the intake's
frame register became a queue, the encoder intake's ready logic was
registered, and the encoder's generator register moved into the RAM wrapper
when every macro output was given a flop of its own. M35 and M36 were drawn afterwards for dj_enc_in and run on their
own: M35 was killed by ``enc_length``, and M36 survived. An eqy proof of M36
failed only because it leaves the column width free, and its counterexample
needs a width of 200 bits, which no accepted code has, so the row is waived.
Row M34 moved with its line into dj_beat_pack, which dj_out and dj_enc_out
share, so the fault now reaches both output streams.

Rows M41 to M44 were drawn from the lines changed by the admission capture
register of dj_out, the split of the code table and the gearbox stage of
dj_llrin, and rows M45 and M46 from the lines of the hard-decision write stage
of dj_out and the registered dense-row read request of dj_enc_core. dj_codetab_ram
counts as a control unit, like dj_codetab it was split from, so M03, M43 and M44
are control rows. M41 to M44 were in the table for the CI run that the README
gives under Measured results, and M45 and M46 were drawn after it, so no verdict
of theirs is recorded. That CI run, and every verdict given in this section,
predates the hard-decision write stage of dj_out and the registered dense-row
read request of dj_enc_core.

===== ============== =================================================== ===========
Row   Unit           Fault                                               Test
===== ============== =================================================== ===========
M41   dj_out         admission taken on valid or ready                   clean
M42   dj_codetab     RAM write port valid only for a shift write that is clean
                     also an offer
M43   dj_codetab_ram a shift write enables its row in every partition    clean
                     but its own
M44   dj_codetab_ram shift read address subtracts the column slot        clean
M45   dj_out         write enables of the write stage cleared in every   clean
                     cycle while the unit runs
M46   dj_enc_core    dense-row read request raised only while no row is  enc_codes
                     pending
===== ============== =================================================== ===========

Run time
~~~~~~~~

One schema build replaces a build per row, and the test runs are short, because
the progress watchdog stops a row that hangs the design within seconds. Most of
the mutant stage is the schema build, and the README, section Measured results,
gives the time of the stage in the latest CI run. Hierarchical
verilation of dj_part was not adopted, because the four partitions differ in
their ``PART`` parameter, so each is converted and compiled as a block of its
own. The compiler cache stays on for copies of their own, but it cannot help the
single schema build of a fresh tree, and its effect was not measured.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

No row is proved equivalent, so the tree keeps no equivalence proof and the
runner has no verdict for one. A row whose waiver cites a proof is reported as
WAIVED. M02 was
proved equivalent with eqy while it changed the default of ``tab_req_ready_o``,
because dj_regs reads that port only while its request is valid. Since the
answers of the code table leave flops, the same fault raises the ready flop
in idle cycles, and a request can then be answered before dj_codetab has
decided it.

M17 (the intake gearbox append select) is not equivalent. An append that finds
entries left over from the previous beat clears them, so a column word that
spans two beats loses the older beat's LLRs. Its first test, ``clean``, uses a
code whose columns are exactly one beat, so the row now names ``shortened``, and
its proof was removed.

A proof of M32 (an encoder intake compare, ``>`` against ``>=`` where both arms
are equal at equality) passed with 77 partitions in 64 s, but its line has since
left the design, so the row and its proof were removed.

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

For the approximate check node the script compares the row state of the
vectorized decoder with that of the edge-by-edge decoder on hand-written rows
and 300 random rows of small magnitudes, at ``W`` of 4 to 6 and offsets from 0
to 31, with ties inside one partition and across partitions, in both modes. It
decodes noisy frames of small LLR magnitude, where minima tie in many row parts,
on the s8, s4 and c1920 cases with offsets 0, 2, ``M`` and ``M + 9`` in both
modes, and compares them in the same way. Through the model's block it commits
a table with ``d_full`` above ``M``, pushes jobs with every check value in both
modes and checks that the fourth value gives reject jobs in push order, and that
the slot's default is exact once the default bit is clear.

Split-Row mode treats a punctured bit, whose channel value is zero, as a
positive sign in the other partitions, which send their own larger minima back.
Punctured frames therefore decode far worse in split mode than in full min-sum
mode, and a noiseless punctured frame can fail in split mode at 2 or 4
partitions. The builder checks erasure recovery of punctured frames in full mode
only.

Rotate network
--------------

``make test-shift`` (``dv/unit/shift/run.sh``) checks ``dj_shift`` on its own
against a reference rotate in the testbench, at 80 and 64 lanes with lanes of 5
and 6 bits, four instances in one Verilator model. Each instance rotates every
circulant size from 2 to its lane count by every shift, then every size with
all input lanes set, and then 2,000 random operands back to back. Every result
must equal the reference, with the lanes at or above ``Z`` clear. Idle cycles
with the enable low and random inputs are mixed in, and the output must hold
its value through them. A watchdog of 100,000 cycles and a verdict module,
shared with the RAM wrapper test, print ``TEST shift PASS`` or ``FAIL``, and a
build failure or a run without that line fails the target. A mutation row may
name this testbench as its test (``shift``).

RAM wrappers
------------

Every RTL simulation of the block takes the flop model of ``dj_ram_1r1w`` and
``dj_ram_1rw``, so the macro branch is checked on its own by ``make test-ram``
(``dv/unit/ram/run.sh``). The define ``DJ_RAM_MACRO_SIM`` selects the macro
branch outside synthesis, and the SRAM models of the installed PDK
(``$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/verilog``, read with ``FUNCTIONAL``
defined) are linked into one Verilator model that holds a checker for every
wrapper shape of the shipped build. The models are never copied into the
repository, and an unset ``PDK_ROOT`` or a missing model file fails the target.
Their lint warnings are waived rule by rule, with reasons, in
``dv/unit/ram/dj_ram_macros.vlt``.

=========== ============ ==== ============================ ========================================
Wrapper     Words x bits Mask Macros, rows x columns       Instances in the shipped build
=========== ============ ==== ============================ ========================================
dj_ram_1r1w 288 x 168    yes  1 x 6 of 512 x 32            ``u_codetab_ram.u_shift_ram``
dj_ram_1r1w 213 x 80     no   1 x 3 of 256 x 32            ``u_enc.u_out.u_info_ram``
dj_ram_1r1w 72 x 80      no   1 x 3 of 256 x 32            ``u_out.g_hd[0..3].u_hd_ram``
dj_ram_1r1w 54 x 400     no   1 x 13 of 64 x 32            ``u_llrin.g_ram[0..3].u_ram``
dj_ram_1r1w 36 x 480     no   1 x 15 of 64 x 32            ``g_part[0..3].u_part.u_cnu.u_sign_ram``
dj_ram_1rw  1280 x 432   yes  2 x 7 of 1,024 x 64          ``u_codetab_ram.u_gen_ram``
dj_ram_1rw  128 x 480    yes  1 x 8 of 256 x 64            ``u_codetab_ram.u_dense_ram``
=========== ============ ==== ============================ ========================================

The instance list is kept in the testbench. The run script elaborates the
shipped build with slang and a report module bound into both wrappers, which
prints the shape and path of every wrapper instance, and ``ram-list`` fails when
the two lists differ. A shape of the shipped build that the testbench lacks also
fails a line of its own.

Each checker compares the wrapper's output with a plain memory in the testbench,
two cycles after the read. It writes every word once, reading the word written
in the cycle before, and then runs 4,000 cycles of random reads and writes with
idle runs of 1 to 8 cycles and reads of the word written in the cycle before.
Masked shapes get a random bit mask on nine writes in ten. A port that is not
enabled is driven with random addresses, data and masks (the single-port wrapper
also with a random write enable). After a cycle without a read the output must
hold its value. In the two-row tiling, the same word offset is written in both
rows and read back to back, 64 times, followed by 1,000 back-to-back reads that
alternate rows. A checker also fails when the wrapper did not take the macro
branch for an array of more than 4,096 bits, or when its stimulus fell short of
a full fill, a held output, a read of a just-written word, a masked write (masked
shapes) or 1,000 row changes (two-row tiling). Each shape prints
``CHECK ram-<words>x<bits>-<wrapper>[-mask] PASS|FAIL``, and the wrappers'
assertions run with the macro branch as well.

All seven shapes pass with seeds 1 to 3 (``dv/unit/ram/run.sh BUILD_DIR SEED``). A
bit mask inverted on the masked two-port macros, planted in a copy of the tree,
failed the three shapes that use those macros (288 x 168, 213 x 80 and 72 x 80),
and the capture flops of one macro row loaded from the other failed 1280 x 432. The target took 112 s of wall time
(49 s of CPU time) on a shared machine with a load average near 40
(``make test-ram``).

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
each point run to at least 30 frame errors or 60,000 frames. The figures below
come from one run with 4 worker processes, which took 19 minutes on a machine
that was also running layouts.

=========== ====== ======= ======= ============ ============ ========
Code        Mode   k float k fixed float Eb/N0  fixed Eb/N0  Gap
=========== ====== ======= ======= ============ ============ ========
c2048       split  2       2       4.92 dB      4.89 dB      -0.03 dB
c2048       full   4       4       4.27 dB      4.29 dB      0.02 dB
c5256       split  2       2       5.48 dB      5.50 dB      0.02 dB
c5256       full   4       4       5.03 dB      5.03 dB      0.01 dB
=========== ====== ======= ======= ============ ============ ========

The fixed-point decoder is within 0.25 dB of the floating-point decoder in every
case, with ``llr_shift`` 2 (a message step of 0.5 in LLR units), which beat
``llr_shift`` 3 in every sweep. In split mode the best scale is ``k = 2`` on
both codes, far below the best full-mode scale, because a row part's own minimum
overstates the row's minimum. In full mode ``k = 4`` and ``k = 5`` are within
the noise of the 600-frame sweep points (frame error rates 0.042 and 0.045 for
the fixed-point decoder on the 2,048-bit code), and this run picked ``k = 4``
where an earlier one picked ``k = 5``. The code cases carry ``k_split`` 2,
``k_full`` 5 and ``llr_shift`` 2, so a testbench demodulator that reproduces
this quantization sends ``2y/σ²`` in steps of 1/8.

``make accuracy`` also decodes each code and mode with the approximate check node,
at the ``k``, ``d`` and ``llr_shift`` of the code case, from the Eb/N0 of the
fixed-point sweep. A second table gives the approximate decoder's Eb/N0 at a
frame error rate of 1e-3, its gap to the floating-point decoder of the same mode
and its loss to the exact fixed-point decoder. The approximate decoder is held
to the same 0.25 dB of the floating-point decoder as the exact one, and the
target fails when a row of either table misses it. ``--exact-only`` leaves the
approximate table out. Its figures are given in the README, section Measured
results.

Gate-level checks
-----------------

``make gate``, outside CI, synthesizes the gate build to a netlist and checks
it against its RTL. Each step prints a ``CHECK gate-<step> PASS|FAIL`` line with
its wall time and the peak resident memory of its largest process, and a failing
step fails the target, as does a missing tool, file or log line.

The gate build (``DJ_CFG_GATE``) has 32 lanes, 2 partitions, 5-bit messages,
at most 3 block rows and 8 block columns, and the queues, buffers and code slots
of the shipped build. It loads the project's code ``s4`` (Z = 31, Nb = 4,
Mb = 3), which the testbench picks on a build with fewer than 32 block columns
and fewer than 6 block rows (``s8`` with 6 rows). The shipped build (1.47
million cells in an earlier run of ``make synth``) and p2 (726,279 cells in an
earlier ``gate-synth`` run on p2) are far too large for one simulation job on the
project's machines. With 6 block rows the gate build gave 268,588 cells in
``gate-synth``, and its Verilator build (with one module instance per cell) was
stopped by the machine running out of memory. The gate build is the same RTL as the
shipped build with the same message width and every unit present, only with
fewer lanes, partitions and rows.

The model writes the 14 generator words per row of the largest build. The
testbench leaves out the words past the generator width of the build
(``max_nb · max_mb`` bits), which a build with a narrower generator refuses,
and fails if one of them is not zero.

Synthesis (``gate-synth``) runs Yosys with ``read_slang`` on the file list of
``rtl/dj_ldpc.f``, the slow-corner SG13G2 standard-cell liberty and the cells
that ``make synth`` excludes, with ABC mapping against the 10.417 ns period and
no buffering or repair. The hierarchy is kept with one module per unit instance,
named after its unit (``dj_out_gate``, ``dj_part_gate_0``), and the top module
``dj_ldpc`` has flat vector ports in place of the packed structures. The RAM
wrappers and the clock-gate wrapper are black boxes. ``read_slang`` gives every
black-box instance the port widths of the first instance, so its black boxes are
replaced, before the hierarchy is checked, by stubs made from the wrappers' RTL
headers, and any resized port connection fails the step. The counts below are
those of the run whose step figures close this section.

========================= =======
Netlist of the gate build Count
========================= =======
standard cells            165,405
flip-flops                26,027
clock gates (black box)   110
RAMs (black box)          10
========================= =======

Two simulation views are written from the one netlist. For Icarus the cells are
the PDK's Verilog models, copied with their specify blocks removed and each
``delayed_`` net tied to its pin, which gives zero-delay functional models. The
flip-flop and latch models read only the delayed nets, and Icarus refuses the
``ifnone`` edge paths of the specify blocks. For Verilator, Yosys reads the
liberty with its cell functions, flattens the cells into the unit modules and
writes the result, so every cell becomes an expression or a flip-flop process.
One module instance per cell needed several times the memory and build time.

The netlist tests (``gate-build`` and ``gate-test-<name>``) run tests ``clean``,
``random`` and ``enc_loopback``, seed 1, of the top-level testbench on the
netlist, with the same model and scoreboard, built by Verilator with the define
``DJ_GATE``. Every unit is synthesized to cells, and only the RAM and clock-gate
wrappers are simulated with their RTL models. The RAM wrappers are compiled with
``DJ_RAM_MACRO_SIM`` and ``FUNCTIONAL``, so the two RAMs of more than 4,096 bits
in the gate build run on the kit's SRAM models from the installed PDK
(``u_codetab_ram.u_dense_ram``, 128 x 96 on two 256 x 64 macros, and
``u_codetab_ram.u_gen_ram``, 512 x 24 on one 512 x 64 macro), and the other eight
are flip-flop arrays. Check ``gate-sram-models`` fails when a model file is
missing, and ``gate-build`` fails when the netlist holds a RAM of more than
4,096 bits and the testbench model contains no macro. ``random`` sends 24
noisy frames between 3.0 and 8.0 dB in all three modes, and every output frame is compared
bit by bit, with its status, against the model. ``enc_loopback`` encodes four codewords, checks them against the model
and H·c = 0, and decodes them again. The hard-decision monitor is bound to the
ports of ``dj_out_gate``, which keep their RTL names. Only the files of the
testbench folder are compiled, so checkers bound to RTL units elsewhere, the
activity probes and the check for enables while idle are left out. The
assertions of the units are not in the netlist.

Each test is run again on the RTL of the gate build (``gate-rtl``, built like
the other test builds, with flip-flop RAMs and every bound checker, while
synthesis runs). Both runs write a port trace (plusarg ``+PORT_TRACE``) with one
line per cycle, sampled at the falling clock edge, that holds the hex value of
every port of ``dj_ldpc``. The payload of an output channel is written as zero
while its VALID is low, because it comes from flops without reset. Check
``gate-trace-<name>`` fails unless both runs pass and their traces are identical
in every cycle and of the same length, and it prints the first cycle and the
ports that differ.

The traces first differed in cycle 6, where the RTL run offered its first AXI
write one cycle before the netlist run. The testbench drew its delays and data
from ``$urandom``, as do the checkers bound into the RTL units in every cycle,
and the netlist has none of those checkers, so one seed gave different stimulus
on the two (615 cycles of test ``clean`` on the netlist against 596 on the RTL).
The testbench now draws from a generator of its own, seeded by ``+SEED``, and
the traces of all three tests are identical.

The reset check (``gate-reset``) runs the whole netlist in Icarus with no
initial values. The wrappers are compiled with ``SYNTHESIS`` defined, so small
RAMs are flip-flop arrays without initial values, large RAMs are the kit's SRAM
models (the same files, with ``FUNCTIONAL``) and the clock gate is the
``sg13g2_lgcp_1`` model. Every input is held at 0 while ``rst_ni`` is low for 8 cycles from time 0, and ``rst_ni`` is released
at a falling clock edge. Cycle 1 starts at the first rising edge after the
release, and cycle 2, after the second, is the first cycle after reset. The
control outputs below are sampled at the falling edge of cycles 1 to 60. The
check fails when:

* a control bit is x or z at any sample (the check names it with the cycle of its
  first unknown value),
* a READY or VALID output is not low in cycle 1, or ``irq_o`` is not low in any
  cycle,
* a write of a descriptor to SQ_PUSH and a read of ID, both offered in cycle 2,
  are not both accepted in cycle 2, or their responses are not OKAY with the ID
  value,
* the LLR stream's TREADY is high in cycle 2, when the submission queue is still
  empty, or the one-beat frame offered from cycle 2 is not taken,
* the decoded stream does not deliver exactly one beat for the job, with zero
  data, TLAST, the reject flag and the descriptor's tag (slot 0 holds no valid
  bank after reset, so the job is a reject job).

The same run with ``rst_ni`` held high from time 0 (``+SKIP_RESET``) must fail,
and the step fails if it does not. The bit positions of the fields in the flat
ports are read from the port types of ``dj_pkg`` by a small Verilator program.

========================= =================================
Port                      Control bits
========================= =================================
``axil_rsp_o``            ``aw_ready``, ``w_ready``, ``b_valid``, ``ar_ready``,
                          ``r_valid``
``irq_o``                 the port
``s_llr_ready_o``         the port
``m_out_o``               ``tvalid``
``s_enc_ready_o``         the port
``m_enc_o``               ``tvalid``
========================= =================================

The figures below come from one run of ``make gate`` on an 8-core machine shared
with ten layout runs and other builds (load 25 to 35), on an earlier tree than
the one whose gate-level figures the README gives under Measured results. The
peak is that of the largest single process of the step. Neither run saw the
hard-decision write stage of dj_out or the registered dense-row read request of
dj_enc_core, and ``make gate`` has not run on the present RTL.

============================= =========== =========== ==========================================
Step                          Wall time   Peak memory Result
============================= =========== =========== ==========================================
``gate-sram-models``                                  PASS, 11 model files
``gate-rtl``                  16 min 16 s 0.7 GB      PASS, alongside synthesis
``gate-synth``                32 min 48 s 1.7 GB      PASS, 166,504 cells in the cell report,
                                                      no resized connection
``gate-build``                20 min 55 s 2.7 GB      PASS, macro models of 256 x 64 and
                                                      512 x 64 in the testbench
``gate-test-clean``           4 s         38 MB       PASS, 2 frames, 613 cycles
``gate-trace-clean``          2 s         38 MB       PASS, 612 traced cycles identical
``gate-test-random``          7 s         38 MB       PASS, 24 frames (7 of them not decoded to
                                                      a codeword), 1,390 cycles
``gate-trace-random``         2 s         38 MB       PASS, 1,389 traced cycles identical
``gate-test-enc_loopback``    2 s         32 MB       PASS, 4 codewords encoded and decoded,
                                                      643 cycles
``gate-trace-enc_loopback``   2 s         31 MB       PASS, 642 traced cycles identical
``gate-reset``                6 min 20 s  1.9 GB      PASS, all 10 control bits known in all 60
                                                      cycles, AW, W and AR taken in cycle 2, the
                                                      LLR beat in cycle 6 and the reject beat
                                                      in cycle 10, and FAIL on all 10 bits with
                                                      ``+SKIP_RESET``
============================= =========== =========== ==========================================

The whole target took about 77 minutes. In an earlier run of the target, as a
check that the netlist tests see the netlist, the XOR of ``lambda_i[117]`` in ``dj_vnu_gate_0`` was turned into an
AND in a copy of the flattened netlist. Test ``random`` and its trace check
failed on it (job 17 reported 18 corrected bits where the model has 17). Tests
``clean`` and ``enc_loopback`` and their trace checks still passed, so the fault
never reached the ports in those runs (the frames of ``clean`` are noiseless).

Simulation performance
----------------------

``make sim-speed`` runs test ``random`` with seed 1 on the
shipped build and prints the simulated cycles per second of wall time. The
model process is included, because the testbench waits for each of its replies.

The simulator evaluates every combinational block of the four partitions once
per clock cycle, whether or not a gated register group loads, so the cost of a
cycle hardly depends on activity. The profile below was taken with ``perf
record`` on that test, on the build as compiled by Verilator's defaults, with
OpenBLAS limited to one thread. Shares are of all CPU samples of the run.

=============================== ======= ==================================================
Part                            Share   Content
=============================== ======= ==================================================
datapath                        52 %    check-node accumulators, alpha generation,
                                        shifters, APP sums and beta, once per cycle
assertion helper loops          17 %    ``always_comb`` loops over 480 lanes in dj_agen,
                                        dj_mexch, dj_vnu and dj_cnu
wide-word library calls         10 %    insert, zero and shift helpers left out of line
                                        at ``-Os``
scheduler                       5 %     about 270 gated-clock triggers, each evaluated
                                        about 12 times per cycle
clock-gate latches              1 %     latch update of dj_clkgate
testbench and monitors          1 %
reference model (Python)        12 %
=============================== ======= ==================================================

The helper loops run 80 iterations per row, above Verilator's unroll limit of
64, so they execute with computed indices into wide vectors. Rewritten as
per-lane flags, the same checks gained nothing, because Verilator then inlines
the flags into the assertion and samples every vector behind it at each time
step. Keeping the result bit as a public signal avoids the sampling but adds a
fifth to the generated C++, so the loops are kept.

The clock gate keeps its latch model. A cycle-equivalent model still needs one
trigger per gated register group, which is where the gating cost lies, and the
latch itself costs about 1 %.

Settings
~~~~~~~~

======================================== ==================================================
Setting                                  Reason
======================================== ==================================================
``OPENBLAS_NUM_THREADS=1``               NumPy's OpenBLAS otherwise starts a busy-waiting
                                         thread per core in every model process, which
                                         took about a third of the wall time of a test
``OPT_FAST=-O2``                         inlines the wide-word helpers, about 12 % less
                                         simulator CPU time for about 12 % more compile
                                         time
``--output-groups 8``                    the model compiles as eight groups of files, which
                                         on p2 took 10 % less compile time than two groups
                                         and at most 1.2 GB per compiler instead of 1.8 GB
assertions and initial state             ``--assert``, ``--x-assign unique`` and
                                         ``--x-initial unique`` are kept
no ``--threads``                         CI runs one test per core
no ccache for the testbench builds       any RTL edit changes every group of files, so
                                         only the runtime library (about 10 s of CPU per
                                         build) could hit
======================================== ==================================================

============================================ =============== ===============
Build and setting (test ``random``, seed 1)  Wall time       Cycles per s
============================================ =============== ===============
``-Os``, OpenBLAS threads per core           7.5 to 8.0 s    1,790
``-Os``, one OpenBLAS thread                 5.2 to 5.5 s    2,600
``-O2``, one OpenBLAS thread                 3.8 to 5.2 s    2,700 to 3,700
============================================ =============== ===============

The figures come from a shared machine with other builds running, so they vary
by about 20 %. The speed is a measurement with no target of its own, because
the CI time limits it served are met. The remaining time is in the datapath
evaluation itself.

Lint, the five testbench builds and the coverage build run in one job pool
(``make lint-tb-build``) of one job per core, or fewer where the available
memory is short of 2 GB per job. A testbench build converts as one job and then
compiles its object files with a make of its own, which takes its jobs from the
same pool. The pool therefore never runs more compilers than cores, and the
groups of the large builds spread over whichever cores are free. A build made
alone compiles with ``TB_BUILD_JOBS`` jobs (all cores for 0). ``make lint``
alone counts 1.5 GB per job, the peak of one Verilator conversion. The test
runs and the coverage runs (``TB_JOBS``), the proofs and the mutant runs are
also one per core, the proofs at most four at once.
``.ci/run`` prints a ``TIME`` line with the wall time of each stage and of the
whole run.

Formal proofs
-------------

SymbiYosys proves the ordering, ownership and progress properties of the
queues, the order list and the buffer pools, and the wait of a table write
behind the encoder, on small configurations of their units. Each unit has a property module (``dv/formal/dj_fv_<unit>.sv``) that is
bound into every instance of the unit by ``dv/formal/dj_fv_bind.sv``. The proof
reads the module with ``FORMAL`` defined, where every property is an
``assert property`` of one expression (``!rst_ni || ...``) over the unit's
signals and some tracking registers. Without ``FORMAL`` the same module
compiles the concurrent form of each property (``disable iff``, ``|->``), and
the top-level testbench binds it as well, so every top-level test checks the
properties on the shipped configuration. The proofs read the RTL with
``SYNTHESIS`` defined, so the units' own assertions are left out and the
library clock gate is read as a functional model
(``dv/formal/cells/sg13g2_lgcp_1.v``).

Queues are checked with a tracked element. The solver picks one push (or two in
dj_fifo) and the data it carries, and the tracking registers count the entries
ahead of it from the transfers seen at the ports. At the pop where that count
reaches zero, the popped value must equal the recorded one. A lost, duplicated
or reordered entry therefore pops at the wrong place for some choice of push. In
simulation the push is picked by ``$urandom``.

============ =============== ========================================================== ============== ======
Proof        Unit            Properties                                                 Kind           Time
============ =============== ========================================================== ============== ======
out          dj_out          every beat of the tracked job carries its tag, the job     unbounded,     365 s
                             leaves only after its result, in the cycle after its last  pdr
                             beat its hard-decision buffer is freed once, its bank is
                             released once, its statistics entry is posted once with
                             the status of the last beat, and a completion entry with
                             that status is posted exactly when requested, a
                             completion entry never enters a full queue (taken at once
                             or through an input register), a freed buffer was
                             admitted and has its result, an admission is held in the
                             capture register in the next cycle behind every earlier
                             one and finds room in the list, and the admission ready
                             is high exactly while the list and that register have
                             room
fifo3, fifo4 dj_fifo         two tracked entries pop in order and in place, count and   unbounded,     4 s
                             flags equal the transfers, a tracked entry leaves within   k-induction
                             ``DEPTH`` cycles with pop ready
jobq         dj_jobq         a descriptor pops as the job its rules bind at the push    unbounded,     112 s
                             (bank, limit, mode, reject), the tracked completion entry  pdr
                             is the head at its place, bank acquire and reject at the
                             push, full and count flags of both queues
sched        dj_sched        an admission takes a hard-decision buffer no frame holds,  unbounded,     75 s
                             one result per admitted buffer, the LLR buffer is freed    k-induction
                             with the frame's result and not before, an iteration of a  of 24 cycles
                             slot ends within ``C + C' + 10`` cycles, when both slots
                             are ready the slot that issued the last pass waits
llrin        dj_llrin        a frame opens only into a free LLR buffer, records leave   unbounded,     12 s
                             in opening order with their job and buffer                 k-induction
tabwait,     dj_regs,        a TAB_DATA write has its response at most                  unbounded,     29 s,
tabwait1     dj_codetab,     ``max(Z + 6, 18)`` cycles after its AW and W transfers,    k-induction    27 s
             dj_codetab_ram, or ``max(Z + 16, 18)`` with codes of one information       of 16 cycles
             dj_enc          column, ``Z`` of the last codeword started by then
============ =============== ========================================================== ============== ======

The times are those of one ``make formal`` run on an 8-core machine that was
also running other jobs (load average about 17). The whole target took 4 minutes
40 seconds, set by the dj_out proof, and the cover runs took 2 to 88 seconds
each. An earlier run at a load average of about 20 failed, because the dj_out
proof was undecided at the 600 s limit. Run alone right after that, the same
proof passed in 243 s. With the local reset stage of dj_out the proof took
134 s alone on an idle machine and 674 s at a load average of about 23.
Restricted to two cores that other jobs also used, with two runs at once, the
whole target took 4 minutes 18 seconds, of which 252 s in the dj_out proof
before the admission capture register, and every other run took at most 34 s.
The dj_out time in the table is that of the proof with the admission capture
register, run at a load average of about 12, where it took 360 s of process
time. The tabwait times are from a run of the two proofs alone
(``dv/formal/run.sh`` with proofs tabwait and tabwait1) at a load average of
about 13, where the cover runs took 32 s and 27 s. The
tabwait property module spans three units, so the testbench top binds it into
dj_ldpc, and its proof wrapper connects the three units as dj_ldpc does, without
the decoder.

Every time above, and every result of the planted faults below, was taken
before the hard-decision write stage of dj_out and the registered dense-row read
request of dj_enc_core. The read request issues every read in the same cycle as
before, and no property of the dj_out proof reads the write stage, but no run of
these proofs on the present RTL is recorded.

Each proof also runs its cover statements, and an unreached cover fails the
proof. They show a tracked entry leaving a full queue after the longest wait, a
bound job with bank 1 and the slot's default full mode, a two-beat job leaving
after a later job finished first, a reject job with a completion entry, a job
leaving whose result arrived while its admission was still captured, the order
list filled through the capture register, a slot held back by its partner close
to the iteration bound, both slots ready after a pass of slot 1, every LLR
buffer held at once, a buffer allocated again after its free, the full LLR
buffer pool (three loaded buffers with their records queued and a reject frame
being dropped behind them), and the longest table write wait behind dense rows
and behind the rows of a long code, and a longer one with codes of one
information column.

The proofs use their own configurations, declared in the wrappers
``dv/formal/dj_fv_<unit>_top.sv``.

========= ============================================================================
Proof     Configuration
========= ============================================================================
fifo      depth 3 and 4, 4-bit data
jobq      submission queue of 3, completion queue of 2, 8 code slots
out       2 partitions of 16 lanes, up to 12 block columns, 2 hard-decision buffers,
          a completion queue of 2
sched     2 partitions, 4 to 8 block columns, 2 hard-decision buffers, a fixed
          syndrome latency of 8 cycles after the last column of a pass
llrin     2 partitions of 8 lanes, up to 8 block columns, 3 LLR buffers
tabwait   2 partitions of 16 lanes, up to 8 block columns and 2 parity columns (3 in
          tabwait1), generator and dense-row data, commit check and the dense rows
          that differ free in every cycle
========= ============================================================================

The property modules also assert invariants that tie the tracking registers to
the unit's own state (pointers, stored entries, list contents, result flags,
buffer states, slot buffers, the reservation and the last pass), which the
unbounded proofs need and the testbench checks as well. The dj_sched induction
runs over 24 cycles, more than the longest iteration bound of its configuration
(18 cycles with passes of four columns), so a slot that waits for a result no
run would deliver breaks the bound inside the window. Over 16 cycles the
induction fails on the iteration bound. The tabwait induction runs over 16
cycles, fewer than the longest wait (22 cycles at Z = 16), which the invariants
on the encoder pipeline and on starts behind a waiting write carry. Over 15
cycles the tabwait induction fails ``tabwait_bound``, so 16 is the shortest
window that carries it. The tabwait1 proof passes over 15 cycles and fails over
14. With ``max(Z + 15, 18)`` for codes of one information column, the tabwait1
induction fails over 16 cycles while its base case passes, so that figure is
not proved.

The properties depend on a queue depth or buffer count only through positions
and indices, which the solver picks freely, and on the code shape only through
how long a job takes. The wrappers assume a reset in the first cycle. The other
assumptions stand for port rules of the neighbouring units. In simulation they
are assertions, so the neighbours are checked against them.

In the dj_sched and dj_llrin wrappers the code table is an input, held constant
for the whole trace by the assumption ``table_constant`` because a bank bound to
a job cannot be written, and for dj_sched every bank passes commit validation.
The table is not declared ``anyconst``, because read_slang leaves such an array
undriven. In earlier runs the table therefore changed in every cycle and the
validity assumption of dj_sched was a constant x that constrained nothing.

The dj_out wrapper still declares its table ``anyconst``, so in the dj_out proof
the table changes in every cycle and ``banks_valid`` constrains nothing. The
proof therefore holds for any table, which includes every valid constant one,
but its covers may be reached with a table that a commit would refuse. With the
table as an input whose banks are valid in every cycle, the dj_out proof was
undecided after 600 s on a machine with a load average of about 20, where the
unchanged proof had not finished after 8 minutes either, so the change waits for
a run on a quieter machine.

===================== ======== ===============================================================
Assumption            Proof    Rule
===================== ======== ===============================================================
sq_push_with_room     jobq     a push to a full submission queue is refused by dj_regs
cq_pop_with_entry     jobq     a pop of an empty completion queue is refused by dj_regs
cq_push_with_room     jobq     a job with a completion entry starts only when the queue has
                               room
adm_into_free_buffer  out      dj_sched admits a decodable frame into a buffer no listed job
                               holds
result_for_listed     out      one decode result per admitted buffer
free_after_result     sched    dj_out frees a buffer once, after its result
frame_in_free_buffer  sched    dj_llrin hands over a frame in an LLR buffer that no admitted
                               frame holds
job_head_stable       llrin    the submission queue head stays until it is taken
free_only_handed      llrin    dj_sched frees only an LLR buffer it was handed
par_take_offered      tabwait  dj_enc_out takes the parity only when it is offered
par_free_after_take   tabwait  dj_enc_out frees the fix register only after taking its parity
===================== ======== ===============================================================

``make formal`` runs ``dv/formal/run.sh`` with one SymbiYosys run per core, at
most four at once (``FORMAL_JOBS``), and prints one ``CHECK formal-<name> PASS``
or ``FAIL`` line per proof. The proof and cover runs start in the order of the
table above, the dj_out proof first, because it takes longest and would
otherwise end the target late. A failed assertion, an unreached cover, an undecided proof or a run
past ``FORMAL_TIMEOUT`` (1,200 s) fails the target. The limit was 600 s until the
admission capture register of dj_out made its proof take 306 to 405 s alone. ``FORMAL_RTL`` names another
RTL folder for the run, so that a planted fault can be checked on a copy.

Planted fault
~~~~~~~~~~~~~

The alternation of the two slots is checked against a deliberate fault applied
to a copy of the RTL only, never to ``rtl``. The fault lets slot 1 win whenever
both slots are ready::

    cp -r rtl build/fault-rtl
    sed -i 's/(&ready_now) ? !last_slot_q : ready_now\[1\]/ready_now[1]/' \
        build/fault-rtl/dj_sched.sv
    FORMAL_RTL=build/fault-rtl dv/formal/run.sh build/formal-fault sched

The run prints ``CHECK formal-sched FAIL``. The base case fails
``sched_slots_alternate`` at step 20, the first step at which slot 1 has issued
the last pass and both slots are ready (the cover ``sched_contest_after_1`` is
reached at the same step), and the cover run passes. The previous proof, bounded
at 24 cycles and without ``sched_slots_alternate``, passed on the same copy,
because with the syndrome latency no iteration exceeds its bound when one slot
always wins.

The wait of a table write is checked the same way, with a fault that keeps
``enc_busy_i`` high for one cycle after the last dense-row read::

    cp -r rtl build/fault-rtl
    sed -i 's/|| acc_move;/|| acc_move || dense_read_q;/' build/fault-rtl/dj_enc_core.sv
    FORMAL_RTL=build/fault-rtl dv/formal/run.sh build/formal-fault tabwait

The run prints ``CHECK formal-tabwait FAIL``. The induction step fails
``tabwait_bound``, and the 16-step base case passes, because such a wait is
first complete at step 27 after reset. A bounded run of the same copy over 32
steps (the proof task with ``mode bmc``) fails ``tabwait_bound`` at step 27 with
a write still waiting 18 cycles after its transfers behind a codeword of 5 rows.
With ``g_valid_q`` in place of ``dense_read_q``, which holds ``enc_busy_i`` one
cycle past the generator rows, the bounded run fails at step 23 with a write
still waiting 18 cycles behind a codeword of 12 rows.
