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
it sees at the ports and in memory. A point about the contents of a decoded
frame or a HARQ slot counts only when the job's record and output matched the
model. The counts are
printed at the end of the run and written to ``cover.json`` in the run's build
folder (``build/top/<test>/<simulator>/cover.json``). The merged report lists
every point with its total and the runs that hit it, and exits non-zero if a
point was not hit or no run was found::

   python3 dv/top/cover_report.py build/top

The test named for each point is a short one that ``make test`` and
``make coverage`` both run. The counts are those of one run of that test on
the simulator with seed 1. Other tests hit many of the points too, and the
merged report shows them.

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
       each of the ten reasons (``refuse_dimensions`` to ``refuse_busy``).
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
     - AbortPhaseTest, RaceCornerTest
   * - SLOT_INVALIDATE while a job holds the slot waits for its release
     - RaceCornerTest
   * - 200 frames across four codes equal to the model
     - AcceptanceTest (``make test-slow``)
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
   * - AbortRaceTest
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
   * - RingHeadRaceTest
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
   * - QuiesceResetTest
     - Decode and encode jobs on two rings with a 1,500-cycle fetch. Every
       ring is disabled and STATUS polled until IDLE, and then only the block
       is reset while the memory model runs on. A register read is offered in
       the first cycle after reset. The descriptors not yet read are posted
       again.
     - IDLE never reads 1 with a burst outstanding, every descriptor read
       before IDLE has its record, and after the reset no stale beat arrives
       and every job completes.
   * - CompletionFullTest
     - A 4-entry completion ring that software does not drain, with write
       responses held 60 cycles, against twelve jobs of every kind. Entries
       are freed one at a time with the CPL_TAIL write swept across the
       response of the record just let through, then three at once.
     - No record write is issued while three entries are in use, counting
       writes whose response is outstanding. The records already in the ring
       stay unchanged while completions wait, and nothing is dropped.
   * - MixedTrafficTest (36 descriptors), MixedTrafficLongTest (300, slow)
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
   * - HarqCodeChangeTest
     - A COMBINE of n384_r56 onto a slot whose NEW used n288_r23, with E
       equal to and shorter than the buffer, then NEW and COMBINE of one
       code with E shorter than the buffer.
     - Records and outputs against the model, which takes the slot
       positions that no NEW has written as 0.
   * - FlushThenDescErrorTest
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
       the random start values there.

The random tests take their seed from ``KL_SEED`` (default 1), and a run
with another seed writes to ``build/top/<test>_seed<N>``.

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
