// RX lane model: SerDes, gearbox and PCS transmitter of the far end
`timescale 1ns / 1ps
module af_tb_rx_lane
  import af_tb_pkg::*;
#(
    parameter int LANE = 0
) (
    input  logic                   clk,
    input  longint unsigned        cycle,
    input  logic                   slip,
    output logic            [65:0] block,
    output logic                   valid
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

  // 40GBASE-R: pcs40 makes this a physical lane that carries PCS lane pcs_lane, and source40 makes
  // lane 0 also the far end's PCS, which scrambles the aggregate stream and deals it out
  bit pcs40;
  bit source40;
  int pcs_lane;
  int rounds_to_marker;
  bit [7:0] bip_sum[4];
  int bip_flips[4];
  longint window_index[2] = '{-1, -1};
  bit window_shown[2];
  bit window_marker[2];
  longint last_index = -1;
  longint next_check;
  longint source_base;
  longint stamp40;
  bit [57:0] aggregate_state = '1;
  int unsigned markers_hit;

  // markers still to be sent with a wrong marker byte
  int markers_to_spoil;

  // a bad sync header fault also hits the other block of its read-out pair
  bit fault_pair;
  longint pair_pending = -1;

  // faults attached to a frame byte by the next send_frame: 5 bad sync header, 6 header burst,
  // 7 invalid block type before scrambling, 8 no terminate (the next start closes the frame)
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
    if (fault_kind == 8 && fault_byte >= 0) begin
      fault_byte = -1;
      fault_kind = 0;
      return;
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
  function automatic void next_plain(output bit [65:0] plain, output int frame_id,
                                     output bit [63:0] mask);
    byte unsigned value[8];
    bit ctrl[8];
    bit [1:0] sync;
    bit [63:0] payload;
    int count = 0;
    bit start_block = 0;
    bit bad_type = 0;
    bit term_in_block = 0;
    int term_at = 0;

    frame_id = -1;
    mask = '1;
    if (raw_blocks.size() != 0) begin
      plain = raw_blocks.pop_front();
      return;
    end

    while (count < 8) begin
      if (char_value.size() == 0) begin
        value[count] = CH_IDLE;
        ctrl[count]  = 1;
        count++;
        continue;
      end
      // no block type carries a terminate and a start, so the start waits for the next block
      if (char_ctrl[0] && char_value[0] == CH_START && count != 0 && !(count == 4 && allow_lane4 && !term_in_block)) begin
        value[count] = CH_IDLE;
        ctrl[count]  = 1;
        count++;
        continue;
      end
      if (char_ctrl[0] && char_value[0] == CH_START) start_block = 1;
      if (char_ctrl[0] && char_value[0] == CH_TERM) begin
        term_in_block = 1;
        term_at = count;
      end
      value[count] = char_value.pop_front();
      ctrl[count]  = char_ctrl.pop_front();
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

    // Noise is held against the frame only where the receiver looks: not in the preamble, the
    // control codes of a start block or the pad bits between a terminate's data and its codes.
    if (start_block) mask = 64'hFF;
    if (term_in_block && !bad_type && term_at < 7) mask[8+8*term_at+:7] = 7'h7F << (7 - term_at);
  endfunction

  // One round of the aggregate stream, or a marker round, into the PCS lane queues
  function automatic void deal_round();
    bit [65:0] plain;
    bit [65:0] line;
    bit [63:0] scrambled;
    int frame_id;
    bit [63:0] mask;

    if (rounds_to_marker == 0) begin
      for (int l = 0; l < 4; l++) begin
        bit [7:0] bip3 = bip_sum[l];
        if (bip_flips[l] > 0) begin
          bip3 ^= 8'h01 << ($urandom_range(7, 0));
          bip_flips[l]--;
        end
        line = marker_block(l, bip3);
        pcs_queue[l].push_back(line);
        pcs_queue_index[l].push_back(-1);
        if (loop40) loop_queue[l].push_back(line);
        bip_sum[l] = bip3_of(line);
      end
      rounds_to_marker = am_interval;
      return;
    end

    for (int l = 0; l < 4; l++) begin
      longint index = generated_blocks;
      next_plain(plain, frame_id, mask);
      for (int i = 0; i < 64; i++) begin
        scrambled[i]   = plain[i+2] ^ scramble_state[38] ^ scramble_state[57];
        scramble_state = {scramble_state[56:0], scrambled[i]};
      end
      line = {scrambled, plain[1:0]};
      pcs_queue[l].push_back(line);
      pcs_queue_index[l].push_back(index);
      if (loop40) loop_queue[l].push_back(line);
      bip_sum[l] ^= bip3_of(line);
      if (index == pair_pending) begin
        fault40[index] = 5;
        fault_pair = 0;
      end
      plain40[index] = plain;
      frame40[index] = frame_id;
      mask40[index]  = mask;
      for (int i = 0; i < event_block.size() && event_block[i] <= index; i++) begin
        if (event_block[i] == index && (event_kind[i] == 5 || event_kind[i] == 6)) begin
          fault40[index] = event_kind[i];
          burst40[index] = burst_length;
          if (fault_pair && event_kind[i] == 5 && (index - source_base) % 2 == 1) begin
            fault40[index-1] = 5;
            fault_pair = 0;
          end
          if (fault_pair && event_kind[i] == 5 && (index - source_base) % 2 == 0)
            pair_pending = index + 1;
        end
      end
      generated_blocks++;
    end
    rounds_to_marker--;
  endfunction

  // keep every PCS lane a few blocks ahead of the earliest physical lane
  function automatic void fill40();
    int shortest;
    do begin
      shortest = pcs_queue[0].size();
      for (int l = 1; l < 4; l++)
      if (pcs_queue[l].size() < shortest) shortest = pcs_queue[l].size();
      if (loop40 && loop_queue[0].size() < shortest) shortest = loop_queue[0].size();
      if (shortest < 6) deal_round();
    end while (shortest < 6);
  endfunction

  // The trigger and frame events of every block up to BLOCK, those of BLOCK stamped with STAMP
  // (and a trigger with the PCS lane, if one is given)
  function automatic void stamp_events(longint block, longint stamp, int pcs_lane);
    while (event_block.size() != 0 && event_block[0] <= block) begin
      if (event_block[0] == block) begin
        case (event_kind[0])
          1: begin
            if (triggers.exists(event_id[0])) begin
              triggers[event_id[0]].done_cycle = stamp;
              if (pcs_lane >= 0) triggers[event_id[0]].done_lane = pcs_lane;
            end
          end
          2: if (frames.exists(event_id[0])) frames[event_id[0]].fcs_cycle = stamp;
          3: if (frames.exists(event_id[0])) frames[event_id[0]].end_cycle = stamp;
          default: ;
        endcase
      end
      void'(event_block.pop_front());
      void'(event_kind.pop_front());
      void'(event_id.pop_front());
    end
  endfunction

  // line faults and clock offset
  function automatic void set_noise(real header_rate, real payload_rate, real gap, real lane_ppm);
    header_error_rate = header_rate;
    payload_error_rate = payload_rate;
    gap_chance = gap;
    ppm = lane_ppm;
  endfunction

  // Blocks in aggregate order as they reached rx_block: the noise check through the receiver's
  // descrambler, and trigger cycles stamped with the latest arrival so far
  function automatic void check40();
    while (arrival40.exists(
        next_check
    )) begin
      longint index = next_check;
      bit [65:0] seen = received40[index];
      bit [63:0] plain_seen;
      if (arrival40[index] > stamp40) stamp40 = arrival40[index];
      for (int i = 0; i < 64; i++) begin
        plain_seen[i]   = seen[i+2] ^ aggregate_state[38] ^ aggregate_state[57];
        aggregate_state = {aggregate_state[56:0], seen[i+2]};
      end
      if (frame40.exists(index) && frame40[index] >= 0) begin
        if (seen[1:0] != plain40[index][1:0] || ((plain_seen ^ plain40[index][65:2]) & mask40[index]) != 0) begin
          if (frames.exists(frame40[index])) frames[frame40[index]].noise_hit = 1;
          if (trace_noise) begin
            $display("tb: block %0d of frame %0d differs: header %b sent %b, payload %h sent %h",
                     index, frame40[index], seen[1:0], plain40[index][1:0], plain_seen,
                     plain40[index][65:2]);
          end
        end
      end
      stamp_events(index, stamp40, int'((index - source_base) % 4));
      arrival40.delete(index);
      received40.delete(index);
      plain40.delete(index);
      mask40.delete(index);
      if (frame40.exists(index - 64)) frame40.delete(index - 64);
      if (fault40.exists(index)) fault40.delete(index);
      if (burst40.exists(index)) burst40.delete(index);
      next_check++;
    end
  endfunction

  // the far end starts dealing from here, with a marker round first
  function automatic void start_source40();
    for (int l = 0; l < 4; l++) begin
      pcs_queue[l].delete();
      pcs_queue_index[l].delete();
      bip_sum[l] = '0;
      lane_ticks[l] = 0;
    end
    arrival40.delete();
    received40.delete();
    plain40.delete();
    frame40.delete();
    mask40.delete();
    fault40.delete();
    burst40.delete();
    rounds_to_marker = 0;
    next_check = generated_blocks;
    source_base = generated_blocks;
    stamp40 = 0;
    source40 = 1;
    fill40();
  endfunction

  // A block taken out of the window without reaching rx_block is lost to the receiver.
  function automatic void lose_window_block();
    if (pcs40 && window_index[0] >= 0 && !window_shown[0]) begin
      arrival40[window_index[0]]  = longint'(cycle) + 1;
      received40[window_index[0]] = {$urandom, $urandom, 2'b11};
    end
  endfunction

  // Skew grows by garbage blocks on this lane, and shrinks by blocks that never arrive.
  function automatic void add_skew(int blocks);
    if (blocks >= 0) begin
      pending_skew += blocks;
      return;
    end
    for (int i = 0; i < -blocks && pcs_queue[pcs_lane].size() > 0; i++) begin
      longint index = pcs_queue_index[pcs_lane].pop_front();
      void'(pcs_queue[pcs_lane].pop_front());
      if (index >= 0) begin
        arrival40[index]  = longint'(cycle) + 1;
        received40[index] = {$urandom, $urandom, 2'b11};
      end
    end
  endfunction

  function automatic void shift_in();
    bit [65:0] plain;
    bit [63:0] scrambled;
    int frame_id;
    bit [63:0] mask;

    if (pcs40) begin
      lose_window_block();
      window_line[0]   = window_line[1];
      window_plain[0]  = window_plain[1];
      window_frame[0]  = window_frame[1];
      window_index[0]  = window_index[1];
      window_shown[0]  = window_shown[1];
      window_marker[0] = window_marker[1];
      window_block[0]  = window_block[1];
      window_shown[1]  = 0;
      if (pending_skew > 0) begin
        window_line[1]   = {$urandom, $urandom, SYNC_DATA};
        window_index[1]  = -1;
        window_marker[1] = 0;
        pending_skew--;
      end else if (pcs_queue[pcs_lane].size() == 0) begin
        fail($sformatf("lane %0d: PCS lane %0d ran dry", LANE, pcs_lane));
        window_line[1]   = idle_block();
        window_index[1]  = -1;
        window_marker[1] = 0;
      end else begin
        window_line[1]   = pcs_queue[pcs_lane].pop_front();
        window_index[1]  = pcs_queue_index[pcs_lane].pop_front();
        window_marker[1] = window_index[1] < 0;
      end
      window_frame[1] = -1;
      return;
    end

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
      scrambled[i]   = plain[i+2] ^ scramble_state[38] ^ scramble_state[57];
      scramble_state = {scramble_state[56:0], scrambled[i]};
    end
    window_line[0]  = window_line[1];
    window_plain[0] = window_plain[1];
    window_frame[0] = window_frame[1];
    window_mask[0]  = window_mask[1];
    window_block[0] = window_block[1];
    window_line[1]  = {scrambled, plain[1:0]};
    window_plain[1] = plain;
    window_frame[1] = frame_id;
    window_mask[1]  = mask;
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
    if (pcs40) begin
      lane_ticks[LANE]   = 0;
      lane_running[LANE] = 1;
    end
    shift_in();
    shift_in();
  endfunction

  // what the receiver will see, against what was sent, marks a frame hit by noise, and the
  // trigger and frame events get the cycle in which their block is at rx_block
  function automatic void record10(bit [65:0] out);
    bit [63:0] plain_seen;
    for (int i = 0; i < 64; i++) begin
      plain_seen[i] = out[i+2] ^ check_state[38] ^ check_state[57];
      check_state   = {check_state[56:0], out[i+2]};
    end
    if (bit_offset == 0 && window_frame[0] >= 0) begin
      if (out[1:0] != window_plain[0][1:0]
          || ((plain_seen ^ window_plain[0][65:2]) & window_mask[0]) != 0) begin
        if (frames.exists(window_frame[0])) frames[window_frame[0]].noise_hit = 1;
      end
    end
    stamp_events(window_block[0], longint'(cycle) + 1, -1);
  endfunction

  // In 40GBASE-R the source checks the blocks in aggregate order. A marker hit by noise only
  // costs a BIP error or a miss.
  function automatic void record40(bit [65:0] out);
    if (window_index[0] >= 0) begin
      arrival40[window_index[0]] = longint'(cycle) + 1;
      received40[window_index[0]] = out;
      last_index = window_index[0];
    end else if (window_marker[0] && out != window_line[0]) begin
      markers_hit++;
    end
    window_shown[0] = 1;
  endfunction

  always @(posedge clk) begin
    bit [131:0] both;
    bit [65:0] out;
    bit present;
    bit due;

    if (source40) begin
      check40();
      fill40();
    end

    if (slip && active) begin
      bit_offset++;
      if (bit_offset == 66) begin
        bit_offset = 0;
        shift_in();
      end
    end

    present = 0;
    due = 0;
    if (active && (!signal_lost || pcs40)) begin
      credit += rate * (1.0 + ppm * 1.0e-6);
      if (credit >= 1.0 && !(gap_chance > 0.0 && chance() < gap_chance)) due = 1;

      // In 40GBASE-R a lane sends at most every other cycle. The four lanes share the far end's
      // clock, so a lane that runs more than two blocks ahead of the others waits for them.
      if (due && pcs40 && valid) due = 0;
      if (due && pcs40) begin
        for (int l = 0; l < 4; l++) begin
          if (lane_running[l] && lane_ticks[LANE] > lane_ticks[l] + 2) due = 0;
        end
      end
      if (due) begin
        credit -= 1.0;
        if (pcs40) lane_ticks[LANE]++;
        if (signal_lost) shift_in();
        else present = 1;
      end
      if (credit > 2.0) credit = 2.0;
    end

    if (present) begin
      both = {window_line[1], window_line[0]};
      out  = both[bit_offset+:66];

      // faults and noise after the scrambler, as the line would add them
      if (header_burst > 0) begin
        out[1:0] = 2'b11;
        header_burst--;
      end
      if (pcs40 && window_index[0] >= 0 && fault40.exists(window_index[0])) begin
        out[1:0] = (fault40[window_index[0]] == 5) ? 2'b00 : 2'b11;
        if (fault40[window_index[0]] == 6) header_burst = burst40[window_index[0]] - 1;
      end
      for (
          int i = 0; i < event_block.size() && event_block[i] <= window_block[0] && !pcs40; i++
      ) begin
        if (event_block[i] == window_block[0] && event_kind[i] == 5) out[1:0] = 2'b00;
        if (event_block[i] == window_block[0] && event_kind[i] == 6) begin
          out[1:0] = 2'b11;
          header_burst = burst_length - 1;
        end
      end

      if (pcs40 && window_marker[0] && markers_to_spoil > 0) begin
        out[2+8*(((am_bip_pos&3)+1)%4)] ^= 1'b1;
        markers_to_spoil--;
      end

      if (header_error_rate > 0.0 && chance() < header_error_rate) begin
        out[$urandom_range(1, 0)] ^= 1'b1;
        header_errors++;
      end
      if (payload_error_rate > 0.0 && chance() < payload_error_rate) begin
        out[$urandom_range(65, 2)] ^= 1'b1;
        payload_errors++;
      end

      if (pcs40) record40(out);
      else record10(out);
      block <= out;
      valid <= 1'b1;
      shift_in();
    end else begin
      valid <= 1'b0;
      block <= {$urandom, $urandom, 2'b00};
    end
  end

endmodule
