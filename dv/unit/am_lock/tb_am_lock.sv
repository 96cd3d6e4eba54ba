// Marker lock unit testbench: directed marker streams for one lane against af_am_lock
module tb_am_lock;
  import af_pkg::*;

  localparam int unsigned PCS_LANE = 2;
  localparam int unsigned INTERVAL = 31;
  localparam int unsigned SHORT_INTERVAL = 15;
  localparam int unsigned WIDE_INTERVAL = 1000;
  localparam logic [2:0] BIP_POS = 3'd1;
  localparam int unsigned HEADER_BIP_BIT0 = 3;
  localparam int unsigned HEADER_BIP_BIT1 = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic used;
  logic block_locked;
  af_am_cfg_t am;
  af_lane_blk_t lane_blk;
  af_am_state_t state;
  af_events_t events;

  af_am_lock dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .used        (used),
      .block_locked(block_locked),
      .am          (am),
      .lane_blk    (lane_blk),
      .state       (state),
      .events      (events)
  );

  always #1 clk = !clk;

  // Stream state: blocks sent since the last marker and the BIP3 owed at the next one. Like the
  // transmit side, the far end sends its next marker at once when AM_INTERVAL is lowered below
  // the blocks it has sent.
  int unsigned interval;
  int unsigned since_marker;
  logic [7:0] bip_acc;
  bit sending_marker;

  int unsigned errors;
  int unsigned lock_losses;
  int unsigned bip_errors[LANES];
  int unsigned slots;

  task automatic fail(input string message);
    errors++;
    $display("tb_am_lock: ERROR at %0t: %s", $time, message);
  endtask

  function automatic logic [7:0] block_bip(input logic [BLOCK_W-1:0] block);
    logic [7:0] bip;
    bip = '0;
    for (int unsigned index = 0; index < 8; index++) begin
      bip ^= block[8*index+2+:8];
    end
    bip[HEADER_BIP_BIT0] ^= block[0];
    bip[HEADER_BIP_BIT1] ^= block[1];
    return bip;
  endfunction

  function automatic logic [BLOCK_W-1:0] marker_block(input int unsigned lane,
                                                      input logic [7:0] bip3);
    logic [7:0][7:0] payload;
    for (int unsigned index = 0; index < 4; index++) begin
      payload[index]   = marker_byte(am.marker[lane], 2'(index), am.bip_pos[1:0]);
      payload[index+4] = ~payload[index];
    end
    payload[am.bip_pos[1:0]]   = bip3;
    payload[am.bip_pos[1:0]+4] = ~bip3;
    return {payload, SYNC_CTRL};
  endfunction

  // one valid block, then one empty cycle, as a 40GBASE-R lane delivers them
  task automatic send(input logic [BLOCK_W-1:0] block);
    @(negedge clk);
    lane_blk.valid = 1'b1;
    lane_blk.block = block;
    @(negedge clk);
    lane_blk.valid = 1'b0;
  endtask

  // The next block of the lane's stream. A damaged marker has one marker byte flipped and still
  // restarts the BIP3, and a flipped data bit makes the next marker's BIP3 wrong.
  task automatic next_block(input bit damage_marker = 1'b0, input bit flip_bit = 1'b0);
    logic [BLOCK_W-1:0] block;
    sending_marker = (since_marker >= interval);
    if (sending_marker) begin
      block = marker_block(PCS_LANE, bip_acc);
      if (damage_marker) begin
        block[2+8*((am.bip_pos[1:0]+1)%4)+:8] ^= 8'h01;
      end
      bip_acc = block_bip(block);
      since_marker = 0;
    end else begin
      block = {$urandom(), $urandom(), SYNC_DATA};
      bip_acc ^= block_bip(block);
      if (flip_bit) begin
        block[10] ^= 1'b1;
      end
      since_marker++;
    end
    send(block);
  endtask

  // blocks up to and including the next marker
  task automatic to_marker(input bit damage_marker = 1'b0);
    do begin
      next_block(damage_marker);
    end while (since_marker != 0);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      lock_losses += int'(events[CNT_AM_LOCK_LOSS]);
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        bip_errors[lane] += int'(events[unsigned'(CNT_BIP0)+lane]);
      end
      slots += int'(state.marker);
    end
  end

  // Marker positions in lock. Every slot comes exactly AM_INTERVAL + 1 valid blocks after the slot
  // or the gaining block before it, with AM_INTERVAL as it stood at that block.
  bit position_valid;
  bit gain_pending;
  int unsigned slots_on_markers;
  int unsigned position_blocks;
  logic [15:0] position_interval;
  logic [15:0] pending_interval;

  always @(posedge clk) begin
    if (!rst_n || !state.locked) begin
      position_valid   <= 1'b0;
      slots_on_markers <= 0;
    end
    if (rst_n && state.locked && gain_pending) begin
      position_valid <= 1'b1;
      position_blocks <= 0;
      position_interval <= pending_interval;
    end
    gain_pending <= 1'b0;
    if (rst_n && used && block_locked && lane_blk.valid) begin
      if (!state.locked) begin
        gain_pending <= 1'b1;
        pending_interval <= am.interval;
      end else if (state.marker) begin
        if (position_valid && (position_blocks != 32'(position_interval))) begin
          fail($sformatf(
               "marker slot after %0d blocks, expected %0d", position_blocks, position_interval));
        end
        position_blocks   <= 0;
        position_interval <= am.interval;
        slots_on_markers  <= sending_marker ? slots_on_markers + 1 : 0;
      end else begin
        if (position_valid && (position_blocks >= 32'(position_interval))) begin
          fail($sformatf("no marker slot after %0d blocks", position_blocks));
        end
        position_blocks <= position_blocks + 1;
      end
    end
  end

  task automatic expect_lock(input bit locked, input string step);
    @(negedge clk);
    if (state.locked !== locked) begin
      fail($sformatf("%s: marker lock %0d, expected %0d", step, state.locked, locked));
    end
    if (locked && (state.pcs_lane !== 2'(PCS_LANE))) begin
      fail($sformatf("%s: PCS lane %0d, expected %0d", step, state.pcs_lane, PCS_LANE));
    end
  endtask

  task automatic expect_counts(input int unsigned losses, input int unsigned bips,
                               input string step);
    repeat (2) @(negedge clk);
    if (lock_losses != losses) begin
      fail($sformatf("%s: AM_LOCK_LOSS %0d, expected %0d", step, lock_losses, losses));
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (bip_errors[lane] != ((lane == PCS_LANE) ? bips : 0)) begin
        fail($sformatf(
             "%s: BIP[%0d] %0d, expected %0d",
             step,
             lane,
             bip_errors[lane],
             (lane == PCS_LANE) ? bips : 0
             ));
      end
    end
  endtask

  // Interval test case: AM_INTERVAL written at both ends once AT blocks have followed the last
  // marker. The lane may lose lock once, must find two markers in a row at its slots again within
  // twelve markers, and then keep them through three more without a BIP error.
  int unsigned interval_cases;

  task automatic interval_case(input int unsigned at, input int unsigned to);
    int unsigned from;
    int unsigned losses;
    int unsigned relock_losses;
    int unsigned bips;
    int unsigned markers;
    int unsigned slots_before;
    from   = interval;
    losses = lock_losses;
    while (since_marker < at) begin
      next_block();
    end
    am.interval = 16'(to);
    interval = to;
    slots_before = slots;
    markers = 0;
    do begin
      to_marker();
      markers++;
      @(negedge clk);
    end while (!(state.locked && (slots_on_markers >= 2) &&
                 (slots_on_markers <= slots - slots_before)) && (markers < 12));
    expect_lock(1'b1, $sformatf("AM_INTERVAL %0d to %0d", from, to));
    bips = bip_errors[PCS_LANE];
    relock_losses = lock_losses;
    repeat (3) to_marker();
    if (slots_on_markers < 5) begin
      fail($sformatf("AM_INTERVAL %0d to %0d: a marker slot missed after relock", from, to));
    end
    expect_counts(relock_losses, bips, $sformatf(
                  "three markers after AM_INTERVAL %0d to %0d", from, to));
    if (lock_losses > losses + 1) begin
      fail($sformatf("AM_INTERVAL %0d to %0d: %0d lock losses", from, to, lock_losses - losses));
    end
    $display(
        "tb_am_lock: AM_INTERVAL %0d to %0d after %0d blocks, %0d lock loss, slots on markers after %0d markers",
        from, to, at, lock_losses - losses, markers);
    interval_cases++;
  endtask

  string test_name;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "directed";
    end
    interval_cases = 0;
    used = 1'b1;
    block_locked = 1'b1;
    am = '0;
    am.interval = 16'(INTERVAL);
    am.bip_pos = BIP_POS;
    am.marker[0] = 24'h477690;
    am.marker[1] = 24'hE6C4F0;
    am.marker[2] = 24'h9B65C5;
    am.marker[3] = 24'h3D79A2;
    lane_blk = '0;
    interval = INTERVAL;
    since_marker = 7;
    bip_acc = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    if (test_name == "interval") begin
      run_interval_test();
    end else begin
      run_directed_test();
    end

    repeat (4) @(negedge clk);
    $display("tb_am_lock: %0d marker slots, %0d lock losses, %0d errors", slots, lock_losses,
             errors);
    if (errors == 0) begin
      $display("tb_am_lock: PASS");
    end else begin
      $display("tb_am_lock: FAIL");
    end
    $finish;
  end

  // Lowered below the blocks sent since the last marker, lowered above them, and raised, each
  // raised back to 1000 in turn.
  task automatic run_interval_test();
    am.interval = 16'(WIDE_INTERVAL);
    interval = WIDE_INTERVAL;
    to_marker();
    to_marker();
    expect_lock(1'b1, "second marker");
    interval_case(620, 400);
    interval_case(50, 1000);
    interval_case(700, 250);
    interval_case(100, 1000);
    interval_case(900, 100);
    interval_case(10, 1000);
    interval_case(500, 800);
    interval_case(600, 1500);
    interval_case(700, 1000);
    if (interval_cases != 9) begin
      fail("an AM_INTERVAL case was not run");
    end
  endtask

  task automatic run_directed_test();
    // lock on the second marker
    to_marker();
    expect_lock(1'b0, "first marker");
    to_marker();
    expect_lock(1'b1, "second marker");
    repeat (3) to_marker();
    expect_counts(0, 0, "locked");

    // a flipped data bit fails the next marker's BIP3 only
    next_block(1'b0, 1'b1);
    to_marker();
    to_marker();
    expect_counts(0, 1, "bit error");

    // three damaged markers in a row keep lock, and a good one clears the misses
    repeat (3) to_marker(1'b1);
    to_marker();
    expect_lock(1'b1, "three misses");
    expect_counts(0, 1, "three misses");

    // the fourth damaged marker in a row drops lock
    repeat (3) to_marker(1'b1);
    expect_lock(1'b1, "three misses after a match");
    to_marker(1'b1);
    expect_lock(1'b0, "four misses");
    expect_counts(1, 1, "four misses");

    // The search must see a match at the confirming position too. With that marker damaged the
    // next marker starts a new search, and lock comes one marker later.
    to_marker();
    to_marker(1'b1);
    expect_lock(1'b0, "damaged confirming marker");
    to_marker();
    expect_lock(1'b0, "search restarted");
    to_marker();
    expect_lock(1'b1, "confirmed after restart");
    expect_counts(1, 1, "confirmed after restart");

    // Block lock loss drops marker lock without a count.
    @(negedge clk);
    block_locked = 1'b0;
    expect_lock(1'b0, "block lock loss");
    block_locked = 1'b1;
    to_marker();
    to_marker();
    expect_lock(1'b1, "block lock back");
    expect_counts(1, 1, "block lock back");

    // AM_INTERVAL may be rewritten while the lane holds marker lock (the datapath disabled). The
    // far end restarts its markers at the new spacing and another phase, so the lane misses four
    // slots, drops lock and locks again on the new spacing.
    repeat (5) next_block();
    am.interval = 16'(SHORT_INTERVAL);
    interval = SHORT_INTERVAL;
    since_marker = 9;
    repeat (8) to_marker();
    expect_lock(1'b1, "new interval");
    repeat (3) to_marker();
    expect_counts(2, 1, "new interval");
  endtask

  // cycle watchdog
  initial begin
    repeat ($test$plusargs("test=interval") ? 2000000 : 200000) @(posedge clk);
    $display("tb_am_lock: FAIL (watchdog)");
    $finish;
  end

endmodule
