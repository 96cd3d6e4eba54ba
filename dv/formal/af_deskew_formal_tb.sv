// Random lanes for the deskew harness, so that its properties also run in simulation
module af_deskew_formal_tb;
  import af_pkg::*;

`ifdef DESKEW_FULL_SIZE
  localparam int unsigned DEPTH = DESKEW_DEPTH;
  localparam int unsigned PERIOD_W = 7;
  localparam int unsigned SKEW = 32;
`elsif DESKEW_DEPTH_3
  localparam int unsigned DEPTH = 3;
  localparam int unsigned PERIOD_W = 3;
  localparam int unsigned SKEW = 2;
`else
  localparam int unsigned DEPTH = 2;
  localparam int unsigned PERIOD_W = 2;
  localparam int unsigned SKEW = 1;
`endif
  localparam int unsigned WINDOW = 2 * DEPTH + 4;
  localparam int unsigned POS_W = ($clog2(
      WINDOW
  ) + 2 > PERIOD_W + 2) ? $clog2(
      WINDOW
  ) + 2 : PERIOD_W + 2;
  localparam int unsigned TAG_W = POS_W + 2;

  logic clk;
  logic rst_n;
  int unsigned cycles;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // harness ports
  logic active;
  logic [LANES-1:0] block_locked;
  af_lane_blk_t [LANES-1:0] lane_in;
  af_am_state_t [LANES-1:0] state_in;
  logic [LANES-1:0][1:0] route;
  logic track;
  logic [1:0] track_lane;
  logic [LANES-1:0][POS_W-1:0] position;
  af_lane_blk_t [SLOTS-1:0] out_seen;
  logic aligned;

  af_deskew_formal #(
      .DEPTH   (DEPTH),
      .PERIOD_W(PERIOD_W),
      .SKEW    (SKEW)
  ) u_harness (
      .clk         (clk),
      .rst_n       (rst_n),
      .active      (active),
      .block_locked(block_locked),
      .lane_in     (lane_in),
      .state_in    (state_in),
      .route       (route),
      .track       (track),
      .track_lane  (track_lane),
      .position    (position),
      .out_seen    (out_seen),
      .aligned     (aligned)
  );

  // Lane drops are rare and short, so most of the run is aligned. A valid block that would take
  // its lane more than SKEW ahead of the slowest one is held back.
  int unsigned down[LANES];
  int unsigned lock_down[LANES];
  int unsigned inactive;

  always @(posedge clk) begin
    logic [LANES-1:0] valid;
    logic [LANES-1:0][POS_W-1:0] now;
    logic [LANES-1:0][POS_W-1:0] next;
    logic [POS_W-1:0] lowest;
    int lowest_lane;

    // positions as the cycle now ending leaves them
    for (int lane = 0; lane < LANES; lane++) begin
      now[lane]   = rst_n ? position[lane] + POS_W'(lane_in[lane].valid) : '0;
      valid[lane] = !lane_in[lane].valid && ($urandom_range(99) < 80);
      next[lane]  = now[lane] + POS_W'(valid[lane]);
    end
    lowest_lane = 0;
    for (int lane = 1; lane < LANES; lane++) begin
      if ($signed(next[lane] - next[lowest_lane]) < 0) lowest_lane = lane;
    end
    lowest = next[lowest_lane];
    for (int lane = 0; lane < LANES; lane++) begin
      if ($signed(next[lane] - lowest) > $signed(POS_W'(SKEW))) valid[lane] = 1'b0;
    end

    for (int lane = 0; lane < LANES; lane++) begin
      af_lane_blk_t blk;
      logic at_marker;
      blk.valid = valid[lane];
      blk.block = {$urandom, $urandom, 2'($urandom)};
      blk.stamp = STAMP_W'(cycles);
      at_marker = (now[lane][PERIOD_W-1:0] == '0);
      if (!at_marker) begin
        blk.block[BLOCK_W-1-:TAG_W] = {now[lane], route[lane]};
      end
      lane_in[lane] <= blk;

      if ((down[lane] == 0) && ($urandom_range(19999) == 0)) down[lane] = $urandom_range(300, 1);
      if ((lock_down[lane] == 0) && ($urandom_range(19999) == 0))
        lock_down[lane] = $urandom_range(300, 1);
      if (down[lane] != 0) down[lane]--;
      if (lock_down[lane] != 0) lock_down[lane]--;
      block_locked[lane] <= (down[lane] == 0);
      state_in[lane].locked <= (lock_down[lane] == 0);
      state_in[lane].pcs_lane <= (lock_down[lane] == 0) ? route[lane] : 2'($urandom);
      state_in[lane].marker <= valid[lane] && (lock_down[lane] == 0) && at_marker;
    end

    if ((inactive == 0) && ($urandom_range(49999) == 0)) inactive = $urandom_range(100, 1);
    if (inactive != 0) inactive--;
    active <= (inactive == 0);
    track <= ($urandom_range(19) == 0);
    track_lane <= 2'($urandom);
  end

  // coverage of the run
  int unsigned alignments;
  int unsigned beats;
  bit aligned_prev;

  always @(posedge clk) begin
    if (rst_n) begin
      if (aligned && !aligned_prev) alignments++;
      if (out_seen[0].valid) beats++;
    end
    aligned_prev <= aligned;
  end

  // run, with a reset in the middle of traffic
  int unsigned run_cycles;

  initial begin
    int order[$];
    cycles = 0;
    alignments = 0;
    beats = 0;
    inactive = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      down[lane] = 0;
      lock_down[lane] = 0;
    end
    if (!$value$plusargs("cycles=%d", run_cycles)) begin
      run_cycles = 200000;
    end
    lane_in = '0;
    order   = '{0, 1, 2, 3};
    order.shuffle();
    for (int lane = 0; lane < LANES; lane++) route[lane] = 2'(order[lane]);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (run_cycles / 2) begin
      @(negedge clk);
      cycles++;
    end
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (run_cycles / 2) begin
      @(negedge clk);
      cycles++;
    end
    $display("af_deskew_formal_tb: depth %0d, skew %0d, alignments %0d, beats read %0d", DEPTH,
             SKEW, alignments, beats);
    if ((alignments < 2) || (beats < run_cycles / 4)) begin
      $fatal(1, "af_deskew_formal_tb: FAIL, too little read-out");
    end
    $display("af_deskew_formal_tb: PASS");
    $finish;
  end

endmodule
