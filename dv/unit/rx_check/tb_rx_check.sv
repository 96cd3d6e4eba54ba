// RX check unit testbench: FCS check, verdict and RX copy on one generated stream
module tb_rx_check;
  import af_pkg::*;
  import rc_model_pkg::*;

  localparam int RESET_CYCLES = 5;
  localparam int BUF_LINES = RX_COPY_BYTES / BEAT_BYTES;
  localparam int DESC_DEPTH = 64;
  localparam int DRAIN_CYCLES = 6000;

  // The beat reaches the FCS check 2 cycles after its last block is at rx_block in 10GBASE-R and
  // 25GBASE-R, and 3 cycles after in 40GBASE-R for the first pair of a round, so a pass
  // broadcast 2 cycles after the beat keeps V = 5.
  localparam int PASS_DELAY = 2;

  // a fail goes out the cycle after it is known, or one later when held back
  localparam int FAIL_DELAY_MIN = 1;
  localparam int FAIL_DELAY_MAX = 2;

  // lines the copy has read from its buffer and the host has not taken yet
  localparam int OUT_SLACK = 4;

  logic clk;
  logic rst_n;
  af_dp_cfg_t cfg;
  af_beat_t beat;
  af_pbeat_t pbeat;
  af_parse_evt_t parse_evt;
  af_fcs_res_t fcs_res;
  af_vbc_t vbc;
  logic [NUM_FIDS-1:0][1:0] vstate;
  af_events_t ev_verdict;
  af_events_t ev_verdict_second;
  af_events_t ev_copy;
  af_events_t ev_copy_second;
  logic [127:0] m_tdata;
  logic [BEAT_BYTES-1:0] m_tkeep;
  logic m_tlast;
  logic [0:0] m_tuser;
  logic m_tvalid;
  logic m_tready;

  af_fcs_check u_fcs_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .beat   (beat),
      .fcs_res(fcs_res)
  );

  af_verdict u_verdict (
      .clk          (clk),
      .rst_n        (rst_n),
      .parse_evt    (parse_evt),
      .fcs_res      (fcs_res),
      .vbc          (vbc),
      .vstate       (vstate),
      .events       (ev_verdict),
      .events_second(ev_verdict_second)
  );

  af_rx_copy u_rx_copy (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .pbeat        (pbeat),
      .vbc          (vbc),
      .m_tdata      (m_tdata),
      .m_tkeep      (m_tkeep),
      .m_tlast      (m_tlast),
      .m_tuser      (m_tuser),
      .m_tvalid     (m_tvalid),
      .m_tready     (m_tready),
      .events       (ev_copy),
      .events_second(ev_copy_second)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // settings
  string test_name;
  int variant;
  int frame_target;
  int errors;
  int max_frame;
  int need_lines;

  // host settings
  int ready_pct;
  int stall_per_10k;
  int stall_min;
  int stall_max;
  int stall_left;
  int flood_first;
  int flood_last;
  bit draining;

  rc_stream stream;
  int base;
  int now;

  // verdict tracking
  int n_pass;
  int n_fail;
  int n_held;

  // copy tracking
  int next_decide;
  int copy_queue[$];
  int admitted_count;
  int dropped_count;
  int written_lines;
  int cut_count;
  bit first_admit_done;
  int accepted_lines;
  int accepted_frames;
  int accepted_lines_at[$];
  int accepted_frames_at[$];
  bytes_t copy_buf;
  bytes_t no_bytes;
  int copied;

  // counters
  int count_total[NUM_COUNTERS];
  int count_second[NUM_COUNTERS];

  task automatic fail(string message);
    errors++;
    $error("tb_rx_check: %s (cycle %0d)", message, now);
    if (errors > 20) begin
      $fatal(1, "tb_rx_check: FAIL, too many errors");
    end
  endtask

  function automatic int lines_of(int bytes);
    return (bytes + BEAT_BYTES - 1) / BEAT_BYTES;
  endfunction

  // frame bytes the copy takes: whole beats while they fit in the room of MAX_FRAME lines
  function automatic void plan_copy(frame_rec f);
    int limit;
    int total;
    limit = need_lines * BEAT_BYTES;
    total = 0;
    f.cut = 1'b0;
    foreach (f.byte_counts[i]) begin
      if (!f.cut) begin
        if (total + f.byte_counts[i] <= limit) begin
          total += f.byte_counts[i];
        end else begin
          f.cut = 1'b1;
        end
      end
    end
    f.copy_bytes = f.bytes[0:total-1];
  endfunction

  // verdict broadcasts, against the oldest frame of that ID without one
  task automatic check_broadcast();
    frame_rec f;
    int delay;
    if (!vbc.valid) begin
      return;
    end
    f = null;
    foreach (stream.frames[i]) begin
      frame_rec candidate;
      candidate = stream.frames[i];
      if ((candidate.fid == int'(vbc.fid)) && !candidate.broadcast_seen
          && (base + candidate.first_beat + 1 < now)) begin
        f = candidate;
        break;
      end
    end
    if (f == null) begin
      fail($sformatf("broadcast for frame ID %0d with no frame waiting", vbc.fid));
      return;
    end
    f.broadcast_seen = 1'b1;
    if (vbc.pass == f.fail) begin
      fail($sformatf(
           "frame %0d (ID %0d) broadcast %s, expected %s",
           f.index,
           f.fid,
           vbc.pass ? "pass" : "fail",
           f.fail ? "fail" : "pass"
           ));
    end
    delay = now - (base + f.verdict_beat + 1);
    if (!f.fail) begin
      n_pass++;
      if (now != base + f.end_beat + PASS_DELAY) begin
        fail($sformatf(
             "frame %0d pass %0d cycles after its last beat, expected %0d",
             f.index,
             now - base - f.end_beat,
             PASS_DELAY
             ));
      end
    end else begin
      n_fail++;
      if (delay == FAIL_DELAY_MAX) begin
        n_held++;
      end
      if ((delay < FAIL_DELAY_MIN) || (delay > FAIL_DELAY_MAX)) begin
        fail($sformatf("frame %0d fail %0d cycles after it was known", f.index, delay));
      end
    end
  endtask

  // admission decisions, one per frame in order, with the room rule checked in a window
  task automatic check_admission();
    bit admit;
    bit drop;
    frame_rec f;
    int pack;
    int free_min;
    int held_max;
    bit must_admit;
    bit must_drop;
    admit = ev_copy[CNT_COPY_FRAMES];
    drop  = ev_copy[CNT_COPY_DROP];
    if (!admit && !drop) begin
      return;
    end
    if (admit && drop) begin
      fail("admission and drop in one cycle");
      return;
    end
    if (next_decide >= stream.frames.size()) begin
      fail("admission event without a frame");
      return;
    end
    f = stream.frames[next_decide];
    next_decide++;
    pack = now - 1;
    if (pack != base + f.first_beat + 2) begin
      fail($sformatf(
           "frame %0d admitted at cycle %0d, expected %0d", f.index, pack, base + f.first_beat + 2
           ));
    end
    free_min   = BUF_LINES - (written_lines - accepted_lines_at[pack]);
    held_max   = admitted_count - accepted_frames_at[pack];
    must_admit = (free_min >= need_lines) && (held_max < DESC_DEPTH);
    must_drop  = (free_min + OUT_SLACK < need_lines) || (held_max - OUT_SLACK >= DESC_DEPTH);
    if (admit && must_drop) begin
      fail($sformatf(
           "frame %0d admitted without room (%0d lines free at most, %0d held)",
           f.index,
           free_min + OUT_SLACK,
           held_max
           ));
    end
    if (drop && must_admit) begin
      fail($sformatf(
           "frame %0d dropped with room (%0d lines free, %0d held)", f.index, free_min, held_max));
    end
    f.decided  = 1'b1;
    f.admitted = admit;
    if (admit) begin
      plan_copy(f);
      written_lines += lines_of(f.copy_bytes.size());
      admitted_count++;
      copy_queue.push_back(f.index);
      if (f.cut) begin
        cut_count++;
      end
    end else begin
      dropped_count++;
    end
  endtask

  task automatic count_events();
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      count_total[c] += int'(ev_verdict[c]) + int'(ev_verdict_second[c]) + int'(ev_copy[c])
          + int'(ev_copy_second[c]);
      count_second[c] += int'(ev_verdict_second[c]) + int'(ev_copy_second[c]);
    end
  endtask

  // host side of the copy stream
  task automatic host_cycle();
    bit expect_fail;
    frame_rec f;
    if (draining) begin
      m_tready = 1'b1;
    end else if ((next_decide >= flood_first) && (next_decide <= flood_last)) begin
      m_tready = 1'b0;
    end else if (stall_left > 0) begin
      m_tready = 1'b0;
      stall_left--;
    end else if ($urandom_range(9999) < stall_per_10k) begin
      stall_left = $urandom_range(stall_max, stall_min);
      m_tready   = 1'b0;
    end else begin
      m_tready = ($urandom_range(99) < ready_pct);
    end

    accepted_lines_at.push_back(accepted_lines);
    accepted_frames_at.push_back(accepted_frames);
    if (!(m_tvalid && m_tready)) begin
      return;
    end
    accepted_lines++;
    if (!m_tlast && (m_tkeep != '1)) begin
      fail("partial tkeep before the last beat");
    end
    if (!m_tlast && m_tuser[0]) begin
      fail("tuser before the last beat");
    end
    for (int b = 0; b < BEAT_BYTES; b++) begin
      if (m_tkeep[b]) begin
        copy_buf.push_back(m_tdata[8*b+:8]);
      end
    end
    if (!m_tlast) begin
      return;
    end
    accepted_frames++;
    if (copy_queue.size() == 0) begin
      fail($sformatf("copy of %0d bytes with no frame admitted", copy_buf.size()));
      copy_buf = {};
      return;
    end
    f = stream.frames[copy_queue.pop_front()];
    expect_fail = f.fail || f.cut || !first_admit_done;
    first_admit_done = 1'b1;
    if (copy_buf != f.copy_bytes) begin
      int first_difference;
      first_difference = -1;
      for (int b = 0; b < copy_buf.size() && b < f.copy_bytes.size(); b++) begin
        if (copy_buf[b] != f.copy_bytes[b]) begin
          first_difference = b;
          break;
        end
      end
      fail($sformatf(
           "copy of frame %0d: %0d bytes, expected %0d, first difference at byte %0d",
           f.index,
           copy_buf.size(),
           f.copy_bytes.size(),
           first_difference
           ));
    end
    if (m_tkeep != ~({BEAT_BYTES{1'b1}} << ((f.copy_bytes.size() - 1) % BEAT_BYTES + 1))) begin
      fail($sformatf("copy of frame %0d: last tkeep %h", f.index, m_tkeep));
    end
    if (m_tuser[0] != expect_fail) begin
      fail($sformatf("copy of frame %0d flagged %0d, expected %0d", f.index, m_tuser[0], expect_fail
           ));
    end
    copied++;
    copy_buf = {};
  endtask

  // one cycle: outputs of this cycle, then the inputs for it
  task automatic cycle_step(int index);
    check_broadcast();
    check_admission();
    count_events();
    if ((index >= 0) && (index < stream.beats.size())) begin
      beat = stream.beats[index];
      beat.stamp = {SLOTS{STAMP_W'(now - stream.pair_lag[index])}};
    end else begin
      beat = '0;
    end
    if ((index >= 1) && (index - 1 < stream.beats.size())) begin
      pbeat = stream.pbeats[index-1];
      pbeat.beat.stamp = {SLOTS{STAMP_W'(now - 1 - stream.pair_lag[index-1])}};
      parse_evt = stream.pevts[index-1];
    end else begin
      pbeat = '0;
      parse_evt = '0;
    end
    host_cycle();
  endtask

  // cycle now drives beat now - base
  task automatic run();
    now  = 0;
    base = 2;
    forever begin
      @(negedge clk);
      if (now - base >= stream.beats.size() + 4) begin
        draining = 1'b1;
      end
      cycle_step(now - base);
      if (draining && (copy_queue.size() == 0) && (next_decide == stream.frames.size())
          && !m_tvalid && (now - base > stream.beats.size() + 40)) begin
        break;
      end
      if (now - base > stream.beats.size() + DRAIN_CYCLES) begin
        fail("copy stream did not drain");
        break;
      end
      now++;
    end
  endtask

  // expected counter totals
  task automatic check_counts();
    int expected[NUM_COUNTERS];
    expected = '{default: 0};
    foreach (stream.frames[i]) begin
      frame_rec f;
      f = stream.frames[i];
      expected[CNT_RX_PASS] += int'(!f.fail);
      expected[CNT_RX_FAIL] += int'(f.fail);
      expected[CNT_FRAME_PCS] += int'(f.causes.pcs);
      expected[CNT_FCS] += int'(!f.crc_ok);
      expected[CNT_IP_HEADER] += int'(f.causes.ip_header);
      expected[CNT_LENGTH] += int'(f.causes.length);
      expected[CNT_RUNT] += int'(f.causes.runt);
      expected[CNT_GIANT] += int'(f.causes.giant);
      expected[CNT_UDP_LENGTH] += int'(f.causes.udp_length);
      if (!f.broadcast_seen) begin
        fail($sformatf("frame %0d (ID %0d) got no broadcast", f.index, f.fid));
      end
    end
    expected[CNT_COPY_FRAMES] = admitted_count;
    expected[CNT_COPY_DROP]   = dropped_count;
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      if (count_total[c] != expected[c]) begin
        fail($sformatf("counter %0d counted %0d, expected %0d", c, count_total[c], expected[c]));
      end
    end
    if (copied != admitted_count) begin
      fail($sformatf("%0d copies for %0d admitted frames", copied, admitted_count));
    end
  endtask

  // a frame of the given length, with its FCS from 5 bytes up
  function automatic bytes_t make_frame(int length, bit bad_fcs);
    if (length < 5) begin
      return random_bytes(length);
    end
    return with_fcs(random_bytes(length - 4), bad_fcs);
  endfunction

  // every two-boundary beat and its neighbours, in both beat widths
  task automatic build_directed();
    stream.set_wide(1'b0);
    stream.idle(3);
    stream.frame(make_frame(64, 1'b0), 0, END_TERM);
    stream.idle(2);
    stream.frame(make_frame(70, 1'b1), 4, END_TERM);
    stream.idle(2);
    stream.frame(make_frame(80, 1'b0), 0, END_TERM, 3);
    stream.idle(2);
    stream.frame(make_frame(40, 1'b0), 0, END_IDLE);
    stream.idle(2);
    stream.frame(make_frame(24, 1'b0), 4, END_START);
    stream.frame(make_frame(100, 1'b0), 0, END_TERM);
    stream.idle(1);
    stream.frame(make_frame(30, 1'b0), 0, END_TERM);
    stream.idle(4);

    // back-to-back 64-byte frames, 16 bytes a beat
    stream.set_wide(1'b1);
    for (int i = 0; i < 8; i++) begin
      stream.frame(make_frame(64, 1'b0), (i % 3 == 0) ? 4 : 0, END_TERM);
    end
    stream.idle(2);

    // starts closing single-line frames, with the flush of the old line
    stream.to_slot(0);
    for (int i = 0; i < 10; i++) begin
      stream.frame(make_frame((i % 2 == 0) ? 8 : 4, 1'b0), (i % 2 == 0) ? 0 : 4, END_START);
    end
    stream.frame(make_frame(64, 1'b0), 0, END_TERM);
    stream.idle(3);

    // a close of a one-line frame while the read side waits, so its flush line is read first
    for (int i = 0; i < 4; i++) begin
      stream.idle(40);
      stream.to_slot(0);
      stream.frame(make_frame(8, 1'b0), 0, END_START);
      stream.frame(make_frame(4, 1'b0), 4, END_START);
      stream.frame(make_frame(64, 1'b0), 0, END_TERM);
    end
    stream.idle(3);

    // a close with no partial line, then a close of a frame whose FCS was right so far
    stream.to_slot(1);
    stream.frame(make_frame(32, 1'b0), 0, END_START);
    stream.frame(make_frame(64, 1'b0), 0, END_START);
    stream.to_slot(1);
    stream.frame(make_frame(64, 1'b0), 0, END_TERM);
    stream.idle(3);
    stream.to_slot(1);
    stream.frame(make_frame(64, 1'b0), 0, END_START);
    stream.frame(make_frame(72, 1'b0), 0, END_TERM);
    stream.idle(3);

    // two verdicts in one cycle: the closed frame's and an early fail of the new frame
    stream.to_slot(0);
    for (int i = 0; i < 6; i++) begin
      stream.frame(make_frame(24, 1'b0), 0, END_START, 0, i % 2);
    end
    stream.frame(make_frame(24, 1'b0), 0, END_START);
    stream.frame(make_frame(100, 1'b0), 0, END_START, 0, 1'b1);
    stream.frame(make_frame(64, 1'b0), 4, END_TERM);
    stream.idle(3);

    // the same with an invalid first block, so both frames fail PCS in one cycle
    stream.to_slot(0);
    for (int i = 0; i < 4; i++) begin
      stream.frame(make_frame(40, 1'b0), 0, END_START, 1 - i % 2);
    end
    stream.frame(make_frame(64, 1'b0), 4, END_TERM, 1);
    stream.idle(3);

    // frames that open and end in one beat, by terminate, idle and start
    for (int count = 0; count < 8; count++) begin
      stream.to_slot(1);
      stream.frame(make_frame(8 + count, count % 2), 0, END_TERM);
      stream.to_slot(1);
      stream.frame(make_frame(4 + count, 1'b0), 4, END_TERM);
    end
    stream.to_slot(1);
    stream.frame(make_frame(8, 1'b0), 0, END_IDLE);
    stream.to_slot(1);
    stream.frame(make_frame(8, 1'b0), 0, END_START);
    stream.frame(make_frame(12, 1'b0), 4, END_TERM);
    stream.idle(3);

    // terminate then start in one beat, start then terminate, two starts
    stream.to_slot(0);
    stream.frame(make_frame(24, 1'b0), 0, END_TERM);
    stream.frame(make_frame(64, 1'b0), 0, END_TERM);
    stream.idle(2);
    stream.to_slot(0);
    stream.frame(make_frame(56, 1'b0), 0, END_START);
    stream.start(0);
    stream.term(no_bytes);
    stream.idle(2);
    stream.to_slot(0);
    stream.frame(make_frame(56, 1'b0), 0, END_START);
    stream.start(0);
    stream.frame(make_frame(64, 1'b0), 4, END_TERM);
    stream.idle(4);

    // host held off: frames are dropped, including closes and one-beat frames of dropped frames
    flood_first = stream.planned + 2;
    for (int i = 0; i < 14; i++) begin
      stream.frame(make_frame(256, 1'b0), 0, END_TERM);
      stream.idle(1);
    end
    stream.to_slot(0);
    for (int i = 0; i < 6; i++) begin
      stream.frame(make_frame(8, 1'b0), 0, END_START);
    end
    stream.frame(make_frame(64, 1'b0), 0, END_TERM);
    stream.to_slot(1);
    stream.frame(make_frame(12, 1'b0), 0, END_TERM);
    flood_last = stream.planned + 1;
    stream.idle(40);
    stream.empty(600);
    stream.idle(2);

    // the same starts once the buffer has drained
    stream.to_slot(0);
    for (int i = 0; i < 6; i++) begin
      stream.frame(make_frame(8, 1'b0), 4 * (i % 2), END_START);
    end
    stream.frame(make_frame(64, 1'b0), 0, END_TERM);
    stream.idle(4);
    stream.set_wide(1'b0);
    stream.frame(make_frame(64, 1'b0), 4, END_TERM);
    stream.idle(4);
  endtask

  // random frames by variant
  task automatic build_random();
    int short_pct;
    int long_pct;
    int start_pct;
    int idle_pct;
    int invalid_pct;
    int bad_pct;
    int burst_pct;
    int gap_max;
    int quiet_pct;
    bit wide;
    end_kind_e last_end;
    int burst_left;
    int long_max;
    case (variant)
      1: begin
        short_pct = 20;
        long_pct = 15;
        start_pct = 15;
        idle_pct = 8;
        invalid_pct = 5;
        bad_pct = 10;
        burst_pct = 10;
        gap_max = 3;
        quiet_pct = 3;
        wide = 1'b1;
      end
      2: begin
        short_pct = 55;
        long_pct = 3;
        start_pct = 45;
        idle_pct = 5;
        invalid_pct = 3;
        bad_pct = 8;
        burst_pct = 25;
        gap_max = 1;
        quiet_pct = 4;
        wide = 1'b1;
      end
      default: begin
        short_pct = 20;
        long_pct = 25;
        start_pct = 10;
        idle_pct = 10;
        invalid_pct = 5;
        bad_pct = 10;
        burst_pct = 5;
        gap_max = 3;
        quiet_pct = 2;
        wide = 1'b0;
      end
    endcase
    long_max = (variant == 3) ? 2 * max_frame : max_frame;
    stream.set_wide(wide);
    stream.idle(2);
    last_end   = END_TERM;
    burst_left = 0;
    for (int n = 0; n < frame_target; n++) begin
      int length;
      int lane;
      int roll;
      end_kind_e end_kind;
      if ((variant == 1) && (n % 200 == 199) && (last_end != END_START)) begin
        stream.set_wide(!stream.wide);
      end
      if ((burst_left == 0) && ($urandom_range(99) < burst_pct)) begin
        burst_left = $urandom_range(12, 4);
      end
      if (burst_left > 0) begin
        // back-to-back 64-byte frames
        burst_left--;
        if (last_end != END_START) begin
          stream.idle($urandom_range(1));
        end
        stream.frame(make_frame(64, 1'b0), 4 * $urandom_range(1), END_TERM);
        last_end = END_TERM;
        continue;
      end
      if (last_end != END_START) begin
        stream.idle(($urandom_range(99) < quiet_pct) ? $urandom_range(160, 40) : $urandom_range(
                    gap_max));
      end
      roll = $urandom_range(99);
      if (roll < short_pct / 2) begin
        length = $urandom_range(15, 4);
      end else if (roll < short_pct) begin
        length = $urandom_range(63, 16);
      end else if (roll < short_pct + long_pct) begin
        length = $urandom_range(long_max, 200);
      end else begin
        length = $urandom_range(199, 64);
      end
      lane = 4 * $urandom_range(1);
      roll = $urandom_range(99);
      if (roll < start_pct) begin
        end_kind = END_START;
      end else if (roll < start_pct + idle_pct) begin
        end_kind = END_IDLE;
      end else begin
        end_kind = END_TERM;
      end
      stream.frame(make_frame(length, $urandom_range(99) < bad_pct), lane, end_kind,
                   ($urandom_range(99) < invalid_pct) ? $urandom_range(length / 8 + 1, 1) : 0,
                   $urandom_range(99) < 3);
      last_end = end_kind;
    end
    stream.idle(4);
  endtask

  initial begin
    errors = 0;
    stream = new();
    draining = 1'b0;
    stall_left = 0;
    flood_first = -1;
    flood_last = -2;
    next_decide = 0;
    admitted_count = 0;
    dropped_count = 0;
    written_lines = 0;
    cut_count = 0;
    first_admit_done = 1'b0;
    accepted_lines = 0;
    accepted_frames = 0;
    copied = 0;
    n_pass = 0;
    n_fail = 0;
    n_held = 0;
    count_total = '{default: 0};
    count_second = '{default: 0};

    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "directed";
    end
    if (!$value$plusargs("variant=%d", variant)) begin
      variant = 1;
    end
    if (!$value$plusargs("frames=%d", frame_target)) begin
      frame_target = 1000;
    end

    // host and MAX_FRAME by test
    max_frame = 2048;
    ready_pct = 100;
    stall_per_10k = 0;
    stall_min = 0;
    stall_max = 0;
    if (test_name == "directed") begin
      build_directed();
      stream.build(0);
    end else begin
      case (variant)
        1: begin
          max_frame = 1518;
          ready_pct = 80;
          stall_per_10k = 3;
          stall_min = 200;
          stall_max = 1200;
          stream.cause_pct = 10;
          build_random();
          stream.build(20);
        end
        2: begin
          max_frame = 2048;
          ready_pct = 95;
          stall_per_10k = 3;
          stall_min = 200;
          stall_max = 2000;
          stream.cause_pct = 10;
          build_random();
          stream.build(5);
        end
        default: begin
          // the copy's MAX_FRAME below the longest frames, as when it is lowered under a frame
          max_frame = 300;
          ready_pct = 50;
          stall_per_10k = 5;
          stall_min = 200;
          stall_max = 1500;
          stream.cause_pct = 10;
          build_random();
          stream.build(15);
        end
      endcase
    end
    need_lines = lines_of(max_frame);

    cfg = '0;
    cfg.max_frame = LEN_W'(max_frame);
    beat = '0;
    pbeat = '0;
    parse_evt = '0;
    m_tready = 1'b0;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    run();
    check_counts();

    $display(
        "tb_rx_check %s/%0d: %0d cycles, %0d frames, %0d pass, %0d fail (%0d held back a cycle)",
        test_name, variant, now, stream.frames.size(), n_pass, n_fail, n_held);
    $display(
        "tb_rx_check: %0d close beats (%0d with a partial line), %0d one-beat frames, %0d terminate-start beats, %0d starts ending a frame alone",
        stream.n_close, stream.n_close_flush, stream.n_sof_eof, stream.n_term_start,
        stream.n_bare_end);
    $display(
        "tb_rx_check: %0d copied, %0d dropped, %0d cut; second events: %0d pass, %0d fail, %0d PCS, %0d FCS",
        copied, dropped_count, cut_count, count_second[CNT_RX_PASS], count_second[CNT_RX_FAIL],
        count_second[CNT_FRAME_PCS], count_second[CNT_FCS]);

    // the cases each test is there for
    if (stream.frames.size() < 20 || n_pass == 0 || n_fail == 0 || copied == 0) begin
      fail("stream too thin");
    end
    if ((test_name == "directed") || (variant != 3)) begin
      if (stream.n_close == 0 || stream.n_close_flush == 0 || stream.n_sof_eof == 0) begin
        fail("no two-boundary beats");
      end
    end
    if (test_name == "directed") begin
      if (dropped_count == 0 || n_held == 0 || count_second[CNT_RX_FAIL] == 0
          || count_second[CNT_FRAME_PCS] == 0
          || stream.n_term_start == 0 || stream.n_bare_end == 0) begin
        fail("a directed case did not happen");
      end
    end else if (variant == 3 && cut_count == 0) begin
      fail("no frame cut at the copy's MAX_FRAME");
    end

    if (errors != 0) begin
      $fatal(1, "tb_rx_check: FAIL, %0d errors", errors);
    end
    $display("tb_rx_check: PASS");
    $finish;
  end

endmodule
