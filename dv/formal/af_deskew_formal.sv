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
    parameter int unsigned DATA_BITS = 4,
    parameter int unsigned STAMP_BITS = STAMP_W,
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

  af_deskew_formal_ports #(
      .DEPTH     (DEPTH),
      .TAG_BITS  (TAG_W),
      .DATA_BITS (DATA_BITS),
      .STAMP_BITS(STAMP_BITS)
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

  // reset in the first cycle
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  always_comb begin
    if (first) begin
      assume (!rst_n);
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

  logic [LANES-1:0] lane_locked;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_locked[lane] = state_in[lane].locked;
    end
  end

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
    assert property (@(posedge clk) !rst_n || recent_ok);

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
    logic [LANES-1:0] overflow_due;
    logic kept;
    logic kept_q;

    assign expect_age  = age(expect_tag);
    assign follow_age  = age(tag_next(tag_0));
    assign expect_here = (expect_age != '0) && (expect_age <= POS_W'(WINDOW));
    assign follow_here = (follow_age != '0) && (follow_age <= POS_W'(WINDOW));
    assign held_back   = aligned && expect_valid && expect_here && !out_blk[0].valid;
    assign slot_1_ok   = !(out_blk[0].valid && expect_valid && follow_here) || out_blk[1].valid;
    assign slot_0_ok   = !held_back_q || !aligned;

    // A data block that reaches a lane already holding DEPTH blocks overflows its FIFO. Without
    // that, a lock loss or a drop of active, alignment must hold.
    for (genvar lane = 0; lane < LANES; lane++) begin : g_full
      assign overflow_due[lane] = (g_state.g_lane[lane].expect_held == POS_W'(DEPTH))
          && lane_in[lane].valid && !at_marker[lane];
    end

    assign kept = aligned && active && (&block_locked) && (&lane_locked) && !(|overflow_due);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_back_q <= 1'b0;
        kept_q      <= 1'b0;
      end else begin
        held_back_q <= held_back;
        kept_q      <= kept;
      end
    end

    p_slot_1 :
    assert property (@(posedge clk) !rst_n || slot_1_ok);

    p_slot_0 :
    assert property (@(posedge clk) !rst_n || slot_0_ok);

    p_kept :
    assert property (@(posedge clk) !rst_n || !kept_q || aligned);

`ifndef FORMAL
    s_slot_1 :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_blk[0].valid && expect_valid && follow_here |-> out_blk[1].valid);

    s_slot_0 :
    assert property (@(posedge clk) disable iff (!rst_n) held_back |=> !aligned);

    s_kept :
    assert property (@(posedge clk) disable iff (!rst_n) kept |=> aligned);
`endif
  end

  // One block, chosen freely as it arrives, must leave with its payload. Its record is dropped
  // once its lane has moved WINDOW blocks past it, so a later block with the same tag is not
  // mistaken for it. Only the low DATA_BITS of the payload are compared, to keep the other bits
  // out of the proof.
  if (CHECK_ORDER) begin : g_data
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

    // a followed block still held in a FIFO keeps its payload there
    logic [POS_W-1:0] tracked_age;

    assign tracked_age = age(tracked_tag);

    p_tracked_age :
    assert property (@(posedge clk) !rst_n || !tracked
        || ((tracked_age != '0) && (tracked_age <= POS_W'(WINDOW + 1))));

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      logic [DEPTH-1:0] held_ok;

      always_comb begin
        for (int unsigned index = 0; index < DEPTH; index++) begin
          held_ok[index] = !tracked_live || (POS_W'(index) >= g_state.g_lane[lane].held)
              || (g_state.g_lane[lane].entry[index][g_state.ENTRY_TAG+:TAG_W] != tracked_tag)
              || (g_state.g_lane[lane].entry[index][g_state.ENTRY_DATA+:DATA_BITS] == tracked_block);
        end
      end

      p_tracked_held :
      assert property (@(posedge clk) !rst_n || (&held_ok));
    end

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

  // State invariants for the induction. They tie the deskew's FIFO contents, read by
  // hierarchical name, to the lane positions, and hold in every reachable state.
  if (CHECK_ORDER || CHECK_TIME) begin : g_state
    localparam int unsigned PTR_W = unsigned'((DEPTH > 1) ? $clog2(DEPTH) : 1);
    localparam int unsigned ENTRY_W = 1 + BLOCK_W + STAMP_W;
    localparam int unsigned ENTRY_DATA = STAMP_W;
    localparam int unsigned ENTRY_TAG = STAMP_W + DATA_BITS;

    typedef logic [POS_W-1:0] pos_t;

    // the data position after a data position, past a marker
    function automatic pos_t data_after(input pos_t round);
      pos_t next;
      next = round + 1'b1;
      if (next[PERIOD_W-1:0] == '0) begin
        next = next + 1'b1;
      end
      return next;
    endfunction

    function automatic pos_t data_ahead(input pos_t round, input int unsigned steps);
      pos_t ahead;
      ahead = round;
      for (int unsigned step = 0; step < DEPTH; step++) begin
        if (step < steps) begin
          ahead = data_after(ahead);
        end
      end
      return ahead;
    endfunction

    // Data positions from a data position up to a lane position. A lane may be behind only by
    // the marker just before it, and any other lane behind gives a count no FIFO can hold.
    function automatic pos_t data_between(input pos_t from, input pos_t to);
      pos_t span;
      logic [POS_W:0] reach;
      span  = to - from;
      reach = (POS_W + 1)'(from[PERIOD_W-1:0]) + (POS_W + 1)'(span) - 1'b1;
      if ((span == '0) || ((span == '1) && (from[PERIOD_W-1:0] == PERIOD_W'(1)))) begin
        return '0;
      end
      if (span[POS_W-1]) begin
        return '1;
      end
      return span - POS_W'(reach >> PERIOD_W);
    endfunction

    // first data position after the lane's latest marker
    function automatic pos_t round_start(input pos_t lane_position);
      pos_t last;
      last = lane_position - 1'b1;
      return {last[POS_W-1:PERIOD_W], PERIOD_W'(1)};
    endfunction

    logic [1:0] next_pcs;
    logic filling;
    logic [LANES-1:0] started;
    tag_t next_tag;
    pos_t next_round;

    assign next_pcs = u_ports.u_deskew.next_pcs;
    assign filling  = u_ports.u_deskew.filling;
    assign started  = u_ports.u_deskew.started;

    // the block the deskew reads next
    always_comb begin
      if (out_blk[0].valid) begin
        next_tag = tag_next(out_blk[1].valid ? tag_1 : tag_0);
      end else if (expect_valid) begin
        next_tag = expect_tag;
      end else begin
        next_tag = {round_start(position[lane_of[0]]), 2'd0};
      end
      next_round = tag_position(next_tag);
    end

    logic [LANES-1:0] order_ok;

    always_comb begin
      for (int unsigned rank = 0; rank < LANES; rank++) begin
        order_ok[rank] = (u_ports.u_deskew.order_lane[rank] == lane_of[next_pcs+2'(rank)]);
      end
    end

    p_next_lane :
    assert property (@(posedge clk) !rst_n || !aligned
        || ((next_tag[1:0] == next_pcs) && (next_round[PERIOD_W-1:0] != '0)));

    p_order_lane :
    assert property (@(posedge clk) !rst_n || !aligned || (&order_ok));

    p_round_first :
    assert property (@(posedge clk) !rst_n || !aligned || (next_pcs == '0)
        || (u_ports.u_deskew.round_first == (next_round[PERIOD_W-1:0] == PERIOD_W'(1))));

    p_expect_aligned :
    assert property (@(posedge clk) !rst_n || ((!expect_valid && !out_blk[0].valid) || aligned_q));

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      logic head_valid;
      logic fetch_valid;
      logic [PTR_W-1:0] rd_ptr;
      logic [ENTRY_W-1:0] head;
      logic [ENTRY_W-1:0] fetched;
      logic [ENTRY_W-1:0] word[DEPTH];
      pos_t held;
      pos_t lane_round;
      pos_t first_round;
      pos_t expect_held;
      logic [DEPTH-1:0][ENTRY_W-1:0] entry;
      logic [DEPTH-1:0] entry_ok;
      logic after_marker_ok;

      assign head_valid = u_ports.u_deskew.head_valid[lane];
      assign fetch_valid = u_ports.u_deskew.fetch_valid[lane];
      assign rd_ptr = u_ports.u_deskew.rd_ptr[lane];
      assign head = u_ports.u_deskew.head[lane];
      assign fetched = u_ports.u_deskew.fetched[lane];
      assign held = POS_W'(head_valid) + POS_W'(u_ports.u_deskew.ram_count[lane]);

      for (genvar index = 0; index < DEPTH; index++) begin : g_word
        assign word[index] = u_ports.u_deskew.g_fifo[lane].u_ram.g_flops.mem[index];
      end

      // FIFO entries oldest first, the head register ahead of the RAM
      always_comb begin
        for (int unsigned index = 0; index < DEPTH; index++) begin
          int unsigned ram_index;
          ram_index = int'(rd_ptr) + index - int'(head_valid);
          if (ram_index >= DEPTH) begin
            ram_index = ram_index - DEPTH;
          end
          entry[index] = (head_valid && (index == 0)) ? head : word[ram_index];
        end
      end

      // Aligned, the lane holds every data block from the one it reads next up to its position.
      // While filling, a started lane holds every data block since its marker.
      assign lane_round  = (route_q[lane] >= next_pcs) ? next_round : data_after(next_round);
      assign first_round = aligned ? lane_round : round_start(position[lane]);

      always_comb begin
        if (aligned || (filling && started[lane])) begin
          expect_held = data_between(first_round, position[lane]);
        end else begin
          expect_held = '0;
        end
        for (int unsigned index = 0; index < DEPTH; index++) begin
          tag_t entry_tag;
          entry_tag = {data_ahead(first_round, index), route_q[lane]};
          entry_ok[index] = (POS_W'(index) >= held) || (
              (entry[index][ENTRY_TAG+:TAG_W] == entry_tag)
              && (entry[index][ENTRY_W-1] == (entry_tag[2+:PERIOD_W] == PERIOD_W'(1))));
        end
      end

      // the first mark of the next block written
      assign after_marker_ok = !(aligned || (filling && started[lane]))
          || (u_ports.u_deskew.after_marker[lane] == (position[lane][PERIOD_W-1:0] == PERIOD_W'(1)));

      p_held :
      assert property (@(posedge clk) !rst_n || (held == expect_held));

      p_entries :
      assert property (@(posedge clk) !rst_n || ((&entry_ok) && after_marker_ok));

      p_fetched :
      assert property (@(posedge clk) !rst_n || !fetch_valid
          || ((fetched[ENTRY_DATA+:TAG_W+DATA_BITS] == word[rd_ptr][ENTRY_DATA+:TAG_W+DATA_BITS])
              && (fetched[ENTRY_W-1] == word[rd_ptr][ENTRY_W-1])));
    end
  end

  // reachability
  if (COVER) begin : g_cover
    logic [1:0] marker_rounds;
    logic lock_lost;

    // a lane lock lost while aligned
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lock_lost <= 1'b0;
      end else if (aligned && !((&block_locked) && (&lane_locked))) begin
        lock_lost <= 1'b1;
      end
    end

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

    c_realign :
    cover property (@(posedge clk) rst_n && aligned && !aligned_q && lock_lost);
  end

endmodule
