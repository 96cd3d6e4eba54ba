// Descrambler and 64b/66b receive decode. Each valid block of a locked link is descrambled and
// decoded in slot order, slot 0 then slot 1, into one registered beat with the frame bytes marked
// in keep. A start opens a frame at the byte after its preamble, a terminate ends it, and any other
// control block, link loss or disable closes it with an error. A beat can end one frame and open
// the next (close with sof) or open and end one short frame (sof with eof).
module af_rx_decode
  import af_pkg::*;
#(
    parameter type lane_blk_t = af_pkg::af_lane_blk_t,
    parameter type beat_t = af_pkg::af_beat_t
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       enable,
    input  logic       link_up,
    input  logic       seed_first,
    input  lane_blk_t  in_blk       [SLOTS],
    output beat_t      beat,
    output af_events_t events,
    output af_events_t events_second
);

  localparam int unsigned SCRAMBLER_W = 58;
  localparam int unsigned SCRAMBLER_TAP = 39;
  localparam int unsigned SLOT_BYTES = 8;
  localparam int unsigned CODE_W = 7;
  localparam int unsigned CODES = 8;
  localparam logic [3:0] LANE4_OFFSET = 4'd4;
  localparam int unsigned BEAT_SLOT_BYTES = SLOTS * SLOT_BYTES;

  typedef logic [SLOT_BYTES-1:0][7:0] slot_bytes_t;
  typedef logic [CODES-1:0][CODE_W-1:0] codes_t;

  typedef enum logic [1:0] {
    FRAME_IDLE = 2'd0,
    FRAME_PREAMBLE = 2'd1,
    FRAME_OPEN = 2'd2
  } frame_state_e;

  typedef enum logic [2:0] {
    CLASS_DATA = 3'd0,
    CLASS_CONTROL = 3'd1,
    CLASS_START = 3'd2,
    CLASS_TERMINATE = 3'd3,
    CLASS_INVALID = 3'd4
  } block_class_e;

  logic [SCRAMBLER_W-1:0] history;
  logic [SCRAMBLER_W-1:0] history_next;
  frame_state_e frame_state;
  frame_state_e frame_state_next;
  logic [3:0] start_offset;
  logic [3:0] start_offset_next;
  logic poison;
  logic poison_next;
  logic seeded;
  logic [SLOTS-1:0] seed_slot;

  logic [SLOTS-1:0] slot_active;
  logic [SLOTS-1:0][PAYLOAD_W-1:0] payload;
  logic [BEAT_SLOT_BYTES-1:0][7:0] slot_data;
  block_class_e [SLOTS-1:0] block_class;
  logic [SLOTS-1:0][3:0] start_lane;
  logic [SLOTS-1:0][3:0] term_bytes;
  logic [SLOTS-1:0] header_bad;
  logic [SLOTS-1:0] type_bad;
  logic receive;
  logic lost;
  logic [SLOTS-1:0] slot_open;
  logic [SLOTS-1:0] slot_end;
  logic [3:0] open_index;
  beat_t beat_next;
  beat_t beat_marks;
  logic [BEAT_SLOT_BYTES-1:0][7:0] beat_data;
  logic [SLOTS-1:0][STAMP_W-1:0] beat_stamp;
  logic sequence_error;

  // descrambler
  always_comb begin
    logic [SCRAMBLER_W+PAYLOAD_W-1:0] stream;
    history_next = history;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      slot_active[slot] = in_blk[slot].valid && link_up;
      stream = {in_blk[slot].block[BLOCK_W-1:2], history_next};
      for (int unsigned bit_index = 0; bit_index < PAYLOAD_W; bit_index++) begin
        payload[slot][bit_index] = stream[SCRAMBLER_W+bit_index]
                                 ^ stream[SCRAMBLER_W-SCRAMBLER_TAP+bit_index]
                                 ^ stream[bit_index];
      end
      // the history follows every valid block, so the first block after lock is clean
      if (in_blk[slot].valid) begin
        history_next = stream[SCRAMBLER_W+PAYLOAD_W-1:PAYLOAD_W];
      end
    end
  end

  // 40GBASE-R seed block, the first one after link-up
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seeded <= 1'b0;
    end else begin
      seeded <= link_up && (seeded || in_blk[0].valid || in_blk[1].valid);
    end
  end

  assign seed_slot[0] = seed_first && link_up && !seeded && in_blk[0].valid;
  assign seed_slot[1] = seed_first && link_up && !seeded && in_blk[1].valid && !in_blk[0].valid;

  // block classification
  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      logic [1:0] header;
      logic [7:0] block_type;
      logic [CODES-1:0] code_bad;
      logic [CODES-1:0] code_used;
      logic [CODES-1:0][CODE_W-1:0] idle_codes;

      header = in_blk[slot].block[1:0];
      block_type = payload[slot][7:0];
      idle_codes = codes_t'(payload[slot][PAYLOAD_W-1:8]);
      block_class[slot] = CLASS_CONTROL;
      start_lane[slot] = '0;
      term_bytes[slot] = '0;
      code_used = '0;

      // control code j sits at payload bit 8 + 7j in idle and terminate blocks alike
      case (block_type)
        BT_IDLE: begin
          code_used = '1;
        end
        BT_O4, BT_O0, BT_O0_O4: begin
          block_class[slot] = CLASS_CONTROL;
        end
        BT_S0: begin
          block_class[slot] = CLASS_START;
        end
        BT_S4, BT_O0_S4: begin
          block_class[slot] = CLASS_START;
          start_lane[slot]  = LANE4_OFFSET;
        end
        BT_T0: begin
          block_class[slot] = CLASS_TERMINATE;
          term_bytes[slot] = 4'd0;
          code_used = 8'b1111_1110;
        end
        BT_T1: begin
          block_class[slot] = CLASS_TERMINATE;
          term_bytes[slot] = 4'd1;
          code_used = 8'b1111_1100;
        end
        BT_T2: begin
          block_class[slot] = CLASS_TERMINATE;
          term_bytes[slot] = 4'd2;
          code_used = 8'b1111_1000;
        end
        BT_T3: begin
          block_class[slot] = CLASS_TERMINATE;
          term_bytes[slot] = 4'd3;
          code_used = 8'b1111_0000;
        end
        BT_T4: begin
          block_class[slot] = CLASS_TERMINATE;
          term_bytes[slot] = 4'd4;
          code_used = 8'b1110_0000;
        end
        BT_T5: begin
          block_class[slot] = CLASS_TERMINATE;
          term_bytes[slot] = 4'd5;
          code_used = 8'b1100_0000;
        end
        BT_T6: begin
          block_class[slot] = CLASS_TERMINATE;
          term_bytes[slot] = 4'd6;
          code_used = 8'b1000_0000;
        end
        BT_T7: begin
          block_class[slot] = CLASS_TERMINATE;
          term_bytes[slot]  = 4'd7;
        end
        default: begin
          block_class[slot] = CLASS_INVALID;
        end
      endcase

      // idle and terminate codes must be /I/ or /E/
      for (int unsigned code = 0; code < CODES; code++) begin
        code_bad[code] = code_used[code]
                       && (idle_codes[code] != CC_IDLE)
                       && (idle_codes[code] != CC_ERROR);
      end
      if (|code_bad) begin
        block_class[slot] = CLASS_INVALID;
      end

      header_bad[slot] = (header != SYNC_DATA) && (header != SYNC_CTRL);
      type_bad[slot]   = (header == SYNC_CTRL) && (block_class[slot] == CLASS_INVALID);
      if (header == SYNC_DATA) begin
        block_class[slot] = CLASS_DATA;
      end else if (header_bad[slot]) begin
        block_class[slot] = CLASS_INVALID;
      end

      // The seed block was descrambled with the history of a block that the deskew dropped, so
      // it counts nothing and the frame state passes over it as over an idle outside a frame.
      if (seed_slot[slot]) begin
        header_bad[slot] = 1'b0;
        type_bad[slot]   = 1'b0;
      end

      // terminate data bytes follow the type byte
      if (block_class[slot] == CLASS_TERMINATE) begin
        slot_data[slot*SLOT_BYTES+:SLOT_BYTES] = slot_bytes_t'({
          8'd0, payload[slot][PAYLOAD_W-1:8]
        });
      end else begin
        slot_data[slot*SLOT_BYTES+:SLOT_BYTES] = slot_bytes_t'(payload[slot]);
      end
    end
  end

  // frame state, slot 0 then slot 1
  always_comb begin
    logic [SLOT_BYTES-1:0] slot_keep;

    frame_state_next = frame_state;
    start_offset_next = start_offset;
    poison_next = poison;
    sequence_error = 1'b0;
    receive = link_up && enable;
    lost = !receive && (frame_state == FRAME_OPEN);
    slot_open = '0;
    slot_end = '0;
    open_index = '0;

    beat_next = '0;
    beat_next.valid = |slot_active;
    beat_next.data = slot_data;
    beat_next.stamp[0] = slot_active[0] ? in_blk[0].stamp : in_blk[1].stamp;
    beat_next.stamp[1] = slot_active[1] ? in_blk[1].stamp : in_blk[0].stamp;

    // link loss or disable closes the open frame and drops a pending start
    if (!receive) begin
      frame_state_next = FRAME_IDLE;
    end

    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      slot_keep = '0;
      if (slot_active[slot] && receive && !seed_slot[slot]) begin
        case (block_class[slot])
          CLASS_DATA, CLASS_INVALID: begin
            if (frame_state_next == FRAME_PREAMBLE) begin
              for (int unsigned lane = 0; lane < SLOT_BYTES; lane++) begin
                slot_keep[lane] = (4'(lane) >= start_offset_next);
              end
              slot_open[slot] = 1'b1;
              open_index = 4'(slot * SLOT_BYTES) | start_offset_next;
              frame_state_next = FRAME_OPEN;
              poison_next = 1'b0;
            end else if (frame_state_next == FRAME_OPEN) begin
              slot_keep = '1;
            end
            if ((frame_state_next == FRAME_OPEN) && (block_class[slot] == CLASS_INVALID)) begin
              poison_next = 1'b1;
            end
          end
          CLASS_TERMINATE: begin
            // A terminate straight after the start opens nothing, whatever bytes it carries,
            // because the frame's first byte must come in a data block.
            if (frame_state_next == FRAME_OPEN) begin
              for (int unsigned lane = 0; lane < SLOT_BYTES; lane++) begin
                slot_keep[lane] = (4'(lane) < term_bytes[slot]);
              end
              slot_end[slot] = 1'b1;
            end
            frame_state_next = FRAME_IDLE;
          end
          CLASS_START: begin
            if (frame_state_next == FRAME_OPEN) begin
              slot_end[slot] = 1'b1;
              poison_next = 1'b1;
              sequence_error = 1'b1;
            end
            frame_state_next  = FRAME_PREAMBLE;
            start_offset_next = start_lane[slot];
          end
          CLASS_CONTROL: begin
            if (frame_state_next == FRAME_OPEN) begin
              slot_end[slot] = 1'b1;
              poison_next = 1'b1;
              sequence_error = 1'b1;
            end
            frame_state_next = FRAME_IDLE;
          end
          default: begin
            frame_state_next = FRAME_IDLE;
          end
        endcase
      end
      beat_next.keep[slot*SLOT_BYTES+:SLOT_BYTES] = slot_keep;
    end

    // Two boundaries in one beat are either an open in slot 0 and an end in slot 1, or an end at a
    // start in slot 0 and an open in slot 1, which is the close. Either way poison_next belongs to
    // the frame open after the beat or, with none open, to the frame that ended in it.
    beat_next.valid = beat_next.valid || lost;
    beat_next.close = slot_end[0] && slot_open[1];
    beat_next.sof = |slot_open;
    beat_next.sof_idx = open_index;
    beat_next.eof = lost || ((|slot_end) && !beat_next.close);
    beat_next.err = lost || (((frame_state_next == FRAME_OPEN) || (|slot_end)) && poison_next);
  end

  // state registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history      <= SCRAMBLER_SEED;
      frame_state  <= FRAME_IDLE;
      start_offset <= '0;
      poison       <= 1'b0;
    end else begin
      history      <= history_next;
      frame_state  <= frame_state_next;
      start_offset <= start_offset_next;
      poison       <= poison_next;
    end
  end

  // beat register, data and stamp without reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_marks <= '0;
    end else begin
      beat_marks       <= beat_next;
      beat_marks.data  <= '0;
      beat_marks.stamp <= '0;
    end
  end

  always_ff @(posedge clk) begin
    beat_data  <= beat_next.data;
    beat_stamp <= beat_next.stamp;
  end

  always_comb begin
    beat       = beat_marks;
    beat.data  = beat_data;
    beat.stamp = beat_stamp;
  end

  // events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events                 <= '0;
      events[CNT_SYNC_HDR]   <= |(slot_active & header_bad);
      events[CNT_BLOCK_TYPE] <= |(slot_active & type_bad);
      events[CNT_SEQUENCE]   <= sequence_error;
    end
  end

  // Second events of a kind in one cycle. A frame opens only in the slot after a start, so two
  // sequence errors never share a beat.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_second <= '0;
    end else begin
      events_second                 <= '0;
      events_second[CNT_SYNC_HDR]   <= &(slot_active & header_bad);
      events_second[CNT_BLOCK_TYPE] <= &(slot_active & type_bad);
    end
  end

  // checks
  a_sof_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) beat.sof |-> (beat.sof_idx[1:0] == 2'd0))
  else $error("af_rx_decode: frame start off a four-byte boundary");

  a_sof_keep :
  assert property (@(posedge clk) disable iff (!rst_n) beat.sof |-> beat.keep[beat.sof_idx])
  else $error("af_rx_decode: frame start without its first byte");

  a_keep_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (beat.keep != '0) |-> beat.valid)
  else $error("af_rx_decode: frame bytes in an empty beat");

  a_eof_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (beat.sof || beat.eof) |-> beat.valid)
  else $error("af_rx_decode: frame mark in an empty beat");

  a_close_sof :
  assert property (@(posedge clk) disable iff (!rst_n) beat.close |-> (beat.sof && !beat.eof))
  else $error("af_rx_decode: close without sof or with eof");

  a_close_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat.close |-> (beat.sof_idx[3] && (beat.keep[SLOT_BYTES-1:0] == '0)))
  else $error("af_rx_decode: close with the new frame outside slot 1");

  a_short_frame :
  assert property (@(posedge clk) disable iff (!rst_n) (beat.sof && beat.eof) |-> !beat.sof_idx[3])
  else $error("af_rx_decode: frame opened in slot 1 ends in the same beat");

  a_one_open :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(slot_open))
  else $error("af_rx_decode: two frame starts in one beat");

  a_one_end :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(slot_end))
  else $error("af_rx_decode: two frame ends in one beat");

  a_second_event :
  assert property (@(posedge clk) disable iff (!rst_n) (events_second & ~events) == '0)
  else $error("af_rx_decode: second event without a first");

  a_seed_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (seed_slot != '0) |-> (frame_state == FRAME_IDLE))
  else $error("af_rx_decode: seed block with a frame in progress");

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) frame_state inside {FRAME_IDLE, FRAME_PREAMBLE, FRAME_OPEN})
  else $error("af_rx_decode: illegal frame state");

endmodule
