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
     - ``test-top-latency-10g``, ``-25g``
     - Cycles from the completing block at ``rx_block`` to the start block at ``tx_block``, at
       every TX request phase, and the latency registers.
   * - Pre-FCS start at 10G
     - ``test-top-prefcs-10g``
     - Trigger fields from 64 bytes before the FCS to the first message of a 1,500-byte frame,
       60-byte and 256-byte templates.
   * - Back-to-back 64-byte frames
     - ``test-top-b2b-10g``, ``-25g``
     - No frame or message missed at the minimum gap.
   * - Noise at 1e-4 per block
     - ``test-top-noise-10g``, ``-25g``
     - No order from a bad frame unkilled, none from a good frame killed.
   * - Every order on a failed frame killed
     - ``formal-commit`` and every top-level test
     - Proof at full size, and the scoreboard on every run.

Corner cases
------------

The corner cases of the requirements and of the design review are listed with their tests in the
design review document. The top-level tests and what each covers are listed in the testbench's
own README under ``dv/tb``.

Planned for 40GBASE-R
---------------------

These cases wait for the 40GBASE-R lanes and are not written yet:

* BIP on transmit and receive against a vector computed independently from IEEE 802.3 Clause 82,
  with the previous marker and every sync header included.
* Deskew of 32 blocks on one lane, lane reorder, and no block lost or duplicated (also as a proof
  at small sizes).
* A marker arriving in the middle of a frame on one lane.
* Lock loss in the middle of a frame, then relock with a new skew.
* Latency at every TX request phase with the completing block on each PCS lane and with a marker
  round next.
* Two events of one kind in one beat (two lanes timing out together, two invalid blocks in the two
  slots), each counted.
