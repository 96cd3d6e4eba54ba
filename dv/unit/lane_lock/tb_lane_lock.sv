// Lane lock unit testbench: random headers, valid patterns and resets against a block-level model
module tb_lane_lock;
  import af_pkg::*;

  localparam int unsigned LOCK_HEADERS = 64;
  localparam int unsigned WINDOW_HEADERS = 64;
  localparam int unsigned LOSS_HEADERS = 16;
  localparam int unsigned TIMEOUT_CYCLES = 64;
  localparam int unsigned LANE = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic used;
  logic [BLOCK_W-1:0] rx_block;
  logic rx_valid;
  logic rx_slip;
  af_lane_blk_t lane_blk;
  logic locked;
  logic [STAMP_W-1:0] stamp;
  af_events_t events;

  af_lane_lock #(
      .LANE(LANE)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .used    (used),
      .rx_block(rx_block),
      .rx_valid(rx_valid),
      .rx_slip (rx_slip),
      .lane_blk(lane_blk),
      .locked  (locked),
      .stamp   (stamp),
      .events  (events)
  );

  always #1 clk = !clk;

  // model state
  bit model_lock;
  int unsigned model_headers;
  int unsigned model_bad;
  int unsigned model_wait;
  int unsigned model_idle;

  // expected outputs for the next cycle
  bit expect_valid;
  bit expect_slip;
  bit expect_locked;
  bit expect_loss;
  bit expect_timeout;
  logic [BLOCK_W-1:0] expect_block;
  logic [STAMP_W-1:0] expect_stamp;
  bit check_outputs;

  int unsigned errors;
  int unsigned checked;
  int unsigned gains;
  int unsigned header_losses;
  int unsigned timeouts;
  int unsigned slips;
  int unsigned resets;

  task automatic model_reset();
    model_lock = 0;
    model_headers = 0;
    model_bad = 0;
    model_wait = 0;
    model_idle = 0;
    expect_valid = 0;
    expect_slip = 0;
    expect_locked = 0;
    expect_loss = 0;
    expect_timeout = 0;
  endtask

  // One cycle of the lock rules, from the inputs of this cycle. Returns the outputs the lane must
  // show in the next cycle.
  task automatic model_step(input bit in_used, input bit in_valid, input logic [1:0] header,
                            input logic [BLOCK_W-1:0] block, input logic [STAMP_W-1:0] now);
    bit header_ok;
    bit timeout;
    bit loss;
    bit slip;
    bit lock_before;

    header_ok = (header == SYNC_DATA) || (header == SYNC_CTRL);
    lock_before = model_lock;
    timeout = in_used && model_lock && !in_valid && (model_idle == TIMEOUT_CYCLES - 1);
    loss = 0;
    slip = 0;

    if (!in_used) begin
      model_lock = 0;
      model_headers = 0;
      model_bad = 0;
      model_wait = 0;
    end else if (timeout) begin
      model_lock = 0;
      model_headers = 0;
      model_bad = 0;
    end else if (in_valid && (model_wait != 0)) begin
      model_wait--;
    end else if (in_valid) begin
      if (!model_lock) begin
        if (!header_ok) begin
          slip = 1;
          model_headers = 0;
          model_wait = SLIP_WAIT_BLOCKS;
        end else begin
          model_headers++;
          if (model_headers == LOCK_HEADERS) begin
            model_lock = 1;
            model_headers = 0;
            model_bad = 0;
          end
        end
      end else begin
        model_headers++;
        if (!header_ok) model_bad++;
        if (model_bad == LOSS_HEADERS) begin
          loss = 1;
          slip = 1;
          model_lock = 0;
          model_headers = 0;
          model_bad = 0;
          model_wait = SLIP_WAIT_BLOCKS;
        end else if (model_headers == WINDOW_HEADERS) begin
          model_headers = 0;
          model_bad = 0;
        end
      end
    end

    if (in_valid || !in_used || timeout) begin
      model_idle = 0;
    end else if (model_idle != TIMEOUT_CYCLES - 1) begin
      model_idle++;
    end

    expect_valid = in_valid;
    expect_slip = slip;
    expect_locked = lock_before && in_used && !timeout;
    expect_loss = loss || timeout;
    expect_timeout = timeout;
    if (in_valid) begin
      expect_block = block;
      expect_stamp = now;
    end
    if (!lock_before && model_lock) gains++;
    if (loss) header_losses++;
    if (timeout) timeouts++;
    if (slip) slips++;
  endtask

  task automatic compare();
    af_events_t want;
    want = '0;
    want[unsigned'(CNT_LOCK_LOSS0)+LANE] = expect_loss;
    want[CNT_RX_TIMEOUT] = expect_timeout;
    checked++;
    if (lane_blk.valid !== expect_valid || rx_slip !== expect_slip || locked !== expect_locked
        || events !== want
        || (expect_valid && (lane_blk.block !== expect_block || lane_blk.stamp !== expect_stamp)))
    begin
      errors++;
      if (errors <= 10) begin
        $display("tb_lane_lock: mismatch at %0t: valid %b/%b slip %b/%b locked %b/%b events %h/%h",
                 $time, lane_blk.valid, expect_valid, rx_slip, expect_slip, locked, expect_locked,
                 events, want);
      end
    end
  endtask

  // stimulus phases: header error rate in 1/1000, valid rate in 1/1000
  int unsigned bad_permille;
  int unsigned valid_permille;
  int unsigned gap_left;

  initial begin
    int unsigned cycles;
    int unsigned phase_left;
    logic [1:0] header;

    if (!$value$plusargs("cycles=%d", cycles)) cycles = 400000;
    used = 1'b0;
    rx_valid = 1'b0;
    rx_block = '0;
    stamp = '0;
    check_outputs = 0;
    gap_left = 0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    phase_left = 0;

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);

      // outputs of the previous cycle's inputs, the first cycle after reset included
      if (check_outputs) compare();

      // new phase
      if (phase_left == 0) begin
        phase_left = 2000 + $urandom_range(0, 6000);
        case ($urandom_range(
            0, 9
        ))
          0, 1, 2: bad_permille = 0;
          3, 4: bad_permille = 5;
          5: bad_permille = 150;
          6: bad_permille = 240;
          7: bad_permille = 260;
          8: bad_permille = 500;
          default: bad_permille = 40;
        endcase
        valid_permille = ($urandom_range(0, 3) == 0) ? 980 : 391;
      end
      phase_left--;

      // asynchronous reset now and then, with the outputs checked in the first cycle after it
      if ($urandom_range(0, 39999) == 0) begin
        rst_n = 1'b0;
        resets++;
        #0.5;
        model_reset();
        if (lane_blk.valid !== 1'b0 || rx_slip !== 1'b0 || locked !== 1'b0 || events !== '0) begin
          errors++;
          $display("tb_lane_lock: outputs not cleared in reset at %0t", $time);
        end
        repeat ($urandom_range(1, 3)) @(negedge clk);
        rst_n = 1'b1;
      end

      // lane used most of the time
      if ($urandom_range(0, 19999) == 0) used = !used;
      else if (!used && $urandom_range(0, 199) == 0) used = 1'b1;

      // valid pattern with occasional long silences
      if (gap_left != 0) begin
        gap_left--;
        rx_valid = 1'b0;
      end else if ($urandom_range(0, 2999) == 0) begin
        gap_left = $urandom_range(40, 90);
        rx_valid = 1'b0;
      end else begin
        rx_valid = ($urandom_range(0, 999) < valid_permille);
      end

      header = ($urandom_range(0, 999) < bad_permille) ?
          (($urandom_range(0, 1) == 0) ? 2'b00 : 2'b11) :
          (($urandom_range(0, 1) == 0) ? SYNC_DATA : SYNC_CTRL);
      rx_block = {$urandom(), $urandom(), header};
      rx_block[BLOCK_W-1:64] = 2'($urandom());
      stamp = stamp + 1'b1;

      model_step(used, rx_valid, header, rx_block, stamp);
      check_outputs = 1;
    end

    @(negedge clk);
    compare();
    $display(
        "tb_lane_lock: %0d cycles checked, %0d gains, %0d header losses, %0d timeouts, %0d slips, %0d resets",
        checked, gains, header_losses, timeouts, slips, resets);
    if (gains == 0 || header_losses == 0 || timeouts == 0 || resets == 0) begin
      errors++;
      $display("tb_lane_lock: a lock event was never reached");
    end
    if (errors == 0) $display("tb_lane_lock: PASS");
    else $display("tb_lane_lock: FAIL, %0d errors", errors);
    $finish;
  end

endmodule
