// 40GBASE-R marker lock for one physical lane. We look for two blocks that match the same PCS
// lane's marker AM_INTERVAL + 1 valid blocks apart and then treat every block at that position as
// a marker slot. Four missed slots in a row drop lock, and each matching slot checks the BIP3 of
// the blocks since the slot before it.
module af_am_lock
  import af_pkg::*;
#(
    parameter type lane_blk_t = af_pkg::af_lane_blk_t,
    parameter type am_cfg_t   = af_pkg::af_am_cfg_t,
    parameter type am_state_t = af_pkg::af_am_state_t,
    parameter type events_t   = af_pkg::af_events_t
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      used,
    input  logic      block_locked,
    input  am_cfg_t   am,
    input  lane_blk_t lane_blk,
    output am_state_t state,
    output events_t   events
);

  localparam int unsigned INTERVAL_W = 16;
  localparam int unsigned PCS_W = 2;
  localparam int unsigned MISS_W = 2;
  localparam int unsigned BIP_W = 8;
  localparam int unsigned PAYLOAD_BYTES = 8;
  localparam int unsigned HALF_BYTES = 4;
  localparam logic [MISS_W-1:0] LAST_MISS = MISS_W'(3);
  localparam logic [INTERVAL_W-1:0] ONE_LEFT = INTERVAL_W'(1);
  localparam int unsigned HEADER_BIP_BIT0 = 3;
  localparam int unsigned HEADER_BIP_BIT1 = 4;

  typedef logic [PAYLOAD_BYTES-1:0][7:0] payload_bytes_t;

  logic locked;
  logic [PCS_W-1:0] pcs_lane;
  logic candidate;
  logic [PCS_W-1:0] candidate_lane;
  logic [INTERVAL_W-1:0] remain;
  logic due;
  logic [MISS_W-1:0] misses;
  logic [BIP_W-1:0] bip;
  logic bip_armed;

  logic run;
  logic take;
  logic reload_due;
  logic slot;
  payload_bytes_t payload;
  logic [1:0] bip_pos;
  logic [LANES-1:0] match;
  logic match_any;
  logic [PCS_W-1:0] match_lane;
  logic [BIP_W-1:0] block_bip;
  logic [BIP_W-1:0] received_bip;
  logic own_match;
  logic gain;
  logic loss;
  logic bip_error;
  logic unused_inputs;

  assign run = used && block_locked;
  assign take = run && lane_blk.valid;
  assign reload_due = (am.interval == '0);
  assign slot = take && locked && due;
  assign payload = payload_bytes_t'(lane_blk.block[BLOCK_W-1:2]);
  assign bip_pos = am.bip_pos[1:0];
  assign unused_inputs = ^{am.bip_pos[2], lane_blk.stamp};

  // marker match per PCS lane
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic bytes_ok;
      logic [7:0] expected;

      bytes_ok = (lane_blk.block[1:0] == SYNC_CTRL);
      for (int unsigned byte_index = 0; byte_index < HALF_BYTES; byte_index++) begin
        expected = marker_byte(am.marker[lane], 2'(byte_index), bip_pos);
        if (byte_index != 32'(bip_pos)) begin
          bytes_ok = bytes_ok && (payload[byte_index] == expected)
              && (payload[byte_index+HALF_BYTES] == ~expected);
        end
      end
      match[lane] = bytes_ok;
    end
  end

  always_comb begin
    match_lane = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (match[lane]) begin
        match_lane = PCS_W'(unsigned'(lane));
      end
    end
  end

  assign match_any = |match;
  assign own_match = match[pcs_lane];

  // Bit i of BIP3 covers payload bit i of every byte, and the two sync header bits fold into bits
  // 3 and 4.
  always_comb begin
    block_bip = '0;
    for (int unsigned byte_index = 0; byte_index < PAYLOAD_BYTES; byte_index++) begin
      block_bip = block_bip ^ payload[byte_index];
    end
    block_bip[HEADER_BIP_BIT0] = block_bip[HEADER_BIP_BIT0] ^ lane_blk.block[0];
    block_bip[HEADER_BIP_BIT1] = block_bip[HEADER_BIP_BIT1] ^ lane_blk.block[1];
  end

  assign received_bip = payload[bip_pos];

  // lock decisions
  assign gain = take && !locked && candidate && due && match[candidate_lane];
  assign loss = slot && !own_match && (misses == LAST_MISS);
  assign bip_error = slot && own_match && bip_armed && (received_bip != bip);

  // search and lock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked         <= 1'b0;
      pcs_lane       <= '0;
      candidate      <= 1'b0;
      candidate_lane <= '0;
      remain         <= '0;
      due            <= 1'b0;
      misses         <= '0;
      bip_armed      <= 1'b0;
    end else if (!run) begin
      locked    <= 1'b0;
      candidate <= 1'b0;
      misses    <= '0;
      bip_armed <= 1'b0;
    end else if (take) begin
      if (locked) begin
        if (!due) begin
          remain <= remain - 1'b1;
          due    <= (remain == ONE_LEFT);
        end else if (loss) begin
          // the slot that drops lock can start the next search
          locked         <= 1'b0;
          misses         <= '0;
          bip_armed      <= 1'b0;
          candidate      <= match_any;
          candidate_lane <= match_lane;
          remain         <= am.interval;
          due            <= reload_due;
        end else begin
          misses    <= own_match ? '0 : misses + 1'b1;
          bip_armed <= 1'b1;
          remain    <= am.interval;
          due       <= reload_due;
        end
      end else if (gain) begin
        locked    <= 1'b1;
        pcs_lane  <= candidate_lane;
        candidate <= 1'b0;
        misses    <= '0;
        bip_armed <= 1'b0;
        remain    <= am.interval;
        due       <= reload_due;
      end else if (candidate && !due) begin
        remain <= remain - 1'b1;
        due    <= (remain == ONE_LEFT);
      end else begin
        candidate      <= match_any;
        candidate_lane <= match_lane;
        remain         <= am.interval;
        due            <= reload_due;
      end
    end
  end

  // BIP3 accumulation, restarted with the block at every marker slot
  always_ff @(posedge clk) begin
    if (take) begin
      if (gain || slot) begin
        bip <= block_bip;
      end else begin
        bip <= bip ^ block_bip;
      end
    end
  end

  always_comb begin
    state          = '0;
    state.locked   = locked;
    state.pcs_lane = pcs_lane;
    state.marker   = slot;
  end

  // events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events                                    <= '0;
      events[CNT_AM_LOCK_LOSS]                  <= loss;
      events[unsigned'(CNT_BIP0)+32'(pcs_lane)] <= bip_error;
    end
  end

  // checks
  logic valid_q;
  logic locked_q;
  logic marker_q;
  logic [PCS_W-1:0] candidate_lane_q;
  logic [INTERVAL_W:0] chk_blocks_q;
  logic [INTERVAL_W-1:0] chk_interval_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q          <= 1'b0;
      locked_q         <= 1'b0;
      marker_q         <= 1'b0;
      candidate_lane_q <= '0;
    end else begin
      valid_q          <= used && lane_blk.valid;
      locked_q         <= locked;
      marker_q         <= take && match[candidate_lane];
      candidate_lane_q <= candidate_lane;
    end
  end

  // valid blocks since the last marker position, and the interval taken there
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_blocks_q   <= '0;
      chk_interval_q <= '0;
    end else if (gain || slot) begin
      chk_blocks_q   <= '0;
      chk_interval_q <= am.interval;
    end else if (take) begin
      chk_blocks_q <= chk_blocks_q + 1'b1;
    end
  end

  a_lane_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) !(used && lane_blk.valid && valid_q))
  else $error("af_am_lock: two valid blocks of a 40GBASE-R lane in adjacent cycles");

  a_drop_out_of_run :
  assert property (@(posedge clk) disable iff (!rst_n) !run |=> !locked && !candidate)
  else $error("af_am_lock: marker lock held without block lock in 40GBASE-R");

  a_lock_or_search :
  assert property (@(posedge clk) disable iff (!rst_n) !(locked && candidate))
  else $error("af_am_lock: search running while locked");

  a_due_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(locked || candidate) || (due == (remain == '0)))
  else $error("af_am_lock: marker position flag apart from its count");

  a_lock_on_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      locked && !locked_q |-> marker_q && (pcs_lane == candidate_lane_q))
  else $error("af_am_lock: lock gained without a matching marker");

  // AM_INTERVAL can be written while the lane holds lock. Each slot is placed with the value that
  // stood at the slot or gaining block before it, so a write moves the slot after the next one.
  a_slot_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && locked |-> (slot == (chk_blocks_q == {1'b0, chk_interval_q})))
  else $error("af_am_lock: marker slot misplaced after %0d blocks", $sampled(chk_blocks_q));

endmodule
