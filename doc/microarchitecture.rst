Darjeeling-LDPC microarchitecture
=================================

The decoder is a flooding normalized min-sum decoder whose check rows are split
across ``P`` column partitions. Each partition handles one block column per
cycle across all block rows, so a pass over the code takes ``C = ceil(Nb / P)``
cycles. Two decoding slots are interleaved: while one slot's pass is in flight
the other slot issues, which hides the loop latency of the check update.

Units
-----

=============== ================================================================================
Unit            Role
=============== ================================================================================
dj_regs         AXI4-Lite slave, registers, error status, interrupt, code-table access port
dj_jobq         submission queue with validation and binding at push, completion queue
dj_codetab      code slots, two banks each, parameters in flops, written flags, commit, bank
                reference counts, table request port
dj_codetab_ram  shift, generator and dense-row RAMs, their write registers and read-port registers
dj_llrin        LLR intake, requantization, gearbox into block-column words, LLR frame buffers
dj_sched        admission, pass issue for two slots, iteration count, termination, results
dj_part         one partition: α generation, forward rotate, VNU lanes, reverse rotate, CNU
dj_agen         α of every edge in row order from the row state and ``k`` (stage R)
dj_shift        circulant rotate of one block-column word, one pipeline stage
dj_vnu          the variable-node lanes of one partition (two stages)
dj_cnu          row accumulators, row state of both slots, edge-sign memory
dj_synd         cross-partition sign and parity exchange, syndrome, flip count
dj_mexch        minimum merge of full min-sum mode across the partitions, two compare levels
dj_out          admission-order list, hard-decision write stage and buffers, information-bit
                extraction, output
dj_beat_pack    lane alignment, gearbox and output beat register of dj_out and dj_enc_out
dj_stats        statistics counters
dj_enc          encoder top: intake, parity engines and output joined by ``dj_enc_word_t``
dj_enc_in       encoder input stream, bank binding, length check, gearbox into information columns
dj_enc_core     staging columns, shift-and-accumulate engines, parity accumulators, dense-row fix
dj_enc_out      information-column RAM, transmitted-order walk, gearbox, encoder output stream
=============== ================================================================================

The FIFO ``dj_fifo``, the RAM wrappers ``dj_ram_1r1w`` and ``dj_ram_1rw``, the
clock gate ``dj_clkgate`` and the reset synchronizer ``dj_rst_sync`` are used
inside several of these units.

Shared types are in ``dj_pkg``: the descriptor ``dj_desc_t``, the job context
``dj_job_t``, the loaded frame ``dj_frame_t``, the admission record
``dj_adm_t``, the decode result ``dj_done_t``, the completion entry
``dj_cpl_t``, the pass issue ``dj_issue_t``, the code parameters ``dj_code_t``
and the table request ``dj_tab_req_t``. The encoder's own types are in
``dj_enc_pkg``: the codeword record ``dj_enc_word_t``, which carries the slot,
bank, information buffer, code shape, length flag and the user's bits for the
positions F, and the column write ``dj_enc_col_t``.

Code parameters
---------------

The code table is built from two units that sit side by side in dj_ldpc and are
laid out apart. dj_codetab holds only flops: the request port, the parameter
banks with their written flags, the commit check and the bank reference counts.
dj_codetab_ram holds the shift, generator and dense-row RAMs, the registers that
write them and the registers of their read ports, all beside the macros. The
decoder and the encoder read the RAMs from dj_codetab_ram directly. Laid out as
one unit in ``make pnr``, the parameter registers spread across the field of 28
macros, and their clock tree came out about 1.7 ns apart from the macro tree at
the slow corner, so that early port flops needed hold delay and late ones missed
setup. The level balancing option of the clock tree step is obsolete in the
installed OpenROAD and does not close that gap.

dj_codetab sends every RAM write to dj_codetab_ram over a port of registers,
and dj_codetab_ram sends nothing back. The port registers drive nothing else
inside dj_codetab, so every path between the two units runs from a flop in
dj_codetab to a flop in dj_codetab_ram, and neither unit has a path from an
input to an output toward the other.

=================== ============ ====================================================
Port of dj_codetab  Width        Meaning
=================== ============ ====================================================
``ram_wr_valid_o``  1            an accepted shift write, or the offer of a generator
                                 or dense-row write
``ram_wr_code_o``   3            slot
``ram_wr_bank_o``   1            bank, the one that was inactive at the decision
``ram_wr_region_o`` 3            region (shift, generator or dense row)
``ram_wr_index_o``  12           index within the region
``ram_wr_data_o``   32           the word of ``TAB_DATA``
=================== ============ ====================================================

dj_codetab keeps every bank's parameters in flops and drives all of them on
``code_o[slot][bank]``. A bank bound to a job cannot be written, so every unit
reads a job's parameters from ``code_o`` with the job's slot and bank and may
register what it needs when the job starts. The parameter registers are
themselves the ``code_o`` port registers, and inside the unit they feed only the
commit check's bank select, which has a cycle of its own. ``valid_o``,
``active_o`` and ``busy_o`` leave port registers that drive nothing else inside
the unit, so they can be placed at the pins. Each is loaded in every cycle with
the next state of the internal registers it copies and shows their value in the
same cycle.

Shifts live in a two-port RAM with one row per (slot, bank, column slot) holding
the ``P x 6`` shifts of that column slot. The row is read in stage I and is available in stage F.

The generator and dense-row RAMs are read only by the encoder, and their rows
are registered once more at the dj_codetab_ram port (432 and 480 flops in the
shipped build, loaded two cycles after a read), so each leaves the unit from a
flop with nothing after it. Without that register the generator row spent about
4.1 ns in the wrapper's macro-row select and on wire across the macro field
after its capture flops (``make pnr``, after clock tree synthesis), which left
the encoder too little of the cycle. A generator or dense row therefore reaches
the encoder in the third cycle after its read. The shift row is not registered
again, because the shift RAM is one macro row deep in every build and nothing
follows its capture flops inside the unit.

Table requests
~~~~~~~~~~~~~~

A request from dj_regs is captured in a request register in the cycle it arrives
(R), in the same way as dj_jobq captures its pushes, and is decoded from that
register. ``tab_req_ready_o``, ``tab_rsp_err_o`` and ``enc_hold_o`` are driven
directly by flops, so no path crosses dj_codetab from an input port to an output
port. With the request decoded straight from ``tab_req_i``, these outputs missed
their budget by about 1 ns after the repair that follows global routing
(``make pnr`` on commit b16d90b). dj_regs holds the request until it sees the
ready, which is one cycle after the decision, and keeps driving it in that
cycle. The valid bit of the request register therefore stays set until the end
of the cycle in which the ready is high, so that the held request is not
captured a second time. The register port takes one write at a time, so the
added cycles cost no throughput.

==================================== ============================= ============== ======================
Request                              Decided                       Ready high     Takes effect
==================================== ============================= ============== ======================
refused write                        R + 1                         R + 2          none
parameter write                      R + 1                         R + 2          end of R + 2
shift write                          R + 1                         R + 2          end of R + 3
generator or dense-row write         first cycle from R + 2 with   decision + 1   end of decision + 1
                                     ``enc_busy_i`` low in it and
                                     in the cycle before
commit                               R + 2                         R + 3          end of R + 3
==================================== ============================= ============== ======================

The bank valid bit changes at the end of the decision cycle. The parameter
registers and their written flags are loaded in the next cycle under 16 one-hot
bank write enables registered in the decision cycle, with the index and data
still in the request register. Before the RAM writes were registered, the path
from ``tab_req_i`` through the request decode into the enables, addresses and
data of the 28 macros took about 9.4 ns at the slow corner after clock tree
synthesis (``make pnr``). With the request register, the decision's fanout into
the enables of the 2,128 parameter registers also missed setup in
``make pnr``. A commit flips the active bank at the
end of the cycle in which its ready is high, so ``active_o`` and ``valid_o``
show the new bank from the cycle in which BVALID first rises. dj_codetab checks
whether the shadow is busy in cycle R + 1, two cycles after the AW and W
transfers, and refuses a write to a busy shadow there.

A RAM write crosses the write port in the cycle after it leaves the request
register, and dj_codetab_ram writes the RAM from its own write registers (the
strobe, the address, the data and the word or field enables) one cycle later.
The write registers load whenever the port is valid for their region, so
``enc_busy_i`` reaches only the strobes. A shift write is decided in R + 1 like
a parameter write, and it crosses the port in R + 2 and is written at the end of
R + 3. A generator or dense-row write goes through an offer, because a
codeword can move into the encoder's fix register in the cycle after a cycle
with ``enc_busy_i`` low and read its first dense row in the cycle after that,
which is the landing cycle. Both units therefore look at ``enc_busy_i`` in the
cycle in which the offer crosses the port, and the write is taken only if the
encoder is still off its RAMs.

===== ===================================================== ===========================================
Cycle dj_codetab                                            dj_codetab_ram
===== ===================================================== ===========================================
O     a good write is waiting and ``enc_busy_i`` is low, so
      the offer is loaded into ``ram_wr_valid_o``
O + 1 with ``enc_busy_i`` low the write is decided, the     with ``enc_busy_i`` low the strobe is set,
      bank valid bit is cleared and ``enc_hold_o`` is still and the write registers load in either case
      high. With ``enc_busy_i`` high the offer lapses, and
      the next cycle with ``enc_busy_i`` low offers again
O + 2 ``tab_req_ready_o`` is high and the hold is low       the RAM is written
===== ===================================================== ===========================================

The first offer can come in R + 1, before the hold is up, because a codeword
that starts in R + 1 raises ``enc_busy_i`` in R + 2 and stops the decision.

A commit is answered three cycles after it reaches dj_codetab. The request
register holds the slot, the next cycle registers the shadow's parameters and
written flags behind the 16-way bank select, and the third cycle validates them,
a multiply and a set of compares, into the answer flops. dj_regs holds the
request until it is answered, so the slot and the shadow cannot change during
the check. With the select and the validation in one cycle behind the request
port, the check missed setup by 2.34 ns after clock tree synthesis
(``make pnr``). Split this way, the select and the validation each keep more
than 4 ns of slack at the slow corner before layout, enough for the 1.5 ns of
skew in the unit. The bank select itself is decoded from ``tab_req_i`` and the
active bits into 16 one-hot flops when the request is captured, so that every
leg of the select starts at a flop. Decoded from the request register, the
select and its wire across the parameter registers missed setup by 0.45 ns after
the repair that follows global routing (``make pnr`` on commit 8e0fa40). No bank
flips between the capture and the select, because a flip needs an answer and a
request is captured only while none is pending.

Reset and written flags
~~~~~~~~~~~~~~~~~~~~~~~

Apart from the fields of parameter index 4, described below, only control
state takes the asynchronous reset: the request valid bit, the ready, error and
hold flops, the commit check flag, the active banks, the bank valid bits, the
written flags, the reference counts, the parameter write enables, the offer
flag and the valid bit of the RAM write port in dj_codetab, and the RAM write
strobes and the two-stage read strobes that load the generator and dense-row
port registers in dj_codetab_ram. The other parameter registers (2,128 flops in
the shipped build), the request register, the commit check's registers and bank
select, the fields of the RAM write port, the RAM write registers and the port
registers have no reset. Each of
them is read only while a control bit with a reset marks it as loaded, except
the ``valid_o``, ``active_o`` and ``busy_o`` registers, which are loaded in
every cycle, during reset as well.

The parameters are guarded by one written flag per parameter word that a commit
can use (indices 0 to 3 and 8 to 15) and bank, 192 flags in all. Reset clears
them and an accepted ``TAB_DATA`` write to a word sets the flag of that word in
the shadow bank. Nothing else clears a flag. Validation refuses a commit when a
word it uses, indices 0 to 3 and ``8 + f`` for every ``f < |F|``, has not been
written, in the same way as a commit that fails the parameter checks. A valid
bank therefore never exposes a parameter that was not written since reset. The
list positions from ``|F|`` on may hold any value, and every unit masks them with
``|F|``.

Index 4 has no written flag and is not a word that a commit uses. Its fields
(``d_split``, ``d_full`` and the default bit, 11 flops per bank and 176 in all)
take the reset instead. In a bank whose index 4 was not written since reset they
are zero, so a job with check field 0 runs the exact check node.

Each bank has an 8-bit reference count, raised when dj_jobq or the encoder binds
the bank and lowered when dj_out or the encoder releases it. All four events may
meet one count in the same cycle. The binding from dj_jobq and the encoder's
release strobe arrive late in the cycle, so the count with the two early
changes applied, and that value plus and minus one, are formed ahead from flops
and the early ports, and the two late hits only select among the three. With
the decode and the add behind the binding port, about 2.9 ns of logic followed
the input at the slow corner before layout. The select leaves about 1.4 ns.

Register reads
--------------

dj_regs samples a read in the cycle its AR transfer is accepted and raises
RVALID in the next cycle. A statistics read is sent to dj_stats from flops in
the cycle after its AR transfer, dj_stats registers the selected counter in the
cycle after that, and RVALID rises in the third cycle after the AR transfer.
The read address and enable leave flops, because the address crossed dj_regs
without one and missed setup in ``make pnr``.

Job flow
--------

1. dj_regs forwards an accepted ``SQ_PUSH`` write to dj_jobq. dj_jobq validates
   the descriptor against the slot's active bank, resolves the limit, mode and
   check node,
   binds the bank (``acquire_o``) and queues the job. A reject job binds nothing.
2. dj_llrin takes the head job when it can take a frame. It writes the frame
   into a free LLR buffer (each partition has its own LLR RAM) and hands a
   ``dj_frame_t`` to dj_sched. A reject job's frame is dropped and the record
   carries no buffer. Records wait in a queue with one entry per LLR buffer, so
   a loaded frame whose admission is held back does not keep the next frame out
   of a free buffer.
3. dj_sched admits frames in order. A decodable frame needs a free decoding slot
   and a free hard-decision buffer. Each admission, reject jobs included, is
   sent to dj_out as a ``dj_adm_t``, which dj_out captures in an input register
   and appends to its order list in the next cycle.
4. When a frame finishes, dj_sched frees its LLR buffer (``llr_free_o``) and
   sends ``dj_done_t`` to dj_out, naming the hard-decision buffer.
5. dj_out releases the head of its list when its result is in and streams the
   information bits. In the cycle after the last beat it posts the completion
   entry (``cq_push_o``) and the statistics entry (``stat_valid_o``), frees the
   hard-decision buffer (``hd_free_o``) and releases the bank (``release_o``),
   all from flops, and the reference count drops at the end of that cycle. A
   ``TAB_DATA`` write is checked by dj_codetab two cycles after its AW and W
   transfers, so a write to the bank whose transfers are taken in the cycle
   before the last beat is refused, and one taken in the cycle of the last beat
   is accepted. A job with a completion entry starts only while
   ``cq_full_i`` is low and no entry was posted in either of the two cycles
   before, because dj_jobq may take a post through an input register and count
   it in its full flag only two cycles after it was posted. ``idle_o`` stays low
   until the statistics entry has been posted and a completion entry has had
   those two cycles.

Queues
~~~~~~

dj_jobq binds a job in the cycle of its push and writes the bound job into a
capture register. The submission queue is written from that register in the next
cycle. The binding (``acquire_o``, ``acquire_code_o``, ``acquire_bank_o``) and
``reject_o`` leave flops in that cycle too, because the path from ``push_i``
through dj_jobq into dj_codetab missed setup by 0.10 ns in ``make pnr``. The
bank is still taken from ``tab_active_i`` in the push cycle, so the binding rule
is unchanged, and only the reference count rises one cycle later. That delay is
safe because a push and every table request are separate register writes. No
request reaches dj_codetab in the push cycle, so no commit flips the slot then,
and none in the cycle after, because dj_regs raises the push's BVALID in that
cycle and takes no new AW or W until the response is transferred. The bound bank
therefore stays active and valid until its count has risen, so no ``TAB_DATA``
write can reach it and ``TAB_STATUS`` never shows it as a shadow that is free.
The reject bit reaches ERR_STATUS one cycle later as well, which is still before
any read that follows the push's response. The completion queue takes each entry
from dj_out through a capture register of its own in the same way. The inputs
come from flops in dj_regs and dj_out over short paths, and with the queues
written straight from the ports 2,499 endpoints in the queue entries lay within
0.2 ns of hold after clock tree synthesis. The capture data flops load on the
push and have no reset, and only their valid bits are reset.

The submission count and the full flag include the job in the capture register,
so a push in the next cycle is checked against the true room and the block does
not report idle while a job is in flight. The completion full flag counts the
entry in the capture register for the same reason, so dj_out never starts a job
with a completion entry when the entry could not be taken. The completion count
seen by dj_regs shows only the entries in the queue, so a pop never meets an
empty queue and the head registers always show the entry that a pop removes.
A captured entry always finds room in its queue, because the count that
includes it never exceeds the queue depth. Each register therefore drains in
the cycle after its push, and a push can be taken in every cycle.

=========== ============================================ ==============================================
Cycle       Submission push                              Completion post
=========== ============================================ ==============================================
``t``       ``push_i``                                   ``cq_push_i``
``t + 1``   ``acquire_o``, ``reject_o``, counted in      counted in ``cq_full_o``
            ``sq_count_o`` and ``full_o``
``t + 2``   at the head (``job_valid_o``) when the       counted in ``cq_count_o``, at the head
            queue held no other job                      (``cq_head_o``) when the queue held no other
                                                         entry
=========== ============================================ ==============================================

Admission capture
~~~~~~~~~~~~~~~~~

dj_out takes each admission from dj_sched into a capture register at its edge
and writes the order list from that register in the next cycle. The admission
leaves logic in dj_sched and may arrive 6.0 ns into the cycle, its deadline of
5.0 ns and the wire allowance. Written straight into the order list, it needed
four hold delay cells on ``adm_valid_i`` and then missed setup by 0.16 ns into
the list (``make pnr`` on commit 05919cd). The captured record loads in every
cycle and is qualified by its valid bit, so each bit of ``adm_i`` meets one
flop, and ``adm_valid_i`` meets only that valid bit and the ready flop. The hold
padding of the admission inputs sits on these flops.

``adm_ready_o`` is a flop. It is high while the list and the capture register
together hold fewer than ``2·B`` entries, with ``B`` the number of
hard-decision buffers, so a captured entry always finds room in the list and
the register drains in the cycle after its admission. The next value of the
flop is prepared from the list count and the pop for both outcomes of the
handshake, and the late ``adm_valid_i`` only selects one of them. A pop frees
a place that the ready shows in the next cycle, as before. ``idle_o`` stays low
while an admission is captured.

The result flags are kept per hard-decision buffer and are read only at the
head of the list, so a decode result that arrives while its admission is still
captured is kept and found when the entry reaches the head. A decodable job
reaches the head one cycle later than before, long before its result, and a
reject job starts on the stream one cycle later when the list is empty. The
decoded stream loses no cycle per frame.

=========== ==========================================================================
Cycle       Admission
=========== ==========================================================================
``t``       ``adm_valid_i`` and ``adm_ready_o`` high
``t + 1``   in the capture register, counted in ``adm_ready_o`` and ``idle_o``
``t + 2``   in the order list, at the head when the list held no other entry
=========== ==========================================================================

Hard-decision write stage
~~~~~~~~~~~~~~~~~~~~~~~~~

The hard-decision writes of the partitions are registered at the edge of dj_out
as well and reach the macros one cycle later. Each partition has a write enable
flop with reset and a register of the macro address (``hd_buf_i`` times the
column slots of a buffer, plus ``hd_col_i``) and the 80-bit word, loaded while
its ``hd_we_i`` is high. Taken straight from the ports, the write address had to
cross the macro field and carried hold delay cells for the macros' address
hold, which pushed it past setup.

The address and data registers take the ungated clock with a load enable. Behind
a clock gate they were clocked after the clock figure from which the write ports
are timed, so their inputs needed hold padding too, and the hold repair of
dj_out then reached its buffer limit.

A buffer is read no earlier than two cycles after the result that sets its done
flag, and the last write of a job comes no later than that result, so the read
follows every write. Assertion ``read_after_last_write`` checks that a read
never meets a write of the same buffer that is still in the stage.

LLR intake
----------

dj_llrin registers the head job's code parameters in two staging cycles, forms
the frame length ``T`` in the second, and only then raises TREADY for the
opening beat, so the table multiplexer and the multiplies stay off the
handshake. A frame opens on its TUSER beat into a free LLR buffer. Each beat is
requantized to the message width and held in the beat register together with
the number of its LLRs that belong to the frame (64, or fewer on the last beat).

The gearbox holds up to 128 requantized LLRs more than the lane count (208 in
the shipped build), the oldest at entry 0. In a cycle it can pop the block
column at its head and append the beat register behind the entries that remain.
The column walker runs one column ahead of the gearbox and holds the shape of the next
column: its shortened lanes ``sh``, the number of entries it takes (``Z - q -
sh`` for an information column, ``Z`` for a parity column) and its lane limit
(``Z - q`` or ``Z``). A column is popped once the gearbox holds all of its
entries, or with whatever is left once the last beat of the frame has been
appended, which fills the missing LLRs of a short frame with zeros. The popped
entries are lifted above the shortened lanes, which carry the largest positive
message, and the lanes from the limit up are zero. Block column ``c`` is written
to the RAM of partition ``c mod P`` at column slot ``c div P``.

The moves of the gearbox are decided one cycle ahead. In every cycle the next
count, the next head column and the next beat register are formed, and from them
the pop and the append of the following cycle, the entries the pop takes and the
base, which is the count left after the pop and the entry where the beat is
placed. All four are registered, so both shifts and the placement start from
flops. With the compare, the subtract and the shifts in one cycle, the path from
the column's need to the gearbox register missed setup by 1.857 ns in the
16-lane layout (``make pnr`` on commit f6aeb4d), where the gearbox nets run
around the macro pairs. The placed word and its address are registered again in
a write stage at each RAM, because the RAMs of the laid-out unit stand in
columns along the side edges, away from the gearbox.

For a column popped in cycle ``t``:

========= ========================================================================
Cycle     Work
========= ========================================================================
``t - 1`` pop, take, base and append of cycle ``t`` formed from the next register
          values and registered
``t``     the gearbox shifts down by the take and places the beat at the base; the
          head word is lifted and masked and loaded into the write stage of its
          partition with its address
``t + 1`` the word is written; after the last column of a frame whose TLAST has
          been seen, the frame's record is queued at the end of the cycle
``t + 2`` the record is at the head of the queue (``frame_valid_o``), and dj_sched
          may read the buffer from this cycle on
========= ========================================================================

A write lands at the end of its cycle, so every column of a frame is in the RAM
before its record can be handed over. A reject job writes nothing, and its
record is queued once TLAST has been seen.

Within a frame TREADY is high when the beat register is empty or is appended in
that cycle, and both terms are flops. A beat is appended while at most 64
entries more than the lane count are held, so with columns of 64 entries or
more a beat is taken in every cycle. When the last beat of a frame is taken in cycle ``b`` and ``R``
columns remain after it, the last column is popped in ``b + 1 + R`` and written
in ``b + 2 + R``, and the next frame can open in ``b + 3 + R``. With ``Z = 64``
or more ``R`` is at most 2, so a frame of the 2,048-bit code enters in at most
36 cycles and one of the 5,256-bit code in at most 87, against 64 and 144 cycles
of decoding at 8 iterations on 4 partitions.

============================== ======================= ==========================
Register                       Flops (shipped build)   Loaded
============================== ======================= ==========================
beat register                  320, a gate             every data beat
gearbox                        1,040, a gate           pop or append
count, pop, take, base, append 25                      every cycle
walker and head column         72                      open and column load
write stage, one per RAM       4 x 406, a gate each    pop into that partition
============================== ======================= ==========================

Only the write stage of the written partition is enabled, so the four copies
cost area and no clock activity over a single register.

Decoder pipeline
----------------

Every partition runs the same stages in lock step from one issue bundle. Each
stage is one register, and each stage register carries the pass context of its
column: slot, column slot, first and last column, code shape, ``k``, mode and
check node with its offset. Consecutive columns of the two slots can therefore
differ in every field.

===== ==================================================================================
Stage Work
===== ==================================================================================
I     dj_sched drives ``issue_o``; LLR, shift and edge-sign RAM reads are issued
R     α is formed in row order from the issuing slot's row state and ``k``, with the
      row's sign product as its sign
F     LLR, shifts and edge signs arrive; α is negated where the edge sign is set and
      rotated into lane order by ``(Z - s) mod Z``, one dj_shift per block row; λ is
      registered
V1    APP = λ + Σ α
V2    β = sat(APP - α), hard decision, flip flag (the flip word leaves for dj_synd)
B     reverse rotate of β and the hard decision into row order; hard decisions are
      sent to the hard-decision buffer of dj_out
C     row accumulator update (min1, min2 in exact passes, idx, sign, parity); edge signs
      written
X     pass end: sign and parity exchange, syndrome reduce, ``min2'`` formed in
      approximate passes, row state of the slot loaded
M1    full mode only: first compare level of the minimum merge
M2    full mode only: second compare level; merged minima and owner flags loaded
===== ==================================================================================

For a column issued in cycle ``t``, stage R is cycle ``t + 1`` and stage C is
cycle ``t + 6``. For the last column of a pass, issued in cycle ``t``, every
partition raises ``x_valid_o`` in cycle ``t + 7``, whether or not it was enabled
in that column, and the slot's index and sign product are loaded at the end of
that cycle, with min1 and min2 in split mode. In full mode every partition also
drives its accumulated min1 and its min2 (``min2'`` in an approximate pass) in
``t + 7``. dj_mexch registers the first compare level at the end of ``t + 7``
and the second at the end of ``t + 8``. At the end of ``t + 9`` every partition
loads the row's merged min1 and min2 with an owner flag, set in the
lowest-numbered partition whose own min1 equals the merged min1. dj_synd
registers the syndrome result, so ``synd_valid_i`` of dj_sched is high in cycle
``t + 8``. ``issue_o`` is registered, so the slot's next pass issues in cycle
``t + 9`` at the earliest, and its R stage reads the new row state in both
modes.

Every pass sends its hard decisions to dj_out in stage B, cycle ``t + 5`` for a
column issued in ``t``, and dj_out writes them into its buffer RAM in ``t + 6``
(see `Hard-decision write stage`_). Partition ``p`` raises ``hd_we_o`` only in
the column slots where it is enabled, and then ``hd_col_o`` is the column slot
``c``, so the word is block column ``c·P + p``. ``hd_data_o`` is in lane order
(bit ``l`` is lane ``l`` of that block column), with lanes at or above ``Z`` and
shortened lanes written as 0. ``hd_buf_o`` is the job's hard-decision buffer.
Each pass overwrites the words of the previous one, and the decode result
(``done_valid_o`` of dj_sched) follows the syndrome result of the last pass,
four cycles after that pass's last write leaves the partitions.

Two depths decide whether the slots alternate without a bubble. The decision
depth is the 8 cycles from the issue of a pass's last column in cycle ``t`` to
``synd_valid_i`` in ``t + 8``, after which the slot's next pass can issue in
``t + 9``. The row-state depth is the number of cycles from ``t`` to the cycle
at whose end the slot's row state is loaded, 7 in split mode and 9 in full mode,
and the next pass reads that state in stage R, one cycle after its issue. The
partner issues its pass of ``C'`` columns in cycles ``t + 1`` to ``t + C'``, so
the waiting slot follows it without a gap when the decision depth is at most
``C'`` and the row-state depth at most ``C' + 1``. The 2,048-bit code at four partitions has ``C' = 8`` and
meets both limits exactly in full mode and with two cycles to spare on the row
state in split mode. A shorter partner pass leaves a gap of the difference.

The row accumulators of a partition are shared by both slots. The last column
of one slot's pass leaves stage C one cycle before the first column of the
other slot's pass enters it, and the first column of a pass loads the
accumulators instead of updating them. Rows of block rows at or above ``Mb``
and lanes at or above ``Z`` are never enabled, so their accumulators hold the
neutral value and contribute nothing to the exchange.

Memories
--------

Every RAM sits behind ``dj_ram_1r1w`` or ``dj_ram_1rw``. Synthesis builds an
array of more than 4,096 bits from IHP SRAM macros of at most 1,024 words, tiled
into macro rows and into 32-bit (two-port) or 64-bit (single-port) columns, and
a smaller array from flops. At the slow corner a macro takes 5.2 ns (64 to 256
words) to 7.4 ns (1,024 words) from clock to data, so every macro output goes
straight into a register inside the wrapper, and the macro-row select follows
that register. A read whose enable and address are sampled at one edge gives
its data from the second edge after it, and the data is held until the next
read's data arrives. The flop arrays have the same two-cycle read latency.

The decoder's RAMs are read in stage I, and their data is used in stage F. The
sizes are those of the shipped build.

============================= ============== ============ ==================================== =========================================
RAM                           Unit           Words x bits Read in stage I when                 Use in stage F
============================= ============== ============ ==================================== =========================================
LLR buffer, one per partition dj_llrin       54 x 400     the partition is enabled             λ register
shifts                        dj_codetab_ram 288 x 168    every column                         forward rotate by ``(Z - s) mod Z``,
                                                                                               ``s`` carried on to stage B
edge signs                    dj_cnu         36 x 480     enabled and not on the first pass    negation of α
============================= ============== ============ ==================================== =========================================

The LLR buffer keeps column slot ``s`` of buffer ``b`` at ``16·b + s`` for
``s < 16`` and at ``48 + 2·b + (s - 16)`` otherwise (``32·b + s`` and
``96 + 4·b + (s - 32)`` with 2 partitions), so the read address is a bit
multiplex of ``llr_rd_buf_i`` and ``llr_rd_col_i`` rather than a multiply and
an add, because the address must reach the macros in the issue cycle and a
plain power-of-two stride would double the depth into a 256-word macro.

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

Latency
-------

A lone slot repeats its pass every ``C + 8`` cycles: the last column issues in
cycle ``t``, the syndrome result arrives in ``t + 8`` and the next pass issues
in ``t + 9``. When the other slot starts a pass of ``C'`` columns before the
result arrives, the waiting slot issues only after that pass, which adds at most
``C'`` cycles to the iteration. The specification rounds the iteration to
``C + 10`` cycles and adds ``C'`` when a partner is admitted.

Both column walks run at one block column per cycle, so the fixed part of the
port latency grows with the code's column counts rather than with its length.
The intake walker writes one column per cycle. With ``Z = 64`` or more the
stream is the slower side and at most two columns remain after the last beat,
but a frame of a few beats spread over many narrow or fully shortened columns
leaves up to ``Nb`` columns to write after it. The output walk takes one cycle
per information block column, fully shortened ones included, and one per
listed position, and the first beat leaves only once 128 bits or all ``Kout``
bits are gathered.

The cycles from the last LLR beat to the first output beat of a job that runs
alone are listed below, with ``R`` the intake columns left after the beat and
``W`` the output walk steps up to the first beat.

=================================================== ================================
Step                                                Cycles
=================================================== ================================
last beat to the first column of the first pass     ``5 + R``, with ``1 <= R <= Nb``
passes, to the cycle after the last syndrome result ``iters·(C + 8)``
decode result to the head of dj_out                 1
output walk, read, alignment, gearbox, output beat  ``W + 4``, with ``1 <= W <= Kb + |F|``
=================================================== ================================

The sum is ``iters·(C + 8) + 10 + R + W``. With ``Nb <= 72``, ``Kb <= 71`` and
``|F| <= 8`` the constant part is at most 161 cycles, one more than the figure
of the specification, because of the write stage of the intake. The
specification's ``C + 10`` per iteration leaves two cycles of margin per pass,
and a decodable job runs at least one pass, so the bound still holds. A reject
job writes nothing, so its latency is unchanged. The reference codes need 13 cycles
(``R = 1`` and ``W = 2`` at ``Z = 73``). The worst case is a code with a small ``Z`` and 72
block columns, where both walks run over every column.

Approximate second minimum
--------------------------

Every job runs with the exact check node described above or with an
approximate one, chosen per job at the push. The approximate check node follows
the probabilistic min-sum of "A Fully-Parallel LDPC Decoder Architecture Using
Probabilistic Min-Sum Algorithm for High-Throughput Applications". It saves the
power of the second-minimum search in the accumulators and takes the same
cycles as the exact check node. A job on the exact check node decodes, and
enables its clock gates, exactly as in release 1.0.

An approximate pass accumulates only min1, idx, the sign product and the
parity of each row. The second minimum is derived from the first as
``min2' = min(min1 + d, M)``, with ``M = 2^(W-1) - 1`` and ``d`` the offset of
the job's mode in the bank bound to the job.

============ =====================================================================
Unit         Work
============ =====================================================================
dj_jobq      resolves the check node at the push into ``approx`` of ``dj_job_t``
             (check field 2, or 0 with the default bit of the bound bank), and
             makes a reject job of check field 3
dj_codetab   holds ``d_split``, ``d_full`` and the default bit of parameter index 4
             for every bank and drives them on ``code_o``
dj_sched     copies ``approx`` into the slot at admission and takes ``d`` there
             like ``k`` (``d_full`` for a full-mode job, ``d_split`` otherwise),
             then sends both in ``dj_issue_t`` with every column of every pass
dj_part      carries ``approx`` and the offset, limited to ``M``, through the
             pipeline with every column, and holds a copy of both per block row
             at stage X
dj_cnu       leaves the min2 field alone in stage C and forms ``min2'`` in stage X
dj_agen      unchanged
dj_mexch     unchanged
============ =====================================================================

The check node travels with every column next to the slot and mode bits, so
the two interleaved slots can run different check nodes and modes, and a pass
of each can be in flight at once. The first column of an approximate pass loads
the neutral value into min1, idx, sign and parity as an exact pass does, and
leaves min2 alone. dj_part limits the offset to ``M`` at issue, so that the
offset in the pass context is a magnitude and stage X needs only a
magnitude-wide adder with its carry.

Accumulator gates
~~~~~~~~~~~~~~~~~

The accumulators of each block row in dj_cnu have two clock gates.
``u_min2_gate`` clocks the min2 field, ``LANES·(W - 1)`` flops, and
``u_acc_gate`` clocks min1, idx, sign and parity. In an exact pass both are
enabled together, in the same cycles as the single accumulator gate of release
1.0, so the activity of an exact job is unchanged. In an approximate pass
``u_min2_gate`` stays off. The β input of the min2 compare is then forced to
zero and the select that moves min1 into min2 is held low, so the min2 compare
and its multiplexer see no β traffic while their flops are not clocked.
Assertion ``min2_idle_in_approx`` checks that no ``u_min2_gate`` enable fires
while stage C carries an approximate pass, and assertion ``min2_held_in_approx``
that no min2 flop changes at the end of such a cycle, which also catches a min2
flop clocked by the wrong gate. The min2 field is stale after an
approximate pass, so the assertion that the accumulators are ordered at the
exchange (``accumulators_ordered_at_exchange``) applies to exact passes only.

Partition ``p`` is enabled in column slot ``c`` when ``c·P + p < Nb``, so a
pass makes exactly ``Nb`` column updates over all partitions, and each update
enables the accumulator gates of the ``Mb`` used block rows. Nothing else that
the activity (see `Activity`_) counts depends on the check node. At 8
iterations without early termination the activity of an approximate frame is
therefore that of an exact frame on the same code less

``D = 8·Nb·Mb·LANES·(W - 1)``

where ``LANES`` is the lane count of the build, because a row's gate clocks
every lane whatever ``Z`` is. With early termination the two frames can run
different numbers of iterations, and no such relation holds.

Second minimum at the exchange
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At stage X an approximate pass replaces the accumulated min2 by ``min2'``.
dj_cnu adds the limited offset to min1 and takes ``M`` when the sum carries out
of the magnitude width. Both terms are at most ``M``, which is all ones in
that width, so a carry means a sum above ``M``, and a sum without carry is at
most ``M``. In split mode the row-state load of stage X writes ``min2'`` as the
row part's min2, so stage R and dj_agen see an ordinary row state. In full mode
each partition drives ``min2'`` to dj_mexch in place of its accumulated min2,
and the merge is unchanged. The row's min2 is then the smaller of ``min2'`` of
the owner and the min1 of every other partition.

The adder, its clamp and the select lie between the accumulator flops and the
partition's ``min2_o`` port, which is in the logic class of the port budgets
(see `Port budgets`_).

The flag and the offset reach the adders from registers of their own, one pair
per block row, which dj_part loads together with the stage X context. Each copy
drives the ``LANES`` adders and selects of its own row. A single register would
drive every row lane of the partition (6 block rows of 80 lanes in the shipped
build), and at 4 lanes the worst setup path of the partition layout
(``make pnr``) already ran from the stage X context through the adder to
``min2_o``. The row-state load of split mode and the offer to dj_mexch in full
mode take ``min2'`` from the same adder, so the copies serve both. The flop
processes of the copies carry a keep attribute, because synthesis merges equal
flops otherwise.

============== =================== ===========================================
Register       Bits                Drives in its own block row
============== =================== ===========================================
``x_approx_q`` one per block row   the ``min2'`` select and the operand gate
``x_offset_q`` ``W - 1`` per row   the adder's offset input
============== =================== ===========================================

The min1 operand of each adder is ANDed with the row's flag copy, so it is
zero while the stage X context holds an exact pass, and the adder does not
follow the accumulator updates of exact passes. The copy holds the last pass
end of either slot, so after an approximate pass end the adder follows min1
until the next exact pass end. Nothing that the activity counts changes, and
the decoded results are the same.
Assertion ``x_copy_matches_context`` checks that every copy equals the stage X
context, and assertion ``offset_adder_idle_in_exact`` that the operand is zero
while the row's flag copy is low.

The accumulators keep the specification's rule for idx, so a magnitude replaces
min1 only when it is strictly smaller. In an exact pass that rule cannot be
seen, because a tie makes min1 equal min2. In an approximate pass with
``d > 0`` the edge that idx names receives ``min2'``, which is larger than the
min1 of its tied partner unless min1 is ``M``, so an update on less-or-equal
would differ from the specification. A tie across partitions in full mode stays
invisible, because the tied partition that is not the owner offers its min1 and
the merged min2 then equals min1. The owner rule of the lowest-numbered
partition therefore gives the same messages as the block-column order of the
specification.

Offsets
~~~~~~~

A commit does not check the offsets. Every value of the 5-bit fields gives a
valid row state through the clamp, and a table that committed in release 1.0
still commits.

The code builder chooses ``d_split`` and ``d_full`` of every case at the case's
``k`` and ``llr_shift``, with 4 partitions (2 for a code of fewer than 8 block
columns), 5-bit messages and a limit of 8 with early termination. Starting at
7 dB, Eb/N0 is lowered in steps of 0.25 dB until the exact decoder fails at
least 3 of 100 frames. At that point 900 frames are decoded with the offsets 0,
2, 4, 6, 8, 11 and 15 and then the two neighbours of the best one. The fewest
frame errors win, then the fewest iterations, then the smaller offset. In split
mode the best offsets lie at or just below ``M`` on every code but s8, so the
estimate is nearly the constant ``M``. The chosen offsets are 14 in split mode
on both reference codes, and 9 (2,048 bits) and 10 (5,256 bits) in full mode.

Output packing
--------------

dj_out and dj_enc_out each walk their block columns and issue one RAM read per
step, which enters a stage B register. Both hand their words to dj_beat_pack,
which packs the kept lanes of consecutive words into 128-bit beats. Each word
comes with its lowest kept lane, its number of kept lanes and flags for the first
and last word of a frame or codeword. These travel with stage B, but the word
itself leaves the RAM wrapper's output register one cycle later, in the first
cycle of stage W, and is held there only until the next read lands. The walk
issues a read only while stage B is empty or moving on, so no read lands before
stage W has taken the word before it.

===== ================================================================================
Stage Work
===== ================================================================================
W     the word arrives from the RAM in the first cycle and is registered if stage C is
      still full, because the next read can land in the following cycle
C     the word is shifted down by its lowest kept lane, masked to its count and registered
G     the bits are placed above those held in the accumulator (at most 127), and a beat
      is loaded into the output register once 128 bits are gathered or the last word
      arrives
===== ================================================================================

The first word of a frame or codeword starts from an empty accumulator. When the
last word completes a beat and leaves bits over, those bits follow as a last beat
of their own (the flush) as soon as the output register is free. The output
register holds a beat until TREADY, and with TREADY high the packer takes one
word per cycle. dj_out sends the single all-zero beat of a reject job through
``zero_beat_i``, which may be raised only while ``idle_o`` is high. dj_enc_out
ties it low.

================================= ========= ============================================================
Port                              Direction Meaning
================================= ========= ============================================================
``b_valid_i``, ``b_ready_o``      in, out   handshake of the stage B item
``w_word_i``                      in        the word of the item that entered stage W in the previous
                                            cycle, in lane order
``b_lo_i``, ``b_count_i``         in        lowest kept lane and number of kept lanes of the B item
``b_first_i``, ``b_last_i``       in        first and last word of a frame or codeword
``zero_beat_i``                   in        loads an all-zero beat with TLAST set
``beat_valid_o``, ``beat_data_o`` out       TVALID and TDATA of the stream
``beat_last_o``                   out       TLAST of the stream
``beat_ready_i``                  in        TREADY of the stream
``idle_o``                        out       no word in stages W and C, no flush pending and no beat held
================================= ========= ============================================================

Encoder
-------

The encoder computes the circulant part ``c0`` with one shift-and-accumulate
engine per information block column. An engine holds its column's ``Z``
information bits and rotates them by one lane within ``Z`` every cycle. In
cycle ``t`` of a codeword dj_enc_core reads generator row ``t`` from dj_codetab_ram,
which holds ``g(j,m)[t]`` for every ``j`` and ``m``, and every engine adds its
rotated column into parity accumulator ``m`` wherever its bit is set. After
``Z`` rows the accumulators hold ``c0``. There are ``Nb - 1 = 71`` engines,
because a loadable code with ``Mb = 1`` has 71 information block columns.

Codeword flow
~~~~~~~~~~~~~

1. dj_enc_in opens a codeword on a start beat naming a valid slot, binds the
   slot's active bank (``acquire_o``) and registers the code shape. The binding
   and the three error events (stray beat, invalid slot, wrong length) leave
   dj_enc_in from flops one cycle after their beat, because they are decoded
   from the input beat and would otherwise reach dj_codetab and dj_regs late in
   the cycle. The gearbox cuts the information bits into block columns, one
   column per cycle, with the shortened lanes zero, and writes each column both
   into the engines' staging register and into the information RAM of
   dj_enc_out. The trailing ``|F|``
   bits are kept as the user's bits for the positions F. The record is handed
   on once every column is written and TLAST has been seen. The width of the
   next column and the next cycle's TREADY are computed from the next gearbox
   state and registered, so ``s_enc_ready_o`` comes from a flop through the
   state multiplexer only, because a source may use it combinationally.
2. dj_enc_core takes the record when the engines are free, loads every engine
   from staging in one cycle and runs ``Z`` generator rows.
3. The accumulators move to the fix register. Each listed position whose bit in
   ``c0`` differs from the user's bit is marked, and the marked dense rows are
   read one per cycle, from the cycle after the move, and added. Meanwhile the
   engines run the next codeword. The read request (``dense_rd_en_o`` and
   ``dense_rd_row_o``) leaves flops, because it drives macro addresses in
   dj_codetab_ram, so the lowest marked row is picked from the next cycle's
   marks one cycle ahead. Assertion ``read_request_ahead`` checks that the
   request equals what the present marks select.
4. dj_enc_out walks the information columns from its RAM (lanes ``sh(j)`` to
   ``Z - q - 1``) and then the parity columns from the fix register, packs the
   bits into 128-bit beats and releases the bank (``release_o``) from a flop in
   the cycle after the last beat is transferred, so the reference count drops
   at the end of that cycle, as for dj_out. The fix register is given back when
   its last column has been read.

The information RAM holds three codewords (intake, engines, output), which is
enough because a codeword enters only after the engines have taken the one
before it, and the engines take a codeword only when the fix register will be
free for the codeword they leave.

Engine pipeline
~~~~~~~~~~~~~~~

===== ==============================================================================
Stage Work
===== ==============================================================================
I     generator row ``t`` is read (``gen_rd_*``); row 0 of a codeword can follow row
      ``Z - 1`` of the previous one in the next cycle
G     the macro reads the row into the RAM wrapper's capture flops
T     the wrapper's macro-row select and the route across dj_codetab_ram into its port
      register; on row 0 every engine ``j < Kb`` loads from staging
E     the row is masked to ``j < Kb`` and ``m < Mb``; each accumulator adds the XOR over
      engines of generator bit and engine column; engines rotate by one lane
===== ==============================================================================

The three cycles after the read each have a budget of their own. The generator
RAM (1,280 words, two rows of 1,024-word macros) takes up to 7.4 ns from clock
to data at the slow corner, so stage G is given entirely to the macro and ends
at the wrapper's capture flops. Stage T is spent inside dj_codetab_ram on the
row select and the wire to the port register (see `Code parameters`_). Stage E
starts from that register, whose port is in the field class (the register sits
between the macros, far from the pins), so dj_enc has 6.917 ns for the mask, the
sums and the accumulator update, with no register of its own for the row. Every
sum is a balanced XOR tree over the 71 engines. The
RAM is read in every cycle of a codeword, so in stage E of row ``t`` the port
holds row ``t``. On row 0 the accumulators load the sum instead of adding to it,
and in that cycle the previous codeword's accumulators move to the fix register.

The engines load in stage T of row 0, three cycles after they take the record.
When two codewords follow without a gap, the previous codeword's last row is in
stage E in that cycle and needs the engines unchanged until its edge. The first
column of the next codeword can reach staging in that same cycle at the
earliest, and it lands at the load edge, so the engines still take the column
before it.

Clock-gate enables
~~~~~~~~~~~~~~~~~~

A clock gate checks its enable against its own clock pin, which the clock tree
reaches earlier than the flops behind the gate, so the enables in dj_enc_in and
dj_enc_core are taken from flops through a few gates. dj_enc_core works out
every start condition except the record's valid and ``enc_hold_o`` one cycle
ahead into a flop. The stage I record is enabled whenever a record waits and the
engines and the fix register allow a start. ``enc_hold_o`` arrives late, so it
is left out of that enable and keeps the record's old value at the flops
instead. Each engine is enabled by a flag of its column that is registered with
the stage T record.

dj_enc_in registers whether the gearbox takes a column in the next cycle. Its
bit store is enabled by every beat offered while the intake can take one, ahead
of the reset term of TREADY and the start and slot checks, and a beat that those
checks refuse leaves the store unchanged. The shape registers leave out only the
reset term.

Throughput
~~~~~~~~~~

With the input always valid and the output always ready, a codeword takes ``Z``
cycles in the engines, about ``Kb + 2`` cycles in the intake and ``Kb + Mb + 5``
cycles in the output, plus up to ``|F| + 4`` cycles of dense rows, which are
read one per cycle and added in the third cycle after their read. The output
holds the fix register until its last parity column, so a code whose output walk
is longer than ``Z`` runs at the output's rate.

====================================== ===================== ==========
Code                                   Bound by              Target
====================================== ===================== ==========
2,048 bits, Z = 64, Nb = 32, Mb = 6    engines, 64 cycles    72 cycles
5,256 bits, Z = 73, Nb = 72, Mb = 6    output, about 81      160 cycles
====================================== ===================== ==========

Host writes
~~~~~~~~~~~

The generator and dense-row RAMs are single-ported, and the encoder has them
first. dj_codetab raises ``enc_hold_o`` while a host write to either RAM that
passed its range and busy checks is waiting, from the cycle after that check up
to its decision, and the encoder then starts no new codeword. ``enc_busy_i`` is
high while generator rows of a codeword are being read, while dense rows are
still to be read and in the cycle a codeword moves into the fix register. The
write is offered to dj_codetab_ram in a cycle with ``enc_busy_i`` low and
decided in the next cycle if ``enc_busy_i`` is still low, so it is taken at the
gap between two codewords, and its response follows. It lands in the cycle
after the decision, which is free of encoder reads, because the hold keeps a
codeword from starting in the decision cycle, a generator read follows a start
by one cycle, and a dense-row read follows a move, which raises
``enc_busy_i``, by one cycle. A read that is still in flight when
``enc_busy_i`` falls is not disturbed, because its row reaches the port
register of dj_codetab_ram two cycles after the read, before the earliest
landing.

The wait is counted from the cycle ``A`` in which the later of the AW and W
transfers is accepted. The request reaches dj_codetab in cycle ``A + 1`` and is
checked in ``A + 2``, and the hold acts from ``A + 3``. The last codeword to start
may therefore start in ``A + 2``, and its ``Z`` generator reads end ``Z`` cycles
later.
The codeword before it, if still in the pipeline, fills the accumulators at most
four cycles after that start. A codeword starts behind another only while the
fix register is free, so that one moves at once and reads its dense rows, at
most eight, in the following cycles. The last codeword cannot move before the
fix register is free again, which takes the end of those reads, three cycles of
read pipeline and the output's take of the parity, so ``enc_busy_i`` is low for
at least two cycles in between. The write is decided in the first cycle from
``A + 3`` with ``enc_busy_i`` low in it and in the cycle before, its ready is
high in the next cycle, and its response is valid one cycle after that. A move
can follow a single cycle with ``enc_busy_i`` low, and the offer made in that
cycle then lapses and the write waits behind the move's dense rows.

This relies on two starts being at least ``Kb + 3`` cycles apart, the shortest
intake of a codeword, so that with ``Kb`` of 2 or more the codeword two ahead of
the last start has moved before that start. Every code of a build of four
partitions has ``Kb`` of at least 2 (``Nb`` of at least 8, ``Mb`` of at most 6).
A build of two partitions also accepts ``Kb = 1``. A codeword can then start in
the cycle the codeword two ahead moves into the fix register, the one between
waits in the accumulators for the output, and its move and dense rows can
follow the rows of the last codeword.

================================ ================ =======================
Build                            Kb of its codes  Longest wait (cycles)
================================ ================ =======================
four partitions, as shipped      2 or more        ``max(Z + 6, 18)``
two partitions                   1 or more        ``max(Z + 16, 18)``
================================ ================ =======================

SymbiYosys proved both figures on a build of 16 lanes for any input stream,
output backpressure and table contents (``make formal``, proofs tabwait and
tabwait1, under Formal proofs in the Darjeeling-LDPC verification plan). Its
covers reach both terms of ``max(Z + 6, 18)``, and with ``Kb = 1`` a wait
longer than that. Those runs predate the registered dense-row read request of
dj_enc_core. The request issues every read in the same cycle as before, but no
run of the two proofs on the present RTL is recorded.

Storage
~~~~~~~

The figures are for 80 lanes.

============================ ========================== ===================================
Group                        Size                       Enabled
============================ ========================== ===================================
input bit store              208 flops                  beat taken or column cut
staging                      71 x 80 flops, a gate each column write
engines                      71 x 80 flops, a gate each load, and rotate on rows 0 to Z - 2
accumulators                 6 x 80 flops, a gate each  every row, block rows below Mb
fix register                 480 flops                  move and each dense row
codeword records             five records               once per codeword
information RAM              213 x 80, two-port         one write and one read per column
output packing               80 + 80 + 127 + 128 flops  as in dj_out
============================ ========================== ===================================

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

The write stage of dj_out is the exception. Its address and data registers (4 x
87 flops in the shipped build) take the ungated clock with a load enable, see
`Hard-decision write stage`_, so their clock runs in every cycle and the
activity figure does not count them. The hard-decision RAM writes behind them
are counted as before.

Layout
------

The block is laid out unit by unit with the stock OpenROAD flow for IHP SG13G2
(``make pnr``), from one flow configuration and one constraint file at
10.417 ns. A parent unit is laid out whole, so the paths between its own units
are placed and routed too: dj_part with its rotate networks, dj_vnu, dj_agen and
dj_cnu, and dj_enc with dj_enc_in, dj_enc_core and dj_enc_out. The FIFO, RAM
wrappers, clock gate and reset synchronizer are laid out inside the units that
use them. The partition, dj_enc, dj_mexch and dj_llrin are laid out with fewer
lanes and every other field of the build at its shipped value, because runs at
larger sizes did not finish on older RTL. In ``make pnr`` on commit c00610d the
partition at 10 lanes, dj_enc at 16, dj_mexch at 24 and dj_llrin at the shipped
size were still in detailed routing after 100 minutes, with tens of thousands
of violations left. At 20 and 24 lanes dj_llrin stopped the global router of
the installed OpenROAD with a heap underflow (GRT-0183) while it rerouted the
macro read data nets in the repair that follows global routing, and without
that repair the 24-lane dj_llrin was still in detailed routing after 51 minutes
(``make pnr`` on commit 8ae9478). The RTL of both commits is older than the
present tree, and the larger sizes have not been run on the present RTL.

dj_llrin is therefore run at 16 lanes, the fewest at which its LLR RAMs are
still SRAM macros (three per RAM). At that size the repair after global routing
is kept, because without it the gearbox nets, which detour around the macro
pairs, missed setup by 2.75 ns after global routing (``make pnr`` on older
RTL). Repaired to the slew and capacitance limits of the library, single-drive
multiplexers on those nets still missed setup by 2.25 ns after detailed routing
(``make pnr`` on commit a145df5). The nets of dj_llrin are therefore repaired to
half those limits, and its gearbox then meets setup (``make pnr`` on commit
ebfb41c).

=========== ===== ============================== ==========================================
Unit        Lanes Last finished layout           Shipped size (whole-block synthesis)
=========== ===== ============================== ==========================================
dj_part     4     19,149 cells                   319,984 cells, 15 SRAM macros
dj_enc      8     27,706 cells                   127,502 cells, 3 SRAM macros
dj_mexch    8     11,509 cells                   94,543 cells
dj_llrin    16    22,217 cells, 12 SRAM macros   33,054 cells, 52 SRAM macros
=========== ===== ============================== ==========================================

The layout counts are standard cells after floorplanning, before any repair or
clock tree buffer, from the last finished run of ``make pnr`` on commit 8fa2e08
(dj_enc), a145df5 (dj_mexch), ebfb41c (dj_llrin) and 9300af3 (dj_part). The
shipped sizes come from ``make synth`` on the tree named under Measured results
in the README.

Synthesis leaves a buffer on most pass-through wires, and the flow removes every
buffer of the netlist before placement, so that repair buffers only the nets
that need it. Note that a RAM wrapper keeps an array of 4,096 bits or fewer in
flops, so the reduced partition and encoder contain no SRAM macro. The macro
floorplan is exercised by dj_codetab_ram (28 macros) and dj_out (12 macros) at
the shipped size and by dj_llrin at 16 lanes (12 macros).

The core is filled to 35% with a margin of 25 µm, because the core ring of the
platform leaves its via stacks within spacing of the edge pins at the default
margin. Most of the area of dj_codetab_ram, dj_llrin and dj_out is SRAM macros,
so their core is sized to the macros with their halos and the edge channel
instead. dj_codetab_ram is filled to 50%, and dj_llrin to 40%, because its short
macros double in area with their halos. The cells of dj_codetab_ram are placed
at a density of 0.62 for wire length and timing only, because with
routability-driven placement the overflow swung between 0.50 and 0.60 for over
5,000 iterations without converging (``make pnr``). dj_out is filled to 30%,
because the macro placer found no arrangement for it at 50% and global routing
failed with congestion at 40%. dj_codetab holds no macro and takes the default
fill.

=============== ======== ====== ========== ===============================
Unit            Build    Macros Macro area Cells after floorplanning
=============== ======== ====== ========== ===============================
dj_codetab_ram  shipped  28     5.34 mm²   14,092 (commit 9300af3)
dj_llrin        16 lanes 12     0.63 mm²   22,217 (commit ebfb41c)
dj_out          shipped  12     1.16 mm²   11,305 (commit 9300af3)
=============== ======== ====== ========== ===============================

The macro area is the sum of the macro outlines in the LEF views of the SRAM
macros. The cell counts come from ``make pnr``. No cell area of these units is
given (README, section Known issues).

The other units contain no macro at the sizes they are laid out at. The pins may
sit on every track of all four edges, because the exchange units have more pins
than every second track can take (6,347 on the 24-lane dj_mexch). In dj_sched,
dj_synd, dj_jobq, dj_regs and the 8-lane dj_mexch and dj_enc the router then
left spacing violations between the clock net and the data pins beside the clock
pin, so there the clock pin is placed first, in the middle of the bottom edge,
with no other pin within 5 µm of it. The macros are fenced away from every edge,
which leaves a channel of a twentieth of the core side, and at least 60 µm,
between the pins and the nearest macro for the pin nets to reach the logic. The
macro placer does not keep the macros of dj_codetab_ram inside that fence but
sets them against the core edges, where the pin nets can cross them only on
Metal5 and global routing congested over them. Its 28 macros are therefore
placed by the flow in three columns in the middle of the core. The pins of a
macro lie along one long side, so two macros are stacked with their pin sides
facing a 100 µm channel, and neighbouring pairs meet back to back. Elsewhere
each macro keeps a halo of 30 µm. The supply pins of a macro are vertical Metal4
bars, which Metal5 stripes cross and join to the TopMetal1 grid, and VDDARRAY!
is tied to VDD.

The dj_out macros are placed at fixed positions rather than by the macro placer.
The pins of a macro lie along one long edge, and the placer sets two macros with
those edges facing each other across a channel of two halos, where no cell can
be placed. The pin nets of the pair then run along the channel to its ends, and
global routing overflows there (``make pnr``). The 12 macros are instead placed
in two columns along the side edges, each a stack of three pairs set back to
back, so that every pin edge faces a band of cells. Inside the macro fence the
bands between the pairs are four times as high as the outer bands, and the outer
bands continue through the edge channel to the die edge. A macro
blocks Metal3, so no pin is placed on a side edge in front of a pair, and the
side pins reach the logic through the bands. The macro placer finds no
arrangement for the 12 macros of the 16-lane dj_llrin either, so they are placed
in the same two columns, RAMs 0 and 1 on the left and RAMs 2 and 3 on the right,
with the side pins kept off the spans in front of the pairs.

The clock tree of dj_codetab_ram pairs macros within 300 µm, which shortens the
wire from each leaf buffer to its macros.

Hold is repaired with a margin of 0.2 ns, and of 0.1 ns in dj_jobq (README,
section Known issues). The pushes of dj_jobq and the admissions of dj_out enter
capture registers, which take the hold padding of the inputs. The fast-corner
libraries of the macros (1.32 V, -55 °C) ask for 0.34 to 0.64 ns of hold on
their address and data pins. Hold repair pads a path from a port straight to a
macro pin for that, and at the slow corner the padded path then misses setup.
The hard-decision writes therefore enter a register at the edge of dj_out, and
the dense-row read request leaves flops in dj_enc_core, whose row is picked one
cycle ahead from the next pending set, so it arrives early in the flop class.
The write port and the shift read request of dj_codetab_ram still reach its
registers and the shift RAM through logic (README, section Known issues).

dj_out is repaired to the shared 0.2 ns, because repair to 0.4 ns after clock
tree synthesis reaches the buffer limit with the write-stage inputs and the
macro data pins both padded (``make pnr`` on commit e180920).

A unit passes when every net is routed, the detailed router reports no
violation, and the extracted netlist, timed against the unit's own routed clock
tree as described under Port budgets, has no negative setup, hold, recovery or
removal slack at either the slow corner (1.08 V, 125 °C) or the fast corner
(1.32 V, -40 °C for the standard cells and -55 °C for the SRAM macros). A check
that is missing or times no endpoint at either corner fails the run. A run also
fails when the flow exits with an error, its final report does not finish, or
any of its reports is missing or cannot be read. The reset reaches every flop of
a unit by one unbuffered net until placement repair builds its tree, so the
reset port and every asynchronous reset pin are false paths through placement.
The flow drops both exceptions before clock tree synthesis, so the timing repair
of that step and of every later one sees recovery and removal. The report of
each run lists the worst slack of every check at each corner with the number of
endpoints checked.

Port budgets
~~~~~~~~~~~~

Cutting the block at unit ports turns every path between units into one check in
each unit. Every net between units has a deadline, the time after the clock edge
by which the sender drives its port. The sender gets the rest of the period as
its output delay, and every receiver gets the deadline plus a wire allowance of
1.0 ns as its input delay. For an output delay O and an input delay I of one
net, (T - O) + 1.0 ns + (T - I) = T, so the two units and the top-level wire
share one period. The allowance covers the route between units that exchange a
signal in one cycle and sit side by side, with its repeaters and the few
top-level gates (the idle AND and the LLR read enable). It is not checked until
a top-level layout exists (README, section Known issues). The constraint file
lists every net with its deadline and stops the flow on a unit port that has
none.

Deadlines count from the clock at the flops. The top-level clock tree must be
balanced so that the latest flop or macro clock pin of every unit is reached
at the same time, within 0.1 ns at the slow corner and 0.05 ns at the fast
corner. That skew is not budgeted apart and comes out of the clock uncertainty
(0.25 ns for setup, 0.05 ns for hold). Every port budget of a unit is
therefore referenced to a virtual clock whose source latency is the insertion
delay of the unit's own routed tree. That figure is the largest latency to a
flop or macro clock pin on the rising edge, including the internal clock
latency of the macros, and it is taken at the slow and at the fast corner. A
unit with a deep tree pays nothing for it at its ports, while its earlier
flops capture inputs earlier and launch outputs earlier by the skew within the
unit.

The flow drops the network latency of a virtual clock after clock tree
synthesis, so the figure is given as source latency, which every later stage
keeps. The timing reports show it in the line ``clock network delay`` below
``clock clk_io (rise edge)``, at the start of a path from an input and at the
required time of a path to an output. One source latency applies at both
corners, so the slow figure is set, and every minimum delay is moved by the
difference between the slow and the fast figure, which references hold to the
fast tree. At the slow corner the same minimum delays place the hold split at
the fast figure rather than the slow one. A receiver's inputs then carry that
difference as extra hold (up to 1.1 ns in dj_out, from its two figures in the
table below), and a sender's outputs are released from it by the same amount, so
sender and receiver still meet at one point. The constraint file has one mode
for both corners, so the split cannot follow each corner's own figure. A reduced
build has a tree of its own, so its figure is kept apart and named by its build.
The constraint file stops the flow on a unit without a figure.

The routed tree is faster than the estimate of the clock tree step, most of
all at the fast corner, and its earliest flops move less than its latest, so a
run is judged against the figure of its own routed tree.

The steps of a run time the ports against the figure in the constraint file,
normally the routed figure of the unit's previous run. The final report then
takes the figure of the run's own routed tree, to the picosecond, on the
extracted parasitics and times the design against it. The port budgets of the
constraint file are read again with that figure in place of the table entry, the
clock is set to propagated, and the reset exceptions are dropped as before clock
tree synthesis. The uncertainties, the deadline classes and the wire allowance
are unchanged. Read with the figure of the table, the same procedure reproduces
the timing of the constraints the flow carried through the run, line for line.
The routed figure is copied into the table before the next run of the unit, so
that the repair steps of that run work against nearly the figure its result is
timed against.

============================ ====================================================
Report                       Contents
============================ ====================================================
``6_corners.rpt``            Worst slack and number of timed endpoints per check
                             and corner against the routed figure, which decide
                             the run
``6_corners_sdc.rpt``        The same against the figure of the constraint file.
                             Its slacks do not decide the run, but a run whose
                             report lacks a check fails
``6_routed_latency.rpt``     Routed figure at the slow and at the fast corner
``6_clock_latency.rpt``      Latency of the routed tree per corner and edge
``6_setup_<corner>.rpt``     Failing setup paths at that corner
``6_hold_<corner>.rpt``      Failing hold paths at that corner
``6_recovery_<corner>.rpt``  Worst recovery paths at that corner
``6_removal_<corner>.rpt``   Worst removal paths at that corner
============================ ====================================================

The path reports are taken against the routed figure as well. No hook of the
flow adds a signal net or a cell, so every buffer of a layout comes from the
repair and clock tree steps of the stock flow. The hooks place the pins and the
macros, define the power grid, drop the reset exceptions and write reports.

The constraint file holds the figures below. A figure from the clock tree step
(report ``4_clock_latency.rpt``) is kept until the unit is run again.

============== ======== ============= ============= ===========================
Unit           Build    Latency, slow Latency, fast Routed tree of
============== ======== ============= ============= ===========================
dj_regs        shipped  0.590 ns      0.261 ns      ``make pnr`` on 9300af3
dj_codetab     shipped  0.780 ns      0.389 ns      ``make pnr`` on 9300af3
dj_codetab_ram shipped  2.087 ns      1.130 ns      ``make pnr`` on 9300af3
dj_jobq        shipped  0.656 ns      0.297 ns      ``make pnr`` on 9300af3
dj_stats       shipped  0.582 ns      0.275 ns      ``make pnr`` on a145df5
dj_out         shipped  2.001 ns      0.923 ns      ``make pnr`` on 9300af3
dj_synd        shipped  0.827 ns      0.381 ns      ``make pnr`` on 9300af3
dj_sched       shipped  0.408 ns      0.187 ns      ``make pnr`` on 9300af3
dj_part        4 lanes  1.227 ns      0.556 ns      ``make pnr`` on 9300af3
dj_mexch       8 lanes  1.020 ns      0.456 ns      ``make pnr`` on a145df5
dj_enc         8 lanes  1.557 ns      0.688 ns      ``make pnr`` on 8fa2e08
dj_llrin       16 lanes 1.765 ns      0.950 ns      ``make pnr`` on ebfb41c
============== ======== ============= ============= ===========================

Every figure is the largest latency of the routed tree of the unit's last
finished run, named by the commit that run read.

A net takes the deadline of its sender's class, which follows from the logic
after the sender's flops in synthesis.

====== ======== ============================================== ==================
Class  Deadline Sender                                         Left for receiver
====== ======== ============================================== ==================
flop   1.5 ns   a flop, or a multiplexer between flops (up to  7.917 ns
                0.8 ns after the clock in synthesis)
logic  3.0 ns   a few gates after flops (up to 2.2 ns)         6.417 ns
late   4.5 ns   deeper logic after flops (dj_part ``flip_o``)  4.917 ns
field  2.5 ns   a flop beside a macro field (dj_llrin          6.917 ns
                ``llr_rd_data_o``, dj_codetab_ram
                ``gen_rd_data_o`` and ``dense_rd_data_o``)
====== ======== ============================================== ==================

Where a path runs through a unit from an input to an output in the same cycle,
the output's deadline is the input's arrival plus a share for the logic between
them, so a chain of units still fits one period. These are the chains, with the
deadline of each net along the path.

======================== ===============================================================
Deadlines (ns)           Path
======================== ===============================================================
3.0, 4.9                 dj_jobq ``full_o``, dj_regs ``sq_push_o``
1.5, 4.0                 dj_jobq ``cq_count_o``, dj_regs ``cq_pop_o``
2.5, 5.0                 ``s_llr_i``, dj_llrin ``job_ready_o``
3.0, 5.0, 5.5, 5.0       dj_llrin ``frame_valid_o``, dj_sched ``adm_valid_o``,
                         ``frame_ready_o`` and ``idle_o``
3.0, 6.5                 dj_part ``sign_o``, dj_synd ``sign_o``
======================== ===============================================================

The answers of the code table, the statistics read address and enable, the
statistics read data, the encoder error events and the encoder bank binding and
release leave flops, so ``tab_req_ready_o``, ``tab_rsp_err_o``, ``enc_hold_o``
and the RAM write port (``ram_wr_valid_o`` and its fields) of dj_codetab,
``stats_addr_o`` and ``stats_rd_o`` of dj_regs, ``rd_data_o`` of dj_stats and
``stray_err_o``, ``code_err_o``, ``len_err_o``, ``acquire_o``,
``acquire_code_o``, ``acquire_bank_o``, ``release_o``, ``release_code_o`` and
``release_bank_o`` of dj_enc are in the flop class, with its generator and
dense-row read requests, and so are the bank binding and ``reject_o`` of
dj_jobq. So are the posts of dj_out at the end of a job (``hd_free_o``,
``hd_free_buf_o``, ``cq_push_o``, ``cq_entry_o``, ``stat_valid_o``, ``stat_o``
and the bank release), which leave flops one cycle after the last output beat,
and its admission ready ``adm_ready_o``. The hard-decision writes of dj_part
(``hd_we_o``, ``hd_buf_o``, ``hd_col_o`` and ``hd_data_o``) are in the flop
class too, and in dj_out they meet only the write stage. The LLR read data of
dj_llrin leaves a flop too, but that flop sits beside the macro field of the
unit, far from the pins, so it has a class of its own with a deadline of 2.5 ns.
The receiving flop in dj_part takes ``llr_i`` straight in and keeps 6.9 ns of
the period. The generator and dense-row port registers of dj_codetab_ram sit in
the channels between its macros, far from the die edge, and are in the same
class. In ``make pnr`` of the 16-lane dj_enc, its generator row path took 4.8 ns
from the port to the accumulator flops after global routing.

The dj_synd ``sign_o`` deadline of 6.5 ns comes from layout. Its two XNOR
levels from ``sign_i`` reach across the unit and took 1.76 ns after clock tree
synthesis (``make pnr``), while dj_part takes ``sign_i`` straight into flops.

The block ports keep the budgets of the block constraint file with no wire
allowance, counted from the same virtual clock, because each group sits beside
the unit that owns it: AXI4-Lite and
``irq_o`` at dj_regs, the LLR stream at dj_llrin, the output stream at dj_out and
the encoder streams at dj_enc. ``test_en_i`` reaches every unit with a clock gate
and is given its block budget of 2.5 ns plus the wire. The synchronized reset
leaves the synchronizer flop at the top level and is given the flop class, the
wire and 1.0 ns for a top-level reset tree, 3.5 ns in all.

A unit whose reset misses recovery with the stock buffering is released one
cycle later by a reset stage of its own, a ``dj_rst_sync`` with one stage whose
flop alone takes the unit's ``rst_ni``. Every other flop of the unit is reset by
that stage, and its tree has the whole period. Assertion still acts at once.
dj_out has such a stage, because its reset net crosses a die sized to 12 macros.
With the stock buffering the net took 6.4 ns from the port to the farthest flop,
and recovery was missed by 0.15 ns at the slow corner (``make pnr`` on commit
82a7e95). In the extra cycle dj_out holds every output at its reset value, which
is the value it shows in its first cycle after release anyway. The units that
feed it have no job to send in that cycle, and an assertion in dj_out checks
that no admission, result or hard-decision write arrives while the stage holds
reset. No port of the block can therefore tell the difference.

The minimum delays split hold at the clock edge. A sender holds its port
until the edge of its latency figure (output delay 0 ns) and a receiver counts
on no more (input delay 0 ns). Because the figure is the latest clock pin of
the unit, a sender pads the outputs of the flops its tree reaches early, by up
to the skew within the unit less the flop's clock to output delay. The split
sits at the clock edge, because a later edge makes a sender pad the outputs of
its early flops past the deadline of the flop class. The block ports keep
their minimum delays of 0.3 ns in and 0 ns out, and the reset has 0 ns.

The strobes ``sq_push_o``, ``cq_pop_o`` and ``stats_clear_o`` are false paths from
``tab_req_ready_i``, because a write waits for the table only when it targets
TAB_DATA or TAB_COMMIT and those writes raise none of them. The reset
exceptions above are the only others.
