Test plan
=========

The block is tested at three levels. The units whose corner cases are hard to reach from the
ports have testbenches of their own, each with its own model: the lane lock, the marker lock, the
decoder, the deskew with the marker lock, the parser with the feed framer, the FCS check with the
verdict and the RX copy, the trigger table, the commit point with the output stage, and the TX
framer's start from kept pre-read lines. Everything else is tested at the top level, where a lane
model drives the receive lanes, a gearbox model requests transmit blocks, and the C reference
model predicts every frame, kill and counter. The safety core (order queue and commit point) is
also proved formally, and the deskew's no-loss invariant is proved formally at small sizes. Every
test is a make target with a fixed seed. ``make test`` runs the unit, model and top-level tests,
``make formal`` the proofs and ``make gls`` the netlist runs.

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
       every order at once at 10G and 25G. In 40GBASE-R the margin of 128 bytes holds every one of
       its orders at the fire unless the frame has already passed, which is the usual case, so
       ``test-top-latency-40g`` measures orders that start at their fire on a passed frame, and
       deferred ones. In 40GBASE-R the latency registers are read after every order and must
       equal the count from the ports. Each 40G latency test runs twice, 240 orders with one lane
       32 blocks late and 240 with the lanes in step and new lane phases every four orders, so
       that triggers also complete in beats whose two slots carry different stamps. Markers come
       every 128 blocks. ``make latency-sweep-40g`` runs both 40G latency tests over eight seeds
       each, outside CI.
   * - Latency of 16 cycles or fewer in 40GBASE-R for orders that start at once, TX idle
     - ``test-top-latency-fast-40g``
     - The same count with a 256-byte template (F = 264) and at most 136 bytes of the trigger
       frame, FCS included, after the trigger fields, so that R + M <= F holds at the fire with
       the reset margin. The test fails if a frame leaves more. Every TX request phase, the
       completing block on each PCS lane, and triggers timed so that many orders have a TX marker
       round just before their start. It runs 480 orders with one lane 32 blocks late and 480
       with the lanes in step, and reads the latency registers after every order.
   * - Pre-FCS start at 10G
     - ``test-top-prefcs-10g``
     - Trigger fields at 34 positions from 64 bytes before the FCS to the first message of a
       1,500-byte frame, with the 60-byte and the 256-byte template. Every start block must reach
       ``tx_block`` before the frame's FCS reaches ``rx_block``.
   * - Back-to-back 64-byte frames
     - ``test-top-b2b-10g``, ``-25g``, ``-40g``
     - 600 64-byte feed frames, 400 at a 12-byte gap and 200 with each start in the block after
       the terminate. Every frame must pass and count in ``FEED_FRAMES``, every message must match
       and be looked up, and no sequence error may count. In 40GBASE-R with markers and skew.
   * - Noise at 1e-4 per block
     - ``test-top-noise-10g``, ``-25g``, ``-40g``
     - No order from a bad frame unkilled, none from a good frame killed. Long frames with early
       and late triggers and templates of 60 to 256 bytes give in each mode at least 50 orders
       started before their frame's verdict and killed on a frame hit by noise, and at least 50
       started before it that pass. In 40GBASE-R on all four lanes, markers included.
   * - Every order on a failed frame killed
     - ``formal-commit`` and every top-level test
     - Proof at full size, and the scoreboard on every run.

Tests
-----

Every test below is a make target with a fixed seed, run by ``make test``, ``make formal`` or
``make gls``.

Unit tests
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``test-lanelock``
     - ``af_lane_lock`` against a model of the lock rules, with random headers, valid patterns and
       resets.
   * - ``test-amlock-directed``
     - One ``af_am_lock`` with directed marker streams (see 40GBASE-R below).
   * - ``test-amlock-interval``
     - ``AM_INTERVAL`` written while a lane holds marker lock, with the far end moving to the new
       spacing, and the marker slot check across each write.
   * - ``test-decode-directed``
     - ``af_rx_decode`` against its model: every slot combination from every frame state, two
       boundaries in back-to-back beats, invalid blocks in both slots, link loss and disable with
       a frame open or a start pending, the 40GBASE-R seed block, and clean frames of every short
       length in every slot pattern.
   * - ``test-decode-random-1`` to ``-3``
     - Clean 40GBASE-R frames with gaps, each rebuilt from the beats, then noise in both slots with
       link loss and disable, then short frames and heavy noise switching between one and two
       blocks per beat.
   * - ``test-deskew-directed``, ``test-deskew-random-1`` to ``-3``
     - Four ``af_am_lock`` and ``af_deskew`` against a lane model and a scoreboard of read-out
       order, cycle, slot and stamp (see 40GBASE-R below).
   * - ``test-parser-directed``, ``-directed-walk2``
     - ``af_frame_parser`` and ``af_feed_framer`` against their model with directed frames, in
       8-byte beats with the one-step and the two-step walk.
   * - ``test-parser-random-1`` to ``-3``, ``-random-walk2``, ``-random-40g``
     - Random frames and feed payloads, in 8-byte beats (``-random-1`` with a ``MAX_FRAME`` of
       400, ``-random-2`` with 40% gaps, ``-random-walk2`` with the two-step walk) and in 16-byte
       beats (``-random-40g``).
   * - ``test-parser-stream-10g``, ``-stream-40g``, ``-stream-40g-short``
     - Frames sent as one block stream marked as the decoder marks it, with early ends and
       invalid blocks, in 8-byte beats (``-stream-10g``) and in 16-byte beats, where one beat can
       end a frame and open the next.
   * - ``test-parser-boundary-40g``
     - 16-byte beats with two frame boundaries.
   * - ``test-parser-group-toggle-10g``, ``-40g``
     - Feed frames back to back while a group's ``ENABLE`` is written once per frame, 0 to 40
       cycles after each frame is queued, in 8-byte and 16-byte beats. Each frame must be a feed
       frame for all of its messages or for none.
   * - ``test-parser-group-toggle-stream``
     - The group toggle under streamed frames with early ends and close beats, in 8-byte and
       16-byte beats.
   * - ``test-parser-udp-length``, ``-10g``, ``-40g``
     - UDP lengths of 0 to 17 and a few longer ones up to 65,535, agreeing with the IP total
       length or not, to a group and to another port, each followed by feed frames that must be
       walked and looked up.
   * - ``test-rxcheck-directed``, ``-random-1`` to ``-3``
     - ``af_fcs_check``, ``af_verdict`` and ``af_rx_copy`` on one generated stream against their
       model, with the pass bound after the decoder, 16-byte and 8-byte beats, short frames closed
       by the next start, a slow host and frames past ``MAX_FRAME``.
   * - ``test-table-directed``, ``-random-1`` to ``-3``
     - ``af_trigger_table`` against its model: directed fire, arm and command cases, a reset in
       traffic, and random lookups and commands on a few contended sets.
   * - ``test-txout-directed``, ``-random-1``, ``-random-2``
     - ``af_tx_commit`` and ``af_tx_lanes`` between a framer and verdict model and a descrambling
       checker: every length from 60 to 78 with every frame kind and verdict in one lane and in
       40GBASE-R, then random frames at 10G and 25G and in 40GBASE-R with marker rounds and BIP.
   * - ``test-txout-mode-change``
     - The same bench writes the mode while a frame is in flight and checks that the frame leaves
       whole in its own mode, that the new mode appears only after a cycle with no frame block in
       the transmit side, that the next frames are whole in it, and the idle gap after every
       terminate. The specification gives no delay from a quiet stage to the new mode, so the test
       waits for the lanes to show it.
   * - ``test-txout-interval``
     - ``AM_INTERVAL`` written while disabled in 40GBASE-R: lowered below, to and above the rounds
       already sent, and raised, in request cycles and between rounds. The next marker round must
       come as the transmit rule says, and later ones at the new interval.
   * - ``test-txframer-late``
     - ``af_tx_framer`` with deferred 40GBASE-R orders that start from the kept lines (see
       40GBASE-R below).
   * - ``test-txframer-host``
     - Host frames dropped by abort, a broken ``tkeep``, the cap and ``HOST_TX_EN``, on their first
       or last beat or while waiting for room, into a full buffer, and the reset rule. Every beat
       of a dropped frame must be taken without room, and the frames sent, their bytes and the
       three host counters must be right.
   * - ``test-txframer-host-extra``
     - The host steps above, then a one-beat frame and a last beat that wait for room while
       ``HOST_TX_EN`` falls and rises, 600 random frames with aborts and ``tkeep`` holes while
       ``HOST_TX_CAP``, ``ENABLE`` and the transmit side change between frames, and a reset in the
       middle of a frame.

Model and testbench self-tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``test-model-selftest`` checks the reference model against orders and frames computed outside it.
``test-top-selftest-40g`` loops the 40GBASE-R lane models through a stand-in for the block and
checks them against the model's marker lock, deskew and decode, with one BIP error that both sides
must find. ``test-top-selftest`` checks the lane model, the scrambler and slips, the TX decoder and
the capture check against a loopback. ``test-top-selftest-unknown`` forces x onto ``rx_slip`` in reset, onto
``s_axis_tx_tready`` after reset, onto ``s_axil_rdata`` during a read and onto ``tx_block``, and
passes only if each run fails with that port's message, and a run with nothing forced passes.

Top-level tests
~~~~~~~~~~~~~~~

Each top-level test runs in the modes named by its suffix. Every run checks the scoreboard, the
counters and the checks on every run below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - What it covers
   * - ``test-top-smoke-10g``, ``-25g``, ``-40g``
     - Reset with a register transfer held through it, configuration, one trigger and one good
       order. In 40GBASE-R with the lanes swapped and skewed.
   * - ``test-top-smoke-amreset-40g``
     - The 40GBASE-R smoke test with the marker interval, BIP position and marker bytes at their
       reset values.
   * - ``test-top-kill-smoke-40g``
     - A good order and a killed one.
   * - ``test-top-regs-10g``, ``-25g``, ``-40g``, ``test-top-regs-wide-10g``
     - Strobes, read-only and unmapped addresses, saturating lengths (written with bits above
       their fields in ``test-top-regs-wide-10g``), mode held while enabled, refused
       configuration and its flags, a template kept busy by a waiting order, the counter clear,
       and in 40GBASE-R the marker registers.
   * - ``test-top-kill-10g``, ``-25g``, ``-40g``
     - Orders killed or cancelled for a bad FCS, poison, lock loss, length, giant and a cleared
       enable, no order on a bad IP header or a runt, deferred starts, a full queue, two orders
       from one frame and an order behind a host frame.
   * - ``test-top-latency-10g``, ``-25g``, ``-40g``, ``test-top-latency-fast-40g``
     - See the requirement targets above.
   * - ``test-top-prefcs-10g``
     - See the requirement targets above.
   * - ``test-top-b2b-10g``, ``-25g``, ``-40g``
     - See the requirement targets above.
   * - ``test-top-noise-10g``, ``-25g``, ``-40g``
     - See the requirement targets above.
   * - ``test-top-noise-stress-10g``, ``-25g``, ``-40g``
     - The short noise frames alone at 1e-3 per block.
   * - ``test-top-noise-margin0-10g``, ``-25g``, ``-40g``
     - The stress test with a margin of zero. Good orders may be killed, bad ones may not escape.
   * - ``test-top-corner-10g``, ``-25g``, ``-40g``
     - Trigger fields at every alignment, every terminate around R = F - M, a message cut by the
       IP length, sequence wrap, gap and duplicate, a corrupted terminate, ordered sets, a tagged
       68-byte frame and ``WRITE_KEEP`` racing a fire, and in 40GBASE-R the cases below.
   * - ``test-top-boundary-40g``
     - Beats with two frame boundaries, with the lanes in step (see 40GBASE-R below).
   * - ``test-top-los-10g``, ``-25g``, ``-40g``
     - Loss of signal while an order waits, a host frame sent meanwhile, and relock.
   * - ``test-top-host-10g``, ``-25g``, ``-40g``
     - Host frames with gaps, aborts, a broken ``tkeep``, frames at and over the cap and the
       enable bit, among orders, and the RX copy under random and full backpressure.
   * - ``test-top-host-cap-10g``, ``-40g``
     - ``HOST_TX_CAP`` written as 9,000 reads 2,048. Host frames of 5,000, 2,049, 2,048 and 300
       bytes, of which the first two must be dropped and counted in ``HOST_OVER_CAP`` and the
       others sent, with no buffer left stuck.
   * - ``test-top-host-drop-cap-10g``, ``-40g``, ``test-top-host-drop-last-10g``, ``-40g``,
       ``test-top-host-drop-enable-10g``, ``-40g``, ``test-top-host-drop-first-10g``, ``-40g``
     - Host frames that are dropped (over the cap, aborted, with a broken ``tkeep``, or with
       ``HOST_TX_EN`` low) on their last or first beat or while waiting for room, into a full or
       nearly full buffer. Every beat that is dropped or has room must be taken within 4 cycles
       (a bound of the test, not of the specification), the next frame must be taken once room
       exists, and the counters and frames sent must match the model.
   * - ``test-top-reset-10g``, ``-25g``, ``-40g``
     - Reset in mid-traffic twice, a host frame cut by reset, and traffic afterwards.
   * - ``test-top-hitless-10g``, ``-25g``, ``-40g``
     - Table commands on entries of the same sets and ``TD_SEQ`` writes while triggers fire.
   * - ``test-top-random-10g``, ``-25g``, ``-40g``
     - Random feed and other frames (tags, IP options, fragments, other protocols, feed header and
       message faults, frame faults, giants, short gaps), host frames and copy backpressure.
   * - ``test-top-modes-40g``
     - 10GBASE-R to 40GBASE-R and back with the datapath disabled, with orders after each change.
   * - ``test-top-skew-edge-40g``, ``test-top-skew-below-40g``
     - See 40GBASE-R below.
   * - ``test-top-am-interval-40g``
     - ``AM_INTERVAL`` lowered below and above the TX rounds already sent, and raised, with the
       datapath disabled. The next TX marker round must follow the transmit rule and later ones
       the new interval exactly. The far end follows each change, and the lanes must realign and
       pass frames.
   * - ``test-top-group-race-10g``, ``-40g``
     - Group 0's ``ENABLE`` written once per frame while 400 feed frames arrive. Each frame must be
       a feed frame for all its messages or for none, and the counters must match the frames that
       gave orders.
   * - ``test-top-udp-short-10g``, ``-40g``
     - 64-byte datagrams with UDP lengths of 0 to 7, each followed by a feed frame. ``UDP_LENGTH``
       and ``RX_FAIL`` count each short frame, and every feed frame fires.

Formal and netlist targets
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - What it proves or runs
   * - ``formal-commit``
     - A terminate block or an FCS byte of an order leaves unchanged only if its entry had passed
       when its commit block was taken.
   * - ``formal-sent``
     - A block of a passed order, or of a host frame, leaves as built.
   * - ``formal-origin``
     - Every order block names an entry that was fired, has started and is still held, and fires
       and starts take the right entries.
   * - ``formal-queue``
     - The queue count, the fire order of starts and cancels, and no start of a failed entry.
   * - ``formal-cover``
     - The assumptions still reach a good terminate in either slot, a killed one in slot 1, a
       reallocation that fails a held entry, a cancel, a full queue and a fast start.
   * - ``formal-sim``, ``formal-sim-enable``
     - The kill harness driven by a random model of the neighbours, without and with ``ENABLE``
       dips.
   * - ``formal-deskew``
     - The deskew properties by induction at FIFO depths 2 and 3, with covers.
   * - ``formal-deskew-sim``
     - The deskew harness in simulation at both proof sizes and at the real size.
   * - ``gls-smoke-10g``, ``-25g``, ``-40g``, ``gls-kill-smoke-40g``
     - The smoke tests of each mode and the 40GBASE-R kill smoke test on the routed netlist (see
       Netlist checks).

Corner cases
------------

The corner cases of the requirements and of the design review are listed with their tests in the
design review document.

40GBASE-R
---------

The 40GBASE-R cases run at the top level against lane models that skew, swap and disturb the four
lanes, and a TX receiver that checks markers and BIP. Markers come every 256 blocks in most tests,
every 128 in the latency tests, at the reset interval in ``test-top-smoke-amreset-40g``, and every
72 and 68 blocks in the skew tests.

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
   * - Alignment at the smallest ``AM_INTERVAL`` for 32 blocks of skew (72), each lane in turn
       the last to gain marker lock, and below it (68), where only a relock with the lagging lane
       last must give good orders
     - ``test-top-skew-edge-40g``, ``test-top-skew-below-40g``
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
     - ``test-top-corner-40g``, and for the invalid blocks ``test-top-noise-40g`` and
       ``-noise-stress-40g`` (see the cover points)
   * - Every frame boundary pair in one beat
     - ``test-top-boundary-40g``, ``test-top-corner-40g``, ``test-top-b2b-40g``
   * - Mode changes 10GBASE-R to 40GBASE-R and back
     - ``test-top-modes-40g``
   * - A mode write with a frame in the output stage, its FIFO or its stream (10GBASE-R and
       25GBASE-R to 40GBASE-R and back, at the first, middle, last but one and last block, fast,
       queued and host frames, with either mode's requests)
     - ``test-txout-mode-change``
   * - Latency registers exact for triggers that complete in either slot of a beat whose slots
       carry different stamps
     - The second runs of ``test-top-latency-40g`` and ``-latency-fast-40g``

The deskew's no-loss invariant is proved by induction, without a depth bound, at FIFO depths 2 and
3 (``formal-deskew``), together with its read-out rule and the rule that alignment holds while
every lane stays locked and no FIFO overflows. Covers show alignment, a read-out past a marker
round in mid-stream and a realignment after lock loss. The deskew has its own testbench
(``test-deskew-directed`` and ``-random-1`` to ``-3``). ``test-amlock-directed`` drives one
marker lock unit with the blocks of PCS lane 2 at an ``AM_INTERVAL`` of 31. It checks lock on the
second marker, a BIP3 error from one flipped bit, three misses that keep lock, the fourth that
drops it, a damaged confirming marker that restarts the search, block lock loss without a count,
and ``AM_INTERVAL`` rewritten from 31 to 15 while locked.

``test-txframer-late`` drives the TX framer alone in 40GBASE-R with a 64-byte template that
patches the sequence number. Three orders are deferred at their fire and start from the kept lines
one to four cycles later, two of them with ``TD_SEQ`` written while they wait. It checks that each
order starts from the kept lines, carries the ``TD_SEQ`` of its start cycle, and has a UDP
checksum that matches its bytes.

Checks on every run
-------------------

Besides the scoreboard, the top-level testbench checks every write response and every STATUS
read. A write must answer OKAY on a mapped address and SLVERR on an unmapped one. ``bvalid`` may
rise only for an accepted write, and ``arready`` must be low in the cycle in which it rises. A
STATUS read must obey the rules that hold at any instant: marker lock only with block lock,
``ALIGNED`` only with every lane in both locks, ``LINK_UP`` only with the lock the mode needs, no
lock on a lane the mode leaves unused, and a ``QUEUE_COUNT`` of 8 or less. Because the interface
gives no delay from ``rx_block`` to STATUS, a lock field must read a value the model held in the
last 16 cycles, with an allowance for lock acquisition, and ``QUEUE_COUNT`` may not exceed the
orders the model had waiting.

Every top-level test ends in the same check. It drains the lane, the queue and the TX side, reads
every counter and compares it with the model, as one value or as a range where the specification
leaves the timing open. It then runs the model's final check for orders, host frames and copies
never sent, and compares ``ORDER_GOOD`` and ``KILL`` with the orders decoded on the wire. Each
comparison counts how often it was made, and the log's ``tb: compared`` line gives every count. A
test fails if a comparison that its purpose needs was never made, for example killed orders in the
kill tests or dropped copies in the host tests, and a queue that does not drain fails too. The
cycle watchdog is a failure, so a test that runs out of cycles never passes.

The port monitor also fails a run on an output that is unknown where it must be known. The
control outputs and the AXI4-Lite responses must be known in every cycle after reset, and in reset
from the cycle after the first rising edge with ``rst_n`` low, and the data outputs whenever their
valid is high (the RX copy's ``tdata`` in the bytes that ``tkeep`` marks). The RTL runs are two
state inside the block, so these checks matter for the gate-level runs.

Netlist checks
--------------

The netlists of synthesis and layout are proved equal to the RTL (``make equiv-synth``,
``make equiv``), with the RAM macros compared at their pins. The routed netlist runs the smoke
tests of each mode and the 40GBASE-R kill smoke test from X under the unchanged testbench and
reference model (``make gls``), and the synthesized netlist runs the same tests
(``make gls-synth``). With the port monitor's checks for unknown outputs, this shows that reset
brings every control output to a known value and keeps it known. These checks belong to a release and are not part of CI.

Cover points
------------

Line and branch coverage shows that the RTL ran, not that the tests reached the cases the design
and interface documents define. The cover points name those cases. Each one is a cover property
on the port engine, placed in the coverage build of the top-level testbench, and ``make coverage``
prints the hits of every point and fails when one is never hit. A point that no test reaches yet
is excluded with a written reason in the point list next to the properties (see Verilator runs
and coverage, under ``dv/coverage``), and the exclusion must be removed once a test reaches it, because a hit on an
excluded point fails too.

Most points look at the beat at the decoder output, at the top's counter events or at the ports.
The others read a unit's own signals: the descrambled block types at the decoder input, the
header state of the parser, the walk and the lookup that the feed framer takes and gives, the
way match of the table, the two slots at the commit point and the round the TX output stage
builds. The table gives the tests that reach each point.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Point
     - Case
     - Reached by
   * - ``beat_close_sof_8``
     - A start in slot 0 closes the open frame, and the new frame's first byte is at byte 8.
     - ``test-top-boundary-40g``, ``-noise-40g``, ``-noise-stress-40g``
   * - ``beat_close_sof_12``
     - The same with a start of type 0x33 or 0x66, so the new frame opens at byte 12.
     - ``test-top-boundary-40g``
   * - ``beat_sof_eof``
     - A frame of at most 15 bytes opens and ends in one beat.
     - ``test-top-boundary-40g``
   * - ``beat_term_start``
     - A terminate in slot 0 ends a frame and a start follows in slot 1.
     - ``test-top-b2b-40g``, ``-corner-40g``, ``-random-40g``
   * - ``beat_two_slots``
     - Two valid blocks reach the decoder in one beat.
     - Every ``-40g`` test
   * - ``term_t0`` to ``term_t7``
     - A terminate of each type T0 to T7 ends a frame at the decoder.
     - ``test-top-corner-*``, ``-noise-*``, ``-random-*``
   * - ``sequence_close``
     - A control block or a start closes an open frame (``SEQUENCE``).
     - ``test-top-corner-*``, ``-kill-*``, ``-noise-*``
   * - ``two_invalid_blocks``
     - Two invalid blocks of one kind in one beat, each counted.
     - ``test-top-noise-40g``, ``-noise-stress-40g``
   * - ``disable_close``
     - Clearing ``ENABLE`` closes an open frame.
     - ``test-top-kill-*``
   * - ``lock_loss_open``
     - A used lane loses block lock while a frame is open.
     - ``test-top-kill-*``, ``-los-*``, ``-corner-40g``
   * - ``giant_cut``
     - A frame is closed at ``MAX_FRAME``.
     - ``test-top-kill-*``, ``-random-*``
   * - ``runt``
     - A frame under 64 bytes counts in ``RUNT``.
     - ``test-top-kill-*``
   * - ``ipv4_options``
     - An IPv4 frame with IHL above 5 reaches its end.
     - ``test-top-random-*``
   * - ``vlan_one_tag``, ``vlan_two_tags``
     - A frame with one or with two VLAN tags reaches its end.
     - ``test-top-random-*``, one tag also ``-corner-*``
   * - ``feed_two_messages``
     - The walk gives two message starts in one beat of a feed frame.
     - ``test-top-noise-40g``, ``-random-40g``, ``-corner-40g``
   * - ``lookup_hit``, ``lookup_miss``
     - A lookup finds its instrument in a valid way, or in none.
     - Hit in most tests, miss in ``test-top-noise-*``
   * - ``fire_taken``
     - An order fires.
     - Most tests
   * - ``fire_deferred``
     - An order fires while the speculation rule holds its start (*R* + *M* > *F*).
     - ``test-top-kill-*``, ``-corner-*``, ``-noise-*``
   * - ``queue_start``
     - The order queue starts a waiting order.
     - ``test-top-kill-*``, ``-corner-*``, ``-noise-*``
   * - ``queue_full``
     - A trigger finds the order queue full (``QUEUE_FULL``).
     - ``test-top-kill-*``
   * - ``trigger_bad``
     - A trigger finds its frame known bad (``TRIG_BAD``).
     - ``test-top-kill-25g``, ``-kill-40g``, ``-noise-*``
   * - ``cancel``
     - An order is dropped before it starts (``CANCEL``).
     - ``test-top-kill-*``, ``-los-*``, ``-noise-*``
   * - ``kill_slot_0``, ``kill_slot_1``
     - An order is killed with its first FCS byte in slot 0, or in slot 1, of the TX stream.
     - Slot 0 in ``test-top-kill-10g`` and ``-25g``, slot 1 in ``test-top-kill-40g``
   * - ``tx_start_position_0`` to ``tx_start_position_3``
     - A 40GBASE-R round sends a start block in position 0, 1, 2 or 3.
     - ``test-top-kill-40g``, ``-host-40g``, ``-noise-40g``
   * - ``tx_marker_round``
     - The output stage sends a marker round.
     - Every ``-40g`` test
   * - ``tx_marker_in_frame``
     - A marker round goes out while a frame is under way at the output.
     - ``test-top-corner-40g``, ``-host-40g``, ``-kill-40g``
   * - ``bip_mismatch``
     - A BIP3 mismatch counts in ``BIP`` of a PCS lane.
     - ``test-top-corner-40g``, ``-kill-40g``, ``-noise-40g``
   * - ``align_loss``
     - Lane alignment is lost (``ALIGN_LOSS``).
     - ``test-top-corner-40g``, ``-kill-40g``, ``-los-40g``
   * - ``marker_lock_loss``
     - A lane loses marker lock (``AM_LOCK_LOSS``).
     - ``test-top-corner-40g``
   * - ``two_lanes_timeout``
     - Two lanes lose signal in the same cycle, each counted in ``RX_TIMEOUT``.
     - ``test-top-corner-40g``
   * - ``mode_10g``, ``mode_25g``, ``mode_40g``
     - The datapath is enabled with the link up in each mode.
     - The tests of each mode, and ``test-top-modes-40g`` for 10GBASE-R and 40GBASE-R
   * - ``host_abort``, ``host_over_cap``
     - A host frame is dropped as aborted, or for its length.
     - ``test-top-host-*``, aborts also ``-random-*``
   * - ``copy_drop``
     - A frame is not copied for lack of room (``COPY_DROP``).
     - ``test-top-host-*``
   * - ``copy_last_stalled``
     - The last beat of a copied frame waits with ``m_axis_rx_tready`` low.
     - ``test-top-host-*``, ``-random-*``
   * - ``reg_write_first_cycle``, ``reg_read_first_cycle``
     - A register write, or a read, is accepted in the first cycle after reset.
     - Every top-level test, through the reset at its start
   * - ``trigger_slot_0``, ``trigger_slot_1``
     - The trigger fields complete in slot 0, or in slot 1, of a two-block beat whose slots carry
       different stamps.
     - ``test-top-latency-fast-40g``, ``-noise-40g``

``test-top-boundary-40g`` is the directed case for ``beat_close_sof_8``, ``beat_close_sof_12``
and ``beat_sof_eof``, and checks in the model's read-out that both boundaries share one beat. No
point is excluded at present.
