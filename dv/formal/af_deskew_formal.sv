// Deskew with free lanes, for the proof that no block is lost, duplicated or reordered
module af_deskew_formal
  import af_pkg::*;
#(
    parameter int unsigned DEPTH = 2,
    parameter int unsigned PERIOD_W = 2,
    parameter int unsigned SKEW = 1,
    parameter bit CHECK_ORDER = 1'b1,
    parameter bit CHECK_TIME = 1'b1,
    parameter bit COVER = 1'b1,
    parameter bit STEADY = 1'b0,
    parameter bit FIXED_ROUTE = 1'b0,
    parameter bit RESET_ONCE = 1'b0,
    parameter bit CHECK_RECENT = 1'b1,
    parameter logic [LANES-1:0][1:0] ROUTE = {2'd2, 2'd0, 2'd3, 2'd1},
    parameter int unsigned DATA_BITS = 4,
    localparam int unsigned WINDOW = 2 * DEPTH + 4,
    localparam int unsigned POS_W = ($clog2(
        WINDOW
    ) + 2 > PERIOD_W + 2) ? $clog2(
        WINDOW
    ) + 2 : PERIOD_W + 2,
    localparam int unsigned TAG_W = POS_W + 2
) (
    input logic clk,
    input logic rst_n,

    // free lanes
    input logic                          active,
    input logic         [LANES-1:0]      block_locked,
    input af_lane_blk_t [LANES-1:0]      lane_in,
    input af_am_state_t [LANES-1:0]      state_in,
    input logic         [LANES-1:0][1:0] route,
    input logic                          track,
    input logic         [      1:0]      track_lane,

    // seen by a simulation driver
    output logic         [LANES-1:0][POS_W-1:0] position,
    output af_lane_blk_t [SLOTS-1:0]            out_seen,
    output logic                                aligned
);

  typedef logic [TAG_W-1:0] tag_t;

  // unit under proof, which the prover reads at the size its script gives
  af_lane_blk_t [SLOTS-1:0] out_blk;
  af_events_t events;

  assign out_seen = out_blk;

`ifdef FORMAL
  af_deskew_formal_ports u_ports (
      .clk         (clk),
      .rst_n       (rst_n),
      .active      (active),
      .block_locked(block_locked),
      .lane_in     (lane_in),
      .state_in    (state_in),
      .out_seen    (out_blk),
      .aligned     (aligned),
      .events      (events)
  );
`else
  af_deskew_formal_ports #(
      .DEPTH    (DEPTH),
      .TAG_BITS (TAG_W),
      .DATA_BITS(DATA_BITS)
  ) u_ports (
      .clk         (clk),
      .rst_n       (rst_n),
      .active      (active),
      .block_locked(block_locked),
      .lane_in     (lane_in),
      .state_in    (state_in),
      .out_seen    (out_blk),
      .aligned     (aligned),
      .events      (events)
  );
`endif

  // reset in the first cycle
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  always_comb begin
    if (first) begin
      assume (!rst_n);
    end else if (RESET_ONCE) begin
      assume (rst_n);
    end
  end

  // Lane positions. Every valid block moves its lane on by one, and the same position on two
  // lanes is the same round of the stream, so a marker sits at every multiple of 2**PERIOD_W.
  logic [LANES-1:0][POS_W-1:0] position_next;
  logic [LANES-1:0] at_marker;
  logic [LANES-1:0][1:0] route_q;
  logic [LANES-1:0][1:0] lane_of;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      position_next[lane] = rst_n ? position[lane] + POS_W'(lane_in[lane].valid) : '0;
      at_marker[lane] = (position[lane][PERIOD_W-1:0] == '0);
    end
  end

  always_comb begin
    for (int unsigned pcs = 0; pcs < LANES; pcs++) begin
      lane_of[pcs] = '0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (route_q[lane] == 2'(pcs)) begin
          lane_of[pcs] = 2'(lane);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position <= '0;
    end else begin
      position <= position_next;
    end
  end

  always_ff @(posedge clk) begin
    route_q <= route;
  end

  // tags: the block's lane position and PCS lane in its top bits
  function automatic tag_t tag_of(input af_lane_blk_t blk);
    return blk.block[BLOCK_W-1-:TAG_W];
  endfunction

  function automatic logic [POS_W-1:0] tag_position(input tag_t tag);
    return tag[TAG_W-1-:POS_W];
  endfunction

  function automatic logic [1:0] tag_lane(input tag_t tag);
    return tag[1:0];
  endfunction

  // the next block of the stream, past the marker rounds
  function automatic tag_t tag_next(input tag_t tag);
    logic [POS_W-1:0] round;
    round = tag_position(tag);
    if (tag_lane(tag) != 2'd3) begin
      return {round, tag_lane(tag) + 2'd1};
    end
    round = round + 1'b1;
    if (round[PERIOD_W-1:0] == '0) begin
      round = round + 1'b1;
    end
    return {round, 2'd0};
  endfunction

  // blocks a lane has taken since the tagged one, which stays below WINDOW for a held block
  function automatic logic [POS_W-1:0] age(input tag_t tag);
    return position[lane_of[tag_lane(tag)]] - tag_position(tag);
  endfunction

  // legal lanes
  logic [LANES-1:0] lane_legal;
  logic skew_legal;
  logic route_legal;

  always_comb begin
    skew_legal  = 1'b1;
    route_legal = 1'b1;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_legal[lane] = (!state_in[lane].locked || (state_in[lane].pcs_lane == route_q[lane]))
          && (state_in[lane].marker == (lane_in[lane].valid && state_in[lane].locked && at_marker[lane]))
          && (!lane_in[lane].valid || at_marker[lane]
              || (tag_of(lane_in[lane]) == {position[lane], route_q[lane]}));
      for (int unsigned other = 0; other < LANES; other++) begin
        logic signed [POS_W-1:0] lead;
        lead = $signed(position_next[lane] - position_next[other]);
        if ((lead > $signed(POS_W'(SKEW))) || (lead < -$signed(POS_W'(SKEW)))) begin
          skew_legal = 1'b0;
        end
        if ((other != lane) && (route_q[lane] == route_q[other])) begin
          route_legal = 1'b0;
        end
      end
    end
  end

  m_route_kept :
  assume property (@(posedge clk) first || (route == route_q));

  m_route :
  assume property (@(posedge clk) first || route_legal);

  m_fixed_route :
  assume property (@(posedge clk) !FIXED_ROUTE || (route == ROUTE));

  m_lane :
  assume property (@(posedge clk) first || !rst_n || (&lane_legal));

  m_skew :
  assume property (@(posedge clk) skew_legal);

  // two valid blocks of a lane are at least two cycles apart
  logic [LANES-1:0] valid_q;
  logic [LANES-1:0] valid_now;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      valid_now[lane] = lane_in[lane].valid;
    end
  end

  always_ff @(posedge clk) begin
    valid_q <= valid_now;
  end

  m_spacing :
  assume property (@(posedge clk) first || !rst_n || ((valid_q & valid_now) == '0));

  // with STEADY, every lane holds its locks and the deskew stays active after reset
  logic [LANES-1:0] lane_locked;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_locked[lane] = state_in[lane].locked;
    end
  end

  m_steady :
  assume property (@(posedge clk) !STEADY || first || (active && (&block_locked) && (&lane_locked)));

  // expected read-out
  logic expect_valid;
  tag_t expect_tag;
  tag_t tag_0;
  tag_t tag_1;
  logic first_ok;
  logic order_ok;
  logic pair_ok;
  logic recent_ok;
  logic read_aligned;
  logic aligned_q;

  assign tag_0 = tag_of(out_blk[0]);
  assign tag_1 = tag_of(out_blk[1]);

  logic [POS_W-1:0] round_0;
  logic [1:0] lane_0;
  logic [POS_W-1:0] age_0;
  logic [POS_W-1:0] age_1;

  assign round_0 = tag_position(tag_0);
  assign lane_0 = tag_lane(tag_0);
  assign age_0 = age(tag_0);
  assign age_1 = age(tag_1);

  // the first block after alignment is PCS lane 0 of the round after a marker round
  assign first_ok = (lane_0 == 2'd0) && (round_0[PERIOD_W-1:0] == PERIOD_W'(1));
  assign order_ok = !out_blk[0].valid || (expect_valid ? (tag_0 == expect_tag) : first_ok);
  assign pair_ok = !out_blk[1].valid || (out_blk[0].valid && (tag_1 == tag_next(tag_0)));
  assign recent_ok = (!out_blk[0].valid || ((age_0 != '0) && (age_0 <= POS_W'(WINDOW))))
      && (!out_blk[1].valid || ((age_1 != '0) && (age_1 <= POS_W'(WINDOW))));
  assign read_aligned = !out_blk[0].valid || aligned || aligned_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid <= 1'b0;
      expect_tag   <= '0;
      aligned_q    <= 1'b0;
    end else begin
      aligned_q <= aligned;
      if (!aligned) begin
        expect_valid <= 1'b0;
      end else if (out_blk[0].valid) begin
        expect_valid <= 1'b1;
        expect_tag   <= tag_next(out_blk[1].valid ? tag_1 : tag_0);
      end
    end
  end

  if (CHECK_ORDER) begin : g_order
    p_order :
    assert property (@(posedge clk) !rst_n || order_ok);

    p_pair :
    assert property (@(posedge clk) !rst_n || pair_ok);

    p_recent :
    assert property (@(posedge clk) !rst_n || !CHECK_RECENT || recent_ok);

    p_aligned :
    assert property (@(posedge clk) !rst_n || read_aligned);

`ifndef FORMAL
    s_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_blk[0].valid |-> (expect_valid ? (tag_0 == expect_tag) : first_ok));

    s_pair :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_blk[1].valid |-> out_blk[0].valid && (tag_1 == tag_next(
        tag_0
    )));

    s_recent :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_blk[0].valid |-> (age_0 != '0) && (age_0 <= POS_W'(WINDOW)));

    s_recent_1 :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_blk[1].valid |-> (age_1 != '0) && (age_1 <= POS_W'(WINDOW)));

    s_aligned :
    assert property (@(posedge clk) disable iff (!rst_n) out_blk[0].valid |-> aligned || aligned_q);
`endif
  end

  // A block that has arrived, with every block before it gone, leaves in this cycle: in slot 1
  // behind the block before it, or else in slot 0. The slot 0 check looks one cycle back and
  // lets an alignment loss found in that cycle excuse it, because no block leaves then.
  if (CHECK_TIME) begin : g_time
    logic [POS_W-1:0] expect_age;
    logic [POS_W-1:0] follow_age;
    logic expect_here;
    logic follow_here;
    logic held_back;
    logic held_back_q;
    logic slot_1_ok;
    logic slot_0_ok;

    assign expect_age  = age(expect_tag);
    assign follow_age  = age(tag_next(tag_0));
    assign expect_here = (expect_age != '0) && (expect_age <= POS_W'(WINDOW));
    assign follow_here = (follow_age != '0) && (follow_age <= POS_W'(WINDOW));
    assign held_back   = aligned && expect_valid && expect_here && !out_blk[0].valid;
    assign slot_1_ok   = !(out_blk[0].valid && expect_valid && follow_here) || out_blk[1].valid;
    assign slot_0_ok   = !held_back_q || !aligned;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_back_q <= 1'b0;
      end else begin
        held_back_q <= held_back;
      end
    end

    p_slot_1 :
    assert property (@(posedge clk) !rst_n || slot_1_ok);

    p_slot_0 :
    assert property (@(posedge clk) !rst_n || slot_0_ok);

`ifndef FORMAL
    s_slot_1 :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_blk[0].valid && expect_valid && follow_here |-> out_blk[1].valid);

    s_slot_0 :
    assert property (@(posedge clk) disable iff (!rst_n) held_back |=> !aligned);
`endif
  end

  // One block, chosen freely as it arrives, must leave with its payload. Its record is dropped
  // once its lane has moved WINDOW blocks past it, so a later block with the same tag is not
  // mistaken for it. Only the low DATA_BITS of the payload are compared, to keep the other bits
  // out of the proof.
  if (CHECK_ORDER && CHECK_RECENT) begin : g_data
    logic tracked;
    tag_t tracked_tag;
    logic [DATA_BITS-1:0] tracked_block;
    logic pick;
    logic tracked_live;
    logic [SLOTS-1:0] data_ok;

    assign pick = track && !tracked && lane_in[track_lane].valid && !at_marker[track_lane];
    assign tracked_live = tracked && (age(tracked_tag) <= POS_W'(WINDOW));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tracked       <= 1'b0;
        tracked_tag   <= '0;
        tracked_block <= '0;
      end else if (pick) begin
        tracked       <= 1'b1;
        tracked_tag   <= {position[track_lane], route_q[track_lane]};
        tracked_block <= lane_in[track_lane].block[DATA_BITS-1:0];
      end else if (!tracked_live) begin
        tracked <= 1'b0;
      end
    end

    always_comb begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        data_ok[slot] =
            !(out_blk[slot].valid && tracked_live && (tag_of(out_blk[slot]) == tracked_tag)) ||
            (out_blk[slot].block[DATA_BITS-1:0] == tracked_block);
      end
    end

    p_data :
    assert property (@(posedge clk) !rst_n || (&data_ok));

`ifndef FORMAL
    s_data :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_blk[0].valid && tracked_live && (tag_0 == tracked_tag)
        |-> out_blk[0].block[DATA_BITS-1:0] == tracked_block);

    s_data_1 :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_blk[1].valid && tracked_live && (tag_1 == tracked_tag)
        |-> out_blk[1].block[DATA_BITS-1:0] == tracked_block);
`endif
  end

  // reachability
  if (COVER) begin : g_cover
    logic [1:0] marker_rounds;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        marker_rounds <= '0;
      end else if (out_blk[0].valid && expect_valid && first_ok && (marker_rounds != '1)) begin
        marker_rounds <= marker_rounds + 1'b1;
      end
    end

    c_aligned :
    cover property (@(posedge clk) rst_n && aligned);

    c_read :
    cover property (@(posedge clk) rst_n && out_blk[0].valid);

    c_marker_round :
    cover property (@(posedge clk) rst_n && (marker_rounds == 2'd1));

    c_align_loss :
    cover property (@(posedge clk) rst_n && events[CNT_ALIGN_LOSS] && aligned_q);
  end

endmodule
