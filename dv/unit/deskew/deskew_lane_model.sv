// 40GBASE-R receive lane model: block stream, PCS lanes, markers with BIP, skew and lane rates
package deskew_lane_pkg;
  import af_pkg::*;

  typedef logic [BLOCK_W-1:0] block_t;

  localparam real NOMINAL_RATE = 0.390625;
  localparam int unsigned INDEX_LSB = 34;

  // IEEE 802.3 Clause 82 BIP3 bit of every block bit, block bit 0 first
  // verilog_format: off
  localparam int BIP_BIT[BLOCK_W] = '{
      3, 4,
      0, 1, 2, 3, 4, 5, 6, 7,
      0, 1, 2, 3, 4, 5, 6, 7,
      0, 1, 2, 3, 4, 5, 6, 7,
      0, 1, 2, 3, 4, 5, 6, 7,
      0, 1, 2, 3, 4, 5, 6, 7,
      0, 1, 2, 3, 4, 5, 6, 7,
      0, 1, 2, 3, 4, 5, 6, 7,
      0, 1, 2, 3, 4, 5, 6, 7
  };
  // verilog_format: on

  function automatic logic [7:0] bip3_of(input block_t parity);
    logic [7:0] bip;
    bip = '0;
    for (int b = 0; b < BLOCK_W; b++) begin
      bip[BIP_BIT[b]] ^= parity[b];
    end
    return bip;
  endfunction

  // payload byte k sits at block bits 8k+9:8k+2
  function automatic block_t marker_block(input logic [23:0] marker, input logic [1:0] bip_pos,
                                          input logic [7:0] bip3);
    logic [7:0] payload[8];
    int next_byte;
    next_byte = 0;
    for (int k = 0; k < 4; k++) begin
      if (k == int'(bip_pos)) begin
        payload[k]   = bip3;
        payload[k+4] = ~bip3;
      end else begin
        payload[k]   = marker[8*next_byte+:8];
        payload[k+4] = ~marker[8*next_byte+:8];
        next_byte++;
      end
    end
    return {
      payload[7],
      payload[6],
      payload[5],
      payload[4],
      payload[3],
      payload[2],
      payload[1],
      payload[0],
      SYNC_CTRL
    };
  endfunction

  // block bits of the first marker byte and of its inverse, so a flip of both keeps BIP3
  function automatic block_t marker_damage(input logic [1:0] bip_pos);
    int first_byte;
    block_t mask;
    first_byte = (bip_pos == 2'd0) ? 1 : 0;
    mask = '0;
    mask[8*first_byte+2] = 1'b1;
    mask[8*(first_byte+4)+2] = 1'b1;
    return mask;
  endfunction

  // the n-th permutation of four lanes, n = 0 to 23
  function automatic void permutation(input int number, output int lanes[LANES]);
    int pool [$];
    int rest;
    pool = '{0, 1, 2, 3};
    rest = number;
    for (int k = LANES; k > 0; k--) begin
      int pick;
      int radix;
      radix = 1;
      for (int f = 2; f < k; f++) radix *= f;
      pick = rest / radix;
      rest = rest % radix;
      lanes[LANES-k] = pool[pick];
      pool.delete(pick);
    end
  endfunction

  // Aggregate stream of frames and idles. Every block carries its stream index in payload bytes 4
  // to 7, and the rest looks like a frame, so a marker round can fall anywhere inside one.
  class block_stream;
    block_t blocks[$];
    int frame_of[$];
    longint arrival[$];
    block_t damage[longint];
    int unsigned frames;
    int state;
    int remaining;

    function new();
      frames = 0;
      state = 0;
      remaining = 2;
    endfunction

    function void grow();
      longint index;
      block_t block;
      logic [31:0] tag;
      int frame;
      index = blocks.size();
      tag   = 32'(index);
      frame = 0;
      case (state)
        0: begin
          block = {tag, 24'h000000, BT_IDLE, SYNC_CTRL};
          remaining--;
          if (remaining <= 0) state = 1;
        end
        1: begin
          frames++;
          frame = frames;
          block = {tag, 24'h555555, BT_S0, SYNC_CTRL};
          remaining = $urandom_range(4, 190);
          state = 2;
        end
        2: begin
          frame = frames;
          block = {tag, 16'(frames), 16'(remaining), SYNC_DATA};
          remaining--;
          if (remaining <= 0) state = 3;
        end
        default: begin
          logic [7:0] terminate[8];
          frame = frames;
          terminate = '{BT_T0, BT_T1, BT_T2, BT_T3, BT_T4, BT_T5, BT_T6, BT_T7};
          block = {tag, 8'h00, 16'(frames), terminate[$urandom_range(7)], SYNC_CTRL};
          remaining = $urandom_range(1, 3);
          state = 0;
        end
      endcase
      blocks.push_back(block);
      frame_of.push_back(frame);
      arrival.push_back(-1);
    endfunction

    function block_t get(longint index);
      while (blocks.size() <= index) grow();
      return blocks[index];
    endfunction

    // the block as received, with any channel error
    function block_t received(longint index);
      block_t block;
      block = get(index);
      if (damage.exists(index)) block ^= damage[index];
      return block;
    endfunction

    // both neighbours of a marker round inside one frame
    function bit inside_frame(longint index);
      if ((index < 1) || (index >= blocks.size())) return 1'b0;
      return (frame_of[index] != 0) && (frame_of[index] == frame_of[index-1]);
    endfunction
  endclass

  // One PCS lane as it reaches the receiver: markers every interval + 1 blocks, BIP3 over the
  // blocks sent, and a valid pattern at about 0.39 blocks per cycle with its own ppm offset and
  // random gaps. Holding back blocks delays the lane against the others, which is how skew is set.
  class pcs_lane;
    int pcs;
    int marker_lane;
    longint position;
    block_t parity;
    real ppm;
    real credit;
    real nominal;
    longint counted;
    int gap;
    int gap_permille;
    int max_gap;
    longint hold;
    int damaged_markers;
    int kind;
    bit bad_bip;
    bit bad_data;
    bit running;
    bit sent_last;
    longint markers_in_frame;
    longint marker_arrival[longint];

    function new(int lane);
      pcs = lane;
      marker_lane = lane;
      position = 0;
      parity = '0;
      ppm = 0.0;
      credit = 0.0;
      nominal = 0.0;
      counted = 0;
      gap = 0;
      gap_permille = 0;
      max_gap = 1;
      hold = 0;
      damaged_markers = 0;
      kind = 0;
      bad_bip = 1'b0;
      bad_data = 1'b0;
      running = 1'b1;
      sent_last = 1'b0;
      markers_in_frame = 0;
    endfunction

    function void set_rate(int ppm_offset, int permille, int longest_gap);
      ppm = real'(ppm_offset);
      gap_permille = permille;
      max_gap = longest_gap;
    endfunction

    // One cycle. Returns 1 with the block for the lane input register, and kind tells a data
    // block (0), a marker (1) and a damaged marker (2) apart.
    function bit step(block_stream stream, af_am_cfg_t cfg, longint cycle, output block_t block);
      real rate;
      longint period;
      block = '0;
      if (!running) return 1'b0;

      // rate, with the wander kept within three blocks of nominal
      nominal += NOMINAL_RATE;
      if (real'(counted) - nominal > 3.0) ppm = (ppm > 0.0) ? -ppm : ppm;
      if (real'(counted) - nominal < -3.0) ppm = (ppm < 0.0) ? -ppm : ppm;
      rate = NOMINAL_RATE * (1.0 + ppm * 1.0e-6);
      credit += rate;
      if (gap > 0) begin
        gap--;
        return 1'b0;
      end
      if ((gap_permille > 0) && ($urandom_range(999) < gap_permille)) begin
        gap = $urandom_range(max_gap, 1) - 1;
        return 1'b0;
      end
      // two valid blocks of a lane are at least two cycles apart
      if (sent_last) begin
        sent_last = 1'b0;
        return 1'b0;
      end
      if (credit < 1.0) return 1'b0;
      credit -= 1.0;
      sent_last = 1'b1;
      counted++;
      if (hold > 0) begin
        hold--;
        return 1'b0;
      end

      // marker or data at this lane position
      period = longint'(cfg.interval) + 1;
      if ((position % period) == 0) begin
        logic [7:0] bip3;
        longint data_round;
        bip3 = bip3_of(parity);
        if (bad_bip) bip3 ^= 8'h10;
        bad_bip = 1'b0;
        block = marker_block(cfg.marker[marker_lane], cfg.bip_pos[1:0], bip3);
        parity = block;
        kind = 1;
        if (damaged_markers > 0) begin
          block ^= marker_damage(cfg.bip_pos[1:0]);
          damaged_markers--;
          kind = 2;
        end
        data_round = (position / period) * longint'(cfg.interval);
        void'(stream.get(4 * data_round));
        if (stream.inside_frame(4 * data_round)) markers_in_frame++;
        marker_arrival[position/period] = cycle;
      end else begin
        longint data_round;
        longint index;
        data_round = position - position / period - 1;
        index = 4 * data_round + pcs;
        block = stream.get(index);
        kind = 0;
        parity ^= block;
        if (bad_data) begin
          block_t flip;
          flip = '0;
          flip[10] = 1'b1;
          stream.damage[index] = flip;
          block ^= flip;
          bad_data = 1'b0;
        end
        stream.arrival[index] = cycle;
      end
      position++;
      return 1'b1;
    endfunction
  endclass

endpackage
