Known issues
============

The block has every feature of the requirements and meets every target in the README's results.
Each line below is a known weakness, with its reason. None of them lets an order on a failed frame
leave with a good FCS.

Weaknesses
----------

* Timing before layout is fragile. ``make synth`` meets the 2,500 ps clock at the slow corner by
  77.2 ps with an ideal clock, and its layout estimate by 47.3 ps. Synthesis gives the same netlist
  for the same source, but a change of structure anywhere moves unrelated paths by 100 ps or more.
  Earlier versions of the same logic missed by up to 79.9 ps (the input ``tx_ready[0]`` into the
  output stage, and the parser's live count, whose subtract is now registered), and the feed framer
  lost up to 290 ps of its own slack from rewrites that kept its logic. A change therefore needs
  ``make synth`` again, and layout (``make pnr``) has met the clock on every netlist it was given.
* In 40GBASE-R a start block can be at ``tx_block`` 14 cycles after its completing block when a TX
  marker round follows the last round before the fire, one cycle over the 13 that the architecture
  budgeted (the pipeline table of the design document now gives 14). ``make latency-sweep-40g``
  reaches 14 with orders that start at once, and 16 with an order that the margin held at its
  fire. The requirement of 16 cycles holds.
* The deskew proofs (``formal-deskew``) run at FIFO depths of 2 and 3, with a marker every 4 or 8
  blocks and a skew of 1 or 2 blocks, not at the real 48 blocks, marker interval and 32 blocks of
  skew. At these sizes no lane goes 40 blocks without a marker slot, so the start guard never holds
  an attempt back, and the proofs rely on the FIFO overflow to end an attempt that started lanes at
  markers of different rounds. The stamp rule is checked only in simulation.
* The RX copy counts at most 64 frames that wait for the host, leaving out those whose last line
  has moved to the four-line output queue. A frame that opens while 64 are counted is dropped and
  counted in ``COPY_DROP`` even when the buffer has the free lines it needs. Because 64 frames of
  four lines fill the buffer, this happens only while some of the counted frames are shorter than
  49 bytes.
* The equivalence proofs let an x of the RTL take any value and do not look for glitches on clocks
  and resets, because the tool's rule for them needs the reset synchronizer paired one to one and
  the registers are matched freely.
* The gate-level runs (``make gls``) are zero-delay and cover four smoke tests.
* The RTL smoke latencies can differ by one cycle with the random start state, because the lane
  model takes a slip from ``rx_slip``'s start value at the first clock edge in reset, before the
  reset has cleared it. From X the RTL and the netlist agree.
* The STATUS check lets a lane gain block lock up to 128 blocks, marker lock up to two marker
  intervals and alignment up to three after the model, and gain them earlier once the blocks that
  lock needs have arrived. The window was kept when the model began to take ``rx_slip`` from the
  testbench. Beyond that window
  ``ALIGNED`` is checked only against the lock fields of the same read, so an ``ALIGNED`` that
  stayed set after an overflow with every lane locked would not be caught.
* ``QUEUE_COUNT`` is checked only from above and as zero once drained. The interface document
  gives when an order leaves the queue, but the model does not follow the commit point cycle by
  cycle.
* ``BLOCK_TYPE`` is still checked as a range of one per lane-0 lock in 10GBASE-R and 25GBASE-R,
  one per mode change, and the invalid types counted in the 16 cycles before a mode change,
  because the model leaves open whether the descrambler runs on blocks before lock, which the design
  document now gives (it runs on every valid lane-0 block).
* In 40GBASE-R the model leaves ``CANCEL`` open from zero, because the lane skew separates the
  stamps of the fire and of a later fault. The kill tests check three cancel cases directly
  (poison behind a deferred order, a cleared ``ENABLE`` and a full queue).
* ``test-top-corner-40g`` checks two invalid headers in one read-out pair only by a ``SYNC_HDR``
  change of two, which does not show that they shared a beat. The cover point for it is reached
  in the noise tests.
* Below the marker interval bound of the ``AM_INTERVAL`` register the deskew can align the lanes a
  marker round apart, and nothing detects it until alignment is lost for another reason. The frames
  then fail their FCS and their orders are killed. ``test-top-skew-below-40g`` at an interval of
  68 with 32 blocks of skew sees this in 18 of its 24 relocks.
* The lane models hold their lanes within about two blocks of each other by count, so ``MAX_SKEW``
  or ``SKEW=32`` together with rx_valid gaps or ``LANE_STAGGER`` can put the latest lane up to 35
  blocks behind, more than the 32 of the interface document. After a lane loses block lock its lock
  search slips through a whole block and changes that lane's skew by one, which the lane model's
  recorded skew does not follow.
* The interface document does not say when the transmit side takes a new ``MODE`` once it is
  quiet, and software cannot see the change. In ``test-txout-mode-change`` a frame handed to the
  output stage right behind the one in flight went out whole in the old mode in 47 or 48 of 48
  cases per seed, which is why software must keep ``ENABLE`` low for a while after the write.
* The noise tests count an order as started before its verdict from the cycle its start block
  leaves, which can be later than the queue's start, so the counts are lower bounds.
* Beats whose two slots carry different stamps arise only at some lane phases. The in-step latency
  runs change the phases every four orders and reach a few to a few dozen such triggers per run,
  depending on the seed.
* The RAM macros are placed by hand (layout notes, Macro placement). Detailed routing is sensitive
  to where a register file's pin edge falls on the 48 nm grid of M5 tracks, and moving that column
  by 4 nm left 1,527 faults, so a moved macro must keep the rules given there. Routing closure is
  shown on the netlist of the present RTL and on six earlier ones, not for every netlist.
* Every input may change 0 ps after the edge while the clock tree arrives over 200 ps after it at
  BC, so layout pads the input paths with about 10,000 to 14,000 hold buffers. The port budgets
  are placeholders until the gearbox and host sides give theirs.
* The platform's RAM macros have one Liberty corner and no GDS, so their timing at BC uses WC
  tables and their cells in the GDS are empty.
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
* A host beat waits for room until the beat that makes its frame one to drop has arrived, because
  the fault is not known before. The port takes beats in order, so a beat of a frame that will be
  dropped also waits behind an earlier frame's last beat that still needs room, and while it waits
  a ``HOST_TX_EN`` that falls does not let it through.
* The host drop tests (``test-top-host-drop-*``) require every beat that is dropped or has room to
  be taken within 4 cycles, a bound of the tests rather than of the specification. They fill the
  buffer by holding ``ENABLE`` low, because the framer reads lines ahead of ``tx_ready``. The
  reset rule's drop is tested in the unit testbench only, because the buffer is empty after a
  reset at the top level.
* The reference model applies a ``CTRL`` write to a host beat taken in the cycle in which
  ``bvalid`` rises, one cycle before the write takes effect by the interface document. The host
  tests do not write ``CTRL`` in that cycle, so the difference has not shown.
* The specification does not say where the receive side's marker slots fall after an
  ``AM_INTERVAL`` write while a lane holds marker lock. The block places the next slot but one with
  the new value, so a lane whose far end has already moved loses marker lock once (one
  ``AM_LOCK_LOSS``) and relocks. ``test-top-am-interval-40g`` therefore clears the counters after
  the lanes realign.
* The checks for unknown outputs start at the first rising edge with ``rst_n`` low, so the part of
  the first cycle before it is not checked, although the outputs are low as soon as ``rst_n`` is.
  Verilator runs two states, where the checks never fire, and no forced run covers the RX copy
  outputs or the responses.
* ``test-top-group-race-10g`` and ``-40g`` match counter events to frames by frame ID, so they
  assume that fewer than 16 frames are in flight.
* ``test-top-latency-25g`` requires that its orders meet more than one TX request phase. At seed 32,
  the seed it runs at, they do, but at seed 3 every order met the same phase and the run fails on
  that check (its latencies were 7 and 8 cycles).
* The layout's wiring count takes rings and joints as faults besides opens and dead ends, so a
  harmless ring would fail ``make pnr``. The hook that times the reset pins again finds the
  synchronizer's pins through the port name ``rst_n`` and stops if that port is renamed.
* The first lane 0 block decoded after leaving 40GBASE-R is descrambled with the history of the
  last block that the decoder took before the change, because the descrambler follows the
  decoder's input. A control block there can count in ``BLOCK_TYPE`` however clean the line is.
  ``ENABLE`` is low across a mode change, so no frame sees it.
* The latency capture counts in 16 bits, the width of the block stamps, so a latency of 65,536
  cycles or more (``tx_ready`` held low that long) reads modulo 65,536.
* A pass verdict in the cycle before a counter clear still counts in ``SEQ_GAP`` or ``SEQ_DUP``
  after the clear, while the clear wipes the channel's sequence state.
* The reference model accepts either count in places where the interface document gives one, so a
  fault that moved only these counts would not be caught at the top level:

  * ``FEED_FRAMES`` for a matched datagram whose IPv4 header or UDP length fails, and
    ``UDP_LENGTH`` for any UDP datagram whose IPv4 header fails;
  * ``IP_HEADER`` for a frame that ends inside a header whose version is not 4, and
    ``UDP_LENGTH`` for a frame that ends inside its UDP header;
  * ``IP_HEADER`` and ``UDP_LENGTH`` on every frame closed with an error or as a giant, including
    a second count and a count on a frame that is not IPv4, and ``RUNT`` and ``LENGTH`` on such a
    frame when it is short or its length fails;
  * ``MSG_MATCH`` for a message whose fields were still pending at the frame's end;
  * ``SEQUENCE`` for a start followed by a control block or another start, and ``BLOCK_TYPE`` and
    ``SEQUENCE`` for the first lane 0 block after a change to 10GBASE-R or 25GBASE-R, with
    ``BLOCK_TYPE`` in the 16 cycles before any mode change;
  * ``QUEUE_FULL`` and ``FIRE`` once eight orders wait, and ``TRIG_BAD`` and ``FIRE`` when a
    length fault is found in the completing block;
  * ``COPY_FRAMES`` for copies not yet seen, and ``COPY_DROP`` for them too once a test has
    flagged backpressure on the copy stream, which also lets a copy be skipped (the tests set the
    flag and only a model reset clears it);
  * ``HOST_TX`` for every accepted host frame not yet seen on the wire;
  * ``CANCEL``, ``KILL`` and ``ORDER_GOOD`` each as a range, without the rule that an order ends
    in exactly one of them, and either end for an order unresolved at a counter clear, for the
    rest of the run;
  * ``LAT_LAST``, ``LAT_MIN`` and ``LAT_MAX``, which are not checked while any order is
    unresolved.

  Its check for counters that the specification leaves free never fires, because no counter is
  marked free.
* The reference model demands counts that the RTL and the interface document do not give, in cases
  that no present test reaches:

  * no ``SEQUENCE`` when a giant's wire frame ends with a control block or a start;
  * no ``FRAME_PCS`` from the blocks after a giant's cut, such as a 40GBASE-R giant cut in slot 0
    with an invalid or control block in slot 1, a count the document leaves free;
  * no ``FEED_HEADER`` or ``FEED_FRAMES`` for a frame that ends inside its UDP header after its
    destination port, and no ``FEED_HEADER`` for one that ends inside its packet header;
  * no ``FEED_TRUNC`` for a length field that runs past payload offset 4,095 under a UDP length
    over 4,103;
  * no ``IP_HEADER`` for a bad IHL or total length in a frame that ends inside its IPv4 header;
  * no ``UDP_LENGTH`` for a frame with a bad header checksum that ends inside its UDP header after
    a wrong UDP length field;
  * latencies of 65,536 cycles or more at their full value.

  It also counts ``HOST_TX`` when the frame ends on the wire and the copies when they leave the
  copy stream, where the RTL counts at the choice and at the first byte, and it clears the
  sequence state at once, so a clear with traffic in flight would be checked wrongly. It compares
  ``HOST_TX_CAP`` with a host frame's final length at its ``tlast`` and sees ``HOST_TX_EN`` only
  through accepted beats, so a cap raised in the middle of a frame, or an enable that falls
  between two beats, would be predicted wrongly.
* Several steps of the feed walk rest on frame-layout facts that are asserted and checked in
  simulation but not proved (for example that the first walk beat holds the UDP length's low
  byte).
* The deskew unit testbench drives the lane input registers directly, without the block lock
  units, uses the reset marker bytes only, and checks ``ALIGN_LOSS`` only as at least one in the
  phases with too much skew or a duplicate lane.

Left from the read of the code
------------------------------

Every RTL unit and the testbench were read for dead logic, unused signals, truncating widths,
unnamed numbers, stale comments, repeated logic and assertions that cannot fire, by readers who
had not written them. What they found was fixed, and every change that was meant to keep the
logic was proved equal to the netlist of the earlier RTL by the equivalence check. The parser's
split renames its registers, so there the new RTL was proved equal to its own netlist, which is
the earlier netlist with the registers renamed. These items were left on purpose:

* The feed walk has four outputs (``first_room``, ``head_next``, ``head_hot``, ``head_lane``) that
  only the parser's assertions read, and five pick functions that differ only in the width they
  return, because a function cannot take a width parameter.
* The feed framer keeps ``prev_valid_q`` beside ``prev_keep_q``, which resets to zero and would
  serve alone, and holds the flags byte of the packet header without reading it. Synthesis drops
  the byte. Removing either one, or folding the three field gather loops into one, cost the framer
  between 90 and 290 ps of slack in trial syntheses, so the forms that keep its margin stay.
* The parser's length prediction is one bit wider than it needs, its maximum length keeps its own
  floor of 64 beside the register block's, and its IPv4 field offsets stay as numbers because
  they are the standard header layout.
* ``duplicates`` still lists about 200 pairs of places in ``rtl/``. Two were real repeats (the
  decoder's terminate arms and the patch stage's field patches) and are folded into functions.
  The rest share only the shape of port lists, declarations, reset blocks and assertions, or are
  the RAM macro models, which mirror the platform's macros.
* In the testbench the four lane models stay four named instances, because the tests address the
  lanes by name, and each unit testbench keeps its own model.
