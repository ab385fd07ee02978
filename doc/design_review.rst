Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it and who worked concrete cases through it. A second reading of the plan
against the requirements added DR-14 to DR-18. Each row gives the failing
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
     - kl_cnp ``weight12_then_weight3``, top-level ``RowWeightTest``. A
       weight-12 row still takes 208 cycles of the output port instead of 192
       (``weight12_every_192``, a known issue)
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
