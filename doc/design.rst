Klatovy-LDPC design
===================

Klatovy-LDPC encodes and decodes quasi-cyclic non-binary LDPC codes over
GF(64). Software posts 32-byte descriptors in rings in memory, the block
fetches them through its AXI4 manager, runs each job through a fixed pipeline
and writes the result and a completion record back to memory. The decoder is a
layered Extended Min-Sum (EMS) decoder in its min-sum cost form, as described in
"Optimisation des codes LDPC irréguliers et algorithmes de décodage des codes
LDPC q-aires" (Cances, 2013), section 2.4 "Algorithme EMS dans le domaine
logarithmique". This page gives the exact fixed-point algorithm, which the
reference model and the RTL share bit for bit, and then the hardware that runs
it. What is seen at the ports and registers is in the interface specification.

Everything runs on one clock (450 MHz in ASAP7) with one active-low
asynchronous reset.

Block diagram
-------------

.. code-block:: text

            AXI4-Lite                                   AXI4 manager (128 bit)
                |                                               |
            kl_regs ---- code table, ring regs, irq         kl_dma
                |                                      /   |    |     \
            kl_jobq ------ descriptors, completions --+    |    |      |
                |  dispatch                                |    |      |
        +-------+--------------------+                     |    |      |
        |                            |                     |    |      |
   kl_ratematch (RX: fetch, de-rate-match, combine) -------+    |      |
   kl_ratematch (TX: rate match)  <-- codeword -- kl_enc -------+      |
        | LLRs or costs                                                |
      kl_layer  (frame memories, scheduler, writeback, syndrome) --> kl_unload
        | 16 lanes                     ^ 16 lanes
   kl_intrinsic -> kl_vnu -> kl_perm (x h) -> kl_cnp -> kl_perm (/ h) -+

Field
-----

GF(64) is built on the primitive polynomial x^6+x+1, the one used in the
reference document's section 1 "Corps de Galois". A symbol is a 6-bit value
whose bit i is the coefficient of alpha^i, with alpha = x (the value 2).
Addition is XOR. Multiplication and division go through 63-entry log and
antilog tables: ``a * b = exp[(log a + log b) mod 63]`` for nonzero operands
and 0 otherwise, and ``a / h = exp[(log a - log h) mod 63]`` for nonzero ``h``.
For example alpha^6 = alpha + 1 = 3 and alpha^-1 = alpha^5 + 1 = 33.

Codes
-----

A code has a base matrix of ``mb`` block rows and ``nb`` block columns with
circulant size ``Z`` in {16, 32, 48, 64}. The codeword has ``N = nb * Z``
symbols (N at most 384) and ``K = (nb - mb) * Z`` information symbols. Each
nonzero base entry is a triple (column, shift, coefficient). Entry (row r,
column c, shift s, coefficient h) connects check row ``r * Z + i`` to variable
node (VN) ``c * Z + ((i + s) mod Z)`` with coefficient h, for i = 0 to Z-1.
A check row's equation is ``sum over its entries of h * x_v = 0`` over GF(64).

An information column has two or three entries, each in a different block row,
and a code may mix the two weights. The parity part is the last ``mb`` block
columns, each with exactly two entries, and is block dual-diagonal with wrap.
A code therefore has between ``2 * nb`` and 72 entries, and the code table
carries their count. Parity column j (0 <= j < mb-1) has entries in
rows j and j+1, and parity column mb-1 has entries in rows mb-1 and 0. All
parity entries have shift 0.

Call ``a_j`` the coefficient of parity column j in row j, and ``b_j`` the
coefficient in row j of the parity column to its left (parity column mb-1 for
row 0). The commit of a code computes the row weights ``w_0 = 1`` and
``w_(j+1) = w_j * a_j / b_(j+1)``, and the closing value
``D = w_(mb-1) * a_(mb-1) + b_0``. A code with ``D = 0`` has a singular parity
part and is refused. The full list of commit checks is in the interface
specification. The code is stored exactly as written, because scaling a row
would change which symbols win ties in the decoder.

Each code also has its check-node kind, EMS for rows of weight 3 to 12 or
trellis-EMS for rows of 3 to 24, and an optional offset of its own. kl_regs
passes CODE_CNP's three fields to the rest of the block in the code struct
(``cnp_kind``, ``offset_en`` and ``offset`` of ``kl_code_t``) straight from the
register rather than from a copy taken at commit. The register is locked
whenever the other code registers are, so it cannot change under a job.

The commit takes the kind when it starts. Its entry walk measures each row as
a run of entries, and at the end of a run it checks two limits. A run outside
3 to 24 sets ROW_WEIGHT, and a run above 12 in an EMS code sets CHECK_NODE,
which is picked after reasons 1 to 9, so it shows only when every check of
release 1.0 passes. For example, t_n384_r56_w3 committed as EMS walks its 68
entries, finds four runs of 17 and ends with REASON 11. Committed as T-EMS the
same walk accepts it. An INVALIDATE written during the code's own commit is
dropped, and the commit then sets VALID and REASON from its check.

The commit also prepares the code for symbol-cost jobs. For each RV it works
out whether k0 is a multiple of 6 (``k0_aligned``) and, if it is, the symbol
offset k0/6 (``k0_sym``, 9 bits). It divides the four k0 by 6 with a shift and
subtract, one quotient bit a cycle over the 12 bits of k0, alongside the rest
of its check, so no divider is built and the commit takes no longer than
before. k0 is aligned when the remainder is 0. Both results go to the rest of
the block in ``kl_code_t``, and CODE_ALIGN shows ``k0_aligned`` while
the code is valid. For example, n288_r23 has k0 = 0, 401, 790 and 1,191, so
only RV 0 is aligned, while every RV of n384_r13 (k0 = 0, 528, 1,056 and
1,584) is aligned, with symbol offsets 0, 88, 176 and 264.

Fixed-point decoding algorithm
------------------------------

This section is the contract between the model and the RTL. All integers are
unsigned unless said otherwise, and "saturate" means clamp to the named limit.

Soft LLRs
~~~~~~~~~

A bit-LLR decode gives the decoder six soft LLRs per VN, 8-bit two's
complement in -127 to 127, with ``L > 0`` favouring bit value 0. Bit i of the
VN's symbol has LLR ``L_i``, which is codeword bit ``6v + i``. Punctured VNs
have all six LLRs at 0. Shortened VNs are known to be 0 and are pinned by the
decoder, whatever their LLRs.

Intrinsic costs
~~~~~~~~~~~~~~~

The hard decision of bit i is ``h_i = 1`` when ``L_i < 0`` and 0 otherwise.
The intrinsic cost of symbol a is

``I(a) = min(255, sum over i with a_i != h_i of |L_i|)``

so the hard-decision symbol has cost 0. The hardware forms the two 3-bit half
sums ``lo[a mod 8]`` and ``hi[a div 8]`` once per VN and adds them, which gives
the same value.

Symbol costs
~~~~~~~~~~~~

A symbol-cost decode (OP 2) skips the step above. The demapper in front of the
block gives the 64 costs of every received 64-QAM point, and after rate
matching (section "Symbol mode") each VN has 64 unsigned 8-bit costs. Its
intrinsic cost ``I(a)`` is the cost of label a, used as given. Nothing
subtracts the smallest cost, so the best symbol of a VN need not cost 0. The
demapper normally makes it 0, but the decoder does not rely on it, because the
variable-to-check message subtracts its first kept cost and the decision only
compares sums. The decision sum still fits 10 bits, since each of its four
terms is at most 255.

A VN that no received symbol reaches, every punctured VN among them, has
``I(a) = 0`` for every a, the same 64-way tie as an all-zero LLR. A shortened
VN is pinned by the decoder as in a bit-LLR decode. From here on both kinds of
job run exactly the same algorithm, and the two decoder slots may hold frames
of different kinds.

Messages
~~~~~~~~

A message is a list of n_m = 16 pairs (symbol, cost) with 16 distinct symbols,
costs non-decreasing along the list, and ``cost[0] = 0``, plus the found count
``F`` (1 to 16). Entries 0 to F-1 are real. Entries F to 15 are fillers, which
carry the lowest symbols not among the real entries, in ascending order, each
at the missing cost. The missing cost of a message is

``M = min(255, cost[F-1] + offset)``

where offset is the CNP offset of the job (interface specification, register
``CNP_OFFSET``). The cost a message gives to symbol a is its pair's cost when a
is in the list, and M otherwise.

A message may instead be uniform. A uniform message gives cost 0 to every
symbol. It stands for a check-to-variable message whose layer has not yet been
processed for this frame.

Schedule
~~~~~~~~

Decoding is layered. The layers are the block rows, processed in order 0 to
mb-1, and one pass over all layers is one iteration. Each VN has two or three
edges, one per block row that holds its column. For an edge e of VN v, the
other edges of v are called e' and e'', with e' in the lower block row, and a
VN of weight 2 has no e''. The stored check-to-variable message of every edge
starts uniform for a new frame and becomes real when its layer is first
processed.

Processing layer r replaces, for every check row of the layer and every edge e
of that row at once, the message ``R_e`` with a new one computed from the
variable-to-check messages of the row. The variable-to-check message of edge e
is computed from the intrinsic costs of its VN and ``R_e'`` and ``R_e''``.
Because the edges of a VN are in different layers, no VN appears twice in a
layer, and the rows of a layer are independent.

Variable-to-check message
~~~~~~~~~~~~~~~~~~~~~~~~~

For edge e of VN v:

1. ``c(a) = min(255, I(a) + R_e'(a) + R_e''(a))`` for all 64 symbols, where
   ``R_e'(a)`` is the cost the message of e' gives to a (0 when it is uniform),
   and likewise ``R_e''(a)``, which is 0 for a VN of weight 2. The sum
   saturates once, after all three terms are added. For example, with
   ``I(a) = 200``, ``R_e'(a) = 100`` and a uniform ``R_e''``, c(a) is 255.
2. Sort the 64 pairs (a, c(a)) by cost and then by symbol, both ascending,
   and keep the first 16.
3. Subtract the first kept cost from every kept cost.

The result has F = 16. For a shortened VN the message is fixed instead: symbol 0
at cost 0 and symbols 1 to 15 at cost 255, with F = 16.

Permutation
~~~~~~~~~~~

On the way to the check node every symbol of the message is multiplied by the
edge's coefficient h. Costs and the order of the list are unchanged, so after
the permutation equal costs need not be in ascending symbol order. On the way
back every symbol is divided by h.

Elementary check node
~~~~~~~~~~~~~~~~~~~~~

An elementary check node (ECN) takes two messages U and V (16 pairs each, all
16 entries used as candidates, fillers included) and produces an output
message. Candidate (i, j) has symbol ``U[i].sym XOR V[j].sym`` and cost
``min(255, U[i].cost + V[j].cost)``.

The search is a bubble check with four bubbles, after Boutillon and
Conde-Canencia, "Bubble check: a simplified algorithm for elementary check node
processing in extended min-sum non-binary LDPC decoders". Each bubble walks a
fixed path of the candidate matrix.

=======  ============================  =============================
Bubble   Path                          Length
=======  ============================  =============================
0        (0, 0), (0, 1), ... (0, 15)   16
1        (1, 0), (2, 0), ... (15, 0)   15
2        (1, 1), (1, 2), ... (1, 15)   15
3        (2, 1), (3, 1), ... (15, 1)   14
=======  ============================  =============================

The costs along each path never decrease. The ECN runs exactly N_OP = 16
candidate cycles. In each cycle it takes the bubble whose current candidate has
the lowest cost, and among equal costs the bubble with the lowest number, and
advances that bubble to the next candidate on its path. A bubble at the end of
its path is out of the race. If the taken candidate's symbol is already in the
output, the candidate is dropped. Otherwise it is appended to the output.

After 16 candidate cycles the output holds F distinct symbols (1 to 16) in the
order they were taken, so their costs never decrease. The rest of the list is
filled with the lowest unused symbols in ascending order at the missing cost
``min(255, cost[F-1] + offset)``, and the found count is F. The inputs have
``cost[0] = 0``, so the output does too.

Check node
~~~~~~~~~~

A row of degree dc (3 to 12) of a code committed with the EMS check node has
permuted input messages ``m_0 .. m_(dc-1)`` in the order of the row's entries.
The check node computes 3(dc-2) ECNs forward and backward, writing ``ECN(U,
V)`` with U the first operand:

* forward: ``f_0 = m_0`` and ``f_k = ECN(f_(k-1), m_k)`` for k = 1 to dc-2;
* backward: ``b_(dc-1) = m_(dc-1)`` and ``b_k = ECN(m_k, b_(k+1))`` for
  k = dc-2 down to 1;
* outputs: ``out_0 = b_1``, ``out_(dc-1) = f_(dc-2)``, and
  ``out_k = ECN(f_(k-1), b_(k+1))`` for k = 1 to dc-2.

``out_k``, divided by the coefficient of entry k, is the new ``R_e`` for the
edge of entry k. Its found count is the ECN's, so a symbol that the truncated
inputs could not reach gets the missing cost. This is our answer to the empty
configuration set of the reference document's section 2.4.

Trellis-EMS check node
~~~~~~~~~~~~~~~~~~~~~~

A code can instead be committed with the trellis-EMS (T-EMS) check node
(interface specification, register ``CODE_CNP``), which takes rows of degree 3
to 24. It works in the deviation space of Li, Gunnam and Declercq, "Trellis
based Extended Min-Sum for decoding nonbinary LDPC codes". It searches the
configurations with at most two deviations from the most reliable symbol of
each edge and keeps three minima per deviation. Every input of a row has 16
real entries, because the variable-to-check message always has F = 16.

In this section a cost is 8 bits and every sum saturates at 255. An absent
value compares above every cost, and a sum with an absent term is absent. Edges
are numbered j = 0 to dc-1 in the order of the row's entries.

1. ``z_j = m_j[0].sym`` and ``beta`` is the XOR of all z_j. Entry k = 1 to 15
   of ``m_j`` is the deviation ``eta = m_j[k].sym XOR z_j`` (never 0) of edge j
   at cost ``m_j[k].cost``. An edge has at most one deviation of each eta.
2. For every eta from 1 to 63 the three cheapest deviations over all edges are
   kept as ``(c1, e1)``, ``(c2, e2)``, ``(c3, e3)``, cost and edge, ordered by
   cost and then by edge, both ascending. Each comes from a different edge.
   Any of them may be absent.
3. A pair is an unordered ``{a, b}`` of deviations with ``a XOR b = eta`` and
   ``a < b``, taken on two different edges. Given two lists of deviations, each
   in the order of step 2, the pair is priced as follows, with ``x1, x2`` the
   first two entries of the list of a and ``y1, y2`` those of b.

   * If ``x1`` and ``y1`` are on different edges, the price is ``x1 + y1`` on
     the path ``{edge(x1), edge(y1)}``.
   * Otherwise it is the cheaper of ``x1 + y2`` and ``x2 + y1``, and on equal
     costs ``x1 + y2``. The path is the two edges of the sum that was taken.

   ``Q(eta)`` is the cheapest of the single deviation ``c1`` (path ``{e1}``)
   and every pair of eta, each pair priced from the lists of step 2. It is
   ordered by cost, then a single before a pair, then the lower a. ``R(eta)``
   is the cheapest pair of eta priced from the same lists with every deviation
   of edge e1 removed first (no removal when c1 is absent), ordered by cost and
   then by the lower a. Either may be absent. R is exact with three minima,
   because at most one entry of each list is removed.
4. The output of edge i gives ``eta = 0`` the cost 0. For eta from 1 to 63 it
   gives ``Q(eta)`` when i is not on Q's path. Otherwise it gives the cheaper
   of the best single deviation from another edge (c1 when e1 is not i, else
   c2) and ``R(eta)`` if i is not on R's path. The symbol is
   ``beta XOR z_i XOR eta``. A deviation that edge i cannot reach this way gets
   255.
5. The 64 (symbol, cost) candidates of edge i are sorted by cost and then by
   symbol, both ascending, and the first 16 are the output, with F = 16.

Step 4 is exact for every edge off Q's path and for edge e1, so a weak edge
such as a punctured VN's flat message (usually e1 of nearly every eta) gets
the exact cost. For the second edge of a pair path it never gives less than the
exact cost of the two-deviation set, and this is the only approximation. Every
other edge offers 15 deviations, all reachable, so at least 16 candidates have
a real cost.

For example, take dc = 3 with edge 0 flat (16 entries at cost 0, deviations 1
to 15 at cost 0), edge 1 offering deviations 1 at cost 2 and 2 at cost 4, and
edge 2 offering 1 at cost 3 and 3 at cost 1, and every other deviation of
edges 1 and 2 at cost 10 or more. For eta = 2 the minima are
``(0, 0), (4, 1)``, Q(2) is the single 0 on path {0}, and R(2) avoids edge 0,
so it is the pair {1, 3} priced ``2 + 1 = 3`` on path {1, 2}. Edge 0 is on Q's
path and gets ``min(c2, R) = min(4, 3) = 3``, which is exact. Edges 1 and 2
get Q(2) = 0.

Decision
~~~~~~~~

At the end of every iteration the decision of VN v is the symbol with the
lowest a-posteriori cost

``P(a) = I(a) + R_A(a) + R_B(a) + R_C(a)``

summed without saturation (10 bits), where R_A, R_B and R_C are the stored
messages of v in its lowest, next and third block row (``R_C = 0`` for a VN of
weight 2), with ties to the lower symbol. A shortened VN's decision is 0.

Syndrome, early stop and iteration count
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After iteration k (k = 1, 2, ...) the syndrome of the decisions is computed,
``s_r = sum over the entries of row r of h * d_v`` over GF(64), and its weight
is the number of check rows with ``s_r != 0``. A weight of 0 ends the frame
with status OK and iteration count k. Otherwise, if k equals the job's
iteration limit, the frame ends with status DECODE_FAIL, iteration count k and
that weight. No syndrome is taken before the first iteration. The output is
the decisions of the information symbols that are not shortened.

Demapper and accuracy study
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The demapper sits outside the block, so its quantization lives in the model
and the testbenches (``klmodel.qam``), where we choose it by study. The
channel is 64-QAM with AWGN and a Gray labeling. Label bits 0 to 2 choose the
in-phase level and bits 3 to 5 the quadrature level, each group Gray coded
onto the levels -7, -5, ... 7, and the points are scaled to unit average
energy. The cost of label a is ``|y - x_a|^2 / N0``, which is ``-ln P(a | y)``
up to a constant, multiplied by a scale, less the smallest cost of the point,
rounded and saturated at 255.

The study runs n192_r12 at 30 iterations with 2,000 frames a point and finds
the FER 1e-2 crossing on the Eb/N0 axis, as the study of bit LLRs does. It
compares three decoders on the same channel:

=================================  ==========================================
Decoder                            Input
=================================  ==========================================
Fixed-point model                  quantized symbol costs
Floating-point FFT-domain          exact symbol likelihoods
sum-product
Fixed-point model                  6-bit max-log bit LLRs
=================================  ==========================================

Decoding from costs must come within 0.25 dB of the floating-point reference
and need no more Eb/N0 than the decoder fed bit LLRs. Each fixed-point decoder
runs at the best CNP offset of a short scan. The scale (cost steps per
natural-log unit), the rounding and the offset of cost decoding are chosen by
the study, which ``make accuracy`` runs when ``ACCURACY_ARGS`` selects its
part (``--parts qam``). Its figures are in the document "Klatovy-LDPC",
section "Measured results".

Rate matching and HARQ
----------------------

The circular buffer of a code holds the bits of every symbol except the P
punctured symbols at the start of the codeword and the S shortened symbols at
the end of the information part (symbols K-S to K-1), in codeword order. Its
length is ``L = 6 * (N - P - S)`` bits. Buffer position p holds codeword bit
``6P + p`` when ``p < 6 * (K - S - P)`` and ``6P + 6S + p`` otherwise.

Redundancy version r (0 to 3) sends E bits, taken from buffer positions
``(k0[r] + j) mod L`` for j = 0 to E-1, so E > L repeats bits. The position
steps and wraps; no divider is used.

On receive, the E input LLRs (6-bit, sign-extended) are accumulated into a
staging buffer of L positions that starts at 0, saturating each sum at -127 and
127 after every addition. Positions not sent stay at 0. After the whole fetch
has succeeded, a NEW job copies the staging buffer into its HARQ slot and a
COMBINE job adds it position by position, saturating at -127 and 127. A
COMBINE on a slot that is not valid acts as NEW. The slot then becomes valid.
The decoder's soft LLR of codeword bit ``6P + p`` (or ``6P + 6S + p``) is the
slot's value at position p, and punctured symbols get 0.

On transmit, the encoder's codeword is read the same way and the E bits are
packed LSB first into bytes (bit j of the output is bit ``j mod 8`` of byte
``j div 8``), with the unused high bits of the last byte at 0.

Receive hardware
~~~~~~~~~~~~~~~~

kl_ratematch runs a job through two stages. The fetch stage asks the DMA for
the job's E bytes and turns the byte stream into staging words of 16 positions.
The stream walks through positions k0, k0 + 1 and so on, so we cut it at the
end of every word and at L, and each piece is added into one word under a lane
mask. For example, with k0 = 401 and L = 1,584 the first piece fills lanes 1 to
15 of word 25, and the piece after position 1,583 starts again at lane 0 of
word 0. A ring of two beats holds the bytes not yet placed, and a beat is taken
only into a slot that is empty at the start of the cycle, so the DMA ready
never waits on the piece decision. When k0 or L is not a multiple of 16, a
piece needs both beats and the fetch takes a beat every second cycle, which
costs about E/16 cycles (69 for E = 1,134). A word is read, added to and
written back two cycles later. The fill never meets the same word twice within
one lap of the buffer, which is at least 13 words for any code the table
accepts, so the read-modify-write needs no forwarding. The staging RAM is never
cleared. A valid bit per word, cleared when a fetch starts, makes an unwritten
word read as 0.

The commit stage owns the HARQ slots. A slot word holds the 96 LLRs of 16
buffer VNs, so a slot is 24 words and the 32 slots are one single-port RAM.
After a good fetch the stage reads the six staging words of each slot word,
adds the old slot word on a COMBINE of a valid slot, and writes the word back.
After reset the stage writes zeros to all 768 slot words, one a cycle, before
it takes its first job, because the model starts every slot at 0. A NEW whose
buffer ends inside a slot word also reads that word and keeps the LLRs past
the end, which hold what earlier jobs left there.
The read of slot word k and the write of word k - 1 fall in different cycles
of the six, so one port is enough. The slot is then valid, and we write the
decoder's context one block column word (16 VNs) at a time. VN v sits at
buffer VN ``v - P``, or ``v - P - S`` from column K on, so the 16 VNs of a
context word come from two neighbouring slot words turned by ``-P mod 16``
or ``-(P + S) mod 16``. Because K is a multiple of 16, a context word never
needs both turns. Punctured and shortened VNs are masked to 0. With P above
16, a context word can lie wholly in the punctured part. It still takes its
two reads, and both slot words are clamped to word 0 of the job's slot, so
every read stays inside that slot.

==================  ==========================================  ==================
Memory              Contents                                    Size
==================  ==========================================  ==================
Staging             16 LLRs per word, valid bit per word        144 x 128 bits
HARQ slots          96 LLRs per word, 24 words per slot         768 x 768 bits
Codeword banks      one symbol per word in each of 16 banks     16 x 26 x 6 bits
==================  ==========================================  ==================

The fetch of the next job starts as soon as the commit stage has read the
staging buffer, so the DMA latency and the staging fill overlap the context
write of the job before. A commit takes about L/16 cycles for the copy or
add and two cycles per context word. On n384_r13 with E = 1,152 and a memory
latency of 200 cycles, loads queued back to back complete every 279 cycles.

A read error or an abort before the copy or add leaves the slot alone, and a
NEW then clears the slot's valid bit. An abort that arrives once the copy or
add has begun lets the commit finish and only changes the status to ABORTED.

Symbol mode
~~~~~~~~~~~

A 64-QAM point carries six coded bits. When the transmission starts on a
symbol boundary those six bits are one GF(64) symbol, and the demapper can
hand us the 64 costs of the point instead of marginalizing it into six bit
LLRs. Received symbol j of a symbol-cost job is 64 bytes, byte a being the
cost of label a, where bit i of the label is rate-matched bit ``6j + i``. These
are the bits of an encode job's output, so a 6-bit group of that output is the
label that the modulator maps to a point. Encode jobs do not change. Software
that sends 64-QAM uses an aligned RV and an E that is a multiple of 6.

The receive path de-rate-matches whole symbols. Buffer symbol m is bits
``6m`` to ``6m + 5`` of the bit buffer, so the buffer holds
``L_sym = N - P - S`` symbols and buffer symbol m is codeword symbol ``P + m``
when ``m < K - P - S`` and ``P + S + m`` otherwise, the rule of the bit buffer.
L is always a multiple of 6, but k0 need not be, and a cost job is only
accepted on an RV whose k0 is (section "Codes"). Received symbol j then lands
on buffer symbol ``(k0/6 + j) mod L_sym``. E counts symbols, 1 to 1,536. When
E exceeds ``L_sym`` the job wraps, and the costs of a symbol received again
are added label by label, saturating at 255. A symbol that nothing lands on,
and every punctured symbol, keeps all 64 costs at 0. Shortened symbols are
pinned by the decoder as in a bit-LLR job.

For example, take n384_r13 (Z = 64, N = 384, K = 128, P = 16, S = 16) and
RV 3, whose k0 of 1,584 is buffer symbol 264 of 352. With E = 400, received
symbols 0 to 87 land on codeword symbols 296 to 383, and symbol 88 wraps to
buffer symbol 0, which is codeword symbol 16. Symbols 88 to 183 fill codeword
symbols 16 to 111, and symbols 184 to 399 jump over the shortened 112 to 127
and fill 128 to 343. Codeword symbols 296 to 343 are received twice, so their
costs are the saturated sums of two points. Symbols 0 to 15 are punctured and
read as all-zero costs, and 112 to 127 are decided as 0.

A cost job holds no HARQ slot. A slot that held costs would need 512 bits a
symbol, 196,608 bits a slot and 6.3 Mbit for 32 slots, which is far too much
for this feature. Combining therefore stays on the bit-LLR path, and software
that wants to combine 64-QAM retransmissions asks the demapper for bit LLRs. A
cost job leaves every slot as it was, never waits on a slot's serialization,
and its record has COMBINED = 0.

The cost load uses no staging buffer either. The fetch asks the DMA for
``64 E`` bytes at any alignment, so the request length and the rate matcher's
byte count are 17 bits (section "AXI4 manager"). The fetch
gathers the four 16-byte beats of a received symbol into one transfer of 64
costs and sends it through kl_layer's load port straight into the job's
context (section "Intrinsic contexts"), at up to a beat a cycle. The port has
back-pressure, and the fetch reserves room before each burst as every DMA
read client does, so the manager is never held by the rate matcher.

The symbol counter steps codeword positions, kept as a block column and an
index t within it, rather than buffer positions. At the start of a job a short
sequential subtraction turns the start symbol and symbol P into column and
index, so no divider is built. Each step adds one to the index and carries
into the column at Z. After symbol ``K - S - 1`` the counter jumps to column
``nb - mb``, index 0, which is symbol K because K is a multiple of Z, and after
symbol ``N - 1`` it wraps to symbol P. A transfer names VN t of its column as
word ``t div 16`` and lane ``t mod 16``. A repeated symbol is simply written
again, and kl_layer adds it.

Every load, bit or cost, first sends ``ctx_start`` with its context and kind.
A cost job's load response waits until its last transfer has been accepted and
``cost_wr_idle`` says that nothing is still on its way into the RAM, so the
context joins the decoder queue only when its last write has landed. A read
error or an abort during a cost load stops the writes, lets the outstanding
bursts drain, frees the context and answers READ_ERR or ABORTED. There is no
slot to protect, and a reset in mid-load leaves nothing that a later job
relies on, because the next load of the context starts again with
``ctx_start``. The response of a cost job always has ``combined`` and
``added`` at 0.

Transmit hardware
~~~~~~~~~~~~~~~~~

The transmit path writes the codeword into 16 symbol banks in circular-buffer
order, so buffer symbol u lands in bank ``u mod 16`` and the punctured and
shortened symbols are never written. It then copies symbols 0 to 15 behind the
last buffer symbol once more. An output piece of 96 bits starts at bit
``6u + i`` and covers symbols u to u + 16, which thanks to the copy never
wraps. The next piece starts 16 symbols later, less U when that passes the
end of the buffer of U symbols, with the same bit offset i. The start of the first
piece is ``(k0 div 6, k0 mod 6)``, where the division is a multiplication by
2,731 and a shift by 14, exact for every k0 below 4,096. The pieces are packed
into 128-bit beats in 32-bit units, and the last beat is masked at E bits. A
piece takes two cycles, so the path sends 48 bits a cycle. The packing into
beats (kl_pack_bytes) is shared with the output writer.

Encoder
-------

The encoder takes K-S information symbols, inserts the S shortened zero
symbols, and computes for each block row i and position k (0 <= k < Z) the sum
``s_i(k)`` of ``h * x_v`` over the row's information entries. Summing the rows
with the weights ``w_i`` cancels every parity column but the last, so
``p_(mb-1)(k) = (sum over i of w_i * s_i(k)) / D``. Back-substitution then
gives ``p_0 = (s_0 + b_0 * p_(mb-1)) / a_0`` and
``p_j = (s_j + b_j * p_(j-1)) / a_j`` up to ``p_(mb-2)``. Here s_i(k) is at
position k of the row and parity blocks have shift 0, so the parity symbol of
column j at position k is ``p_j(k)``.

The hardware avoids the chain of back-substitution. It keeps the running
weighted sum ``T_j = sum over i <= j of w_i * s_i`` and solves every parity
symbol directly as ``p_j = (T_j + b_0 * p_(mb-1)) / (w_j * a_j)``, which is the
same value, because the weighted rows 0 to j telescope to
``T_j + w_j * a_j * p_j + b_0 * p_(mb-1) = 0``.

Information columns of weight 3 need no new logic in the encoder, because the
parity part keeps its dual-diagonal shape. A job reads the code's own entry
count instead of 2 nb, and each information entry is one multiply-accumulate
per 16 positions whatever its row's weight. Each extra entry adds Z/16 cycles,
so the 66-entry code at Z = 16 (w3_c1) takes 147 cycles from request to last
codeword beat, against 129 for the 48-entry code of release 1.0 (kl_enc
``encode_cycles``, under ``make test``).

Rows above 12 need nothing either, and the encoder never reads the code's
check-node kind. A 68-entry code at Z = 16 with four rows of 17, and one with
rows of 22, 22, 12 and 12, each take 149 cycles.

Decoder microarchitecture
-------------------------

Lanes and memories
~~~~~~~~~~~~~~~~~~

kl_layer owns the frame memories. VN ``c * Z + t`` lives in bank ``t mod 16``
at word ``(c, t div 16)``. A pass works on the 16 check rows ``16p`` to
``16p + 15`` of one layer, and its base entry (c, s) needs VNs
``t = (16p + l + s) mod Z`` for lanes l = 0 to 15. Z is a multiple of 16, so
these fall in 16 different banks and lane l meets bank ``(l + s) mod 16``. One
rotator in each direction connects banks to lanes.

======================  ===========================================  ====================
Memory                  Contents                                     Size
======================  ===========================================  ====================
Intrinsic context (3)   64 costs (512 bits) or 6 LLRs per VN,        3 x 196,608 bits
                        one RAM per bank
Written flags (3)       one flag per VN                              3 x 384 bits
Message RAM             message of each edge, halves A, B and C,     3 x 768 x 229 bits
                        two decoder slots
Decisions (2)           one symbol per VN                            2 x 2,304 bits
Output buffer           information symbols of the unloading frame   1,920 bits
======================  ===========================================  ====================

The edges of a VN are kept at the VN's address in three message halves, by
block row: the edge in the column's lowest block row in half A, the next in
half B and a third, if there is one, in half C. A weight-2 column leaves its C
word unused. A pass on an edge reads the column's other one or two halves and
writes its own, so a pass on an A edge of a weight-3 column reads B and C and
writes A. Two halves are read in the same cycle at the same bank word, because
they are separate RAMs. Every half of every bank then sees at most three
accesses in a 16-cycle edge slot (the other-edge read for the message path,
the write of the new message and the other-edge read for the decision), and
each has a fixed time slot, so the message RAMs are single-port.

The commit gives every base entry its half, a flag for a weight-3 column and
the block rows of the column's other entries, and the decoder copies them into
the slot's entry table with the entry. kl_layer looks nothing up at pass time.
The decision is written by the column's last edge in layer order, the one in
half C of a weight-3 column and in half B otherwise.

No memory is cleared. A frame keeps one flag per layer that says whether the
layer has been processed for this frame, and a message read from a layer that
has not is passed on as uniform. This holds for every half, so in the first
iteration a pass on the B edge of a weight-3 column gets a real message from A
and a uniform one from C. A pass killed at its frame's end or by an abort reads
nothing, so its other-edge messages are passed on as uniform too, because the
RAM output still holds an older word. A weight-2 column's second message is
always uniform.

An abort of a decoding frame acts at the next pass issue. The issue gate sees
only registered stop conditions, so a pass that issues in the cycle the abort
arrives is entered as killed, like the passes already in flight. The decoder
answers ABORTED as soon as the abort reaches it, without waiting for the killed
passes to leave the pipeline. They read and write nothing, so the decoder slot
can take its next frame at once. A syndrome pass still running for the aborted
frame does not end the next frame, even when its syndrome is zero.

Intrinsic contexts
~~~~~~~~~~~~~~~~~~

Three contexts serve the two decoder slots, so that one can be loaded while
the other two are decoded. A context holds the intrinsic input of one frame,
either bit LLRs or symbol costs, and its load tags it with the kind. A decoder
slot takes the kind from the tag when it takes the job and keeps it until the
frame leaves, and every pass of the slot reads its context in that kind. The
tag is bit LLRs after reset.

Each context has a RAM of its own in every bank, 48 words of 256 bits behind
kl_ram_sp. That makes 48 RAMs and 589,824 bits, where the three LLR contexts of
the earlier releases held 55,296 bits of flops. The plan had one
fakeram7_64x256 for each, but the RAM wrapper picks the shape of least area,
which for 48 by 256 is ten fakeram7_64x28 tiles side by side (877.8 against
1,556.1 um2), so the macro build has 480 context tiles and kl_layer_mem 912
macros in all. A VN keeps its 64 costs in two words, labels 0 to
31 in word 0 and labels 32 to 63 in word 1. A bit-LLR VN uses bits 47:0 of its
word 0, and the bit load writes that word with the other bits at 0, in the
same cycles as before.

The three contexts must not share one port. The load writes its context without
a ready, every second cycle for bit LLRs, while the decoder reads the other two
contexts at fixed phases. With all three contexts in one single-port RAM a
bank, a write would meet a read, and either a decoding frame would read a wrong
intrinsic or the next frame would decode stale LLRs. With RAMs of their own,
the loading context sees only the load, and a bit-LLR load keeps its cycles.

=================  ===  ==============  ==================================================
Port               Dir  Type            Description
=================  ===  ==============  ==================================================
ctx_start          in   kl_ctx_start_t  one-cycle pulse before a load's first write, with
                                        the context and whether it holds costs
ctx_wr             in   kl_ctx_wr_t     bit-LLR write of 16 VNs of one block column word,
                                        at most every second cycle, with no ready
ctx_wr_valid       in   logic           ctx_wr holds a write
cost_wr            in   kl_cost_wr_t    the 64 costs of one VN, with its context, block
                                        column, word and lane
cost_wr_valid      in   logic           cost_wr holds a write
cost_wr_ready      out  logic           a write is taken, low while a read-modify-write
                                        is in progress
cost_wr_idle       out  logic           no accepted cost write is still on its way into
                                        the RAM
=================  ===  ==============  ==================================================

A cost load writes one VN per transfer. The first write of a VN since the
load's start is a plain write of both words and sets the VN's written flag. A
later write of the same VN comes from repetition, so kl_layer reads both words,
adds the new costs label by label with saturation at 255 and writes them back.
A plain write takes two cycles and a read-modify-write four, and a received
symbol takes at least four cycles to arrive as four bus beats, so the port
keeps up with the fetch. ``ctx_start`` of a cost load clears the context's 384
written flags, and a read of a VN whose flag is clear gives all-zero costs. No
RAM is ever cleared, as in the staging buffer. The rate matcher waits for
``cost_wr_idle`` before it answers the load, so the last write has landed
before the context joins the decoder queue.

A bit-LLR slot reads as before, once a path in each edge slot. A cost slot
reads word 0 at the same phase and word 1 eight cycles later, in both paths.
The back end's phases follow the CNP output time of the row's kind,
``LEAD + out_phase + OUT_LLR_READ_AT`` modulo 16, which is 2 for EMS and 13
for T-EMS with ``tems_out_delay`` at 91.

========================  ======  ======
Read, phase in edge slot  Word 0  Word 1
========================  ======  ======
Front end                 3       11
Back end, EMS row         2       10
Back end, T-EMS row       13      5
========================  ======  ======

The six phases are all different, so the two paths of a slot never read its
context in the same cycle, and ``kl_ram_phases_apart`` checks the word-1 reads
at elaboration as well. A word of a VN that was never written is forced to 0
as it leaves the RAM. Beat b carries labels 4b to 4b+3, so word 0 serves beats
0 to 7 and word 1 beats 8 to 15. A RAM's read data changes with the next read
of the other path, so each path sends the word's first 32-bit slice (four
costs) straight on and keeps the other seven in a holding register of 224
bits per bank, which shifts one slice out a cycle. That makes 7,168 bits of
holding registers over both paths and 16 banks. A rotator of 32 bits a lane
beside the LLR rotator brings the slices to their lanes, so no 256-bit word is
ever rotated.

The read data of every port leaves kl_layer_mem through one AND-OR level
behind the RAMs, because a unit's outputs have only 848.8 ps after the clock
edge. Each port keeps its context or half number in a register as before, and
every bank keeps its own decoded copy of that select, loaded in every cycle
from the register's next value. A context number past the last context
selects no context, so its word reads as 0. The zero flag of a cost VN is
registered one cycle ahead for each bank. We look it up twice, for the new
read and for the held one, with the tags and written flags as this cycle's
load start and cost write leave them, and the read enable picks one. The flag
therefore equals a lookup of the registered read in every cycle, also while a
port holds its last read or its context is started or written, and the
equivalence does not rest on the rule that a context under load is not read.

======================================  ========  =====
Registers                               Per bank  Total
======================================  ========  =====
``fe_llr_sel_q``, ``be_llr_sel_q``      3         96
``fe_zero_q``, ``be_zero_q``            1         32
``fe_msg_sel_q``, ``fe_msg_sel2_q``     3         96
``be_msg_sel_q``, ``be_msg_sel2_q``     3         96
======================================  ========  =====

kl_intrinsic takes ``in_costs`` with the control word on beat 0 and holds it
for the edge slot. In a cost slot it passes the four costs of beat b through
to its output with the two cycles of the LLR path (``INTR_LATENCY``), so its
output and latency are the same for both kinds. kl_vnu, kl_perm, kl_cnp, the
T-EMS engine and the pass scheduler do not change, and neither does any
pipeline time.

kl_layer asserts that no load writes a context that a decoder slot holds, that
no live pass reads a context that is being loaded or reads it in the wrong
kind, that no two reads of one context fall in one cycle, and that the load
port's valid and data hold until ready.

Datapath units
~~~~~~~~~~~~~~

All 16 lanes run in lockstep on the same base entry, shift and coefficient, so
one control word (``kl_lane_ctl_t``: valid, beat, edge index, row weight and a
pass tag) travels beside the 16 lanes' data. Every unit has a fixed latency,
given in kl_pkg, and passes the control word through with its data. The
datapath never stalls.

==============  ============================================================
Unit            Behaviour at its ports
==============  ============================================================
kl_intrinsic    Takes six LLRs per lane on beat 0 of a 16-beat edge slot, or
                in a cost slot four costs per lane on every beat, and gives
                the costs of symbols 4b to 4b+3 on beat b, starting
                ``INTR_LATENCY`` cycles after beat 0.
kl_vnu          Message path: takes the cost beats, the two other edges'
                messages with their uniform flags and the shortened flag
                (sampled on beat 0), and gives the variable-to-check message
                as 16 pairs, best first, starting ``VNU_MSG_LATENCY`` cycles
                after beat 0. Decision path: takes the cost beats, the new
                message and the two other messages and gives the decision
                ``VNU_DEC_LATENCY`` cycles after beat 0. A weight-2 column's
                second other message comes with its uniform flag set.
kl_perm         Multiplies the symbol of every pair by the pass coefficient
                toward the check node and divides on the way back,
                ``PERM_LATENCY`` cycles each way.
kl_cnp          16 check-node processors, one row each. A pass reserves the
                CNP before it issues and the CNP's outputs then follow a
                fixed schedule (below).
==============  ============================================================

Variable node for columns of weight 3
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A VN of a weight-3 column has two other messages on every pass, so both paths
of kl_vnu take a second one (``msg_in_other2``, ``dec_in_other2``) with its own
uniform flag, sampled on beat 0 in the same cycle as the first. Each message
has its own lookup, which holds the 229-bit word for the whole slot and prices
four symbols a beat. The message path has two lookups per lane and the
decision path three (the new message and both other messages), which makes
128 and 192 lookups of 16 entries a cycle over the 16 lanes. The lookups run
side by side, so the second message costs area but no stage, and
``VNU_MSG_LATENCY`` and ``VNU_DEC_LATENCY`` stay at 24 cycles.

With beat 0 of a slot entering in cycle 0, beat b goes through these stages:

=========  ==========================================  ==========================================
Cycle      Message path                                Decision path
=========  ==========================================  ==========================================
b          message words, offset and shorten flags     the same
           are held (beat 0 only)
b+1        the 16 stored symbols are matched against   the same
           the beat's four, and on beat 0 every
           lookup forms its missing cost
b+2        every lookup selects the found cost, the    the same
           missing cost or 0
b+3        I + R1 + R2, saturated once at 255          I + R_new + R1 + R2 in 10 bits
b+4, b+5   the four candidates are sorted              the lowest of the four is found
b+6        merge into the running list of 16           running minimum
22         the list moves to the output register       the decision is captured
24         first pair at the output                    decision at the output
=========  ==========================================  ==========================================

The message path adds its three terms in 10 bits and saturates once. No term
is negative, so this gives the same cost as saturating after each add. The
decision path must keep all 10 bits, since four terms reach 1,020 and a 9-bit
sum would wrap and move the argmin. At the slow corner the worst path of both
units is still a lookup's missing cost, a 16-way select by the found count
followed by an add.

For a weight-2 column the layer holds ``msg_in_uniform2`` and
``dec_in_uniform2`` high. The second lookup then gives 0 to every symbol,
whatever ``msg_in_other2`` holds, and every output matches release 1.0 to the
bit and the cycle. A second message that is not uniform must have a found
count of 1 to 16, which an assertion in each path checks.

Check-node processor
~~~~~~~~~~~~~~~~~~~~

Each CNP has three ECN units, one for the forward chain, one for the backward
chain and one for the merges. An ECN unit works from its own two operand
registers, loaded by whole-message reads, so no RAM sits inside the bubble
loop. One ECN operation takes ``ecn_cycles = N_OP + 3 = 19`` cycles from its
operands to its result: one load cycle, 16 candidate cycles and two cycles
that place the fillers.

The row store of each lane is split by reader. The backward RAM keeps the
inputs ``m_1`` to ``m_(dc-2)`` for the backward chain, and the merge RAM keeps
the forward results ``f_0`` to ``f_(dc-3)`` for the merges. Each is 30 words of
224 bits, enough for three rows in flight, and sits behind the 1R1W wrapper.
A two-entry FIFO feeds the forward unit straight from the input, a register
holds ``m_(dc-1)``, and a two-entry buffer holds merge results and ``b_1``
until their output slot. Each ECN loads its operands one cycle before its
scheduled start, and the last input beat is taken straight from the port, so a
result can leave in the cycle the schedule says it is ready.

The pop and replace loop is the critical path of the block. Each bubble keeps
the cost of its current candidate and of the one after it, computed a cycle
ahead, so the loop is a 4-way compare and a select.

With cycle 0 the first input beat of a row, the results are ready at these
times:

* forward result ``f_k`` at ``32 + 19k``, and ``f_(dc-2)`` is output dc-1;
* backward result ``b_k`` at ``16 dc + 19 (dc - 1 - k)``, and ``b_1`` is
  output 0;
* merge k (output k, for k = dc-2 down to 1) starts when ``f_(k-1)``,
  ``b_(k+1)`` and the merge unit are all ready, and ends 19 cycles later.

The outputs leave back to back in descending edge order, each on a 16-cycle
boundary. Output 0 takes the first boundary at which every output k is ready
16k cycles before it, and output k starts 16k cycles before output 0. The
function ``kl_cnp_out_start(dc, k)`` in kl_pkg gives these times, and every
unit that needs them reads it there.

=========  ==================  ===================  =================
Weight     Outputs start       Last output ends     Output port busy
=========  ==================  ===================  =================
3          64, 80, 96          112                  48 cycles
4          80 to 128           144                  64 cycles
12         240 to 416          432                  192 cycles
=========  ==================  ===================  =================

Because the merges finish every 19 cycles and the port takes a message every
16, a merge result can wait up to 37 cycles (weight 11) for its slot. It waits
in the output buffer, whose entry is picked when the result is written and
freed when the output is loaded. The first output always leaves straight from
the forward unit's result register. The scheduler checks at elaboration that it
leaves before the next row's first forward result can overwrite that register.

Every row of weight dc therefore uses the input, each ECN unit and the output
port for at most 16 dc cycles, and rows of one weight can enter every 16 dc
cycles. A weight-12 row keeps each ECN unit busy for 10 operations of 19
cycles (190) against 192 input cycles. A store is handed to a new row once
the old row's age has passed its life (432 cycles at weight 12) and its output
sequencer has taken it up. The age counts from the reservation, so the accept
can come up to the lead minus one cycle before the old row's last output beat,
while the new row's first write to the store comes a full lead later. Three
stores therefore cover rows 16 dc cycles apart at every weight, including
weight-3 rows at a lead of 33 cycles. The read and write times of each weight
are tabulated in the document "Formal proofs", section "Row store lifetime".

The scheduler reserves the CNP for a pass one fixed lead time before the
pass's first input beat. The reservation table (kl_cnp_rsv) accepts an EMS
row only when a row store is free and its three ECN units and its
output port will be free at the times the new row needs them under this
schedule. A row that follows a row of a different weight is therefore delayed
at issue rather than inside the CNP, and every output keeps its fixed time and
so its RAM time slot. The table counts each store's age from its accept. A
store that has never held a row sits at the saturated age, so it raises no
start flag when first taken. When the age reaches a unit's start time for that
weight, the unit's sequencer in kl_cnp_sched takes up the row and drives the
unit's commands to all 16 lanes.

Both check nodes in one CNP
^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each lane of kl_cnp holds an EMS processor (kl_cnp_proc) and a T-EMS engine
(kl_tems) side by side. Both see every input beat of the lane, and a mux after
them picks the one whose row owns the output port in that cycle. One scheduler
drives both. kl_cnp_sched still sequences the EMS rows, and kl_tems_sched, the
engine's own sequencer, takes the T-EMS rows that the reservation table hands
it. The EMS side is sized for rows of weight 3 to 12 (``ems_max_row_weight``)
and keeps its row stores, ECN schedule and tables exactly as before.

The layer scheduler reserves a row with its weight and its kind
(``rsv_kind``, held with ``rsv_dc`` until ``rsv_ready``). The reservation
table looks at the kind first and then at the resources of that kind:

=============  ==========================================  ==========================================
Resource       EMS row                                     T-EMS row
=============  ==========================================  ==========================================
Input port     16 dc cycles from cycle 0                   16 dc cycles from cycle 0
Row store      one, until its life has passed              none
ECN units      at their fixed times, as before             none
T-EMS engine   none                                        every register set, by the engine's fit
Output port    ``kl_cnp_out_start(dc, dc-1)`` to           ``kl_tems_out_start(dc, 0)`` to
               ``kl_cnp_out_start(dc, 0) + 15``            ``kl_tems_out_start(dc, dc-1) + 15``
=============  ==========================================  ==========================================

As before, whether a row of each weight fits is worked out a cycle ahead, now
once per kind, so ``rsv_ready`` is still a lookup of registered bits. A T-EMS
row needs both the table's own fit for the two ports and the engine's
registered ``fits``. A T-EMS row never takes a row store, never moves the
store allocation pointer and never books an ECN unit, so the EMS rows around
it are scheduled exactly as if it were not there, apart from the shared ports.
An EMS-only stream is therefore accepted in the same cycles and gives the same
outputs at the same times as a build without the engine.

Output port
^^^^^^^^^^^

Both kinds share one output busy count, which is booked in admission order. A
row is accepted only if its first output beat comes after the last output beat
of the row accepted before it. Because every booked window is later than the
one before, this is the last output beat of every earlier row, whatever their
kinds. Output windows therefore never overlap, and rows leave the port in the
order they were accepted. The input port works the same way with its own
count, which covers 16 dc cycles for either kind.

EMS outputs keep their descending edge order and times. A T-EMS row sends its
edges in ascending order, back to back, edge k from row cycle
``kl_tems_out_start(dc, k) = 16 dc + tems_out_delay + 16 k``, with found = 16.
With ``tems_out_delay`` at 91 cycles:

=========  ==================  ===================  =================
Weight     Outputs start       Last output ends     Output port busy
=========  ==================  ===================  =================
3          139, 155, 171       187                  48 cycles
12         283 to 459          475                  192 cycles
17         363 to 619          635                  272 cycles
22         443 to 779          795                  352 cycles
24         475 to 843          859                  384 cycles
=========  ==================  ===================  =================

For example, take a T-EMS row of weight 17 accepted in cycle A at a lead of 32
cycles. Its input runs from A + 32 to A + 303 and its outputs from A + 395 to
A + 666. An EMS row of weight 12 sends its first output 240 cycles after its
own cycle 0, so it can be accepted from A + 395 on, and its first output beat
then comes in A + 667, straight after the T-EMS row's last one. The input port
sits idle from A + 304 to A + 426, which is the price of the mixed stream. A
second T-EMS row of weight 17 could instead be accepted at A + 272 and keep
both ports busy.

Rows in flight
^^^^^^^^^^^^^^

The scheduler keeps a small queue of the kinds of the rows that hold or wait
for the input port, in accept order. Beats of a T-EMS row leave the EMS row
stores, the forward FIFO and the store pointer alone, and the T-EMS engine
sees them because it sees every beat.

T-EMS rows wait in a second queue of eight from their accept to their first
output. Each entry holds the weight, the tag (taken on the row's first input
beat) and the cycle of a free-running clock in which the row's first output
must be loaded, which is two cycles before it reaches the port, as for EMS.
When the head's cycle comes, the output control word is loaded with edge 0 and
then steps through the edges on its own. The T-EMS fit also requires a free
entry in this queue. This is only a guard, because the output port rule keeps
far fewer rows waiting (each needs its own window of at least 48 cycles
within the next few hundred).

The select of the lane's output mux (``out_sel``) is registered beside
``out_ctl``, so the mux sits behind the lane registers of both engines and
adds no stage.

Checks
^^^^^^

The assertions of kl_cnp_rsv and kl_cnp_sched check that the output port is
never booked twice, that no cycle has an output of both kinds, that every
input beat falls in the input slot of a reserved row of its kind and none is
missing, and that neither queue overflows. The property module of the
scheduler follows every accepted row of either kind and checks that each
output edge starts at its tabled time by kind and in the right edge order.

The bounded proof of the scheduler takes rows of both kinds, with a free
engine fit. The induction proofs of the output port (kl_cnp_sched_out) and
the row stores (kl_cnp_sched_store) take EMS rows only. Their invariants
describe EMS rows, so in the simulator they are checked only while no T-EMS
row holds a port, and the property module and the assertions above cover
T-EMS rows there. Three other induction proofs cover the ports with T-EMS
rows. The port booking of both kinds is proved on kl_cnp_rsv at full weights
(kl_tems_cnp_rsv), the output times of T-EMS rows alone at weights 3 to 6 and
a lead of 32 cycles (kl_tems_cnp_out), and those of both kinds mixed at
weights 3 and 4, a lead of 1 cycle and a free engine fit (kl_cnp_mix_out).

The assertions of the CNP and of the T-EMS engine are disabled during reset
and at time zero, because a random start state can show a clock edge then,
before the testbench lowers rst_n. They are simulation checks. The proofs read
the RTL with SYNTHESIS defined, so they skip these sections and state their
own properties in the property modules.

T-EMS engine
~~~~~~~~~~~~

Every CNP lane has a T-EMS engine (kl_tems) beside its EMS processor, and one
sequencer (kl_tems_sched) drives all 16 engines with the same command word in
every cycle. A row uses four register sets, and each set takes the next row
as soon as the row has moved on:

1. While the row's 16 dc input beats arrive, the input registers keep z of
   every edge and beta, and the minima table collects the three cheapest
   deviations of every eta.
2. The extra column scans the finished table for Q and R of every eta.
3. The output set holds Q, R and the minima that step 4 needs while the edges
   are selected and sent, one pair a cycle.

All times below are row cycles, with cycle 0 the row's first input beat.

Input and minima table
^^^^^^^^^^^^^^^^^^^^^^

Beat 0 of edge j gives z_j, which we keep for every edge, and folds it into
beta. Every other beat is the deviation ``eta = sym XOR z_j`` at its cost,
inserted into the table entry of eta by a read-modify-write. The entry is read
in the cycle after the beat and written in the cycle after that. A new
deviation goes after the entries of equal cost, because the edges of a row
arrive in ascending order. The symbols of one edge are distinct and beat 0 is
never a deviation, so two updates of one eta are at least two cycles apart and
the read always sees the previous write. No bypass is needed.

The table hands itself to the extra column in the cycle of the row's last
write (cycle 16 dc + 1). The scan register is loaded from the table's next
state, which includes that write, and the table's per-eta counts are cleared
in the same cycle. The next row's first read comes at its cycle 2, so rows can
follow each other every 16 dc cycles without a second table.

Extra column
^^^^^^^^^^^^

The scan register is a copy of the table with 64 entries, entry 0 empty. While
the scan visits eta1, entry x holds the minima of ``x XOR eta1``. Entry 0 is
then the list of eta1 and entry eta the list of ``eta1 XOR eta``, so the
pricing of every eta reads its two lists from fixed places. We visit eta1 in
Gray order (eta1 of step s is ``s XOR (s >> 1)``), because the register then
moves from one step to the next by swapping its halves along a single bit, the
lowest set bit of s. This replaces the XOR butterfly with one 2:1 choice per
bit and needs no pipeline registers.

The two symbols of a pair of eta differ in the top bit of eta, and the lower
one, a, has that bit clear. Pricing eta only at the steps where eta1 is a
would leave its adders idle in half of the scan, so each pricing lane serves
two etas with the same top bit:

* While eta1 has the top bit clear, the lane prices the pair {eta1, eta1 XOR
  eta} of its low eta. Entry 0 is the list of a and entry eta that of b.
* While eta1 has the top bit set, it prices the pair {eta1 XOR eta', eta1} of
  its high eta eta'. Entry eta' is then the list of a and entry 0 that of b.
  The step with eta1 = eta' would give {0, eta'}, which is not a pair, and the
  high eta ignores it.

Lane 0 serves eta 1 alone, the only eta with top bit 1. Lane n from 1 to 31
serves n + h and n + 2h, with h the highest power of two not above n, so 32
lanes replace one per eta. For example, lane 2 serves etas 4 and 6. At eta1 =
3 it prices {3, 7} for eta 4, and at eta1 = 5 it prices {3, 5} for eta 6.

Every pair is priced in one step, twice, for Q from the plain lists and for R
from the lists without the served eta's e1. The lane always adds entry 0 to
the served entry, so for the high eta the first list is that of b. The lane
then takes the other cross sum on equal costs and the high eta turns the path
around, which prices the pair exactly as step 3 says.

Each eta keeps c1, e1, c2 and its running Q and R in a column state of its own
(kl_tems_eta), and takes the lane's prices only at its own steps, with a =
eta1 for the low eta and a = ``eta1 XOR eta'`` for the high eta. It keeps the
better of each by (cost, a). Q starts as the single c1 and R as absent, both
with a = 0, so a single beats a pair of equal cost and an absent price never
replaces R. The scan order therefore does not change the result.

Which entries a price takes (the first two of a list, or those left after
removing e1, and whether the first entries lie on different edges) depends
only on edges. It is worked out one step early from the register's next state,
together with the eta that the lane serves next, which is given by the top bit
of the next eta1. The lane forms the eight sums of every two entries from the
same next state, with the third entries together left out, and registers them
beside the choices. The pricing stage then selects registered sums by the
choice, compares the two cross sums and takes the path's edges from the
current lists, so the broadcast list of eta1 feeds no adder in that stage.
This relies on every priced step following a swap, because the choices and
sums are taken from the swapped register in the cycle before. A lane holds
these registers:

=================  ====  ==================================================
Register           Bits  Contents
=================  ====  ==================================================
``high_q``         1     the high eta is served in this step
``q_choice_q``     9     entries of the Q price, split flag and two picks
``r_choice_q``     9     entries of the R price, without the served e1
``sum_q``          72    the eight sums of the step, 9 bits each
``q_price_q``      19    Q price of the step, key and path
``r_price_q``      19    R price of the step
=================  ====  ==================================================

Synthesis keeps 116 of these 148 bits. The picks of ``q_choice_q`` are
constants, ``r_choice_q`` needs five bits, and ``high_q`` is merged with the
bit of the column's eta1 register that it copies.

=============  =========================================================
Scan cycle     Action
=============  =========================================================
16 dc + 1      scan register loaded, every eta takes c1, e1 and c2, Q = c1
16 dc + 1 + s  swap along the lowest set bit of s (s = 1 to 63), choices
               and sums of step s registered in every lane
16 dc + 2 + s  step s priced in every lane
16 dc + 3 + s  price of step s compared with the running best
16 dc + 67     z and beta move to the output set
16 dc + 68     Q, R and the minima move to the output set
=============  =========================================================

Output selection
^^^^^^^^^^^^^^^^

The output set holds, for every eta, Q with its path, R with its path, c1, e1
and c2, all as 8-bit costs with 255 for an absent value and edge 31 for an
absent edge. Edge k is read in the 16 cycles from ``16 dc + 68 + 16 k``. Each
cycle takes the four symbols ``4b`` to ``4b + 3`` of group b. Their deviations
``a XOR beta XOR z_k`` share the upper four bits, so one 16:1 choice of four
columns and a 4:1 choice per candidate find them. Each candidate is priced by
step 4, and eta = 0 gets 0. The four are then sorted and merged into the list
of the 16 best by kl_vnu_sort4 and kl_vnu_top16, the same modules as the VNU's
message path. The groups come in ascending symbol order, so an equal cost
keeps the lower symbol, as step 5 asks. The list of edge k leaves through the
output shift register while edge k + 1 is merged, so the port gets one pair a
cycle with no gap. A T-EMS output always has 16 real entries, and the list's
first cost is always 0, so the shift register's subtraction leaves it as it is.

Latency and pace
^^^^^^^^^^^^^^^^

The first pair of edge k leaves at ``kl_tems_out_start(dc, k) = 16 dc + 91 +
16 k``, so tems_out_delay is 91. It is the table's two write cycles, the 66
cycles of the scan and the copy, and 23 cycles from the first read of an edge
to its first pair (shift, fetch and price, two sort stages, 16 merges, and
the merge's output register and the stream register, as ``OUT_STAGES`` sums
them). The last pair of a row leaves at ``32 dc + 90``.

=======  =================  ================
Weight   First output beat  Last output beat
=======  =================  ================
3        139                186
12       283                474
17       363                634
22       443                794
24       475                858
=======  =================  ================

Each set holds a row's data over a fixed span of its cycles, and a row may
start only once every set has passed the previous row's span.

=============  ============================================  =========================
Set            Contents                                      Row cycles
=============  ============================================  =========================
Input          z of every edge, beta                         0 to 16 dc - 1
Minima table   three (cost, edge) and a count per eta        2 to 16 dc + 1
Extra column   scan register, z and beta, Q and R per eta    16 dc to 16 dc + 67
Output         Q, R, c1, e1 and c2 per eta, z and beta       16 dc + 68 to 32 dc + 67
=============  ============================================  =========================

The extra column is the only set that takes longer than the row's input, so
the row period is

``period(dc) = max(16 dc, 68)``

which is full pace (one row per 16 dc cycles) from weight 5 up. Rows of weight
3 and 4 go every 68 cycles instead of 48 and 64, where EMS serves them at full
rate anyway.

=======  ======
Weight   Period
=======  ======
3        68
4        68
5        80
12       192
24       384
=======  ======

The constant functions ``kl_tems_first`` and ``kl_tems_last`` in kl_tems_pkg
give these spans, and ``kl_tems_period`` the period. The extra column and the
output set each assert that they are not loaded while the previous row still
uses them, and the minima table asserts that it is handed over exactly at a
row's last write. The input registers have no such check. The sequencer's
proofs take their spans from these same functions, so they show that the spans
of two rows never overlap, but not that the engine uses its registers only
inside them. That rests on the assertions above and on the testbenches, which
compare every output with the model.

Sequencer
^^^^^^^^^

kl_tems_sched keeps one countdown per set to the last cycle in which the
latest accepted row uses it. It works out a cycle ahead which weights would
find every set free from their first cycle on, and gives that as ``fits``,
which kl_cnp_rsv ANDs with its own checks of the shared ports. ``fits`` is 0
in the cycle after an accept, because the input then stays busy for a whole
row. Since rows are admitted in order and every set is used in the same order,
only the latest row can be in a new row's way.

An accepted row waits for its first beat in one register and then runs through
three counters, one for the input, one for the scan and one for the output, so
the input of one row, the scan of the one before and the output of a third
overlap. The counters run two cycles ahead of the lanes, one for the command
register of the sequencer and one for the copy that each lane registers. A
row waits in a single register, so the lead must lie between 4 and 48 cycles
(16 times the lowest weight), which the sequencer checks at elaboration.

Size and timing
^^^^^^^^^^^^^^^

Synthesized alone at the slow corner (``make synth-tems``), one engine meets
450 MHz with 555 ps to spare. Its worst path runs from the command register's
swap dimension through the swap of the scan register into a lane's sums (21
levels). A lane's price, from the registered choice through the selection of
the sums and the compare to the price register, has 953 ps to spare (18
levels). The sequencer, synthesized alone with ``make synth-tems_sched``, has
148 registers and +1,081.9 ps of slack.

==============  =========  =================================================
Unit            Registers  Main parts
==============  =========  =================================================
kl_tems_min     2,820      minima table (63 x 41 bits), z, beta
kl_tems_xcol    10,978     scan register (64 x 41 bits), 63 column states,
                           32 pricing lanes, z and beta
kl_tems_out     4,609      output set (63 x 57 bits), sort and merge
kl_tems         34         command register
==============  =========  =================================================

The whole engine has 86,705 cells, 18,441 registers and 12,586.3 um². In the
extra column the column states hold the most, 4,473 registers or 71 an eta:
c1, e1 and c2, and Q and R, each with its cost, a and path. The pricing lanes
hold 3,718, about 116 a lane, of which 72 are the registered sums. The scan
register holds 2,624, and z and beta of the row take 150.

The lanes' choices and prices, the eta1 registers of the column and the
column states' updates are held while no row is in the extra column (from the
row's last input beat to the handover to the output), so the engines of a
CNP that runs EMS rows only do not switch there.

Pass scheduler
~~~~~~~~~~~~~~

kl_layer_sched walks each decoder slot's layers in order, Z/16 passes a
layer, and keeps one countdown per slot and block row to the landing of the
last message write in flight from that row's passes. A pass has one edge slot
per entry of its row, up to 24, and the edge index and row weight are 5 bits
wide throughout kl_layer. Every half of a column is written only by the passes
of its own block row, so the countdown of a row covers every half that the row
writes, whatever the column's weight. A pass reads the other halves of edge k
at ``MSG_READ_AT + 16k`` cycles after its issue, and it is ready when each of
these reads falls after the countdowns of both of the edge's other block rows
(``other_lo`` and ``other_hi``) have run out. A weight-2 edge has one other
row. The readiness walk looks at one edge a cycle and keeps the longest wait,
so a VN in three layers can make a pass wait for either of two earlier layers.
The decision reads of a pass read the same words as its message reads, later.
By then the next iteration's pass of a layer they read may have issued, but its
edge on the same column waits for the reading pass's own writes, which land
after the decision reads, so it cannot overwrite the words before they are
read. This happens when the columns that layer 0 shares with the last layers
sit at the end of its row, as in w3_mixed_rw12.

Each decoder slot takes its code's check-node kind (``CODE_CNP.KIND``) when it
takes the job and keeps it, with the job's offset, until the frame leaves. The
scheduler offers every pass to the CNP with its row weight and its slot's kind
(``rsv_dc`` and ``rsv_kind``, registered a cycle ahead of the 16-cycle
boundary), so the reservation books the engine of that kind. The offset goes
out with every edge slot of the pass. kl_vnu takes it on beat 0, the CNP with
the row's first input beat, and the decision path with the decision edge, so
two frames with different offsets or kinds interleave pass by pass. kl_vnu
needed no change for this.

Output times by kind
^^^^^^^^^^^^^^^^^^^^

The scheduler needs two times of a row, counted from its first input beat: the
first and the last output start. EMS sends its edges in descending order and
T-EMS in ascending order, so we take the earliest and the latest edge of the
row from ``kl_kind_out_start`` and keep them in two tables indexed by kind and
row weight, built at elaboration in kl_layer_pkg. The scheduler never asks
which edge leaves first.

=======  ======  ============  ===========
Kind     Weight  First output  Last output
=======  ======  ============  ===========
EMS      3       64            96
EMS      4       80            128
EMS      12      240           416
T-EMS    3       139           171
T-EMS    17      363           619
T-EMS    22      443           779
T-EMS    24      475           843
=======  ======  ============  ===========

The T-EMS rows follow ``16 dc + tems_out_delay`` and
``32 dc + tems_out_delay - 16``, given here with ``tems_out_delay`` at 91. EMS
rows above weight 12 never run, and their entries are 0.

Because ``tems_out_delay`` need not be a multiple of 16, the writeback of a
T-EMS row reads and writes the message halves and intrinsic contexts at other
phases of the edge slot than an EMS row. With the delay at 91 its message write falls
on phase 1 and its decision-path reads on phases 15 and 13, where an EMS row
uses phases 6, 4 and 2 and the front end reads on phases 5 and 3. kl_layer
refuses at elaboration a delay that would put a writeback access on a front-end
phase of the same single-port RAM, which a delay of 1 or 15 modulo 16 does. Two
writeback edges are always at least 16 cycles apart, since they share the CNP
output port, so they never meet each other.

Both kinds then go through the same arithmetic. A pass issued at cycle 0 sets
its block row's countdown to ``MSG_WRITE_AT`` plus its last output, unless the
countdown already runs longer, and the slot's decision countdown to
``DEC_WRITE_AT`` plus its last output. Its pass tag stays busy until one cycle
after that. The syndrome guard compares the running syndrome pass with
``DEC_WRITE_AT`` plus the first output. For example, a T-EMS pass of weight 17
lands its last message write 54 + 619 = 673 cycles after its issue, and the
next layer's edges that read the same columns wait for that. Had we kept the
EMS rule of taking edge 0 as the last to leave, the countdown would have run
out 256 cycles early. The scoreboard stays one countdown per decoder slot and
block row.

The countdowns are 11 bits wide. The longest is the syndrome countdown, which
for a T-EMS row of weight 24 and a table of 72 entries at Z = 64 reaches
79 + 843 + 288 + 10 = 1,220 cycles. The scheduler checks at elaboration that
its countdowns hold the longest row of either kind. In simulation it also
checks every CNP output beat against its pass's issue cycle plus the lead plus
``kl_kind_out_start`` of the pass's kind, and that no slot runs a row above
its kind's weight limit.

Syndrome pass and guard
^^^^^^^^^^^^^^^^^^^^^^^

When the last decision write of a slot's iteration has landed, its syndrome
pass reads the decisions. It walks the layers as the passes do, Z/16 times over
each layer's entries, and reads the 16 decisions of one base entry a cycle. It
therefore takes Z/16 cycles per base entry, or one cycle for every 16 edges of
the code. That is 30 cycles for w3_n192_r12 (15 entries at Z = 32) and 66
cycles for w3_c1 (66 entries at Z = 16). A legal code has at most ``3 nb - mb``
entries with ``mb >= nb / 6`` and ``nb Z <= 384``, so at most 1,088 edges,
which t_n384_r56_w3 reaches with 68 entries at Z = 16. No syndrome pass is
longer than its 68 cycles, and w3_c1 is the longest for an EMS code. The slot
meanwhile starts its next iteration. A pass of the next iteration issues only
when its first decision write will land after the syndrome pass has read every
decision, which the scheduler works out from the pass's kind and row weight and
a fixed pipeline allowance of 10 cycles.

The review of weight-3 codes found that with a scoreboard per column and half,
the next iteration's first layer of w3_c1 could issue as soon as the last
layer's input had ended (rows 0 and 5 share only a parity column), and its
first decision write would meet the 66-cycle syndrome pass. Our scoreboard
counts per block row, and row 0 reads the parity column mb-1 at its last edge,
so the first pass of an iteration waits for the last layer's final message
write. When that write is the iteration's last, the first decision write of the
next iteration lands at least 81 cycles after the iteration's last decision
write for EMS rows of weight 3 to 12, and at least ``tems_out_delay + 65``
(156) cycles after it for T-EMS rows, against at most 78 cycles of syndrome
pass and pipeline. The guard has never been seen to delay an EMS pass. We keep
it because the margin rests on the order of the parity columns in row 0.

Throughput
~~~~~~~~~~

The throughput of a code follows from its number of edges, because every edge
takes one cycle of CNP input per iteration and frame. w3_n192_r12 has 15
entries at Z = 32, or 480 edges, so six iterations take at least 2,880 cycles,
and we measure 2,925 cycles per frame with two frames in flight. w3_c1 has
1,056 edges and a floor of 6,336 cycles, and we measure 7,792. At Z = 16 a
layer is a single pass, so the waits between the three layers of a VN are no
longer hidden behind the other slot's passes. No target is set for codes of
column weight 3, and the 3,600-cycle target stays on n192_r12, which keeps its
2,352 cycles.

A T-EMS frame costs more than its edges. The layer scoreboard holds a layer
until the previous one's last write has landed, about ``32 dc + 140`` cycles
after that layer's issue, and t_n384_r56_w3 (1,088 edges, a floor of 6,528
cycles) takes 8,136 cycles per frame with two frames in flight. n192_r12
committed as T-EMS takes 3,036 against 2,352 with EMS. An EMS frame beside a
T-EMS frame waits for the T-EMS row's output window, as the check-node section
shows, and a stream that alternates n192_r12 (EMS) and t_n384_r56_w3 takes
7,217 cycles per frame. These figures come from the kl_decoder rate testbench
(``make test-slow``), and no target is set for them.

With two frames in flight, how many of one slot's waits the other slot's passes
fill depends on how far apart the two frames run. Both slots decode the same
code with the same period, so a stream keeps the offset that its first frames
leave, and the decoder's rate holds for that offset only. The top level starts
a stream differently from the decoder testbench, which is why its figures for
streams of one code are 32 to 128 cycles per frame higher. The table follows
one frame in each slot in steady state at six iterations, with the top level at
a 200-cycle read latency. The stage times were recorded from kl_layer's slot
signals in separate runs of the kl_decoder rate testbench, ``ThroughputTest``,
``Weight3ThroughputTest`` and ``TemsThroughputTest``, whose slot periods give
the cycles per frame of ``make test-slow``.

==============================  =========  =========  =========  =========
Stage of a decoder slot         n192_r12   n192_r12   w3_c1      w3_c1
                                testbench  top level  testbench  top level
==============================  =========  =========  =========  =========
Release to next job             1          2          1          2 and 31
Entry fetch and decoding        4,694      4,757      15,562     15,769 and
                                                                 15,740
Output copy                     9          9          21         21
Slot period                     4,704      4,768      15,584     15,792
Offset of the two frame ends    128        464        176        624
Cycles per frame                2,352      2,384      7,792      7,896
==============================  =========  =========  =========  =========

The testbench's entry port answers more slowly than kl_regs, but the entry
fetch and the decoding add up to the same time in every frame, so the slower
fetch costs nothing. The top level adds one cycle to each slot's period,
because kl_jobq picks a decode only once a slot is idle and registers the
request. The rest is the offset.

The testbench writes the first two contexts a few dozen cycles apart, and
on n192_r12 the second slot starts 20 cycles after the first. The rate matcher
loads one frame after the other, so at the top level the second slot starts
288 cycles after the first on n192_r12 and 469 cycles on w3_c1. The first
frames then move the offset to 464 and 624 cycles, where each slot's passes
wait longer for their layers than at 128 and 176. The decoder testbench shows
the same on the same RTL. With its second n192_r12 frame held back to start
293 cycles after the first, it settles 480 cycles apart at 2,400 cycles per
frame, and with the first frames 20 cycles apart at 2,352. Descriptor fetch,
unload and completion records cost no time in a steady stream. A completion
record follows the end of its frame by 46 to 51 cycles on n192_r12, which
cancels in the per-frame figure.

Three contexts serve two slots, so the load of the frame after next starts
only when a slot frees its context at the end of a frame. A load of n192_r12
takes 395 cycles and is done before the second slot of a pair is released. A
load of w3_c1 takes 670 cycles, longer than the 624 cycles between the two
frame ends, so the second slot waits 31 cycles for its next job in every
frame. The wait does not change the period, because that slot's frame then
decodes 29 cycles faster. A build with four contexts ran the same stream
without the wait, at the same offset and 7,896 cycles per frame, so a fourth
context would not bring the top level to the testbench's rate.

t_n384_r56_w3 loads as long as w3_c1 and waits longer. At the top level its
frame ends settle 384 cycles apart, against 272 in the decoder testbench, and
the second slot waits 269 cycles for its next job in every frame. Its entry
fetch and decoding then take 16,236 cycles against the first slot's 16,503, so
both slots run with a period of 16,528 cycles (8,264 per frame), against
16,272 in the testbench. The stream that alternates n192_r12 and
t_n384_r56_w3 runs 49 cycles per frame faster at the top level than in the
testbench, and its stages were not recorded.

A symbol-cost load takes much longer than a bit-LLR load, because every
received symbol is four bus beats. n192_r12 with E = 192 reads 12,288 bytes,
or 768 beats. With 8 reads of 16 beats outstanding and a 200-cycle memory
latency, the bus gives about 0.6 beats a cycle, so the load takes about 1,300
cycles. That is longer than the gap of about 460 cycles that a bit-LLR stream
leaves between the two slots' frame ends, so a slot whose next frame is still
loading falls back, and the slots drift apart until the gap reaches the load
time. We then expect about 2,400 cycles per frame, well inside the target of
3,600, but this rests on the offset argument above and must be measured. The
top-level cost throughput test measures it (document "Klatovy-LDPC", section
"Measured results"). Bit-LLR streams keep their figures, since their loads
and passes keep every cycle.

The largest cost job, E = 1,536, reads 98,304 bytes (6,144 beats) and is
limited by the bus, at about 10,000 cycles. It holds the spare context and the
fetch for that long, so the jobs read after it wait, those of higher-priority
rings included, as the interface specification says. Decodes already in the
decoder slots go on.

Job queue
---------

kl_jobq keeps a table of eight jobs between the descriptor fetch and the
completion writer, and each ring keeps its jobs in descriptor order. The
dispatch arbiter (kl_jobq_arb) picks one step for the head job of the
highest-priority ring that can go, which is a load, an encode or an abort. The
step is registered and the table applies it in the next cycle, and no step is
picked in that cycle, so every pick sees the ring heads, HARQ slots and
contexts as the last step left them. A step therefore takes two cycles, far
less than any job.

The fetch reads a ring's next descriptor only while the ring has room in the
table. The room is taken from the previous cycle's counts plus the job
allocated in that cycle, so it never overstates the room, and a job that
leaves frees its room a cycle later. The ring pick only registers the ring's
base and index, and the descriptor address is added in the two stages after
it. RING_HEAD reaches the fetch through a register, which is why a RING_HEAD
write counts from the second cycle after it.

A FLUSH gives each selected ring a range that ends at its RING_HEAD of that
cycle. The range is held until RING_TAIL reaches its end, not just until the
fetch does. A descriptor read error inside the range rewinds the fetch to the
descriptor after the failed one, and because the range is still held, the
rest is read again as flushed, whether or not software has re-enabled the
ring. A second FLUSH moves the end to the new RING_HEAD, and a RING_SIZE write
or reset drops the range.

The completion writer takes done jobs round robin while the completion ring is
enabled and has a free entry, and writes each record as one 16-byte beat. The
room check is registered and lags the producer index by a cycle. A take fills
the writer's address stage, so no record is taken in the cycle after it, and
the lag never lets two records into one free entry. For example, with one free
entry and two jobs done in the same cycle, one record is written and the other
waits until software moves CPL_TAIL. The writer also waits while the
histogram unit's event queue is full, because a decode's count is handed over
in the cycle its record is taken.

A decode job takes its offset in the cycle its descriptor enters the job
table, the cycle in which it used to take CNP_OFFSET. When the code's
CODE_CNP.OFFSET_EN is set it takes the code's OFFSET instead. A later write to
CNP_OFFSET therefore does not reach a job already in the table, whatever its
code. The offset then travels with the job to its decoder slot.

A symbol-cost job (OP 2) is checked when its descriptor enters the table.
COMBINE = 1 or E of 0 or above 1,536 gives BAD_DESC, as the other field
checks do, ahead of the BAD_CODE check. An RV whose ``k0_aligned`` bit is clear
gives BAD_DESC only after the BAD_CODE check, since the alignment is known only
for a valid code. Such a job completes without reading data. A cost job then
needs a free context and no HARQ slot. It never enters the slot
serialization, so a bit-LLR job behind it that names the same SLOT is
dispatched as if the cost job were not there. Its load request has ``costs``
set and E in symbols, and its record has COMBINED = 0.

Histograms
----------

kl_hist keeps the counters of the section "Histograms" of the interface
specification two to a RAM word, the even bin in the low half and the odd bin
in the high half, at word 16c + b/2. The shipped build has 256 words of 64
bits in one kl_ram_1r1w, which the macro build maps to two 128x64 tiles. The
RAM has no write mask, so every change is a read-modify-write of the whole
word through one pipeline of four stages: issue (RAM read), fetch (the RAM
word is registered), data (merge, add with saturation or zero a half) and
write. One operation issues per cycle, in this order of priority: a window
read, a word of the clear pass, the head of the event queue. At issue, an
operation is compared with the writes in the fetch, data and write stages, and
the latest one on its word is forwarded to it. In its data stage it then takes
the word from the write stage or from one of two copies of the words written
in the last two cycles, because the RAM returns the old word for a read in the
cycle of its write and the next write lands while the operation is in its
fetch stage. Operations therefore never wait for each other, and writes land
in issue order.

The fetch stage keeps the RAM's read data off the adder, since in the macro
build it arrives late and drives a large load. The data stage adds the step
(at most 4) to both halves at once, with the other half's step 0, so the half
is picked only for the response.

An event is filtered by HIST_CTRL.ENABLE and FILTER as it arrives and then
waits in a queue of four. An event for bin 0 (an OK decode of 0 iterations) is
dropped like a filtered one. hist_event_ready comes from a register and is low
in every cycle that starts with four events in the queue, which holds the
completion writer.

The kind of an event is what its load did. A decode is a combined decode when
its load added onto a valid slot, and every other decode, a symbol-cost
decode included, is a first transmission. The rate matcher reports
``added`` = 0 for every cost load, so kl_hist itself did not change for
symbol costs.

A window read issues in the cycle it is accepted and is answered three cycles
later. Besides the word, it adds the events of its counter that still wait in
the queue, so it returns every event taken before it and none taken in its own
cycle. A read with READ_CLEAR writes 0 to its half and marks those queued
events as dropped, so each event is returned by exactly one read. For example,
with 7 in the RAM and two events for the counter in the queue, a read with
READ_CLEAR returns 9, the word is written with 0 in that half, and both events
leave the queue without being counted. Bin 0 reads 0 and a read of it writes
nothing.

HIST_CLEAR does not wait for the RAM. A zero mark per word makes reads and
updates of the word start from 0, and HIST_CLEAR sets the marks of every word
of the selected codes in the cycle it acts. Queued events of those codes are
dropped in that cycle, and an event taken in it is counted after the clear.
The clear pass then picks the lowest marked word in each cycle without a
window read (first the lowest code with a mark, then the word within it),
writes 0 through the pipeline and clears the mark. Any operation that writes a
marked word clears its mark as well, since it wrote the whole word from 0. A
write of an operation issued before the clear may land after it, which is
harmless because the word stays marked until the pass writes it, and the
pass's write follows it in the pipeline. Reset sets every mark, so the
counters read 0 from the first cycle, whatever the RAM holds, and the pass
over 256 words follows. busy (STATUS.HIST_BUSY) is 1 while any word is
marked.

=======================  =====================================================
Operation                Wait
=======================  =====================================================
Window read              none, answered 3 cycles after it is accepted
Word of the clear pass   issues in every cycle without a window read, so a
                         pass over n words ends within 2n cycles, and within n
                         cycles without reads
Queued event             waits while any word is marked, then issues in every
                         cycle without a window read. A queue of four drains
                         within 8 cycles after busy falls
=======================  =====================================================

Window reads issue at most every other cycle, because the unit takes no read
while one is in its fetch stage. The unit's
assertions check these waits, the queue's fill and the handshakes. The proof
kl_hist_count (``make formal``) checks the answers of the window reads against
a reference counter at two codes and 3-bit counters, by induction together
with invariants that tie the reference to the marks, the pipeline, the RAM and
the queue.

AXI4 manager
------------

kl_dma cuts every client request into bursts as the interface specification
describes. Each write port forms the burst it offers a cycle ahead, from its
registered plan (beat count, whether the buffered data covers the burst, next
address and bytes left), so the arbiter's take only selects registered values.
The plan that follows a take or a new request is formed every cycle, and the
take only enables its registers, so the port offers its next burst in the
cycle after a take. The two bursts of a 272-byte write leave on AW in
consecutive cycles (kl_dma ``write_burst_spacing``).

A request's length is 17 bits (``DMA_LEN_BITS``), and so is every byte
counter behind it, because a symbol-cost fetch reads up to 98,304 bytes. With
the 16 bits of the earlier releases a cost job of E = 1,024 to 1,536 would ask
for its length modulo 65,536 bytes and wait forever for the rest.

At each burst only the low 8 bits of the address's block number are counted.
The high part plus one is kept in registers, added as two halves, so no long
carry follows the arbiter. These registers lag a change of the high part by a
cycle, which is never seen because the next carry into it is 256 blocks away,
and a new request waits one cycle while its high part plus one is formed.

RAM wrappers
------------

Every RAM sits behind kl_ram_sp or kl_ram_1r1w, which build an array over 4,096
bits from ASAP7 macro tiles and a smaller one from flops. A read past the last
word is an error, and the wrapper's assertion reports it. The read still gives
a defined value, so that simulation and the netlist agree. The flop build
returns 0, and the macro build returns 0 past its last tile but the tile's own
word between the last word and the end of the last tile. For example, a
300-word macro build reads the tile's word at address 300, not 0.
