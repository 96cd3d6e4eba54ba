Design review
=============

The architecture was reviewed before design work by reviewers who had only the requirements and
the architecture.
They worked concrete cases through it and reported the faults they could show. Each row gives the
failing case, its severity, the fix that is now in the specification, and the test or run that
covers it. The results are those of the named make targets on the release 1.0 commit.

.. list-table::
   :header-rows: 1
   :widths: 4 27 7 24 22 16

   * - #
     - Failing case
     - Severity
     - Fix
     - Test
     - Result
   * - 1
     - At 10G a 100-byte template (F = 108) whose price ends 500 bytes before the FCS waited for the
       pass verdict, so the order left after the FCS. Even a 60-byte template at R = 68 waited
       once M > 0.
     - High
     - Deferred start: the order fires and queues at once and starts when the live R + M <= F
       holds.
     - ``test-top-prefcs-10g``: trigger fields from 64 bytes before the FCS to the first message
       of a 1,500-byte frame, 60- and 256-byte templates.
     - Pass: 68 positions, none late, smallest lead 3 cycles.
   * - 2
     - A bit error made the /T/ block invalid. The idles after it only poisoned the frame again,
       so no verdict came, a waiting order held the queue, and after the ID wrapped a stale pending
       order could take a later frame's pass.
     - High
     - Clause 49 receive rules (a control block or start inside a frame closes it with an error),
       closing on link loss, disable and maximum length, exactly one verdict per ID, and a pending
       entry forced to fail when its ID is reallocated.
     - ``test-top-corner-10g`` and ``-25g`` (corrupted terminate followed by idles),
       ``test-top-kill-10g`` and ``-25g`` (disable with an order waiting), and ``formal-commit``
       (full-size frame IDs with every wrap collision left free).
     - The four tests pass. ``formal-commit`` proved (abc pdr, unbounded).
   * - 3
     - An order on template 5 waited behind another. The host disabled template 5 and rewrote a
       line and the price offset, and the order left built from a mixed image with a good FCS.
     - High
     - Template RAM and descriptor writes are refused and flagged while the template is enabled
       or in use, and the queue entry keeps its descriptor fields from fire time.
     - ``test-top-regs-10g`` and ``-25g`` (writes refused while an order of the template waits,
       even once the template is disabled).
     - Both pass.
   * - 4
     - The margin left out a trailing terminate with zero data bytes and the cycle from broadcast
       to commit, so a good order at R = F - M was killed on a clean link.
     - High
     - M is measured from the start decision to the commit read and covers both. A broadcast in
       the commit cycle is passed straight through.
     - ``test-top-corner-10g`` and ``-25g`` (every terminate T0 to T7 with the trigger at
       R = F - M, no order killed).
     - Both pass: T0 to T7 all sent, 136 orders in the sweep, none killed.
   * - 5
     - An order popped from the queue copied "pending" in the cycle its frame's pass was broadcast
       to the entry being freed, so a good order was killed.
     - High
     - The queue entry holds the order's state until its last block has been sent, and the commit
       stage reads it there.
     - ``formal-commit`` proves, with any broadcast timing, that an order leaves with a good
       terminate only if its entry held pass at its commit block, a same-cycle broadcast included.
       ``formal-sent`` proves the converse, that an order whose entry held pass by its commit
       block leaves as built, which is the case of this row. Random top-level traffic
       (``test-top-random-10g`` and ``-25g``) also reaches these cycles.
     - Both proofs proved (abc pdr, unbounded). Random tests pass with 2,868 and 1,599 orders.
   * - 6
     - 40G latency came to 17 or 18 cycles once deskew read-out and a TX marker round were counted.
     - High
     - The deskew FIFO write is the lane input register, the SRAM read and compare share a cycle,
       and the fire register drives the start block straight into the output stage.
     - ``test-top-latency-fast-40g`` (orders that start at once, every TX request phase, the
       completing block on each PCS lane, one lane 32 blocks late, TX marker rounds) and
       ``test-top-latency-40g`` (deferred orders).
     - Both pass: 8 to 13 cycles over 960 fast orders and 480 deferred ones, against 16.
   * - 7
     - The message walk, template match, offset add and a 32:1 extract mux did not fit 2.5 ns, and
       overlapping template fields allowed two lookups in one beat on a one-port SRAM.
     - High
     - The walk runs in the parser stage, one beat ahead of extraction. Template fields must start
       at offset 3 or more and not overlap, and other configurations are refused.
     - ``test-parser-random-1`` to ``-3`` (random templates with fields from offset 3, every
       matched message's lookup checked in order against the bench's model, none missing),
       ``test-table-random-1`` to ``-3`` (a lookup in up to every cycle among host commands),
       refused templates in ``test-top-regs-10g``. Timing of the stage is measured by
       ``make synth``.
     - All seven pass. ``make synth`` meets the clock by 110.6 ps, and no endpoint of the walk is
       among its worst.
   * - 8
     - The block alone was reset in the middle of a host frame. The host kept sending, and the
       tail was sent as a new frame with a good FCS. The RX copy had the mirror fault.
     - Medium
     - A host TX enable bit that reset clears, the tail of a frame under way dropped to its
       ``tlast``, and the first RX copy frame after reset flagged failed.
     - ``test-top-reset-10g`` and ``-25g``.
     - Both pass.
   * - 9
     - Expected 0xFFFFFFF0 and a frame at 0xFFFFFFF8 with 16 messages: ``max()`` kept the old value
       and every later frame counted as a duplicate.
     - Medium
     - Serial-number arithmetic, and a channel's first frame after reset or clear sets its
       expected number.
     - ``test-parser-directed``, ``test-top-corner-10g`` and ``-25g``.
     - All three pass.
   * - 10
     - A host cap of 9,000 let a 5,000-byte frame fill the 4 KB buffer and hang host TX, and RX
       copy frames longer than the buffer could not be admitted whole.
     - Medium
     - The cap and the maximum frame length saturate at 2,048 bytes, and the RX copy admits a
       frame only when it has room for a maximum frame.
     - ``test-top-host-cap-10g`` and ``-40g`` (cap written as 9,000, frames of 5,000 and 2,049
       bytes dropped, the frames behind them sent), ``test-top-host-10g`` and ``-25g`` (cap, copy
       stream held), ``test-top-regs-10g`` (saturation).
     - All five pass.
   * - 11
     - A 64 x 66 deskew FIFO is over the 4,096-bit flop limit, and no 1R1W macro is 66 bits wide.
     - Low
     - 48 entries in flops.
     - ``test-deskew-directed`` and ``-random-1`` to ``-3`` (skew up to 32 blocks on any lane,
       every lane order), ``test-top-latency-40g`` and ``test-top-corner-40g`` (32 blocks late on
       one lane, and a relock with 32 blocks more).
     - All six pass.

Second review
-------------

A second reading of the architecture against the requirements found five more cases.

.. list-table::
   :header-rows: 1
   :widths: 4 27 7 24 22 16

   * - #
     - Failing case
     - Severity
     - Fix
     - Test
     - Result
   * - 12
     - To move a threshold with the arm kept, the host had to write entry and arm together, so a
       write issued while a qualifying lookup was in flight set the arm that the fire had just
       cleared, and the next message sent a second order.
     - High
     - A ``WRITE_KEEP`` command writes the entry and leaves the arm as it is, a clear by a fire
       just before included. Each command's effect on the arm is specified.
     - ``test-table-directed`` (swept over ten offsets), ``test-top-corner-10g`` and ``-25g``.
     - All three pass.
   * - 13
     - If the gearbox stopped asserting ``rx_valid`` mid-frame, no bad headers arrived, lock was
       never lost, the frame never closed, and a deferred order held the TX side for good.
     - High
     - A locked lane that sees no ``rx_valid`` for 64 cycles loses lock, which closes the open
       frame with an error.
     - ``test-top-los-10g`` and ``-25g`` (a host frame is sent afterwards).
     - Both pass.
   * - 14
     - The 40G BIP left out the previous marker, whose sync header flips BIP bit 3, so every marker
       sent would carry one wrong BIP bit and a standard receiver would count an error each time.
     - High
     - BIP covers the previous marker and every block up to the current one, sync headers
       included, on TX and RX.
     - ``test-txout-directed`` (transmitted BIP3 and BIP7 against the bench's own Clause 82
       table), ``test-deskew-directed`` (a corrupted BIP counted on its PCS lane only), and every
       40G top-level test, whose lane models and TX receiver compute BIP from the bit table.
     - Both unit tests pass, and all 22 40G top-level targets and ``test-top-selftest-40g``.
   * - 15
     - After a block reset, a host DMA paused mid-frame with ``tvalid`` low. Software set the host
       TX enable before the next beat, and the tail was then sent as a new frame.
     - Medium
     - After reset every host beat up to and including the first ``tlast`` is dropped, whatever
       the enable. Software starts with one dummy frame.
     - ``test-top-reset-10g`` and ``-25g``.
     - Both pass.
   * - 16
     - A padded 64-byte IPv4 frame that a switch then tagged is 68 bytes long and failed the exact
       length check, so good short tagged frames were flagged bad.
     - Medium
     - Tagged frames short enough to have been padded also pass up to 64 + 4 bytes per tag.
       Longer frames keep the exact check.
     - ``test-parser-directed``, ``test-top-corner-10g`` and ``-25g``.
     - All three pass.

Review of the 40GBASE-R changes
-------------------------------

Adding 40GBASE-R changed the beat format, the deskew, the transmit stream and the output stage, so
the changed architecture was reviewed again in the same way before the units were finished.

.. list-table::
   :header-rows: 1
   :widths: 4 27 7 24 22 16

   * - #
     - Failing case
     - Severity
     - Fix
     - Test
     - Result
   * - 17
     - A 60-byte fast-path order with TX requests two cycles apart found D4, D5 and D6 but not D7
       in the output stage's FIFO, because the framer writes a single block near a frame's end, so
       an idle broke the frame on the wire while ``ORDER_GOOD`` counted it.
     - High
     - A start block in position *k* of a round goes out only with 5 - *k* blocks of its frame
       behind it, which leaves two blocks of lead.
     - ``test-txout-random-1`` and ``-2`` (rounds two and three cycles apart, an idle inside a frame
       fails), and the TX receiver of every 40G top-level test, which fails on an idle inside a
       frame.
     - Both pass (rounds two cycles apart 9,568 and 8,680 times, three apart 6,795 and 6,386 times),
       and every 40G top-level target.
   * - 18
     - A fast-path start block written straight into the output FIFO could overtake the last
       blocks, terminate and gap of a host frame still in the framer's stream.
     - High
     - The fast path is taken only with the framer's stream empty and no gap idle owed, and an
       assertion checks it.
     - ``test-top-host-40g`` and ``-10g`` (orders fired during host frames), with the TX receiver
       failing on a start inside a frame.
     - Both pass.
   * - 19
     - A receive lane that delivered blocks in consecutive cycles let the deskew read-out fall
       behind, so the verdict, the latency and the 40G margin were all missed by a cycle or more.
     - High
     - In 40GBASE-R two valid blocks of one receive lane are at least two cycles apart, which the
       marker lock asserts and the lane models keep.
     - Every 40G top-level test (the testbench's spacing monitor on ``rx_valid``).
     - All 22 pass.
   * - 20
     - The verdict bound was stated as 5 cycles, but a frame ending in the second half of a round
       gets its pass 6 cycles after its stamp.
     - Medium
     - *V* is given per mode, 5 in 10GBASE-R and 25GBASE-R and 6 in 40GBASE-R.
     - ``test-rxcheck-directed`` (bound after the decoder), the 40G margin in every 40G test.
     - Pass. The 40G noise tests kill no order on a good frame.
   * - 21
     - The interface counted 40G latency from the completing block's own arrival and the design
       from its stamp, so with a lagging lane the two differed by the skew.
     - Medium
     - The interface defines the 40G count from the latest arrival among the completing block and
       every block before it.
     - ``test-top-latency-40g`` and ``test-top-latency-fast-40g`` (registers against the
       testbench's own count).
     - Both pass, no register mismatch over 1,440 orders.
   * - 22
     - A terminate with data bytes directly after a start had two readings, one of which needed
       three boundaries in a beat.
     - Medium
     - Such a terminate opens nothing, its bytes are dropped and no counter moves.
     - ``test-decode-directed`` (every slot combination).
     - Pass.
   * - 23
     - A lane that relocked ahead of the others in skew started an alignment attempt a round early
       and counted a second ``ALIGN_LOSS``.
     - Medium
     - The block that gains marker lock, and a lane out of marker lock, count as a marker slot for
       the start rule.
     - ``test-deskew-directed`` (lock losses with exactly one ``ALIGN_LOSS``),
       ``test-deskew-random-1`` to ``-3`` (every lane drops block lock in each epoch and the lanes
       relock in any skew order), ``test-top-corner-40g``.
     - All five pass (one ``ALIGN_LOSS`` per epoch in the random tests).
   * - 24
     - The deskew depth was said to absorb a 200 ppm rate difference between lanes, which grows
       without limit.
     - Medium
     - The lanes of one link carry one rate. The spare entries take gap jitter and the read-out
       delay, and a steady difference only for a while, after which the lanes realign.
     - ``test-deskew-random-1`` to ``-3``, whose lanes run at their own ppm offsets and turn back
       within three blocks of nominal. Long-term drift is not exercised.
     - All three pass.
   * - 25
     - A ``MODE`` write could reach the output stage while an order was still on the wire.
     - Medium
     - The output stage takes a new mode only with nothing in its stream, FIFO or lane
       registers, and an assertion checks it.
     - ``test-top-modes-40g`` (orders before and after each change, transmit side idle) and
       ``test-txout-mode-change`` (144 mode writes with a frame in the output stage or its
       stream, in four directions, at four points of the frame, with either mode's requests).
     - Both pass. Every frame in flight left whole in the mode it started in, and the frames after
       the change were whole in the new mode.
   * - 26
     - A deferred 40GBASE-R order that started from the kept pre-read lines took its UDP checksum
       sum at the fire but ``TD_SEQ`` at its start, so a ``TD_SEQ`` write in between sent a wrong
       UDP checksum with a good FCS. Found by a read of the finished RTL.
     - Medium
     - The sum is taken again in every cycle the lines are kept, and an assertion checks it.
     - ``test-txframer-late``.
     - Pass: three orders, two with ``TD_SEQ`` moved while waiting.
