Darjeeling-LDPC interface specification
=======================================

Darjeeling-LDPC decodes and encodes regular quasi-cyclic LDPC codes that are
loaded at run time into a table of eight code slots. The host drives it through
an AXI4-Lite register port and one interrupt. Channel LLRs enter on a 512-bit
AXI4-Stream, decoded information bits leave on a 128-bit AXI4-Stream with a
status sideband, and the encoder has a 128-bit stream in each direction.
Everything runs in one clock domain.

This document specifies what is seen at the ports and registers, fully enough to
build a reference model and a testbench from it. The numerical rules of the
decoder are given once, in `Decoding rules`_.

Build parameters
----------------

One configuration structure sizes the block. The shipped build and the test
builds are listed below. Every build reports its parameters in the ``BUILD``
register.

========== ===== ========== ============ ====================================
Build      Lanes Partitions Message bits Use
========== ===== ========== ============ ====================================
ship       80    4          5            shipped
p2         80    2          5            test build
z64        64    4          5            test build
m4         80    2          4            test build
m6         80    2          6            test build
gate       32    2          5            gate-level checks
========== ===== ========== ============ ====================================

Every build has 8 code slots, a submission queue of 32 descriptors, a completion
queue of 32 entries, 3 LLR frame buffers and 4 hard-decision buffers.

The gate build takes codes of at most 8 block columns and 3 block rows. In that
build these limits replace 72 and 6 in commit validation and in the ranges of
the shift and dense-row regions, and a generator row is a single word
(``w = 0``).

In the text below, ``L`` is the lane count, ``P`` the partition count and ``W``
the message width of the build.

Ports
-----

============== ====== ===================== ==============================================
Port           Dir    Width                 Description
============== ====== ===================== ==============================================
clk_i          in     1                     clock, 96 MHz in the reference flow
rst_ni         in     1                     asynchronous reset, active low
test_en_i      in     1                     clock-gate test enable, held low in functional mode
axil_req_i     in     struct                AXI4-Lite request (AW, W, B ready, AR, R ready)
axil_rsp_o     out    struct                AXI4-Lite response
irq_o          out    1                     interrupt, active high, level
s_llr_i        in     struct                LLR stream: TVALID, TDATA (512), TUSER (1), TLAST
s_llr_ready_o  out    1                     LLR stream TREADY
m_out_o        out    struct                decoded stream: TVALID, TDATA (128), TUSER (48), TLAST
m_out_ready_i  in     1                     decoded stream TREADY
s_enc_i        in     struct                encoder input: TVALID, TDATA (128), TUSER (4), TLAST
s_enc_ready_o  out    1                     encoder input TREADY
m_enc_o        out    struct                encoder output: TVALID, TDATA (128), TUSER (1), TLAST
m_enc_ready_i  in     1                     encoder output TREADY
============== ====== ===================== ==============================================

``test_en_i`` forces every clock gate of the block open, so that a scan flow
can shift through the gated registers. It must be held low in functional mode
and is not synchronized. While it is high, gated registers load on every clock
edge and the block's behaviour is not specified.

The bus and stream structures are type parameters of the top level. Their
default types are defined in the package (``dj_axil_req_t``, ``dj_axil_rsp_t``,
``dj_llr_axis_t``, ``dj_out_axis_t``, ``dj_enc_in_axis_t``,
``dj_enc_out_axis_t``). The AXI4-Lite address is 12 bits wide and the data 32
bits. Write strobes are ignored, so every write writes the whole register.
Every stream follows the AXI4-Stream rules: a transfer happens on a rising edge
with TVALID and TREADY high, and a source holds TVALID and its payload stable
until the transfer.

Codes
-----

A code is an ``Mb`` x ``Nb`` array of ``Z`` x ``Z`` circulant permutation
blocks, with every block present. Row ``r`` of block row ``i`` is connected to
bit ``(r + s(i,j)) mod Z`` of block column ``j``, where ``s(i,j)`` is the shift
of that block. A loadable code has ``2 <= Z <= L``, ``2P <= Nb <= 72``,
``1 <= Mb <= 6`` and ``Mb < Nb``. The code length is ``N = Nb·Z``, and bit
``n`` of a codeword is lane ``n mod Z`` of block column ``n div Z``.

Block columns ``0`` to ``Kb - 1``, with ``Kb = Nb - Mb``, carry information bits.
The remaining ``Mb`` block columns carry parity, except for up to 8 listed
positions ``F`` in them, which carry information as well. The list holds one
position for each unit of rank deficiency of H, so the code has
``K = Kb·Z + |F|`` information bits.

Shortening and puncturing
~~~~~~~~~~~~~~~~~~~~~~~~~

A code slot holds a puncture count ``q`` and a shortening count ``n_short``.

* Puncturing removes the top ``q`` lanes (``Z - q`` to ``Z - 1``) of every
  information block column from the transmitted stream, so ``q·Kb`` bits are
  punctured. The punctured bits are spread over all information block columns,
  so no check row starts with many erased inputs.
* Shortening fixes to zero the first ``n_short`` information bits that are not
  punctured, counted in position order. In block column ``j < Kb`` the
  shortened lanes are ``0`` to ``sh(j) - 1`` with
  ``sh(j) = min(Z - q, max(0, n_short - j·(Z - q)))``.

A shortened bit is neither transmitted nor delivered. A punctured bit is not
transmitted but is delivered like any other information bit.

Note that in split mode a punctured bit enters with magnitude 0 only in its own
partition's row state, so the other partitions keep sending their own minima
and treat its sign as reliable. Puncturing therefore costs much more in split
mode than in full min-sum mode, and codes that puncture more than a lane or two
per information block column should be decoded in full min-sum mode.

Bit order on the streams
~~~~~~~~~~~~~~~~~~~~~~~~

* Transmitted order, used by the LLR stream and the encoder output: every
  codeword position in increasing order, skipping shortened and punctured
  positions. There are ``T = N - n_short - q·Kb`` transmitted bits.
* Information order, used by the decoded stream and the encoder input: the
  information block columns in increasing position order without the shortened
  bits (the punctured bits included), followed by the positions ``F`` in list
  order. There are ``Kout = Kb·Z - n_short + |F|`` information bits.

Code table
----------

Each of the 8 code slots has two banks. One bank is active and is used by new
jobs and new encoder frames. The host writes only the other bank, the shadow,
and a commit makes the shadow active. A bank still bound to a job or an encoder
frame is busy, see `Banks, commit and busy`_.

The host writes the table through ``TAB_ADDR`` and ``TAB_DATA``. ``TAB_ADDR``
selects the slot, a region and a 12-bit index. Each write to ``TAB_DATA``
stores the word at that location of the slot's shadow bank and then increments
the index, also when the write is refused, so a read of ``TAB_ADDR`` returns the
location of the next word. The index wraps from 4095 to 0. The table cannot be
read back. Locations not listed below are out of
range.

Parameter region (region 0)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

===== ========= =====================================================================
Index Bits      Field
===== ========= =====================================================================
0     6:0       ``Z``, circulant size
0     14:8      ``Nb``, block columns
0     18:16     ``Mb``, block rows
1     3:0       ``k_split``, scale numerator of split mode, 1 to 8
1     7:4       ``k_full``, scale numerator of full min-sum mode, 1 to 8
1     8         default mode, 0 split, 1 full
1     14:12     ``llr_shift``, LLR requantization shift, 0 to 7
2     12:0      ``n_short``, shortened bits
2     22:16     ``q``, punctured lanes per information block column
3     3:0       ``|F|``, number of listed positions, 0 to 8
4     4:0       ``d_split``, offset of the approximate check node in split mode
4     12:8      ``d_full``, offset of the approximate check node in full min-sum mode
4     16        default check node, 0 exact, 1 approximate
8+f   6:0       lane of position ``f`` of the list F
8+f   10:8      parity block column of position ``f``, 0 to ``Mb - 1``
===== ========= =====================================================================

Unused bits are ignored. The offsets ``d_split`` and ``d_full`` are unsigned.
Parameters are undefined after reset, except the
fields of index 4, which are zero in a bank where index 4 has not been written
since reset. Each parameter word of each bank is marked written by the first
accepted ``TAB_DATA`` write to it after reset, and only reset clears the mark,
so a bank that was never written fails validation. A list position with parity
block column ``m`` and lane ``l`` is codeword bit ``(Kb + m)·Z + l``.

Note that index 4, like every parameter word, keeps its value in a bank until
it is written again. A table load that leaves index 4 out therefore inherits
the offsets and default of the bank's earlier load. Indices 5 to 7 are reserved
for later features. This release accepts and ignores a write there, and
software must leave them unwritten or write zero.

Shift region (region 1)
~~~~~~~~~~~~~~~~~~~~~~~

Index ``i·128 + j`` holds ``s(i,j)`` in bits 6:0, for block row ``i < 6`` and
block column ``j < 72``. Every shift of the code must be below ``Z``. A shift of
``L`` or more is out of range, and a shift from ``Z`` to ``L - 1`` gives
undefined decoding results.

Generator region (region 2)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The encoder's circulant generator is described by the bits ``g(j,m)[t]``. They
are defined by the codeword ``c`` that the circulant part of the encoder forms
from a single information one at lane 0 of block column ``j``: lane ``t`` of
parity block column ``m`` of that codeword is ``g(j,m)[t]``. An information one
at lane ``u`` gives the same pattern rotated by ``u`` lanes. Index ``t·16 + w``
holds, in bit ``b``, the bit ``g(j,m)[t]`` with ``j·6 + m = 32·w + b``, for
``t < L`` and ``w < 14``. Rows ``t >= Z`` of a code are not used.

Dense-row region (region 3)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Dense row ``f`` is a codeword whose information block columns are zero and
whose value at the positions F is one at position ``f`` and zero at the others.
Only its parity block columns are stored. Index ``f·32 + m·4 + w`` holds lanes
``32·w`` to ``32·w + 31`` of parity block column ``m`` of dense row ``f``, for
``f < 8``, ``m < 6`` and ``w < 3``. A word whose lanes all lie at or above
``L`` is out of range, so ``w = 2`` is out of range in the 64-lane build.

Commit validation
~~~~~~~~~~~~~~~~~

A commit of a slot checks the shadow bank's parameters. It is refused when any
of the following holds, and the active bank is then kept.

* ``Z < 2`` or ``Z > L``
* ``Nb < 2P`` or ``Nb > 72``
* ``Mb < 1``, ``Mb > 6`` or ``Mb >= Nb``
* ``k_split`` or ``k_full`` outside 1 to 8
* ``q >= Z``
* ``n_short >= Kb·(Z - q)``
* ``|F| > 8``, or a listed position with parity block column ``>= Mb`` or lane ``>= Z``
* a word that the commit uses has not been written since reset. The words used
  are indices 0 to 3 and ``8 + f`` for every ``f < |F|``.

Index 4, the shifts, the generator and the dense rows are not checked. Every
offset is accepted, because the second minimum it forms is clamped to ``M``.

Registers
---------

All registers are 32 bits wide at 4-byte aligned addresses. Unused bits read as
zero. An access to an address not in the table, including an address that is
not 4-byte aligned, gets SLVERR. Such a read returns zero and such a write
changes nothing. A read of a write-only register returns zero and a write to a
read-only register is ignored, both with OKAY.

======= =================== ====== ==========================================================
Offset  Name                Access Description
======= =================== ====== ==========================================================
0x000   ID                  RO     0x444A0101: "DJ" (31:16), major version (15:8) and minor
                                   version (7:0), 1.1 for this release
0x004   BUILD               RO     lanes (7:0), partitions (11:8), message bits (15:12),
                                   hard-decision buffers (19:16), code slots (23:20)
0x008   CTRL                WO     bit 0 writes 1 to clear all statistics counters
0x00C   STATUS              RO     bit 0 idle: no job queued, in intake, decoding or in output
0x010   ERR_STATUS          W1C    sticky error bits, see `Errors`_
0x014   IRQ_EN              RW     interrupt enables, same bit positions as IRQ_STATUS
0x018   IRQ_STATUS          RO     bits 10:0 ERR_STATUS, bit 16 completion queue not empty
0x01C   ITER_LIMIT          RW     default iteration limit, bits 4:0, reset value 8
0x020   SQ_PUSH             WO     push one descriptor
0x024   Q_STATUS            RO     submission queue count (7:0), completion queue count (15:8)
0x028   CQ_HEAD0            RO     completion head entry, bits 31:0
0x02C   CQ_HEAD1            RO     completion head entry, bits 47:32 in bits 15:0
0x030   CQ_POP              WO     any write removes the completion head entry
0x040   TAB_ADDR            RW     index (11:0), region (14:12), code slot (18:16)
0x044   TAB_DATA            WO     write one word of the shadow bank, then index + 1
0x048   TAB_COMMIT          WO     bits 2:0 name the slot to commit
0x04C   TAB_STATUS          RO     per slot ``s``: bit 4s active bank valid, bit 4s+1 active
                                   bank number, bit 4s+2 shadow bank busy
0x080   STAT_FRAMES         RO     decoded frames (reject jobs not counted)
0x084   STAT_FAILS          RO     decoded frames that did not pass
0x088   STAT_REJECTS        RO     reject jobs
0x08C   STAT_CORRECTED      RO     sum of flipped-bit counts of decoded frames
0x100   STAT_HIST[0..31]    RO     ``0x100 + 4·n`` counts decoded frames that used ``n`` iterations
======= =================== ====== ==========================================================

``ITER_LIMIT`` accepts 1 to 31 in bits 4:0, and higher bits are ignored. A
write whose bits 4:0 are 0 is refused with SLVERR, sets ERR_STATUS bit 9 and
leaves the register unchanged. The interrupt is a level. In every cycle
``irq_o`` equals ``|(IRQ_STATUS & IRQ_EN)`` of the cycle before, so it agrees
with an IRQ_STATUS read in the cycle after that read's AR transfer, and it
falls when its sources are cleared. Statistics counters are 32 bits wide and
saturate at their maximum. A job is counted in them for reads whose AR transfer
comes two or more cycles after its last output beat. ``STATUS`` reads idle for a
read whose AR transfer comes three or more cycles after the last output beat of
the last job, when no job has been pushed since.

The port takes one write at a time. The AW and W transfers of a write are
accepted no earlier than the cycle after the write response of the previous
write has been transferred. Writes take effect in the order their AW and W
transfers are accepted, except that a commit takes effect at its write
response, see `Banks, commit and busy`_. A read that follows the write response
of a write sees its effect. A push or a pop is checked in the cycle after the
later of its AW and W transfers, against the counts that a ``Q_STATUS`` read
whose AR transfer is in that cycle returns.

RVALID is high in the cycle after the AR transfer, and in the third cycle after
it for a statistics counter. A write response is valid at most 2 cycles after
the later of the AW and W transfers, 4 for ``TAB_DATA`` and 5 for
``TAB_COMMIT``. A generator or dense-row write is the exception, and its bound
is given under `Encoder streams`_.

Descriptors and jobs
--------------------

A write to ``SQ_PUSH`` pushes one descriptor onto the submission queue.

====== ======= =========================================================================
Bits   Field   Meaning
====== ======= =========================================================================
2:0    code    code slot
7:3    limit   iteration limit, 1 to 31, or 0 for the value of ITER_LIMIT at the push
9:8    mode    0 default mode of the slot, 1 split, 2 full min-sum, 3 reserved
10     et      early termination enable
11     cpl     post a completion entry
13:12  check   check node: 0 default of the slot, 1 exact, 2 approximate, 3 reserved
15:14          reserved, must be zero, ignored by this release
31:16  tag     returned with the result
====== ======= =========================================================================

A push to a full queue is answered with SLVERR, sets ERR_STATUS bit 0 and
changes nothing, so the driver can retry the same descriptor. An accepted
descriptor is checked at the push. It is a reject job when its code slot has no
valid active bank, its mode is 3 or its check field is 3. A reject job is queued
like any other and sets ERR_STATUS bit 1. Otherwise the job is bound at the push
to the slot's active bank, and the limit, mode, check node, early-termination
bit and completion bit are fixed then. The job decodes with the approximate
check node when its check field is 2, or when it is 0 and bit 16 of index 4 is
set in the bound bank. Later writes to ``ITER_LIMIT``, the table or a commit do
not change a job already pushed.

Descriptor bits 13:12 and parameter index 4 were reserved in release 1.0.
Software written for that release writes bits 13:12 as zero and leaves index 4
unwritten or writes it as zero. A check field of 0 selects the slot's default,
which is the exact check node while bit 16 of index 4 is clear, so such
software decodes as before.

Jobs take LLR frames from the LLR stream in push order, one frame per job. A
job, reject or not, leaves the submission queue when the first beat of its LLR
frame is transferred. A reject job takes its frame and drops it. Results leave
the decoded stream in push order, and completion entries are posted in the same
order.

LLR stream
----------

Each beat carries 64 signed 8-bit LLRs, LLR ``n`` of the beat in TDATA bits
``8n+7:8n``. A positive LLR favours a transmitted 0. A frame is the ``T``
transmitted LLRs of one codeword in transmitted order, 64 per beat, so it takes
``ceil(T / 64)`` beats. Lanes of the last beat past the end of the frame are
ignored. TUSER marks the first beat of a frame and TLAST the last.

The block opens a frame only on a beat whose TUSER is 1. A beat that arrives
while no frame is open and whose TUSER is 0 is taken and dropped, and sets
ERR_STATUS bit 3. Within an open frame TUSER is ignored, and the frame ends at
TLAST.

TREADY is low while the submission queue is empty, while no LLR buffer is free,
and during reset. It can also be low while three loaded frames, reject jobs
included, wait for admission to decoding, for a few cycles between frames, and for
small circulants while a beat is spread over several block columns, so a source
must not rely on it otherwise. A frame whose TLAST comes early is short: its missing LLRs are
zero. A frame with no TLAST on beat ``ceil(T / 64)`` is long: its extra beats are
dropped up to TLAST. Both are decoded and both set ERR_STATUS bit 2 and a flag
in the job's status.

Decoded stream
--------------

A decoded job leaves as ``ceil(Kout / 128)`` beats. Information bit ``n``, in
information order, is TDATA bit ``n mod 128`` of beat ``n div 128``. Bits past
``Kout`` in the last beat are zero, and TLAST marks the last beat. A reject job
leaves as one beat of zero data with TLAST after its frame's last beat has been
transferred. Its frame gets no length check, so ``iters``, ``pass``, ``short``,
``long`` and ``flips`` are all 0. TUSER carries the job's status on every beat
of the job.

====== ============ ===============================================================
Bits   Field        Meaning
====== ============ ===============================================================
4:0    iters        iterations run, 0 for a reject job
6      pass         1 when the delivered hard decisions satisfy H·c = 0
7      reject       the job was a reject job
8      short        the LLR frame was short
9      long         the LLR frame was long
31:16  tag          descriptor tag
47:32  flips        flipped-bit count, see `Decoding rules`_
====== ============ ===============================================================

Other bits are zero. A job whose completion bit is set begins on the stream only
when the completion queue has room. A job holds the bank it is bound to, see
`Banks, commit and busy`_, through the cycle after its last beat is
transferred, and its completion entry is posted in that cycle. A read whose AR
transfer comes three or more cycles after that beat sees the entry in
``Q_STATUS``, ``CQ_HEAD0``, ``CQ_HEAD1`` and ``IRQ_STATUS``.

Completion queue
----------------

An entry holds the same 48 bits as TUSER. ``CQ_HEAD0`` and ``CQ_HEAD1`` show
the head entry, and read zero while the queue is empty. A write to ``CQ_POP``
removes the head. A pop checked while the queue is empty is answered with
SLVERR, sets ERR_STATUS bit 6 and changes nothing. Otherwise a pop and a post
in the same cycle both take effect.

Encoder streams
---------------

The encoder takes the ``Kout`` information bits of one codeword in information
order, 128 per beat, bit ``n`` in TDATA bit ``n mod 128`` of beat ``n div 128``,
with TLAST on the last beat. TUSER has two fields: bit 3 (``start``) marks the
first beat of a codeword, and bits 2:0 (``code``) name the code slot on that
beat. The codeword is bound to the slot's active bank when its first beat is
transferred, and it holds that bank through the cycle after its last output
beat is transferred.

The encoder opens a codeword only on a beat whose ``start`` is 1. A beat that
arrives while no codeword is open and whose ``start`` is 0 is taken and dropped,
and sets ERR_STATUS bit 10. Within an open codeword TUSER is ignored, and the
codeword ends at TLAST. A reset in the middle of an input codeword therefore
drops the rest of that codeword as stray beats, and the next codeword is
aligned by its own ``start`` beat.

The encoder emits the ``T`` transmitted bits of the codeword in transmitted
order, 128 per beat, the last beat zero-padded and marked by TLAST. Output
codewords leave in input order. TUSER on the output is 1 on every beat of a
codeword whose input had the wrong length. A short input (TLAST before bit
``Kout``) is padded with zeros and a long one is truncated at ``Kout`` bits, its
extra beats dropped up to TLAST. An input naming a slot without a valid active
bank is dropped up to TLAST, produces no output and sets ERR_STATUS bit 8. A
wrong length sets bit 7.

The length is counted in beats. An input of exactly ``ceil(Kout / 128)`` beats
has the right length, and its bits past ``Kout`` are ignored. Bit 7 is set once
per codeword, on the TLAST beat of a short input or on the first extra beat of a
long one.

TREADY is low during reset and while a complete input codeword waits for the
parity engines, so at most one codeword is held at the input. It can also be low
for a few cycles within a codeword, because the input is cut into block columns
at one column per cycle, which is slower than the stream for small circulants.
Stray beats and the beats of a dropped input are taken only while TREADY is
high. A source must not rely on TREADY otherwise.

A codeword's output starts once its parity is complete. With the input always
valid and the output always ready, the encoder takes at most 72 cycles per
2,048-bit codeword (Z = 64, Nb = 32, Mb = 6) and at most 160 cycles per
5,256-bit codeword (Z = 73, Nb = 72, Mb = 6), measured between output codewords
after the first four.

A host write to the generator or dense-row region of any slot waits while the
encoder reads those RAMs for a codeword. From the third cycle after both its
AW and W transfers have been accepted, the encoder starts no new codeword until
the write is stored, so its write response is valid at most ``max(Z + 6, 18)``
cycles after those transfers. ``Z`` is the largest circulant size of the
codewords whose start beat is transferred before the later of those transfers
and whose first output beat has not been transferred by then. Where codes with
``Kb = 1`` are streamed, which only a build of two partitions accepts, the bound
is ``max(Z + 16, 18)``.

The encoded codeword ``c`` is fixed by the table. Let ``u`` be the information
bits. The circulant part gives parity bit ``l`` of parity block column ``m`` as
the XOR over information bits ``u(j,t)`` (lane ``t`` of block column ``j``) of
``u(j,t)·g(j,m)[(l - t) mod Z]``, with shortened bits as zero. Call this ``c0``.
Then for every listed position ``f`` whose value in ``c0`` differs from the
user's bit for it, dense row ``f`` is added. When the table holds a correct
generator, ``c`` equals ``u`` on every information position and H·c = 0.

Decoding rules
--------------

Messages and LLRs
~~~~~~~~~~~~~~~~~

A message is a ``W``-bit two's-complement number in the symmetric range
``-M`` to ``M`` with ``M = 2^(W-1) - 1``, so the value ``-2^(W-1)`` never
occurs. ``sat(x)`` clamps ``x`` to that range.

An input LLR ``x`` is requantized with the slot's shift ``s`` to
``sat(floor((x + h) / 2^s))``, where ``h = 2^(s-1)`` for ``s > 0`` and ``h = 0``
for ``s = 0``. Shortened bits get the LLR ``+M``. Punctured bits, and the missing
LLRs of a short frame, get 0. The requantized value is the channel value
``λ`` of the bit, and its channel decision is 1 exactly when ``λ < 0``.

Split-Row min-sum
~~~~~~~~~~~~~~~~~

Block column ``j`` belongs to partition ``p = j mod P`` at column slot
``j div P``. A check row is split into ``P`` parts, one per partition, each
holding the row's edges from that partition's block columns.

The decoder keeps for every edge its last variable-to-check message ``β`` and,
for every row part, a row state of ``min1``, ``min2``, ``idx`` and a sign
product. An iteration does the following for every bit, using the row states of
the previous iteration.

1. For each edge ``e`` of the bit's column in row part ``R``, a magnitude ``m``
   and a sign ``σ`` are chosen. In split mode ``m`` is ``min2`` of ``R`` when the
   edge's column slot equals ``idx`` of ``R`` and ``min1`` of ``R`` otherwise.
   The sign ``σ`` is the XOR of the sign products of all ``P`` parts of the row
   and the sign of the edge's previous ``β``, with 1 meaning negative.
2. The check message ``α(e)`` has the scaled magnitude
   ``floor((m·k + 4) / 8)``, with ``k`` the slot's ``k_split`` or ``k_full`` for
   the job's mode, and is negative when ``σ`` is 1. In the first iteration every
   ``α`` is 0.
3. ``APP = λ + Σ α`` over the bit's ``Mb`` edges, computed without saturation.
4. The hard decision is 1 exactly when ``APP < 0``.
5. For each edge, ``β(e) = sat(APP - α(e))``. The sign of ``β`` is 1 exactly
   when ``β < 0``.
6. The new row state of each part takes, over the part's edges in increasing
   column slot order, ``min1`` as the smallest ``|β|``, ``idx`` as the column
   slot of the first edge with that magnitude, ``min2`` as the smallest ``|β|``
   of the other edges, and the sign product as the XOR of the signs of ``β``.

A shortened bit keeps a hard decision of 0 and sends ``β = +M`` on every edge.

Full min-sum mode differs only in step 1. The row's ``min1`` and ``min2`` are
then taken over all ``P`` parts together. The edge that holds the row's minimum
is the first edge with the smallest magnitude in increasing block column order,
and the row's ``min2`` is the smallest magnitude of the row's other edges. ``m``
is ``min2`` for that edge and ``min1`` for every other edge.

Note that when two edges of a row part tie for the smallest magnitude,
``min1 = min2``, so every edge gets the same magnitude whichever edge ``idx``
names.

Approximate second minimum
~~~~~~~~~~~~~~~~~~~~~~~~~~

The rules above are those of the exact check node. A job whose check node is
approximate, see `Descriptors and jobs`_, follows them with one change to the
row state. In step 6 each row part keeps ``min1``, ``idx`` and the sign product
as before, but its ``min2`` is not taken from the edges. It is

``min2' = min(min1 + d, M)``

with ``d`` the ``d_split`` of the bound bank for a split-mode job and its
``d_full`` for a full-mode job. In split mode ``min2'`` is the part's ``min2``.
In full min-sum mode the row's ``min1`` and the edge that holds it are found as
in the exact rule, and the row's ``min2`` is the smaller of ``min2'`` of the part
that holds that edge and the ``min1`` of every other part.

With this check node the rule for ``idx`` decides messages. When two edges of
a row part tie for the smallest magnitude in split mode, the edge that ``idx``
names receives ``min2'`` and the other receives ``min1``, which differ when
``d > 0`` and ``min1 < M``. The same holds in full min-sum mode for a tie
inside the part that holds the row's minimum. A tie between edges of two parts
gives the row a ``min2`` equal to its ``min1``, as in the exact rule.

Iterations, syndrome and termination
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every iteration's hard decisions are checked: the syndrome is zero when every
row of H has even parity over them. If the job's early-termination bit is set
and the syndrome is zero, decoding stops after that iteration. Otherwise it
stops after ``limit`` iterations. ``iters`` reports the iterations run, the
delivered hard decisions are those of the last iteration run, and ``pass`` is 1
exactly when their syndrome is zero. ``flips`` counts the codeword bits whose
delivered hard decision differs from the channel decision.

Lanes at or above ``Z`` and block rows at or above ``Mb`` hold no edges. They
never enter a syndrome, a sign product or a flip count.

Banks, commit and busy
----------------------

A bank is busy while any job or encoder frame bound to it still holds it, see
`Decoded stream`_ and `Encoder streams`_. A reject job binds no bank. For the
last job or codeword on a bank whose last beat is transferred in cycle T, a
``TAB_STATUS`` read sees the bank busy when its AR is transferred in cycle T + 1
or earlier and free from T + 2 on. A ``TAB_DATA`` write to the bank is refused
when the later of its AW and W is transferred in cycle T - 1 or earlier and
accepted from T on.

A commit of a slot whose shadow passes validation makes the shadow the active
bank and the old active bank the shadow. Software learns that a commit is done
from its write response, so the commit takes effect in the cycle in which that
response is first valid (BVALID first high for the commit's write). A codeword
whose start beat is transferred in that cycle or later binds the new active
bank, and so does a job whose push is accepted in that cycle or later. A push
counts as accepted in the cycle of the later of its AW and W transfers. A start
beat transferred or a push accepted in an earlier cycle binds the old active
bank, also when it comes after the commit's AW and W transfers. Jobs and encoder
frames already bound keep their bank. A commit that fails validation is answered
with SLVERR, sets ERR_STATUS bit 5 and keeps the active bank. A commit is
accepted while jobs are bound to either bank. A second commit before the old
bank drains makes the old bank active again, with its unchanged contents, since
a busy bank refuses writes.

A ``TAB_DATA`` write to a busy shadow bank, or to an out-of-range location, is
answered with SLVERR, sets ERR_STATUS bit 4 and writes nothing. An accepted
write to a bank marks that bank not valid until it is next made active by a
commit that passes validation. A refused write leaves the valid bit alone.

Requests that meet
------------------

=============================================== ============================================================
Case                                            Outcome
=============================================== ============================================================
read and write of one register in one cycle     the read returns the value before the write
push while the decoder takes the queue head     both take effect, the full check uses the count before
                                                the push is checked
completion pop checked while the queue is empty SLVERR, ERR_STATUS bit 6, nothing changes, also while an
                                                entry is posted
completion pop while an entry is posted         both take effect
table write to a slot while it is committed     cannot meet: register writes take effect one at a time
                                                in acceptance order
commit while jobs are bound to the slot         accepted, bound jobs keep their bank
second commit before the old bank drains        accepted, the old bank becomes active again
statistics clear near a job's last output beat  a clear whose later AW or W transfer is in the cycle of
                                                that beat or later drops the job from every counter, an
                                                earlier one keeps it
host table write while the encoder reads        the write waits for the gap between two codewords, and its
                                                response comes after it is written
error event in the cycle its bit is cleared     the bit stays set
=============================================== ============================================================

Errors
------

===== ============== ========================================= ================================================
Bit   Name           Case                                      Action
===== ============== ========================================= ================================================
0     SQ_FULL        push to a full submission queue           push refused, SLVERR
1     REJECT         descriptor with an invalid slot, mode 3   reject job queued, its frame dropped, it completes
                     or check field 3                          in order with reject status
2     LLR_LEN        LLR frame short or long                   missing LLRs 0 or extra beats dropped, decoded,
                                                               status flag
3     LLR_STRAY      LLR beat with no frame open and TUSER 0   beat dropped
4     TAB_WRITE      table write to a busy or out-of-range     write ignored, SLVERR
                     location
5     COMMIT         commit of a shadow that fails validation  active bank kept, SLVERR
6     CQ_EMPTY       completion pop of an empty queue          nothing changes, SLVERR
7     ENC_LEN        encoder frame of wrong length             padded or truncated, encoded, output TUSER set
8     ENC_CODE       encoder frame naming an invalid slot      dropped up to TLAST, no output
9     ITER_ARG       ITER_LIMIT write of 0                     write ignored, SLVERR
10    ENC_STRAY      encoder beat with no codeword open and    beat dropped
                     TUSER start 0
===== ============== ========================================= ================================================

Each stream error bit (2, 3, 7, 8 and 10) is set in the cycle after the beat
that causes it, so a read whose AR transfer comes two or more cycles after that
beat sees it. For bit 2 this is the TLAST beat of a short frame or beat
``ceil(T / 64)`` of a long one, and for bit 8 the start beat.

A decoded frame whose syndrome is not zero at its limit is not an error. It is
delivered with ``pass = 0`` and counted in ``STAT_FAILS``.

Reset
-----

``rst_ni`` resets the whole block, which has one clock domain. Assertion takes
effect at once. Release is synchronized, and the block leaves reset on the
second rising clock edge after ``rst_ni`` rises. From the next cycle every port
follows its normal rules, so an AXI4-Lite transfer and a descriptor push are
accepted in the first cycle after reset ends. Reset empties the submission
queue, so the LLR stream's TREADY stays low until a descriptor has been pushed.

Reset empties both queues, drops every job, frame and result in flight, clears
ERR_STATUS, IRQ_EN, TAB_ADDR and the statistics, sets ITER_LIMIT to 8, marks both banks of
every code slot not valid and makes bank 0 active. Table contents are not
relied on after reset and must be written again. While reset is asserted and
until it ends, every READY and VALID output is low and ``irq_o`` is low.

A frame that the demodulator was sending when reset came is not resumed:
its remaining beats carry TUSER 0 and are dropped as stray beats.

Performance
-----------

With ``C = ceil(Nb / P)`` cycles per pass, a job takes at most
``iters·(C + C' + 10) + 16`` cycles from its admission to its decode result.
``C'`` is the longest pass length of the jobs admitted to the other decoding
slot before that result, and 0 when the other slot stays idle. An iteration
takes ``C + 10`` cycles at most, and a pass of the other slot that is in flight
when the job's syndrome result arrives can hold its next pass back by up to
``C'`` cycles.

At the ports, a job that finds the block idle, with the decoded stream ready,
delivers its first output beat at most ``iters·(C + C' + 10) + 160`` cycles after
the last beat of its LLR frame is transferred. Here ``C'`` is taken over the
decodable jobs whose LLR frames end before that first output beat, which
includes every job that can be admitted before the decode result. This is the
fixed pipeline latency bound that every job is tested against.

In the shipped build, in steady state with no backpressure and 8 iterations
per job without early termination, with either check node, the block decodes
one 2,048-bit frame (Z = 64, Nb = 32, Mb = 6) per 72 cycles or fewer and one
5,256-bit frame (Z = 73, Nb = 72, Mb = 6) per 160 cycles or fewer, measured
between output frames after the first four.
