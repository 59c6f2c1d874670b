Darjeeling-LDPC microarchitecture
=================================

The decoder is a flooding normalized min-sum decoder whose check rows are split
across ``P`` column partitions. Each partition handles one block column per
cycle across all block rows, so a pass over the code takes ``C = ceil(Nb / P)``
cycles. Two decoding slots are interleaved: while one slot's pass is in flight
the other slot issues, which hides the loop latency of the check update.

Units
-----

=========== ================================================================================
Unit        Role
=========== ================================================================================
dj_regs     AXI4-Lite slave, registers, error status, interrupt, code-table access port
dj_jobq     submission queue with validation and binding at push, completion queue
dj_codetab  code slots, two banks each, parameters in flops, shift, generator and dense-row RAMs,
            commit, bank reference counts
dj_llrin    LLR intake, requantization, gearbox into block-column words, LLR frame buffers
dj_sched    admission, pass issue for two slots, iteration count, termination, results
dj_part     one partition: α generation, forward rotate, VNU lanes, reverse rotate, CNU
dj_shift    circulant rotate of one block-column word, one pipeline stage
dj_vnu      the variable-node lanes of one partition (two stages)
dj_cnu      row accumulators, row state of both slots, edge-sign memory
dj_synd     cross-partition sign and parity exchange, syndrome, flip count
dj_mexch    minimum merge of full min-sum mode across the partitions, two compare levels
dj_out      admission-order list, hard-decision buffers, information-bit extraction, output
dj_stats    statistics counters
=========== ================================================================================

Shared types are in ``dj_pkg``: the descriptor ``dj_desc_t``, the job context
``dj_job_t``, the loaded frame ``dj_frame_t``, the admission record
``dj_adm_t``, the decode result ``dj_done_t``, the completion entry
``dj_cpl_t``, the pass issue ``dj_issue_t``, the code parameters ``dj_code_t``
and the table request ``dj_tab_req_t``.

Code parameters
---------------

dj_codetab keeps every bank's parameters in flops and drives all of them on
``code_o[slot][bank]``. A bank bound to a job cannot be written, so every unit
reads a job's parameters from ``code_o`` with the job's slot and bank and may
register what it needs when the job starts. Shifts live in a two-port RAM with
one row per (slot, bank, column slot) holding the ``P x 6`` shifts of that
column slot. The row is read in stage I and is available in stage R.

Job flow
--------

1. dj_regs forwards an accepted ``SQ_PUSH`` write to dj_jobq. dj_jobq validates
   the descriptor against the slot's active bank, resolves the limit and mode,
   binds the bank (``acquire_o``) and queues the job. A reject job binds nothing.
2. dj_llrin takes the head job when it can take a frame. It writes the frame
   into a free LLR buffer (each partition has its own LLR RAM) and hands a
   ``dj_frame_t`` to dj_sched. A reject job's frame is dropped and the record
   carries no buffer.
3. dj_sched admits frames in order. A decodable frame needs a free decoding slot
   and a free hard-decision buffer. Each admission, reject jobs included, is
   sent to dj_out as a ``dj_adm_t``, which dj_out appends to its order list.
4. When a frame finishes, dj_sched frees its LLR buffer (``llr_free_o``) and
   sends ``dj_done_t`` to dj_out, naming the hard-decision buffer.
5. dj_out releases the head of its list when its result is in, streams the
   information bits, posts the completion entry, releases the bank
   (``release_o``) and frees the hard-decision buffer (``hd_free_o``).

Decoder pipeline
----------------

Every partition runs the same stages in lock step from one issue bundle. Each
stage is one register.

===== ==================================================================================
Stage Work
===== ==================================================================================
I     dj_sched drives ``issue_o``; LLR, shift and edge-sign RAM reads are issued
R     LLR, shifts and edge signs arrive; α is formed in row order from the issuing slot's
      row state, the edge sign and ``k``
F     forward rotate of α into lane order, one dj_shift per block row
V1    APP = λ + Σ α
V2    β = sat(APP - α), hard decision, flip flag (the flip word leaves for dj_synd)
B     reverse rotate of β and the hard decision into row order; hard decisions are
      written to the hard-decision buffer
C     row accumulator update (min1, min2, idx, sign, parity); edge signs written
X     pass end: sign and parity exchange, syndrome reduce, row state of the slot loaded
M1    full mode only: first compare level of the minimum merge
M2    full mode only: second compare level; merged minima and owner flags loaded
===== ==================================================================================

For a column issued in cycle ``t``, stage R is cycle ``t + 1`` and stage C is
cycle ``t + 6``. For the last column of a pass, issued in cycle ``t``, every
partition raises ``x_valid_o`` in cycle ``t + 7``, whether or not it was enabled
in that column, and the slot's index and sign product are loaded at the end of
that cycle, with min1 and min2 in split mode. In full mode every partition also
drives its accumulators' min1 and min2 in ``t + 7``. dj_mexch registers the first
compare level at the end of ``t + 7`` and the second at the end of ``t + 8``. At
the end of ``t + 9`` every partition loads the row's merged min1 and min2 with an
owner flag, set in the lowest-numbered partition whose own min1 equals the
merged min1. dj_synd registers the syndrome result, so ``synd_valid_i`` of
dj_sched is high in cycle ``t + 8``. ``issue_o`` is registered, so the slot's
next pass issues in cycle ``t + 9`` at the earliest, and its R stage reads the
new row state in both modes.

The row accumulators of a partition are shared by both slots. The last column
of one slot's pass leaves stage C one cycle before the first column of the
other slot's pass enters it, and the first column of a pass loads the
accumulators instead of updating them. Rows of block rows at or above ``Mb``
and lanes at or above ``Z`` are never enabled, so their accumulators hold the
neutral value and contribute nothing to the exchange.

Issue rules
-----------

* A slot issues its pass as ``C`` consecutive columns, column slots 0 to
  ``C - 1``, with ``first_col`` on the first and ``last_col`` on the last.
* Partition ``p`` is enabled in column slot ``c`` when ``c·P + p < Nb``.
* ``short_lanes_o[p]`` is ``sh(c·P + p)`` for information block columns and 0
  for parity block columns.
* The two slots alternate passes. A slot's next pass issues only once its
  previous pass's syndrome result is in and it has not terminated.
* ``first_iter`` is set on every column of a slot's first pass, which forces
  α to zero.

Activity
--------

Every datapath register group sits behind its own ``dj_clkgate`` whose
``BITS`` parameter is the number of flops it clocks. Every RAM is a
``dj_ram_1r1w`` or ``dj_ram_1rw``. The activity of a frame is the sum over
cycles of the ``BITS`` of every clock gate that is enabled plus the width of
every RAM read or write. The testbench measures it by binding a monitor into
these wrappers, and it checks that none of them is enabled while the block is
idle. Host writes into the code table are not datapath activity, so the idle
check leaves out the cycles of a host access.
