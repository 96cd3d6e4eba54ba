// RX lane model: SerDes, gearbox and PCS transmitter of the far end
`timescale 1ns / 1ps
module af_tb_rx_lane
  import af_tb_pkg::*;
#(
  parameter int LANE = 0
) (
  input  logic            clk,
  input  longint unsigned cycle,
  input  logic            slip,
  output logic [65:0]     block,
  output logic            valid
);

  // block rate against the core clock, in blocks per cycle
  real rate = 0.390625;
  real ppm = 0.0;
  real gap_chance = 0.0;
  real header_error_rate = 0.0;
  real payload_error_rate = 0.0;
  bit signal_lost;
  bit active;
  bit allow_lane4 = 1;
  int bit_offset;

  // characters waiting to be packed
  byte unsigned char_value[$];
  bit char_ctrl[$];
  int char_frame[$];
  int char_event[$];
  int char_event_id[$];

  // raw blocks, such as ordered sets, that go out ahead of the characters
  bit [65:0] raw_blocks[$];

  // events by generated block number: 1 trigger fields complete, 2 first FCS byte, 3 frame end
  longint event_block[$];
  int event_kind[$];
  int event_id[$];

  // generated blocks waiting to be shifted in, scrambled, with the unscrambled copy
  bit [65:0] window_line[2];
  bit [65:0] window_plain[2];
  int window_frame[2] = '{-1, -1};
  bit [63:0] window_mask[2];
  longint window_block[2];
  longint generated_blocks;
  bit [57:0] scramble_state = '1;
  bit [57:0] check_state = '1;
  real credit;
  int pending_skew;

  int unsigned terminates_sent[8];
  int header_burst;

  // faults attached to a frame byte by the next send_frame: 5 bad sync header, 6 header burst,
  // 7 invalid block type before scrambling
  int fault_byte = -1;
  int fault_kind;
  int burst_length = 20;
  int unsigned header_errors;
  int unsigned payload_errors;

  // queue a frame (destination address through FCS) with its preamble, terminate and gap
  function automatic void send_frame(input byte unsigned frame[$], input int frame_id,
                                     input int gap, input int trigger_ids[$],
                                     input int trigger_ends[$]);
    int start_at = char_value.size();
    push_char(CH_START, 1, frame_id, 0, 0);
    for (int i = 0; i < 6; i++) push_char(8'h55, 0, frame_id, 0, 0);
    push_char(8'hD5, 0, frame_id, 0, 0);
    foreach (frame[i]) begin
      push_char(frame[i], 0, frame_id, (i == frame.size() - 4) ? 2 : 0, frame_id);
      if (i == fault_byte && fault_kind != 7) begin
        char_event[char_event.size()-1] = fault_kind;
        char_event_id[char_event_id.size()-1] = frame_id;
      end
      foreach (trigger_ends[t]) begin
        if (trigger_ends[t] - 1 == i) begin
          char_event[char_event.size()-1] = (char_event[char_event.size()-1] == 2) ? 4 : 1;
          char_event_id[char_event_id.size()-1] = trigger_ids[t];
        end
      end
    end
    push_char(CH_TERM, 1, frame_id, (fault_kind == 7 && fault_byte >= 0) ? 7 : 3, frame_id);
    for (int i = 0; i < gap; i++) push_char(CH_IDLE, 1, -1, 0, 0);
    fault_byte = -1;
  endfunction

  function automatic void send_raw(bit [65:0] unscrambled);
    raw_blocks.push_back(unscrambled);
  endfunction

  function automatic void push_char(byte unsigned value, bit ctrl, int frame_id, int kind, int id);
    char_value.push_back(value);
    char_ctrl.push_back(ctrl);
    char_frame.push_back(frame_id);
    char_event.push_back(kind);
    char_event_id.push_back(id);
  endfunction

  function automatic bit idle_now();
    return char_value.size() == 0 && raw_blocks.size() == 0;
  endfunction

  // next unscrambled block from the character queue, aligning a start to lane 0 or 4
  function automatic void next_plain(output bit [65:0] plain, output int frame_id, output bit [63:0] mask);
    byte unsigned value[8];
    bit ctrl[8];
    bit [1:0] sync;
    bit [63:0] payload;
    int count = 0;
    bit start_block = 0;
    bit bad_type = 0;
    bit term_in_block = 0;

    frame_id = -1;
    mask = '1;
    if (raw_blocks.size() != 0) begin
      plain = raw_blocks.pop_front();
      return;
    end

    while (count < 8) begin
      if (char_value.size() == 0) begin
        value[count] = CH_IDLE;
        ctrl[count] = 1;
        count++;
        continue;
      end
      // no block type carries a terminate and a start, so the start waits for the next block
      if (char_ctrl[0] && char_value[0] == CH_START && count != 0 && !(count == 4 && allow_lane4 && !term_in_block)) begin
        value[count] = CH_IDLE;
        ctrl[count] = 1;
        count++;
        continue;
      end
      if (char_ctrl[0] && char_value[0] == CH_START) start_block = 1;
      if (char_ctrl[0] && char_value[0] == CH_TERM) term_in_block = 1;
      value[count] = char_value.pop_front();
      ctrl[count] = char_ctrl.pop_front();
      if (char_frame[0] >= 0) frame_id = char_frame[0];
      void'(char_frame.pop_front());
      if (char_event[0] == 7) begin
        bad_type = 1;
        event_block.push_back(generated_blocks);
        event_kind.push_back(3);
        event_id.push_back(char_event_id[0]);
      end else if (char_event[0] != 0) begin
        if (char_event[0] == 4) begin
          event_block.push_back(generated_blocks);
          event_kind.push_back(1);
          event_id.push_back(char_event_id[0]);
          event_block.push_back(generated_blocks);
          event_kind.push_back(2);
          event_id.push_back(frame_id);
        end else begin
          event_block.push_back(generated_blocks);
          event_kind.push_back(char_event[0]);
          event_id.push_back(char_event_id[0]);
        end
      end
      void'(char_event.pop_front());
      void'(char_event_id.pop_front());
      count++;
    end

    if (!pack_block(value, ctrl, sync, payload)) begin
      fail($sformatf("lane %0d: characters cannot be encoded", LANE));
      sync = SYNC_CTRL;
      payload = error_block() >> 2;
    end
    for (int i = 0; i < 8; i++) begin
      if (ctrl[i] && value[i] == CH_TERM) terminates_sent[i]++;
    end
    if (bad_type) payload[7:0] = 8'h00;
    plain = {payload, sync};

    // preamble bytes are not checked, so noise there is not held against the frame
    if (start_block) mask = (payload[7:0] == 8'h78) ? 64'hFF : 64'hFF_FFFF_FFFF;
  endfunction

  function automatic void shift_in();
    bit [65:0] plain;
    bit [63:0] scrambled;
    int frame_id;
    bit [63:0] mask;

    if (pending_skew > 0) begin
      plain = idle_block();
      frame_id = -1;
      mask = '1;
      pending_skew--;
    end else begin
      next_plain(plain, frame_id, mask);
    end
    // scrambled inline, because a nested inout argument loses its update in one simulator
    for (int i = 0; i < 64; i++) begin
      scrambled[i] = plain[i+2] ^ scramble_state[38] ^ scramble_state[57];
      scramble_state = {scramble_state[56:0], scrambled[i]};
    end
    window_line[0] = window_line[1];
    window_plain[0] = window_plain[1];
    window_frame[0] = window_frame[1];
    window_mask[0] = window_mask[1];
    window_block[0] = window_block[1];
    window_line[1] = {scrambled, plain[1:0]};
    window_plain[1] = plain;
    window_frame[1] = frame_id;
    window_mask[1] = mask;
    window_block[1] = generated_blocks;
    generated_blocks++;
  endfunction

  function automatic real chance();
    return real'($urandom) / 4294967296.0;
  endfunction

  // start from a random bit position so that the receiver must slip to find lock
  function automatic void start(real blocks_per_cycle, int offset, int skew = 0);
    rate = blocks_per_cycle;
    bit_offset = offset;
    pending_skew = skew;
    credit = chance();
    active = 1;
    shift_in();
    shift_in();
  endfunction

  always @(posedge clk) begin
    bit [131:0] both;
    bit [65:0] out;
    bit [63:0] plain_seen;
    bit present;

    if (slip && active) begin
      bit_offset++;
      if (bit_offset == 66) begin
        bit_offset = 0;
        shift_in();
      end
    end

    present = 0;
    if (active && !signal_lost) begin
      credit += rate * (1.0 + ppm * 1.0e-6);
      if (credit >= 1.0 && !(gap_chance > 0.0 && chance() < gap_chance)) begin
        credit -= 1.0;
        present = 1;
      end
      if (credit > 2.0) credit = 2.0;
    end

    if (present) begin
      both = {window_line[1], window_line[0]};
      out = both[bit_offset+:66];

      // faults and noise after the scrambler, as the line would add them
      if (header_burst > 0) begin
        out[1:0] = 2'b11;
        header_burst--;
      end
      for (int i = 0; i < event_block.size() && event_block[i] <= window_block[0]; i++) begin
        if (event_block[i] == window_block[0] && event_kind[i] == 5) out[1:0] = 2'b00;
        if (event_block[i] == window_block[0] && event_kind[i] == 6) begin
          out[1:0] = 2'b11;
          header_burst = burst_length - 1;
        end
      end

      if (header_error_rate > 0.0 && chance() < header_error_rate) begin
        out[$urandom_range(1, 0)] ^= 1'b1;
        header_errors++;
      end
      if (payload_error_rate > 0.0 && chance() < payload_error_rate) begin
        out[$urandom_range(65, 2)] ^= 1'b1;
        payload_errors++;
      end

      // what the receiver will see, against what was sent, marks a frame hit by noise
      for (int i = 0; i < 64; i++) begin
        plain_seen[i] = out[i+2] ^ check_state[38] ^ check_state[57];
        check_state = {check_state[56:0], out[i+2]};
      end
      if (bit_offset == 0 && window_frame[0] >= 0) begin
        if (out[1:0] != window_plain[0][1:0]
            || ((plain_seen ^ window_plain[0][65:2]) & window_mask[0]) != 0) begin
          if (frames.exists(window_frame[0])) frames[window_frame[0]].noise_hit = 1;
        end
      end

      // record the cycle in which the block will be at rx_block
      while (event_block.size() != 0 && event_block[0] <= window_block[0]) begin
        if (event_block[0] == window_block[0]) begin
          case (event_kind[0])
            1: if (triggers.exists(event_id[0])) triggers[event_id[0]].done_cycle = longint'(cycle) + 1;
            2: if (frames.exists(event_id[0])) frames[event_id[0]].fcs_cycle = longint'(cycle) + 1;
            3: if (frames.exists(event_id[0])) frames[event_id[0]].end_cycle = longint'(cycle) + 1;
            default: ;
          endcase
        end
        void'(event_block.pop_front());
        void'(event_kind.pop_front());
        void'(event_id.pop_front());
      end

      block <= out;
      valid <= 1'b1;
      shift_in();
    end else begin
      valid <= 1'b0;
      block <= {$urandom, $urandom, 2'b00};
    end
  end

endmodule
