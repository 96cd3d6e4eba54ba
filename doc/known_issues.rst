Known issues
============

Each line is a feature not yet built, a missed target, a failing check or a known weakness, with
its reason. None of them lets an order on a failed frame leave with a good FCS.

Not built
---------

* The layout (``make pnr``), the equivalence check of routed netlists and the gate-level
  simulation have not been run, because they belong to a release and the clock is not met yet.

Missed targets and failing checks
---------------------------------

* Timing: ``make synth`` on the shipped design misses the 2,500 ps clock at the slow corner by
  70.1 ps (ideal clock) on 43 endpoints, 41 of them in the feed walk (``u_frame_parser.u_walk``,
  from ``end_q`` to ``hot_q`` and ``rel_q``) and two of 2 ps in the decoder. The layout estimate
  meets it by 0.8 ps. The walk and the 40G output stage each had two timing passes. The walk's
  paths met the clock by 110 ps in the run before the output stage was reworked, and that rework
  took the output stage from -196 ps to +111 ps or more, so the whole-design figure moves by well
  over 100 ps between runs and layout must decide. Every unit meets the clock between its own
  registers in ``make synth-units``. Layout has not been run.

Weaknesses
----------

* In 40GBASE-R a start block can be at ``tx_block`` 14 cycles after its completing block when a TX
  marker round follows the last round before the fire, one cycle over the budget of 13 in the
  pipeline table of the design document. ``make latency-sweep-40g`` reaches 14 with some of its
  seeds. The requirement of 16 cycles holds.
* The deskew proofs (``formal-deskew``) run at FIFO depths of 2 and 3, with a marker every 4 or 8
  blocks and a skew of 1 or 2 blocks, not at the real 48 blocks, marker interval and 32 blocks of
  skew. At these sizes no lane goes 40 blocks without a marker slot, so the start guard never holds
  an attempt back, and the proofs rely on the FIFO overflow to end an attempt that started lanes at
  markers of different rounds. The stamp rule is checked only in simulation.
* The RX copy holds at most 64 frames that wait for the host. A frame that opens while 64 are held
  is dropped and counted in ``COPY_DROP`` even when the buffer has room for ``MAX_FRAME`` bytes.
  Because 64 frames of four lines fill the buffer, this happens only while some of the waiting
  frames are shorter than 49 bytes.
* The equivalence proofs let an x of the RTL take any value and do not look for glitches on clocks
  and resets, because the tool's rule for them needs the reset synchronizer paired one to one and
  the registers are matched freely.
* The gate-level runs (``make gls``) are zero-delay and cover four smoke tests.
* The RTL smoke latencies can differ by one cycle with the random start state, because the lane
  model takes a slip from ``rx_slip``'s start value at the first clock edge in reset, before the
  reset has cleared it. From X the RTL and the netlist agree.
* The STATUS check lets a lane gain block lock up to 128 blocks, marker lock up to two marker
  intervals and alignment up to three after the model, and gain them earlier once the blocks that
  lock needs have arrived, because the model does not see ``rx_slip``. Beyond that window
  ``ALIGNED`` is checked only against the lock fields of the same read, so an ``ALIGNED`` that
  stayed set after an overflow with every lane locked would not be caught.
* ``QUEUE_COUNT`` is checked only from above and as zero once drained, because the interface does
  not say when an order leaves the queue.
* ``BLOCK_TYPE`` is still checked as a range of one per lane-0 lock in 10GBASE-R and 25GBASE-R,
  one per mode change, and the invalid types counted in the 16 cycles before a mode change,
  because the design document does not say whether the descrambler runs on blocks before lock.
* The noise tests count an order as started before its verdict from the cycle its start block
  leaves, which can be later than the queue's start, so the counts are lower bounds.
* Beats whose two slots carry different stamps arise only at some lane phases. The in-step latency
  runs change the phases every four orders and reach a few to a few dozen such triggers per run,
  depending on the seed.
* The deskew's spare entries absorb a rate difference between lanes only for a while (about 80,000
  blocks per lane at 200 ppm), because the lanes of one link carry one rate. The lane models keep
  their ppm offsets within two blocks of each other, so long-term drift is not exercised.
* The 40G TX receiver in the testbench reports markers that are not in the same round as a
  failure instead of deskewing them, and the 40G lane models deal blocks ahead of the lanes, so
  mid-frame faults are placed by how much of the frame is queued rather than by cycle.
* The reference model accepts a 40G frame closed by clearing ``ENABLE`` or by a loss of signal
  with up to 16 bytes more or fewer than it predicts, because the specification leaves the last
  beat in flight free (interface document, Enable and mode).
* The reference model checks some counters as ranges where the specification leaves the order of
  events free (for example ``KILL`` against ``CANCEL`` for an order on a failed frame), and it does
  not predict exact start cycles. The testbench checks start timing against the start rule and
  the latency target instead.
* The model learns of a loss of signal only when ``rx_valid`` returns or every 64 cycles.
* A fire that arrives while the previous frame's idle gap is still in the TX stream misses the fast
  path and starts from the queue, with its start block at least four cycles later. The latency
  target still holds.
* In 10GBASE-R and 25GBASE-R the framer's promise never to starve a started frame holds for a taker
  of one block per cycle, which the output stage is in those modes.
* Several steps of the feed walk rest on frame-layout facts that are asserted and checked in
  simulation but not proved (for example that the first walk beat holds the UDP length's low
  byte).
* The deskew unit testbench drives the lane input registers directly, without the block lock
  units, uses the reset marker bytes only, and checks ``ALIGN_LOSS`` only as at least one in the
  phases with too much skew or a duplicate lane.
