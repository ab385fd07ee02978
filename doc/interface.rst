Klatovy-LDPC interface specification
====================================

This page specifies what software and the system see of Klatovy-LDPC: the
ports, the registers, the memory formats of descriptors, completion records,
LLRs and output bits, and the outcome wherever two requests meet on one
address or resource. The algorithm that the decoder runs is in the design
document, section "Fixed-point decoding algorithm", and the rate-matching and
HARQ rules are in its section "Rate matching and HARQ".

Ports
-----

The block has one clock and one reset. Every port is synchronous to ``clk``.

======================  =====  ======  ==============================================
Port                    Dir    Width   Description
======================  =====  ======  ==============================================
clk                     in     1       Clock, 450 MHz in the reference flow
rst_n                   in     1       Active-low asynchronous reset
irq                     out    1       Level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``
s_axil_aw*              in     12      AXI4-Lite write address (awaddr, awprot,
                                       awvalid, awready)
s_axil_w*               in     32      AXI4-Lite write data (wdata, wstrb, wvalid,
                                       wready)
s_axil_b*               out    2       AXI4-Lite write response (bresp, bvalid,
                                       bready)
s_axil_ar*              in     12      AXI4-Lite read address (araddr, arprot,
                                       arvalid, arready)
s_axil_r*               out    32      AXI4-Lite read data (rdata, rresp, rvalid,
                                       rready)
m_axi_aw*               out    64      AXI4 write address (awid[3:0], awaddr[63:0],
                                       awlen[7:0], awsize[2:0], awburst[1:0], awlock,
                                       awcache[3:0], awprot[2:0], awvalid, awready)
m_axi_w*                out    128     AXI4 write data (wdata[127:0], wstrb[15:0],
                                       wlast, wvalid, wready)
m_axi_b*                in     2       AXI4 write response (bid[3:0], bresp[1:0],
                                       bvalid, bready)
m_axi_ar*               out    64      AXI4 read address (arid[3:0], araddr[63:0],
                                       arlen[7:0], arsize[2:0], arburst[1:0], arlock,
                                       arcache[3:0], arprot[2:0], arvalid, arready)
m_axi_r*                in     128     AXI4 read data (rid[3:0], rdata[127:0],
                                       rresp[1:0], rlast, rvalid, rready)
======================  =====  ======  ==============================================

The AXI4 manager issues INCR bursts of 16-byte beats (``*size`` = 4) of at most
16 beats that never cross a 4 KB boundary, with ``*lock`` = 0,
``*cache`` = 4'b0011 and ``*prot`` = 0. It keeps at most 8 read and 4 write
bursts outstanding. Read IDs name the client: 0 for descriptors, 1 for LLRs
and 2 for encoder input. Write IDs are 0 for completion records, 1 for decoded
output and 2 for encoded output. Any start address and length is allowed. The
first and last beats of a write carry partial ``wstrb``. The manager never
waits on a client once a burst is issued, so ``rready`` is high whenever
``rvalid`` is, and ``wvalid`` stays high from the first to the last beat of a
burst.

The register interface accepts AW, W and AR independently and answers OKAY to
every access inside the 4 KB window. An access to an undefined address reads
0 and ignores writes. ``wstrb`` is honoured per byte.

Reset
-----

``rst_n`` resets every control register and state machine. It must stay low
for at least the minimum pulse width of a flop's asynchronous reset in the cell
library (at most 63 ps at the slow corner of the reference flow, for an edge
of up to 40 ps), and no clock edge is needed while it is low. A pulse shorter
than a clock period resets the block fully, because the block stays in reset
until the second rising edge of ``clk`` after ``rst_n`` rises. After reset the
rings are disabled, every code and every HARQ slot is invalid, and no job is
in the block. Every LLR of every HARQ slot is then 0, because the block writes
zeros into the slots itself in the first 768 cycles after ``rst_n`` rises. A
decode job that is ready to combine in that time waits for it. Other memory
contents are never relied on. While ``rst_n`` is low and for two cycles after
it rises the block asserts no ``ready`` or ``valid`` on any port, so a
transfer offered in the first cycle after reset waits and is then accepted
normally. The registers then read their reset values. The block also clears
the code table's base entries in the first 1,152 cycles, and a CODE_ENTRY
access in that time is answered once the clear is done.

An AXI manager cannot drop bursts that a memory has accepted, so ``rst_n``
must reset the block's AXI peers with it. Software that wants to reset the
block alone first clears every ring's ENABLE bit, waits until STATUS.IDLE is
1, and then asserts reset. IDLE is 1 only when no job is in the block and no
AXI transaction is outstanding.

Registers
---------

All registers are 32 bits wide. Reserved bits read 0. RW registers read back
what was written unless a note says otherwise.

=========  ===============  ====  =======================  ===================================================
Offset     Name             Type  Reset                    Fields
=========  ===============  ====  =======================  ===================================================
0x000      ID               RO    0x4B4C0104               [31:16] 0x4B4C, [15:8] major 1, [7:0] minor 4
0x004      STATUS           RO    0x00000003               [0] IDLE, [1] HIST_BUSY
0x008      DEF_ITER         RW    10                       [4:0] default iteration limit
0x00C      CNP_OFFSET       RW    see below                [7:0] offset of the missing cost
0x010      IRQ_STATUS       W1C   0                        [0] CPL, [1] CPL_WRITE_ERR, [2] DESC_ERR
0x014      IRQ_ENABLE       RW    0                        [2:0] enable per IRQ_STATUS bit
0x018      IRQ_COALESCE     RW    0x00000001               [7:0] COUNT, [31:16] TIMER
0x01C      ABORT            WO    --                       [15:0] TAG
0x020      FLUSH            WO    --                       [3:0] ring mask
0x024      SLOT_INVALIDATE  WO    --                       [4:0] HARQ slot
0x028      SLOT_VALID       RO    0                        [31:0] valid bit per HARQ slot
0x02C      CODE_VALID       RO    0                        [15:0] valid bit per code
0x030      HIST_CTRL        RW    0                        [0] ENABLE, [2:1] FILTER, [3] READ_CLEAR
0x034      HIST_CLEAR       WO    --                       [15:0] code mask
0x040      CODE_SEL         RW    0                        [3:0] code under edit
0x044      CODE_DIM         RW    0                        [6:0] Z, [12:8] nb, [19:16] mb
0x048      CODE_RM          RW    0                        [8:0] P, [24:16] S
0x04C      CODE_K0_01       RW    0                        [11:0] k0[0], [27:16] k0[1]
0x050      CODE_K0_23       RW    0                        [11:0] k0[2], [27:16] k0[3]
0x054      CODE_CTRL        WO    --                       [0] COMMIT, [1] INVALIDATE
0x058      CODE_STATUS      RO    0                        [0] VALID, [1] BUSY, [7:4] REASON
0x05C      CODE_COUNT       RW    0                        [6:0] number of base entries, 0 for 2 nb
0x060      CODE_CNP         RW    0                        [0] KIND, [8] OFFSET_EN, [23:16] OFFSET
0x064      CODE_ALIGN       RO    0                        [3:0] ALIGNED, one bit per RV
0x100+4e   CODE_ENTRY[e]    RW    0                        [3:0] row, [12:8] column, [21:16] shift,
                                                           [29:24] coefficient (e = 0 to 47)
0x200+32r  RING_BASE_LO[r]  RW    0                        [31:5] ring base address bits 31:5
0x204+32r  RING_BASE_HI[r]  RW    0                        [31:0] ring base address bits 63:32
0x208+32r  RING_SIZE[r]     RW    1                        [3:0] log2 of the number of entries, 1 to 15
0x20C+32r  RING_HEAD[r]     RW    0                        [14:0] producer index, written by software
0x210+32r  RING_TAIL[r]     RO    0                        [14:0] consumer index, advanced by the block
0x214+32r  RING_CTRL[r]     RW    0                        [0] ENABLE
0x280      CPL_BASE_LO      RW    0                        [31:4] completion ring base bits 31:4
0x284      CPL_BASE_HI      RW    0                        [31:0] completion ring base bits 63:32
0x288      CPL_SIZE         RW    1                        [3:0] log2 of the number of entries, 1 to 15
0x28C      CPL_HEAD         RO    0                        [14:0] producer index, advanced by the block
0x290      CPL_TAIL         RW    0                        [14:0] consumer index, written by software
0x294      CPL_CTRL         RW    0                        [0] ENABLE
0x300+     CODE_ENTRY[e]    RW    0                        as above (e = 48 to 71)
4(e-48)
0x800+     HIST[c][b]       RO    0                        [31:0] counter of bin b of code c
128c+4b                                                    (c = 0 to 15, b = 0 to 31)
=========  ===============  ====  =======================  ===================================================

The reset value of CNP_OFFSET is 3, the offset that the accuracy study
(``make accuracy``) found best for LLRs quantized at 2 steps per natural-log
unit, so that the 6-bit input clips at 15.5. The best offset scales with the
input scale, so software that quantizes differently should choose its own.
DEF_ITER ignores a write that would leave it outside 1 to 30, bits 31:5
included. Write-only registers read 0. The rings are numbered 0 to 3, and
ring 0 has the highest priority. STATUS.IDLE is 1 when no job is in the block.
STATUS.HIST_BUSY is 1 while a histogram clear runs, including the one that
follows reset (section "Histograms").

Rings
~~~~~

A submission ring is an array of ``2^RING_SIZE`` descriptors of 32 bytes at
RING_BASE. Software writes descriptors at RING_HEAD and then advances
RING_HEAD modulo the ring size. The ring is empty when RING_HEAD equals
RING_TAIL, so software keeps at most ``2^RING_SIZE - 1`` descriptors posted.
The block reads the descriptor at RING_TAIL of the highest-priority ring that
is enabled, non-empty and not blocked, and advances RING_TAIL once the
descriptor has been read into its job table, or once it has completed as
flushed or with a descriptor read error. Software may reuse an entry as soon
as RING_TAIL has passed it. RING_BASE and RING_SIZE can be written only while
ENABLE is 0, and a write to RING_SIZE sets RING_HEAD and RING_TAIL to 0.
Writes to them while ENABLE is 1 are ignored.

The completion ring is an array of ``2^CPL_SIZE`` records of 16 bytes at
CPL_BASE. The block writes each record at CPL_HEAD and advances CPL_HEAD only
after the record's write response, so a record below CPL_HEAD is always in
memory. The ring is full when CPL_HEAD + 1 equals CPL_TAIL modulo its size,
and while it is full or disabled completions wait and the pipeline stalls
behind them. Nothing is dropped. A write to CPL_SIZE sets CPL_HEAD and CPL_TAIL to 0, so software writes
CPL_BASE and CPL_SIZE only while the completion ring is disabled and no job
is in the block. Each record carries a phase bit, which is 1
on the first lap of the ring after reset or a write to CPL_SIZE and toggles on
every wrap, so software can also poll memory.

Interrupts
~~~~~~~~~~

IRQ_STATUS.CPL is set by the coalescing logic. It counts the completion
records whose write response has come, an error response included, since CPL
was last set. CPL is set when the count reaches COUNT (0 acts as 1), or when
TIMER is not 0 and TIMER cycles have passed since the first such response of
the count. Setting CPL clears the count.
CPL_WRITE_ERR is set when a completion record's write gets an error response.
That ring still advances. DESC_ERR is set when a descriptor read fails. A bit
that hardware sets in the same cycle as software clears it stays set.

Code table
~~~~~~~~~~

The code table has 16 entries. Software selects one with CODE_SEL, writes its
dimensions, rate-matching parameters, its number of base entries and the base
entries themselves ordered by row and then column, and writes
CODE_CTRL.COMMIT. CODE_DIM, CODE_RM, CODE_K0_*, CODE_COUNT and CODE_ENTRY read
and write the selected code. They keep their values until they are written
again, through INVALIDATE and through commits, and only reset sets them to 0.

Every information column has 2 or 3 entries, each in its own block row, and a
code can mix the two weights. Every parity column has exactly its two entries
of the block dual-diagonal pattern. A code therefore has ``2 * nb`` to
``3 * nb - mb`` base entries, and the table holds up to 72 per code.
CODE_COUNT gives the number, and the commit reads entries 0 to CODE_COUNT - 1.
A CODE_COUNT of 0 stands for ``2 * nb``, so software written for codes of
column weight 2 (release 1.0) works unchanged on an entry whose CODE_COUNT is
0, as it is after reset. Entries 0 to 47 are at 0x100 and entries 48 to 71 at
0x300, because the ring registers sit in between.

For example, a code with Z = 32, nb = 6 and mb = 3 whose three information
columns all have weight 3 has 9 + 6 = 15 entries. Software writes 15 to
CODE_COUNT and the entries to CODE_ENTRY[0] to CODE_ENTRY[14]. A weight-3 column
changes nothing else for software. Descriptors, buffers, rate matching and
completion records work as for any other code.

CODE_COUNT keeps its value through INVALIDATE like the other code registers.
Software that reuses an entry that may have held a code with a nonzero
CODE_COUNT must therefore write CODE_COUNT, with 0 for a code of ``2 * nb``
entries. Otherwise the commit uses the old count and reads the old code's
entries past the new ones. A code with nb = 24, mb = 4 and 48 entries, written
without CODE_COUNT over one with CODE_COUNT = 66 and mb = 6, is checked with
66 entries, and the commit refuses it with ORDER because entries 48 to 65 are
left over in rows 4 and 5.

CODE_CNP chooses the check node of the code's decodes. KIND 0 is the EMS
check node of release 1.0, for rows of weight 3 to 12, and KIND 1 is the
trellis-EMS (T-EMS) check node, for rows of weight 3 to 24 (design document,
section "Trellis-EMS check node"). With OFFSET_EN set, OFFSET replaces
CNP_OFFSET as the offset of every decode of the code, whatever its kind. The
offset is taken when the descriptor is read, as CNP_OFFSET is. After reset
CODE_CNP is 0, so software of the earlier releases gets EMS with CNP_OFFSET.
CODE_CNP keeps its value through INVALIDATE and is locked like the other code
registers, so software that reuses an entry writes it along with CODE_COUNT.
Encode jobs ignore CODE_CNP.

A legal code has at most 24 entries in a row, since no column has two in one
block row and nb is at most 24. With N <= 384, a rate of at most 5/6 and the
dual-diagonal parity part, the heaviest legal row has weight 22 (Z = 16,
nb = 24, mb = 4), and every row above 12 belongs to a code with Z = 16.
For example, t_n384_r56_w3 (Z = 16, nb = 24, mb = 4, every information column
of weight 3) has 68 entries and four rows of weight 17, so it must be
committed with KIND 1. Committed with KIND 0 it is refused with CHECK_NODE.

The commit runs a sequential check of the code and sets CODE_STATUS.BUSY
while it runs (at most a few hundred cycles). It then either marks the code
valid with REASON 0 or leaves it invalid with the lowest-numbered failing
reason of 1 to 9 and 11 below. The commit also computes the encoder's row weights and
closing value (design document, section "Codes") and, for every entry, which
message half it uses and the block rows of the other entries in its column
(design document, section "Lanes and memories").

======  =============  =========================================================
Reason  Name           Refused when
======  =============  =========================================================
1       DIMENSIONS     Z is not 16, 32, 48 or 64, mb < 2, mb >= nb, nb > 24,
                       mb > 12, N > 384, the rate (nb - mb) / nb is outside
                       1/3 to 5/6, or the number of entries is over 72
2       ORDER          the entries are not in non-decreasing (row, column)
                       order, or a row >= mb or a column >= nb
3       SAME_ROW       two entries of one column share a block row
4       COLUMN_WEIGHT  an information column has fewer than 2 or more than 3
                       entries
5       ROW_WEIGHT     a row weight is outside 3 to 24
6       ENTRY          a coefficient is 0 or a shift is >= Z
7       PARITY         a parity column does not have exactly its two entries of
                       the block dual-diagonal pattern with wrap, or a parity
                       shift is not 0
8       SINGULAR       the closing value D is 0
9       RATE_MATCH     P + S >= K, or some k0[r] >= L
10      BUSY           COMMIT was written while the code is valid or BUSY, or
                       while the commit of another code runs
11      CHECK_NODE     CODE_CNP.KIND is 0 (EMS) and a row weight is above 12
======  =============  =========================================================

CODE_ALIGN.ALIGNED has bit r set when the code is valid and k0[r] is a
multiple of 6, so that redundancy version r carries whole symbols and can be
used by a symbol-cost decode (section "Symbol costs"). The commit works it out
for each RV along with its check, and every bit reads 0 while the code is not
valid.

Note that a parity column of weight 1 or 3 is refused with PARITY, not
COLUMN_WEIGHT, and an empty information column with COLUMN_WEIGHT. A row of
weight 13 to 24 in an EMS code is refused with CHECK_NODE, where release 1.0
gave ROW_WEIGHT. A row of weight 1 or 2 gives ROW_WEIGHT for either kind, and
a row of 25 or more cannot pass DIMENSIONS and SAME_ROW.

The selected code is locked while it is valid or CODE_STATUS.BUSY is set. BUSY
is set while the code's own commit runs and, after INVALIDATE, while a job in
the block still uses the code. A locked code ignores writes to its registers
and refuses a COMMIT.

==================================  =====  ====  ===============  ====================
Selected code                       VALID  BUSY  Register writes  COMMIT
==================================  =====  ====  ===============  ====================
Invalid, no commit or job on it     0      0     applied          checked, unless the
                                                                  commit of another
                                                                  code runs
Its commit runs                     0      1     ignored          refused
Valid                               1      0     ignored          refused
Invalidated, still used by a job    0      1     ignored          refused
==================================  =====  ====  ===============  ====================

A refused COMMIT checks nothing. It sets REASON to 10 and leaves CODE_VALID
and every other field of the code as they were, so a valid code stays valid
and REASON 10 takes precedence over reasons 1 to 9 and 11. The block checks one code
at a time, so a COMMIT of any code is refused in the same way while the commit
of another code runs.

CODE_CTRL.INVALIDATE clears CODE_VALID at once, so descriptors read after the
write complete with BAD_CODE. Jobs that read their descriptors before it finish
on the old code, and the entry stays BUSY until the last of them has left the
block. The code can be rewritten once BUSY has cleared.

An INVALIDATE written while the selected code's own commit runs is ignored.
The commit still ends with VALID and REASON as its check decides, and software
that wants the code invalid writes INVALIDATE again once BUSY has cleared.

Histograms
~~~~~~~~~~

The block counts how decodes end, per code, so that link adaptation software
can read the distribution of iteration counts and failures without walking the
completion ring. Each code has 32 counters of 32 bits, read through the
read-only window HIST[c][b] at 0x800 + 128c + 4b.

===========  ==================================================================
Bin b        Counts
===========  ==================================================================
0            nothing, reads 0
1 to 30      decodes with status OK that ended after b iterations
31           decodes with status DECODE_FAIL
===========  ==================================================================

An event is counted for every completion record of a decode job whose status
is OK or DECODE_FAIL, in the bin of its ITERATIONS or in bin 31, under the
record's code. It is taken in the cycle the block starts the record, so a
record and its count always agree. Encode jobs and decode jobs that end
BAD_DESC, BAD_CODE, DESC_ERR, READ_ERR, WRITE_ERR, ABORTED or FLUSHED are not
counted. An error on the record's own write does not remove the count.

Each event has a kind. It is a combined decode when its load added the LLRs
onto a valid HARQ slot, and a first transmission otherwise: when the load
copied them into the slot, and for every symbol-cost decode (OP 2), which uses
no slot. The kind is what the load did, not what the descriptor asked for, so
a COMBINE whose slot had been invalidated (by a NEW that failed, by
SLOT_INVALIDATE or by reset) counts as a first transmission. The event is
counted when HIST_CTRL.ENABLE is 1 and FILTER accepts its kind, both as they
are in the cycle the record is started.

======  =====================================================================
FILTER  Events counted
======  =====================================================================
0       every decode
1       first transmissions only
2       combined decodes only
3       every decode, as 0
======  =====================================================================

Counters saturate at 2^32 - 1 and never wrap. A window read returns the
counter. When HIST_CTRL.READ_CLEAR is 1, as the register writes accepted
before the read left it, the read also sets the counter to 0, in one step that
is ordered with the events, so every counted event is returned by exactly one
read. This lets software take interval counts without losing the events that
arrive between a read and a clear. Saturation then applies within one
interval. A write to the window is ignored and answered OKAY, and READ_CLEAR
has no effect on bin 0.

HIST_CLEAR sets the 32 counters of every code whose mask bit is 1 to 0. It
acts when byte 0 or byte 1 of the register is written, and the mask bits of a
byte that is not written count as 0. The counters read 0 from the cycle the
write acts, and the clear itself then runs in the background, one 64-bit RAM
word a cycle, with STATUS.HIST_BUSY set until it ends. After reset, every
counter reads 0 from the first accepted access, and the block runs the same
clear over all 16 codes (256 cycles), with STATUS.HIST_BUSY set.

A window read is answered at most 16 cycles after its AR handshake, provided
RREADY and BREADY are held high and no earlier access is still waiting for its
response, because the register interface serves accesses one at a time in the
order they were accepted. An event is counted no later than 16 cycles after
the record's AWVALID is first asserted on the AXI4 manager port, or, if a
clear is running then, 16 cycles after STATUS.HIST_BUSY falls. While events
wait to be counted, completion records wait too, as they do for a full
completion ring, and nothing is dropped.

The races of events with reads and writes (section "Ordering and races") are
decided by the cycle in which the record starts, the cycle in which a window
read reaches the histogram unit and the cycle in which a register write acts,
which that section gives. At the ports, the block starts a decode's record at
least 4 cycles after the B handshake of the last burst of the job's output and
at least 6 cycles before the record's AWVALID is first asserted. A window read
reaches the histogram unit 5 cycles before its RVALID is asserted. Where these
bounds leave the order of an event and a read or write open, either outcome of
the row is allowed. For example, a read whose RVALID is asserted in or after
the cycle of the record's first AWVALID returns the event, and a HIST_CLEAR
whose BVALID is asserted at most 6 cycles after the output's last B handshake
leaves it counted.

Descriptor
----------

A descriptor is 32 bytes, little-endian.

=======  ======  =============================================================
Bytes    Bits    Field
=======  ======  =============================================================
0-3      15:0    TAG, returned in the completion record
0-3      17:16   OP: 0 decode, 1 encode, 2 decode from symbol costs
0-3      21:18   CODE: code-table index
0-3      23:22   RV: redundancy version
0-3      28:24   SLOT: HARQ slot (OP 0)
0-3      29      COMBINE: 0 NEW, 1 COMBINE (OP 0), must be 0 for OP 2
4-7      4:0     ITER: iteration limit 1 to 30, 0 uses DEF_ITER (decode)
4-7      31:16   E: number of rate-matched bits, 1 to 9,216 (OP 0 and 1), or
                 of received symbols, 1 to 1,536 (OP 2)
8-15     63:0    IN_ADDR: input byte address
16-23    63:0    OUT_ADDR: output byte address
24-31    --      reserved
=======  ======  =============================================================

Reserved fields are ignored. A descriptor with OP 3, ITER above 30, or E of 0
or above 9,216 completes at once with BAD_DESC. So does a descriptor with OP 2
and COMBINE 1, E above 1,536, or an RV whose k0 is not a multiple of 6
(CODE_ALIGN). One whose code is not valid completes with BAD_CODE,
which takes precedence over the RV check of OP 2 because that check needs a
valid code. Neither reads any data. SLOT is ignored for OP 2.

A decode job reads E bytes of LLRs at IN_ADDR and writes
``ceil(6 (K - S) / 8)`` bytes of information bits at OUT_ADDR. A symbol-cost
decode (OP 2) reads ``64 E`` bytes of costs at IN_ADDR, at any alignment, and
writes its output as a decode job does. An encode job
reads ``ceil(6 (K - S) / 8)`` bytes of information bits at IN_ADDR and writes
``ceil(E / 8)`` bytes of rate-matched bits at OUT_ADDR.

Completion record
-----------------

=======  ======  =============================================================
Bytes    Bits    Field
=======  ======  =============================================================
0-3      15:0    TAG of the descriptor (0 after a descriptor read error)
0-3      17:16   RING
0-3      18      COMBINED: this job's LLRs were written into its HARQ slot
                 (always 0 for OP 2)
0-3      31:24   STATUS
4-7      15:0    INDEX: the descriptor's position in its ring
4-7      20:16   ITERATIONS (decode jobs that end OK, DECODE_FAIL or
                 WRITE_ERR, else 0)
8-11     15:0    SYNDROME_WEIGHT (decode jobs that end OK, DECODE_FAIL or
                 WRITE_ERR, else 0)
12-15    31      PHASE
=======  ======  =============================================================

Bits not listed are written as 0.

COMBINED is set for every status once the staging buffer has been copied or
added into the slot, so software that reposts an aborted COMBINE knows whether
its LLRs are already in the slot.

======  ============  ============================================================
Status  Name          Meaning
======  ============  ============================================================
0       OK            decode converged (syndrome weight 0) or encode done
1       DECODE_FAIL   iteration limit reached with a nonzero syndrome, output
                      written
2       BAD_DESC      a descriptor field is out of range
3       BAD_CODE      the code is not valid
4       DESC_ERR      the descriptor read got an error response
5       READ_ERR      the LLR or information-bit read got an error response
6       WRITE_ERR     the output write got an error response
7       ABORTED       aborted by tag
8       FLUSHED       flushed from its ring without being processed
======  ============  ============================================================

Data formats
------------

Input LLRs are one byte each, a 6-bit two's complement value in bits 5:0, with
bits 7:6 ignored. Positive values favour bit 0. Byte j of the input is the
j-th rate-matched bit of the redundancy version.

Information bits, decoded or to be encoded, are packed LSB first: bit
``6v + i`` of the stream, which is bit ``(6v + i) mod 8`` of byte
``(6v + i) div 8``, is bit i of information symbol v, for v = 0 to K-S-1.
Unused bits of the last byte are written as 0 and ignored on input.

Rate-matched output bits are packed the same way, bit j of the stream being
the j-th bit sent.

Symbol costs (OP 2) are 64 bytes per received symbol, symbol j at bytes
``64 j`` to ``64 j + 63`` from IN_ADDR. Byte a of symbol j is the unsigned
8-bit cost of label a, lower meaning more likely, where bit i of label a is
rate-matched bit ``6 j + i`` of the redundancy version. These are the bits
that an encode job of the same code, RV and ``E = 6 E_sym`` writes, so a 6-bit
group of an encode job's output is the label that the modulator maps to a
point. The costs are used as given. The demapper normally makes the smallest
cost of a symbol 0, but the block neither requires nor checks it.

Symbol costs
------------

A symbol-cost decode takes its intrinsic costs straight from the input instead
of forming them from six bit LLRs. Its RV must start on a symbol, that is
``k0[RV]`` must be a multiple of 6, and its buffer is then
``L_sym = N - P - S`` symbols long. Received symbol j lands on buffer symbol
``m = (k0[RV] / 6 + j) mod L_sym``, and buffer symbol m is codeword symbol
``P + m`` when ``m < K - P - S`` and ``P + S + m`` otherwise, the same rule as
bits ``6m`` to ``6m + 5`` of the bit buffer. When E exceeds ``L_sym`` the job
wraps round the buffer, and the costs of a symbol received more than once are
added label by label, saturating at 255. A codeword symbol that no received
symbol lands on, every punctured symbol among them, has all 64 costs 0, the
same 64-way tie as an all-zero LLR. Shortened symbols are decided as 0, as in
a bit-LLR decode. The decoder then runs exactly as for a bit-LLR job of the
same code, with these costs as its intrinsic costs (design document, section
"Intrinsic costs").

A symbol-cost job uses an LLR context, which holds either kind of input, but
no HARQ slot. It leaves every slot as it is, never waits for a slot, and its
completion record has COMBINED = 0. Combining stays on the bit-LLR path, so
software that wants to combine 64-QAM retransmissions asks the demapper for
bit LLRs. The costs are written into the context as they arrive, with no
staging buffer, and the job joins the decoder queue when the last one has
been written.

The fetch takes four bus beats per symbol, so a long cost job holds the fetch
and the spare context for a while (about 10,000 cycles for E = 1,536 at the
bus rate of 8 outstanding bursts and a 200-cycle latency). Jobs read after it
wait for the fetch and the context, those of higher-priority rings included,
because rings are chosen when a descriptor is read, not when its fetch
starts. Decodes already in the decoder go on.

Job flow
--------

A decode job needs a free LLR context and a HARQ slot that no other job
holds, and a symbol-cost job a free LLR context only (section "Symbol
costs"). If its slot is held, its ring waits at its head and the other rings go
on. The LLRs are fetched and de-rate-matched into a staging buffer. Only after
the whole fetch has succeeded is the staging buffer copied (NEW) or added
(COMBINE) into the slot. Either writes only the first L positions of the slot,
and the positions past L keep what earlier jobs left there. The slot is
released when that ends, and the job then waits for one of the two decoder
slots. After decoding, the information symbols are copied to the output
buffer, the context is freed, the bytes are written and then the completion
record. An encode job needs the encoder.

Every descriptor produces exactly one completion record, in completion order,
which is not submission order. A job takes DEF_ITER and CNP_OFFSET as they are
when its descriptor is read. Up to four record writes can be outstanding, and
CPL_HEAD still advances over them in ring order.

A flushed descriptor is still read, so that its record carries its TAG, but
nothing else of it is used. After a descriptor read error, the reads already
issued behind it on the same ring are dropped and issued again once software
re-enables the ring, or at once where they lie in a flushed range. The command registers ABORT, FLUSH and SLOT_INVALIDATE act
only when the byte that holds their field is written (byte 0 or 1 for the tag
of ABORT, an unwritten byte counting as 0, byte 0 for the others, byte 0 or 1
for HIST_CLEAR).

Ordering and races
------------------

A register write acts in the cycle after its AW and W have both been
accepted, or later while an earlier register access is still being answered.
Except for a write to CODE_ENTRY, that is 2 cycles before its BVALID is
asserted.

====================================================  ===================================================
Case                                                  Outcome
====================================================  ===================================================
Two descriptors on one HARQ slot, one ring            The second is dispatched only after the first has
                                                      released the slot, so it combines on top of it
Two descriptors on one HARQ slot, different rings     Each is serialized as above, in the order they were
                                                      read, which is free. Software that needs an order
                                                      posts them on one ring
NEW job that releases its slot without combining      Clears the slot's valid bit, so a COMBINE behind it
(read error or abort during its fetch)                acts as NEW
NEW job aborted while waiting for its slot            Takes its turn for the slot, clears its valid bit,
                                                      and completes ABORTED
COMBINE with a longer buffer than the slot's NEW      Adds onto what earlier jobs left past the NEW's
                                                      length, which is 0 where no job has written since
                                                      reset
Descriptor read error                                 Completes DESC_ERR with RING and INDEX, sets
                                                      IRQ_STATUS.DESC_ERR and clears that ring's ENABLE,
                                                      so nothing behind it runs until software re-enables
Read error during an LLR fetch                        Outstanding bursts drain, the slot is untouched
                                                      (a NEW clears its valid bit), READ_ERR
Write error on output                                 WRITE_ERR
Write error on a completion record                    CPL_WRITE_ERR is set and the ring advances
Abort of a job not yet dispatched                     ABORTED
Abort during the LLR fetch                            Reads stop, the fetch drains, ABORTED with the slot
                                                      untouched, unless combining has begun, which
                                                      finishes first (COMBINED = 1)
Abort of a job waiting for a decoder slot or          Passes in flight drain, no output, ABORTED,
decoding in one                                       COMBINED = 1. The record does not wait for the
                                                      passes in flight, which read and write nothing
Abort of a job whose decode has ended (waiting for    No effect, the job completes normally. Exactly one
the unload, unloading or waiting for its record) or   record is written either way
that is encoding
Abort with a tag that matches no job                  No effect. Descriptors read later are not affected
Abort with a tag that several jobs carry              Every job in the block with that tag is aborted,
                                                      each as the rows above give for its state
Flush of a ring                                       Every descriptor from RING_TAIL to RING_HEAD at the
                                                      time of the write completes FLUSHED, whether or not
                                                      the ring is enabled, except those whose read was
                                                      first offered on AR no later than 2 cycles after
                                                      the write acts, which run normally. The descriptor
                                                      read offered next on AR (ID 0) may do either, and
                                                      every later one completes FLUSHED
Descriptor read error inside a flushed range          The descriptor completes DESC_ERR with TAG 0 and
                                                      the ring's ENABLE is cleared. The rest of the range
                                                      is read again and completes FLUSHED without waiting
                                                      for the ring to be re-enabled, including a read
                                                      that had left before the FLUSH write and was
                                                      dropped by the error
FLUSH while a read error has paused the ring          The range completes FLUSHED while ENABLE is 0.
                                                      Descriptors posted after the FLUSH write run once
                                                      software re-enables the ring
RING_HEAD write during a descriptor fetch             The new value counts from the second cycle
                                                      after the write. No descriptor is read twice
                                                      or skipped
Register read and write in the same cycle             The read returns the value before the write
Register accesses while R or B is held                Reads and writes are served one at a time in the
                                                      order their AR, or the later of their AW and W, was
                                                      accepted, a read first when both come in one cycle.
                                                      A held R holds back the next read, and a held B the
                                                      next write, together with every access accepted
                                                      after that one. An access accepted before it is
                                                      still answered
W1C clear and hardware set of one bit in one cycle    The bit stays set
SLOT_INVALIDATE while a job holds the slot            Applied when the job releases the slot. A job
                                                      holds its slot from its dispatch, which falls
                                                      between the last R beat of its descriptor and the
                                                      first AR of its LLR fetch. An invalidate that acts
                                                      in that interval is applied either before the
                                                      dispatch, so that a COMBINE acts as NEW and leaves
                                                      the slot valid, or at the release, so that it adds
                                                      onto the slot and leaves it invalid
INVALIDATE of a code that jobs use                    New descriptors get BAD_CODE at once, running jobs
                                                      finish, BUSY until the last one completes
COMMIT while the code is valid or BUSY, or while      Refused with REASON 10, CODE_VALID and the code's
the commit of another code runs                       registers unchanged
Completion ring full or disabled                      Completions wait, nothing is dropped. A record
                                                      started in the cycle of the write that clears
                                                      CPL_CTRL.ENABLE is still written, and no record is
                                                      started from the next cycle on. At most four
                                                      records are first offered on AW after the write
                                                      acts. Their AW has no bound in cycles, because it
                                                      can wait behind earlier writes on the manager port
Histogram event and window read in one cycle          The read returns the counter without the event.
(the event's record is started in the cycle the       With READ_CLEAR, the event is counted after the
read reaches the histogram unit)                      clear, so a later read returns it
Two events on one counter, or on the two counters     Both are counted, in record order
of one RAM word, in consecutive records
Histogram event and HIST_CLEAR                        An event whose record was started before the cycle
                                                      in which the clear acts is cleared. One started in
                                                      that cycle or later is counted
Window read and HIST_CLEAR                            A read whose AR is accepted in the cycle of the
                                                      HIST_CLEAR's AW and W, or earlier, returns the
                                                      value before the clear. A later read of a cleared
                                                      code returns 0 plus the events counted since,
                                                      whether or not the background pass has reached
                                                      its word
HIST_CLEAR while a clear runs                         The new mask acts in its own cycle as above. The
                                                      pass goes on until every word of both masks has
                                                      been written, and HIST_BUSY stays set until then
Window read during the clear after reset              Returns 0 plus the events counted since reset
HIST_CTRL write with events in flight                 ENABLE and FILTER apply to events whose records
                                                      are started from the cycle the write acts.
                                                      Events taken before are counted under the old
                                                      values
HIST_CTRL.READ_CLEAR write and window read            The read uses the READ_CLEAR value left by the
                                                      register writes accepted before it, so a read
                                                      accepted in the cycle of the write's AW and W
                                                      uses the old value, even when an earlier response
                                                      is still held
Saturated counter                                     Stays at 2^32 - 1. A read with READ_CLEAR returns
                                                      2^32 - 1 and sets the counter to 0
Symbol-cost job naming the SLOT of a bit-LLR job in   SLOT is ignored. The cost job does not wait, and
flight, or of a valid slot                            the slot's contents, valid bit and order of jobs
                                                      are as if the cost job were not there, so a
                                                      COMBINE behind it adds onto the earlier NEW
Symbol-cost and bit-LLR frames in the two decoder     Both decode as they would alone, to the bit. The
slots                                                 two kinds interleave like any two frames
Read error during a symbol-cost fetch                 Outstanding bursts drain, the context is freed,
                                                      READ_ERR, COMBINED = 0
Abort during a symbol-cost fetch                      Reads stop, the fetch drains, the context is
                                                      freed, ABORTED, COMBINED = 0
Abort of a symbol-cost job waiting for or in a        As for a bit-LLR job, with COMBINED = 0
decoder slot
INVALIDATE of a code that a symbol-cost job uses      As for any job: it finishes on the old code, and
                                                      the code is BUSY until it has left the block
Reset during a symbol-cost fetch                      As any reset. No later job relies on what the
                                                      interrupted load wrote
====================================================  ===================================================
