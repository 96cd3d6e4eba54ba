// TX output stage with the late-bound start block, scrambler, lane registers and 40GBASE-R rounds
//
// In 10GBASE-R and 25GBASE-R we choose the next lane 0 block every cycle from registers alone: the
// start block of a pending fast-path order, else the stream head, else an idle. We scramble it
// ahead of time, and a request only loads it into tx_block. In 40GBASE-R the stream first goes
// through a small block FIFO, and every cycle we build the next round of four blocks from the FIFO
// head, scramble them as one stream and load them on the next request round. Every AM_INTERVAL + 1
// rounds a marker round goes out instead, with BIP3 gathered from the lane registers.
module af_tx_lanes
  import af_pkg::*;
#(
    parameter type dp_cfg_t = af_pkg::af_dp_cfg_t,
    parameter type fire_t   = af_pkg::af_fire_t,
    parameter type txblk_t  = af_pkg::af_txblk_t
) (
    input  logic                               clk,
    // assertions are disabled by the synchronized reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  dp_cfg_t                            cfg,
    input  logic    [STAMP_W-1:0]              stamp,
    input  fire_t                              fire,
    input  logic                               fast_start,
    input  logic                               fast_data_next,
    input  logic                               fast_full_rate,
    input  logic                               frame_open,
    input  txblk_t                             blk           [SLOTS],
    output logic    [ TAKE_W-1:0]              blk_take,
    input  logic    [  LANES-1:0]              tx_ready,
    output logic    [  LANES-1:0][BLOCK_W-1:0] tx_block,
    output logic    [  LANES-1:0]              tx_valid,
    output logic                               lat_valid,
    output logic    [STAMP_W-1:0]              lat_cycles
);

  localparam int unsigned SYNC_W = 2;
  localparam logic [TAKE_W-1:0] TAKE_TWO = TAKE_W'(2);
  localparam int unsigned SCRAMBLER_W = 58;
  localparam int unsigned SCRAMBLER_TAP = 39;
  localparam int unsigned BIP_W = 8;
  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned WRITES = SLOTS + 1;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned START_LEAD = 2;
  localparam int unsigned INTERVAL_W = 16;

  // Self-synchronous scrambler over the serial payload, block bit 2 first. The state holds the
  // last 58 scrambled bits, newest in bit 0.
  function automatic logic [SCRAMBLER_W+PAYLOAD_W-1:0] scramble(
      input logic [SCRAMBLER_W-1:0] state, input logic [PAYLOAD_W-1:0] payload);
    logic [SCRAMBLER_W-1:0] next;
    logic [  PAYLOAD_W-1:0] out;
    next = state;
    for (int unsigned index = 0; index < PAYLOAD_W; index++) begin
      out[index] = payload[index] ^ next[SCRAMBLER_TAP-1] ^ next[SCRAMBLER_W-1];
      next = {next[SCRAMBLER_W-2:0], out[index]};
    end
    return {next, out};
  endfunction

  // BIP3 share of one block. Bit i covers block bits 2 + i, 10 + i and so on, and the sync header
  // bits fold into bits 3 and 4.
  function automatic logic [BIP_W-1:0] bip_fold(input logic [BLOCK_W-1:0] block);
    logic [BIP_W-1:0] bip;
    bip = '0;
    for (int unsigned index = 0; index < PAYLOAD_W; index++) begin
      bip[index%BIP_W] = bip[index%BIP_W] ^ block[SYNC_W+index];
    end
    bip[3] = bip[3] ^ block[0];
    bip[4] = bip[4] ^ block[1];
    return bip;
  endfunction

  // Marker of one PCS lane: BIP3 at payload byte pos, BIP7 at pos + 4, the marker bytes and their
  // inverses in the other bytes in order.
  function automatic logic [BLOCK_W-1:0] marker_block(
      input logic [23:0] marker, input logic [BIP_W-1:0] bip, input logic [1:0] pos);
    logic [7:0][7:0] payload;
    payload = '0;
    for (int unsigned index = 0; index < 4; index++) begin
      if (index == 32'(pos)) begin
        payload[index]   = bip;
        payload[index+4] = ~bip;
      end else begin
        payload[index]   = marker_byte(marker, 2'(index), pos);
        payload[index+4] = ~marker_byte(marker, 2'(index), pos);
      end
    end
    return {payload, SYNC_CTRL};
  endfunction

  logic unused_inputs;

  assign unused_inputs = ^{blk[0].qidx, blk[0].fcs_mask, blk[0].commit, blk[0].term,
                           blk[1].qidx, blk[1].fcs_mask, blk[1].commit, blk[1].term};

  // Mode held by the output stage. MODE can be written as soon as ENABLE is low, while a frame is
  // still being built or sent, so we take a new mode only with no frame open in the framer, none
  // under way here, nothing waiting in the stream or the FIFO and no fast start in this cycle.
  af_mode_e mode_q;
  logic mode_quiet;
  logic in_frame_q;
  logic fifo_empty;
  logic fast_pending_q;
  logic enter_wide;

  assign mode_quiet = !frame_open && !in_frame_q && !blk[0].valid && fifo_empty && !fast_pending_q
      && !fast_start;
  assign enter_wide = mode_quiet && (cfg.mode == MODE_40G) && (mode_q != MODE_40G);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= MODE_10G;
    end else if (mode_quiet) begin
      mode_q <= cfg.mode;
    end
  end

  // next lane 0 block in the single-lane modes, from registers and the commit point only
  logic single_lane;
  logic request;
  logic [STAMP_W-1:0] fast_stamp_q;
  logic start_wanted;
  logic head_wanted;
  logic send_start;
  logic single_take;
  logic [STAMP_W-1:0] start_stamp;
  logic [BLOCK_W-1:0] pick;
  logic [SCRAMBLER_W-1:0] scrambler_q;
  logic [SCRAMBLER_W-1:0] scrambler_next;
  logic [PAYLOAD_W-1:0] scrambled;
  logic lat_wanted;
  logic [STAMP_W-1:0] lat_next;

  assign single_lane  = (mode_q != MODE_40G);
  assign start_wanted = fast_start || fast_pending_q;
  assign head_wanted  = !start_wanted && blk[0].valid;
  assign start_stamp  = fast_start ? fire.stamp : fast_stamp_q;

  always_comb begin
    if (start_wanted) begin
      pick = BLOCK_START;
    end else if (head_wanted) begin
      pick = blk[0].block;
    end else begin
      pick = BLOCK_IDLE;
    end
  end

  assign {scrambler_next, scrambled} = scramble(scrambler_q, pick[BLOCK_W-1:SYNC_W]);

  assign lat_wanted = start_wanted || (head_wanted && blk[0].start && blk[0].order);
  assign lat_next = stamp + 1'b1 - (start_wanted ? start_stamp : blk[0].stamp);

  // request, used only as a load enable
  assign request = single_lane && tx_ready[0];
  assign send_start = request && start_wanted;
  assign single_take = request && head_wanted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fast_pending_q <= 1'b0;
      fast_stamp_q   <= '0;
    end else begin
      if (send_start) begin
        fast_pending_q <= 1'b0;
      end else if (fast_start && single_lane) begin
        fast_pending_q <= 1'b1;
      end
      if (fast_start) begin
        fast_stamp_q <= fire.stamp;
      end
    end
  end

  // 40GBASE-R block FIFO entry
  typedef struct packed {
    logic [BLOCK_W-1:0] block;
    logic order;
    logic start;
    logic last;
    logic [STAMP_W-1:0] stamp;
  } entry_t;

  // FIFO writes: the taken stream blocks, then a fast-path start block
  entry_t fifo_mem[FIFO_DEPTH];
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] read_q;
  logic [COUNT_W-1:0] fifo_count;
  logic [PTR_W-1:0] head_ptr;
  logic [TAKE_W-1:0] wide_take;
  logic [TAKE_W-1:0] valid_count;
  logic wide_fast;
  logic wide_fast_write;
  logic start_inject;
  entry_t [SLOTS-1:0] stream_entry;
  entry_t start_entry;
  logic [COUNT_W-1:0] write_count;
  logic [FIFO_DEPTH-1:0] stream_hit;
  logic [FIFO_DEPTH-1:0] start_slot;
  logic [FIFO_DEPTH-1:0][SLOT_W-1:0] stream_pick;
  logic [COUNT_W-1:0] read_count;
  logic round;

  // A round's read is taken off the pointer and the count in the cycle after the round, which
  // never holds a request in 40GBASE-R. This keeps the round selection off the pointer registers.
  // Until then count_q still counts the entries just read, and fifo_count is the true fill.
  assign fifo_count  = count_q - read_q;
  assign head_ptr    = rd_ptr_q + PTR_W'(read_q);
  assign fifo_empty  = (count_q == read_q);
  assign valid_count = blk[1].valid ? TAKE_TWO : TAKE_W'(blk[0].valid);

  // A stream block is taken only with room for two more and a start block, so the start block of a
  // fast-path order always finds a free entry.
  always_comb begin
    if (single_lane) begin
      wide_take = '0;
    end else if (fifo_count <= COUNT_W'(FIFO_DEPTH - WRITES)) begin
      wide_take = valid_count;
    end else if (fifo_count <= COUNT_W'(FIFO_DEPTH - WRITES + 1)) begin
      wide_take = TAKE_W'(blk[0].valid);
    end else begin
      wide_take = '0;
    end
  end

  assign wide_fast = !single_lane && fast_start;
  assign wide_fast_write = wide_fast && !start_inject;
  assign blk_take = single_lane ? TAKE_W'(single_take) : wide_take;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      stream_entry[slot].block = blk[slot].block;
      stream_entry[slot].order = blk[slot].order;
      stream_entry[slot].start = blk[slot].start;
      stream_entry[slot].last  = blk[slot].last;
      stream_entry[slot].stamp = blk[slot].stamp;
    end
  end

  assign start_entry.block = BLOCK_START;
  assign start_entry.order = 1'b1;
  assign start_entry.start = 1'b1;
  assign start_entry.last = 1'b0;
  assign start_entry.stamp = fire.stamp;

  assign write_count = COUNT_W'(wide_take) + COUNT_W'(wide_fast_write);

  // Write slot of every entry. fast_start settles late, so it only gates the start slot at the
  // last step into the FIFO and the head registers.
  always_comb begin
    for (int unsigned index = 0; index < FIFO_DEPTH; index++) begin
      logic [PTR_W-1:0] offset;
      offset = PTR_W'(index) - wr_ptr_q;
      stream_hit[index] = (offset < PTR_W'(wide_take));
      start_slot[index] = (offset == PTR_W'(wide_take));
      stream_pick[index] = offset[SLOT_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < FIFO_DEPTH; index++) begin
      if (wide_fast_write && start_slot[index]) begin
        fifo_mem[index] <= start_entry;
      end else if (stream_hit[index]) begin
        fifo_mem[index] <= stream_entry[stream_pick[index]];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      read_q   <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + PTR_W'(write_count);
      rd_ptr_q <= head_ptr;
      count_q  <= fifo_count + write_count;
      read_q   <= read_count;
    end
  end

  // Head registers. The first four entries are kept in flops next to the FIFO, loaded with the
  // entries as they will stand in the next cycle, so the round starts from flops rather than from
  // the storage mux.
  entry_t [LANES-1:0] head_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else begin
      for (int unsigned index = 0; index < LANES; index++) begin
        logic [PTR_W-1:0] entry_ptr;
        entry_ptr = head_ptr + PTR_W'(index);
        if (wide_fast_write && start_slot[entry_ptr]) begin
          head_q[index] <= start_entry;
        end else if (stream_hit[entry_ptr]) begin
          head_q[index] <= stream_entry[stream_pick[entry_ptr]];
        end else begin
          head_q[index] <= fifo_mem[entry_ptr];
        end
      end
    end
  end

  // Lead of a fast start. The framer puts the first two data blocks of a fast-path frame into the
  // stream in the cycle after the fast start, and we take both when the FIFO has room for them. In
  // that cycle's round they stand in for the lead in two cases, so the start block goes out a round
  // earlier. Either the framer writes the frame at two blocks per cycle to its end, or the next
  // round is a marker round, which gives the framer the two cycles the lead stands for.
  logic fast_taken;
  logic fast_taken_q;
  logic early_q;
  logic marker_next_q;
  logic lead_relaxed;

  assign fast_taken = wide_fast_write && fast_data_next
      && (fifo_count < COUNT_W'(FIFO_DEPTH - WRITES));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fast_taken_q <= 1'b0;
      early_q <= 1'b0;
    end else begin
      fast_taken_q <= fast_taken;
      early_q <= fast_taken && fast_full_rate;
    end
  end

  assign lead_relaxed = early_q || (fast_taken_q && marker_next_q);

  // Next round from the FIFO head, position 0 first. Inside a frame every position takes the next
  // entry. Between frames a stream idle is sent as it is, and a start block in position k goes out
  // only with 5 - k blocks of its frame behind it, or 3 - k with the relaxed lead above. That fills
  // the round and leaves two blocks of lead, which the framer's single-block cycles near a frame's
  // end can eat while rounds come two cycles apart.
  //
  // Every position has one flag per state it can be reached in (between frames or in a frame, with
  // 0 to LANES entries used), and each step is a level of AND-OR gates. This keeps the entry count
  // out of an adder chain through the four positions.
  localparam int unsigned USED_STATES = LANES + 1;

  logic [FIFO_DEPTH-1:0] count_above;
  logic [LANES:0][USED_STATES-1:0] between_at;
  logic [LANES:0][USED_STATES-1:0] frame_at;
  logic [LANES-1:0][USED_STATES-1:0] take_at;
  logic [LANES-1:0][USED_STATES-1:0] start_at;
  logic [LANES-1:0] error_at;
  logic round_in_frame;
  logic round_underrun;
  logic round_start;
  logic round_start_in_frame;
  logic round_lat;
  logic [STAMP_W-1:0] round_latency;
  logic [COUNT_W-1:0] round_used;

  always_comb begin
    for (int unsigned index = 0; index < FIFO_DEPTH; index++) begin
      count_above[index] = (count_q > COUNT_W'(index));
    end
  end

  always_comb begin
    between_at = '0;
    frame_at = '0;
    take_at = '0;
    start_at = '0;
    error_at = '0;
    round_start_in_frame = 1'b0;
    between_at[0][0] = !in_frame_q;
    frame_at[0][0] = in_frame_q;
    for (int unsigned pos = 0; pos < LANES; pos++) begin
      for (int unsigned used = 0; used <= pos; used++) begin
        logic lead;
        logic frame_take;
        logic idle_take;
        logic start_take;
        lead = count_above[used+START_LEAD+LANES-1-pos]
            || (lead_relaxed && count_above[used+LANES-1-pos]);
        frame_take = frame_at[pos][used] && count_above[used];
        idle_take = between_at[pos][used] && count_above[used] && !head_q[used].start;
        start_take = between_at[pos][used] && head_q[used].start && lead;
        take_at[pos][used] = frame_take || idle_take || start_take;
        start_at[pos][used] = start_take;
        error_at[pos] = error_at[pos] || (frame_at[pos][used] && !count_above[used]);
        round_start_in_frame = round_start_in_frame || (frame_take && head_q[used].start);

        between_at[pos+1][used+1] = between_at[pos+1][used+1] || idle_take
            || (frame_take && head_q[used].last);
        frame_at[pos+1][used+1] = frame_at[pos+1][used+1] || start_take
            || (frame_take && !head_q[used].last);
        between_at[pos+1][used] = between_at[pos+1][used]
            || (between_at[pos][used] && !idle_take && !start_take);
        frame_at[pos+1][used] = frame_at[pos+1][used]
            || (frame_at[pos][used] && !count_above[used]);
      end
    end
  end

  always_comb begin
    round_used = '0;
    for (int unsigned used = 0; used < USED_STATES; used++) begin
      if (between_at[LANES][used] || frame_at[LANES][used]) begin
        round_used = round_used | COUNT_W'(used);
      end
    end
  end

  assign round_in_frame = |frame_at[LANES];
  assign round_underrun = |error_at;
  assign round_start = |start_at;

  logic [LANES-1:0][BLOCK_W-1:0] round_block;
  logic [LANES-1:0][PAYLOAD_W-1:0] round_scrambled;
  logic [SCRAMBLER_W-1:0] round_scrambler_next;

  always_comb begin
    logic [SCRAMBLER_W-1:0] state;
    logic [BLOCK_W-1:0] chosen;
    state = scrambler_q;
    for (int unsigned pos = 0; pos < LANES; pos++) begin
      chosen = '0;
      for (int unsigned used = 0; used < LANES; used++) begin
        chosen = chosen | ({BLOCK_W{take_at[pos][used]}} & head_q[used].block);
      end
      if ((pos == LANES - 1) && start_inject) begin
        round_block[pos] = BLOCK_START;
      end else if (take_at[pos] == '0) begin
        round_block[pos] = error_at[pos] ? BLOCK_ERROR : BLOCK_IDLE;
      end else begin
        round_block[pos] = chosen;
      end
      {state, round_scrambled[pos]} = scramble(state, round_block[pos][BLOCK_W-1:SYNC_W]);
    end
    round_scrambler_next = state;
  end

  // Marker rounds. The first round in 40GBASE-R is a marker round, then one every AM_INTERVAL + 1.
  // The interval compare is registered to keep it off the round path. Rounds are two cycles apart,
  // so the flag has caught up with the round count by the next round.
  logic wide_round;
  logic marker_round;
  logic marker_first_q;
  logic marker_due_q;
  logic [INTERVAL_W-1:0] rounds_q;
  logic round_out_q;
  logic marker_out_q;
  logic [LANES-1:0][BIP_W-1:0] bip_q;

  assign wide_round = !single_lane && tx_ready[0];
  assign marker_round = marker_first_q || marker_due_q;
  assign round = wide_round && !marker_round;
  assign read_count = round ? round_used : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_due_q  <= 1'b0;
      marker_next_q <= 1'b0;
    end else begin
      marker_due_q  <= (rounds_q >= cfg.am.interval);
      marker_next_q <= ((INTERVAL_W + 1)'(rounds_q) + 1'b1 >= (INTERVAL_W + 1)'(cfg.am.interval));
    end
  end

  // When the round after this one is a marker round, the next data round is four cycles away at
  // least, as it would be after a start block sent two cycles later with its lead. So a fast start
  // in such a round goes out at once, in the last position of a round that is otherwise idle, and
  // is never written into the FIFO. Its first two data blocks reach the FIFO in the next cycle.
  assign start_inject = round && marker_next_q && wide_fast && fast_data_next && !count_above[0]
      && !in_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_first_q <= 1'b0;
      rounds_q <= '0;
    end else if (enter_wide) begin
      marker_first_q <= 1'b1;
      rounds_q <= '0;
    end else if (wide_round) begin
      marker_first_q <= 1'b0;
      rounds_q <= marker_round ? '0 : rounds_q + 1'b1;
    end
  end

  // BIP3 per lane, gathered from the lane registers one cycle after each round. Rounds are two
  // cycles apart at least, so a marker round always sees the round before it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_out_q <= 1'b0;
      marker_out_q <= 1'b0;
      bip_q <= '0;
    end else begin
      round_out_q  <= wide_round;
      marker_out_q <= wide_round && marker_round;
      if (enter_wide) begin
        bip_q <= '0;
      end else if (round_out_q) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          bip_q[lane] <= (marker_out_q ? '0 : bip_q[lane]) ^ bip_fold(tx_block[lane]);
        end
      end
    end
  end

  // scrambler state, carried across marker rounds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrambler_q <= SCRAMBLER_SEED;
    end else if (request) begin
      scrambler_q <= scrambler_next;
    end else if (round) begin
      scrambler_q <= round_scrambler_next;
    end
  end

  // lane registers, the error block in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        tx_block[lane] <= BLOCK_ERROR;
      end
    end else begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (wide_round && marker_round) begin
          tx_block[lane] <= marker_block(cfg.am.marker[lane], bip_q[lane], cfg.am.bip_pos[1:0]);
        end else if (round) begin
          tx_block[lane] <= {round_scrambled[lane], round_block[lane][SYNC_W-1:0]};
        end else if (tx_ready[lane]) begin
          tx_block[lane] <= BLOCK_IDLE;
        end
      end
      if (request) begin
        tx_block[0] <= {scrambled, pick[SYNC_W-1:0]};
      end
    end
  end

  // tx_valid answers every request, reset or not, so this flop alone has no reset.
  always_ff @(posedge clk) begin
    tx_valid <= tx_ready;
  end

  // Latency, in the cycle the start block is at tx_block. Each head entry gets its own difference
  // so the subtraction stays off the round selection. A round can hold two starts only around a
  // frame shorter than the round, and then the later start is reported.
  logic lat_load;
  logic [STAMP_W-1:0] inject_latency;
  logic [LANES-1:0][STAMP_W-1:0] head_latency;
  logic [LANES-1:0] start_used;

  always_comb begin
    for (int unsigned index = 0; index < LANES; index++) begin
      head_latency[index] = stamp + 1'b1 - head_q[index].stamp;
    end
  end

  always_comb begin
    start_used = '0;
    for (int unsigned pos = 0; pos < LANES; pos++) begin
      start_used = start_used | start_at[pos][LANES-1:0];
    end
    round_lat = 1'b0;
    round_latency = '0;
    for (int unsigned used = 0; used < LANES; used++) begin
      if (start_used[used]) begin
        round_lat = head_q[used].order;
        round_latency = head_latency[used];
      end
    end
  end

  // A start sent at once belongs to the order in the fire register.
  assign inject_latency = stamp + 1'b1 - fire.stamp;
  assign lat_load = (request && lat_wanted) || start_inject || (round && round_start && round_lat);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lat_valid  <= 1'b0;
      lat_cycles <= '0;
    end else begin
      lat_valid <= lat_load;
      if (request && lat_wanted) begin
        lat_cycles <= lat_next;
      end else if (round && round_start && round_lat) begin
        lat_cycles <= round_latency;
      end else if (start_inject) begin
        lat_cycles <= inject_latency;
      end
    end
  end

  // frame under way at the output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
    end else if (round) begin
      in_frame_q <= round_in_frame || start_inject;
    end else if (send_start || (single_take && blk[0].start)) begin
      in_frame_q <= 1'b1;
    end else if (single_take && blk[0].last) begin
      in_frame_q <= 1'b0;
    end
  end

  // checks
  logic [INTERVAL_W:0] chk_rounds_q;
  logic [INTERVAL_W:0] chk_interval_q;
  logic chk_marker_seen_q;
  logic [LANES-1:0] chk_head_match;
  logic [2*USED_STATES-1:0] chk_round_state;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_rounds_q <= '0;
      chk_marker_seen_q <= 1'b0;
    end else if (single_lane) begin
      chk_rounds_q <= '0;
      chk_marker_seen_q <= 1'b0;
    end else if (wide_round) begin
      chk_rounds_q <= marker_round ? '0 : chk_rounds_q + 1'b1;
      chk_marker_seen_q <= chk_marker_seen_q || marker_round;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_interval_q <= '0;
    end else begin
      chk_interval_q <= {1'b0, cfg.am.interval};
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < LANES; index++) begin
      logic [PTR_W-1:0] entry_ptr;
      entry_ptr = rd_ptr_q + PTR_W'(index);
      chk_head_match[index] = (count_q <= COUNT_W'(index))
          || (head_q[index] == fifo_mem[entry_ptr]);
    end
  end

  assign chk_round_state = {between_at[LANES], frame_at[LANES]};

  a_head_registers :
  assert property (@(posedge clk) disable iff (!rst_n) chk_head_match == '1)
  else $error("af_tx_lanes: head registers differ from the FIFO entries");

  a_read_before_round :
  assert property (@(posedge clk) disable iff (!rst_n) wide_round |-> (read_q == '0))
  else $error("af_tx_lanes: round while the previous read is still pending");

  a_one_state :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(chk_round_state))
  else $error("af_tx_lanes: round selection in more than one state");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    single_lane && tx_ready[0] && in_frame_q |-> blk[0].valid)
  else $error("af_tx_lanes: block stream ran dry inside a frame");

  a_no_round_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) round |-> !round_underrun)
  else $error("af_tx_lanes: block FIFO ran dry inside a frame at a round");

  a_start_between_frames :
  assert property (@(posedge clk) disable iff (!rst_n)
    (send_start || (single_take && blk[0].start)) |-> !in_frame_q)
  else $error("af_tx_lanes: start block inside a frame");

  a_round_start_between_frames :
  assert property (@(posedge clk) disable iff (!rst_n) round |-> !round_start_in_frame)
  else $error("af_tx_lanes: start block inside a frame at a round");

  a_idle_between_frames :
  assert property (@(posedge clk) disable iff (!rst_n)
    single_take && !in_frame_q && !blk[0].start |-> (blk[0].block == BLOCK_IDLE))
  else $error("af_tx_lanes: frame block outside a frame");

  a_round_idle_between_frames :
  assert property (@(posedge clk) disable iff (!rst_n)
    !in_frame_q && (read_q == '0) && (count_q != '0) && !head_q[0].start
    |-> (head_q[0].block == BLOCK_IDLE))
  else $error("af_tx_lanes: frame block outside a frame at the FIFO head");

  a_mode_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(mode_q) |-> $past(mode_quiet))
  else $error("af_tx_lanes: mode changed with a frame open or blocks waiting");

  a_inject_alone :
  assert property (@(posedge clk) disable iff (!rst_n) start_inject |-> !round_start
                                                         && (round_used == '0))
  else $error("af_tx_lanes: start block sent at once in a round that takes FIFO entries");

  a_early_take :
  assert property (@(posedge clk) disable iff (!rst_n) fast_taken_q |-> (wide_take == TAKE_TWO))
  else $error("af_tx_lanes: first two data blocks of a fast start not taken after it");

  a_inject_take :
  assert property (@(posedge clk) disable iff (!rst_n) start_inject |=> (wide_take == TAKE_TWO))
  else $error("af_tx_lanes: first two data blocks of a start sent at once not taken after it");

  a_fast_once :
  assert property (@(posedge clk) disable iff (!rst_n) fast_start |-> !fast_pending_q)
  else $error("af_tx_lanes: fast start while one is pending");

  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((blk_take == '0) || blk[0].valid) && ((blk_take != TAKE_TWO) || blk[1].valid))
  else $error("af_tx_lanes: block taken without valid");

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n) blk[1].valid |-> blk[0].valid)
  else $error("af_tx_lanes: slot 1 valid without slot 0");

  a_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_count + write_count <= COUNT_W'(FIFO_DEPTH) + read_count)
  else $error("af_tx_lanes: block FIFO overflow");

  a_fifo_single_lane :
  assert property (@(posedge clk) disable iff (!rst_n) single_lane |-> fifo_empty)
  else $error("af_tx_lanes: block FIFO holds blocks in a single-lane mode");

  a_round_together :
  assert property (@(posedge clk) disable iff (!rst_n)
    !single_lane |-> (tx_ready == '0) || (tx_ready == '1))
  else $error("af_tx_lanes: 40GBASE-R lanes requested apart");

  // 25GBASE-R requests come nearly every cycle, and only the rounds rely on the spacing.
  a_round_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) wide_round |=> !tx_ready[0])
  else $error("af_tx_lanes: 40GBASE-R rounds in adjacent cycles");

  // AM_INTERVAL can be written at any round while the datapath is disabled. A round follows the
  // value of the cycle before it, because the marker compare is registered. So a marker comes once
  // the rounds since the last one reach the new value, or at the first round after the write if
  // they already have, and with a steady value the spacing is exactly the interval.
  a_marker_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    wide_round && marker_round && chk_marker_seen_q |-> (chk_rounds_q >= chk_interval_q))
  else $error("af_tx_lanes: marker after %0d rounds", $sampled(chk_rounds_q));

  a_marker_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    wide_round && chk_marker_seen_q && (chk_rounds_q >= chk_interval_q) |-> marker_round)
  else $error("af_tx_lanes: no marker after %0d rounds", $sampled(chk_rounds_q));

  a_first_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
    wide_round && !chk_marker_seen_q |-> marker_round)
  else $error("af_tx_lanes: first round in 40GBASE-R is not a marker round");

endmodule
