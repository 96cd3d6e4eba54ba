// 40GBASE-R deskew and lane reorder. Once all four lanes hold marker lock, every physical lane
// writes its FIFO from its next marker slot on, leaving the marker slots out, and the lanes are
// aligned when all four have passed that marker. The read side takes the blocks out in PCS lane
// order, up to two per cycle, each as soon as it and every block before it have arrived. Each
// FIFO keeps its oldest block in a head register, and an empty FIFO passes the block in the lane
// input register straight to the output register.
module af_deskew
  import af_pkg::*;
#(
    parameter type lane_blk_t = af_pkg::af_lane_blk_t,
    parameter type am_state_t = af_pkg::af_am_state_t,
    parameter type events_t = af_pkg::af_events_t,
    parameter int unsigned DEPTH = DESKEW_DEPTH
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  active,
    input  logic      [LANES-1:0] block_locked,
    input  lane_blk_t             lane_blk    [LANES],
    input  am_state_t             am_state    [LANES],
    output lane_blk_t             out_blk     [SLOTS],
    output logic                  aligned,
    output events_t               events
);

  localparam int unsigned PTR_W = unsigned'($clog2(DEPTH));
  localparam int unsigned COUNT_W = unsigned'($clog2(DEPTH + 1));
  localparam int unsigned LANE_W = unsigned'($clog2(LANES));
  localparam int unsigned PCS_W = LANE_W;
  localparam int unsigned CHECK_W = 32;
  localparam int unsigned RECENT_BLOCKS = 40;
  localparam int unsigned RECENT_W = unsigned'($clog2(RECENT_BLOCKS + 1));
  localparam logic [RECENT_W-1:0] RECENT_COUNT = RECENT_W'(RECENT_BLOCKS);
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);
  localparam logic [COUNT_W-1:0] ALMOST_FULL_COUNT = COUNT_W'(DEPTH - 1);
  localparam logic [PCS_W-1:0] FIRST_PCS = PCS_W'(0);
  localparam logic [PCS_W-1:0] LAST_PCS = PCS_W'(LANES - 1);
  localparam logic [PCS_W-1:0] ONE_PCS = PCS_W'(1);
  localparam logic [PCS_W-1:0] TWO_PCS = PCS_W'(2);

  // first marks the first block after a marker slot
  typedef struct packed {
    logic first;
    logic [BLOCK_W-1:0] block;
    logic [STAMP_W-1:0] stamp;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  typedef logic [LANES-1:0][LANE_W-1:0] lane_order_t;

  typedef enum logic [1:0] {
    ALIGN_IDLE = 2'd0,
    ALIGN_FILL = 2'd1,
    ALIGN_DONE = 2'd2
  } align_state_e;

  // stamp at or after the reference, wrap-safe
  function automatic logic not_before(input logic [STAMP_W-1:0] stamp,
                                      input logic [STAMP_W-1:0] reference);
    logic [STAMP_W-1:0] difference;
    difference = stamp - reference;
    return !difference[STAMP_W-1];
  endfunction

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == LAST_PTR) ? '0 : ptr + 1'b1;
  endfunction

  // alignment state
  align_state_e align_state;
  logic [LANES-1:0][RECENT_W-1:0] since_marker;
  logic [LANES-1:0] started;
  logic [LANES-1:0] after_marker;
  logic [PCS_W-1:0] next_pcs;
  lane_order_t order_lane;
  logic round_first;
  logic stamp_seen;
  logic [STAMP_W-1:0] stamp_latest;

  // FIFO state per lane
  entry_t [LANES-1:0] head;
  logic [LANES-1:0] head_valid;
  entry_t [LANES-1:0] fetched;
  logic [LANES-1:0] fetch_valid;
  logic [LANES-1:0][COUNT_W-1:0] ram_count;
  logic [LANES-1:0][PTR_W-1:0] rd_ptr;
  logic [LANES-1:0][PTR_W-1:0] wr_ptr;

  // output register
  logic [SLOTS-1:0] out_valid;
  logic [SLOTS-1:0][BLOCK_W-1:0] out_block;
  logic [SLOTS-1:0][STAMP_W-1:0] out_stamp;

  logic [LANES-1:0] slot_in;
  logic [LANES-1:0] data_in;
  logic [LANES-1:0] accept;
  logic [LANES-1:0] avail;
  logic [LANES-1:0] overflow;
  logic [LANES-1:0] ram_empty;
  logic [LANES-1:0][COUNT_W-1:0] held;
  logic [LANES-1:0] full;
  entry_t [LANES-1:0] in_entry;
  entry_t [LANES-1:0] candidate;
  logic [LANES-1:0] in_line;
  logic [LANES-1:0] take;
  logic [LANES-1:0][PCS_W-1:0] pcs_lane;
  logic [LANES-1:0][LANE_W-1:0] lane_of_pcs;
  logic [LANES-1:0] started_next;

  logic all_locked;
  logic distinct;
  logic all_recent;
  logic none_recent;
  logic start_ok;
  logic lane_bad;
  logic filling;
  logic fill_abort;
  logic fill_overflow;
  logic all_started;
  logic flush;
  logic overflow_any;
  logic [LANE_W-1:0] lane_a;
  logic [LANE_W-1:0] lane_b;
  entry_t pick_a;
  entry_t pick_b;
  logic ready_a;
  logic ready_b;
  logic round_start_a;
  logic round_start_b;
  logic round_a;
  logic round_bad;
  logic drop;
  logic pop_a;
  logic pop_b;
  logic a_latest;
  logic b_latest;
  logic b_after_a;
  logic b_after_seen;
  logic [STAMP_W-1:0] stamp_0;
  logic [STAMP_W-1:0] stamp_1;
  logic align_event;

  // lane status
  always_comb begin
    all_locked = &block_locked;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      pcs_lane[lane] = am_state[lane].pcs_lane;
      all_locked = all_locked && am_state[lane].locked;
    end
    distinct = 1'b1;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned other = lane + 1; other < LANES; other++) begin
        distinct = distinct && (pcs_lane[lane] != pcs_lane[other]);
      end
    end
    lane_of_pcs = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_of_pcs[pcs_lane[lane]] = LANE_W'(lane);
    end
  end

  assign start_ok = active && all_locked && distinct;
  assign lane_bad = !start_ok;
  assign aligned  = (align_state == ALIGN_DONE);
  assign filling  = (align_state == ALIGN_FILL);

  // lane inputs
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      slot_in[lane] = am_state[lane].marker;
      data_in[lane] = lane_blk[lane].valid && !am_state[lane].marker;
      accept[lane] = data_in[lane] && (aligned || (filling && started[lane]));
      in_entry[lane].first = after_marker[lane];
      in_entry[lane].block = lane_blk[lane].block;
      in_entry[lane].stamp = lane_blk[lane].stamp;
      ram_empty[lane] = (ram_count[lane] == '0);
      avail[lane] = head_valid[lane] || fetch_valid[lane] || (accept[lane] && ram_empty[lane]);
      if (head_valid[lane]) begin
        candidate[lane] = head[lane];
      end else if (fetch_valid[lane]) begin
        candidate[lane] = fetched[lane];
      end else begin
        candidate[lane] = in_entry[lane];
      end
      held[lane] = COUNT_W'(head_valid[lane]) + ram_count[lane];
      full[lane] = (ram_count[lane] == FULL_COUNT)
          || (head_valid[lane] && (ram_count[lane] == ALMOST_FULL_COUNT));
      overflow[lane] = accept[lane] && full[lane];
    end
  end

  assign overflow_any = |overflow;

  // next two blocks in PCS lane order
  assign lane_a = order_lane[0];
  assign lane_b = order_lane[1];
  assign pick_a = candidate[lane_a];
  assign pick_b = candidate[lane_b];
  assign ready_a = aligned && avail[lane_a];
  assign ready_b = ready_a && avail[lane_b];

  // Every block of a round carries the same first mark, so a marker slot seen on some lanes
  // only shows up here as a round that is not whole.
  assign round_start_a = (next_pcs == FIRST_PCS);
  assign round_start_b = (next_pcs == LAST_PCS);
  assign round_a = round_start_a ? pick_a.first : round_first;
  assign round_bad = (ready_a && !round_start_a && (pick_a.first != round_first))
      || (ready_b && !round_start_b && (pick_b.first != round_a));
  assign drop = aligned && (lane_bad || overflow_any || round_bad);
  assign pop_a = ready_a && !drop;
  assign pop_b = ready_b && !drop;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      in_line[lane] = (lane_a == LANE_W'(lane)) || (lane_b == LANE_W'(lane));
      take[lane] = (pop_a && (lane_a == LANE_W'(lane))) || (pop_b && (lane_b == LANE_W'(lane)));
    end
  end

  // latest arrival so far, slot 0 read before slot 1
  assign a_latest = !stamp_seen || not_before(pick_a.stamp, stamp_latest);
  assign b_after_a = not_before(pick_b.stamp, pick_a.stamp);
  assign b_after_seen = !stamp_seen || not_before(pick_b.stamp, stamp_latest);
  assign b_latest = b_after_a && b_after_seen;
  assign stamp_0 = a_latest ? pick_a.stamp : stamp_latest;
  assign stamp_1 = b_latest ? pick_b.stamp : stamp_0;

  // alignment attempt
  assign fill_abort = filling && lane_bad;
  assign fill_overflow = filling && !lane_bad && overflow_any;
  assign started_next = started | slot_in;
  assign all_started = &started_next;
  assign flush = (align_state == ALIGN_IDLE) || fill_abort || fill_overflow || drop;
  assign align_event = (drop && active) || fill_overflow;

  // An attempt that began while the markers of one round were still arriving would start the
  // lanes that had passed theirs a round late. We start only when every lane or no lane has seen
  // a marker slot within its last RECENT_BLOCKS blocks, which is more than the largest skew.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_marker <= '0;
    end else begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (!am_state[lane].locked || slot_in[lane]) begin
          since_marker[lane] <= '0;
        end else if (lane_blk[lane].valid && (since_marker[lane] != RECENT_COUNT)) begin
          since_marker[lane] <= since_marker[lane] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    all_recent  = 1'b1;
    none_recent = 1'b1;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      all_recent  = all_recent && (since_marker[lane] != RECENT_COUNT);
      none_recent = none_recent && (since_marker[lane] == RECENT_COUNT);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_state <= ALIGN_IDLE;
      started     <= '0;
    end else begin
      case (align_state)
        ALIGN_IDLE: begin
          started <= slot_in;
          if (start_ok && (all_recent || none_recent)) begin
            align_state <= ALIGN_FILL;
          end
        end
        ALIGN_FILL: begin
          started <= started_next;
          if (fill_abort || fill_overflow) begin
            align_state <= ALIGN_IDLE;
          end else if (all_started) begin
            align_state <= ALIGN_DONE;
          end
        end
        ALIGN_DONE: begin
          if (drop) begin
            align_state <= ALIGN_IDLE;
          end
        end
        default: begin
          align_state <= ALIGN_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_marker <= '0;
    end else begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (slot_in[lane]) begin
          after_marker[lane] <= 1'b1;
        end else if (accept[lane]) begin
          after_marker[lane] <= 1'b0;
        end
      end
    end
  end

  // read-out order and stamps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_pcs     <= '0;
      order_lane   <= '0;
      round_first  <= 1'b0;
      stamp_seen   <= 1'b0;
      stamp_latest <= '0;
    end else if (!aligned) begin
      next_pcs   <= '0;
      order_lane <= lane_of_pcs;
      stamp_seen <= 1'b0;
    end else if (pop_b) begin
      next_pcs     <= next_pcs + TWO_PCS;
      order_lane   <= lane_order_t'({order_lane[SLOTS-1:0], order_lane[LANES-1:SLOTS]});
      stamp_seen   <= 1'b1;
      stamp_latest <= stamp_1;
      round_first  <= round_start_b ? pick_b.first : round_a;
    end else if (pop_a) begin
      next_pcs     <= next_pcs + ONE_PCS;
      order_lane   <= lane_order_t'({order_lane[0], order_lane[LANES-1:1]});
      stamp_seen   <= 1'b1;
      stamp_latest <= stamp_0;
      round_first  <= round_a;
    end
  end

  // output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= '0;
    end else begin
      out_valid <= {pop_b, pop_a};
    end
  end

  always_ff @(posedge clk) begin
    out_block[0] <= pick_a.block;
    out_block[1] <= pick_b.block;
    out_stamp[0] <= stamp_0;
    out_stamp[1] <= stamp_1;
  end

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      out_blk[slot]       = '0;
      out_blk[slot].valid = out_valid[slot];
      out_blk[slot].block = out_block[slot];
      out_blk[slot].stamp = out_stamp[slot];
    end
  end

  // FIFOs
  for (genvar lane = 0; lane < LANES; lane++) begin : g_fifo
    logic gap;
    logic from_fetch;
    logic fetch_leaves;
    logic to_head;
    logic to_ram;
    logic fetch;

    // A block goes to the RAM whenever the lane already holds one, so the write does not wait for
    // the read-out decision. The RAM read is registered and also starts from registers only. A
    // lane is read at most every other cycle, which gives the fetch the cycle it needs.
    assign gap = !head_valid[lane] && !fetch_valid[lane] && !ram_empty[lane];
    assign from_fetch = fetch_valid[lane] && (head_valid[lane] == take[lane]);
    assign fetch_leaves = fetch_valid[lane] && (take[lane] || !head_valid[lane]);
    assign to_ram = accept[lane] && (head_valid[lane] || !ram_empty[lane]);
    assign to_head = accept[lane] && !head_valid[lane] && ram_empty[lane] && !take[lane];
    assign fetch = !fetch_valid[lane] && !ram_empty[lane];

    // A flush does not stop the RAM ports. Whatever they move then is dropped with the pointers.
    af_ram_1r1w #(
        .WORDS(DEPTH),
        .WIDTH(ENTRY_W)
    ) u_ram (
        .clk  (clk),
        .we   (to_ram),
        .waddr(wr_ptr[lane]),
        .wdata(in_entry[lane]),
        .re   (fetch),
        .raddr(rd_ptr[lane]),
        .rdata(fetched[lane])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_valid[lane]  <= 1'b0;
        fetch_valid[lane] <= 1'b0;
        ram_count[lane]   <= '0;
        rd_ptr[lane]      <= '0;
        wr_ptr[lane]      <= '0;
      end else if (flush) begin
        head_valid[lane]  <= 1'b0;
        fetch_valid[lane] <= 1'b0;
        ram_count[lane]   <= '0;
        rd_ptr[lane]      <= '0;
        wr_ptr[lane]      <= '0;
      end else begin
        head_valid[lane]  <= (head_valid[lane] && !take[lane]) || from_fetch || to_head;
        fetch_valid[lane] <= fetch || (fetch_valid[lane] && !fetch_leaves);
        ram_count[lane]   <= ram_count[lane] + COUNT_W'(to_ram) - COUNT_W'(fetch_leaves);
        if (fetch_leaves) begin
          rd_ptr[lane] <= next_ptr(rd_ptr[lane]);
        end
        if (to_ram) begin
          wr_ptr[lane] <= next_ptr(wr_ptr[lane]);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (from_fetch) begin
        head[lane] <= fetched[lane];
      end else if (to_head) begin
        head[lane] <= in_entry[lane];
      end
    end

    // checks
    logic [CHECK_W-1:0] written;
    logic [CHECK_W-1:0] read;
    logic read_seen;
    logic [STAMP_W-1:0] read_stamp;
    logic [PTR_W:0] ptr_sum;
    logic [PTR_W-1:0] wr_expected;
    logic in_order;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        written   <= '0;
        read      <= '0;
        read_seen <= 1'b0;
      end else if (flush) begin
        written   <= '0;
        read      <= '0;
        read_seen <= 1'b0;
      end else begin
        written <= written + CHECK_W'(accept[lane]);
        read    <= read + CHECK_W'(take[lane]);
        if (take[lane]) begin
          read_seen <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (take[lane]) begin
        read_stamp <= candidate[lane].stamp;
      end
    end

    assign ptr_sum = {1'b0, rd_ptr[lane]} + (PTR_W + 1)'(ram_count[lane]);
    assign wr_expected = (ptr_sum >= (PTR_W + 1)'(DEPTH)) ?
        PTR_W'(ptr_sum - (PTR_W + 1)'(DEPTH)) : PTR_W'(ptr_sum);
    assign in_order = !read_seen || (not_before(
        candidate[lane].stamp, read_stamp
    ) && (candidate[lane].stamp != read_stamp));

    a_balance :
    assert property (@(posedge clk) disable iff (!rst_n) (written - read) == CHECK_W'(held[lane]))
    else $error("af_deskew: lane %0d lost or repeated a block", lane);

    // held is as wide as the RAM count, so the head is checked apart to catch a wrapped sum
    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        (ram_count[lane] <= FULL_COUNT) && (!head_valid[lane] || (ram_count[lane] < FULL_COUNT)))
    else $error("af_deskew: lane %0d count out of range", lane);

    a_pointers :
    assert property (@(posedge clk) disable iff (!rst_n) wr_ptr[lane] == wr_expected)
    else $error("af_deskew: lane %0d pointers apart from its count", lane);

    a_pointer_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        (rd_ptr[lane] <= LAST_PTR) && (wr_ptr[lane] <= LAST_PTR))
    else $error("af_deskew: lane %0d pointer past the last word", lane);

    a_no_overwrite :
    assert property (@(posedge clk) disable iff (!rst_n)
        !to_ram || flush || (ram_count[lane] < FULL_COUNT))
    else $error("af_deskew: lane %0d RAM written while full", lane);

    a_fetch_entry :
    assert property (@(posedge clk) disable iff (!rst_n) !fetch_valid[lane] || !ram_empty[lane])
    else $error("af_deskew: lane %0d fetched entry without a RAM entry", lane);

    a_gap_off_turn :
    assert property (@(posedge clk) disable iff (!rst_n) !(aligned && gap && in_line[lane]))
    else $error("af_deskew: lane %0d still fetching when its block is due", lane);

    a_take_head :
    assert property (@(posedge clk) disable iff (!rst_n)
        !take[lane] || head_valid[lane] || fetch_valid[lane] || (accept[lane] && ram_empty[lane]))
    else $error("af_deskew: lane %0d read a block that is not its oldest", lane);

    a_lane_order :
    assert property (@(posedge clk) disable iff (!rst_n) !take[lane] || in_order)
    else $error("af_deskew: lane %0d read a block out of arrival order", lane);
  end

  // events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events                 <= '0;
      events[CNT_ALIGN_LOSS] <= align_event;
    end
  end

  if (DEPTH < 2) begin : g_bad_depth
    $error("af_deskew: DEPTH must be at least 2");
  end

  // checks
  for (genvar lane = 0; lane < LANES; lane++) begin : g_input_check
    a_marker_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        !am_state[lane].marker || lane_blk[lane].valid)
    else $error("af_deskew: lane %0d marker slot without a block", lane);
  end

  a_pcs_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!pop_a || (pcs_lane[lane_a] == next_pcs))
      && (!pop_b || (pcs_lane[lane_b] == next_pcs + ONE_PCS)))
  else $error("af_deskew: block out of PCS lane order");

  a_read_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid[0] || aligned)
  else $error("af_deskew: block read out before alignment");

endmodule
