Alford-T2T design
=================

Alford-T2T reads one Ethernet port's 64b/66b blocks straight from the SerDes gearbox, finds
market-data messages in them while the frame is still arriving, and starts an order on the same
port's transmit side when a message crosses a programmed price. The order can be on the wire
before the frame that caused it has been checked. Every order therefore keeps a link to its
trigger frame and is committed or killed at one point in the transmit path, the block that holds
its first FCS byte.

Everything runs on one 400 MHz clock. The internal datapath carries a beat of two block slots
(16 bytes) per cycle, which is 800 M blocks/s against 390.625 M for 25GBASE-R and 625 M for
40GBASE-R. A beat holds zero, one or two valid blocks, and we never wait to fill a beat, because
that would cost latency at 10G. In 10GBASE-R and 25GBASE-R a beat holds at most one block, in
slot 0.

The ports and registers are specified in the interface document. This document explains how the
block works and gives every rule that decides what appears at the ports.

Units
-----

.. code-block:: text

   rx lanes -> af_lane_lock x4 -> (af_am_lock x4, af_deskew: 40G) -> af_rx_decode
            -> af_frame_parser -> af_feed_framer -> af_trigger_table -> af_order_queue
                  |     \-> af_fcs_check -> af_verdict --(state, broadcast)--^
                  \-> af_rx_copy -> m_axis_rx
   af_order_queue -> af_tx_framer (+ host TX buffer <- s_axis_tx) -> af_tx_commit -> af_tx_lanes
   af_regs <-> AXI4-Lite, configuration, counters, latency capture

Every module of the RTL is listed below in pipeline order, with the unit it is placed in. Units
that would make long files are split into submodules.

.. list-table::
   :header-rows: 1
   :widths: 20 16 64

   * - Module
     - Placed in
     - Job
   * - ``af_t2t_top``
     - (top)
     - Places the units, drives the 16-bit cycle stamp, picks the used lanes and the link state
       for the mode, and sums the counter events.
   * - ``af_reset_sync``
     - top
     - Two-flop reset synchronizer.
   * - ``af_lane_lock``
     - top, x4
     - Lane input register, sync-header lock (64 good headers to lock, 16 bad in a window of 64
       to lose it), bit slip and the loss-of-signal timer.
   * - ``af_am_lock``
     - top, x4
     - 40GBASE-R marker lock, PCS lane number and BIP3 check of one lane.
   * - ``af_deskew``
     - top
     - 40GBASE-R deskew FIFOs of 48 blocks, alignment, lane reorder and read-out of up to two
       blocks per cycle.
   * - ``af_rx_decode``
     - top
     - Descrambler over the beat, block decode into the beat format below, the receive rules.
   * - ``af_frame_parser``
     - top
     - Frame IDs, Ethernet, VLAN and IPv4 fields, the length prediction and live count, runt and
       giant, and the causes of every frame.
   * - ``af_hdr_capture``
     - parser
     - Frame bytes 12 to 41, held so that a header field is read at any alignment.
   * - ``af_ipv4_csum``
     - parser
     - IPv4 header checksum.
   * - ``af_udp_walk``
     - parser
     - UDP port and length picked through lane selects decoded from the IPv4 header end a beat
       earlier, the UDP length check, the match of the IPv4 destination and UDP port against the
       64 groups (made once per frame, in the beat that holds the port), and for a feed frame the
       set-up of the walk and the walk beat for the feed framer.
   * - ``af_feed_walk``
     - UDP walk
     - Feed message walk, two length prefixes per beat, with the message template match on the
       type byte.
   * - ``af_fcs_check``
     - top
     - CRC-32 of every frame.
   * - ``af_verdict``
     - top
     - Verdict table of the 16 frame IDs, the broadcast, and the verdict and cause counts.
   * - ``af_feed_framer``
     - top
     - Feed packet header, sequence tracking, field extraction and the set hash.
   * - ``af_trigger_table``
     - top
     - Four ways of 1,024 sets in single-port SRAM, arm bits, compare, speculation check at fire,
       host commands.
   * - ``af_order_queue``
     - top
     - Eight fired orders in fire order, the start rule and cancels. Each entry follows its
       frame's verdict until the order's last block has been sent.
   * - ``af_tx_framer``
     - top
     - Frame selection, the line FIFO, the kept pre-read lines and 64b/66b encoding.
   * - ``af_tx_line_read``
     - TX framer
     - Line reads from the template RAM and the host TX buffer, the pre-read of lines 0 and 1,
       and the host's template RAM commands.
   * - ``af_tx_patch``
     - TX framer
     - Field patches and checksum rewrites of one 16-byte line.
   * - ``af_tx_udp_sum``
     - TX framer
     - UDP checksum sum of an order's patched fields.
   * - ``af_tx_block_write``
     - TX framer
     - Writes the start, data, FCS, terminate and idle blocks into the block stream.
   * - ``af_tx_stream``
     - block writer
     - Block stream of eight blocks, two writes and two reads per cycle.
   * - ``af_tx_crc``
     - block writer
     - CRC-32 over the patched lines.
   * - ``af_tx_tail``
     - block writer
     - The FCS, terminate and gap idle blocks that close a frame.
   * - ``af_host_tx``
     - TX framer
     - Host TX store-and-forward buffer.
   * - ``af_tx_commit``
     - top
     - The commit point between the framer and the output stage.
   * - ``af_tx_lanes``
     - top
     - Late-binding output stage, scrambler, and in 40G the block FIFO, lane distribution,
       markers and BIP.
   * - ``af_rx_copy``
     - top
     - Copy of every frame to the host through a 4 KB buffer.
   * - ``af_regs``
     - top
     - AXI4-Lite slave, configuration, flags and status.
   * - ``af_regs_tmpl``
     - registers
     - Order template descriptors, ``TD_SEQ``, and the staging registers and commands of the
       template RAM and the trigger table, with their refusals.
   * - ``af_counters``
     - registers
     - Event counters and latency capture.
   * - ``af_ram_sp``, ``af_ram_1r1w``, ``af_fifo``
     - several
     - Single-port RAM, RAM with one write and one read port, and show-ahead FIFO in flops.

Two packages go with them: ``af_pkg`` holds the sizes, constants, structs and counter indices,
and ``af_regs_pkg`` the register map decode and byte strobes.

The RAM wrappers build a memory of up to 4,096 bits from flops and tile the ASAP7 macros above
that. ``af_ram_sp`` uses ``fakeram7_256x256`` when the width is a multiple of 256 bits and
``fakeram_256x128`` otherwise, and ``af_ram_1r1w`` uses ``fakeregfile_128x64``. The design holds
17 macros. The deskew FIFOs (48 entries of 83 bits per lane) and every ``af_fifo`` stay in flops.

.. list-table::
   :header-rows: 1
   :widths: 24 16 20 40

   * - Memory
     - Words x bits
     - Wrapper
     - Macros
   * - Trigger table
     - 1,024 x 512
     - ``af_ram_sp``
     - Eight ``fakeram7_256x256``, four rows of 256 words by two columns of 256 bits.
   * - Template RAM
     - 256 x 128
     - ``af_ram_sp``
     - One ``fakeram_256x128``.
   * - Host TX buffer
     - 256 x 128
     - ``af_ram_1r1w``
     - Four ``fakeregfile_128x64``, two rows by two columns.
   * - RX copy buffer
     - 256 x 128
     - ``af_ram_1r1w``
     - Four ``fakeregfile_128x64``, two rows by two columns.

Interfaces between units
~~~~~~~~~~~~~~~~~~~~~~~~

Units pass structs from ``af_pkg`` as type parameters. The registers drive the configuration
struct ``af_dp_cfg_t``, and each unit takes the whole struct or the part it needs. Counter events
leave each unit as one bit per counter (``af_events_t``), and a unit that can see two events of
one kind in a cycle reports the second on a second vector. The top sums
the vectors of every unit into ``af_event_counts_t``, so two lanes that lose lock together, two
invalid blocks in one beat or two frames failing one check in one cycle each count. The main
structs are:

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Struct
     - From, to
     - Contents
   * - ``af_lane_blk_t``
     - lane lock to marker lock, deskew and decode
     - Registered block, valid and the cycle stamp of its arrival.
   * - ``af_am_state_t``
     - marker lock to deskew
     - Marker lock, the PCS lane number the lane carries, and whether the lane's input register
       holds a marker at its expected position.
   * - ``af_beat_t``
     - decode to parser and FCS check
     - 16 data bytes, per-byte ``keep`` of frame bytes, ``sof`` with the index of the first frame
       byte, ``close`` for a frame ended by a start ahead of it, ``eof``, ``err``, and a stamp per
       slot (an empty slot carries the other slot's stamp).
   * - ``af_pbeat_t``
     - parser to RX copy
     - The beat cut at ``MAX_FRAME``, with the frame ID of the frame it carries and, with
       ``close``, the ID of the frame that ends.
   * - ``af_parse_evt_t``
     - parser to verdict
     - ID allocation, early failure with cause, end of parsing with the final causes.
   * - ``af_fcs_res_t``
     - FCS check to verdict
     - One result per frame end.
   * - ``af_vbc_t``
     - verdict to table, queue, feed framer, RX copy
     - Verdict broadcast. The state of every ID is also exported to the table and the queue.
   * - ``af_rx_live_t``
     - parser to table and queue
     - Frame ID of the open frame and, once the prediction is known, the bytes still to come
       through its FCS.
   * - ``af_walk_t``
     - parser to feed framer
     - Beat with message positions and the matched message template of each, one stage ahead of
       extraction, with the two slot stamps of its beat.
   * - ``af_lookup_t``
     - feed framer to table
     - Set, instrument, price, quantity, frame ID, and the stamp of the slot that holds the last
       field byte. Combinational in the extract stage so the set reaches the SRAM pins in that
       cycle.
   * - ``af_tmpl_pre_t``
     - table to framer
     - Template of a candidate hit at the compare stage, which starts the pre-read of its lines 0
       and 1.
   * - ``af_fire_t``
     - table to queue, framer, output stage
     - The fire register, with ``start_ok`` when the start rule allowed the order at the compare
       stage.
   * - ``af_order_t``
     - queue to framer
     - Fired order with the descriptor fields taken at fire.
   * - ``af_txblk_t``
     - framer to commit to output stage
     - One unscrambled block with its order index, start, commit, terminate and last marks,
       FCS byte mask and stamp.
       The stream moves in two slots (slot 1 valid only with slot 0), and the taker answers in
       the same cycle with the number of blocks it took, 0 to 2, slot 0 first.

Beat format
~~~~~~~~~~~

Byte *k* of a beat (``data[k]``) is byte *k* mod 8 of slot *k* / 8, and slot 0 is earlier on the
wire. ``keep[k]`` marks frame bytes, from the destination address through the FCS. A frame's first
byte sits at byte 0 or 4 of a slot, so ``sof_idx`` is 0, 4, 8 or 12. ``eof`` marks the beat in
which a frame ends. Its last byte is the highest ``keep`` bit, or, when no ``keep`` bit is set, the
last byte of the previous beat that carried frame bytes (a terminate with zero data bytes).
``err`` marks the frame open in the beat, or ending in it, as failed by the PCS.

A start block never carries frame bytes, because the frame's first byte is always in the block
after it. So a beat never holds one frame's last byte and the next frame's first byte, and in
10GBASE-R and 25GBASE-R, with one block per beat, a beat holds at most one frame boundary. With two
slots a beat can hold two:

.. list-table::
   :header-rows: 1
   :widths: 28 24 48

   * - Slot 0, slot 1
     - Marks
     - Meaning
   * - start, data or invalid (a frame open before)
     - ``close``, ``sof`` at 8 or 12
     - The open frame ends with an error at the start block, with no bytes in this beat. The new
       frame opens in slot 1, and ``eof`` stays clear and ``err`` belongs to it.
   * - data or invalid opening a frame, then terminate or any other control block
     - ``sof`` at 0 or 4, ``eof``
     - One frame of at most 15 bytes (8 and a terminate with 7) opens and ends in the beat, and
       ``err`` is its own.
   * - terminate, start
     - ``eof``
     - The frame ends in slot 0. The next frame's first byte is in the next beat.

``close`` is set only together with ``sof``, and never together with ``eof``. The parser tags each
beat with the frame ID of the frame it carries (``fid``) and, with ``close``, the ID of the frame
that ends (``close_fid``). Every unit that follows frames takes both boundaries of such a beat in
one cycle, and beats with two boundaries can follow each other back to back.

A frame that was already closed at ``MAX_FRAME`` has ended for the parser, so the parser clears
``close`` on its tagged beat when the start that ends such a frame arrives. The tagged beat then
opens the new frame only.

Pipeline and latency
--------------------

Cycle 0 is the cycle in which the block that completes the trigger fields is at ``rx_block``.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Stage
     - 10G, 25G
     - 40G
   * - Lane input register, header check (deskew FIFO write in 40G)
     - 0
     - 0
   * - Deskew read-out
     - --
     - 1--2
   * - Descramble and decode
     - 1
     - 2--3
   * - Parser: offsets, header fields, message walk
     - 2
     - 3--4
   * - Field extract and hash, SRAM address at the macro pins
     - 3
     - 4--5
   * - SRAM read, way match, price and quantity compare, speculation check
     - 4
     - 5--6
   * - Arm test and clear, fire register
     - 5
     - 6--7
   * - Output stage takes /S/ on the next request round
     - 6--8
     - 7--13
   * - Start block at ``tx_block``
     - 7 to 9 (25G: 7 to 8)
     - 8 to 14 (8 to 13 without a TX marker round)

The macro registers its own address, so the SRAM read and the compare share one cycle. The start
block is a constant, and the fire register drives it straight into the output stage. The template
RAM read starts from the compare stage, because the template index is in the table entry, so the
first data beat is ready one cycle after the fire. At 25GBASE-R about one cycle in 43 has no
request, and a start block due in that cycle leaves one cycle later, at 8. The requirement is 16
cycles in every mode. ``test-top-latency-10g`` measures 7 to 9 cycles, ``test-top-latency-25g`` 7
and ``test-top-latency-fast-40g`` 8 to 13, and ``make latency-sweep-40g`` reaches 14 for these
orders over its eight seeds.

The decode stage handles two blocks in one cycle without putting slot 1 behind slot 0. Slot 1 is
descrambled and classified both with the history that slot 0's block leaves and with the held
history, and slot 0's valid picks one. Its effect on the frame state is worked out for each state
that slot 0 can leave, and slot 0's result picks one. The FCS check advances the held remainder by
every byte count at once and picks the initial value for a frame start only after those products,
so the start mark stays off the deep XOR trees. The byte count is read from the first and last
frame byte of the beat.

In 40GBASE-R the start block of a fast-path order normally waits in the output stage's block FIFO
for the two blocks of lead that the start rule asks for (see Transmit). The framer's first two data
blocks reach the FIFO one and two cycles after the fire, so the lead is there for the round two
cycles after the fire. Two cases send the start block earlier. A frame of whole lines (a template
length that is a multiple of 16) is written at two blocks per cycle to its end, so its start block
can go out in the round one cycle after the fire. When the next round is a marker round, the start
block goes out in the fire cycle's own round. The worst case is a round just before the fire
followed by a marker round, which puts the start block at cycle 14. Without a TX marker round in
the way the start block is at ``tx_block`` by cycle 13.

An order whose trigger frame has already passed when it fires starts at once, because the start
rule allows it. With the 40G margin this is the usual case for short templates, because the
frame's pass often comes before the fire. An order still deferred at its fire starts in the cycle
of its frame's pass from the lines the framer read for it at the fire. For the 60-byte orders of
``test-top-latency-40g``, which the margin holds at their fire unless the frame has passed, the
test measures 8 to 13 cycles and ``make latency-sweep-40g`` 8 to 16.

Frames and verdicts
-------------------

Receive rules
~~~~~~~~~~~~~

The link must be up and the datapath enabled for frames to be received. In 10GBASE-R and 25GBASE-R
the link is up while lane 0 holds block lock, and in 40GBASE-R as the 40GBASE-R section gives. The
descrambler takes every valid block of lane 0 whether or not the lane is locked, so the first
block after lock is descrambled correctly. In 40GBASE-R it takes the read-out stream, slot 0
before slot 1. On leaving 40GBASE-R it still holds the last block it took before the change, so
the first lane 0 block after it is descrambled with a stale history and can count in
``BLOCK_TYPE``. Only blocks that arrive while the link is up are decoded, and their invalid blocks
count whether or not the datapath is enabled. Blocks are decoded as in IEEE 802.3 Clause 49, slot
by slot:

* A start block (type 0x78 with /S/ in lane 0, or 0x33 and 0x66 with /S/ in lane 4) opens a frame.
  The seven bytes after /S/ are preamble and SFD and are not checked. The frame's first byte is
  the byte after them, at byte 0 or 4 of the next block.
* A data block adds its eight bytes. A terminate block (0x87, 0x99, 0xAA, 0xB4, 0xCC, 0xD2, 0xE1,
  0xFF) adds its 0 to 7 data bytes and ends the frame.
* An invalid block (a sync header of 00 or 11, a control block of an unknown type, or a control
  code that is neither /I/ nor /E/ where an idle or terminate block carries control codes) inside
  a frame marks the frame failed and adds its eight descrambled bytes. It is counted in
  ``SYNC_HDR`` or ``BLOCK_TYPE`` whether or not a frame is open.
* Any other control block (idle, ordered set, error) inside a frame closes it with an error. A
  start block inside a frame closes it with an error and opens the next. Each counts in
  ``SEQUENCE``.
* Link loss (lock loss on lane 0, loss of signal, or in 40GBASE-R any loss of alignment), or
  clearing ``ENABLE``, closes an open frame with an error.
* A frame that reaches ``MAX_FRAME`` bytes while more bytes follow is closed at exactly
  ``MAX_FRAME`` bytes and fails as a giant. The bytes up to the next start are ignored. Each frame
  uses the ``MAX_FRAME`` value in force when it opened.
* A start whose frame closes before its first byte has arrived opens nothing. So a terminate
  directly after a start opens nothing whatever data bytes it carries, its bytes are dropped, and
  no counter moves. An invalid block directly after a start opens the frame
  with its bytes, as a data block would, and fails it.
* Lock state travels with each block. The block that completes block lock is not decoded, and in
  10GBASE-R and 25GBASE-R the block whose header loses it still is. In 40GBASE-R that block is not
  decoded, because the lane's lock, and with it the link, has fallen by the time it reaches the
  decoder.

A frame is *opened* when its first byte arrives, and the parser then gives it a 4-bit frame ID.
IDs are given in sequence, 0 after reset and then one more than the previous frame's modulo 16, so
the FCS check can follow them without a port from the parser. Every opened frame gets exactly one
verdict, whichever way it ends.

Frame checks
~~~~~~~~~~~~

The parser reads, at any alignment in the beat:

* the Ethernet header, with up to two VLAN tags (type 0x8100 or 0x88A8), giving the L2 header
  length *H* = 14 + 4 *T* for *T* tags;
* for type 0x0800, the IPv4 header at *H*: version, IHL, total length, flags and fragment offset,
  protocol, destination address and options up to IHL x 4 bytes;
* for protocol 17 in an unfragmented datagram (MF clear and offset zero), the UDP header at
  *H* + 4 IHL.

The verdict is pass only if none of these causes holds:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Cause
     - Rule
   * - PCS
     - An invalid block inside the frame, or the frame closed with an error.
   * - FCS
     - The last four bytes are not the CRC-32 of the others (IEEE 802.3, least significant byte
       first).
   * - IP header
     - IPv4 frame with version not 4, IHL under 5, total length under 4 IHL, or a header whose
       ones'-complement sum over 4 IHL bytes is not 0xFFFF.
   * - Length
     - IPv4 frame whose length *N* (with FCS) breaks the prediction below, or that ends before its
       IPv4 header is complete.
   * - Runt
     - *N* under 64.
   * - Giant
     - The frame was closed at ``MAX_FRAME``.
   * - UDP length
     - UDP datagram whose UDP length is not the IP total length minus 4 IHL.

The prediction is *P* = *H* + IP total length + 4 and *E* = max(64, *P*). A frame passes the length
check when *N* = *E*. A tagged frame short enough to have been padded before it was tagged also
passes when *P* < 64 + 4 *T* and *E* <= *N* <= 64 + 4 *T*, because a switch may add a tag without
removing the padding. Every longer frame must match exactly.

Each failing check counts once in its own counter when the frame is known bad for that cause, so
one frame can move several counters, and ``RX_FAIL`` counts the frame once. The parser reports each
cause once as it becomes known and again in the frame's final set, and the verdict counts it from
one of the two, never both.

A frame that a ``close`` ends is judged as if a terminate with no data bytes had followed its last
beat, so it fails PCS and can also fail runt and length. Its bad event would share the cycle with
the new frame's (an ``err`` in that beat), so these last causes go out in its final set only, with
the done event in the same cycle. The new frame's allocation comes in that cycle too.

The live count becomes known one beat after the beat that completes the IP total length, because
the prediction is registered. After the frame ends the live count reads closed, with the frame ID
kept.

Verdict timing
~~~~~~~~~~~~~~

Fail is broadcast as soon as any cause is known, and it is final. Pass is broadcast at most *V*
cycles after the cycle in which the block that ends the frame (the terminate, or the block that
closes it) is at ``rx_block``, with *V* = 5 in 10GBASE-R and 25GBASE-R and *V* = 6 in 40GBASE-R,
where it is counted from the block's stamp as the deskew gives it. The verdict table keeps the
state of the last 16 IDs (free, pending, pass, fail) and broadcasts each verdict once.

The FCS check takes one beat per cycle and gives its result one cycle after the beat leaves the
decoder, in the same cycle as the parser's done event for the frame. The broadcast follows one
cycle later, so pass leaves two cycles after the beat that ends the frame leaves the decoder. That
is 4 cycles after the ending block is at ``rx_block`` in 10GBASE-R and 25GBASE-R. In 40GBASE-R the
deskew read-out adds one cycle, or two when the read-out is still busy with the blocks before the
ending block, which gives 5 or 6. Because each receive lane's blocks are at least two cycles apart,
rounds complete at least two cycles apart and the read-out, at two blocks per cycle, is never more
than one cycle behind. The margin for 40GBASE-R (see Margin *M*) allows for both read-out
cycles.

A beat with ``close`` can make two verdicts known in one cycle: the closed frame's, from its done
event, and the new frame's, from an early failure in its first beat. Both states change in that
cycle, and both verdicts and their causes count in that cycle, the second of a kind on the second
event vector. The broadcast carries one ID per cycle, so the second fail goes out one cycle later.
A pass is never held back, because it needs the frame's done event and the parser gives one per
cycle. A held-back fail goes ahead of a fail that becomes known in its cycle, so no fail waits more
than one cycle.

Triggers
--------

Feed format
~~~~~~~~~~~

A feed frame is an IPv4 UDP datagram that passes the IP header and UDP length checks, is not a
fragment, and matches an enabled group by IPv4 destination and UDP destination port. Fields are
little-endian. The UDP payload (UDP length minus 8 bytes) starts with an 8-byte packet header:
channel (u8, below 64), flags (u8), message count (u16) and the sequence number of the first
message (u32). A payload under 8 bytes or a channel of 64 or more counts in ``FEED_HEADER`` and the
datagram is ignored.

Messages follow from payload offset 8. Each starts with its length (u16, the whole message) and a
type byte. The walk follows the lengths to the payload end, ignoring any Ethernet padding:

* a length under 8 counts in ``FEED_SHORT`` and ends the walk;
* a message, or a length field, that runs past the payload end counts in ``FEED_TRUNC`` and ends
  the walk, which is known as soon as its length is read;
* a message whose type matches an enabled message template (the lowest index if several) and whose
  fields end inside it counts in ``MSG_MATCH`` and is looked up;
* a matched message whose fields run past its length counts in ``FEED_OVERRUN`` and is skipped.

The block cannot tell a frame's FCS from its payload before the frame ends, so headers, length
fields and messages are read from the bytes as they arrive. In a frame that ends early, a UDP or
packet header, a length field or a message that reaches into the last four bytes is read from them
as from any other frame bytes.

Fields are the instrument ID (u32), the price (s64) and the quantity (u32) at the template's
offsets from the message start. Every field starts at offset 3 or more and the fields do not
overlap, so a triggering message is at least 19 bytes, the last field of one message ends at
least 16 bytes after the last field of the one before, and at most one lookup completes per beat.

The walk reads two length prefixes per beat in every mode, which keeps up with 8-byte messages
back to back in 16-byte beats. Two matched messages of 8 to 18 bytes can then overrun in the same
beat, and each counts in ``FEED_OVERRUN``.

The walk works out each length for every lane of the beat at once, and the lane of the next
length, decoded from registers, picks one, so the beat's data meets only compares and picks. The
positions move on every length whose two bytes are in the beat, even one that ends the walk, and
the checks against the payload end and the 8-byte minimum decide only the walk flag, the pending
type and the message flags. A walk that has stopped never reads its positions again, because only
a start of frame starts it anew. The next start is registered relative to the beat it was found
in, beside that beat's byte count and payload offset, and the next beat subtracts the count and
adds the offset from registers. The count waits on the keep, so this keeps it off the walk's
paths. The payload end is registered relative to the next beat, so each lane's room follows from
it by a constant step. In the first walk beat, payload offset 8 comes from the parser's registers,
the UDP length is picked at the lane they give, and only the low five bits of the payload end wait
on the byte count. A UDP length under 8 gives the walk an empty payload, as it gives the parser a
payload length of zero.

Sequence tracking
~~~~~~~~~~~~~~~~~

Sequence tracking only observes and never stops a trigger. It updates a channel two cycles after
the pass broadcast. When a feed frame with a valid header
gets a pass verdict, its channel's expected number *X* is compared with the frame's sequence
number *S* by the signed 32-bit difference *d* = *S* - *X*. On a channel's first passed frame after
reset or clear, *X* is set to *S* + count and nothing is counted. Otherwise *d* > 0 counts in
``SEQ_GAP``, *d* < 0 counts in ``SEQ_DUP``, and *X* becomes *S* + count if that is later than *X*
by the same signed difference. A failed frame changes nothing.
The expected number of the passing frame's channel is read in the pass cycle, and a write to that
channel in the same cycle is taken over, so the compare in the next cycle starts from a register.

Table and fire rule
~~~~~~~~~~~~~~~~~~~

Entries are 128 bits (``af_entry_t``): valid, sense, template, quantity (u24), instrument ID and a
signed 64-bit threshold. The set is ``id[9:0] ^ id[19:10] ^ id[29:20] ^ id[31:30]``. A lookup reads
the four ways of its set, and the lowest valid way whose instrument ID matches is the hit. Every
lookup counts in ``LOOKUPS``. The hit fires an order when all of these hold:

* its arm bit is set;
* the price meets the threshold by the sense (price <= threshold for sense 0, price >= threshold
  for sense 1, signed);
* the message quantity is at least the entry quantity;
* the entry's order template is enabled;
* the trigger frame is not known bad;
* the order queue has room.

A hit that meets the first four conditions but does not fire keeps its arm and counts once, in
``TRIG_BAD`` if its frame is known bad, whatever the queue's room, and otherwise in
``QUEUE_FULL``. A hit that fails any of the first four counts in neither. A fire clears the arm in
the same cycle as the test. An arm consumed by an order that is later killed or cancelled stays
clear until the host arms it again. The order's quantity is the entry quantity.

*Known bad* at fire covers every cause found in a block up to and including the one that completed
the trigger fields. A cause found in a later block may or may not stop the fire. If the fire goes
ahead, the order is killed or cancelled.

Orders
------

Queue and start rule
~~~~~~~~~~~~~~~~~~~~

Fired orders wait in the order queue and start in fire order. Each entry holds its order's verdict
state: it copies its frame's state when it is written (a broadcast in that cycle included), follows
the broadcasts for its ID until it holds pass or fail, and is forced to fail if the parser gives
its ID to a new frame while it is still pending. The entry keeps the state until the order's last
block has been sent.

Let *R* be the bytes of the trigger frame still to come through its FCS (from the live count
against the prediction; zero once the frame has ended), *F* the order's bytes before its FCS
(8 + ``LENGTH``), and *M* the margin register of the mode. The head of the queue starts when
*R* + *M* <= *F* or its state is pass, and it holds the queue while it waits. The fire stage
evaluates the rule too, with the trigger frame's state as the queue copies it, so an order that
fits, or whose frame has already passed, starts at once. An order whose state becomes fail
before it starts is dropped and counted in ``CANCEL``. Clearing ``ENABLE`` cancels every order that
has not started.

The queue evaluates the rule for every entry from the previous cycle's live count and margin, so a
deferred start can come one cycle after the rule allows it but never before. Cancelled orders
leave from the head one per cycle, so each one counts in ``CANCEL``.

Host frames are sent only when no order is queued, and frames switch only at frame boundaries.

Margin *M*
~~~~~~~~~~

*M* must cover everything between the start decision and the commit read. Take 10GBASE-R, where the
port moves *b* = 3.125 bytes per cycle in both directions. When the start decision is taken in
cycle *t*, the live count reflects a block that was at ``rx_block`` at least two cycles earlier.
The live count is at the parser output three cycles after its block was at ``rx_block``, so the lag
is three at the table's compare stage and four in the queue, which registers the rule. A longer lag
only brings the FCS earlier, so we take two. The last FCS byte arrives *R* / *b* cycles after that
block, and when it ends a block it is followed by a terminate with zero data bytes, 8 / *b* cycles
later. Pass is then broadcast within *V* = 5 cycles, and the commit stage passes a same-cycle
broadcast straight through. On the transmit side the start block leaves at the earliest one cycle
after the decision, and the block that holds the first FCS byte is requested after at least *F* - 7
bytes have been sent. With one cycle of RX valid jitter and one of TX request jitter, a good order
is never killed when

*R* + 8 + 7 + *b* (*V* - 2 - 1 + 2) <= *F*,

which gives *M* >= 15 + 4 *b*: 27.5 bytes at 10G and 46.3 bytes at 25G (*b* = 7.8125). The reset
values 32 and 64 round these up. In 40GBASE-R (*b* = 12.5) the deskew adds up to two cycles to the
RX pipeline and a received marker round delays the last block by one more round (2.6 cycles), so
*M* >= 15 + 8.6 *b* = 122.5, and the reset value is 128. Clock tolerance of 200 ppm moves less than
one byte over the longest template. A smaller *M* starts orders earlier and lets some good orders
be killed. It never lets a bad order through, because the commit rule kills any order whose state
is not pass.

Building the order
~~~~~~~~~~~~~~~~~~

An order is the template's ``LENGTH`` bytes with these fields patched:

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Field
     - Where
     - Value
   * - Price
     - ``PRICE_OFF``
     - The message price, 8 bytes little-endian.
   * - Quantity
     - ``QTY_OFF``
     - The entry quantity, zero-extended to 4 bytes little-endian.
   * - Instrument ID
     - ``INSTR_OFF``
     - The message instrument ID, 4 bytes little-endian.
   * - IP identification
     - ``IP_OFF`` + 4
     - The port's 16-bit counter, big-endian.
   * - Client sequence number
     - ``SEQ_OFF``
     - ``TD_SEQ`` of the template, 4 bytes little-endian.

The IP identification counter (reset 0) and the template's ``TD_SEQ`` both advance by one for
every order that starts, killed or not, so numbers are never reused. A disabled patch leaves the
template bytes as they are.

Checksums are adjusted in ones'-complement arithmetic. The template holds zero in every patch
field, so for a header checksum *C* the new one is ~(~*C* + *W*), where *W* is the ones'-complement
sum of the new field words (RFC 1624 with the old value zero). The IPv4 header checksum at
``IP_OFF`` + 10 takes the IP identification. The UDP checksum at ``UDP_OFF`` + 6 takes the price,
quantity, instrument ID and sequence number. Words are 16 bits, big-endian, aligned to the header
start, so a field byte at frame offset *x* is the high byte of its word when *x* - ``UDP_OFF`` is
even and the low byte when it is odd. A field at an odd offset therefore contributes its bytes
swapped. A UDP checksum of zero in the template means none and is sent as zero. A computed zero is
sent as 0xFFFF.

Block sequence
~~~~~~~~~~~~~~

Every TX frame, order or host, is encoded with the start in lane 0:

#. the start block 0x78 with six 0x55 bytes and 0xD5;
#. data blocks with the frame bytes and then the FCS (the CRC-32 of the frame, least significant
   byte first), eight bytes each;
#. the terminate block T\ *k* with the last *k* = (*L* + 4) mod 8 bytes (T0 when the data blocks
   end exactly);
#. idle blocks: one after T0 to T4 and two after T5 to T7 before the next start, which keeps the
   gap from /T/ to /S/ at 12 bytes or more.

Blocks are scrambled with 1 + x^39 + x^58 over the payload (the state starts at all ones after
reset and runs over every block). The output stage sends an idle block when it has nothing else.

Block stream
~~~~~~~~~~~~

The framer reads one 16-byte line per cycle from the template RAM or the host TX buffer, patches
it and writes its two data blocks into a block stream of eight blocks. The commit point and the
output stage take up to two blocks per cycle from it. A queued order or a host frame writes its
own start block, one cycle after it is chosen at the earliest, and its first data blocks follow
one cycle later. A fast-path order has two data blocks in the stream in the cycle after the fire
and two more in the cycle after that. A fast start is taken only while the stream is empty and
no idle of the gap is still owed, because the output stage inserts that start block itself and it
must not overtake the blocks of an earlier frame. In 40GBASE-R the framer tells the output stage,
with the fast start, that the first two data blocks follow in the next cycle (``fast_data_next``)
and whether the frame is made of whole lines and so comes at two blocks per cycle to its terminate
block (``fast_full_rate``).

In 40GBASE-R the FCS and terminate blocks go in the cycle after the frame's last line. When the
last line holds fewer than eight bytes, the line before it writes its second block one cycle late,
so from its first data block to its terminate the frame goes in at one block per cycle or more. A
frame in the stream is therefore never starved, whatever the taker asks for. From the cycle its
first data block is taken until its last block is taken, slot 0 always holds one of its blocks,
and slot 1 does too once the frame's last block is in the stream, unless slot 0 holds that last
block. The next frame can be chosen in the cycle the FCS and terminate go in, so its start block
follows the gap's last idle at once, and back-to-back frames of 60 bytes keep up with the line
rate. Host frames follow each other like orders.

The 40GBASE-R margin defers an order at its fire unless its frame has already passed, and the queue
then starts it a cycle or two later, once its trigger frame has passed. For that case the framer
keeps the pre-read lines 0 and 1 while the fired order waits at the head of the queue and no new
fire comes. When the queue starts it, the order starts from them as on the fast path:
``fast_start`` is raised in that cycle, the output stage sends the start block with the stamp still
held in the fire register, and two data blocks are in the stream in the next cycle. The order
carries the ``TD_SEQ`` of the cycle it starts in, so the framer takes its UDP checksum sum again in
every cycle the lines are kept. A new fire, or the order leaving the queue unstarted, drops the two
lines over two cycles. No frame is chosen in the first of them, and the queue's head can start in
the second the usual way.

In 10GBASE-R and 25GBASE-R the output stage takes one block per request, so the framer has no
need to hurry, and the cycle it becomes free decides when the queue starts or cancels the next
order. The FCS and terminate go in three cycles after the last line, the next frame is chosen
only once the gap's idles are in the stream, and a host frame only once the stream has drained,
so an order fired meanwhile does not wait behind it. The guarantee above then holds for a taker
of at most one block per cycle.

Commit rule and killed orders
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The commit stage sits at the input of the output stage. When it takes the block that holds an
order's first FCS byte, it reads the order's state from its queue entry, with a verdict broadcast
in that cycle passed straight through. Pass sends the rest of the frame as built. Pending or fail
kills the order:

* every FCS byte from that block on is inverted;
* the block that would carry /T/ is replaced by the error block (type 0x1E, eight /E/ codes), so
  any FCS bytes it would have held are not sent;
* the idle blocks that follow are unchanged.

For example a 60-byte template has its FCS in the eighth data block and a T0 block after it. Killed,
the eighth data block leaves with its four FCS bytes inverted and the T0 block becomes an error
block. A 64-byte template has its whole FCS in a T4 block, which becomes an error block. The
decision is latched for the rest of the frame, and ``KILL`` or ``ORDER_GOOD`` counts the order when
its last block leaves.

The stream reaches the commit stage in two slots, so the commit block, the rest of the FCS and the
terminate block can sit in either slot, together in one cycle or spread over two. The decision
taken at the commit block, with that cycle's broadcast, applies to a block of the same order in
slot 1 of the same cycle as well as to every later one. An order's last block is followed by at
least a start block before another order's last block, so at most one order ends per cycle.

Because a late verdict kills the order, the speculation rule needs no timer. The prediction only
decides how often good orders survive, never whether bad ones escape.

Host TX
-------

Host frames are buffered whole in a 4,096-byte store-and-forward buffer, padded with zeros to 60
bytes and given an FCS. Frames over ``HOST_TX_CAP`` or aborted are dropped whole. Because the cap
and ``MAX_FRAME`` saturate at 2,048 bytes, the buffers always hold a whole frame. The rules for the
enable bit and for reset are in the interface document.

RX copy
-------

The copy unit repacks each frame to 16-byte lines from byte 0 and stores it whole in a buffer of
256 lines. A frame is streamed to the host once it has ended, its last line is written and its
verdict has arrived, and the verdict sets ``tuser[0]`` on its last beat. Lines are read from the
buffer into a four-line output queue in front of ``m_axis_rx``, and the free lines and the waiting
frames are counted against the buffer's read pointer. A frame is admitted at its first byte by the
rule of the interface document (RX copy master), so a copied frame is not cut for lack of room.

A beat with ``close`` ends one frame and opens the next. The ended frame's last partial line is
written first and counts in the room test of the new frame, whose bytes start a new line at byte
0. A frame that opens and ends in one beat takes one line. One beat opens at most one frame, so
``COPY_FRAMES`` and ``COPY_DROP`` count at most once per cycle.

The packing decisions (admission, fit and line count) are registered before the bytes are merged
into lines, which keeps them off the wide multiplexers. A line is written to the buffer three
cycles after its beat leaves the parser at the earliest.

The copy reads ``MAX_FRAME`` one cycle after the parser. If the register is lowered in between, a
frame can outgrow the room reserved for it. The copy then keeps the beats that fit, leaves out the
rest of the frame and flags it failed.

40GBASE-R
---------

In 40GBASE-R the four lanes carry one stream of blocks dealt out in turn, PCS lane 0 first, and
every lane sends an alignment marker in place of one block at a fixed interval. The receive side
finds each lane's markers, learns which PCS lane the physical lane carries, lines the four lanes up
again and hands the decoder up to two blocks per cycle. The transmit side deals out its blocks and
inserts markers the same way.

Markers
~~~~~~~

A marker is a control block (sync header 01) whose payload holds the PCS lane's three marker bytes
M0, M1 and M2 from ``AM_MARKER``, their inverses, BIP3 and BIP7. With *p* = ``AM_BIP_POS`` [1:0],
BIP3 sits at payload byte *p* and BIP7 = ~BIP3 at byte *p* + 4. M0, M1 and M2 fill the other bytes
of 0 to 3 in order, and ~M0, ~M1 and ~M2 fill the other bytes of 4 to 7 in order. With the reset
value *p* = 3 this is the layout of IEEE 802.3 Clause 82. A block *matches* marker *l* when its
header is 01 and its six marker bytes equal those of PCS lane *l*. Markers are neither scrambled nor
descrambled, and each lane sends one every ``AM_INTERVAL`` + 1 blocks, with ``AM_INTERVAL`` data
blocks between.

BIP3 of a marker is the even parity over the lane's blocks from the previous marker, that marker
included, up to the new one, sync headers included, as IEEE 802.3 Clause 82 defines it. Bit *i* of
BIP3 covers block bits 2 + *i*, 10 + *i*, 18 + *i* and so on up to bit 65, where block bit 0 is the
first sync header bit, and sync header bits 0 and 1 are folded into BIP3 bits 3 and 4.

Marker lock
~~~~~~~~~~~

Each lane's ``af_am_lock`` counts the lane's valid blocks while the lane holds block lock in
40GBASE-R. A block that matches any marker *l* starts a candidate (the lowest *l* if it matches
several). The blocks in between are not looked at. If the block ``AM_INTERVAL`` + 1 valid blocks
later matches the same marker, the lane gains marker lock on PCS lane *l*. If not, the search
starts again, and that block can start a new candidate.

With lock held, every block at the marker position is a marker slot, whether it matches or not.
The block that gains lock is not a slot, so the first slot is ``AM_INTERVAL`` + 1 valid blocks
after it. The unit flags a slot to the deskew in the same cycle as the block is in the lane input
register, while lock and the PCS lane number are registered. A slot that matches the lane's marker
clears the miss count, and one that does not adds one to it. The fourth miss in a row drops marker
lock and counts in ``AM_LOCK_LOSS``, and that slot can start a new candidate. Block lock loss, or
leaving 40GBASE-R, drops marker lock without counting.

At every matching marker slot whose previous marker slot was also seen in lock, the lane compares
the received BIP3 with the one it computed, and a mismatch counts in ``BIP[l]`` of its PCS lane.
The first comparison after lock is therefore made at the second slot. BIP7 is not checked.

Deskew and read-out
~~~~~~~~~~~~~~~~~~~

``af_deskew`` holds one FIFO of 48 blocks per physical lane, written from the lane input
register. Marker slots are never written, so a marker round costs no read-out cycle. Alignment
starts once all four lanes hold marker lock on four different PCS lanes. Each lane's FIFO then
stores the blocks after its next marker slot, so every FIFO starts with the same round. The cycle
after the last lane's marker slot was in the lane input register, the lanes are aligned,
``STATUS.ALIGNED`` rises and read-out starts. Up to 32 blocks of skew between lanes are absorbed.
The lanes of one link come from one transmit clock, so the other 16 entries only take the jitter
of the gaps between lanes and the read-out delay. A steady rate difference adds skew without
limit. At 200 ppm the spare entries last about 80,000 blocks per lane (some 200,000 cycles), after
which a FIFO overflows and the lanes realign.

Read-out runs in PCS lane order whatever the physical lane order, up to two blocks per cycle in
slot order, and a block never waits to fill a beat. A block leaves once it is in its FIFO or in the
lane input register and every block before it has left. Let *a* be the cycle a block was in the
lane input register and *d* the cycle the block before it reached the decoder's input. The block
joins that beat in slot 1 if *a* + 1 <= *d* and the block before it is in slot 0. Otherwise it is
in slot 0 in cycle max(*a* + 1, *d* + 1). The first block after alignment is PCS lane 0 of the
round after the markers, and it can leave in the cycle after ``ALIGNED`` rises.

For example, with the lane of PCS lane 3 a few blocks behind, the PCS lane 2 block of a round
leaves in the cycle after it arrives, alone in slot 0 if the PCS lane 3 block is not there yet.
It does not wait for its neighbour, so a trigger that completes on PCS lane 2 is not held by the
lagging lane. When the four blocks of a round arrive together they leave in two beats, PCS lanes 0
and 1 first.

Each block read out carries as its stamp the latest arrival among itself and every block read
out before it since alignment, which is what the latency target counts from. Stamps wrap, so one
stamp is later than another when their 16-bit difference is below 32,768.

Each lane marks the first block it writes after a marker slot. The four blocks of a round must
agree on the mark, because the lanes pass their markers in the same round. A round that does not
is a marker round that is not whole.

Alignment is lost, and the FIFOs are flushed, when any lane loses block lock or marker lock, when
two lanes report the same PCS lane, when a block arrives at a FIFO that holds 48 blocks (more skew
than it holds), or when a round at the head is not whole. No block leaves in the cycle the loss is
found. ``ALIGN_LOSS`` counts when ``ALIGNED`` falls, and leaving 40GBASE-R clears alignment
without counting. Alignment then starts again with whatever skew the lanes now have.

An attempt that began while the markers of one round were still arriving would start the lanes that
had already passed theirs one round late. So an attempt starts only when every lane, or no lane, has
had a marker slot within its last 40 blocks. The block that gains marker lock counts as a slot here,
and so does every block of a lane out of marker lock. Because 40 blocks is more than the skew, all
four lanes then wait for markers of the same round. When the lane that lags most gains marker
lock last, the other lanes passed their markers fewer than 40 blocks earlier, so the attempt starts
at once on the right round. When another lane is last, the lagging lane is ``AM_INTERVAL`` + 1
minus the skew blocks past its own marker, and the attempt waits for its next marker only if that
is 40 or more. This gives the bound of the ``AM_INTERVAL`` register in the interface document.
Below it the lanes can align a round apart, and the round check cannot see this, because every
lane marks the block after its own marker. A FIFO that overflows during an attempt ends it, and
``ALIGN_LOSS`` counts that too.

The link is up in 40GBASE-R when all four lanes hold block lock and marker lock and the lanes are
aligned. When it goes down, an open frame is closed with an error as in the other modes. After
alignment the decoder uses the first block read out only to load its descrambler, because the
block before it in the stream was dropped with the FIFOs, and treats it as an idle.

Transmit
~~~~~~~~

In 40GBASE-R the four lanes request in the same cycle, at least two cycles apart, and
``af_tx_lanes`` answers each request round one cycle later with four blocks in PCS lane order, PCS
lane *l* on lane *l*. The blocks wait in an eight-entry block FIFO, which takes two blocks per
cycle from the commit point while three entries are free, and one while two are. The start block of
a fast-path order is written into the FIFO in its ``fast_start`` cycle, behind any blocks taken in
that cycle, and the third free entry keeps room for it. Every cycle the next round is built from
the FIFO head and scrambled as one stream, PCS lane 0 first, with the state carried from round to
round, so a request only loads the lane registers.

Every ``AM_INTERVAL`` + 1 rounds a marker round is sent instead, each lane with its own marker and
BIP3 over its blocks since its previous marker. BIP3 is gathered from the lane registers in the
cycle after each round, which is in time because rounds are two cycles apart. The first round
after the output stage enters 40GBASE-R is a marker round, with BIP3 zero. Markers take no data and
leave the scrambler alone, so a marker round only delays what follows. A marker round carries the
``AM_MARKER`` and ``AM_BIP_POS`` values in force in the cycle of its request, and follows the
``AM_INTERVAL`` value of the cycle before its request. After an ``AM_INTERVAL`` write the next
marker round therefore comes once the data rounds since the previous one reach the new value. If
they already have, it comes in the second round after the write takes effect at the latest. A
round requested in the first cycle after the write takes effect still follows the old value, so a
raise that lands there can leave one more marker at the old spacing.

Between frames the stream's idles are sent as they come, and an idle fills any position the FIFO
cannot. A start block in position *k* of a round goes out only with 5 - *k* blocks of its frame
behind it in the FIFO. That fills the rest of its round and leaves two blocks of lead. The lead
covers the framer's cycles that write a single block near a frame's end (a part-filled last line,
and the FCS and terminate blocks) while rounds come two cycles apart, so inside a frame every round
finds its four blocks ready and a frame is never broken by an idle at any lane rate. If the blocks
are not there, the start takes a later position with idles before it, or the next round.

A fast-path start block can go out with less lead, because the framer's timing after a fast start
is known. Its first two data blocks are taken in the cycle after the fast start, and in that
cycle's round they count as the lead when the frame comes at two blocks per cycle to its end, or
when the next round is a marker round. In the second case the marker round holds the next data
round off by the two cycles that the lead stands for. For the same reason a fast start in a round
whose successor is a marker round sends its start block at once, in position 3 of a round that is
otherwise idle, and the start block is never written into the FIFO.

For example, a 256-byte order fires in a cycle with no request, and the next round comes one cycle
later. Its start block is alone in the FIFO, and its first two data blocks are being taken, so the
round sends idle, idle, idle and the start, and the next round continues from the first data block.

For example, if a queued order's start block reaches the FIFO head with three of its data blocks
behind it, position 2 is the first that has its lead, so the round sends idle, idle, the start and
the first data block, and the next round continues from the second data block.

Counters
--------

The interface document lists every counter with the event that moves it. Counters are 32 bits,
wrap, and are cleared together by ``CMD.CNT_CLEAR``.
