Alford-T2T interface
====================

Alford-T2T connects to one Ethernet port through four 64b/66b lane interfaces, to the host through
two AXI4-Stream interfaces and an AXI4-Lite register slave, and runs on one clock. This document
gives everything that is seen at those ports and registers. A verifier should be able to build a
reference model from it alone. How the block reaches that behaviour is in the design document.

Clock and reset
---------------

Every port is synchronous to ``clk`` (400 MHz nominal). ``rst_n`` is asynchronous and active low.
It is released inside the block through a two-flop synchronizer, so the block is *in reset* while
``rst_n`` is low and for the two rising edges of ``clk`` that follow its release. The first cycle
after reset is the third cycle in which ``rst_n`` is sampled high.

A reset clears all state and every register. The template RAM is not cleared, and its contents
are undefined after a reset, so software writes every template it enables again. While the block
is in reset:

* ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``, ``s_axil_bvalid`` and
  ``s_axil_rvalid`` are low, so no register transfer is accepted.
* ``m_axis_rx_tvalid`` and ``s_axis_tx_tready`` are low.
* ``rx_slip`` is low on every lane.
* every TX lane still answers each ``tx_ready`` one cycle later with ``tx_valid`` high, carrying
  the error block (control block type 0x1E, eight /E/ characters) unscrambled, so that an order cut
  by the reset is seen as errored at the far end. A request made in the last cycle of reset is
  answered with the error block in the first cycle after it.

In the first cycle after reset every register holds its reset value, the datapath is disabled, the
TX lanes answer requests made from that cycle on with idle blocks, and every AXI channel can
complete a transfer presented in that cycle. A master may assert ``valid`` during reset and hold
it, and the transfer completes after reset like any other.

Ports
-----

Lane ports
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Port
     - Dir
     - Description
   * - ``rx_block[3:0][65:0]``
     - in
     - One block per lane. Bit 0 is first on the wire. Bits 1:0 are the sync header: 2'b10 (bit 0
       low, bit 1 high) marks a data block, 2'b01 a control block. Bits 65:2 are the scrambled
       payload, payload byte *k* in bits 8k+9:8k+2.
   * - ``rx_valid[3:0]``
     - in
     - The lane's block is valid this cycle. At most one block per lane per cycle, and in
       40GBASE-R two valid blocks of one lane are at least two cycles apart.
   * - ``rx_slip[3:0]``
     - out
     - One-cycle request to the lane's gearbox to slip one bit. After a slip the lane ignores
       four valid blocks before it tests headers again. A valid block at ``rx_block`` in the cycle
       of the pulse is the first of the four. In 10GBASE-R and 25GBASE-R lanes 1 to 3 do not
       slip, except that a slip decided in the last cycle of 40GBASE-R (the cycle in which
       ``bvalid`` of the ``MODE`` write rises) still pulses in the first cycle of the new mode.
   * - ``tx_ready[3:0]``
     - in
     - Block request from the lane's TX gearbox. In 40GBASE-R the four requests arrive in the
       same cycle. In 10GBASE-R and 40GBASE-R two requests of one lane are at least two cycles apart
       (0.39 requests per cycle), and in 25GBASE-R they can come in adjacent cycles. From a
       ``MODE`` write until the transmit side can have taken the new mode (see Enable and mode),
       the requests must meet the rules of both the old and the new mode.
   * - ``tx_block[3:0][65:0]``
     - out
     - The block answering the request of the previous cycle, in the same bit order as
       ``rx_block``.
   * - ``tx_valid[3:0]``
     - out
     - ``tx_ready`` delayed by exactly one cycle, in and out of reset. The block never fails to
       answer a request.

In 10GBASE-R and 25GBASE-R only lane 0 is used. Lanes 1 to 3 ignore ``rx_block`` and answer
their TX requests with a constant idle block. In 40GBASE-R all four lanes are used. The receive
lanes may carry the PCS lanes in any order, with up to 32 blocks of skew between them, and TX lane
*l* carries PCS lane *l*. Markers, marker lock, deskew and BIP are specified in the design
document's 40GBASE-R section.

AXI4-Lite register slave
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Description
   * - ``s_axil_awaddr[15:0]``, ``s_axil_awvalid``, ``s_axil_awready``
     - in, in, out
     - Write address, byte address. Bits 1:0 are ignored.
   * - ``s_axil_wdata[31:0]``, ``s_axil_wstrb[3:0]``, ``s_axil_wvalid``, ``s_axil_wready``
     - in, in, in, out
     - Write data and byte strobes.
   * - ``s_axil_bresp[1:0]``, ``s_axil_bvalid``, ``s_axil_bready``
     - out, out, in
     - Write response.
   * - ``s_axil_araddr[15:0]``, ``s_axil_arvalid``, ``s_axil_arready``
     - in, in, out
     - Read address.
   * - ``s_axil_rdata[31:0]``, ``s_axil_rresp[1:0]``, ``s_axil_rvalid``, ``s_axil_rready``
     - out, out, out, in
     - Read data and response.

The slave takes one write and one read at a time. A write is accepted in the cycle in which both
``awvalid`` and ``wvalid`` are high and no write response is waiting, and ``awready`` and
``wready`` are then high together for that one cycle. The write takes effect at the end of the
next cycle, the one in which ``bvalid`` rises. Its refusal checks are made against the state of
that cycle, and its flags, busy bits and commands act in it. A read is accepted when ``arvalid`` is
high, no read data is waiting and no write is taking effect, so ``arready`` is low in the cycle in
which ``bvalid`` rises. ``rvalid`` rises in the next cycle with the value the register held at the
end of the accepting cycle. A read accepted in the same cycle as a write therefore returns the old
value, and a read accepted once ``bvalid`` has risen returns the new one. Protection bits are not
used and there are no ``awprot`` and ``arprot`` ports.

Writes honour ``wstrb`` on every RW and W1C register (a byte whose strobe is low keeps its
value). Command registers (``CMD``, ``TR_CMD``, ``TT_CMD``) act on every accepted write whatever
the strobes. Writes to read-only registers are ignored. Every mapped address answers OKAY. An
unmapped address reads as zero and answers SLVERR, and a write to it is ignored and answers
SLVERR.

RX copy master (AXI4-Stream, 128 bits)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Description
   * - ``m_axis_rx_tdata[127:0]``
     - out
     - Frame bytes from the destination address through the FCS. Byte *k* of the beat is in
       bits 8k+7:8k, and the first frame byte is byte 0 of the first beat.
   * - ``m_axis_rx_tkeep[15:0]``
     - out
     - All ones except on the last beat, where it is contiguous ones from bit 0.
   * - ``m_axis_rx_tlast``
     - out
     - Last beat of the frame.
   * - ``m_axis_rx_tuser[0]``
     - out
     - On the last beat, high if the frame failed any check (its verdict is fail). Low on other
       beats.
   * - ``m_axis_rx_tvalid``, ``m_axis_rx_tready``
     - out, in
     - Handshake. Once ``tvalid`` is high it stays high with the beat unchanged until ``tready``.

Every frame that opens while the datapath is enabled is copied, good or bad, in the order of
arrival. The copy buffer holds 256 lines of 16 bytes, and each frame takes whole lines from its
first byte. A frame is admitted when its first byte arrives only if the buffer has
ceil(``MAX_FRAME`` / 16) free lines and fewer than 64 admitted frames wait in it. Otherwise it is
dropped whole and ``COPY_DROP`` counts it, so a copied frame is never cut. Lines move from the
buffer to a four-line output queue in front of ``m_axis_rx``. A line that has moved no longer
takes room, and a frame whose last line has moved no longer counts as waiting. Up to 68 frames can
therefore wait in all, 64 counted and four of one line each in the queue. For example, with
``tready`` held low, ``MAX_FRAME`` at 64 and frames of 44 bytes (three lines each), 65 frames are
admitted and the 66th is dropped. A frame closed at ``MAX_FRAME`` bytes is copied with those bytes
and flagged failed. A frame closed with an error before its FCS is copied with the bytes that
arrived. The first frame copied after a reset is flagged failed, because the host may still hold
the head of a frame that the reset cut.

Host TX slave (AXI4-Stream, 128 bits)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Description
   * - ``s_axis_tx_tdata[127:0]``
     - in
     - Frame bytes from the destination address, without FCS, byte 0 in bits 7:0.
   * - ``s_axis_tx_tkeep[15:0]``
     - in
     - All ones except on the last beat, where it must be contiguous ones from bit 0 and not zero.
   * - ``s_axis_tx_tlast``
     - in
     - Last beat of the frame.
   * - ``s_axis_tx_tuser[0]``
     - in
     - Abort. If it is high on any beat of a frame the whole frame is dropped and ``HOST_ABORT``
       counts it.
   * - ``s_axis_tx_tvalid``, ``s_axis_tx_tready``
     - in, out
     - Handshake.

Host frames pass through a 4,096-byte store-and-forward buffer and are sent only whole. A frame is
sent with zero padding up to 60 bytes and a computed FCS. A frame longer than ``HOST_TX_CAP`` is
dropped whole and counted in ``HOST_OVER_CAP``. The cap is compared with the frame's running
length as the port takes each beat, with the value in force in that cycle, so a frame that has
passed the cap stays dropped even if the cap is raised before its ``tlast``. A beat whose ``tkeep``
breaks the rule above makes the frame count as aborted. ``HOST_ABORT`` and ``HOST_OVER_CAP`` count
a frame when its ``tlast`` is taken, and abort wins over the cap when both apply. A frame dropped
because of ``HOST_TX_EN`` or the reset rule is counted in neither, even when its abort or its
length fault came first.

Beats are taken in order, and ``tready`` is low only while a beat that will be stored waits for
room. The first beat of a frame needs room for 60 bytes, the length every frame is padded to. A
beat that makes its frame one to drop (by abort, ``tkeep``, the cap, ``HOST_TX_EN`` or the reset
rule), and every later beat of that frame, is taken without room, and the lines that the frame
already holds are freed at that beat. Beats before it may still wait, because the fault is not
known until its beat arrives.

While ``CTRL.HOST_TX_EN`` is low, beats are accepted and dropped. A beat that waits for room when
the bit falls is dropped with the rest of its frame from the cycle after the fall, unless it is its
frame's last beat, which the port took while the bit was high. When the bit is set in the middle of
a frame, that frame is dropped up to its ``tlast``. After a reset every beat up to and including
the first ``tlast`` is dropped, whatever the enable, because the block cannot know whether a frame
was under way when the reset came. Software therefore starts with one dummy frame, for example a
single beat with ``tlast`` and ``tuser[0]`` high. ``STATUS.HOST_TX_SYNC`` shows that the first
``tlast`` has been seen.

Host frames are sent only while ``CTRL.ENABLE`` is high, never between two blocks of an order, and
only while no order is queued. The choice is made when a frame's start block is chosen. A host
frame starts only if no order is queued and no trigger is between the table's compare stage and
the queue at that moment. A host frame already started is finished before any order starts.

Datapath behaviour seen at the ports
------------------------------------

The receive path locks lane 0 (10GBASE-R and 25GBASE-R), decodes frames, checks them, copies them
to the host and runs the market-data feed through the trigger table. A trigger sends one order on
the TX lanes built from an order template. The order can start before its trigger frame's FCS has
arrived. Every order whose trigger frame fails any check is ended with an inverted FCS and an error
block in place of its terminate, so the exchange discards it. The design document gives the frame
checks, the feed format, the trigger rules and the exact block sequences of a good and a killed
order.

Enable and mode
~~~~~~~~~~~~~~~

``CTRL.MODE`` selects 10GBASE-R, 25GBASE-R or 40GBASE-R and is written while ``CTRL.ENABLE`` is
low. A write to ``CTRL`` while ``ENABLE`` is high leaves ``MODE`` unchanged whatever it carries,
and if the written ``MODE`` differs from the held one it sets ``FLAGS.MODE_IGNORED``. The other
fields of that write take effect. A ``MODE`` value of 3 is ignored and flagged in the same way.

The transmit side takes a new ``MODE`` only when no frame is in its block stream, its 40GBASE-R
block FIFO or its lane registers, so a frame already on the wire finishes in the mode it started
in. No register shows when the change has taken place, and a frame handed to the transmit side
before then can still leave in the old mode, so software keeps ``ENABLE`` low after a ``MODE``
write until the longest frame can have left (about 1.7 us at 10GBASE-R for a host frame at the
largest cap). Lane 0 keeps its block lock across a mode change. Lanes 1 to 3 search for lock only in
40GBASE-R, so they start afresh on entering it, and leaving it drops their block lock and marker
lock without counting in ``LOCK_LOSS`` or ``AM_LOCK_LOSS``. The receive side decodes in the new
mode from the block at ``rx_block`` in the cycle in which ``bvalid`` of the ``MODE`` write rises.

While ``ENABLE`` is low, block lock still runs, but no frame is opened. A start block decoded
while ``ENABLE`` is low is ignored, so its frame is not received even if its first data block
comes after ``ENABLE`` rises. In 10GBASE-R and 25GBASE-R the first start received is the one at
``rx_block`` in the cycle in which ``bvalid`` of the setting write rises, and in 40GBASE-R the
first to leave the deskew after that cycle. A frame open when ``ENABLE`` falls is closed with an
error and fails. In 10GBASE-R and 25GBASE-R that frame ends with the block that was at
``rx_block`` in the cycle before ``bvalid`` of the clearing write rises. In 40GBASE-R it ends with
the blocks that have left the deskew by then, so it can hold up to 16 bytes fewer than the blocks
that were at ``rx_block`` before ``ENABLE`` fell, and a frame closed by a loss of signal ends the
same way. Clearing ``ENABLE`` cancels every order that has not started (``CANCEL`` counts each).
An order already on the wire is finished and committed by the usual rule. The TX lanes send idle
blocks while no frame is under way.

Loss of signal
~~~~~~~~~~~~~~

A used lane that holds block lock and sees no ``rx_valid`` for 64 cycles in a row loses block lock
as if its headers had failed, without a bit slip. ``RX_TIMEOUT`` and the lane's ``LOCK_LOSS`` count
the event, and an open frame is closed with an error, so an order waiting on that frame is cancelled
or killed and the transmit side is not held. The lane then looks for lock again from the next valid
block.

Register map
------------

All registers are 32 bits. Reset values are zero unless the table says otherwise. Bits that the
table does not list read as zero, and writes to them are ignored. Access types are RW
(read-write), RO (read-only), W1C (write one to clear) and CMD (a write starts an action, reads
zero).

General registers
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 16 10 64

   * - Address
     - Name
     - Access
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x41463254.
   * - 0x0004
     - ``VERSION``
     - RO
     - [15:0] ``MINOR`` and [31:16] ``MAJOR``, the release number. Release 1.0 reads
       0x00010000.
   * - 0x0008
     - ``CTRL``
     - RW
     - [0] ``ENABLE``. [2:1] ``MODE``: 0 10GBASE-R, 1 25GBASE-R, 2 40GBASE-R. [3]
       ``HOST_TX_EN``.
   * - 0x000C
     - ``CMD``
     - CMD
     - [0] ``CNT_CLEAR``: clears every counter, the latency capture and the sequence state.
   * - 0x0010
     - ``STATUS``
     - RO
     - [3:0] ``BLOCK_LOCK`` per lane. [7:4] ``AM_LOCK`` per lane. [8] ``ALIGNED``. [9]
       ``LINK_UP``. [16] ``TT_BUSY``. [17] ``TR_BUSY``. [18] ``HOST_TX_SYNC``. [23:20]
       ``QUEUE_COUNT``, orders held by the order queue (0 to 8). An order is held from the cycle
       after its fire until it is cancelled or its last block has passed the commit point.
   * - 0x0014
     - ``FLAGS``
     - W1C
     - [0] ``MODE_IGNORED``. [1] ``MSG_TMPL_REFUSED``. [2] ``TMPL_DESC_REFUSED``. [3]
       ``TMPL_RAM_REFUSED``. [4] ``TT_CMD_REFUSED``. [5] ``TR_CMD_REFUSED``.
   * - 0x0018
     - ``MARGIN_10G``
     - RW
     - [11:0] margin *M* in bytes for 10GBASE-R. Reset 32.
   * - 0x001C
     - ``MARGIN_25G``
     - RW
     - [11:0] margin *M* for 25GBASE-R. Reset 64.
   * - 0x0020
     - ``MARGIN_40G``
     - RW
     - [11:0] margin *M* for 40GBASE-R. Reset 128.
   * - 0x0024
     - ``MAX_FRAME``
     - RW
     - [11:0] maximum received frame length in bytes, destination address through FCS. Reset
       1522. The written value saturates, taken as a whole 32-bit number after strobes. A write
       above 2,048 (0x10000 included) stores 2,048 and a write below 64 stores 64.
   * - 0x0028
     - ``HOST_TX_CAP``
     - RW
     - [11:0] longest host frame, without FCS, that is sent. Reset 1514. A write saturates at
       the upper limit of ``MAX_FRAME`` in the same way, and has no lower limit.
   * - 0x002C
     - ``IP_ID``
     - RO
     - [15:0] IPv4 identification that the next order will carry.
   * - 0x0030
     - ``AM_INTERVAL``
     - RW
     - [15:0] 40GBASE-R blocks between two markers on one lane. Reset 16383. The deskew can tell
       marker rounds apart only when ``AM_INTERVAL`` + 1 is above 40 plus the largest skew in
       blocks, so an interval of 72 or more for 32 blocks of skew. The skew here counts the
       blocks one lane has received ahead of another by the same cycle, so differences in the
       lanes' phases and gaps add to it.
   * - 0x0034
     - ``AM_BIP_POS``
     - RW
     - [2:0] payload byte of the marker that carries BIP3, 0 to 3. Bit 2 is stored and read back
       but not used. Reset 3.
   * - 0x0040 + 4 *l*
     - ``AM_MARKER[l]``
     - RW
     - [23:0] marker bytes M0 (bits 7:0), M1, M2 of PCS lane *l* = 0 to 3. Reset 0x477690,
       0xE6C4F0, 0x9B65C5 and 0x3D79A2.

Writes to ``AM_INTERVAL``, ``AM_BIP_POS`` and ``AM_MARKER`` while ``ENABLE`` is high are ignored and
set ``FLAGS.MODE_IGNORED``.

Message templates
~~~~~~~~~~~~~~~~~

Eight message templates, *m* = 0 to 7, describe where the trigger fields sit in a feed message.

.. list-table::
   :header-rows: 1
   :widths: 14 16 10 60

   * - Address
     - Name
     - Access
     - Fields
   * - 0x0100 + 8 *m*
     - ``MT_TYPE[m]``
     - RW
     - [7:0] ``TYPE``, the message type byte. [31] ``ENABLE``.
   * - 0x0104 + 8 *m*
     - ``MT_OFFSETS[m]``
     - RW
     - [7:0] ``INSTR_OFF``, [15:8] ``PRICE_OFF``, [23:16] ``QTY_OFF``: byte offsets from the message
       start of the instrument ID (4 bytes), price (8 bytes) and quantity (4 bytes).

A write to ``MT_OFFSETS`` is refused (the register keeps its value) and sets
``FLAGS.MSG_TMPL_REFUSED`` unless every offset is 3 or more and the three fields do not overlap. A
write to ``MT_TYPE`` that sets ``ENABLE`` is refused and flagged in the same way while the held
offsets break that rule, as they do after reset. Strobes are applied before the check. Where two
enabled templates have the same type, the lower index is used.

Multicast groups
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 16 10 60

   * - Address
     - Name
     - Access
     - Fields
   * - 0x0400 + 8 *g*
     - ``GROUP_ADDR[g]``
     - RW
     - [31:0] IPv4 destination address of group *g* = 0 to 63, most significant byte first on the
       wire (239.1.2.3 is 0xEF010203).
   * - 0x0404 + 8 *g*
     - ``GROUP_PORT[g]``
     - RW
     - [15:0] UDP destination port. [31] ``ENABLE``.

Order template descriptors
~~~~~~~~~~~~~~~~~~~~~~~~~~

Sixteen descriptors, *t* = 0 to 15, each describe one order template in the template RAM.

.. list-table::
   :header-rows: 1
   :widths: 14 16 10 60

   * - Address
     - Name
     - Access
     - Fields
   * - 0x0800 + 32 *t*
     - ``TD_CTRL[t]``
     - RW
     - [0] ``ENABLE``. [24:16] ``LENGTH``, the frame length without FCS, 60 to 256. Reset
       ``LENGTH`` 60.
   * - 0x0804 + 32 *t*
     - ``TD_HDR[t]``
     - RW
     - [7:0] ``IP_OFF``, frame offset of the IPv4 header. [15:8] ``UDP_OFF``, frame offset of the
       UDP header.
   * - 0x0808 + 32 *t*
     - ``TD_PATCH[t]``
     - RW
     - Patch enables: [0] ``PRICE``, [1] ``QTY`` (quantity), [2] ``INSTR`` (instrument ID), [3]
       ``IPID`` (IP identification), [4] ``SEQ`` (client sequence number).
   * - 0x080C + 32 *t*
     - ``TD_OFFSETS[t]``
     - RW
     - Frame offsets: [7:0] ``PRICE_OFF``, [15:8] ``QTY_OFF``, [23:16] ``INSTR_OFF``, [31:24]
       ``SEQ_OFF``.
   * - 0x0810 + 32 *t*
     - ``TD_SEQ[t]``
     - RW
     - [31:0] client sequence number that the next order from this template will carry.
   * - 0x0814 + 32 *t*
     - ``TD_STATUS[t]``
     - RO
     - [3:0] ``IN_USE``, orders of this template that have fired and not yet left the order
       queue, counted from the fire cycle.

A template is *busy* while its ``ENABLE`` is set or its ``IN_USE`` is not zero. A write to
``TD_HDR``, ``TD_PATCH`` or ``TD_OFFSETS`` of a busy template is refused and sets
``FLAGS.TMPL_DESC_REFUSED``. A write to ``TD_CTRL`` that would change ``LENGTH`` of a busy template,
or that would store a ``LENGTH`` outside 60 to 256, is refused and flagged the same way. A write to
``TD_CTRL`` that keeps ``LENGTH`` takes effect, so a template can be disabled at any time, except
that setting ``ENABLE`` while a template RAM write to that template is still pending
(``STATUS.TR_BUSY``) is refused and flagged the same way.
Disabling a template stops new fires on it. Orders already fired keep the descriptor fields they
took at fire.

Software must place every enabled patch field inside the frame and inside the UDP payload (the IP
identification is patched at ``IP_OFF`` + 4). The block does not check this. ``IP_OFF`` and
``UDP_OFF`` must be even, as they are in every Ethernet frame, and the UDP checksum must start at
frame byte 32 or later.

Template RAM
~~~~~~~~~~~~

The 16 templates of 256 bytes are written one 16-byte line at a time through a staging register.

.. list-table::
   :header-rows: 1
   :widths: 14 16 10 60

   * - Address
     - Name
     - Access
     - Fields
   * - 0x0E00 + 4 *w*
     - ``TR_DATA[w]``
     - RW
     - Staging line, *w* = 0 to 3. ``TR_DATA[0]`` bits 7:0 are byte 0 of the line.
   * - 0x0E10
     - ``TR_CMD``
     - CMD
     - [3:0] ``LINE``, [7:4] ``TMPL``, [8] ``WRITE`` (1 writes ``TR_DATA`` to the line, 0 reads the
       line into ``TR_DATA``).

A command sets ``STATUS.TR_BUSY`` until it is done, at most 64 cycles later. A write command to a
busy template is refused, changes nothing and sets ``FLAGS.TMPL_RAM_REFUSED``. A command written
while ``TR_BUSY`` is set is refused and sets ``FLAGS.TR_CMD_REFUSED``. Writes to ``TR_DATA`` while
``TR_BUSY`` is set are refused in the same way.

Templates are stored as they are to be sent, with every enabled patch field zero and with the IPv4
header checksum and the UDP checksum computed over that image (a UDP checksum of zero means none).

Trigger table
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 16 10 60

   * - Address
     - Name
     - Access
     - Fields
   * - 0x1000
     - ``TT_DATA[0]``
     - RW
     - Threshold bits 31:0.
   * - 0x1004
     - ``TT_DATA[1]``
     - RW
     - Threshold bits 63:32 (the threshold is signed).
   * - 0x1008
     - ``TT_DATA[2]``
     - RW
     - Instrument ID.
   * - 0x100C
     - ``TT_DATA[3]``
     - RW
     - [23:0] ``QTY``, minimum quantity and the order's quantity. [27:24] ``TMPL``, order
       template. [28] ``SENSE``: 0 fires when price <= threshold, 1 when price >= threshold. [31]
       ``VALID``.
   * - 0x1010
     - ``TT_CMD``
     - CMD
     - [9:0] ``SET``, [13:12] ``WAY``, [18:16] ``OP``.
   * - 0x1020 + 4 *w*
     - ``TT_RDATA[w]``
     - RO
     - Entry returned by the last read command, same layout as ``TT_DATA``.
   * - 0x1030
     - ``TT_RARM``
     - RO
     - [0] ``ARM``, the arm bit returned by the last read command.

The table has 1,024 sets of four ways. Software places an instrument in the set
``id[9:0] ^ id[19:10] ^ id[29:20] ^ id[31:30]`` and should not store one instrument in two ways of
a set. The operations are:

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - OP
     - Name
     - Effect
   * - 1
     - ``WRITE_ARM``
     - Entry := ``TT_DATA``, arm := 1.
   * - 2
     - ``WRITE_KEEP``
     - Entry := ``TT_DATA``, arm unchanged. An arm cleared by a fire just before the write stays
       clear, so changing a threshold never re-arms an instrument that has fired.
   * - 3
     - ``WRITE_DISARM``
     - Entry := ``TT_DATA``, arm := 0.
   * - 4
     - ``ARM``
     - Arm := 1, entry unchanged.
   * - 5
     - ``DISARM``
     - Arm := 0, entry unchanged.
   * - 6
     - ``READ``
     - ``TT_RDATA`` := entry, ``TT_RARM`` := arm.

A command sets ``STATUS.TT_BUSY`` until it is done, at most 256 cycles later under any traffic.
A command written while ``TT_BUSY`` is set, or with any other ``OP``, is refused and sets
``FLAGS.TT_CMD_REFUSED``. Writes to ``TT_DATA`` while ``TT_BUSY`` is set are refused in the same
way. After reset every entry is invalid and every arm is clear.

Updates are hitless. Each lookup uses one whole version of its entry and arm, with either all of
a command's effect or none of it. A command is held while a lookup of the same set is between its
table read and its fire decision, and a command that lands in the cycle of a same-set fire
decision is ordered after that lookup. Otherwise a lookup and a command on the same entry may come
in either order, so a message in flight when the command is written may see either version.

Counters
~~~~~~~~

Counters are 32 bits, read-only, count one per event and wrap. Events of one kind in the same cycle
each count, such as two lanes losing lock together or two invalid blocks in one beat.
``CMD.CNT_CLEAR`` sets all of them to zero at the end of the cycle after the write is accepted (the
cycle in which ``bvalid`` rises), and an event in that cycle is lost.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Address
     - Name
     - Event
   * - 0x2000
     - ``RX_FRAMES``
     - A frame opened (its destination address arrived) while enabled. Every such frame also
       counts in exactly one of ``COPY_FRAMES`` and ``COPY_DROP``.
   * - 0x2004
     - ``RX_PASS``
     - A pass verdict.
   * - 0x2008
     - ``RX_FAIL``
     - A fail verdict.
   * - 0x200C
     - ``SYNC_HDR``
     - A decoded block with an invalid sync header. In 10GBASE-R and 25GBASE-R every block of the
       locked lane is decoded, the block whose header loses lock included. In 40GBASE-R only
       blocks read out of the deskew are, so blocks before alignment, blocks flushed by an
       alignment loss, the first block after alignment and the block whose header loses a lane's
       block lock do not count.
   * - 0x2010
     - ``BLOCK_TYPE``
     - A decoded control block with an invalid type or control code, counted as ``SYNC_HDR`` is.
       The first lane 0 block decoded after leaving 40GBASE-R is descrambled with a stale history
       (design document, Receive rules), so if it is a control block it can count here.
   * - 0x2014
     - ``SEQUENCE``
     - An open frame ended by a control block other than a terminate, or by a start (sequence
       error). A giant whose wire frame ends this way counts here too. A start followed by a
       valid control block or another start before the frame's first byte opens nothing and
       does not count.
   * - 0x2018
     - ``FRAME_PCS``
     - A frame with an invalid block inside it, or closed with an error. Whether a giant also
       counts here is free.
   * - 0x201C
     - ``FCS``
     - A frame whose FCS is wrong. Whether a frame closed with an error or at ``MAX_FRAME`` also
       counts here is free.
   * - 0x2020
     - ``IP_HEADER``
     - An IPv4 frame whose version is not 4, whose IHL is under 5, whose total length is under
       4 IHL, or whose header checksum is wrong. Version, IHL and total length are judged as soon
       as their bytes arrive, so a frame that ends inside its IPv4 header still counts for them.
       The checksum is judged only on a whole header.
   * - 0x2024
     - ``LENGTH``
     - An IPv4 frame whose length breaks the prediction, or that ends before its IPv4 header is
       complete. A giant is judged with ``MAX_FRAME`` as its length.
   * - 0x2028
     - ``RUNT``
     - A frame shorter than 64 bytes.
   * - 0x202C
     - ``GIANT``
     - A frame that reached ``MAX_FRAME`` bytes while more bytes followed, and was closed there.
       A frame of exactly ``MAX_FRAME`` bytes is not a giant.
   * - 0x2030
     - ``UDP_LENGTH``
     - An unfragmented IPv4 UDP datagram (version 4, IHL 5 or more) whose UDP length is not the
       IP total length less 4 IHL, whether or not its header checksum and total length pass. It
       counts once the UDP length field has arrived, even if the frame ends inside the UDP
       header.
   * - 0x2034 + 4 *l*
     - ``LOCK_LOSS[l]``
     - Lane *l* lost block lock, 0x2034 to 0x2040.
   * - 0x2044
     - ``RX_TIMEOUT``
     - A locked used lane saw no ``rx_valid`` for 64 cycles.
   * - 0x2048
     - ``AM_LOCK_LOSS``
     - A lane lost marker lock through four missed marker slots in a row (40GBASE-R). Marker
       lock dropped with block lock does not count.
   * - 0x204C
     - ``ALIGN_LOSS``
     - ``ALIGNED`` fell, or a deskew FIFO overflowed during an alignment attempt (40GBASE-R).
       Leaving 40GBASE-R clears alignment without counting.
   * - 0x2050 + 4 *l*
     - ``BIP[l]``
     - A BIP mismatch on PCS lane *l*, 0x2050 to 0x205C.
   * - 0x2060
     - ``FEED_HEADER``
     - A feed datagram whose payload is under 8 bytes or whose channel is 64 or more.
   * - 0x2064
     - ``FEED_SHORT``
     - A message length under 8, which ends the walk of the datagram.
   * - 0x2068
     - ``FEED_TRUNC``
     - A message, or a length field, that runs past the UDP payload. The walk ends at that
       length field, so the message is not matched and does not count in ``FEED_OVERRUN``. A length
       under 8 counts in ``FEED_SHORT`` instead, even if it also runs past the payload. A UDP
       length over 4,103 is taken as a payload of 4,095 bytes.
   * - 0x206C
     - ``FEED_OVERRUN``
     - A template-matched message whose fields run past its own length.
   * - 0x2070
     - ``SEQ_GAP``
     - A passed feed frame whose sequence number is later than its channel's expected number by
       the signed rule of the design document (Sequence tracking). A channel's first passed frame
       after reset or clear is not compared.
   * - 0x2074
     - ``SEQ_DUP``
     - A passed feed frame whose sequence number is earlier than its channel's expected number,
       by the same rule.
   * - 0x2078
     - ``MSG_MATCH``
     - A message matched an enabled message template and its fields were extracted.
   * - 0x207C
     - ``TRIG_BAD``
     - A trigger that did not fire because its frame was already known bad.
   * - 0x2080
     - ``FIRE``
     - An order fired.
   * - 0x2084
     - ``KILL``
     - An order ended killed, because its trigger frame had not passed in the cycle in which the
       commit stage took the block with the order's first FCS byte (design document, Commit rule
       and killed orders).
   * - 0x2088
     - ``CANCEL``
     - An order dropped before it started.
   * - 0x208C
     - ``QUEUE_FULL``
     - A trigger that did not fire because the order queue was full, on a frame not known bad.
       A trigger on a known-bad frame counts in ``TRIG_BAD`` instead, whatever the queue's room.
   * - 0x2090
     - ``ORDER_GOOD``
     - An order ended with a good FCS and a terminate.
   * - 0x2094
     - ``HOST_TX``
     - A host frame started. It counts when its start block is chosen, and a started frame is
       always sent whole.
   * - 0x2098
     - ``HOST_OVER_CAP``
     - A host frame dropped for its length.
   * - 0x209C
     - ``HOST_ABORT``
     - A host frame dropped as aborted.
   * - 0x20A0
     - ``COPY_FRAMES``
     - A frame admitted to the copy buffer.
   * - 0x20A4
     - ``COPY_DROP``
     - A frame not admitted to the copy buffer.
   * - 0x20A8
     - ``FEED_FRAMES``
     - An unfragmented IPv4 UDP datagram (version 4, IHL 5 or more) whose IPv4 destination and UDP
       destination port matched an enabled group, whether or not its header checksum, total length
       and UDP length pass.
   * - 0x20AC
     - ``LOOKUPS``
     - A trigger table lookup.

Addresses 0x20B0 to 0x20BC read as zero and answer OKAY, and writes to them are ignored.

Every fired order ends in exactly one of ``CANCEL``, ``KILL`` and ``ORDER_GOOD``, so once no order
is held, ``FIRE`` is their sum. The events of one frame or order come in different cycles, so a
clear between them can leave such sums unequal.

Latency capture
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 16 10 64

   * - Address
     - Name
     - Access
     - Fields
   * - 0x2100
     - ``LAT_LAST``
     - RO
     - Latency of the last order started, in cycles.
   * - 0x2104
     - ``LAT_MIN``
     - RO
     - Smallest latency since reset or clear. Reset 0xFFFFFFFF.
   * - 0x2108
     - ``LAT_MAX``
     - RO
     - Largest latency since reset or clear.
   * - 0x210C
     - ``LAT_COUNT``
     - RO
     - Orders measured since reset or clear.

The latency of an order is the number of cycles from the cycle in which the block that completed its
trigger message's fields was at ``rx_block`` to the cycle in which the order's start block is at
``tx_block``. In 40GBASE-R the count starts at the latest arrival among that block and every block
before it in the stream since alignment, so a lagging lane that carries an earlier block moves the
start of the count. Every started order is measured, deferred ones included. The latency is
counted in 16 bits, so a latency of 65,536 cycles or more (with ``tx_ready`` held low, for
example) reads modulo 65,536. The registers take an order's latency at the end of the cycle
in which its start block is at ``tx_block``. The clear returns the four registers to their reset
values and wins over a latency in its own cycle, and ``LAT_COUNT`` wraps as the counters do.

Sequence state
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 18 10 58

   * - Address
     - Name
     - Access
     - Fields
   * - 0x3000 + 4 *c*
     - ``SEQ_EXPECTED[c]``
     - RO
     - Next expected sequence number of channel *c* = 0 to 63. After a channel's first passed
       frame since reset or clear, a passed frame moves it only forward (design document,
       Sequence tracking).
   * - 0x3100
     - ``SEQ_VALID[0]``
     - RO
     - Bit *c* is set once channel *c* (0 to 31) has seen a passed frame since reset or clear.
   * - 0x3104
     - ``SEQ_VALID[1]``
     - RO
     - Bit *c* - 32 for channel *c* = 32 to 63.

Where host and hardware meet
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Resource
     - Outcome
   * - Table entries and arm bits
     - Commands are held against a lookup of the same set in flight, so each lookup sees one
       whole version. A fire clears the arm. ``WRITE_KEEP`` never sets it. Otherwise the order of
       a command and a lookup is free.
   * - Template RAM and descriptors
     - Writes that would change a busy template are refused and flagged, apart from its
       ``ENABLE`` and ``TD_SEQ``. ``TD_SEQ`` can be written at any time. If an order of the
       template starts in the cycle the write takes effect, that order carries the old number and
       the register ends at the written value.
   * - Staging registers
     - Writes to ``TT_DATA`` or ``TR_DATA`` while the matching command is busy are refused and
       flagged, so a command always uses the data held when it was written.
   * - Counters and clear
     - The clear wins over an event in the same cycle. Reads of different counters are not taken
       at one instant.
   * - Sequence state
     - The clear wins over a pass verdict in its own cycle and in the cycle before. A pass in the
       cycle before still counts in ``SEQ_GAP`` or ``SEQ_DUP`` after the clear. Reads are free.
   * - Group, message template, length and margin registers
     - A write takes effect at the end of the cycle in which its ``bvalid`` rises. A frame or
       message being parsed at that moment may see either value. A frame matches the groups once,
       in the beat that holds its UDP destination port, so its packet header, sequence number and
       lookups all see one group value.
   * - Mode and marker registers
     - Writes while enabled are ignored and flagged.
