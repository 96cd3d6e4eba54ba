// Cover points of the port engine, bound into af_t2t_top in the coverage build
module af_cover_points
  import af_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input af_dp_cfg_t                   cfg,
    input af_beat_t                     beat,
    input af_lane_blk_t                 dec_in          [SLOTS],
    input logic                         link_up,
    input logic             [LANES-1:0] lane_locked,
    input logic             [LANES-1:0] lane_used,
    input af_walk_t                     walk,
    input af_lookup_t                   lookup,
    input af_fire_t                     fire,
    input logic                         order_start,
    input af_event_counts_t             events,
    input logic                         m_axis_rx_tvalid,
    input logic                         m_axis_rx_tready,
    input logic                         m_axis_rx_tlast,
    input logic                         s_axil_awvalid,
    input logic                         s_axil_awready,
    input logic                         s_axil_arvalid,
    input logic                         s_axil_arready
);

  localparam logic [3:0] IHL_MIN = 4'd5;
  localparam int unsigned TERM_TYPES = 8;
  localparam logic [TERM_TYPES-1:0][7:0] TERM_TYPE = {
    BT_T7, BT_T6, BT_T5, BT_T4, BT_T3, BT_T2, BT_T1, BT_T0
  };

  // decoder input, per slot
  logic [SLOTS-1:0] slot_control;
  logic [SLOTS-1:0] slot_start;
  logic [SLOTS-1:0] slot_term;
  logic [TERM_TYPES-1:0] term_end;

  always_comb begin
    term_end = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      logic [7:0] block_type;
      block_type = u_rx_decode.payload[slot][7:0];
      slot_control[slot] = u_rx_decode.slot_active[slot]
          && (u_rx_decode.in_blk[slot].block[1:0] == SYNC_CTRL);
      slot_start[slot] = slot_control[slot]
          && ((block_type == BT_S0) || (block_type == BT_S4) || (block_type == BT_O0_S4));
      slot_term[slot] = 1'b0;
      for (int unsigned kind = 0; kind < TERM_TYPES; kind++) begin
        if (slot_control[slot] && (block_type == TERM_TYPE[kind])) begin
          slot_term[slot] = 1'b1;
          term_end[kind]  = term_end[kind] || u_rx_decode.slot_end[slot];
        end
      end
    end
  end

  // first cycle after reset
  logic settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  // beat boundaries
  beat_close_sof_8 :
  cover property (@(posedge clk) disable iff (!rst_n)
    beat.valid && beat.close && (beat.sof_idx == 4'd8));

  beat_close_sof_12 :
  cover property (@(posedge clk) disable iff (!rst_n)
    beat.valid && beat.close && (beat.sof_idx == 4'd12));

  beat_sof_eof :
  cover property (@(posedge clk) disable iff (!rst_n) beat.valid && beat.sof && beat.eof);

  beat_term_start :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_rx_decode.slot_end[0] && slot_term[0] && slot_start[1]);

  beat_two_slots :
  cover property (@(posedge clk) disable iff (!rst_n) link_up && dec_in[0].valid && dec_in[1].valid);

  // terminate types that end a frame
  term_t0 :
  cover property (@(posedge clk) disable iff (!rst_n) term_end[0]);

  term_t1 :
  cover property (@(posedge clk) disable iff (!rst_n) term_end[1]);

  term_t2 :
  cover property (@(posedge clk) disable iff (!rst_n) term_end[2]);

  term_t3 :
  cover property (@(posedge clk) disable iff (!rst_n) term_end[3]);

  term_t4 :
  cover property (@(posedge clk) disable iff (!rst_n) term_end[4]);

  term_t5 :
  cover property (@(posedge clk) disable iff (!rst_n) term_end[5]);

  term_t6 :
  cover property (@(posedge clk) disable iff (!rst_n) term_end[6]);

  term_t7 :
  cover property (@(posedge clk) disable iff (!rst_n) term_end[7]);

  // frames closed early
  sequence_close :
  cover property (@(posedge clk) disable iff (!rst_n) events[CNT_SEQUENCE] != '0);

  two_invalid_blocks :
  cover property (@(posedge clk) disable iff (!rst_n)
    (events[CNT_SYNC_HDR] > 3'd1) || (events[CNT_BLOCK_TYPE] > 3'd1));

  disable_close :
  cover property (@(posedge clk) disable iff (!rst_n) u_rx_decode.lost && link_up);

  lock_loss_open :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_rx_decode.lost && ((lane_locked & lane_used) != lane_used));

  // frame checks
  giant_cut :
  cover property (@(posedge clk) disable iff (!rst_n) u_frame_parser.giant_cut);

  runt :
  cover property (@(posedge clk) disable iff (!rst_n) events[CNT_RUNT] != '0);

  ipv4_options :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_frame_parser.frame_end && u_frame_parser.ipv4 && (u_frame_parser.ihl > IHL_MIN));

  vlan_one_tag :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_frame_parser.frame_end && u_frame_parser.type_known && (u_frame_parser.tags == 2'd1));

  vlan_two_tags :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_frame_parser.frame_end && u_frame_parser.type_known && (u_frame_parser.tags == 2'd2));

  feed_two_messages :
  cover property (@(posedge clk) disable iff (!rst_n) walk.valid && walk.feed && (&walk.msg_valid));

  // Trigger completion slot. The lookup carries the stamp of the slot that holds the last field
  // byte, and the walk of the same cycle the stamps of both slots, so the slot is known only when
  // they differ. A beat whose slots differ holds two blocks, because an empty slot takes the
  // other's stamp.
  logic slots_differ;

  assign slots_differ = walk.valid && (walk.stamp[0] != walk.stamp[1]);

  trigger_slot_0 :
  cover property (@(posedge clk) disable iff (!rst_n)
    lookup.valid && slots_differ && (lookup.stamp == walk.stamp[0]));

  trigger_slot_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
    lookup.valid && slots_differ && (lookup.stamp == walk.stamp[1]));

  // table, queue and commit point
  lookup_hit :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_trigger_table.s4_valid && (u_trigger_table.way_match != '0));

  lookup_miss :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_trigger_table.s4_valid && (u_trigger_table.way_match == '0));

  fire_taken :
  cover property (@(posedge clk) disable iff (!rst_n) fire.valid);

  fire_deferred :
  cover property (@(posedge clk) disable iff (!rst_n) fire.valid && !fire.start_ok);

  queue_start :
  cover property (@(posedge clk) disable iff (!rst_n) order_start);

  queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) events[CNT_QUEUE_FULL] != '0);

  trigger_bad :
  cover property (@(posedge clk) disable iff (!rst_n) events[CNT_TRIG_BAD] != '0);

  cancel :
  cover property (@(posedge clk) disable iff (!rst_n) events[CNT_CANCEL] != '0);

  kill_slot_0 :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_tx_commit.taken[0] && u_tx_commit.in_blk[0].commit && u_tx_commit.kill[0]);

  kill_slot_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_tx_commit.taken[1] && u_tx_commit.in_blk[1].commit && u_tx_commit.kill[1]);

  // 40GBASE-R transmit rounds
  tx_start_position_0 :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_tx_lanes.round && (u_tx_lanes.round_block[0] == BLOCK_START));

  tx_start_position_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_tx_lanes.round && (u_tx_lanes.round_block[1] == BLOCK_START));

  tx_start_position_2 :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_tx_lanes.round && (u_tx_lanes.round_block[2] == BLOCK_START));

  tx_start_position_3 :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_tx_lanes.round && (u_tx_lanes.round_block[3] == BLOCK_START));

  tx_marker_round :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_tx_lanes.wide_round && u_tx_lanes.marker_round);

  tx_marker_in_frame :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_tx_lanes.wide_round && u_tx_lanes.marker_round && u_tx_lanes.in_frame_q);

  // 40GBASE-R receive
  bip_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n)
    (events[CNT_BIP0] | events[CNT_BIP1] | events[CNT_BIP2] | events[CNT_BIP3]) != '0);

  align_loss :
  cover property (@(posedge clk) disable iff (!rst_n) events[CNT_ALIGN_LOSS] != '0);

  marker_lock_loss :
  cover property (@(posedge clk) disable iff (!rst_n) events[CNT_AM_LOCK_LOSS] != '0);

  two_lanes_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) events[CNT_RX_TIMEOUT] > 3'd1);

  // modes with the datapath enabled
  mode_10g :
  cover property (@(posedge clk) disable iff (!rst_n)
    cfg.enable && link_up && (cfg.mode == MODE_10G));

  mode_25g :
  cover property (@(posedge clk) disable iff (!rst_n)
    cfg.enable && link_up && (cfg.mode == MODE_25G));

  mode_40g :
  cover property (@(posedge clk) disable iff (!rst_n)
    cfg.enable && link_up && (cfg.mode == MODE_40G));

  // host TX and RX copy
  host_abort :
  cover property (@(posedge clk) disable iff (!rst_n) events[CNT_HOST_ABORT] != '0);

  host_over_cap :
  cover property (@(posedge clk) disable iff (!rst_n) events[CNT_HOST_OVER_CAP] != '0);

  copy_drop :
  cover property (@(posedge clk) disable iff (!rst_n) events[CNT_COPY_DROP] != '0);

  copy_last_stalled :
  cover property (@(posedge clk) disable iff (!rst_n)
    m_axis_rx_tvalid && m_axis_rx_tlast && !m_axis_rx_tready);

  // registers
  reg_write_first_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
    !settled_q && s_axil_awvalid && s_axil_awready);

  reg_read_first_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
    !settled_q && s_axil_arvalid && s_axil_arready);

endmodule
