// Marker lock and deskew unit testbench: four lane models into four af_am_lock and one af_deskew
module tb_deskew;
  import af_pkg::*;
  import deskew_lane_pkg::*;

  localparam int ERROR_PRINTS = 60;
  localparam int KIND_PRINTS = 8;
  localparam int RESET_CYCLES = 5;
  localparam int QUIET_LIMIT = 400;
  localparam logic [LANES-1:0][23:0] RESET_MARKERS = {
    24'h3D79A2, 24'h9B65C5, 24'hE6C4F0, 24'h477690
  };

  logic clk;
  logic rst_n;
  af_am_cfg_t am_cfg;
  logic [LANES-1:0] block_locked;
  af_lane_blk_t lane_blk[LANES];
  af_am_state_t am_state[LANES];
  af_events_t am_events[LANES];
  af_lane_blk_t out_blk[SLOTS];
  logic aligned;
  af_events_t deskew_events;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_am
    af_am_lock u_am_lock (
        .clk         (clk),
        .rst_n       (rst_n),
        .used        (1'b1),
        .block_locked(block_locked[lane]),
        .am          (am_cfg),
        .lane_blk    (lane_blk[lane]),
        .state       (am_state[lane]),
        .events      (am_events[lane])
    );
  end

  af_deskew u_deskew (
      .clk         (clk),
      .rst_n       (rst_n),
      .active      (1'b1),
      .block_locked(block_locked),
      .lane_blk    (lane_blk),
      .am_state    (am_state),
      .out_blk     (out_blk),
      .aligned     (aligned),
      .events      (deskew_events)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // lane models, indexed by PCS lane; route[j] is the PCS lane on physical lane j
  block_stream stream;
  pcs_lane lanes[LANES];
  int route[LANES];
  bit running;
  longint cycle;
  int errors;
  int interval;

  // what each lane input register holds: 0 data, 1 marker, 2 damaged marker
  int held_kind[LANES];
  int next_kind[LANES];
  bit steady[LANES];

  // counters from the event vectors
  longint am_lock_losses;
  longint align_losses;
  longint bip_events[LANES];

  // scoreboard
  longint expect_index;
  longint last_index;
  longint last_out;
  int last_slot;
  longint align_cycle;
  longint latest_arrival;
  longint stalled_index;
  longint blocks_out;
  longint align_rises;
  longint align_falls;
  longint quiet_cycles;
  longint duplicate_cycles;
  bit first_block;
  bit aligned_prev;

  // every failure counts, and each kind is printed a few times only
  int kind_count[string];

  function automatic void fail_kind(string kind, string message);
    errors++;
    if (!kind_count.exists(kind)) kind_count[kind] = 0;
    kind_count[kind]++;
    if ((kind_count[kind] <= KIND_PRINTS) && (errors <= ERROR_PRINTS)) begin
      $error("tb_deskew: cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic void fail(string message);
    fail_kind(message, message);
  endfunction

  function automatic longint max2(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint arrived(longint index);
    if ((index < 0) || (index >= stream.arrival.size())) return -1;
    return stream.arrival[index];
  endfunction

  // latest marker arrival of the marker round before a data round
  function automatic longint marker_time(longint data_round);
    longint round;
    longint latest;
    round  = data_round / interval;
    latest = -1;
    for (int pcs = 0; pcs < LANES; pcs++) begin
      if (lanes[pcs].marker_arrival.exists(round)) begin
        latest = max2(latest, lanes[pcs].marker_arrival[round]);
      end
    end
    return latest;
  endfunction

  // One read-out slot against the stream. A block leaves once it has arrived and every block
  // before it has left: in slot 1 of the beat of the block before it if that block is in slot 0
  // and this one arrived in an earlier cycle, otherwise in slot 0 in the cycle after both.
  function automatic void check_slot(int slot);
    block_t block;
    longint index;
    longint arrival;
    block = out_blk[slot].block;
    index = longint'(block[BLOCK_W-1:INDEX_LSB]);
    if (expect_index < 0) begin
      if ((slot != 0) || ((index % LANES) != 0) || (((index / LANES) % interval) != 0)) begin
        fail_kind("first block", $sformatf(
                  "first block after alignment is %0d in slot %0d, not PCS lane 0 after a marker round",
                  index,
                  slot
                  ));
      end
      if (index <= last_index) begin
        fail_kind(
            "first block order", $sformatf(
            "first block after alignment %0d is not past the last one read %0d", index, last_index
            ));
      end
      if (align_cycle != marker_time(index / LANES) + 1) begin
        fail_kind("alignment time", $sformatf(
                  "ALIGNED rose in cycle %0d, the last marker of its round was in cycle %0d",
                  align_cycle,
                  marker_time(
                      index / LANES
                  )
                  ));
      end
      expect_index = index;
      latest_arrival = -1;
      first_block = 1'b1;
    end
    if (index != expect_index) begin
      fail_kind("order", $sformatf(
                "slot %0d: expected block %0d, saw %0d (lost, duplicated or reordered)",
                slot,
                expect_index,
                index
                ));
      expect_index = index;
    end
    arrival = arrived(index);
    if (arrival < 0) begin
      fail_kind("early", $sformatf("slot %0d: block %0d read out before it arrived", slot, index));
    end else begin
      if (block != stream.received(index)) begin
        fail_kind(
            "payload", $sformatf(
            "slot %0d: block %0d reads %h, sent %h", slot, index, block, stream.received(index)));
      end
      latest_arrival = max2(latest_arrival, arrival);
      if (out_blk[slot].stamp != STAMP_W'(latest_arrival)) begin
        fail_kind("stamp", $sformatf(
                  "slot %0d: block %0d stamp %0d, expected %0d",
                  slot,
                  index,
                  out_blk[slot].stamp,
                  STAMP_W'(latest_arrival)
                  ));
      end

      // read-out time
      if (first_block) begin
        if (cycle != max2(arrival + 1, align_cycle + 1)) begin
          fail_kind("first block time", $sformatf(
                    "first block %0d left in cycle %0d, expected %0d (arrived %0d, ALIGNED rose %0d)",
                    index,
                    cycle,
                    max2(
                        arrival + 1, align_cycle + 1
                    ),
                    arrival,
                    align_cycle
                    ));
        end
      end else if (slot == 1) begin
        if (arrival + 1 > cycle) begin
          fail_kind("slot 1 early", $sformatf(
                    "block %0d in slot 1 in cycle %0d, arrived in cycle %0d", index, cycle, arrival
                    ));
        end
      end else begin
        if ((last_slot == 0) && (arrival + 1 <= last_out)) begin
          fail_kind("missed slot 1", $sformatf(
                    "block %0d (arrived %0d) left in slot 0 in cycle %0d, it belonged in slot 1 in cycle %0d",
                    index,
                    arrival,
                    cycle,
                    last_out
                    ));
        end else if (cycle != max2(arrival + 1, last_out + 1)) begin
          fail_kind("block time", $sformatf(
                    "block %0d left in cycle %0d, expected %0d (arrived %0d, block before it %0d)",
                    index,
                    cycle,
                    max2(
                        arrival + 1, last_out + 1
                    ),
                    arrival,
                    last_out
                    ));
        end
      end
    end
    first_block = 1'b0;
    last_out = cycle;
    last_slot = slot;
    last_index = index;
    expect_index = index + 1;
    blocks_out++;
  endfunction

  // the next block is due and has not left
  function automatic void check_stall(bit slot_1_free);
    longint arrival;
    longint due;
    if ((expect_index < 0) || (expect_index == stalled_index)) return;
    arrival = arrived(expect_index);
    if (arrival < 0) return;
    if (slot_1_free) begin
      if (arrival + 1 <= cycle) begin
        fail_kind("missed slot 1", $sformatf(
                  "block %0d (arrived %0d) not in slot 1 in cycle %0d", expect_index, arrival, cycle
                  ));
        stalled_index = expect_index;
      end
      return;
    end
    due = max2(arrival + 1, last_out + 1);
    if (cycle >= due) begin
      fail_kind("stall", $sformatf(
                "block %0d (arrived %0d) has not left by cycle %0d", expect_index, arrival, cycle));
      stalled_index = expect_index;
    end
  endfunction

  // every cycle: outputs of this cycle, then the lane inputs of the next
  af_lane_blk_t next_blk[LANES];

  always @(posedge clk) begin
    if (rst_n) begin
      check_outputs();
    end
    for (int lane = 0; lane < LANES; lane++) begin
      block_t block;
      bit valid;
      valid = 1'b0;
      block = '0;
      next_kind[lane] = 0;
      if (running) begin
        valid = lanes[route[lane]].step(stream, am_cfg, cycle + 1, block);
        if (valid) next_kind[lane] = lanes[route[lane]].kind;
      end
      next_blk[lane].valid = valid;
      next_blk[lane].block = block;
      next_blk[lane].stamp = STAMP_W'(cycle + 1);
    end
    lane_blk <= next_blk;
    held_kind <= next_kind;
    cycle <= cycle + 1;
  end

  function automatic void check_outputs();
    bit dup;
    bit all_locked;
    logic [LANES-1:0] seen;

    // event vectors
    for (int lane = 0; lane < LANES; lane++) begin
      af_events_t allowed;
      allowed = '0;
      allowed[CNT_AM_LOCK_LOSS] = 1'b1;
      for (int pcs = 0; pcs < LANES; pcs++) allowed[int'(CNT_BIP0)+pcs] = 1'b1;
      if ((am_events[lane] & ~allowed) != '0) begin
        fail($sformatf("lane %0d marker lock raised event bits %h", lane, am_events[lane] & ~allowed
             ));
      end
      am_lock_losses += am_events[lane][CNT_AM_LOCK_LOSS];
      for (int pcs = 0; pcs < LANES; pcs++) bip_events[pcs] += am_events[lane][int'(CNT_BIP0)+pcs];
    end
    if ((deskew_events & ~(af_events_t'(1) << CNT_ALIGN_LOSS)) != '0) begin
      fail($sformatf("deskew raised event bits %h", deskew_events));
    end
    align_losses += deskew_events[CNT_ALIGN_LOSS];

    // lane state: a data block is never flagged, a clean marker in lock always is
    seen = '0;
    all_locked = 1'b1;
    dup = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (am_state[lane].marker && !lane_blk[lane].valid) begin
        fail($sformatf("lane %0d marker flag without a valid block", lane));
      end
      if (am_state[lane].locked && lane_blk[lane].valid && block_locked[lane]) begin
        if ((held_kind[lane] == 0) && am_state[lane].marker) begin
          fail_kind("data flagged", $sformatf("lane %0d flags a data block as a marker", lane));
        end
        if ((held_kind[lane] == 2) && !am_state[lane].marker) begin
          fail_kind("damaged slot unflagged", $sformatf(
                    "lane %0d does not flag a damaged marker slot", lane));
        end
        if (steady[lane] && (held_kind[lane] == 1) && !am_state[lane].marker) begin
          fail_kind("marker unflagged", $sformatf("lane %0d does not flag its marker", lane));
        end
      end
      if (steady[lane] && am_state[lane].locked
          && (int'(am_state[lane].pcs_lane) != lanes[route[lane]].marker_lane)) begin
        fail_kind("lane number", $sformatf(
                  "lane %0d locked on PCS lane %0d, carries %0d",
                  lane,
                  am_state[lane].pcs_lane,
                  lanes[route[lane]].marker_lane
                  ));
      end
      all_locked &= am_state[lane].locked;
      if (seen[am_state[lane].pcs_lane]) dup = 1'b1;
      seen[am_state[lane].pcs_lane] = 1'b1;
    end
    duplicate_cycles = (all_locked && dup) ? duplicate_cycles + 1 : 0;
    if ((duplicate_cycles > 2) && aligned) begin
      fail("aligned while two lanes report the same PCS lane");
    end

    // read-out
    if (aligned && !aligned_prev) align_rises++;
    if (!aligned && aligned_prev) begin
      align_falls++;
      $display("tb_deskew: cycle %0d: ALIGNED fell, PCS lane positions %0d %0d %0d %0d", cycle,
               lanes[0].position, lanes[1].position, lanes[2].position, lanes[3].position);
    end
    if (aligned && !aligned_prev) align_cycle = cycle;
    if (out_blk[1].valid && !out_blk[0].valid) fail("slot 1 valid without slot 0");
    if (out_blk[0].valid) begin
      if (!aligned && !aligned_prev) fail("read-out while not aligned");
      if (aligned || aligned_prev) begin
        check_slot(0);
        if (out_blk[1].valid) check_slot(1);
        else check_stall(1'b1);
      end
      quiet_cycles = 0;
    end else if (aligned) begin
      check_stall(1'b0);
      if (expect_index < 0) quiet_cycles++;
      if (running && (quiet_cycles == QUIET_LIMIT)) fail("aligned with no read-out");
    end
    if (!aligned) begin
      expect_index = -1;
      quiet_cycles = 0;
    end
    aligned_prev = aligned;
  endfunction

  // skew as lag in blocks per PCS lane, set by holding back the lanes ahead
  function automatic void set_skew(longint lag[LANES]);
    longint now  [LANES];
    longint base;
    base = -1;
    for (int pcs = 0; pcs < LANES; pcs++) begin
      now[pcs] = lanes[pcs].position - lanes[pcs].hold;
      if ((base < 0) || (now[pcs] + lag[pcs] < base)) base = now[pcs] + lag[pcs];
    end
    for (int pcs = 0; pcs < LANES; pcs++) begin
      lanes[pcs].hold += now[pcs] + lag[pcs] - base;
    end
  endfunction

  function automatic void set_route(int number);
    int order[LANES];
    permutation(number, order);
    for (int lane = 0; lane < LANES; lane++) route[lane] = order[lane];
  endfunction

  function automatic void random_rates(int permille, int longest_gap);
    for (int pcs = 0; pcs < LANES; pcs++) begin
      lanes[pcs].set_rate($urandom_range(200) - 100, permille, longest_gap);
    end
  endfunction

  // gentle lanes half of the time, bursty ones otherwise
  function automatic void random_gaps();
    if ($urandom_range(1)) random_rates($urandom_range(20), $urandom_range(6, 1));
    else random_rates($urandom_range(50, 20), $urandom_range(5, 1));
  endfunction

  function automatic void expect_count(string name, longint got, longint low, longint high);
    if ((got < low) || (got > high)) begin
      if (low == high) fail($sformatf("%s counted %0d, expected %0d", name, got, low));
      else fail($sformatf("%s counted %0d, expected %0d to %0d", name, got, low, high));
    end
  endfunction

  function automatic int lane_of(int pcs);
    for (int lane = 0; lane < LANES; lane++) if (route[lane] == pcs) return lane;
    return 0;
  endfunction

  function automatic int period_cycles();
    return int'(real'(interval + 1) / NOMINAL_RATE) + 1;
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_aligned(string phase);
    int waited;
    waited = 0;
    while (!aligned && (waited < 4 * period_cycles() + 400)) begin
      @(posedge clk);
      waited++;
    end
    if (!aligned) fail($sformatf("%s: no alignment after %0d cycles", phase, waited));
  endtask

  task automatic wait_lock_loss(string phase, longint target);
    int waited;
    waited = 0;
    while ((am_lock_losses < target) && (waited < 6 * period_cycles())) begin
      @(posedge clk);
      waited++;
    end
    if (am_lock_losses < target) fail($sformatf("%s: marker lock not lost", phase));
  endtask

  // snapshot of the counters at the start of a phase
  longint base_lock_losses;
  longint base_align_losses;
  longint base_falls;
  longint base_bip[LANES];

  function automatic void mark();
    base_lock_losses = am_lock_losses;
    base_align_losses = align_losses;
    base_falls = align_falls;
    base_bip = bip_events;
  endfunction

  function automatic void report(string phase);
    $display(
        "tb_deskew: cycle %0d: %s: ALIGNED falls %0d, ALIGN_LOSS %0d, AM_LOCK_LOSS %0d, BIP %0d %0d %0d %0d",
        cycle, phase, align_falls - base_falls, align_losses - base_align_losses,
        am_lock_losses - base_lock_losses, bip_events[0] - base_bip[0],
        bip_events[1] - base_bip[1], bip_events[2] - base_bip[2], bip_events[3] - base_bip[3]);
  endfunction

  function automatic void expect_bip(string phase, int bad_a, int bad_b);
    report(phase);
    for (int pcs = 0; pcs < LANES; pcs++) begin
      longint want;
      want = ((pcs == bad_a) ? 1 : 0) + ((pcs == bad_b) ? 1 : 0);
      expect_count($sformatf("%s: BIP[%0d]", phase, pcs), bip_events[pcs] - base_bip[pcs], want,
                   want);
    end
  endfunction

  // BIP errors on two PCS lanes: a wrong BIP3 sent on one, a bit error on the wire on the other
  task automatic bip_round(string phase);
    int bad_marker;
    int bad_wire;
    mark();
    wait_cycles(2 * period_cycles());
    bad_marker = $urandom_range(LANES - 1);
    bad_wire = (bad_marker + 1 + $urandom_range(LANES - 2)) % LANES;
    lanes[bad_marker].bad_bip = 1'b1;
    lanes[bad_wire].bad_data = 1'b1;
    wait_cycles(3 * period_cycles());
    expect_bip(phase, bad_marker, bad_wire);
    expect_count({phase, ": ALIGN_LOSS"}, align_losses - base_align_losses, 0, 0);
  endtask

  // New wiring and skew, as after a cable change: every lane drops block lock for a while. The
  // deskew's start rule keeps the lanes on one marker round only while AM_INTERVAL + 1 is above 40
  // blocks plus the skew, so at smaller intervals (staggered) the lane that lags most gets block
  // lock back only once the others hold marker lock, and is the last to lock.
  task automatic new_epoch(string phase, int number, longint lag[LANES], bit staggered);
    int last;
    mark();
    block_locked = '0;
    wait_cycles(20);
    running = 1'b0;
    wait_cycles(2);
    set_route(number);
    set_skew(lag);
    random_gaps();
    running = 1'b1;
    wait_cycles(5);
    last = 0;
    for (int pcs = 1; pcs < LANES; pcs++) if (lag[pcs] > lag[last]) last = pcs;
    if (staggered) begin
      int waited;
      bit others_locked;
      block_locked = '1;
      block_locked[lane_of(last)] = 1'b0;
      waited = 0;
      others_locked = 1'b0;
      while (!others_locked && (waited < 4 * period_cycles())) begin
        @(posedge clk);
        waited++;
        others_locked = 1'b1;
        for (int lane = 0; lane < LANES; lane++) begin
          if ((lane != lane_of(last)) && !am_state[lane].locked) others_locked = 1'b0;
        end
      end
      if (!others_locked) fail($sformatf("%s: no marker lock on three lanes", phase));
    end
    block_locked = '1;
    wait_aligned(phase);
    expect_count({phase, ": ALIGNED falls"}, align_falls - base_falls, 1, 1);
    expect_count({phase, ": ALIGN_LOSS"}, align_losses - base_align_losses, 1, 1);
    expect_count({phase, ": AM_LOCK_LOSS"}, am_lock_losses - base_lock_losses, 0, 0);
  endtask

  // With stagger, one lane lags the others by 8 blocks or more, so lane wander and gaps cannot
  // change which lane is last.
  function automatic void random_lag(output longint lag[LANES], input int limit, input bit stagger);
    for (int pcs = 0; pcs < LANES; pcs++) lag[pcs] = $urandom_range(limit);
    lag[$urandom_range(LANES-1)] = 0;
    if ($urandom_range(1)) lag[$urandom_range(LANES-1)] = limit;
    if (stagger) begin
      int last;
      last = $urandom_range(LANES - 1);
      if ($urandom_range(1)) lag[last] = limit;
      else lag[last] = $urandom_range(limit, 8);
      for (int pcs = 0; pcs < LANES; pcs++) begin
        if ((pcs != last) && (lag[pcs] > lag[last] - 8)) lag[pcs] = $urandom_range(lag[last] - 8);
      end
    end
  endfunction

  // directed cases at AM_INTERVAL 127
  task automatic run_directed();
    longint lag[LANES];
    longint in_frame;
    int lane;

    // start with every lane reversed and up to 32 blocks of skew
    set_route(23);
    lag = '{0, 17, 32, 5};
    set_skew(lag);
    random_rates(20, 5);
    running = 1'b1;
    block_locked = '1;
    mark();
    wait_aligned("start");
    wait_cycles(3000);
    in_frame = 0;
    for (int pcs = 0; pcs < LANES; pcs++) in_frame += lanes[pcs].markers_in_frame;
    if (in_frame == 0) fail("start: no marker round fell inside a frame");
    expect_count("start: ALIGN_LOSS", align_losses, 0, 0);
    expect_count("start: AM_LOCK_LOSS", am_lock_losses, 0, 0);
    expect_bip("start", -1, -1);

    // BIP errors
    bip_round("bip");

    // bursty lanes: gaps, then a block every other cycle while the lane catches up
    mark();
    random_rates(60, 4);
    wait_cycles(3000);
    random_rates(20, 5);
    expect_count("bursty lanes: ALIGN_LOSS", align_losses - base_align_losses, 0, 0);
    expect_bip("bursty lanes", -1, -1);

    // block lock loss on the lane of PCS lane 1, back with 32 blocks of lag on it
    mark();
    lane = lane_of(1);
    block_locked[lane] = 1'b0;
    wait_cycles(300);
    lag = '{0, 32, 10, 20};
    set_skew(lag);
    wait_cycles(200);
    block_locked[lane] = 1'b1;
    wait_aligned("block lock loss");
    wait_cycles(2000);
    expect_count("block lock loss: ALIGNED falls", align_falls - base_falls, 1, 1);
    expect_count("block lock loss: ALIGN_LOSS", align_losses - base_align_losses, 1, 1);
    expect_count("block lock loss: AM_LOCK_LOSS", am_lock_losses - base_lock_losses, 0, 0);
    expect_bip("block lock loss", -1, -1);

    // four damaged markers in a row on PCS lane 3, which comes back 32 blocks late
    mark();
    lanes[3].damaged_markers = 4;
    steady[lane_of(3)] = 1'b0;
    wait_lock_loss("damaged markers", base_lock_losses + 1);
    lag = '{0, 8, 16, 32};
    set_skew(lag);
    wait_cycles(100);
    steady[lane_of(3)] = 1'b1;
    wait_aligned("damaged markers");
    wait_cycles(2000);
    expect_count("damaged markers: AM_LOCK_LOSS", am_lock_losses - base_lock_losses, 1, 1);
    expect_count("damaged markers: ALIGNED falls", align_falls - base_falls, 1, 1);
    expect_count("damaged markers: ALIGN_LOSS", align_losses - base_align_losses, 1, 1);
    expect_bip("damaged markers", -1, -1);

    // 60 blocks of skew, then back within the limit
    mark();
    lag = '{60, 0, 10, 20};
    set_skew(lag);
    wait_cycles(200);
    if (aligned) fail("over the skew limit: still aligned");
    begin
      int aligned_cycles;
      aligned_cycles = 0;
      repeat (4 * period_cycles()) begin
        @(posedge clk);
        if (aligned) aligned_cycles++;
      end
      if (aligned_cycles != 0)
        fail($sformatf("over the skew limit: aligned in %0d cycles", aligned_cycles));
    end
    expect_count("over the skew limit: ALIGNED falls", align_falls - base_falls, 1, 1);
    if (align_losses - base_align_losses < 1) fail("over the skew limit: ALIGN_LOSS not counted");
    lag = '{0, 5, 10, 32};
    set_skew(lag);
    wait_aligned("skew fixed");
    wait_cycles(2000);
    expect_count("skew fixed: AM_LOCK_LOSS", am_lock_losses - base_lock_losses, 0, 0);
    expect_bip("skew fixed", -1, -1);

    // the lane of PCS lane 2 sends the markers of PCS lane 0, then its own again
    mark();
    lane = lane_of(2);
    steady[lane] = 1'b0;
    lanes[2].marker_lane = 0;
    wait_lock_loss("duplicate lane", base_lock_losses + 1);
    begin
      int waited;
      waited = 0;
      while (!am_state[lane].locked && (waited < 4 * period_cycles())) begin
        @(posedge clk);
        waited++;
      end
      if (!am_state[lane].locked || (am_state[lane].pcs_lane != 2'd0)) begin
        fail("duplicate lane: no lock on the second PCS lane 0");
      end
    end
    begin
      int aligned_cycles;
      aligned_cycles = 0;
      repeat (4 * period_cycles()) begin
        @(posedge clk);
        if (aligned) aligned_cycles++;
      end
      if (aligned_cycles != 0)
        fail($sformatf("duplicate lane: aligned in %0d cycles", aligned_cycles));
    end
    lanes[2].marker_lane = 2;
    wait_lock_loss("duplicate lane fixed", base_lock_losses + 2);
    wait_aligned("duplicate lane fixed");
    steady[lane] = 1'b1;
    wait_cycles(2000);
    expect_count("duplicate lane: AM_LOCK_LOSS", am_lock_losses - base_lock_losses, 2, 2);
    expect_count("duplicate lane: ALIGNED falls", align_falls - base_falls, 1, 1);
    if (align_losses - base_align_losses < 1) fail("duplicate lane: ALIGN_LOSS not counted");
    expect_bip("duplicate lane", -1, -1);

    // BIP again after all of it
    bip_round("bip after recovery");
  endtask

  // random wiring, skew, rates and BIP errors, one epoch per permutation
  task automatic run_random(int first, int count, int epoch_cycles, bit staggered);
    for (int epoch = 0; epoch < count; epoch++) begin
      longint lag[LANES];
      string phase;
      phase = $sformatf("epoch %0d", epoch);
      random_lag(lag, skew_limit, staggered);
      if (epoch == 0) begin
        set_route(first % 24);
        set_skew(lag);
        random_gaps();
        running = 1'b1;
        block_locked = '1;
        mark();
        wait_aligned(phase);
      end else begin
        new_epoch(phase, (first + epoch) % 24, lag, staggered);
      end
      bip_round(phase);
      wait_cycles(epoch_cycles);
    end
  endtask

  string test_name;
  int variant;
  int epochs;
  int epoch_cycles;
  int first_permutation;
  int skew_limit;
  int stagger;

  initial begin
    errors  = 0;
    cycle   = 0;
    running = 1'b0;
    stream  = new();
    for (int pcs = 0; pcs < LANES; pcs++) begin
      lanes[pcs] = new(pcs);
      route[pcs] = pcs;
      steady[pcs] = 1'b1;
      held_kind[pcs] = 0;
      bip_events[pcs] = 0;
      lane_blk[pcs] = '0;
    end
    am_lock_losses = 0;
    align_losses = 0;
    expect_index = -1;
    last_index = -1;
    last_out = 0;
    last_slot = 0;
    align_cycle = 0;
    first_block = 1'b0;
    stalled_index = -1;
    blocks_out = 0;
    align_rises = 0;
    align_falls = 0;
    quiet_cycles = 0;
    duplicate_cycles = 0;
    aligned_prev = 1'b0;
    block_locked = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("variant=%d", variant)) variant = 1;
    if (!$value$plusargs("interval=%d", interval)) interval = 127;
    if (!$value$plusargs("epochs=%d", epochs)) epochs = 12;
    if (!$value$plusargs("epoch_cycles=%d", epoch_cycles)) epoch_cycles = 2000;
    if (!$value$plusargs("permutation=%d", first_permutation)) first_permutation = 0;
    if (!$value$plusargs("skew_limit=%d", skew_limit)) skew_limit = 32;
    if (!$value$plusargs("stagger=%d", stagger)) stagger = 0;

    am_cfg = '0;
    am_cfg.interval = 16'(interval);
    am_cfg.marker = RESET_MARKERS;
    am_cfg.bip_pos = 3'd3;
    if (test_name == "random") begin
      am_cfg.bip_pos = 3'($urandom_range(7));
    end

    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if (test_name == "directed") begin
      run_directed();
    end else begin
      run_random(first_permutation, epochs, epoch_cycles, stagger != 0);
    end

    // drain: every pair that completed must have left
    running = 1'b0;
    wait_cycles(100);
    if (!aligned) fail("not aligned at the end");
    if (blocks_out == 0) fail("no block read out");

    $display("tb_deskew: %s variant %0d, AM_INTERVAL %0d, %0d cycles, %0d blocks read out",
             test_name, variant, interval, cycle, blocks_out);
    $display("tb_deskew: alignments %0d, ALIGN_LOSS %0d, AM_LOCK_LOSS %0d, BIP %0d %0d %0d %0d",
             align_rises, align_losses, am_lock_losses, bip_events[0], bip_events[1],
             bip_events[2], bip_events[3]);
    foreach (kind_count[kind]) begin
      if (kind_count[kind] > 1)
        $display("tb_deskew: %0d failures of kind: %s", kind_count[kind], kind);
    end
    if (errors != 0) begin
      $fatal(1, "tb_deskew: FAIL, %0d errors", errors);
    end
    $display("tb_deskew: PASS");
    $finish;
  end

endmodule
