Test plan
=========

The block is verified at three levels. The trigger table and the parser with the feed framer have
testbenches of their own, because their corner cases are hard to reach from the ports. Everything
else is tested at the top level, where a lane model drives the receive lanes, a gearbox model
requests transmit blocks, and the C reference model predicts every frame, kill and counter. The
safety core (order queue and commit point) is also proved formally. Every test is a make target
with a fixed seed, and ``make test`` runs them all.

Requirement targets
-------------------

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Target
     - Test
     - What is measured
   * - Latency of 16 cycles or fewer, TX idle
     - ``test-top-latency-10g``, ``-25g``, ``-40g``
     - Cycles from the completing block at ``rx_block`` to the start block at ``tx_block``, at
       every TX request phase, and the latency registers. In 40GBASE-R the count starts at the
       latest lane's block up to and including the completing one, with the completing block on
       each PCS lane, one lane 32 blocks late and TX marker rounds. The 60-byte template starts
       every order at once at 10G and 25G. In 40GBASE-R the margin of 128 bytes defers every one
       of its orders, so ``test-top-latency-40g`` measures deferred orders.
   * - Latency of 16 cycles or fewer in 40GBASE-R for orders that start at once, TX idle
     - ``test-top-latency-fast-40g``
     - The same count with a 256-byte template and at most 132 bytes of the trigger frame after
       the trigger fields, so that R + M <= F holds at the fire with the reset margin. Every TX
       request phase, the completing block on each PCS lane, one lane 32 blocks late, and
       triggers timed so that many orders have a TX marker round just before their start.
   * - Pre-FCS start at 10G
     - ``test-top-prefcs-10g``
     - Trigger fields from 64 bytes before the FCS to the first message of a 1,500-byte frame,
       60-byte and 256-byte templates.
   * - Back-to-back 64-byte frames
     - ``test-top-b2b-10g``, ``-25g``, ``-40g``
     - No frame or message missed at the minimum gap, in 40GBASE-R with markers and skew.
   * - Noise at 1e-4 per block
     - ``test-top-noise-10g``, ``-25g``, ``-40g``
     - No order from a bad frame unkilled, none from a good frame killed. In 40GBASE-R on all four
       lanes, markers included.
   * - Every order on a failed frame killed
     - ``formal-commit`` and every top-level test
     - Proof at full size, and the scoreboard on every run.

Corner cases
------------

The corner cases of the requirements and of the design review are listed with their tests in the
design review document. The top-level tests and what each covers are listed in the testbench's
own README under ``dv/tb``.

40GBASE-R
---------

The 40GBASE-R cases run at the top level against lane models that skew, swap and disturb the four
lanes, and a TX receiver that checks markers and BIP. Markers come every 256 blocks in most tests
and at the reset interval in ``test-top-smoke-amreset-40g``.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Case
     - Test
   * - BIP on receive and transmit against values computed apart from the block, with the
       previous marker and every sync header included
     - The lane models and TX receiver (bit table), the model (byte parity) and the model
       self-test (bit table in C), ``test-top-selftest-40g``, ``test-top-corner-40g``
   * - 32 blocks of skew on one lane, lane reorder, no block lost or duplicated
     - ``test-top-latency-40g``, every ``-40g`` test with random order and skew
   * - A marker arriving in the middle of a frame on one lane
     - ``test-top-corner-40g`` (long frames), ``test-top-noise-40g``
   * - Lock loss in the middle of a frame, then relock with a new skew
     - ``test-top-corner-40g``, ``test-top-kill-40g``
   * - Latency at every TX request phase with the completing block on each PCS lane and with a
       marker round next
     - ``test-top-latency-fast-40g`` (orders that start at once), ``test-top-latency-40g``
       (deferred orders)
   * - Two events of one kind in one beat (two lanes timing out together, two invalid blocks in
       one read-out pair), each counted
     - ``test-top-corner-40g``
   * - Every frame boundary pair in one beat
     - ``test-top-corner-40g``, ``test-top-b2b-40g``
   * - Mode changes 10GBASE-R to 40GBASE-R and back
     - ``test-top-modes-40g``

A proof of the deskew at small sizes is still planned.
