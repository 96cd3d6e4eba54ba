// Lane input register and Clause 49 block lock. Sixty-four valid sync headers in a row give lock,
// and sixteen invalid ones in a window of 64 lose it. Out of lock, an invalid header requests a
// bit slip, and the next four valid blocks are skipped while the gearbox settles. A locked lane
// that sees no valid block for 64 cycles also loses lock.
module af_lane_lock
  import af_pkg::*;
#(
    parameter int unsigned LANE = 0,
    parameter type lane_blk_t = af_pkg::af_lane_blk_t
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     used,
    input  logic       [BLOCK_W-1:0] rx_block,
    input  logic                     rx_valid,
    output logic                     rx_slip,
    output lane_blk_t                lane_blk,
    output logic                     locked,
    input  logic       [STAMP_W-1:0] stamp,
    output af_events_t               events
);

  localparam int unsigned LOCK_HEADERS = 64;
  localparam int unsigned WINDOW_HEADERS = 64;
  localparam int unsigned LOSS_HEADERS = 16;
  localparam int unsigned HEADER_COUNT_W = $clog2(LOCK_HEADERS + 1);
  localparam int unsigned BAD_COUNT_W = $clog2(LOSS_HEADERS + 1);
  localparam int unsigned WAIT_COUNT_W = $clog2(SLIP_WAIT_BLOCKS + 1);
  localparam int unsigned IDLE_COUNT_W = $clog2(RX_TIMEOUT_CYCLES + 1);
  localparam logic [HEADER_COUNT_W-1:0] LOCK_COUNT = HEADER_COUNT_W'(LOCK_HEADERS);
  localparam logic [HEADER_COUNT_W-1:0] WINDOW_COUNT = HEADER_COUNT_W'(WINDOW_HEADERS);
  localparam logic [BAD_COUNT_W-1:0] LOSS_COUNT = BAD_COUNT_W'(LOSS_HEADERS);
  localparam logic [WAIT_COUNT_W-1:0] WAIT_COUNT = WAIT_COUNT_W'(SLIP_WAIT_BLOCKS);
  localparam logic [IDLE_COUNT_W-1:0] TIMEOUT_COUNT = IDLE_COUNT_W'(RX_TIMEOUT_CYCLES - 1);
  localparam int unsigned LOSS_EVENT = unsigned'(CNT_LOCK_LOSS0) + LANE;

  logic block_lock;
  logic [HEADER_COUNT_W-1:0] header_count;
  logic [BAD_COUNT_W-1:0] bad_count;
  logic [WAIT_COUNT_W-1:0] wait_count;
  logic [IDLE_COUNT_W-1:0] idle_count;

  logic header_ok;
  logic test_header;
  logic [HEADER_COUNT_W-1:0] header_count_next;
  logic [BAD_COUNT_W-1:0] bad_count_next;
  logic header_loss;
  logic timeout_loss;
  logic gain;
  logic slip;
  logic in_valid;
  logic [BLOCK_W-1:0] in_block;
  logic [STAMP_W-1:0] in_stamp;

  // header test
  assign header_ok = (rx_block[1:0] == SYNC_DATA) || (rx_block[1:0] == SYNC_CTRL);
  assign test_header = used && rx_valid && (wait_count == '0);
  assign header_count_next = header_count + 1'b1;
  assign bad_count_next = bad_count + BAD_COUNT_W'(!header_ok);

  // lock decisions
  assign gain = test_header && !block_lock && header_ok && (header_count_next == LOCK_COUNT);
  assign header_loss = test_header && block_lock && (bad_count_next == LOSS_COUNT);
  assign timeout_loss = used && block_lock && !rx_valid && (idle_count == TIMEOUT_COUNT);
  assign slip = test_header && (block_lock ? header_loss : !header_ok);

  // lock state and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_lock   <= 1'b0;
      header_count <= '0;
      bad_count    <= '0;
      wait_count   <= '0;
    end else if (!used) begin
      block_lock   <= 1'b0;
      header_count <= '0;
      bad_count    <= '0;
      wait_count   <= '0;
    end else if (timeout_loss) begin
      block_lock   <= 1'b0;
      header_count <= '0;
      bad_count    <= '0;
    end else if (rx_valid && (wait_count != '0)) begin
      wait_count <= wait_count - 1'b1;
    end else if (test_header) begin
      if (slip) begin
        block_lock   <= 1'b0;
        header_count <= '0;
        bad_count    <= '0;
        wait_count   <= WAIT_COUNT;
      end else if (gain) begin
        block_lock   <= 1'b1;
        header_count <= '0;
        bad_count    <= '0;
      end else if (block_lock && (header_count_next == WINDOW_COUNT)) begin
        header_count <= '0;
        bad_count    <= '0;
      end else begin
        header_count <= header_count_next;
        bad_count    <= block_lock ? bad_count_next : '0;
      end
    end
  end

  // loss of signal timer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_count <= '0;
    end else if (rx_valid || !used || timeout_loss) begin
      idle_count <= '0;
    end else if (idle_count != TIMEOUT_COUNT) begin
      idle_count <= idle_count + 1'b1;
    end
  end

  // The block travels with the lock state it arrived under, so the block that completes lock is
  // not decoded and the one that loses it still is.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      locked   <= 1'b0;
      rx_slip  <= 1'b0;
    end else begin
      in_valid <= rx_valid;
      locked   <= block_lock && used && !timeout_loss;
      rx_slip  <= slip;
    end
  end

  always_ff @(posedge clk) begin
    if (rx_valid) begin
      in_block <= rx_block;
      in_stamp <= stamp;
    end
  end

  always_comb begin
    lane_blk       = '0;
    lane_blk.valid = in_valid;
    lane_blk.block = in_block;
    lane_blk.stamp = in_stamp;
  end

  // events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events                 <= '0;
      events[LOSS_EVENT]     <= header_loss || timeout_loss;
      events[CNT_RX_TIMEOUT] <= timeout_loss;
    end
  end

  // checks
  a_slip_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rx_slip |=> !rx_slip)
  else $error("af_lane_lock: rx_slip held for two cycles");

  a_slip_unused :
  assert property (@(posedge clk) disable iff (!rst_n) !used |=> !rx_slip)
  else $error("af_lane_lock: rx_slip on an unused lane");

  a_unused_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) !used |=> !block_lock)
  else $error("af_lane_lock: unused lane holds lock");

  a_bad_below_loss :
  assert property (@(posedge clk) disable iff (!rst_n) bad_count < LOSS_COUNT)
  else $error("af_lane_lock: invalid header count past the loss limit");

  a_header_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_count < (block_lock ? WINDOW_COUNT : LOCK_COUNT))
  else $error("af_lane_lock: header count past the window or the lock count");

  a_no_wait_in_lock :
  assert property (@(posedge clk) disable iff (!rst_n) block_lock |-> (wait_count == '0))
  else $error("af_lane_lock: slip wait while locked");

  a_slip_wait :
  assert property (@(posedge clk) disable iff (!rst_n) rx_slip |-> (wait_count == WAIT_COUNT))
  else $error("af_lane_lock: slip without the wait");

endmodule
