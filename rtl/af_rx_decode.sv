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

  // one slot's effect on the frame state
  typedef struct packed {
    frame_state_e state;
    logic [3:0] offset;
    logic poison;
    logic [SLOT_BYTES-1:0] keep;
    logic opens;
    logic ends;
    logic sequence_error;
  } slot_step_t;

  function automatic slot_step_t frame_step(
      input frame_state_e state, input logic [3:0] offset, input logic poisoned, input logic active,
      input block_class_e kind, input logic [3:0] start_at, input logic [3:0] end_bytes);
    slot_step_t step;
    step = '0;
    step.state = state;
    step.offset = offset;
    step.poison = poisoned;
    if (active) begin
      case (kind)
        CLASS_DATA, CLASS_INVALID: begin
          if (state == FRAME_PREAMBLE) begin
            for (int unsigned lane = 0; lane < SLOT_BYTES; lane++) begin
              step.keep[lane] = (4'(lane) >= offset);
            end
            step.opens  = 1'b1;
            step.state  = FRAME_OPEN;
            step.poison = 1'b0;
          end else if (state == FRAME_OPEN) begin
            step.keep = '1;
          end
          if ((step.state == FRAME_OPEN) && (kind == CLASS_INVALID)) begin
            step.poison = 1'b1;
          end
        end
        CLASS_TERMINATE: begin
          // A terminate straight after the start opens nothing, whatever bytes it carries,
          // because the frame's first byte must come in a data block.
          if (state == FRAME_OPEN) begin
            for (int unsigned lane = 0; lane < SLOT_BYTES; lane++) begin
              step.keep[lane] = (4'(lane) < end_bytes);
            end
            step.ends = 1'b1;
          end
          step.state = FRAME_IDLE;
        end
        CLASS_START: begin
          if (state == FRAME_OPEN) begin
            step.ends = 1'b1;
            step.poison = 1'b1;
            step.sequence_error = 1'b1;
          end
          step.state  = FRAME_PREAMBLE;
          step.offset = start_at;
        end
        CLASS_CONTROL: begin
          if (state == FRAME_OPEN) begin
            step.ends = 1'b1;
            step.poison = 1'b1;
            step.sequence_error = 1'b1;
          end
          step.state = FRAME_IDLE;
        end
        default: begin
          step.state = FRAME_IDLE;
        end
      endcase
    end
    return step;
  endfunction

  // the block's kind and lanes, with the sync header applied
  typedef struct packed {
    block_class_e kind;
    logic [3:0]   start_at;
    logic [3:0]   end_bytes;
  } block_decode_t;

  function automatic logic [PAYLOAD_W-1:0] descramble(input logic [PAYLOAD_W-1:0] scrambled,
                                                      input logic [SCRAMBLER_W-1:0] held);
    logic [SCRAMBLER_W+PAYLOAD_W-1:0] stream;
    logic [PAYLOAD_W-1:0] bits;
    stream = {scrambled, held};
    for (int unsigned bit_index = 0; bit_index < PAYLOAD_W; bit_index++) begin
      bits[bit_index] = stream[SCRAMBLER_W+bit_index]
                      ^ stream[SCRAMBLER_W-SCRAMBLER_TAP+bit_index]
                      ^ stream[bit_index];
    end
    return bits;
  endfunction

  typedef struct packed {
    block_decode_t decode;
    logic [CODES-1:0] code_used;
  } terminate_decode_t;

  // A terminate block with n data bytes carries control codes n + 1 to 7. Every call takes a
  // constant, so each case arm below still decodes to constants alone.
  function automatic terminate_decode_t terminate_decode(input int unsigned data_bytes);
    terminate_decode_t result;
    result = '0;
    result.decode.kind = CLASS_TERMINATE;
    result.decode.end_bytes = 4'(data_bytes);
    result.code_used = {CODES{1'b1}} << (data_bytes + 1);
    return result;
  endfunction

  function automatic block_decode_t classify(input logic [1:0] header,
                                             input logic [PAYLOAD_W-1:0] bits);
    block_decode_t decode;
    logic [7:0] block_type;
    logic [CODES-1:0] code_bad;
    logic [CODES-1:0] code_used;
    logic [CODES-1:0][CODE_W-1:0] idle_codes;

    block_type = bits[7:0];
    idle_codes = codes_t'(bits[PAYLOAD_W-1:8]);
    decode = '0;
    decode.kind = CLASS_CONTROL;
    code_used = '0;

    // control code j sits at payload bit 8 + 7j in idle and terminate blocks alike
    case (block_type)
      BT_IDLE: begin
        code_used = '1;
      end
      BT_O4, BT_O0, BT_O0_O4: begin
        decode.kind = CLASS_CONTROL;
      end
      BT_S0: begin
        decode.kind = CLASS_START;
      end
      BT_S4, BT_O0_S4: begin
        decode.kind = CLASS_START;
        decode.start_at = LANE4_OFFSET;
      end
      BT_T0: {decode, code_used} = terminate_decode(0);
      BT_T1: {decode, code_used} = terminate_decode(1);
      BT_T2: {decode, code_used} = terminate_decode(2);
      BT_T3: {decode, code_used} = terminate_decode(3);
      BT_T4: {decode, code_used} = terminate_decode(4);
      BT_T5: {decode, code_used} = terminate_decode(5);
      BT_T6: {decode, code_used} = terminate_decode(6);
      BT_T7: {decode, code_used} = terminate_decode(7);
      default: begin
        decode.kind = CLASS_INVALID;
      end
    endcase

    // idle and terminate codes must be /I/ or /E/
    for (int unsigned code = 0; code < CODES; code++) begin
      code_bad[code] = code_used[code]
                     && (idle_codes[code] != CC_IDLE)
                     && (idle_codes[code] != CC_ERROR);
    end
    if (|code_bad) begin
      decode.kind = CLASS_INVALID;
    end

    if (header == SYNC_DATA) begin
      decode.kind = CLASS_DATA;
    end else if (header != SYNC_CTRL) begin
      decode.kind = CLASS_INVALID;
    end
    return decode;
  endfunction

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
  logic [1:0][PAYLOAD_W-1:0] second_payload;
  block_decode_t [1:0] second_decode;
  block_decode_t [SLOTS-1:0] slot_decode;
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
    history_next = history;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      slot_active[slot] = in_blk[slot].valid && link_up;
      // the history follows every valid block, so the first block after lock is clean
      if (in_blk[slot].valid) begin
        history_next = in_blk[slot].block[BLOCK_W-1:BLOCK_W-SCRAMBLER_W];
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

  // Slot 1 is descrambled and classified both after slot 0's block and after the held history,
  // and slot 0's valid picks one late, to keep that valid off the classification.
  always_comb begin
    payload[0] = descramble(in_blk[0].block[BLOCK_W-1:2], history);
    second_payload[0] = descramble(in_blk[1].block[BLOCK_W-1:2], history);
    second_payload[1] =
        descramble(in_blk[1].block[BLOCK_W-1:2], in_blk[0].block[BLOCK_W-1:BLOCK_W-SCRAMBLER_W]);
    slot_decode[0] = classify(in_blk[0].block[1:0], payload[0]);
    for (int unsigned candidate = 0; candidate < 2; candidate++) begin
      second_decode[candidate] = classify(in_blk[1].block[1:0], second_payload[candidate]);
    end
    payload[1] = second_payload[in_blk[0].valid];
    slot_decode[1] = second_decode[in_blk[0].valid];
  end

  // block classification
  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      logic [1:0] header;

      header = in_blk[slot].block[1:0];
      block_class[slot] = slot_decode[slot].kind;
      start_lane[slot] = slot_decode[slot].start_at;
      term_bytes[slot] = slot_decode[slot].end_bytes;
      header_bad[slot] = (header != SYNC_DATA) && (header != SYNC_CTRL);
      type_bad[slot] = (header == SYNC_CTRL) && (block_class[slot] == CLASS_INVALID);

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

  // Frame state, slot 0 then slot 1. Slot 1 is stepped from each state that slot 0 can leave and
  // slot 0's result picks one, so the two slots are decoded side by side rather than in series.
  always_comb begin
    frame_state_e state_in;
    logic [SLOTS-1:0] slot_live;
    slot_step_t first_step;
    slot_step_t from_idle;
    slot_step_t from_preamble;
    slot_step_t from_open;
    slot_step_t second_step;

    receive = link_up && enable;
    lost = !receive && (frame_state == FRAME_OPEN);

    // link loss or disable closes the open frame and drops a pending start
    state_in = receive ? frame_state : FRAME_IDLE;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      slot_live[slot] = slot_active[slot] && receive && !seed_slot[slot];
    end

    first_step = frame_step(state_in, start_offset, poison, slot_live[0], block_class[0],
                            start_lane[0], term_bytes[0]);
    from_idle = frame_step(
      FRAME_IDLE,
      first_step.offset,
      first_step.poison,
      slot_live[1],
      block_class[1],
      start_lane[1],
      term_bytes[1]
    );
    from_preamble = frame_step(
      FRAME_PREAMBLE,
      first_step.offset,
      first_step.poison,
      slot_live[1],
      block_class[1],
      start_lane[1],
      term_bytes[1]
    );
    from_open = frame_step(
      FRAME_OPEN,
      first_step.offset,
      first_step.poison,
      slot_live[1],
      block_class[1],
      start_lane[1],
      term_bytes[1]
    );
    case (first_step.state)
      FRAME_IDLE: second_step = from_idle;
      FRAME_PREAMBLE: second_step = from_preamble;
      FRAME_OPEN: second_step = from_open;
      default: second_step = from_idle;
    endcase

    frame_state_next = second_step.state;
    start_offset_next = second_step.offset;
    poison_next = second_step.poison;
    sequence_error = first_step.sequence_error || second_step.sequence_error;
    slot_open = {second_step.opens, first_step.opens};
    slot_end = {second_step.ends, first_step.ends};
    if (first_step.opens) begin
      open_index = start_offset;
    end else if (second_step.opens) begin
      open_index = 4'(SLOT_BYTES) | first_step.offset;
    end else begin
      open_index = '0;
    end

    beat_next = '0;
    beat_next.data = slot_data;
    beat_next.keep = {second_step.keep, first_step.keep};
    beat_next.stamp[0] = slot_active[0] ? in_blk[0].stamp : in_blk[1].stamp;
    beat_next.stamp[1] = slot_active[1] ? in_blk[1].stamp : in_blk[0].stamp;

    // Two boundaries in one beat are either an open in slot 0 and an end in slot 1, or an end at a
    // start in slot 0 and an open in slot 1, which is the close. Either way poison_next belongs to
    // the frame open after the beat or, with none open, to the frame that ended in it.
    beat_next.valid = (|slot_active) || lost;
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
