// TX commit point and output stage testbench: a framer model and a verdict model in front, and the
// lanes descrambled and checked behind
module tb_tx_out;
  import af_pkg::*;

  localparam int unsigned SYNC_W = 2;
  localparam int unsigned MAX_PENDING_CYCLES = 4000;

  typedef enum int {
    V_PASS,
    V_PENDING,
    V_FAIL,
    V_PASS_AT_COMMIT,
    V_PASS_LATE,
    V_KINDS
  } verdict_e;

  typedef enum int {
    F_FAST,
    F_QUEUED,
    F_HOST
  } frame_kind_e;

  typedef enum int {
    SPACE_TWO,
    SPACE_THREE,
    SPACE_RANDOM
  } spacing_e;

  // where in a frame's take the mode is written
  typedef enum int {
    AT_FIRST,
    AT_MIDDLE,
    AT_BEFORE_TERM,
    AT_TERM,
    POINTS
  } change_point_e;

  // block expected at the output, idles left out
  typedef struct {
    logic [BLOCK_W-1:0] block;
    bit start;
    bit last;
    bit order;
    logic [STAMP_W-1:0] stamp;
    int unsigned idles;
  } expect_t;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  logic [STAMP_W-1:0] stamp;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  assign stamp = STAMP_W'(cycle);

  // units under test
  af_dp_cfg_t cfg;
  af_fire_t fire;
  logic fast_start;
  logic fast_data_next;
  logic fast_full_rate;
  logic frame_open;
  af_txblk_t src_blk[SLOTS];
  logic [TAKE_W-1:0] src_take;
  af_txblk_t commit_blk[SLOTS];
  logic [TAKE_W-1:0] commit_take;
  logic [QUEUE_DEPTH-1:0][1:0] qstate;
  logic order_done;
  logic [QIDX_W-1:0] order_done_idx;
  af_events_t events;
  logic [LANES-1:0] tx_ready;
  logic [LANES-1:0][BLOCK_W-1:0] tx_block;
  logic [LANES-1:0] tx_valid;
  logic lat_valid;
  logic [STAMP_W-1:0] lat_cycles;

  af_tx_commit u_tx_commit (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_blk        (src_blk),
      .in_take       (src_take),
      .out_blk       (commit_blk),
      .out_take      (commit_take),
      .qstate        (qstate),
      .order_done    (order_done),
      .order_done_idx(order_done_idx),
      .events        (events)
  );

  af_tx_lanes u_tx_lanes (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .stamp         (stamp),
      .fire          (fire),
      .fast_start    (fast_start),
      .fast_data_next(fast_data_next),
      .fast_full_rate(fast_full_rate),
      .frame_open    (frame_open),
      .blk           (commit_blk),
      .blk_take      (commit_take),
      .tx_ready      (tx_ready),
      .tx_block      (tx_block),
      .tx_valid      (tx_valid),
      .lat_valid     (lat_valid),
      .lat_cycles    (lat_cycles)
  );

  int errors = 0;

  function automatic void fail(input string message);
    errors++;
    $error("tb_tx_out: cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $fatal(1, "tb_tx_out: FAIL, too many errors");
    end
  endfunction

  // block helpers
  function automatic logic [BLOCK_W-1:0] data_block(input logic [7:0][7:0] bytes);
    return {bytes, SYNC_DATA};
  endfunction

  function automatic logic [7:0] term_type(input int unsigned count);
    logic [7:0] types[8] = '{BT_T0, BT_T1, BT_T2, BT_T3, BT_T4, BT_T5, BT_T6, BT_T7};
    return types[count];
  endfunction

  // idles that follow a terminate before the next start
  function automatic int unsigned idles_after(input logic [BLOCK_W-1:0] block);
    return (block[SYNC_W+:8] inside {BT_T5, BT_T6, BT_T7}) ? 2 : 1;
  endfunction

  function automatic logic [BLOCK_W-1:0] flip_bytes(input logic [BLOCK_W-1:0] block,
                                                    input logic [7:0] mask);
    logic [BLOCK_W-1:0] result;
    result = block;
    for (int unsigned index = 0; index < 8; index++) begin
      if (mask[index]) begin
        result[SYNC_W+8*index+:8] = ~block[SYNC_W+8*index+:8];
      end
    end
    return result;
  endfunction

  // Clause 82 BIP3 of one block, written per BIP bit: bit i gathers block bits 2 + i + 8n, and
  // bits 3 and 4 also take the two sync header bits.
  function automatic logic [7:0] clause82_bip(input logic [BLOCK_W-1:0] block);
    logic [7:0] bip;
    for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
      bip[bit_index] = 1'b0;
      for (int unsigned position = 2 + bit_index; position < BLOCK_W; position += 8) begin
        bip[bit_index] ^= block[position];
      end
    end
    bip[3] ^= block[0];
    bip[4] ^= block[1];
    return bip;
  endfunction

  function automatic logic [BLOCK_W-1:0] expected_marker(input int unsigned lane,
                                                         input logic [7:0] bip);
    logic [7:0] bytes[8];
    logic [7:0] marker[3];
    logic [BLOCK_W-1:0] block;
    int unsigned pos;
    int unsigned next;
    pos = cfg.am.bip_pos[1:0];
    for (int unsigned index = 0; index < 3; index++) begin
      marker[index] = cfg.am.marker[lane][8*index+:8];
    end
    next = 0;
    for (int unsigned index = 0; index < 4; index++) begin
      if (index == pos) begin
        bytes[index]   = bip;
        bytes[index+4] = ~bip;
      end else begin
        bytes[index]   = marker[next];
        bytes[index+4] = ~marker[next];
        next++;
      end
    end
    block[1:0] = SYNC_CTRL;
    for (int unsigned index = 0; index < 8; index++) begin
      block[SYNC_W+8*index+:8] = bytes[index];
    end
    return block;
  endfunction

  // descrambler, state of the last 58 received bits with the newest in bit 0
  logic [57:0] descrambler;

  function automatic logic [BLOCK_W-1:0] descramble(input logic [BLOCK_W-1:0] block);
    logic [BLOCK_W-1:0] plain;
    plain[1:0] = block[1:0];
    for (int unsigned index = 0; index < PAYLOAD_W; index++) begin
      logic received;
      received = block[SYNC_W+index];
      plain[SYNC_W+index] = received ^ descrambler[38] ^ descrambler[57];
      descrambler = {descrambler[56:0], received};
    end
    return plain;
  endfunction

  // settings
  string test_name;
  int unsigned frames_wanted;
  bit directed;
  spacing_e spacing;
  int unsigned directed_index;
  bit mode_test;
  bit interval_test;
  af_mode_e request_mode;

  // framer model: the stream of blocks the framer would deliver, two slots at most per cycle
  af_txblk_t stream_q[$];
  af_txblk_t head_q[SLOTS];
  af_txblk_t fast_frame_q[$];
  int unsigned fast_delay_q;
  bit fast_waiting_q;
  bit fast_start_q;
  bit generate_on;
  bit one_slot_q;
  int unsigned gap_q;
  int unsigned frames_started;
  int unsigned next_qidx;
  int unsigned stream_frame_blocks;
  frame_kind_e next_kind = F_FAST;

  // mode test: one frame of set kind, length and verdict, and the count of its blocks taken
  bit forced_frame;
  int unsigned forced_length;
  verdict_e forced_verdict;
  int unsigned victim_index;
  int unsigned victim_taken_q;
  int unsigned taken_now;

  // verdict model per queue entry
  verdict_e entry_verdict[QUEUE_DEPTH];
  af_vstate_e entry_state_q[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] commit_hit;
  logic [SLOTS-1:0] slot_taken;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      src_blk[slot] = head_q[slot];
    end
    slot_taken[0] = src_blk[0].valid && (src_take != '0);
    slot_taken[1] = src_blk[1].valid && (src_take == 2'd2);
    commit_hit = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (slot_taken[slot] && src_blk[slot].order && src_blk[slot].commit) begin
        commit_hit[src_blk[slot].qidx] = 1'b1;
      end
    end
    // a pass broadcast in the very cycle the commit block is taken
    for (int unsigned entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (commit_hit[entry] && (entry_verdict[entry] == V_PASS_AT_COMMIT)) begin
        qstate[entry] = 2'(VS_PASS);
      end else begin
        qstate[entry] = 2'(entry_state_q[entry]);
      end
    end
    fast_start = fast_start_q;
    // a fast frame in the stream from the next cycle on comes two blocks per cycle to its end
    fast_data_next = (fast_delay_q == 0);
    fast_full_rate = (fast_delay_q == 0);
    frame_open = fast_start_q || fast_waiting_q || (stream_frame_blocks != 0);
  end

  // frame blocks taken in this cycle, a fast-path start block included
  always_comb begin
    taken_now = fast_start_q ? 1 : 0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (slot_taken[slot] && (src_blk[slot].block != BLOCK_IDLE)) begin
        taken_now++;
      end
    end
  end

  // one frame's stream blocks, L bytes before the FCS
  function automatic void build_frame(
      input frame_kind_e kind, input int unsigned length, input int unsigned qidx,
      input logic [STAMP_W-1:0] start_stamp, ref af_txblk_t blocks[$]);
    af_txblk_t blk;
    int unsigned total;
    int unsigned data_blocks;
    int unsigned tail;
    bit order;
    logic [7:0][7:0] bytes;
    order = (kind != F_HOST);
    total = length + 4;
    data_blocks = total / 8;
    tail = total % 8;
    blocks.delete();
    blk = '0;
    blk.valid = 1'b1;
    blk.order = order;
    blk.qidx = QIDX_W'(qidx);
    blk.stamp = start_stamp;
    if (kind != F_FAST) begin
      blk.block = BLOCK_START;
      blk.start = 1'b1;
      blocks.push_back(blk);
      blk.start = 1'b0;
    end
    for (int unsigned index = 0; index < data_blocks; index++) begin
      blk.fcs_mask = '0;
      blk.commit   = 1'b0;
      for (int unsigned lane = 0; lane < 8; lane++) begin
        bytes[lane] = 8'($urandom);
        if (order && (8 * index + lane >= length)) begin
          blk.fcs_mask[lane] = 1'b1;
        end
      end
      blk.commit = order && (length >= 8 * index) && (length < 8 * index + 8);
      blk.block  = data_block(bytes);
      blocks.push_back(blk);
    end
    bytes = '0;
    bytes[0] = term_type(tail);
    blk.fcs_mask = '0;
    for (int unsigned lane = 0; lane < tail; lane++) begin
      bytes[lane+1] = 8'($urandom);
      if (order && (8 * data_blocks + lane >= length)) begin
        blk.fcs_mask[lane+1] = 1'b1;
      end
    end
    blk.commit = order && (length >= 8 * data_blocks);
    blk.block  = {bytes, SYNC_CTRL};
    blk.term   = 1'b1;
    blk.last   = 1'b1;
    blocks.push_back(blk);
    blk = '0;
    blk.valid = 1'b1;
    blk.block = BLOCK_IDLE;
    repeat ((tail <= 4) ? 1 : 2) blocks.push_back(blk);
  endfunction

  // commit point reference and the expected output stream
  expect_t expect_q[$];
  bit commit_decided;
  bit commit_kill;
  bit expect_kill_q;
  bit expect_good_q;
  int unsigned fcs_rest_slot;
  int unsigned commit_cycle;

  // coverage
  int unsigned cov_commit[SLOTS][V_KINDS];
  int unsigned cov_term_slot[SLOTS];
  int unsigned cov_fcs_whole;
  int unsigned cov_fcs_slots;
  int unsigned cov_fcs_cycles;
  int unsigned cov_commit_term;
  int unsigned cov_start_pos[LANES];
  int unsigned cov_markers;
  int unsigned cov_kills;
  int unsigned cov_goods;
  int unsigned cov_fast;
  int unsigned cov_wide_frames;
  int unsigned cov_spacing[4];

  bit pending_fcs_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_q.delete();
      fast_frame_q.delete();
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        head_q[slot] <= '0;
      end
      fast_delay_q <= 0;
      fast_waiting_q <= 1'b0;
      fast_start_q <= 1'b0;
      one_slot_q <= 1'b0;
      gap_q <= 0;
      fire <= '0;
      stream_frame_blocks <= 0;
      for (int unsigned entry = 0; entry < QUEUE_DEPTH; entry++) begin
        entry_state_q[entry] <= VS_FREE;
      end
      commit_decided = 1'b0;
      commit_kill = 1'b0;
      expect_kill_q <= 1'b0;
      expect_good_q <= 1'b0;
      pending_fcs_q <= 1'b0;
      expect_q.delete();
    end else begin
      int unsigned frame_blocks;
      bit kill_now;
      bit good_now;
      frame_blocks = stream_frame_blocks;
      kill_now = 1'b0;
      good_now = 1'b0;

      // counter events of the order that ended in the previous cycle
      if ((events[CNT_KILL] != expect_kill_q) || (events[CNT_ORDER_GOOD] != expect_good_q)) begin
        fail($sformatf(
             "KILL/ORDER_GOOD events %0b%0b, expected %0b%0b",
             events[CNT_KILL],
             events[CNT_ORDER_GOOD],
             expect_kill_q,
             expect_good_q
             ));
      end

      // commit point, slot 0 first
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (slot_taken[slot]) begin
          af_txblk_t blk;
          logic [BLOCK_W-1:0] want;
          blk  = src_blk[slot];
          want = blk.block;
          if (blk.order) begin
            if (blk.commit) begin
              commit_decided = 1'b1;
              commit_kill = (af_vstate_e'(qstate[blk.qidx]) != VS_PASS);
              cov_commit[slot][entry_verdict[blk.qidx]]++;
              if (blk.term) begin
                cov_commit_term++;
              end
              if (blk.fcs_mask == '0) begin
                fail("commit block without FCS bytes");
              end
              if (($countones(blk.fcs_mask) == 4) || blk.term) begin
                cov_fcs_whole++;
              end else begin
                pending_fcs_q <= 1'b1;
                fcs_rest_slot = slot;
                commit_cycle  = cycle;
              end
            end else if (blk.fcs_mask != '0) begin
              if (!commit_decided) begin
                fail("FCS bytes before the commit block");
              end
              if (commit_cycle == cycle) begin
                cov_fcs_slots++;
              end else begin
                cov_fcs_cycles++;
              end
              pending_fcs_q <= 1'b0;
            end
            if (commit_decided && commit_kill) begin
              want = flip_bytes(want, blk.fcs_mask);
              if (blk.term) begin
                want = BLOCK_ERROR;
              end
            end
            if (blk.term) begin
              cov_term_slot[slot]++;
            end
            if (blk.last) begin
              if (!order_done || (order_done_idx != blk.qidx)) begin
                fail($sformatf("order_done missing for entry %0d", blk.qidx));
              end
              kill_now = commit_decided && commit_kill;
              good_now = !kill_now;
              if (kill_now) begin
                cov_kills++;
              end else begin
                cov_goods++;
              end
              commit_decided = 1'b0;
            end
          end
          if (commit_blk[slot].block !== want) begin
            fail($sformatf(
                 "commit slot %0d: block %h, expected %h", slot, commit_blk[slot].block, want));
          end
          if (blk.start || (blk.block != BLOCK_IDLE) || blk.order) begin
            expect_q.push_back('{want, blk.start, blk.last, blk.order, blk.stamp,
                               blk.last ? idles_after(blk.block) : 0});
          end
          if (blk.block != BLOCK_IDLE) begin
            frame_blocks--;
          end
          void'(stream_q.pop_front());
        end
      end
      if (order_done && !(slot_taken[0] && src_blk[0].last && src_blk[0].order)
          && !(slot_taken[1] && src_blk[1].last && src_blk[1].order)) begin
        fail("order_done without an order end");
      end
      expect_kill_q <= kill_now;
      expect_good_q <= good_now;

      // verdict model
      for (int unsigned entry = 0; entry < QUEUE_DEPTH; entry++) begin
        if (commit_hit[entry] && (entry_verdict[entry] inside {V_PASS_AT_COMMIT, V_PASS_LATE}))
        begin
          entry_state_q[entry] <= VS_PASS;
        end
      end
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (slot_taken[slot] && src_blk[slot].order && src_blk[slot].last) begin
          entry_state_q[src_blk[slot].qidx] <= VS_FREE;
        end
      end

      // fast-path start block, behind every block taken before it
      if (fast_start_q) begin
        expect_q.push_back('{BLOCK_START, 1'b1, 1'b0, 1'b1, fire.stamp, 0});
        cov_fast++;
      end

      // a fast-path frame reaches the stream a few cycles after its start
      fast_start_q <= 1'b0;
      fire <= '0;
      if (fast_waiting_q) begin
        if (fast_delay_q == 0) begin
          while (fast_frame_q.size() != 0) begin
            af_txblk_t blk;
            blk = fast_frame_q.pop_front();
            stream_q.push_back(blk);
            if (blk.block != BLOCK_IDLE) begin
              frame_blocks++;
            end
          end
          fast_waiting_q <= 1'b0;
        end else begin
          fast_delay_q <= fast_delay_q - 1;
        end
      end

      victim_taken_q <= victim_taken_q + taken_now;

      // next frame
      if (gap_q != 0) begin
        gap_q <= gap_q - 1;
      end else if (generate_on && !fast_waiting_q && !fast_start_q && (stream_q.size() < 6)
                   && (frames_started < frames_wanted)
                   && (entry_state_q[next_qidx] == VS_FREE) && !commit_hit[next_qidx]
                   && ((next_kind != F_FAST) || (stream_q.size() == 0))) begin
        // a fast start needs an empty stream, the previous frame's idles included
        frame_kind_e kind;
        int unsigned length;
        verdict_e verdict;
        af_txblk_t blocks[$];
        kind = next_kind;
        if (directed) begin
          length = 60 + (directed_index % 19);
          verdict = verdict_e'((directed_index / 3) % V_KINDS);
          next_kind = frame_kind_e'((directed_index + 1) % 3);
        end else if (forced_frame) begin
          length = forced_length;
          verdict = forced_verdict;
          next_kind = frame_kind_e'($urandom_range(2));
          victim_taken_q <= 0;
        end else begin
          length = ($urandom_range(3) == 0) ? $urandom_range(300, 60) : $urandom_range(90, 60);
          verdict = verdict_e'($urandom_range(V_KINDS - 1));
          next_kind = frame_kind_e'($urandom_range(2));
        end
        build_frame(kind, length, next_qidx, stamp, blocks);
        if (kind != F_HOST) begin
          entry_verdict[next_qidx] = verdict;
          entry_state_q[next_qidx] <= (verdict == V_PASS) ? VS_PASS
              : (verdict == V_FAIL) ? VS_FAIL : VS_PENDING;
          next_qidx = (next_qidx + 1) % QUEUE_DEPTH;
        end
        if (kind == F_FAST) begin
          fast_start_q <= 1'b1;
          fire.valid   <= 1'b1;
          fire.stamp   <= stamp;
          fast_frame_q = blocks;
          fast_waiting_q <= 1'b1;
          // 25GBASE-R requests can come in adjacent cycles, so the data follow the start at once
          if (mode_test && !wide && (request_mode == MODE_25G)) begin
            fast_delay_q <= 0;
          end else begin
            fast_delay_q <= wide ? $urandom_range(2) : $urandom_range(1);
          end
        end else begin
          foreach (blocks[index]) begin
            stream_q.push_back(blocks[index]);
            if (blocks[index].block != BLOCK_IDLE) begin
              frame_blocks++;
            end
          end
        end
        frames_started++;
        directed_index++;
        if (directed) begin
          gap_q <= directed_index % 5;
        end else begin
          gap_q <= ($urandom_range(3) == 0) ? $urandom_range(12) : 0;
        end
      end
      stream_frame_blocks <= frame_blocks;

      // Stream heads as they stand after this cycle. Between frames the framer sometimes offers a
      // single block, which moves later frames to the other slot.
      one_slot_q <= ($urandom_range(3) == 0);
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        head_q[slot] <= (stream_q.size() > slot) ? stream_q[slot] : af_txblk_t'('0);
      end
      if ((stream_q.size() > 1) && ($urandom_range(
              3
          ) == 0) && (stream_q[0].block == BLOCK_IDLE) && !stream_q[0].order) begin
        head_q[1] <= '0;
      end
    end
  end

  // requests
  bit ready_on;
  bit wide;
  int unsigned ready_wait_q;
  logic [LANES-1:0] ready_random;
  logic [LANES-1:0] ready_mode;

  assign tx_ready = mode_test ? ready_mode : ready_random;

  always_ff @(posedge clk) begin
    ready_random <= '0;
    if (ready_on) begin
      if (ready_wait_q <= 1) begin
        int unsigned space;
        case (spacing)
          SPACE_TWO:   space = 2;
          SPACE_THREE: space = 3;
          default:     space = $urandom_range(3, 2);
        endcase
        ready_random <= wide ? '1 : {3'($urandom), 1'b1};
        ready_wait_q <= space;
        cov_spacing[space]++;
      end else begin
        ready_wait_q <= ready_wait_q - 1;
      end
    end else begin
      ready_wait_q <= 0;
    end
  end

  // output lanes
  bit in_frame;
  int unsigned rounds;
  logic [LANES-1:0][7:0] bip_acc;
  bit reset_seen_q;
  int unsigned idles_owed;
  int unsigned idles_seen;

  // mode written and not yet seen on the lanes
  bit mode_pending;
  bit pending_wide;
  int unsigned mode_seen_cycle;
  bit victim_left;
  bit quiet_seen;
  bit quiet_prev;
  bit next_started_old;

  // Marker rounds. A round follows AM_INTERVAL as it stood in its request cycle or in the cycle
  // before, so where the two differ either spacing is accepted and the lanes tell which was used.
  int unsigned since_marker;
  int unsigned last_spacing;
  int unsigned cov_either;
  logic [15:0] interval_request_q;
  logic [15:0] interval_before_q;

  always_ff @(posedge clk) begin
    interval_request_q <= cfg.am.interval;
    interval_before_q  <= interval_request_q;
  end

  function automatic bit marker_round(input logic [BLOCK_W-1:0] lane_0);
    bit due_now;
    bit due_before;
    if (rounds == 0) begin
      return 1'b1;
    end
    due_now = (since_marker >= 32'(interval_request_q));
    due_before = (since_marker >= 32'(interval_before_q));
    if (due_now == due_before) begin
      return due_now;
    end
    cov_either++;
    return (lane_0 == expected_marker(0, bip_acc[0]));
  endfunction

  function automatic void check_block(input logic [BLOCK_W-1:0] plain, input int unsigned pos,
                                      ref bit order_start, ref logic [STAMP_W-1:0] start_stamp);
    expect_t want;
    if (plain == BLOCK_IDLE) begin
      if (in_frame) begin
        fail($sformatf("idle inside a frame at position %0d", pos));
      end
      idles_seen++;
      return;
    end
    if (expect_q.size() == 0) begin
      fail($sformatf("unexpected block %h at position %0d", plain, pos));
      return;
    end
    want = expect_q.pop_front();
    if (plain !== want.block) begin
      fail($sformatf("lane block %h at position %0d, expected %h", plain, pos, want.block));
    end
    if (want.start) begin
      if (in_frame) begin
        fail("second start inside a frame");
      end
      if (mode_test && (idles_seen < idles_owed)) begin
        fail($sformatf("%0d idles before a start, expected %0d", idles_seen, idles_owed));
      end
      if (mode_pending && victim_left) begin
        next_started_old = 1'b1;
      end
      in_frame = 1'b1;
      if (wide) begin
        cov_start_pos[pos]++;
        cov_wide_frames++;
      end
      if (want.order) begin
        order_start = 1'b1;
        start_stamp = want.stamp;
      end
    end
    if (want.last) begin
      in_frame   = 1'b0;
      idles_owed = want.idles;
      idles_seen = 0;
      if (mode_test && (frames_started > victim_index)) begin
        victim_left = 1'b1;
      end
    end
  endfunction

  always_ff @(posedge clk) begin
    reset_seen_q <= !rst_n;
    if (reset_seen_q) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (tx_valid[lane] && (tx_block[lane] != BLOCK_ERROR)) begin
          fail($sformatf("lane %0d answered in reset without the error block", lane));
        end
      end
    end
    if (!rst_n) begin
      descrambler = SCRAMBLER_SEED;
      in_frame = 1'b0;
      idles_owed = 0;
      idles_seen = 0;
    end else if (!reset_seen_q && (tx_valid != '0)) begin
      bit order_start;
      logic [STAMP_W-1:0] start_stamp;
      order_start = 1'b0;
      start_stamp = '0;

      // A new 40GBASE-R mode shows as the first marker round, BIP3 zero. A new single-lane mode
      // shows as the idle constant on lanes 1 to 3, so requests stay in step until then. The
      // stage may have switched at any edge from the one before the last old answer, so the
      // change is wrong only if a frame was in flight in every cycle since.
      if (mode_pending) begin
        bit taken;
        taken = 1'b0;
        if (tx_valid == '1) begin
          if (pending_wide) begin
            taken = (tx_block[0] == expected_marker(0, 8'h00));
          end else begin
            taken = (tx_block[1] == BLOCK_IDLE) && (tx_block[2] == BLOCK_IDLE)
                && (tx_block[3] == BLOCK_IDLE);
          end
        end
        if (taken) begin
          if (in_frame || !quiet_seen) begin
            fail($sformatf(
                 "new mode taken with a frame in flight since the last old answer %s",
                 in_frame ? "and cut" : "and kept whole"
                 ));
          end
          wide = pending_wide;
          rounds = 0;
          mode_pending = 1'b0;
          mode_seen_cycle = cycle;
        end else begin
          quiet_seen = quiet_prev;
        end
      end
      if (!wide) begin
        for (int unsigned lane = 1; lane < LANES; lane++) begin
          if (tx_valid[lane] && (tx_block[lane] != BLOCK_IDLE)) begin
            fail($sformatf("unused lane %0d sent %h", lane, tx_block[lane]));
          end
        end
        if (tx_valid[0]) begin
          check_block(descramble(tx_block[0]), 0, order_start, start_stamp);
        end
      end else begin
        if (tx_valid != '1) begin
          fail("40GBASE-R lanes answered apart");
        end
        if (marker_round(tx_block[0])) begin
          for (int unsigned lane = 0; lane < LANES; lane++) begin
            logic [BLOCK_W-1:0] marker;
            marker = expected_marker(lane, (rounds == 0) ? 8'h00 : bip_acc[lane]);
            if (tx_block[lane] !== marker) begin
              fail($sformatf("lane %0d marker %h, expected %h", lane, tx_block[lane], marker));
            end
            bip_acc[lane] <= clause82_bip(tx_block[lane]);
          end
          cov_markers++;
          last_spacing = since_marker;
          since_marker = 0;
        end else begin
          for (int unsigned lane = 0; lane < LANES; lane++) begin
            bip_acc[lane] <= bip_acc[lane] ^ clause82_bip(tx_block[lane]);
            check_block(descramble(tx_block[lane]), lane, order_start, start_stamp);
          end
          since_marker++;
        end
        rounds++;
      end
      if (order_start) begin
        if (!lat_valid || (lat_cycles != stamp - start_stamp)) begin
          fail($sformatf(
               "latency %0b/%0d, expected %0d", lat_valid, lat_cycles, 16'(stamp - start_stamp)));
        end
      end else if (lat_valid) begin
        fail("latency capture without an order start");
      end
    end else if (lat_valid) begin
      fail("latency capture without a lane answer");
    end

    // cycles that leave no frame block in the transmit side
    if (mode_pending) begin
      bit quiet_now;
      quiet_now = !frame_open && (expect_q.size() == 0) && !in_frame;
      quiet_seen |= quiet_now;
      quiet_prev = quiet_now;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
    end
  end

  // mode test requests
  bit new_requests;
  int unsigned request_gap;
  int unsigned request_since;

  function automatic bit victim_started();
    return frames_started > victim_index;
  endfunction

  // Requests are set at the falling edge, after the lanes of the previous cycle were checked, so
  // the old mode's requests end with the answer that carries the frame's last block. They stay
  // in step while the lanes run 40GBASE-R, the one pattern that both modes allow.
  always @(negedge clk) begin
    if (mode_test) begin
      int unsigned least;
      if (mode_pending && !new_requests && victim_left) begin
        request_mode = cfg.mode;
      end
      least = ((request_mode == MODE_25G) && !wide) ? 1 : 2;
      ready_mode = '0;
      if (ready_on && (request_since >= least) && (request_since >= request_gap)) begin
        ready_mode = ((request_mode == MODE_40G) || wide) ? '1 : {3'($urandom), 1'b1};
        if (least == 1) begin
          request_gap = ($urandom_range(3) == 0) ? 2 : 1;
        end else begin
          request_gap = $urandom_range(3, 2);
        end
        request_since = 1;
      end else begin
        request_since++;
      end
    end
  end

  // phases
  task automatic run_frames(input int unsigned count, input spacing_e space);
    int unsigned waited;
    spacing = space;
    frames_wanted = frames_started + count;
    generate_on = 1'b1;
    waited = 0;
    while ((frames_started < frames_wanted) || (stream_q.size() != 0) || fast_waiting_q
           || fast_start_q || (expect_q.size() != 0) || in_frame) begin
      @(posedge clk);
      waited++;
      if (waited > count * MAX_PENDING_CYCLES) begin
        $fatal(1, "tb_tx_out: FAIL, traffic stalled with %0d blocks expected", expect_q.size());
      end
    end
    generate_on = 1'b0;
    repeat (8) @(posedge clk);
  endtask

  // the output stage takes the new mode only while quiet, so requests pause around the change
  task automatic enter_mode(input af_mode_e mode);
    request_mode = mode;
    if (mode != cfg.mode) begin
      ready_on = 1'b0;
      repeat (6) @(posedge clk);
      cfg.mode = mode;
      repeat (4) @(posedge clk);
      wide = (mode == MODE_40G);
      rounds = 0;
      ready_on = 1'b1;
    end
  endtask

  // mode test case: a frame in flight sees the mode written once its first, middle, last but one
  // or last block has been taken, with requests of the old mode until it has left or of the new
  // mode from the write, and with the next frame held back or handed over at once
  localparam int unsigned MODE_WAIT_CYCLES = 2000;
  localparam int unsigned CASE_LENGTHS[6] = '{60, 64, 67, 100, 131, 256};
  int unsigned mode_cases;
  int unsigned behind_old;
  int unsigned behind_new;

  task automatic change_mode_case(input af_mode_e from_mode, input af_mode_e to_mode,
                                  input change_point_e point, input frame_kind_e kind,
                                  input bit new_style, input int unsigned lag, input bit behind);
    bit next_old;
    string lag_note;
    string behind_note;
    int unsigned length;
    int unsigned total;
    int unsigned target;
    int unsigned taken;
    int unsigned waited;
    int unsigned change_cycle;
    length = CASE_LENGTHS[mode_cases%6];
    total  = 2 + (length + 4) / 8;
    case (point)
      AT_FIRST:       target = 1;
      AT_MIDDLE:      target = total / 2;
      AT_BEFORE_TERM: target = total - 1;
      default:        target = total;
    endcase
    enter_mode(from_mode);
    run_frames(2, SPACE_RANDOM);

    // frame in flight
    @(negedge clk);
    new_requests = new_style;
    victim_left = 1'b0;
    next_started_old = 1'b0;
    victim_index = frames_started;
    next_kind = kind;
    forced_frame = 1'b1;
    forced_length = length;
    forced_verdict = verdict_e'(mode_cases % V_KINDS);
    frames_wanted = frames_started + 1;
    generate_on = 1'b1;
    waited = 0;
    while (!victim_started() || (victim_taken_q + taken_now < target)) begin
      @(negedge clk);
      if (victim_started()) begin
        generate_on  = 1'b0;
        forced_frame = 1'b0;
      end
      waited++;
      if (waited > MAX_PENDING_CYCLES) begin
        $fatal(1, "tb_tx_out: FAIL, frame never reached block %0d of %0d", target, total);
      end
    end
    generate_on = 1'b0;
    forced_frame = 1'b0;

    // mode write, in the cycle of the take or one later
    taken = victim_taken_q + taken_now;
    repeat (lag) @(negedge clk);
    cfg.mode = to_mode;
    pending_wide = (to_mode == MODE_40G);
    quiet_seen = 1'b0;
    quiet_prev = 1'b0;
    mode_pending = 1'b1;
    if (new_style) begin
      request_mode = to_mode;
    end
    change_cycle = cycle;

    // The specification gives no delay from a quiet stage to the new mode, so the next frame
    // waits until the lanes show it, and only a stage that never takes it fails. A frame handed
    // over before the stage was quiet may go in either mode and is checked whole in the one seen.
    if (behind) begin
      frames_wanted = frames_started + 1;
      generate_on   = 1'b1;
    end
    waited = 0;
    while (mode_pending) begin
      @(negedge clk);
      if (frames_started >= frames_wanted) begin
        generate_on = 1'b0;
      end
      waited++;
      if (waited > MODE_WAIT_CYCLES) begin
        $fatal(1, "tb_tx_out: FAIL, mode %0d never taken", to_mode);
      end
    end
    request_mode = to_mode;
    next_old = behind && next_started_old;
    if (behind) begin
      if (next_old) begin
        behind_old++;
      end else begin
        behind_new++;
      end
    end
    lag_note = (lag != 0) ? " plus a cycle" : "";
    behind_note = !behind ? "" : next_old ? ", next frame in the old mode"
        : ", next frame in the new mode";
    $display(
        "tb_tx_out: %s to %s, %s %s at %0d of %0d blocks%s, %s requests, seen after %0d cycles%s",
        from_mode.name(), to_mode.name(), kind.name(), point.name(), taken, total, lag_note,
        new_style ? "new" : "old", mode_seen_cycle - change_cycle, behind_note);

    // the first frames after the change
    run_frames(3, SPACE_RANDOM);
    mode_cases++;
  endtask

  // Interval test case. With the datapath disabled and the lanes in 40GBASE-R, AM_INTERVAL is
  // written once at least AT data rounds have gone out since the last marker round, in a request
  // cycle or in a cycle between rounds. The next marker round must come after exactly TO data
  // rounds if fewer had gone out, else in the first or second round after the write. A round in
  // the cycle of the write may still follow the old interval.
  localparam int unsigned INTERVAL_WAIT_CYCLES = 20000;
  int unsigned interval_cases;

  task automatic interval_case(input int unsigned at, input int unsigned to, input bit in_round);
    int unsigned from;
    int unsigned sent;
    int unsigned markers;
    int unsigned waited;
    bit spacing_ok;

    // A round answered in the cycle before is not yet in since_marker, so we write only after a
    // cycle without a request.
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > INTERVAL_WAIT_CYCLES) begin
        $fatal(1, "tb_tx_out: FAIL, %0d rounds after a marker never reached", at);
      end
    end while ((since_marker < at) || (tx_valid != '0) || (tx_ready[0] != in_round));
    from = cfg.am.interval;
    sent = since_marker;
    markers = cov_markers;
    cfg.am.interval = 16'(to);

    waited = 0;
    while (cov_markers == markers) begin
      @(negedge clk);
      waited++;
      if (waited > INTERVAL_WAIT_CYCLES) begin
        $fatal(1, "tb_tx_out: FAIL, no marker round after AM_INTERVAL %0d to %0d", from, to);
      end
    end
    spacing_ok = (sent < to) ? (last_spacing == to)
        : ((last_spacing == sent) || (last_spacing == sent + 1));
    if (in_round && (sent >= from) && (last_spacing == sent)) begin
      spacing_ok = 1'b1;
    end
    if (!spacing_ok) begin
      fail($sformatf(
           "AM_INTERVAL %0d to %0d after %0d rounds, next marker after %0d rounds",
           from,
           to,
           sent,
           last_spacing
           ));
    end
    $display("tb_tx_out: AM_INTERVAL %0d to %0d after %0d rounds, %s, next marker after %0d rounds",
             from, to, sent, in_round ? "in a request cycle" : "between rounds", last_spacing);
    interval_cases++;
  endtask

  task automatic reset_check();
    ready_on = 1'b1;
    wide = 1'b0;
    rst_n = 1'b0;
    repeat (12) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  int unsigned random_frames;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "directed";
    end
    if (!$value$plusargs("frames=%d", random_frames)) begin
      random_frames = 400;
    end
    directed = (test_name == "directed");
    mode_test = 1'b0;
    interval_test = 1'b0;
    interval_cases = 0;
    since_marker = 0;
    last_spacing = 0;
    cov_either = 0;
    mode_cases = 0;
    behind_old = 0;
    behind_new = 0;
    mode_pending = 1'b0;
    request_mode = MODE_10G;
    request_gap = 2;
    request_since = 2;
    directed_index = 0;
    frames_started = 0;
    frames_wanted = 0;
    next_qidx = 0;
    generate_on = 1'b0;
    ready_on = 1'b0;
    wide = 1'b0;
    spacing = SPACE_RANDOM;
    cycle = 0;
    rounds = 0;
    bip_acc = '0;
    for (int unsigned entry = 0; entry < QUEUE_DEPTH; entry++) begin
      entry_verdict[entry] = V_PASS;
    end
    cfg = '0;
    cfg.am.interval = 16'd7;
    cfg.am.bip_pos = 3'd3;
    cfg.am.marker[0] = 24'h477690;
    cfg.am.marker[1] = 24'hE6C4F0;
    cfg.am.marker[2] = 24'h9B65C5;
    cfg.am.marker[3] = 24'h3D79A2;
    if (test_name == "random-1") begin
      cfg.am.interval = 16'd3;
      cfg.am.bip_pos  = 3'd0;
    end else if (test_name == "random-2") begin
      cfg.am.interval = 16'd20;
      cfg.am.bip_pos  = 3'd5;
    end else if (test_name == "interval") begin
      interval_test   = 1'b1;
      cfg.am.interval = 16'd1000;
    end else if (test_name == "mode-change") begin
      mode_test = 1'b1;
      cfg.am.interval = 16'd4;
      cfg.am.bip_pos = 3'd1;
    end else if (!directed) begin
      $fatal(1, "tb_tx_out: FAIL, unknown test %s", test_name);
    end

    reset_check();

    if (mode_test) begin
      af_mode_e from_modes[4] = '{MODE_10G, MODE_25G, MODE_40G, MODE_40G};
      af_mode_e to_modes  [4] = '{MODE_40G, MODE_40G, MODE_10G, MODE_25G};
      for (int unsigned change = 0; change < 4; change++) begin
        for (int unsigned point = 0; point < POINTS; point++) begin
          for (int unsigned kind = 0; kind < 3; kind++) begin
            for (int unsigned style = 0; style < 2; style++) begin
              change_mode_case(from_modes[change], to_modes[change], change_point_e'(point),
                               frame_kind_e'(kind), style[0], (mode_cases / 2) % 2, 1'b0);
            end
          end
        end
        for (int unsigned point = AT_BEFORE_TERM; point < POINTS; point++) begin
          for (int unsigned kind = 0; kind < 3; kind++) begin
            for (int unsigned style = 0; style < 2; style++) begin
              change_mode_case(from_modes[change], to_modes[change], change_point_e'(point),
                               frame_kind_e'(kind), style[0], (mode_cases / 2) % 2, 1'b1);
            end
          end
        end
      end
    end else if (interval_test) begin
      // Lowered below the rounds sent, lowered above them, to them and just past them, and
      // raised, each raised back to 1000 in turn. The last case raises the interval in the very
      // round that is due under the old one.
      enter_mode(MODE_40G);
      interval_case(500, 100, 1'b0);
      interval_case(50, 1000, 1'b0);
      interval_case(620, 400, 1'b1);
      interval_case(300, 1000, 1'b0);
      interval_case(700, 250, 1'b0);
      interval_case(100, 1000, 1'b1);
      interval_case(900, 399, 1'b1);
      interval_case(10, 1000, 1'b0);
      interval_case(800, 100, 1'b0);
      interval_case(99, 1000, 1'b1);
      interval_case(500, 800, 1'b0);
      interval_case(600, 601, 1'b1);
      interval_case(600, 600, 1'b0);
      interval_case(300, 1500, 1'b1);
      interval_case(700, 1000, 1'b0);
      interval_case(1000, 1200, 1'b1);
      interval_case(100, 1200, 1'b0);
    end else if (directed) begin
      // every length from 60 to 78 with every frame kind and verdict, single lane then 40GBASE-R
      run_frames(95, SPACE_RANDOM);
      enter_mode(MODE_40G);
      run_frames(95, SPACE_TWO);
      run_frames(95, SPACE_THREE);
      run_frames(95, SPACE_RANDOM);
    end else begin
      cfg.mode = (test_name == "random-2") ? MODE_25G : MODE_10G;
      run_frames(random_frames / 4, SPACE_RANDOM);
      enter_mode(MODE_40G);
      run_frames(random_frames / 4, SPACE_TWO);
      run_frames(random_frames / 2, SPACE_RANDOM);
    end

    $display("tb_tx_out: %0d frames, %0d good orders, %0d killed, %0d fast starts, %0d markers",
             frames_started, cov_goods, cov_kills, cov_fast, cov_markers);
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      $display(
          "tb_tx_out: commit in slot %0d, pass %0d, pending %0d, fail %0d, pass at commit %0d,",
          slot, cov_commit[slot][V_PASS], cov_commit[slot][V_PENDING], cov_commit[slot][V_FAIL],
          cov_commit[slot][V_PASS_AT_COMMIT]);
      $display("tb_tx_out:   pass after commit %0d, terminates %0d", cov_commit[slot][V_PASS_LATE],
               cov_term_slot[slot]);
    end
    $display("tb_tx_out: FCS whole %0d, across slots %0d, across cycles %0d, in the terminate %0d",
             cov_fcs_whole, cov_fcs_slots, cov_fcs_cycles, cov_commit_term);
    $display("tb_tx_out: 40GBASE-R starts at positions 0 to 3: %0d %0d %0d %0d", cov_start_pos[0],
             cov_start_pos[1], cov_start_pos[2], cov_start_pos[3]);
    $display("tb_tx_out: rounds at spacing 2 %0d, at spacing 3 %0d", cov_spacing[2],
             cov_spacing[3]);

    if (interval_test) begin
      $display("tb_tx_out: %0d AM_INTERVAL writes, %0d rounds where either interval held",
               interval_cases, cov_either);
      if ((interval_cases != 17) || (cov_either == 0)) begin
        fail("an AM_INTERVAL case was not run");
      end
    end else if (mode_test) begin
      $display(
          "tb_tx_out: %0d mode changes with a frame in flight, next frame behind in the old mode %0d, in the new mode %0d",
          mode_cases, behind_old, behind_new);
      if (mode_cases != 4 * (POINTS + 2) * 3 * 2) begin
        fail("a mode change case was not run");
      end
    end else begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        for (int unsigned kind = 0; kind < V_KINDS; kind++) begin
          if (cov_commit[slot][kind] == 0) begin
            fail($sformatf("no commit block in slot %0d with verdict kind %0d", slot, kind));
          end
        end
        if (cov_term_slot[slot] == 0) begin
          fail($sformatf("no terminate in slot %0d", slot));
        end
      end
      for (int unsigned pos = 0; pos < LANES; pos++) begin
        if (cov_start_pos[pos] == 0) begin
          fail($sformatf("no 40GBASE-R start at position %0d", pos));
        end
      end
      if ((cov_fcs_whole == 0) || (cov_fcs_slots == 0) || (cov_fcs_cycles == 0)
          || (cov_commit_term == 0) || (cov_markers < 4) || (cov_fast == 0)
          || (cov_spacing[2] == 0) || (cov_spacing[3] == 0)) begin
        fail("a case was never reached");
      end
    end
    if (expect_q.size() != 0) begin
      fail($sformatf("%0d blocks never left", expect_q.size()));
    end
    if (errors != 0) begin
      $fatal(1, "tb_tx_out: FAIL, %0d errors", errors);
    end
    $display("tb_tx_out: PASS");
    $finish;
  end

endmodule
