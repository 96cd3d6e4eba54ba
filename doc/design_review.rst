Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan.
They worked concrete cases through it and reported the faults they could show. Each row gives the
failing case, its severity, the fix that is now in the specification, and the test or run that
covers it. A row whose test has not landed says so.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test
   * - 1
     - At 10G a 100-byte template (F = 108) whose price ends 500 bytes before the FCS waited for the
       pass verdict, so the order left after the FCS. Even a 60-byte template at R = 68 waited
       once M > 0.
     - High
     - Deferred start: the order fires and queues at once and starts when the live R + M <= F
       holds.
     - ``test-top-prefcs-10g``: trigger fields from 64 bytes before the FCS to the first message
       of a 1,500-byte frame, 60- and 256-byte templates.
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
   * - 3
     - An order on template 5 waited behind another. The host disabled template 5 and rewrote a
       line and the price offset, and the order left built from a mixed image with a good FCS.
     - High
     - Template RAM and descriptor writes are refused and flagged while the template is enabled
       or in use, and the queue entry keeps its descriptor fields from fire time.
     - ``test-top-regs-10g`` and ``-25g`` (writes refused while an order of the template waits,
       even once the template is disabled).
   * - 4
     - The margin left out a trailing terminate with zero data bytes and the cycle from broadcast
       to commit, so a good order at R = F - M was killed on a clean link.
     - High
     - M is measured from the start decision to the commit read and covers both. A broadcast in
       the commit cycle is passed straight through.
     - ``test-top-corner-10g`` and ``-25g`` (every terminate T0 to T7 with the trigger at
       R = F - M, no order killed).
   * - 5
     - An order popped from the queue copied "pending" in the cycle its frame's pass was broadcast
       to the entry being freed, so a good order was killed.
     - High
     - The queue entry holds the order's state until its last block has been sent, and the commit
       stage reads it there.
     - ``formal-commit`` proves, with any broadcast timing, that an order leaves with a good
       terminate only if its entry held pass at its commit block, a same-cycle broadcast included.
       Random top-level traffic (``test-top-random-10g`` and ``-25g``) also reaches these cycles.
   * - 6
     - 40G latency came to 17 or 18 cycles once deskew read-out and a TX marker round were counted.
     - High
     - The deskew FIFO write is the lane input register, the SRAM read and compare share a cycle,
       and the fire register drives the start block straight into the output stage.
     - Not built yet (40GBASE-R).
   * - 7
     - The message walk, template match, offset add and a 32:1 extract mux did not fit 2.5 ns, and
       overlapping template fields allowed two lookups in one beat on a one-port SRAM.
     - High
     - The walk runs in the parser stage, one beat ahead of extraction. Template fields must start
       at offset 3 or more and not overlap, and other configurations are refused.
     - The one-lookup-per-cycle assertion in ``test-parser-random-1`` to ``-3`` and in
       ``test-table-random-1`` to ``-3``, refused templates in ``test-top-regs-10g``. Timing of the
       stage is measured by ``make synth``.
   * - 8
     - The block alone was reset in the middle of a host frame. The host kept sending, and the
       tail was sent as a new frame with a good FCS. The RX copy had the mirror fault.
     - Medium
     - A host TX enable bit that reset clears, the tail of a frame under way dropped to its
       ``tlast``, and the first RX copy frame after reset flagged failed.
     - ``test-top-reset-10g`` and ``-25g``.
   * - 9
     - Expected 0xFFFFFFF0 and a frame at 0xFFFFFFF8 with 16 messages: ``max()`` kept the old value
       and every later frame counted as a duplicate.
     - Medium
     - Serial-number arithmetic, and a channel's first frame after reset or clear sets its
       expected number.
     - ``test-parser-directed``, ``test-top-corner-10g`` and ``-25g``.
   * - 10
     - A host cap of 9,000 let a 5,000-byte frame fill the 4 KB buffer and hang host TX, and RX
       copy frames longer than the buffer could not be admitted whole.
     - Medium
     - The cap and the maximum frame length saturate at 2,048 bytes, and the RX copy admits a
       frame only when it has room for a maximum frame.
     - ``test-top-host-10g`` and ``-25g`` (cap, copy stream held), ``test-top-regs-10g``
       (saturation).
   * - 11
     - A 64 x 66 deskew FIFO is over the 4,096-bit flop limit, and no 1R1W macro is 66 bits wide.
     - Low
     - 48 entries in flops.
     - Not built yet (40GBASE-R).

Second review
-------------

A second reading of the plan against the requirements found five more cases.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test
   * - 12
     - To move a threshold with the arm kept, the host had to write entry and arm together, so a
       write issued while a qualifying lookup was in flight set the arm that the fire had just
       cleared, and the next message sent a second order.
     - High
     - A ``WRITE_KEEP`` command writes the entry and leaves the arm as it is, a clear by a fire
       just before included. Each command's effect on the arm is specified.
     - ``test-table-directed`` (swept over ten offsets), ``test-top-corner-10g`` and ``-25g``.
   * - 13
     - If the gearbox stopped asserting ``rx_valid`` mid-frame, no bad headers arrived, lock was
       never lost, the frame never closed, and a deferred order held the TX side for good.
     - High
     - A locked lane that sees no ``rx_valid`` for 64 cycles loses lock, which closes the open
       frame with an error.
     - ``test-top-los-10g`` and ``-25g`` (a host frame is sent afterwards).
   * - 14
     - The 40G BIP left out the previous marker, whose sync header flips BIP bit 3, so every marker
       sent would carry one wrong BIP bit and a standard receiver would count an error each time.
     - High
     - BIP covers the previous marker and every block up to the current one, sync headers
       included, on TX and RX.
     - Not built yet (40GBASE-R). The test plan checks BIP against a vector computed from IEEE
       802.3 Clause 82.
   * - 15
     - After a block reset, a host DMA paused mid-frame with ``tvalid`` low. Software set the host
       TX enable before the next beat, and the tail was then sent as a new frame.
     - Medium
     - After reset every host beat up to and including the first ``tlast`` is dropped, whatever
       the enable. Software starts with one dummy frame.
     - ``test-top-reset-10g`` and ``-25g``.
   * - 16
     - A padded 64-byte IPv4 frame that a switch then tagged is 68 bytes long and failed the exact
       length check, so good short tagged frames were flagged bad.
     - Medium
     - Tagged frames short enough to have been padded also pass up to 64 + 4 bytes per tag.
       Longer frames keep the exact check.
     - ``test-parser-directed``, ``test-top-corner-10g`` and ``-25g``.
