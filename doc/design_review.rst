Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below came with a failing case that
was worked through the plan step by step. The plan was fixed, and the table
names the test or run that covers each fix. A second round of cases, found
later by reading the plan and the requirements, is in the second table.

Every covering case named here exists and passes on the committed RTL in
``make test``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 28 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - One queue head fed both the loader and the ingress. The first blocks of
       slot S arrive while S-1 is still at the head, so they were framed with
       the wrong N, plane, G and modulations. Waiting for the head instead
       stalled every slot switch by about 27,000 cycles.
     - critical
     - Three queue cursors (loader, ingress, retire). A block copies the
       ingress entry, with its plane, G buffer and slot tag, into its context.
     - Top-level case ``slot_switch``: back-to-back slots that change N,
       modulations, mask and passes while the previous slot's last blocks
       iterate.
   * - 2
     - The paired schedule A1 B1 A2 B2 cannot pair blocks that arrive 4,500
       cycles apart, and strict X/Y turns with in-order final passes deadlock
       when a 4-pass slot is followed by a 1-pass slot.
     - critical
     - The solver issues the oldest pass that may run, final passes in block
       order. Steady order p1(k) p3(k-1) p2(k) p4(k-1), round trip at most
       2,452 cycles.
     - Top-level cases ``throughput`` (full load, latency) and
       ``slot_switch`` (4 to 1 and 4 to 2 on back-to-back slots) with the
       cycle watchdog.
   * - 3
     - Two iteration slots had to hold a block until its final pass was
       demapped, so a new block overwrote a context whose final pass was
       still in the IDFT and demapper.
     - critical
     - Block state is split. The solver side is freed when the final pass
       leaves the solver. A ring of four contexts, whose handle travels with
       each pass, and three sbar buffers hold the demapper side.
     - Top-level case ``throughput`` with modulation changes across slot
       switches, every block's LLRs checked against the model.
   * - 4
     - Pass 1 of a block that reuses an iteration slot read the previous
       block's sbar and rho.
     - serious
     - Pass 1 forces sbar = 0 and rho = 0 whatever the buffers hold.
     - Model tests of pass 1 against MMSE with stale sbar and rho, and the
       top-level cases ``throughput`` and ``slot_switch``, in which every
       iteration slot is reused by later blocks and all LLRs match the
       model.
   * - 5
     - Three z buffers left 160 to 620 cycles of margin when a block's beats
       are spread over the block period.
     - serious
     - Four z buffers.
     - Top-level case ``throughput`` with the antenna source spreading each
       block evenly over 4,500 cycles. No input backpressure.
   * - 6
     - With two G buffers, back-to-back slots needed at least six blocks.
       Shorter slots stalled the input.
     - serious
     - Three G buffers. Minimum four blocks per slot at N = 256.
     - Top-level case ``throughput``, which includes four-block slots.
   * - 7
     - The one-port rule undercounted accesses. The LLR FIFO needs two writes
       and one read per cycle at 256-QAM and sbar two reads and two writes.
     - serious
     - LLR FIFO of four-beat words behind a write staging register. sbar in
       two banks of four-sample words.
     - Top-level case ``throughput`` (all users 256-QAM, always-ready sink)
       with the assertion that the transforms never stall on the LLR FIFO.
   * - 8
     - A lost antenna TLAST merged two blocks and shifted every later block
       into the wrong slot. A dropped radio-unit beat made the lockstep pop
       read a header as payload.
     - critical
     - Slot tag and block index in TUSER. The ingress realigns by tag and
       emits the skipped blocks as erased. Radio-unit frames are length
       checked and resynchronized at TLAST.
     - Top-level cases ``err_ant_tlast`` (lost and early TLAST, extra
       beats) and ``err_ant_tags``, and the distributed cases
       ``dist_drop_z`` and ``dist_drop_g``.
   * - 9
     - The first APB access after reset met registers still held by the
       reset synchronizer, so the write was lost.
     - serious
     - PREADY and every TREADY are driven from the synchronized reset. An
       access that starts in the first cycle after release is extended.
     - Top-level reset test: reset in mid-traffic, then an APB write and a
       stream beat in the first cycle after ``rst_n`` rises.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 28 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A radio unit that stops inside a frame, after its header, was never
       late and never gave a length error, so the combiner waited for ever.
     - critical
     - The late limit also applies to payload progress up to TLAST. On expiry
       the block (or for G the slot) is erased, the others' remainders are
       discarded and the stalled stream is discarded through its next TLAST.
     - Distributed case ``dist_stall``: units stop inside a z payload and
       inside a G payload and come back later.
   * - 2
     - One lost channel TLAST made the loader consume the next slot's packet
       and then meet a tag ahead of its entry, with no rule for it.
     - critical
     - A channel packet whose tag is ahead erases the skipped slots and loads
       its own. A packet whose tag is behind is discarded. Both are counted.
     - Top-level case ``err_chn_tlast``.
   * - 3
     - A spurious early TLAST left the rest of the block with the old index.
       It was taken as a short next block, and every later block was shifted
       by one.
     - critical
     - A packet whose first beat carries a tag behind the expected one is
       discarded through TLAST and counted, and the cursor stays.
     - Top-level case ``err_ant_spurious``.
   * - 4
     - A damaged partial-G frame erased one block, and the rest of the slot
       used the bad G.
     - serious
     - A G frame of the wrong length erases every block of its slot. Only a z
       frame of the wrong length erases a single block.
     - Distributed case ``dist_drop_g``.
   * - 5
     - A slot with no active users never retired, because a context and a
       descriptor were freed only at a last LLR.
     - serious
     - A context is freed when its final pass has left the demapper with all
       its LLRs in the FIFO, and a slot retires when its last block is freed,
       whether or not it gave LLRs.
     - Top-level case ``mask_zero``.
   * - 6
     - A full-scale inactive user set the block exponent and cost the active
       users up to four bits of G and z precision.
     - serious
     - The exponent is taken over the diagonals of active users only.
     - Top-level case ``inactive_full`` against the model.
