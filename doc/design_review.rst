Design review record
====================

The architecture plan was reviewed before design work by reviewers who had only
the requirements and the plan. A second review of the plan later added the
cases S1 and S2. Each row gives the failing case, its severity, the fix taken
or the reason for none, and the top-level test (``make test``, test name in
the testbench) or the run that covers it. A test listed in the README's known
issues does not pass yet.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 19

   * - Id
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - R1
     - An invalid descriptor is dropped at push, so the next descriptor is
       paired with its LLR frame and every later job decodes the wrong frame.
       A push to a full queue that is silently dropped does the same.
     - serious
     - An invalid descriptor is queued as a reject job. Its frame is dropped up
       to TLAST and it completes in order with a reject status. A push to a
       full queue gets SLVERR and changes nothing.
     - ``reject``, ``sq_full``
   * - R2
     - A lone full-mode job issues its next pass on the syndrome decision while
       the minimum merge is still running, so α comes from stale row state.
     - serious
     - Issue waits for both the decision and the row-state load. The partition
       asserts that stage R never reads a slot whose load is pending.
     - assertion in the partition; ``full_mode``, ``interleave``
   * - R3
     - Early termination and the LLR shift as live registers make in-flight
       jobs depend on the timing of a host write.
     - serious
     - Early termination is a descriptor bit and the LLR shift a code-slot
       field, both fixed at push.
     - ``et_shift``
   * - R4
     - A code with fewer block columns than partitions leaves a partition
       empty, and its stale accumulators enter the syndrome.
     - serious
     - A commit refuses ``Nb < 2P``. The model applies the same rule.
     - ``commit_invalid``, ``small_code``
   * - R5
     - A 64-lane code on the 80-lane build leaves lanes 64 to 79 with stale
       data that enters the syndrome. Block rows beyond ``Mb`` do the same.
     - serious
     - Lanes at or above ``Z`` and rows at or above ``Mb`` are masked out of
       the accumulators, the syndrome and the flip count. Intake writes zeros
       into unused lanes.
     - ``z_codes`` (random RAM contents at start)
   * - R6
     - Full mode at one added cycle per pass misses 72 cycles per frame.
     - serious
     - The minimum merge is pipelined inside the partner's pass, so two active
       slots have no bubble in either mode.
     - ``throughput_full``
   * - R7
     - The variable-node stage as one stage does not meet 96 MHz at the slow
       corner.
     - minor
     - The variable-node work is split into stages V1 and V2.
     - ``make syn-part``
   * - R8
     - A shortened bit at full confidence can be overturned by negative check
       messages.
     - minor
     - Shortened bits keep a hard decision of 0 and send ``+M``.
     - ``shortened``
   * - R9
     - An iteration limit of 0 runs until a counter wraps.
     - minor
     - A limit of 0 selects ITER_LIMIT (reset 8, range 1 to 31, 0 refused).
     - ``limits``, ``regs``
   * - R10
     - The single-port generator RAM shared with dense rows and host writes
       slows the encoder below the decoder's rate.
     - minor
     - Generator rows feed every engine in one read, dense rows have their own
       store, and a host write waits for a gap between codewords.
     - ``enc_r10``, ``enc_throughput``
   * - R11
     - One scale factor per code runs full mode with the split mode's smaller
       factor.
     - minor
     - Each code slot holds ``k`` for each mode.
     - ``full_mode``, ``tied``
   * - R12
     - In full mode a slot-only minimum index makes a partition whose local
       minimum sits at the same column slot as the global one take ``min2``.
     - minor
     - Each partition stores a flag for holding the global minimum's column.
     - ``full_mode``, ``tied``
   * - R13
     - With early termination a long head frame holds its slot while the
       partner's finished frames fill the hard-decision buffers.
     - minor
     - Accepted, and the buffer count is a build parameter. Test ``r13`` runs a
       frame that never converges at limit 31 ahead of 12 one-iteration frames on
       the shipped build. Once the three free buffers hold finished frames, the
       partner slot waits 410 cycles per head frame (its 12 results spread over
       784 cycles against 374 alone). The group still takes 1,006 cycles against
       a bound of 1,007 (the head frame alone, 575 cycles, then 12 frames at the
       buffered output rate of 36 cycles), so no loss is seen on the decoded
       stream, because in-order output holds those frames behind the head in
       any case. These figures come from the test's first run, which predates
       the present output walk, end-of-job posts, admission capture register
       and hard-decision write stage of dj_out. The test checks that the other
       buffers fill ahead of the head's result, and it reports the loss
       without a limit.
     - ``r13``
   * - R14
     - The cell estimate of the plan is low.
     - minor
     - Estimate raised.
     - ``make syn-part``
   * - R15
     - Four hard-decision buffers of 18 column slots exceed the 64-word macro.
     - minor
     - The RAM wrapper tiles the depth onto the available macros.
     - ``make syn-part``
   * - R16
     - Admission without a gap does not hold at start-up.
     - minor
     - Throughput is measured after the first frames.
     - ``throughput``
   * - S1
     - Puncturing the first bits of the information part erases whole block
       columns. With two erased block columns every check row has two zero
       inputs, every α stays zero, and decoding never starts.
     - serious
     - Puncturing takes the top ``q`` lanes of every information block column,
       so erasures are spread over all block columns. The code builder checks
       that peeling recovers them.
     - ``puncture``
   * - S2
     - A reset of the block while the demodulator is halfway through a frame
       pairs the rest of that frame with the next descriptor, and every later
       job gets the wrong frame.
     - serious
     - TUSER marks the first beat of a frame. Intake opens a frame only on such
       a beat and drops stray beats, setting an error bit.
     - ``reset_traffic``
   * - V1
     - A codeword start beat or a job push is transferred in the cycles after a
       commit's AW and W are accepted but before its write response. The
       specification made the commit take effect in the cycle of the write,
       while the block binds the new bank only from its response, and software
       cannot know that a commit is done before that response.
     - minor
     - The specification binds from the write response. A start beat or push
       transferred in the cycle in which the commit's BVALID is first high, or
       later, binds the new bank, and one transferred earlier the old bank.
       The RTL is unchanged.
     - ``tab_commit_bind``

Approximate second minimum
--------------------------

One reviewer worked through the plan of the approximate check node of release
1.1 with the requirements (Darjeeling-LDPC microarchitecture, section
Approximate second minimum). The RTL of the check node is built, and each row
names the tests that cover it.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 19

   * - Id
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - A1
     - Held only against a floating-point decoder with the same offset, the
       approximate decoder can pass while being far worse than the
       floating-point min-sum that the accuracy requirement refers to, because
       the loss of the twin is never measured.
     - serious
     - The approximate fixed-point decoder is held to 0.25 dB of the existing
       floating-point decoder of the same mode, on both reference codes and in
       both modes, with the ``k`` and ``d`` of the code case.
     - ``make accuracy``, approximate table
   * - A2
     - The min2 accumulator gate stays on in approximate passes. Every frame
       still matches the model, so the power saving is lost without a failing
       test, and a comparison with early termination mixes iteration counts
       into the figure.
     - serious
     - The min2 field has a clock gate of its own, off in approximate passes.
       An assertion checks that it never fires in such a pass, and an activity
       test at 8 fixed iterations expects exactly the min2 gate bits fewer,
       computed from the code shape.
     - assertions ``min2_idle_in_approx`` and ``min2_held_in_approx`` in every
       test, ``activity_approx`` in both modes
   * - A3
     - A commit check on ``d`` refuses tables that hosts committed in release
       1.0, where index 4 was ignored. Descriptor bits 13:12 of 3 turn a job
       that was valid in release 1.0 into a reject job.
     - minor
     - No commit check on ``d``, because the clamp to ``M`` covers every value.
       The specification records bits 13:12 and index 4 as fields that release
       1.0 reserved and its software wrote as zero. A check field of 0 selects
       the exact check node while the slot's default bit is clear, so that
       software decodes as before.
     - ``approx_offsets``, ``spec_llr``, ``spec_tab_bits``, model self-test
   * - A4
     - Two smallest magnitudes tie in one row part. The exact min2 then equals
       min1, so the idx rule was never visible, but ``min(min1 + d, M)``
       differs from min1 when ``d > 0`` and min1 is below ``M``, and an
       accumulator that updates on less-or-equal no longer matches the model.
     - minor
     - The accumulators keep the specification's idx rule, which is now
       observable.
     - ``approx_ties``, mutant M40 on the min1 compare of dj_cnu (killed by
       ``approx_interleave``), model self-test
