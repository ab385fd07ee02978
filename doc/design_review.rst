Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it and who worked concrete cases through it. A second reading of the plan
against the requirements added DR-14 to DR-18. Later work that changed the
architecture was reviewed the same way (C rows for codes of column weight 3,
T rows for the trellis-EMS check node, Q rows for decoding from symbol
costs). Each row gives the failing
case, its severity, what was changed, and the test or run that covers it. A
row whose test has not landed says so.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - The bubble-check loop (compare of four 8-bit costs, 16:1 select of the
       successor's entries, add) takes about 2.4 ns at the slow corner against
       a 2.22 ns cycle.
     - High
     - Each bubble keeps its next candidate's cost computed a cycle ahead, so
       the loop is a compare and a select. The ECN is synthesized alone.
     - ``make synth-ecn``: +784 ps worst setup slack at the slow corner
   * - DR-2
     - With two CNP row stores on the N = 192 code a pass costs 74 to 90
       cycles instead of 64, and a frame 2,700 to 3,500 cycles.
     - High
     - Three row stores.
     - kl_cnp ``weight4_every_64``, kl_decoder ``throughput_n192`` (2,352
       cycles per frame), top-level ``ThroughputTest`` (``make test-slow``)
   * - DR-3
     - A one-port row store cannot feed three ECNs with five random pair
       reads and two writes a cycle.
     - Medium
     - Each ECN works from its own operand registers loaded by whole-message
       reads, and backward results go straight to the merge.
     - kl_cnp ``back_to_back`` at row weights 3, 4 and 12 with the row
       interval checked
   * - DR-4
     - The syndrome pass started at the last message write, before the
       decisions of that layer had landed, so a zero syndrome could be taken
       on a mixed vector.
     - High
     - The syndrome pass starts at the last decision write of the iteration.
       The slot starts its next iteration meanwhile and freezes its decisions
       on a zero syndrome.
     - kl_decoder ``convergence_spread``, and the top-level scoreboard, which
       checks with galois that every OK output is a codeword
   * - DR-5
     - A 44-cycle syndrome pass would stall every iteration, because the
       other slot only covers 128 cycles.
     - Medium
     - The syndrome pass overlaps the next iteration.
     - kl_decoder ``throughput_n192``
   * - DR-6
     - An ECN that finds 13 symbols gave its fillers one cost and the VNU
       priced the other unreached symbols at another.
     - Medium
     - Every message carries its found count, and a missing symbol costs the
       last found cost plus the offset, the fillers' cost.
     - kl_cnp ``duplicates_and_short_lists``, top-level ``DecodeSweepTest``
   * - DR-7
     - In the first iteration no list of 16 pairs can express a uniform
       message, so the V-to-C message was led by the wrong symbol.
     - Medium
     - A uniform flag travels with the other-edge message, and the add is
       skipped.
     - kl_vnu ``uniform_first_iteration``, top-level ``DecodeSweepTest``
   * - DR-8
     - Scaling rows to a normal form changed which symbols win ties and so
       the output bits.
     - Medium
     - Codes are stored as written. The commit computes row weights and the
       closing value D for the encoder and refuses D = 0.
     - kl_enc ``case_codes_random_stalls`` and top-level ``EncodeTest`` on
       n192_r12, whose parity coefficients differ in pairs, with galois
       checking H c = 0
   * - DR-9
     - A reset in the middle of a write burst left the memory expecting beats
       of the old burst.
     - High
     - rst_n resets the AXI peers with the block. Software quiesces with the
       ring enables and IDLE before a reset of the block alone.
     - Top-level ``ResetTest``, which resets the memory model with the block
       and then accesses the block in the first cycle after reset
   * - DR-10
     - A code with both entries of a column in one block row passed the
       commit and made the decision depend on pipeline timing.
     - High
     - The commit refuses mb < 2 and a column whose entries share a block row.
     - kl_regs ``commit_every_code`` over the illegal codes of every refuse
       reason
   * - DR-11
     - The order of two COMBINE jobs on one slot from two rings depended on
       fetch timing.
     - Medium
     - Submission order within a ring, free order across rings, as stated in
       the interface specification.
     - Top-level ``HarqTest``, one ring bit-exact and two rings with either
       order accepted
   * - DR-12
     - A NEW that failed left the older packet in its slot, and the COMBINE
       behind it added to it.
     - Medium
     - A NEW that releases its slot without combining clears the valid bit.
     - Top-level ``ReadErrorTest`` (``make test-slow``)
   * - DR-13
     - Row weight 12 slowed the CNP by 20 %, and a larger N_OP broke the one
       output per cycle rule.
     - Low
     - N_OP = 16, so an ECN operation takes 19 cycles and keeps pace at row
       weight 12.
     - kl_cnp ``weight12_then_weight3``, top-level ``RowWeightTest``, and
       kl_cnp ``weight12_every_192`` since the outputs leave back to back
   * - DR-14
     - Slot 0 decodes a row-weight-12 code and slot 1 a row-weight-3 code.
       The CNP's backward and merge units were busy with slot 0's row, so
       slot 1's writes landed later than the scoreboard assumed and its next
       layer read stale messages.
     - High
     - The CNP accepts a reservation only when every unit and its output
       port will be free at the row's fixed times, so outputs never move.
     - kl_cnp ``weight12_then_weight3``, kl_decoder ``mixed_row_weights``,
       and the scheduler's assertion that every write lands no later than
       the scoreboard assumed
   * - DR-15
     - With Z = 16 and a 4 by 24 base matrix the next iteration's first
       decision write landed while the syndrome pass still read the
       decisions.
     - High
     - The first pass of an iteration issues only when its first decision
       write lands after the previous syndrome pass ends.
     - kl_decoder ``lone_weight12_frames`` on n384_r56
   * - DR-16
     - A NEW aborted while waiting for its slot, or lost to a descriptor read
       error, never held the slot, so the COMBINE behind it added to an older
       packet.
     - Medium
     - An aborted NEW takes its turn and clears the valid bit. A descriptor
       read error disables its ring.
     - kl_jobq abort and descriptor-error tests, top-level ``AbortTest`` and
       ``DescriptorErrorTest`` (``make test-slow``)
   * - DR-17
     - An aborted COMBINE did not say whether its LLRs were already in the
       slot, so software could not repost it correctly.
     - Medium
     - The completion record has a COMBINED bit for every status.
     - kl_jobq abort tests, top-level ``AbortTest`` (``make test-slow``)
   * - DR-18
     - The completion index, the interrupt and IDLE could run ahead of the
       record's write response.
     - Medium
     - CPL_HEAD, the interrupt count and the job's release wait for the write
       response, and IDLE also needs no AXI transaction outstanding.
     - Top-level ``CompletionOrderTest`` with write responses delayed by
       200 cycles

Changes after the first review
------------------------------

The architecture changes made after the first review got the same review, from
the requirements, the design document, the interface specification and the
change descriptions, without the RTL. The rows below are its findings. Among
the cases worked through without a fault were rows of weight 3, 12 and 3 in a
row through the CNP (the two-entry output buffer and FIFO are never exceeded,
and the first output leaves at least 3 cycles before the next row can overwrite
it), a COMBINE loading its slot while an abort hits the NEW that is still
decoding (the NEW completes ABORTED with COMBINED = 1, so software knows its
LLRs stay in the slot), and loads queued back to back with the rate matcher's
new fetch (still one every 279 cycles on n384_r13).

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-19
     - Rows of weight 3 reserved back to back by the layer scheduler, whose
       lead from the reservation to the first input beat is 33 cycles. The
       plan has a row hold its store until its last output beat has left,
       which is 33 + 112 = 145 cycles from the reservation. Three stores then
       take a weight-3 row every 49 cycles at best, not every 16 dc = 48 as the
       plan says, and the fourth row finds no free store. Passes issue on
       16-cycle boundaries, so every third pass would slip by an edge slot
       (53 cycles a pass on average instead of 48). Weights 4 to 12 have room
       (177 cycles against 192 at weight 4).
     - Medium
     - The plan now states what the RTL does. A store is handed on once the
       old row's age, counted from the reservation, has passed its life and
       its output sequencer has taken it up, so the accept can come up to the
       lead minus one cycle before the old row's last output beat. The new
       row's first write follows a full lead later, after every read of the
       old row (71 cycles apart at the closest, merge RAM at weight 10). The
       store ages now reset saturated, so a store idle since reset raises no
       start flag when first taken.
     - kl_cnp ``test_kl_cnp_lead33`` (``back_to_back``: weight-3 rows every 48
       cycles at a lead of 33, every output equal to the model), and
       ``test_kl_cnp_store_reuse`` (weights 3, 4 and 4, the third row taken
       17 cycles before the first row's last output starts, every output on
       time and equal to the model), ``test_kl_cnp_first_use``, and the
       induction proofs ``kl_cnp_sched_store`` and
       ``kl_cnp_sched_store_lead33`` (rows of weight 3 to 12 in any order)
   * - DR-20
     - A frame that converges in its first or third iteration is aborted at
       every third cycle from 51 cycles before its answer to just after it,
       so that many aborts land while its last syndrome pass runs, and the
       next frame takes the same decoder slot four cycles after the abort.
       The plan did not say when the decoder answers ABORTED, what a pass
       issued in the abort's cycle does, or whether a zero syndrome still to
       come from the aborted frame could end the next frame on the slot.
     - Low
     - The design document now says that a pass issued in the abort's cycle is
       entered as killed, that the decoder answers ABORTED at once because
       killed passes read and write nothing, and that a late syndrome of the
       aborted frame does not end the next one. The interface specification
       should say that the ABORTED record does not wait for the killed passes.
     - kl_decoder ``test_kl_decoder_abort_first_syndrome`` and
       ``test_kl_decoder_abort_later_syndrome`` (``make test-slow``) (every victim ABORTED or equal
       to the model, every next frame equal to the model), and
       ``test_kl_decoder_abort`` (``abort_on_pass_issue``)
   * - DR-21
     - The completion ring has one free entry and two jobs are done in the
       same cycle. The plan did not say that the room check is registered and
       lags the producer index by a cycle, so it could not show that the
       second record waits. It also left out the registered dispatch step and
       the ring room taken a cycle late.
     - Low
     - The design document (section "Job queue") now gives the registered
       step, the late ring room and the completion room rule.
     - kl_jobq ``test_kl_jobq`` (``completion_ring_full``: eleven records
       behind a ring of three, CPL_HEAD stops at 3 and none is lost,
       ``prefetch_hides_latency``, ``slot_serialization``), and the proof
       ``kl_jobq_slots`` (11 cycles)
   * - DR-22
     - A one-beat write follows a 16-beat write on one write port, or a client
       sends 64 one-beat writes. The plan did not say that a port offers its
       next burst only a cycle after each take, or that the high address part
       is kept a cycle late, so neither the rate nor the carry into the high
       part could be checked from it.
     - Low
     - The design document (section "AXI4 manager") now states both. The
       idle cycle after a take has since been removed, and a port offers its
       next burst in the cycle after a take.
     - kl_dma ``test_kl_dma`` (``write_throughput``: 0.953 beats per cycle on
       an 8 KB write, ``write_burst_spacing``: the bursts of a write leave on
       AW in consecutive cycles, and ``block_carry_after_request``), and the
       proof ``kl_dma_wr_wvalid`` (unbounded)
   * - DR-23
     - A read past the last word of a RAM wrapper. The plan did not say what
       it returns. A probe gave 0 in the flop build, 0 past the last tile of
       a macro build, and the tile's own word between the last word and the end
       of the last tile (word 300 of a 300-word macro build), and the
       wrapper's assertion reported each such read.
     - Low
     - The design document (section "RAM wrappers") now says that such a read
       is an error and what each build returns.
     - The wrappers' range assertions, which no test named in this table fired
   * - DR-24
     - Software posts six descriptors on ring 1 with a RING_HEAD write and
       writes FLUSH for ring 1 three cycles later, the soonest the register
       interface takes it. All six lie between RING_TAIL and RING_HEAD at the
       time of the FLUSH write and none has its read issued, so the interface
       specification has all six complete FLUSHED. The first three run
       normally instead, and their reads leave the job queue three to five
       cycles after the FLUSH write, because the fetch had already picked them
       and the pick now runs two stages ahead of the read. With six cycles
       between the writes, four run.
     - Low
     - Fixed. Each job now carries a mark from its pick until a cycle after
       its read request is taken, and a FLUSH completes every marked job of
       its rings as FLUSHED, still reading it for its TAG. The interface
       specification gives the cycle in which a register write acts. Every
       descriptor still completes exactly once.
     - kl_jobq ``test_kl_jobq_flush_behind_head`` (every gap from 0 to 5
       cycles)
   * - DR-25
     - Software writes FLUSH for a disabled ring with six descriptors posted,
       and the read of the fifth one gets SLVERR. The read error rewinds the
       fetch to the descriptor after it, and the flushed range had ended when
       the fetch pointer passed its end, so once software re-enables the ring
       the sixth descriptor is read again and runs normally, writing memory
       that software has given up.
     - Medium
     - Fixed. Each ring holds its flushed range until RING_TAIL has passed its
       end, so a rewind inside it reads the rest as flushed, with or without
       a re-enable. The interface specification has rows for a read error
       inside a flushed range and for a FLUSH while a read error pauses the
       ring.
     - kl_jobq ``flush_then_read_error`` and ``read_error_then_flush``, and
       top-level ``FlushThenDescErrorTest`` and ``DescErrorThenFlushTest``
       (both fail on the fetch before the fix)

Histogram unit
--------------

The histogram unit was planned after release 1.0, and the plan got the same
review before its RTL was written (H-1 to H-4). Once the RTL had landed, a
second reviewer worked cases through the RTL of the unit and of the register
and job queue changes against the interface specification, with probe
simulations, and found H-5 to H-7. That reviewer found no wrong count, lost or
doubled event or hang in kl_hist itself, and checked among others the
forwarding between operations on one word in consecutive cycles, a HIST_CLEAR
in the cycle of an issue or of a pass word, 32-bit saturation with events
queued during a pass, and the reset pass from three random RAM states.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H-1
     - Three records of one code in three cycles and a window read. The plan
       placed the counters behind the 1R1W wrapper while its RAM section
       listed only one-port macros, and every update is a read and a write.
     - High
     - Two counters to a 64-bit word in one RAM on two 1R1W register-file
       tiles, with whole-word read-modify-writes through one pipeline that
       forwards the writes still in flight. Window reads, clear words and
       events take the pipeline in that fixed order, with the waits stated in
       the design document.
     - kl_hist ``same_word``, top-level ``HistBackToBackTest``, and the proof
       ``kl_hist_count`` (unbounded)
   * - H-2
     - rst_n rises and HIST[15][31] is read in the first cycle after the ports
       open, long before a zeroing pass reaches its word, so it returns the
       RAM's power-up contents.
     - Medium
     - A zero mark per RAM word, set by reset and by HIST_CLEAR. A marked word
       reads as 0 without a RAM read, and STATUS.HIST_BUSY shows the pass.
     - kl_hist ``reset_pass`` from a random start state, top-level
       ``HistResetTest`` (seeds 1, 2 and 4)
   * - H-3
     - Software reads the 32 bins of a code and then clears it, and an event
       counted between the read and the clear is lost. Without clears, a
       saturated bin freezes every later difference.
     - Medium
     - READ_CLEAR: each window read is a read that writes 0 in the update
       pipeline, and it also takes and drops the events of its counter still
       queued, so every event is returned by exactly one read.
     - kl_hist ``random_traffic``, the proof ``kl_hist_count`` (unbounded),
       top-level ``HistReadClearTest`` (the sum of all reads equals the
       model's count)
   * - H-4
     - A NEW fails with READ_ERR and its slot goes invalid, and the COMBINE
       behind it decodes one redundancy version alone but would be counted
       as combined.
     - Low
     - The event's kind is what the load did. kl_ratematch reports whether it
       added onto a valid slot, and the job table carries that bit to the
       completion path.
     - kl_ratematch ``load_kind``, kl_jobq ``hist_events``, top-level
       ``HistReadErrorTest``
   * - H-5
     - The manager holds RREADY low on a read of ID, then a read of HIST[3][7]
       (count 5) is accepted, then a HIST_CLEAR of code 3. The register
       interface started the clear first, because the read waited for RVALID
       to fall and the write did not wait for the read, and the window read
       returned 0. The mirror case with BREADY held let a later read overtake
       the clear. A HIST_CTRL read and write in one cycle with R held read
       the new value.
     - Medium
     - The register interface serves reads and writes in the order they were
       accepted, a read first when both come in one cycle, and a window read
       takes READ_CLEAR when it is served. The interface specification has a
       row for accesses while R or B is held.
     - kl_regs ``write_behind_stalled_read``, ``read_behind_stalled_write``,
       ``read_and_write_with_stalled_responses`` and ``random_access_order``
       (random R and B stalls against a reference in acceptance order)
   * - H-6
     - With RREADY held on an earlier read, a window read accepted at cycle
       344 was answered at cycle 372, so the 16-cycle bound of the
       specification cannot hold.
     - Low
     - The specification states the bound for R and B not held and no earlier
       access waiting.
     - Every top-level histogram test checks the bound on each window read
   * - H-7
     - Synthesis of the whole top at the slow corner with an ideal clock gave
       -255.8 ps, with 90 endpoints in u_hist. The RAM's read data fanned out
       to 166 loads (about 600 ps) before the forwarding select, the half
       select and a 32-bit saturating add, all in one cycle.
     - High
     - A fetch stage registers the RAM word, and the next cycle forwards
       every write still in flight and adds on both halves at once, with the
       half picked after the adders. A window read is answered a cycle later,
       still inside the 16-cycle bound. kl_hist alone went from +126.2 to
       +623.7 ps.
     - ``make synth`` (document "Klatovy-LDPC", section "Measured results"), kl_hist unit tests
       and ``kl_hist_count`` on the new pipeline

Codes with column weight 3
--------------------------

The plan for codes with column weight 3 got the same review before its RTL was
written. The reviewer worked cases through it against the requirements, the
rest of the plan and the released design, and found C-1 to C-4. The same
reviewer found these sound: each message half still sees at most three
accesses per edge slot with weight-2 and weight-3 frames interleaved, the
scoreboard orders reads and writes across halves A, B and C, a VN's last edge
in layer order sees final messages, both sums fit 10 bits, the largest legal
code has 66 base entries, and the register map has room for entries 48 to 71.

A second review, of the design as it landed, worked cases through the
specification, the design document and the model, and found C-7 to C-10. It
found no case of wrong bits, a hang or a lost completion. It also checked 291
random legal codes of mixed column weight in the model (every codeword
satisfies H, every noise-free frame decodes in one iteration, and only the
three with D = 0 are refused), the encoder's parity solve against
back-substitution, and the memory sizes, CNP output times and syndrome guard
bound of the design document. A top-level test written from the
specification afterwards found C-11.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C-1
     - N = 384, Z = 16, nb = 24, mb = 6, 18 information columns of weight 3,
       row weight 11 (66 base entries, 1,056 edges), rows 0 and 5 sharing only a parity column,
       the other decoder slot empty. Layer 0 of iteration k+1 issues as soon
       as layer 5's input ends, its first decision write lands 16 cycles after
       the last one of iteration k, and a 66-cycle syndrome pass then reads
       decisions of k+1. The old claim that the next iteration's first
       decision write lands at least 100 cycles after its first read does not
       bound this.
     - High
     - The scheduler's rule of release 1.0 is the guard: a slot's next pass
       issues only when its first decision write lands after the previous
       syndrome pass has read every decision, applied with the pass length of
       the code (up to 66 cycles). kl_layer_sched asserts that no decision
       write meets the slot's syndrome reads.
     - kl_decoder ``c1_alone_and_interleaved`` (``make test-slow``, the
       guard's wait must be nonzero at least once), top-level ``Weight3SyndromeGuardTest`` (w3_c1 alone and
       beside a weight-2 frame, equal to the model), the cover point
       ``w3_syndrome_guard_hold``. w3_c1 runs at 7,792 cycles per frame at 6
       iterations against a CNP input floor of 6,336 (kl_decoder rate
       testbench, ``make test-slow``). The proofs of the scheduler do not reach a
       syndrome pass, so this check runs in the simulator only. With the
       scoreboard per block row the guard has never been seen to delay a pass
       (design document, section "Pass scheduler"), and mutant M37, which
       drops it, is waived
   * - C-2
     - Z = 16, nb = 12, mb = 6 with information column 4 empty. A rule that
       refused only weight 1 and above 3 let VNs 64 to 79 go undecided, and
       unload would output the slot's stale decisions with status OK.
     - Medium
     - The commit refuses an information column whose weight is not 2 or 3
       (COLUMN_WEIGHT) and a parity column that is not its two dual-diagonal
       entries (PARITY), each with its own reason.
     - kl_regs ``weight3_refusals`` and ``commit_every_code`` (the cases
       ``bad_column_weight_0``, ``_1``, ``_4``, ``bad_parity_weight_1``,
       ``_3`` and ``bad_same_row_w3``), top-level ``Weight3RegisterTest``,
       model ``test_weight3.py``
   * - C-3
     - N = 192, Z = 32, rate 1/2 gives nb = 6, mb = 3 and at most 15 base
       entries with weight-2 parity columns, so the budget's example of row
       weight 6 (E = 576) could not be built.
     - Low
     - The example is row weight 5, E = 480, about 2,980 cycles per frame at
       6 iterations.
     - w3_n192_r12 at 2,925 cycles per frame at 6 iterations (kl_decoder
       rate testbench, ``make test-slow``) and in the top level
       (``Weight3ThroughputTest``, ``make test-slow``)
   * - C-4
     - The decision path prices R_new, R_other1 and R_other2, three 16-entry
       lookups per symbol and 192 a cycle across the lanes, and the plan had
       budgeted only the message path's second lookup.
     - Low
     - The decision path has its third lookup and a four-term add in the
       existing stages, and both VNU latencies stay at 24 cycles.
     - ``make synth-vnu_dec`` (+1,029.0 ps alone), the layouts of kl_vnu_msg
       and kl_vnu_dec (met at WC and BC, equivalent), and ``make synth`` of
       the whole top (document "Klatovy-LDPC", section "Measured results")
   * - C-5
     - Found by the bounded proof of the pass scheduler (two slots, 3 block
       rows). An abort reaches a slot in the cycle before a 16-cycle pass
       boundary while its next pass is offered. The offer is already
       registered, the slot leaves SLOT_RUN, and the pass issues on the
       boundary where the kill no longer reaches it, so it starts live and
       reads and writes the slot's halves and decisions after the frame has
       ended, also into a new frame loaded into the slot. The fault was in
       release 1.0 too.
     - High
     - Fixed. The issue also needs the slot's registered state to be
       SLOT_RUN, so such an offer lapses and is made again 16 cycles later.
     - Proof ``kl_layer_sched`` (failed at cycle 70 before the fix, passes to
       100 cycles after it), kl_decoder ``test_kl_layer_sched_props.py``
       case ``abort_on_offer`` (fails before the fix)
   * - C-6
     - Found by the decoder testbench on lone w3_mixed_rw12 frames, whose
       row 0 of weight 12 shares its last columns with the last layer. The
       next iteration's pass of layer 0 issues before the decision reads of
       the last layer's pass, and the release-1.0 check that no write to a
       read layer is in flight fired, although the data read was right.
     - Low
     - The scheduler's check now refuses only a write of the reader's own
       iteration in flight, and kl_layer counts the writes to every message
       word and checks that each decision read sees the same counts as the
       message read of its edge (simulator only).
     - kl_decoder ``mixed_lone_frames`` (``make test-slow``), and the
       top-level ``Weight3DecodeSweepTest``, which decodes w3_mixed_rw12 and
       w3_n384_r13 frames alone (it failed on the old check)
   * - C-7
     - Found in a second review of the landed design. Code 2 held w3_c1
       (CODE_COUNT = 66) and was invalidated. A driver written for release
       1.0 then programs a 48-entry code with nb = 24 and mb = 4 there and
       writes no CODE_COUNT. The commit reads 66 entries, 18 of them left over
       in rows 4 and 5, and refuses the code with ORDER, although the
       specification said such software need not write CODE_COUNT.
     - Medium
     - The code registers keep their values through INVALIDATE, as in the
       RTL, and the specification now says so. Software that reuses an entry
       that may have held a code with a nonzero CODE_COUNT writes it.
     - Top-level ``CodeTableLockTest`` (step "CODE_COUNT on reuse"), model
       ``test_code_table.py``
   * - C-8
     - Same review. A job uses code 3, software writes INVALIDATE and then
       COMMIT. The specification gave no outcome, since REASON 10 named only a
       valid code or a running commit. The RTL refuses with REASON 10 while
       the code is BUSY, but the model accepted the commit.
     - Medium
     - The specification locks a code while it is valid or BUSY, for register
       writes and COMMIT alike, and gives REASON 10 precedence over reasons 1
       to 9 and for a COMMIT while another code's commit runs. The model's
       code table counts the jobs on each code and refuses the same way.
     - Top-level ``CodeTableLockTest`` (steps "Locked while in use" and
       "REASON 10"), kl_regs ``commit_refused_and_invalidate``, model
       ``test_code_table.py``
   * - C-9
     - Same review. During the commit of w3_c1 software writes a zero
       coefficient to CODE_ENTRY[65]. The specification ignored such writes
       only while the code is valid, so read literally the write lands after
       the check has passed the entry and the code turns valid with a zero
       coefficient and links computed from the old value.
     - Medium
     - The RTL already ignores writes while the code's own commit runs
       (BUSY). The specification now says so in the lock table.
     - Top-level ``CodeTableLockTest`` (step "Writes during a commit")
   * - C-10
     - Same review. The design document gave the syndrome pass as E/16
       cycles, where E elsewhere is the number of rate-matched bits, so a
       reader of w3_c1 with E = 2,304 got 144 cycles and a broken bound. The
       top-level throughput figures of w3_n192_r12 (2,813) and w3_c1 (7,469)
       were below the CNP input floor of 2,880 and the decoder core's 7,790.
       The two decoder slots complete their frames in pairs, so the gaps
       between completions alternate short and long, and the measured window
       held nine short gaps and eight long ones.
     - Low
     - The design document counts edges (Z/16 cycles per base entry, 66 at
       most). Both throughput testbenches now measure from the completion at
       a quarter of the stream to the one at three quarters, an even number
       of gaps.
     - Top-level ``ThroughputTest`` and ``Weight3ThroughputTest`` (``make
       test-slow``): 2,384, 2,960 and 7,896 cycles per frame for n192_r12,
       w3_n192_r12 and w3_c1, each above its floor. The kl_decoder rate
       testbench gives the same figures as before within 2 cycles
   * - C-11
     - Found by a top-level test written from the specification. w3_n192_r12
       is valid and a decode of it runs. Software writes INVALIDATE as the
       read burst with the job's last LLRs returns, so the rate matcher takes
       the job's code in the same cycle. Its setup check, which required the
       code to be valid, fired, although the job ran on the old code and
       matched the model as the specification requires. The fault was in
       release 1.0 too.
     - Low
     - The check takes the code as it was when the job was accepted and
       checks only its buffer length. It is an assertion, so the synthesized
       netlist does not change.
     - Top-level ``Weight3InvalidateDuringLoadTest`` on both simulators
       (failed before the fix), kl_ratematch unit tests
   * - T-1
     - Review of the trellis-EMS check node. Each output beat takes the
       cheapest of 64 (cost, symbol) candidates and removes it, so the next
       beat depends on the removal. Six levels of a 14-bit compare and select
       plus the removal do not fit 2.22 ns at the slow corner, and at two
       cycles a beat the engine falls behind its input by half.
     - High
     - No selection loop. The candidates of an edge come four a cycle in
       ascending symbol order into the sort of four and the 16-entry merge
       list of the VNU's message path, and the list of edge k streams out
       while edge k + 1 is merged. The engine was synthesized alone.
     - ``make synth-tems`` and ``make synth`` of the whole top (worst setup
       slack met at 450 MHz, figures in README), kl_cnp ``back_to_back`` at
       weight 24 with both ports at one pair a cycle (``test_kl_cnp_tems.py``)
   * - T-2
     - Same review. T-EMS rows of weight 4 every 64 cycles with three minima
       sets and two extra-column sets. Row r's last edge reads its minima and
       Q set at cycles 192 to 207, while row r+2 starts its extra column in
       the same Q set and row r+3 resets the same minima set at 192.
     - High
     - Each register set (input, minima table, extra column, output) is held
       from its first write to its last read, and the engine's sequencer
       admits a row only when every set is free by then. The row period is
       ``max(16 dc, 68)``, full pace from weight 5. The extra column and the
       output set assert that they are not loaded while an earlier row still
       uses them, and the minima table that it is handed over exactly at a
       row's last write. The input registers (z of every edge and beta in
       kl_tems_min) have no such check of their own.
     - kl_cnp ``back_to_back`` at weights 3, 4, 5, 6, 12 and 24 against the
       model with these assertions on. The proofs ``kl_tems_sched`` and
       ``kl_cnp_mix_sets`` (the sequencer behind the reservation, with EMS
       rows between the T-EMS rows, weights 3 to 6, lead of 32 cycles) take
       the spans from the same ``kl_tems_first`` and ``kl_tems_last`` tables
       as the RTL. They show that the sequencer keeps the tabled spans of
       the rows apart, not that the engine's registers are used only inside
       these spans, which rests on the simulation runs alone
   * - T-3
     - Same review. With one countdown per (decoder slot, layer) and first
       and last output times that assume EMS's descending edge order, a T-EMS
       row (ascending order) would take its last write at the wrong edge and
       the countdowns would run up to 256 cycles short at weight 17, so the
       next layer reads stale messages.
     - Medium
     - T-EMS sends in ascending edge order. The scheduler's first and last
       write times are tables by kind and weight built from both kinds'
       output times, the countdowns are 11 bits, and the CNP output-time
       assertion takes the pass's kind. The scoreboard stays per layer.
     - kl_decoder ``tems_beside_ems`` (t_n384_r56_w3 and t_n384_rw22, each
       beside an EMS frame) with the scheduler's message-hazard assertions
       bound in (``test_kl_decoder_tems_props``), and ``tems_lone_frames`` on
       the same two codes without them (``test_kl_decoder_tems``, ``make
       test-slow``). The bounded proof ``kl_layer_sched_tems`` (270 cycles
       from reset, one decoder slot, no aborts) and its trace check
       ``kl_layer_sched_tems_reach`` run on a code of three block rows and
       three columns of weight 3, so their rows have weight 3. The weight-17
       rows of t_n384_r56_w3 are run in the simulator only
   * - T-4
     - Same review. Slot 0 decodes n192_r12 with EMS and slot 1
       t_n384_r56_w3 with T-EMS. After a T-EMS row an EMS row can issue only
       once its output window clears the T-EMS row's, so the EMS frame slows
       to about 12,100 cycles.
     - Medium
     - None to the structure. Rows never collide on the shared output port,
       which is booked in admission order for both kinds, and interleaving
       still ends a pair sooner than decoding the two frames one after the
       other, so the decoder does not separate kinds.
     - Top-level ``TemsInterleaveTest`` against the model, the alternating
       stream of ``TemsThroughputTest`` and of the kl_decoder rate
       testbench (``make test-slow``, figures in README), kl_cnp
       ``mixed_kinds``, proof ``kl_cnp_mix_out`` (every beat of both kinds at
       its tabled time, at weights 3 and 4). The proof holds at a lead of 1
       cycle with the engine's fit left free, not with the engine's own
       sequencer. The leads of 32 and 33 cycles are checked in the simulator
       only (``test_kl_cnp_props.py``)
   * - T-5
     - Same review. dc = 3 in the first iteration with edge 0 a punctured
       VN's flat message. Q(2) is the single 0 on edge 0, so edge 0 got only
       the second single (4) where the exact cost is 3 (a pair of edges 1
       and 2). A punctured VN received single deviations only.
     - Medium
     - Three minima per deviation and, for each eta, R, the cheapest pair
       that avoids e1. An edge on Q's path gets the cheaper of its best
       single from another edge and R, which is exact for e1 and so for the
       punctured VN. The case is the worked example of the design document.
     - kl_cnp ``flat_worked_example`` and ``one_flat_input``, model
       ``test_tems.py`` against a brute-force reference, accuracy of the
       punctured T-EMS code t_n384_r56_ps (``make accuracy``). The proof
       ``kl_tems_min`` shows for any one eta that its kept minima are in
       cost order, lie on different edges and have the right count. It does
       not show that they are the three cheapest, which the kl_cnp tests
       above check only through the outputs against the model

Direct symbol costs
-------------------

The plan for decoding from the symbol costs of a 64-QAM demapper (OP 2) got
the same review before its RTL was written. The reviewer worked cases through
the symbol-cost part of the plan against the requirements, the rest of the
plan and the design as released, in particular the DMA request, the rate
matcher's fetch and the context writes in kl_layer's memories, and found Q-1
and Q-2. The reviewer found these sound: the sizes of the intrinsic contexts,
the read phases of a bank in a 16-cycle edge slot with T-EMS rows (worked on
the single-RAM organization that Q-2 replaced), the DMA rate at 8 outstanding
reads and a 200-cycle latency, the input byte counts and the width of E in
symbols.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Q-1
     - OP = 2 with E = 1,100 symbols reads 70,400 bytes, but the DMA request
       length was 16 bits, so the fetch asked for 4,864 bytes (76 symbols)
       and the job waited forever for the rest. E = 1,024 asked for 0 bytes.
       Every E from 1,024 to 1,536 failed, and its descriptor never
       completed.
     - High
     - The DMA request length and the rate matcher's byte count grow to 17
       bits (``DMA_LEN_BITS``), which makes kl_dma a changed unit.
     - Top-level ``QamLongJobTest`` (``make test-slow``), cost jobs of
       E = 1,023, 1,024 and 1,536 symbols on codes whose buffer they exceed,
       against the model, and kl_dma ``long_reads`` (reads of 65,535, 65,536,
       65,537 and 98,304 bytes at unaligned starts)
   * - Q-2
     - Slot 0 decodes a bit-LLR n192_r12 frame from context 0 and reads it at
       fixed phases of every edge slot, while the commit of the next bit job
       writes context 2 every second cycle with no ready. With the three
       contexts in one single-port RAM a bank, the write meets a read phase,
       and either slot 0 reads a wrong intrinsic or the next frame decodes
       stale LLRs. A cost job's fetch that overlaps the last commit does the
       same.
     - High
     - Each context has a RAM of its own in every bank (48 RAMs of 48 words
       by 256 bits), so the loading context sees only the load and bit-LLR
       loads keep their cycles.
     - Top-level ``QamInterleaveTest`` (``make test-slow``), cost and bit jobs
       back to back at a 200-cycle read latency with loads overlapping both
       decoder slots, in both orders and in an alternating stream, and
       ``QamErrorTest``, bit and cost loads beside each other's decodes, both
       against the model. The bit-LLR throughput measured again (top-level
       ``ThroughputTest``, ``make test-slow``). kl_decoder
       ``bits_and_costs_interleaved`` (``test_kl_decoder_costs.py``), bit-LLR
       and cost frames in turn with the third context loaded while both slots
       decode

The review also made these remarks:

* A cost load of n192_r12 takes about 1,300 cycles, longer than the gap of
  about 460 cycles between the two slots' frame ends that bit-LLR traffic
  settles at. The slots therefore drift apart, and the rate of a cost stream
  must be measured rather than assumed. The top-level ``QamThroughputTest``
  (``make test-slow``) measures it against the target of 3,600 cycles per
  frame on n192_r12 at 6 iterations.
* A job of E = 1,536 holds the spare context and the fetch for about 10,000
  cycles. The interface specification (section "Symbol costs") says that the
  jobs read after it wait, those of higher-priority rings included.
* kl_intrinsic keeps its output and latency but not its input, which also
  carries costs four a cycle. kl_intrinsic ``cost_pass_through`` runs both
  kinds interleaved slot by slot and checks the latency.
* kl_hist's first-transmission kind is restated as every decode whose load
  did not add onto a valid slot, so a cost decode is a first transmission.
  The top-level ``QamDecodeTest`` counts a cost decode under FILTER 1 and
  not under FILTER 2.
