Top-level test plan
===================

The top-level testbench in ``dv/top`` sees Klatovy-LDPC only at its ports, as
software and the system do. It programs codes and rings over AXI4-Lite, places
descriptors, LLRs and output buffers in an AXI4 memory model, and reads the
completion ring back. The memory has a read latency, random backpressure on
every channel, slow regions, delayed write responses and address ranges that
answer SLVERR or DECERR. Every completion record and every output buffer,
including the guard bytes behind it, is compared with the job model
(``klmodel.job``), which predicts each job from the specification. Where the
specification leaves an order free, as for two rings posting to one HARQ slot,
the scoreboard accepts each legal result. Protocol checkers watch both AXI
ports on every cycle, and the design's own assertions fail the run.

The tests were written from the interface specification, the algorithm and
fixed-point sections of the design document, and the requirements. The RTL
was not read.

Cover points
------------

Each run counts the cover points below from what the testbench sends and what
it sees at the ports and in memory, except the four ``w3_`` points, which count
registered events inside the decoder's frame side (``dv/top/cover_layer.py``)
and so are not counted on a netlist. A point about the contents of a decoded
frame or a HARQ slot counts only when the job's record and output matched the
model. The counts are
printed at the end of the run and written to ``cover.json`` in the run's build
folder (``build/top/<test>/<simulator>/cover.json``). The merged report reads
only the runs newer than a start stamp, lists every point with its total and
the runs that hit it, and exits non-zero if a point was not hit, no run was
found, or a run left no readable cover file::

   python3 dv/top/cover_report.py --since build/coverage/start build/top

``make coverage`` passes its own stamp, and under ``make ci`` the one that
``make test`` writes (``build/test.start``).

The counts are those of one run of the named test on the simulator with
seed 1. Other tests hit many of the points too, and the merged report shows
them. Under ``make ci`` each top-level test runs once, in ``make test`` or
``make coverage`` as ``dv/ci_targets.txt`` gives it, and a test marked
``make test-slow`` in this plan does not run there. The merged report of
``make ci`` must still show every point hit by the tests that it ran.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Point
     - Counted when
     - Test (count)
   * - ``punctured_all_zero_llrs``
     - A decoded frame (OK or DECODE_FAIL) has a symbol, other than a
       shortened one, whose six soft LLRs are all 0. Punctured symbols always
       are, and so are symbols that the redundancy version did not send.
     - DecodeCornerTest (2)
   * - ``shortened_bit_exact``
     - A decoded frame of a code with S > 0 matched the model bit for bit.
     - DecodeCornerTest (2)
   * - ``row_weight_12_then_3``
     - The block starts the LLR fetch of a job whose code has row weight 3
       right after one whose code has row weight 12.
     - DecodeCornerTest (1)
   * - ``slot_in_flight_new_then_combine``
     - The block reads the descriptor of a COMBINE while a NEW on the same slot
       has been read and has no record yet.
     - HarqTest (2)
   * - ``slot_in_flight_combine_then_combine``
     - The same with a COMBINE ahead of the COMBINE.
     - HarqTest (2)
   * - ``llr_fetch_slverr_mid``
     - An LLR read beat answers SLVERR after earlier beats of the same job
       answered OKAY and before the beat that holds its last byte.
     - DecodeCornerTest (1)
   * - ``llr_fetch_decerr_mid``
     - The same with DECERR.
     - DecodeCornerTest (1)
   * - ``abort_slot_wait``
     - ABORT names a decode job whose descriptor was read, whose fetch has not
       started, and whose slot is held by a job read before it.
     - AbortPhaseTest (1)
   * - ``abort_fetch``
     - ABORT names a job whose LLR fetch has started and whose last LLR beat
       has not arrived.
     - AbortPhaseTest (1)
   * - ``abort_decoding``
     - ABORT names a job whose LLRs have all arrived and whose output write
       has not started.
     - AbortPhaseTest (1)
   * - ``abort_unload``
     - ABORT names a job whose output write burst has started and whose
       record has not been answered.
     - AbortPhaseTest (1)
   * - ``combine_saturates_pos``, ``combine_saturates_neg``
     - A COMBINE onto a valid slot has a position where the slot value plus
       the staging value exceeds 127, or falls below -127.
     - HarqTest (2 each)
   * - ``cpl_ring_full``
     - A record's write response leaves the completion ring full (CPL_HEAD + 1
       equals CPL_TAIL), counted once until software frees an entry.
     - QueueCornerTest (2)
   * - ``refuse_<reason>``
     - CODE_STATUS.REASON reads that reason after a commit, one point for
       each of the eleven reasons (``refuse_dimensions`` to ``refuse_check_node``).
     - RegisterTest (1 to 7 each)
   * - ``status_<name>``
     - A completion record with that status is read from the ring, one point
       for each of the nine statuses (``status_ok`` to ``status_flushed``).
     - DecodeCornerTest, QueueCornerTest, AbortPhaseTest
   * - ``ring0_preempts_lower`` to ``ring2_preempts_lower``
     - The block reads a descriptor of that ring while an enabled lower ring
       holds an unflushed descriptor that was posted earlier and not yet read.
     - QueueCornerTest (1 each)
   * - ``syndrome_zero_iteration_1``
     - A decode job completes OK with ITERATIONS = 1.
     - DecodeCornerTest (1)
   * - ``iteration_limit_30``
     - A decode job completes DECODE_FAIL with ITERATIONS = 30.
     - DecodeCornerTest (1)
   * - ``w3_message_read_two_halves``
     - The front end of a pass on a weight-3 column reads two other message
       halves in one cycle.
     - Weight3InterleaveTest (344)
   * - ``w3_decision_read_two_halves``
     - The decision path of a weight-3 column's last edge reads the column's
       two other halves in one cycle.
     - Weight3InterleaveTest (112)
   * - ``w3_wait_on_half_c``
     - The scheduler's readiness walk finds a half-C write in flight for the
       read of an A or B edge, so the pass waits for it to land.
     - Weight3InterleaveTest (13)
   * - ``w3_syndrome_guard_hold``
     - The syndrome guard's wait is nonzero in a slot that decodes a weight-3
       code, because a syndrome pass of that slot is still reading decisions.
       The guard has never been seen to delay a pass (design document, section
       "Pass scheduler"), so the point counts nonzero waits, not delays.
     - Weight3SyndromeGuardTest (14)

The tests that the table names set up their cases as follows.

* DecodeCornerTest posts an n384_r56 frame (Z = 16, row weight 12, P = 16,
  S = 32) and an n384_r13 frame (row weight 3, P = 16, S = 16) on one ring. It
  then decodes a noise-free n192_r12 frame with ITER = 1 and a frame that the
  model fails to decode in 30 iterations with ITER = 30. A NEW whose middle
  LLR answers SLVERR is followed on its slot by a COMBINE, which must act as
  NEW, and by a COMBINE whose middle LLR answers DECERR, which must leave the
  slot as it was. An output write that answers SLVERR completes WRITE_ERR.
* QueueCornerTest posts five descriptors that need no data (BAD_DESC and
  BAD_CODE) against a completion ring of four entries that software does not
  drain, and checks that CPL_HEAD stops at 3. For priority it disables the
  completion ring, so that jobs cannot leave the block, posts twelve jobs on
  ring 3 and then one job on each of rings 2, 1 and 0. Once the completion
  ring is enabled again, the descriptors that were waiting together must be
  read in ring order. It also flushes a disabled ring and lets a descriptor
  read fail on ring 2.
* AbortPhaseTest aborts a 30-iteration frame 1,500 cycles after its LLRs
  arrived, a NEW whose second half of LLRs is held back 3,000 cycles, a NEW
  waiting behind a slow fetch on its slot, and a job whose output write
  response is held back 400 cycles, where the abort must have no effect.

Invariants and corner cases
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Requirement
     - Checked by
   * - Every message holds 16 distinct symbols in cost order, with the first
       cost at 0
     - The design's own assertions in every top-level run. At the ports it is
       seen only through bit-exact outputs, iteration counts and syndrome
       weights of every decoded frame.
   * - A zero syndrome ends decoding, and the output is then a codeword
     - Every top-level run: the scoreboard re-encodes the output of each OK
       job with the model's encoder and checks H c = 0 with galois.
   * - Soft combining saturates and never wraps
     - HarqTest (repetition and combining far past 127), and
       ``combine_saturates_*``
   * - Every descriptor completes exactly once
     - Every top-level run: each record is matched to one descriptor by ring,
       index and tag, and a second record or a missing one fails the run.
   * - Fully punctured symbols with all-zero LLRs (64-way ties)
     - DecodeCornerTest, PunctureShortenTest (all-zero LLR frames)
   * - Shortened symbols pinned to zero
     - DecodeCornerTest, PunctureShortenTest, AcceptanceTest
   * - Row weight 12 and row weight 3 in back-to-back jobs
     - DecodeCornerTest, RowWeightTest
   * - Two in-flight descriptors on one soft-buffer slot
     - HarqTest (one ring bit-exact, two rings with either order accepted),
       DecodeCornerTest, AbortPhaseTest
   * - An AXI error response in the middle of a fetch
     - DecodeCornerTest (SLVERR and DECERR), ReadErrorTest
   * - An abort during decoding
     - AbortPhaseTest, AbortTest, AbortEarlyDecodingTest
   * - An abort of a job that is unloading or encoding has no effect
     - AbortPhaseTest, RaceCornerTest (``make test-slow``)
   * - SLOT_INVALIDATE while a job holds the slot waits for its release
     - RaceCornerTest (``make test-slow``)
   * - 200 frames across four codes equal to the model
     - AcceptanceTest (``make test-slow``, in nine shards)
   * - Encoded words are codewords and decode in one iteration
     - EncodeTest
   * - 3,600 cycles per frame at 6 iterations on n192_r12
     - ThroughputTest (``make test-slow``)
   * - Reset in mid-traffic and an access in the first cycle after it
     - ResetTest

Release tests
-------------

The tests in ``dv/top/release_tests.py`` (``dv/top/test_top_release.py``)
aim at the races of the specification's section "Ordering and races" and at
corruption and hangs under mixed traffic. A race test moves one register
write across a window of cycles, one cycle at a time, and logs the cycle at
which the write and the event it races reached the ports. It fails if the
sweep did not reach the cycle it aims at. Where the specification leaves the
outcome free, the scoreboard accepts each legal result and the test checks
the invariants instead: one record for every descriptor, output equal to the
model, no byte written outside an output buffer or the completion ring, and
an idle block that takes one more job at the end.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Test
     - Stimulus
     - Checked
   * - AbortRaceTest (``make test-slow``)
     - ABORT swept from 150 cycles before a decode's output AW to 3 cycles
       after its record's AW, from 6 cycles before to 3 cycles after the
       record's AW of a READ_ERR job and of a BAD_DESC descriptor, and from
       40 cycles before an encode's input AR to 3 cycles after its record's
       AW. The tag is then reused by a later job.
     - Before the output AW of a decode either outcome, ABORTED with
       COMBINED = 1 and no output or the normal result, and from it on only
       the normal result. An encode must complete normally from its input AR
       on, the others from their record's AW on. The decode sweep must reach
       both outcomes, and the later job with the same tag runs normally.
       Because the decoder's end moves by a few cycles from run to run, the
       aborts after a boundary are counted from the boundary's own port
       event, and a sweep aims again (up to 16 times) until an abort lands in
       the cycle of the record's AW. The encoder's record moves by several
       cycles, so that sweep is not required to hit it exactly.
   * - RingHeadRaceTest (``make test-slow``)
     - A 4-entry ring whose descriptor reads take 30 extra cycles. RING_HEAD
       is written again from 4 cycles before to 45 cycles after the read of
       the previous descriptor, adding one or two entries, and three times
       with an unchanged value. Entries that are not posted hold stale
       descriptors.
     - Every entry is read once, in order, and only after the RING_HEAD
       write that posted it. No stale descriptor is used.
   * - IrqClearRaceTest
     - The W1C of CPL, CPL_WRITE_ERR and DESC_ERR swept from 5 cycles before
       to 3 cycles after the cycle in which ``irq`` rises for that bit, with
       only that bit enabled.
     - In every trial either ``irq`` was seen high or the bit reads 1 after
       the clear. Both a kept and a cleared bit must occur.
   * - QuiesceResetTest (``make test-slow``)
     - Decode and encode jobs on two rings with a 1,500-cycle fetch. Every
       ring is disabled and STATUS polled until IDLE, and then only the block
       is reset while the memory model runs on. A register read is offered in
       the first cycle after reset. The descriptors not yet read are posted
       again.
     - IDLE never reads 1 with a burst outstanding, every descriptor read
       before IDLE has its record, and after the reset no stale beat arrives
       and every job completes.
   * - CompletionFullTest (``make test-slow``)
     - A 4-entry completion ring that software does not drain, with write
       responses held 60 cycles, against twelve jobs of every kind. Entries
       are freed one at a time with the CPL_TAIL write swept across the
       response of the record just let through, then three at once.
     - No record write is issued while three entries are in use, counting
       writes whose response is outstanding. The records already in the ring
       stay unchanged while completions wait, and nothing is dropped.
   * - MixedTrafficTest (36 descriptors) and MixedTrafficLongTest (300), both
       ``make test-slow``
     - Four rings of decodes on the four codes (punctured and shortened
       included) with random E, RV and ITER, NEW and COMBINE on three slots
       per ring, encodes, bad descriptors, descriptor read errors, SLVERR and
       DECERR on inputs, output write errors, aborts up to 2,500 cycles
       after the descriptor read (a quarter of them before it) and of
       unknown tags, and random latency, slow buffers, backpressure and
       register reads.
     - Every record and output against the model in post order, with the
       outcome of each abort taken from its record's status and COMBINED
       bit. An abort written before its job's descriptor read, after its
       output write began or after its record was read must have no
       effect. SLOT_VALID equals the model's at the end. A slot keeps one
       code for the whole run.
   * - HarqCodeChangeTest (``make test-slow``)
     - A COMBINE of n384_r56 onto a slot whose NEW used n288_r23, with E
       equal to and shorter than the buffer, then NEW and COMBINE of one
       code with E shorter than the buffer.
     - Records and outputs against the model, which takes the slot
       positions that no NEW has written as 0.
   * - FlushThenDescErrorTest (``make test-slow``)
     - FLUSH over six descriptors of a disabled ring, whose read answers
       SLVERR on the first entry and in a second round on the fifth, and over
       five descriptors behind a head that waits for its HARQ slot on an
       enabled ring, with SLVERR on the third. Two descriptors are posted
       behind each range after the FLUSH, and the ring is enabled once the
       DESC_ERR record has been read. Descriptor reads take 40 extra cycles,
       so reads are still out behind the failing one.
     - The failing entry completes DESC_ERR and every other entry of the
       range FLUSHED, each with exactly one record, including entries that
       are read again after the error. No flushed or failed entry has its
       input read or its output buffer written. The ring reads ENABLE 0 and
       the descriptors behind the range have no record until it is enabled,
       and then they run and equal the model. No entry of a range is read
       before the FLUSH reaches the port.
   * - DescErrorThenFlushTest
     - SLVERR on the second and, in a second round that wraps around the
       ring, on the first of seven descriptors on an enabled ring. Once the
       DESC_ERR record has been read and no descriptor read is out, FLUSH is
       written while the ring is paused, two more descriptors are posted and
       the ring is enabled.
     - The entries before the failing one run normally, the failing one
       completes DESC_ERR, RING_TAIL stands just past it, and the entries
       behind it complete FLUSHED, each with exactly one record. Nothing
       behind the failing entry completes while the ring is paused, and the
       descriptors posted after the FLUSH run and equal the model.
   * - RandomStartTest
     - The first reset from the random start state of seeds 2 to 5, then one
       decode.
     - No ready or valid at the rising edges with ``rst_n`` low, from the
       second one on, the decode against the model, and the idle check. The
       synchronized reset can start low, and then a clear first acts at the
       first rising edge, so a port partner that samples at rising edges sees
       the random start values there. The testbench starts the reset
       synchronizer's two flops at 1, so that ``rst_n`` falling before the
       first clock gives the synchronized reset a falling edge and every
       asynchronous clear acts before that clock, as the level does in
       silicon. Every seed passes on both simulators.
   * - InvalidateDuringEncodeTest
     - An encode of n384_r56_full (n384_r56 with P = S = 0) with E = 9,216,
       and CODE_SEL and CODE_CTRL.INVALIDATE of its code written as soon as
       its information-bit read (ID 2) is seen on the manager port. Output
       write responses take 200 cycles. A second encode of the code is posted
       on another ring after the INVALIDATE, and the code is committed again
       once the first has completed.
     - The first encode completes OK on the old code, with COMBINED,
       ITERATIONS and SYNDROME_WEIGHT 0 in its record, and its output equals
       the model and is a codeword by galois, which a noise-free decode then
       confirms. While it runs CODE_STATUS reads BUSY (0x2) and its
       CODE_VALID bit 0, and after its record CODE_STATUS reads 0. The second
       encode completes BAD_CODE, and the new commit is accepted.
   * - PuncturedLastSlotTest
     - Decodes with E = L on HARQ slot 31 of n96_r12_p17 and n96_r12_p33
       (Z = 16, nb = 6, mb = 3, k0 = 0), whose 17 and 33 punctured symbols
       put whole 16-VN groups in the punctured part: a NEW at ITER 1, a
       COMBINE of a second noisy copy of the same codeword at ITER 10, and a
       NEW of the other code at ITER 1.
     - Records, including ITERATIONS and SYNDROME_WEIGHT, and output bytes
       against the model, and SLOT_VALID at the end. The RAM wrappers'
       address checks must stay silent.
   * - SlotInvalidateAtDispatchTest
     - A COMBINE of n96_r12 (RV 1, E = L, ITER 1) onto valid slot 1, with a
       memory latency of 4 cycles and no backpressure, and SLOT_INVALIDATE
       of slot 1 accepted 3 to 28 cycles after the RING_HEAD write, one
       offset per trial. The COMBINE takes its slot about 20 cycles after
       RING_HEAD. After a trial that leaves the slot invalid, a COMBINE of
       new LLRs makes it valid again.
     - Each trial ends in one of the two legal orders. Either the COMBINE
       acts as NEW and SLOT_VALID then shows the slot valid, or it adds onto
       the slot and the slot reads invalid, and the record and output must
       be those of the order that SLOT_VALID shows. The frames are drawn so
       that the two orders give different records and outputs, and the
       COMBINE after an invalid slot must act as NEW. Each descriptor has
       exactly one record, every offset of the window is hit, and both
       orders occur.

The random tests take their seed from ``KL_SEED`` (default 1), and a run
with another seed writes to ``build/top/<test>_seed<N>``.

Histogram tests
---------------

The tests in ``dv/top/hist_tests.py`` (``dv/top/test_top_hist.py``) compare
every read of the histogram window with the histogram model (``klmodel.hist``).
The model takes its events from the completion records that the job model
predicts. A decode that ends OK adds one to the bin of its ITERATIONS and one
that ends DECODE_FAIL adds one to bin 31, under the descriptor's code. Its kind
is combined when the load added onto a valid HARQ slot and first transmission
when it copied, so a COMBINE behind a NEW that failed counts as a first
transmission. ENABLE, FILTER, HIST_CLEAR and READ_CLEAR then act on the events
as the interface specification describes.

A read that races an event has more than one legal value, so the checker
works with bounds rather than one predicted order. A port log keeps the cycle
of every register access and the cycle in which each record's AWVALID first
rose. An event's record is started after the job's first output AW, not while
the completion ring is disabled, and before its own AWVALID. The event is
counted at most 16 cycles after that AWVALID, or 16 cycles after HIST_BUSY
falls if a clear is running then, and the fall is bounded by the STATUS reads
that the test makes. A window read reaches the counters between its AR
handshake and the earlier of its RVALID and 16 cycles later. For each read,
the checker counts the events that are certainly and possibly counted before
it and after the last clear of its code, and the read plus the earlier
READ_CLEAR reads of that counter must lie between the two. A READ_CLEAR read
must also lie between the events certainly and possibly counted since the
previous clearing read. ENABLE and FILTER are taken from every HIST_CTRL value
that can be in force while the record may be started. Once traffic has
stopped and HIST_BUSY has fallen, the bounds meet, so the closing read of
every bin of every used code must equal the model exactly.

Every run also checks that each window read is answered within 16 cycles,
that HIST_CTRL reads back the last write accepted before the read, that a read
of HIST_CLEAR returns 0, and that HIST_BUSY reads 1 while a pass must still run
(16 cycles per cleared code from the cycle the clear acts, 256 after reset).

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Test
     - Stimulus
     - Checked
   * - HistRegisterTest
     - ID and STATUS as the first accesses after reset, HIST_CTRL written with
       several byte strobes, five short decodes on codes 0 and 15, writes to
       the window, bin 0 read with READ_CLEAR, and HIST_CLEAR with bytes 2
       and 3 only and then byte 1 only.
     - ID 0x4B4C0103, STATUS 0x3 and then 0x1 once HIST_BUSY falls, every
       read of the window and of HIST_CTRL against the model.
   * - HistTrafficTest
     - 24 decodes on n192_r12, n288_r23 and n384_r13 at several Eb/N0 points
       with ITER 2 to 4, NEW and COMBINE, on four rings, plus an encode, a
       BAD_DESC and a READ_ERR job. Bins are read now and then during the
       traffic.
     - Every bin of the three codes at the end, and each read during the
       traffic within its bounds. HistTrafficLongTest (``make test-slow``)
       runs 120 decodes with ITER 0 to 8 the same way.
   * - HistControlTest
     - 16 decodes of n192_r12, NEW and then COMBINE on six slots, while
       HIST_CTRL steps through ENABLE off and the four FILTER values at random
       times, partly with byte strobes.
     - HIST_CTRL read back after each write, and every bin against the
       events that each setting accepts.
   * - HistClearRaceTest
     - 14 decodes on codes 0 and 9 while HIST_CLEAR clears one code, both or
       the upper byte at random times, sometimes twice in a row, with window
       reads of both codes just before, around and after the write.
     - Reads before and after each clear, and the totals.
   * - HistReadClearTest
     - 12 decodes of n192_r12 with READ_CLEAR set, while two readers read the
       code's bins back to back.
     - Each clearing read within its bounds, and the sum of all reads plus a
       final read equal to the events.
   * - HistResetTest
     - Window reads of HIST[0][0..1] and HIST[15][30..31] offered in the first
       cycle after reset and during the reset pass, from the random start
       state (seeds 1, 2 and 4), then four decodes on codes 0 and 15, and a
       second reset with a read of a counter that held events.
     - Every read 0, STATUS 0x3 during the pass and 0x1 after it, and the
       counts between the two resets.
   * - HistBackToBackTest
     - Seven n192_r12 decodes that end after 1, 2 or 3 iterations held
       behind a disabled completion ring and released together, while two
       readers read bins 1 to 3 back to back, first without and then with
       READ_CLEAR.
     - Every read within its bounds while records follow each other a few
       cycles apart.
   * - HistEventQueueTest
     - Eight decodes held behind a disabled completion ring and released right
       after a HIST_CLEAR of all 16 codes, with STATUS and bin 1 read back to
       back.
     - Every event counted once the pass ends, and no record lost.
   * - HistReadErrorTest
     - A NEW whose LLR fetch answers SLVERR, followed by a COMBINE on its slot,
       next to a NEW and COMBINE on a valid slot, once with FILTER 2
       (combined only) and once with FILTER 1 (first only).
     - The COMBINE behind the failed NEW is counted under FILTER 1 and not
       under FILTER 2.

The cover points below are counted at the end of each histogram test, from
its port log and the model's events. The counts are those of one run with
seed 1.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Point
     - Counted when
     - Test (count)
   * - ``hist_codes_3``
     - The closing reads show exact counts in at least three codes.
     - HistTrafficTest (1)
   * - ``hist_iteration_bins_3``
     - The closing reads of a code show at least three OK bins counted.
     - HistTrafficTest (1)
   * - ``hist_fail_bin``
     - The closing read of bin 31 of a code is not 0.
     - HistTrafficTest (3)
   * - ``hist_ctrl_write_event_in_flight``
     - A write that changes ENABLE or FILTER is accepted while an event's
       record may be started.
     - HistControlTest (4)
   * - ``hist_event_filtered_out``
     - An event is certainly not counted although ENABLE is 1, because of
       FILTER.
     - HistReadErrorTest (3), HistControlTest (1)
   * - ``hist_combine_as_first_counted``, ``hist_combine_as_first_filtered``
     - A COMBINE whose slot was not valid is counted under FILTER 1, or not
       counted under FILTER 2.
     - HistReadErrorTest (1 each)
   * - ``hist_clear_event_in_flight``
     - A HIST_CLEAR is accepted while an event of a cleared code may be
       started or not yet counted.
     - HistClearRaceTest (6)
   * - ``hist_clear_during_clear``
     - A HIST_CLEAR is accepted before the pass of an earlier one can have
       ended.
     - HistClearRaceTest (6)
   * - ``hist_clear_byte1``
     - A HIST_CLEAR that writes byte 1 and not byte 0 clears a code with
       events.
     - HistRegisterTest (1), HistClearRaceTest (2)
   * - ``hist_read_after_clear``
     - A read of a cleared code is accepted at most 16 cycles after the
       HIST_CLEAR.
     - HistClearRaceTest (16)
   * - ``hist_read_event_race``, ``hist_read_clear_race``
     - A read without or with READ_CLEAR may reach a counter before or after
       one of its events.
     - HistBackToBackTest (8 each), HistReadClearTest (6 with READ_CLEAR)
   * - ``hist_read_first_access_after_reset``
     - A window read is the first access accepted after reset, at most four
       cycles after ``rst_n`` rose.
     - HistResetTest (2)
   * - ``hist_reset_pass_first_word``, ``hist_reset_pass_last_word``
     - HIST[0][0..1] or HIST[15][30..31] is read less than 256 cycles after
       reset.
     - HistResetTest (9 and 8)
   * - ``hist_back_to_back_counter``, ``hist_back_to_back_word``
     - Two records at most 8 cycles apart carry events on one counter, or on
       the two counters of one RAM word, with a read of that word close by.
     - HistBackToBackTest (3 and 4)
   * - ``hist_backlog_during_clear``
     - At least four records of a released backlog are started while a
       HIST_CLEAR pass must still run.
     - HistEventQueueTest (1)
   * - ``hist_window_write_ignored``
     - Writes to the window are followed by reads that match the model.
     - HistRegisterTest (1)
   * - ``hist_bin0_read_clear``
     - Bin 0 is read with READ_CLEAR.
     - HistRegisterTest (1)

The histogram tests leave the following to other benches or do not see it at
the ports:

* Saturation at 2^32 - 1 is tested in the unit testbench of the histogram
  unit, with a small counter width.
* Whether the event queue was full is not visible at the ports. The backlog
  test shows that records released during a clear are all counted, not how
  deep the queue got.
* The bounds leave a window of several cycles around each event, so a race
  point says that a read or write fell into that window, not that it met the
  event in the same cycle.
* A record's start is bounded from below by its job's first output AW. An
  RTL that counted an event before that AW would not be caught by a race
  read.

Column weight 3 tests
---------------------

The tests in ``dv/top/w3_tests.py`` (``dv/top/test_top_w3.py``) run the test
codes of column weight 3 through the same testbench as the other top-level
tests, with random backpressure and a random start state, and compare every
record and output buffer with the job model. The codes are w3_n192_r12 (every
information column of weight 3), w3_n384_r13 (punctured and shortened),
w3_mixed_rw12 (weights 2 and 3 mixed, rows of weight 12, 56 entries), w3_c1
(Z = 16, rows 0 and 5 meet only in a parity column) and w3_z64. Where a frame
must end in a given way, such as converging at iteration 2 or 3 or failing at
its limit, the test draws frames from the channel until the model decodes one
that way.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Test
     - Stimulus
     - Checked
   * - Weight3DecodeSweepTest (``make test-slow``)
     - Two frames of each of the five codes, one at a point where some frames
       fail and one where nearly all converge, on four rings, with random RV
       and ITER (2 or 3). Every other frame has a random E of half to twice
       the buffer. Then two frames with erasures in punctured and shortened
       columns of weight 3: half the buffer of w3_n384_r13 sent noise-free,
       and w3_z64 with every LLR at 0, which ties all 64 symbols.
     - Output bits, ITERATIONS and SYNDROME_WEIGHT equal to the model, and at
       least one frame needs a second iteration. The model recovers the
       half-sent frame.
   * - Weight3EncodeTest
     - Two encodes of each code, one with E past the buffer and one with E
       shorter, then a decode of each full-length output as noise-free LLRs.
     - Rate-matched bits equal to the model, the codeword behind them has
       H c = 0 by galois, and every decode is OK after one iteration.
   * - Weight3InterleaveTest
     - Four back-to-back frames on one ring, alternating n192_r12 and
       w3_n192_r12, so that the two decoder slots hold one of each. Then
       w3_mixed_rw12 (row weight 12) followed by each code with a row of
       weight 3 (n384_r13 and w3_n384_r13).
     - Every frame equal to the model, and ``row_weight_12_then_3`` is
       counted once for each pair.
   * - Weight3SyndromeGuardTest
     - w3_c1 alone, one frame in the block at a time: a noise-free frame, a
       frame that converges at iteration 2 and one that fails at an ITER
       of 2. Then two w3_c1 frames of 2 or more iterations, each beside a
       weight-2 frame (n192_r12 with Z = 32, n384_r56 with Z = 16).
     - Every frame equal to the model. The design asserts that no decision
       write meets the slot's syndrome reads, and a failed assertion fails
       the run.
   * - Weight3HarqAbortTest (``make test-slow``)
     - NEW and two COMBINEs of one w3_n192_r12 codeword on one slot, the last
       with half the buffer. An abort 1,500 cycles after the LLRs of a
       30-iteration w3_c1 frame arrived, beside an n192_r12 frame, and then a
       COMBINE onto its slot. A failing 6-iteration frame beside three that
       converge at iteration 2 or 3, which stop in the middle of its
       iterations.
     - Records and outputs equal to the model (ABORTED with COMBINED = 1 for
       the aborted frame, whose LLRs the COMBINE adds to), and SLOT_VALID
       equal to the model's at the end.
   * - Weight3RegisterTest
     - ID, reset values and a read-back of every register of release 1.0 at
       its release 1.0 address, and of a few undefined addresses. CODE_COUNT
       per code, with byte strobes and while the code is valid. Entries 0 to
       71 of two codes, byte strobes on entries 48 to 71, and the entries of
       a valid w3_mixed_rw12. Commits of codes one edit away from good ones:
       an information column of weight 0, 1 and 4, a parity column of weight
       3, a weight-3 column with two entries in one block row, and a
       CODE_COUNT of 73 and 127. Then codes that break two rules at once (a
       CODE_COUNT of 72 over columns of weight 4, a column of weight 4 with
       two entries in one row, in a row of weight 13, or beside a parity
       column of weight 3), w3_c1 with entries 47 and 48 swapped or a
       coefficient of 0 in its last entry, w3_n192_r12 with a CODE_COUNT of
       0, and n192_r12 with a CODE_COUNT of 12. Last, a second reset, and a
       read of entry 48 and a write of entry 71 of code 6, which held 72
       entries, in the first cycles after it, while the code table is
       cleared.
     - ID reads 0x4B4C0103, the release 1.0 registers behave as the job
       model's register map, and each refused code reads the reason that the
       model gives, the lower one where two rules are broken. n192_r12 is
       accepted. The gaps at 0x1C0 and 0x360 read 0 and hold nothing. After
       the second reset the write is kept and every other entry of code 6
       reads 0.
   * - Weight3CodeRewriteTest
     - w3_n192_r12 is invalidated while a job that fails at ITER 3 decodes
       on it, 600 cycles after its LLRs arrived, and its CODE_DIM,
       CODE_COUNT and entries 0, 14 and 60 are written. A descriptor on the
       code follows. Once the job has completed, n192_r12 is committed into
       the same entry with a CODE_COUNT of 0 and decodes one frame.
     - CODE_STATUS reads BUSY and not VALID and the writes are ignored while
       the job runs. The job ends as the model gives for the old code, the
       later descriptor gets BAD_CODE, and BUSY then clears. Entries 12 to
       14 keep the old code's values, n192_r12 is accepted, and its frame
       equals the model.
   * - Weight3InvalidateDuringLoadTest
     - As Weight3CodeRewriteTest up to the completion of the job, but with
       a job that fails at ITER 1 and the INVALIDATE written as soon as its
       LLRs have arrived, while they are copied into its HARQ slot.
     - As Weight3CodeRewriteTest, and no design assertion fails.
   * - Weight3AcceptanceTest (``make test-slow``)
     - 100 frames alternating w3_n192_r12 and w3_c1 at four Eb/N0 points
       each, on four rings, with random RV and E, run in five shards (see
       below).
     - Every frame equal to the model.
   * - Weight3ThroughputTest (``make test-slow``)
     - 24 back-to-back frames of w3_n192_r12, and of w3_c1, that run 6
       iterations, with a 200-cycle read latency and no backpressure.
     - Cycles per frame from the completion at a quarter of the stream to
       the one at three quarters, printed. No target is given for codes of
       column weight 3.

The release 1.0 RegisterTest also commits every code file, so the new
refused codes in ``dv/tests/cases/codes`` (bad_column_weight_0 and the
others) are checked there.

The acceptance runs take too long for one simulation, so ``make test-slow``
splits each into shards that run side by side as separate pytest items
(``test_acceptance_200_frames[0]`` to ``[8]``,
``test_w3_acceptance_100_frames[0]`` to ``[4]`` and
``test_tems_acceptance_100_frames[0]`` to ``[10]``). Shard s of n posts
frames s, s + n, s + 2n and so on. Each shard still draws all the frames in
order and posts only its own, so a frame gets the same LLRs, RV, E, slot,
addresses and tag as in a run of all of them (the test's default when
``KL_ACCEPTANCE_FRAMES`` is not set), and the same comparison with the model.
The shard counts share no factor with the number of codes or the four
rings, so each shard mixes every code, ring and Eb/N0 point. The log lists
each posted frame with a CRC of its LLRs, which allows a shard to be compared
with a full run, and ends with the model's count of OK and DECODE_FAIL
frames. ``test_acceptance_shards_cover_every_frame``,
``test_w3_acceptance_shards_cover_every_frame`` and
``test_tems_acceptance_shards_cover_every_frame`` (in ``make test``) check
that the shards take each frame exactly once, and the test itself fails if
its frame count differs from the one the shards were cut from.

Code table locks
----------------

CodeTableLockTest (``dv/top/code_table_tests.py``) checks the code table's
locks, REASON 10 and the reuse of an entry. Each check of a write or commit
made while a commit or job runs first proves, from CODE_STATUS or the
completion ring, that it was still running. Expected values come from the job
model's register map and code table, except for the refusal during another
code's commit, which the model cannot see because its commits take no time,
so the test takes REASON 10 from the specification's text.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Step
     - Stimulus
     - Checked
   * - Locked while in use
     - An n192_r12 decode runs all 30 iterations. Its code is invalidated
       while it decodes, then CODE_DIM is written and COMMIT, and a
       descriptor on the code is posted. After the job, COMMIT again.
     - CODE_STATUS reads BUSY with REASON 10 and CODE_DIM keeps its value.
       The descriptor completes BAD_CODE and the job as the model gives.
       BUSY then clears and the new COMMIT makes the code valid.
   * - CODE_COUNT on reuse
     - An entry that held w3_c1 (CODE_COUNT 66) is invalidated and gets
       n384_r56 without a CODE_COUNT write, then CODE_COUNT 0.
     - The first commit is refused with ORDER and CODE_COUNT reads 66. The
       second is accepted and a frame decodes as the model gives.
   * - Writes during a commit
     - While w3_c1's own commit runs, a zero coefficient to CODE_ENTRY[65]
       and a new CODE_DIM.
     - The commit ends valid and both registers read their old values.
   * - REASON 10
     - COMMIT on a valid code, and COMMIT of an illegal code (Z = 40) while
       w3_c1's commit runs, then again after it.
     - REASON 10 with the valid code still valid and decoding, REASON 10 for
       the illegal code during the other commit, and REASON 1 after it.

Not covered
-----------

* The invariant on messages is not observed at the ports. It rests on the
  design's assertions and on the unit testbenches.
* ``row_weight_12_then_3`` is counted in fetch order. Which frames share the
  decoder at a time is not visible at the ports.
* ``ringN_preempts_lower`` cannot tell a lower ring that waits for a held slot
  from one that is eligible, so a count in other tests does not by itself
  show priority. Only QueueCornerTest checks the read order.
* ``cpl_ring_full`` shows that the ring became full. CompletionFullTest shows
  that completions were ready while it was.
* The race tests aim at the cycles seen at the ports. Where an internal
  pipeline sits between a port and the state it races with, the sweep of a
  few cycles either side covers the internal cycle, but which trial hit it is
  not visible.
* A reset of the block alone with AXI bursts outstanding is outside the
  specification, which requires the AXI peers to be reset with the block. It
  is tested with the memory reset too (ResetTest) and, with the memory
  running on, only after the rings were disabled and IDLE read 1
  (QuiesceResetTest).
* The mixed traffic tests keep each HARQ slot on one ring, so the order of
  jobs on a slot is the ring order. Two rings on one slot are tested only in
  HarqTest.

Trellis-EMS tests
-----------------

The tests in ``dv/top/tems_tests.py`` (``dv/top/test_top_tems.py``) run the
T-EMS test codes (``t_*.json``) through the same testbench as the other
top-level tests, with random backpressure and a random start state, and
compare every record and output buffer with the job model. The model decodes a
code committed with KIND 1 by the algorithm of the design document, section
"Trellis-EMS check node", and takes the offset of each decode from the code's
CODE_CNP or from CNP_OFFSET. The codes are t_n384_r56_w3 (rows of weight 17),
t_n384_rw22 (rows of 22, 22, 12 and 12), t_n192_r12 (n192_r12 committed as a
T-EMS code) and the T-EMS codes with punctured and shortened symbols, with a
row of weight 3 and at Z = 64, which the tests pick from the code files by
those properties. Where a frame must end in a given way, the test draws frames
from the channel until the model decodes one that way.

The testbench writes CODE_CNP whenever it programs a code, 0 for an EMS code
without an offset, because a table entry keeps the value of the code it held
before. The release 1.0 RegisterTest, which commits every code file, therefore
checks the refused T-EMS codes in ``dv/tests/cases/codes`` too.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Test
     - Stimulus
     - Checked
   * - TemsRegisterTest
     - ID, then reset values and a read-back of every register of release
       1.0, CODE_COUNT, CODE_CNP, entries 47, 48 and 71 and a few undefined
       addresses. CODE_CNP of three entries with its reserved bits set, and
       with byte strobes. t_n192_r12 committed, then CODE_CNP written and
       COMMIT again. CODE_CNP written as 0 during the commit of
       t_n384_r56_w3, then INVALIDATE. Commits of t_n384_r56_w3 and
       t_n384_rw22 with KIND 0, of rows of 13 and 16 and of 2 with either
       kind, of a row of 23 (an extra parity entry) with either kind, and of
       a row of 17 with a coefficient of 0 and KIND 0.
     - ID reads 0x4B4C0103 and the other registers behave as the job model's
       register map. CODE_CNP reads 0 after reset and keeps 0x00FF0101 of a
       write. It ignores writes while its code is valid or its commit runs,
       and keeps its value through INVALIDATE. COMMIT of a valid code gives
       REASON 10. Each refusal reads the reason that the model gives, which
       must be the one the case was built for: CHECK_NODE for a row above 12
       with KIND 0, ROW_WEIGHT for a row of 2, PARITY for the row of 23 and
       ENTRY before CHECK_NODE.
   * - TemsDecodeSweepTest
     - A frame of each T-EMS code on four rings, at the second and fourth of
       its Eb/N0 points in turn (one where some frames fail and one where
       nearly all converge), with random RV and ITER (2 or 3). Every other
       frame has a random E of half to twice the buffer. Then half the buffer
       of the punctured code sent noise-free, and the Z = 64 code with every
       LLR at 0.
     - Output bits, ITERATIONS and SYNDROME_WEIGHT equal to the model, and at
       least one frame needs a second iteration.
   * - TemsEncodeTest (``make test-slow``)
     - An encode of each T-EMS code with E past the buffer, and one with E
       shorter for every other code, then a decode of each full-length output
       as noise-free LLRs.
     - Rate-matched bits equal to the model, the codeword behind them has
       H c = 0 by galois, and every decode is OK after one iteration.
   * - TemsInterleaveTest
     - n192_r12 (EMS), t_n384_r56_w3 and n192_r12 on one ring, so that the
       decoder takes a T-EMS frame beside an EMS one and then an EMS frame
       beside a T-EMS one. Then t_n384_rw22, the T-EMS code with a row of 3,
       t_n384_rw22 and n384_r13 back to back.
     - Every frame equal to the model, and ``row_weight_22_then_3`` counted
       twice. The cycles of the mixed stream are logged.
   * - TemsHarqAbortTest (``make test-slow``)
     - NEW and two COMBINEs of one t_n192_r12 codeword on one slot, the last
       with half the buffer. An abort 1,500 cycles after the LLRs of a
       30-iteration t_n384_r56_w3 frame arrived, beside an n192_r12 frame,
       and then a COMBINE onto its slot. A t_n192_r12 frame that fails at 6
       iterations beside three that converge at iteration 2 or 3.
     - Records and outputs equal to the model (ABORTED with COMBINED = 1 for
       the aborted frame), and SLOT_VALID equal to the model's at the end.
   * - TemsOffsetTest
     - CNP_OFFSET set to 5, and four codes: n192_r12 with OFFSET 1,
       t_n192_r12 with OFFSET 6, and both without OFFSET_EN. A frame of
       each on two rings, with ITER 6, each drawn so that the model decodes
       it differently with either of the other two offsets, and converging
       where such a frame turns up within 12 tries.
     - Every frame equal to the model with its own code's offset.
   * - TemsResetTest (``make test-slow``)
     - Three 4-iteration t_n384_r56_w3 frames and an n192_r12 frame, and a
       reset 500 to 2,000 cycles after the first frame's LLRs arrived, with
       the memory reset too. A CODE_CNP write is offered in the first cycle
       after reset. Then the codes are programmed again and three frames
       decode.
     - The write is answered OKAY and read back, every other register reads
       its reset value, and the frames after the reset equal the model.
   * - TemsAcceptanceTest (``make test-slow``)
     - 100 frames of t_n384_r56_w3, t_n384_rw22 and the punctured T-EMS code
       at four Eb/N0 points each, on four rings, with random RV and E, run
       in 11 shards, as the weight-3 acceptance run.
     - Every frame equal to the model.
   * - TemsThroughputTest (``make test-slow``)
     - 24 back-to-back frames that run 6 iterations, with a 200-cycle read
       latency and no backpressure, of t_n384_r56_w3, of t_n384_rw22, of
       t_n192_r12, and of n192_r12 and t_n384_r56_w3 in turn, each stream
       its own pytest item.
     - Cycles per frame from the completion at a quarter of the stream to
       the one at three quarters, printed. No target is given for T-EMS codes
       or mixed streams.

The cover points below are counted in every top-level run. The first five are
counted from what the testbench sends and sees and from the model's view of each
matched frame, and the two slot points from a registered event inside the
decoder's frame side, like the ``w3_`` points. The counts are those of one run
of the named test on the simulator with seed 1.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Point
     - Counted when
     - Test (count)
   * - ``refuse_check_node``
     - CODE_STATUS.REASON reads CHECK_NODE after a commit.
     - TemsRegisterTest (4)
   * - ``tems_row_above_12``
     - A decoded frame of a T-EMS code with a row above 12 matched the model.
     - TemsDecodeSweepTest (4)
   * - ``tems_output_from_r``
     - A decoded frame of a T-EMS code matched the model, and in the first
       layer of its first iteration the model priced at least one output
       entry from R. That layer meets only uniform messages, so the check
       does not depend on the offset.
     - TemsDecodeSweepTest (8)
   * - ``code_offset_in_use``
     - A decoded frame of a code with OFFSET_EN set matched the model.
     - TemsOffsetTest (2)
   * - ``row_weight_22_then_3``
     - The block starts the LLR fetch of a job whose code has row weight 3
       right after one whose code has row weight 22.
     - TemsInterleaveTest (2)
   * - ``tems_slot0_beside_ems``, ``tems_slot1_beside_ems``
     - Decoder slot 0, or slot 1, decodes a T-EMS frame while the other slot
       decodes an EMS frame.
     - TemsInterleaveTest

The T-EMS tests leave the following to other benches or do not see it at the
ports:

* Rows of weight 23 and 24 cannot occur in a legal code and are driven only
  in the check node's own testbench.
* Which frames share the decoder is not visible at the ports, so the slot
  points rest on the decoder's own event and are not counted on a netlist.
* ``tems_output_from_r`` looks at the first layer of the first iteration
  only. Later layers use R too, but whether a frame hit them there is not
  counted.

Symbol-cost tests
-----------------

The tests in ``dv/top/qam_tests.py`` (``dv/top/test_top_qam.py``) post decode
jobs with OP = 2, whose input is 64 cost bytes per received 64-QAM symbol,
through the same testbench as the other top-level tests. The job model
predicts each of them from the input bytes by the rules of the interface
specification, section "Symbol costs" (``klmodel.ratematch.rx_costs`` and
``klmodel.decoder.decode_costs``). The costs come from the model's 64-QAM
channel (``klmodel.qam``): the sent bits of a redundancy version are grouped
six at a time into Gray labels, sent over AWGN at a given Es/N0 and turned
into quantized costs with the best label at 0. Where a frame must end in a
given way, the test draws frames until the model decodes one that way, as the
other tests do. Every input buffer starts at an address that is not a multiple
of 16.

Es/N0 points are chosen per code from a model scan at 10 iterations, from
the first frames that converge to nearly none failing. The waterfall of these
short codes is about a dB wide, so the points are half a dB apart.

=================  ==========================
Code               Es/N0 points (dB)
=================  ==========================
n192_r12           10.5, 11.0, 11.5, 12.5
t_n192_r12         10.5, 11.0, 11.5, 12.5
w3_n192_r12        11.5, 12.0, 12.5, 13.5
n384_r13           7.5, 8.0, 8.5, 9.5
n384_r56           17.0, 17.5, 18.0, 19.0
t_n384_r56_w3      17.0, 17.5, 18.0, 19.0
t_n384_r56_ps      17.5, 18.0, 18.5, 19.5
=================  ==========================

Some frames use "hot" costs, which are the channel's costs times 4 and
saturated at 255, so that most wrong labels sit near 255 and a repeated
symbol saturates its sums.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Test
     - Stimulus
     - Checked
   * - QamDecodeTest
     - ID, then CODE_ALIGN of n192_r12, w3_n192_r12, t_n192_r12, n384_r13
       and n288_r23 (RV 0 aligned, RVs 1 to 3 not), and of an entry before
       its commit (after a write of 0xF), after it and after INVALIDATE. Two cost frames of each of
       n192_r12, w3_n192_r12 and t_n192_r12 at ITER 3, one at the second
       Es/N0 point with E below the buffer and one at the fourth with E equal
       to it, a hot n384_r13 frame with E of twice the buffer plus 7 and an
       n192_r12 frame of E = 1,030, over four rings. Then a bit-LLR NEW on
       slot 17, a cost job naming slot 17 and a COMBINE on slot 17 on one
       ring. Then the refused descriptors below among a good cost job, an
       encode of n384_r13 and of t_n192_r12 and a cost decode of each
       output's labels with noise-free costs (0 for the sent label, 255 for
       the others), and last the histogram check below.
     - Every record and output equal to the model, and at least one frame
       needs a second iteration. ID reads 0x4B4C0104. CODE_ALIGN has a bit
       set for exactly the RVs whose k0 is a multiple of 6, and reads 0
       before the commit and after INVALIDATE. The COMBINE adds
       onto the NEW as the model gives without the cost job, and SLOT_VALID
       equals the model's. No refused descriptor has any of its input read.
       Every round trip is OK after one iteration with the encoded
       information as output.
   * - QamErrorTest
     - A cost load of three times the buffer, held by a slow region, reset
       in mid-fetch with the memory reset too, and a CODE_STATUS read
       offered in the first cycle after reset, then two cost frames and a
       bit frame. Then SLVERR on a byte in the middle of a cost fetch with a
       cost job behind it. An abort 200 cycles after a cost fetch started,
       while a slow region holds its end. An abort 1,500 cycles after the
       input of a 30-iteration cost frame arrived, beside a w3_n192_r12
       frame. INVALIDATE of a code 300 cycles after a 3-iteration cost job's
       input arrived, and a cost descriptor on it. Last, bit and cost frames
       of n192_r12 and w3_n192_r12 in turn on one ring at a 200-cycle read
       latency with no backpressure.
     - The read answers 0 and the frames after the reset equal the model.
       READ_ERR with COMBINED = 0, and the job behind it decodes. ABORTED
       with COMBINED = 0 for both aborts, and the frame beside decodes.
       CODE_STATUS reads BUSY after the INVALIDATE, the later descriptor gets
       BAD_CODE and BUSY clears once the job has left. Every record equal to
       the model.
   * - QamDecodeSweepTest (``make test-slow``)
     - Four cost frames of each of n192_r12, w3_n192_r12, t_n192_r12,
       t_n384_r56_ps, n384_r13 and n384_r56, one at each Es/N0 point, on four
       rings with random RV and ITER (0, 3 or 6). A third of them have E of
       half to all of the buffer, a third E of one to three buffers, and
       every fifth is hot. Then half the buffer of n384_r13 noise-free and 40
       all-zero symbols of n384_r56.
     - Every frame equal to the model, with both OK and DECODE_FAIL among
       them.
   * - QamLongJobTest (``make test-slow``)
     - Cost jobs of E = 1,023 on n192_r12, 1,024 on t_n384_r56_w3 and 1,536
       on n192_r12, which read 65,472, 65,536 and 98,304 bytes and wrap the
       buffer several times, 6 dB below each code's first point.
     - Every record and output equal to the model.
   * - QamInterleaveTest (``make test-slow``)
     - At a 200-cycle read latency with no backpressure, four n192_r12
       frames of 4 iterations on one ring, cost, bit, cost, bit, then bit,
       cost, bit, cost. Then nine frames alternating cost and bit over
       n192_r12, w3_n192_r12 and t_n192_r12, with 3 to 5 iterations.
     - Every frame equal to the model. The cycles of the stream are logged.
   * - QamEncodeTest (``make test-slow``)
     - The round trip of QamDecodeTest on every accepted test code with an
       aligned RV.
     - As in QamDecodeTest.
   * - QamAcceptanceTest (``make test-slow``)
     - 100 cost frames of n192_r12, n384_r13, w3_n192_r12 and t_n384_r56_w3
       at four Es/N0 points each, on four rings, with random RV and an E of
       half to twice the buffer, at the default ITER of 10, run in seven
       shards as the other acceptance runs
       (``test_qam_acceptance_100_frames[0]`` to ``[6]``).
     - Every frame's output bits, ITERATIONS and SYNDROME_WEIGHT equal to the
       model's. ``test_qam_acceptance_shards_cover_every_frame`` (in ``make
       test``) checks that the shards take each frame exactly once.
   * - QamThroughputTest (``make test-slow``)
     - 24 back-to-back n192_r12 cost frames on one ring that run 6
       iterations and fail, with a 200-cycle read latency and no
       backpressure.
     - Cycles per frame from the completion at a quarter of the stream to
       the one at three quarters, at most 3,600.

The refused descriptors of QamDecodeTest are OP 3, OP 2 with COMBINE 1, with
E = 0, with E = 1,537 and with ITER 31, OP 2 on RV 1 of n288_r23 (k0 = 401),
the same on an invalid code entry, and E = 1,537 on an invalid entry. The
model gives BAD_DESC for all but the unaligned RV on the invalid entry, which
is BAD_CODE.

The histogram check of QamDecodeTest programs n192_r12 into a spare entry,
clears its counters and sets HIST_CTRL to ENABLE with FILTER 1 (first
transmissions). A cost decode on the entry must then add 1 to the bin of its
outcome. With FILTER 2 (combined decodes) a second cost decode must leave
every bin of the entry as it was.

The cover points below are counted in every top-level run. They come from
what the testbench sends and sees at the ports and from the model's view of
each matched job, except the last five, which the tests count when their own
check of that case has passed.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Point
     - Counted when
     - Test
   * - ``cost_frame_ems``, ``cost_frame_weight3``, ``cost_frame_tems``
     - A cost decode (OK or DECODE_FAIL) matched the model on an EMS code of
       column weight 2, on a code with a weight-3 information column, or on
       a T-EMS code.
     - QamDecodeTest
   * - ``cost_unsent_all_zero``
     - A matched cost decode has a symbol, other than a shortened one, on
       which no received symbol landed, so its 64 costs are all 0.
     - QamDecodeTest
   * - ``cost_punctured_shortened``
     - A matched cost decode of a code with P > 0 and S > 0.
     - QamDecodeTest
   * - ``cost_repeat_saturates``
     - A matched cost decode has a label whose sum over the repeats of its
       symbol is above 255 before the clamp.
     - QamDecodeTest
   * - ``cost_fetch_over_64k``
     - A matched cost decode read 65,536 bytes or more.
     - QamDecodeTest
   * - ``cost_input_unaligned``
     - A matched cost decode whose IN_ADDR is not a multiple of 16.
     - QamDecodeTest
   * - ``cost_refused_unaligned_rv``
     - A cost descriptor on a valid code got BAD_DESC, and k0 of its RV is
       not a multiple of 6.
     - QamDecodeTest
   * - ``cost_job_on_held_slot``
     - A cost descriptor is read while a bit-LLR job on the slot it names is
       in the block.
     - QamDecodeTest
   * - ``cost_load_beside_bit_decode``, ``bit_load_beside_cost_decode``
     - The fetch of a job of one kind starts while a job of the other kind
       has all its input and has not started its output.
     - QamErrorTest
   * - ``cost_fetch_slverr_mid``
     - A cost fetch gets SLVERR on a beat after its first good beat and
       before its last.
     - QamErrorTest
   * - ``abort_cost_fetch``, ``abort_cost_decoding``
     - ABORT names a cost job whose fetch has started and not ended, or one
       whose input has all arrived and whose output has not started.
     - QamErrorTest
   * - ``code_aligned_partial``
     - CODE_ALIGN of a valid code reads some bits set and some clear, as
       the test expected.
     - QamDecodeTest
   * - ``cost_invalidate_in_use``
     - CODE_STATUS reads BUSY after INVALIDATE of a code that a cost job
       uses.
     - QamErrorTest
   * - ``cost_reset_mid_load``
     - Reset is asserted while a cost fetch is held open.
     - QamErrorTest
   * - ``cost_round_trip``
     - A noise-free cost decode of encoded labels was OK after one iteration
       with the encoded information.
     - QamDecodeTest
   * - ``cost_hist_first_counted``, ``cost_hist_filtered_out``
     - A cost decode was counted under FILTER 1, or left every bin as it was
       under FILTER 2.
     - QamDecodeTest

The symbol-cost tests leave the following to other benches or do not see it
at the ports:

* Which decoder slot or LLR context a job takes is not visible, so the
  overlap of loads with both decoder slots is shown only by the two
  ``_beside_`` points and by the records.
* That a cost job waits for no slot is seen only through the order of the
  records and SLOT_VALID, not through its timing.
* A reset in mid-load is followed by fresh jobs only, so state that the
  interrupted load left is checked through their results.
