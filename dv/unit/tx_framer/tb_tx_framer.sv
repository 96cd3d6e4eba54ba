// TX framer testbench: late 40GBASE-R orders and host TX buffer backpressure
module tb_tx_framer;
  // The start check waits half a clock phase, which needs a precision finer than the phase.
  timeunit 1ns; timeprecision 100ps;

  import af_pkg::*;

  localparam int unsigned SYNC_W = 2;
  localparam int unsigned TMPL = 3;
  localparam int unsigned LENGTH = 64;
  localparam int unsigned IP_OFF = 14;
  localparam int unsigned UDP_OFF = 34;
  localparam int unsigned SEQ_OFF = 50;
  localparam logic [15:0] TEMPLATE_UDP_CSUM = 16'h1234;
  localparam int unsigned TIMEOUT_CYCLES = 200;

  // host test limits
  localparam int unsigned HOST_CAP = 2048;
  localparam int unsigned PADDED_BYTES = 60;
  localparam int unsigned FCS_BYTES = 4;
  localparam int unsigned PROMPT_CYCLES = 2;
  localparam int unsigned ENABLE_CYCLES = 3;
  localparam int unsigned STALL_CYCLES = 20;
  localparam int unsigned HOLD_CYCLES = 300;
  localparam int unsigned HANG_CYCLES = 5000;
  localparam int unsigned DRAIN_CYCLES = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  af_dp_cfg_t cfg;
  af_fire_t fire;
  af_tmpl_pre_t tmpl_pre;
  logic head_valid;
  af_order_t head_order;
  logic head_start_ok;
  logic order_start;
  logic order_start_fire;
  logic fast_start;
  logic fast_data_next;
  logic fast_full_rate;
  logic frame_open;
  logic ip_id_inc;
  logic [NUM_TMPL-1:0][31:0] tmpl_seq;
  logic [NUM_TMPL-1:0] tmpl_seq_inc;
  af_tram_cmd_t tram_cmd;
  af_tram_rsp_t tram_rsp;
  af_txblk_t blk[SLOTS];
  logic [TAKE_W-1:0] blk_take;
  logic [127:0] host_tdata;
  logic [15:0] host_tkeep;
  logic host_tlast;
  logic [0:0] host_tuser;
  logic host_tvalid;
  logic host_tready;
  logic host_tx_sync;
  af_events_t events;

  af_tx_framer u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .fire            (fire),
      .tmpl_pre        (tmpl_pre),
      .head_valid      (head_valid),
      .head_order      (head_order),
      .head_idx        (QIDX_W'(0)),
      .head_start_ok   (head_start_ok),
      .fire_idx        (QIDX_W'(0)),
      .fire_pass       (1'b0),
      .order_start     (order_start),
      .order_start_fire(order_start_fire),
      .fast_start      (fast_start),
      .fast_data_next  (fast_data_next),
      .fast_full_rate  (fast_full_rate),
      .frame_open      (frame_open),
      .ip_id           (16'd0),
      .ip_id_inc       (ip_id_inc),
      .tmpl_seq        (tmpl_seq),
      .tmpl_seq_inc    (tmpl_seq_inc),
      .tram_cmd        (tram_cmd),
      .tram_rsp        (tram_rsp),
      .blk             (blk),
      .blk_take        (blk_take),
      .host_tdata      (host_tdata),
      .host_tkeep      (host_tkeep),
      .host_tlast      (host_tlast),
      .host_tuser      (host_tuser),
      .host_tvalid     (host_tvalid),
      .host_tready     (host_tready),
      .host_tx_sync    (host_tx_sync),
      .events          (events)
  );

  // Stream taker, every offered block in 40GBASE-R and one a cycle on a single lane, as the lanes
  // take them at most. Clearing take_on stands for tx_ready held low.
  logic take_on = 1'b1;

  always_comb begin
    blk_take = TAKE_W'(blk[0].valid);
    if (!take_on) begin
      blk_take = '0;
    end else if ((cfg.mode == MODE_40G) && blk[1].valid) begin
      blk_take = TAKE_W'(2);
    end
  end

  byte unsigned frame[$];
  int errors = 0;

  // The offered blocks are read at the falling edge, where they are settled, so that no simulator
  // can see a register update of the same rising edge.
  always @(negedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if ((blk_take > TAKE_W'(slot)) && blk[slot].order
          && (blk[slot].block[SYNC_W-1:0] == SYNC_DATA) && (frame.size() < LENGTH)) begin
        for (int index = 0; index < 8; index++) begin
          frame.push_back(blk[slot].block[SYNC_W+8*index+:8]);
        end
      end
    end
  end

  function automatic logic [15:0] ones_add(input logic [15:0] left, input logic [15:0] right);
    logic [16:0] sum;
    sum = {1'b0, left} + {1'b0, right};
    return sum[15:0] + 16'(sum[16]);
  endfunction

  task automatic write_line(input int line, input logic [127:0] data);
    @(negedge clk);
    tram_cmd = '0;
    tram_cmd.valid = 1'b1;
    tram_cmd.write = 1'b1;
    tram_cmd.tmpl = TMPL_W'(TMPL);
    tram_cmd.line = 4'(line);
    tram_cmd.data = data;
    @(negedge clk);
    tram_cmd = '0;
    while (!tram_rsp.done) begin
      @(negedge clk);
    end
  endtask

  // One order on the late path: pre-read, a fire that the margin defers, a wait at the head of the
  // queue and a start from the kept lines. TD_SEQ moves while the order waits when seq_moves is set.
  task automatic late_order(input logic [31:0] seq_at_fire, input logic seq_moves,
                            input int wait_cycles);
    logic [31:0] seq_at_start;
    logic [15:0] expected;
    logic [15:0] carried;
    logic [31:0] seq_sent;
    int cycles;

    seq_at_start = seq_moves ? seq_at_fire + 32'h0102_0304 : seq_at_fire;
    frame.delete();
    tmpl_seq[TMPL] = seq_at_fire;

    @(negedge clk);
    tmpl_pre.valid = 1'b1;
    tmpl_pre.tmpl  = TMPL_W'(TMPL);
    @(negedge clk);
    tmpl_pre = '0;
    @(negedge clk);
    fire.valid = 1'b1;
    fire.fid = FID_W'(5);
    fire.tmpl = TMPL_W'(TMPL);
    fire.instr = 32'h0A0B_0C0D;
    fire.price = 64'sd1000;
    fire.qty = 32'd7;
    fire.stamp = STAMP_W'(100);
    fire.start_ok = 1'b0;
    @(negedge clk);
    fire.valid = 1'b0;
    head_valid = 1'b1;
    head_order = '0;
    head_order.fid = fire.fid;
    head_order.tmpl = fire.tmpl;
    head_order.instr = fire.instr;
    head_order.price = fire.price;
    head_order.qty = fire.qty;
    head_order.stamp = fire.stamp;
    head_order.desc = cfg.desc[TMPL];
    tmpl_seq[TMPL] = seq_at_start;
    repeat (wait_cycles) @(negedge clk);
    head_start_ok = 1'b1;
    #0.5;
    if (!(order_start && fast_start)) begin
      $error("tb_tx_framer: order did not start from the kept pre-read lines");
      errors++;
    end
    @(negedge clk);
    head_valid = 1'b0;
    head_start_ok = 1'b0;
    tmpl_seq[TMPL] = seq_at_start + 1'b1;

    cycles = 0;
    while ((frame.size() < LENGTH) && (cycles < TIMEOUT_CYCLES)) begin
      @(negedge clk);
      cycles++;
    end
    repeat (8) @(negedge clk);
    if (frame.size() < LENGTH) begin
      $error("tb_tx_framer: frame not complete after %0d cycles", TIMEOUT_CYCLES);
      errors++;
      return;
    end

    seq_sent = {frame[SEQ_OFF+3], frame[SEQ_OFF+2], frame[SEQ_OFF+1], frame[SEQ_OFF]};
    expected = ones_add(~TEMPLATE_UDP_CSUM, {frame[SEQ_OFF], frame[SEQ_OFF+1]});
    expected = ~ones_add(expected, {frame[SEQ_OFF+2], frame[SEQ_OFF+3]});
    if (expected == 16'h0000) begin
      expected = 16'hFFFF;
    end
    carried = {frame[UDP_OFF+6], frame[UDP_OFF+7]};
    $display("tb_tx_framer: sequence %08h at fire, %08h sent, UDP checksum %04h, expected %04h",
             seq_at_fire, seq_sent, carried, expected);
    if (seq_sent != seq_at_start) begin
      $error("tb_tx_framer: sequence number %08h sent, %08h held at the start", seq_sent,
             seq_at_start);
      errors++;
    end
    if (carried != expected) begin
      $error("tb_tx_framer: UDP checksum %04h, expected %04h", carried, expected);
      errors++;
    end
  endtask

  task automatic late_test();
    logic [127:0] line_data;

    cfg.mode = MODE_40G;
    cfg.margin = LEN_W'(128);
    cfg.desc[TMPL].length = 9'(LENGTH);
    cfg.desc[TMPL].ip_off = 8'(IP_OFF);
    cfg.desc[TMPL].udp_off = 8'(UDP_OFF);
    cfg.desc[TMPL].patch_seq = 1'b1;
    cfg.desc[TMPL].seq_off = 8'(SEQ_OFF);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // template bytes, zero in the sequence field, the UDP checksum from TEMPLATE_UDP_CSUM
    for (int line = 0; line < LENGTH / BEAT_BYTES; line++) begin
      for (int index = 0; index < BEAT_BYTES; index++) begin
        int offset;
        offset = line * BEAT_BYTES + index;
        line_data[8*index+:8] = 8'(offset + 1);
        if ((offset >= SEQ_OFF) && (offset < SEQ_OFF + 4)) begin
          line_data[8*index+:8] = 8'h00;
        end
        if (offset == UDP_OFF + 6) begin
          line_data[8*index+:8] = TEMPLATE_UDP_CSUM[15:8];
        end
        if (offset == UDP_OFF + 7) begin
          line_data[8*index+:8] = TEMPLATE_UDP_CSUM[7:0];
        end
      end
      write_line(line, line_data);
    end

    cfg.enable = 1'b1;
    cfg.desc[TMPL].enable = 1'b1;
    repeat (4) @(negedge clk);

    late_order(32'h1111_0000, 1'b0, 2);
    late_order(32'h2222_0000, 1'b1, 1);
    late_order(32'h3333_0000, 1'b1, 4);
  endtask

  // host frames

  // What becomes of a host frame, and so which counter it moves
  typedef enum int {
    HOST_SENT,
    HOST_ABORTED,
    HOST_OVER_CAP,
    HOST_DISCARDED
  } host_fate_e;

  // A fault beat of -1 means none. Every beat from prompt_from on must be taken within
  // PROMPT_CYCLES of being offered, and -1 leaves the frame free to wait for room.
  typedef struct {
    int length;
    host_fate_e fate;
    int abort_beat;
    int keep_beat;
    int prompt_from;
  } host_frame_t;

  int host_tag = 0;
  int sending_tag = -1;
  int port_wait = 0;
  int taken_tag = -1;
  int taken_beat = -1;
  int beats_taken = 0;
  logic prompt_all = 1'b0;
  logic host_done = 1'b0;
  string step = "";

  int expected_tag[$];
  int expected_length[$];
  int expected_sent = 0;
  int expected_aborts = 0;
  int expected_over_cap = 0;
  int host_sent = 0;
  int host_aborts = 0;
  int host_over_cap = 0;
  int host_frames_left = 0;

  function automatic host_frame_t host_frame(input int length, input host_fate_e fate,
                                             input int prompt_from = -1, input int abort_beat = -1,
                                             input int keep_beat = -1);
    host_frame_t value;
    value.length = length;
    value.fate = fate;
    value.abort_beat = abort_beat;
    value.keep_beat = keep_beat;
    value.prompt_from = prompt_from;
    return value;
  endfunction

  function automatic int beat_count(input int length);
    return (length + BEAT_BYTES - 1) / BEAT_BYTES;
  endfunction

  function automatic logic [7:0] host_byte(input int tag, input int index);
    return 8'(tag * 29 + index * 3 + 1);
  endfunction

  task automatic finish_test();
    if (errors == 0) begin
      $display("tb_tx_framer: PASS");
    end else begin
      $display("tb_tx_framer: FAIL with %0d errors", errors);
    end
    $finish;
  endtask

  // Offers the frame's beats back to back from a falling edge and returns at the falling edge after
  // its last handshake, so that the next frame follows without a gap.
  task automatic send_frame(input host_frame_t host, output int longest, output int first_wait);
    int tag;
    int beats;
    int rest;

    tag = host_tag++;
    beats = beat_count(host.length);
    rest = host.length - (beats - 1) * BEAT_BYTES;
    longest = 0;
    case (host.fate)
      HOST_SENT: begin
        expected_tag.push_back(tag);
        expected_length.push_back(host.length);
        expected_sent++;
      end
      HOST_ABORTED: expected_aborts++;
      HOST_OVER_CAP: expected_over_cap++;
      default: ;
    endcase

    sending_tag = tag;
    for (int beat = 0; beat < beats; beat++) begin
      logic last;
      logic [15:0] keep;
      int waited;

      last = (beat == beats - 1);
      keep = last ? 16'((17'd1 << rest) - 1) : '1;
      if (beat == host.keep_beat) begin
        keep = !last ? (keep & ~16'h0010) : (rest >= 3) ? (keep & ~16'h0002) : 16'h0005;
      end
      for (int lane = 0; lane < BEAT_BYTES; lane++) begin
        int index;
        index = beat * BEAT_BYTES + lane;
        host_tdata[8*lane+:8] = (index < host.length) ? host_byte(tag, index) : 8'h00;
      end
      host_tkeep = keep;
      host_tlast = last;
      host_tuser = (beat == host.abort_beat);
      host_tvalid = 1'b1;

      waited = 0;
      port_wait = 0;
      while (!host_tready) begin
        @(negedge clk);
        waited++;
        port_wait = waited;
        if (waited >= HANG_CYCLES) begin
          $error("tb_tx_framer: %s: host frame %0d beat %0d not taken in %0d cycles", step, tag,
                 beat, HANG_CYCLES);
          errors++;
          finish_test();
        end
      end

      // the handshake comes at the next rising edge
      beats_taken++;
      taken_tag  = tag;
      taken_beat = beat;
      if (beat == 0) begin
        first_wait = waited;
      end
      if (waited > longest) begin
        longest = waited;
      end
      if ((prompt_all || ((host.prompt_from >= 0) && (beat >= host.prompt_from)))
          && (waited > PROMPT_CYCLES)) begin
        $error("tb_tx_framer: %s: host frame %0d beat %0d of %0d waited %0d cycles, at most %0d",
               step, tag, beat, beats, waited, PROMPT_CYCLES);
        errors++;
      end
      @(negedge clk);
    end
    host_tvalid = 1'b0;
    port_wait   = 0;
  endtask

  task automatic send(input host_frame_t host);
    int longest;
    int first_wait;
    send_frame(host, longest, first_wait);
  endtask

  // leaving frames, rebuilt from the host blocks
  byte unsigned left_bytes[$];
  logic left_open = 1'b0;
  logic host_watch = 1'b0;

  function automatic logic [31:0] fcs_of(input byte unsigned bytes[$], input int count);
    logic [31:0] crc;
    crc = '1;
    for (int index = 0; index < count; index++) begin
      crc = crc ^ 32'(bytes[index]);
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  task automatic check_left_frame();
    int tag;
    int length;
    int padded;
    logic [31:0] fcs;

    host_frames_left++;
    if (expected_tag.size() == 0) begin
      $error("tb_tx_framer: host frame of %0d bytes left, none expected", left_bytes.size());
      errors++;
      return;
    end
    tag = expected_tag.pop_front();
    length = expected_length.pop_front();
    padded = (length < PADDED_BYTES) ? PADDED_BYTES : length;
    if (left_bytes.size() != padded + FCS_BYTES) begin
      $error("tb_tx_framer: host frame %0d left with %0d bytes, expected %0d", tag,
             left_bytes.size(), padded + FCS_BYTES);
      errors++;
      return;
    end
    for (int index = 0; index < padded; index++) begin
      logic [7:0] expected;
      expected = (index < length) ? host_byte(tag, index) : 8'h00;
      if (left_bytes[index] != expected) begin
        $error("tb_tx_framer: host frame %0d byte %0d is %02h, expected %02h", tag, index,
               left_bytes[index], expected);
        errors++;
        return;
      end
    end
    fcs = fcs_of(left_bytes, padded);
    if ({left_bytes[padded+3], left_bytes[padded+2], left_bytes[padded+1], left_bytes[padded]}
        != fcs) begin
      $error("tb_tx_framer: host frame %0d has a bad FCS", tag);
      errors++;
    end
  endtask

  task automatic host_block(input logic [BLOCK_W-1:0] block);
    logic [7:0] kind;
    int count;

    kind  = block[SYNC_W+:8];
    count = -1;
    case (kind)
      BT_T0:   count = 0;
      BT_T1:   count = 1;
      BT_T2:   count = 2;
      BT_T3:   count = 3;
      BT_T4:   count = 4;
      BT_T5:   count = 5;
      BT_T6:   count = 6;
      BT_T7:   count = 7;
      default: ;
    endcase

    if (block[SYNC_W-1:0] == SYNC_DATA) begin
      if (left_open) begin
        for (int index = 0; index < 8; index++) begin
          left_bytes.push_back(block[SYNC_W+8*index+:8]);
        end
      end
    end else if (kind == BT_S0) begin
      left_open = 1'b1;
      left_bytes.delete();
    end else if (left_open && (count >= 0)) begin
      for (int index = 0; index < count; index++) begin
        left_bytes.push_back(block[SYNC_W+8+8*index+:8]);
      end
      left_open = 1'b0;
      check_left_frame();
    end
  endtask

  always @(negedge clk) begin
    if (host_watch) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if ((blk_take > TAKE_W'(slot)) && !blk[slot].order) begin
          host_block(blk[slot].block);
        end
      end
      host_sent += int'(events[CNT_HOST_TX]);
      host_aborts += int'(events[CNT_HOST_ABORT]);
      host_over_cap += int'(events[CNT_HOST_OVER_CAP]);
    end
  end

  // host test steps

  task automatic wait_stall(input int tag, input int cycles, input string what);
    int waited;
    waited = 0;
    while (!((sending_tag == tag) && (port_wait >= cycles))) begin
      @(negedge clk);
      waited++;
      if (waited >= HANG_CYCLES) begin
        $error("tb_tx_framer: %s: host frame %0d never waited for room", what, tag);
        errors++;
        finish_test();
      end
    end
  endtask

  // Lets the transmit side go once the port has stalled for HOLD_CYCLES, or once every frame of the
  // step is offered. A step that expects no stall fails in the frame that waited.
  task automatic release_on_stall(input logic by_take);
    while (!host_done && (port_wait < HOLD_CYCLES)) begin
      @(negedge clk);
    end
    if (by_take) begin
      take_on = 1'b1;
    end else begin
      cfg.enable = 1'b1;
    end
  endtask

  // Clears HOST_TX_EN while the frame waits for room and checks that the waiting beat goes within
  // ENABLE_CYCLES, then requires every later beat to go at once until the step sets it back.
  task automatic clear_enable(input int tag, input string what);
    int taken;
    int cycles;

    wait_stall(tag, STALL_CYCLES, what);
    cfg.host_tx_en = 1'b0;
    taken = beats_taken;
    cycles = 0;
    while ((beats_taken == taken) && (cycles < HOLD_CYCLES)) begin
      @(negedge clk);
      cycles++;
    end
    if (cycles > ENABLE_CYCLES) begin
      $error("tb_tx_framer: %s: beat of host frame %0d taken %0d cycles after HOST_TX_EN fell",
             what, tag, cycles);
      errors++;
    end
    prompt_all = 1'b1;
  endtask

  task automatic drain(input string what);
    int cycles;

    cfg.enable = 1'b1;
    take_on = 1'b1;
    cycles = 0;
    while (((expected_tag.size() != 0) || left_open) && (cycles < DRAIN_CYCLES)) begin
      @(negedge clk);
      cycles++;
    end
    repeat (8) @(negedge clk);
    if (expected_tag.size() != 0) begin
      $error("tb_tx_framer: %s: %0d host frames did not leave, the first is frame %0d", what,
             expected_tag.size(), expected_tag[0]);
      errors++;
      expected_tag.delete();
      expected_length.delete();
    end
    if ((host_sent != expected_sent) || (host_aborts != expected_aborts)
        || (host_over_cap != expected_over_cap)) begin
      $error(
          "tb_tx_framer: %s: HOST_TX %0d, HOST_ABORT %0d, HOST_OVER_CAP %0d, expected %0d %0d %0d",
          what, host_sent, host_aborts, host_over_cap, expected_sent, expected_aborts,
          expected_over_cap);
      errors++;
      expected_sent = host_sent;
      expected_aborts = host_aborts;
      expected_over_cap = host_over_cap;
    end
    $display("tb_tx_framer: %s: %0d host frames sent, %0d aborted, %0d over the cap", what,
             host_sent, host_aborts, host_over_cap);
    cfg.enable = 1'b0;
    host_done  = 1'b0;
    prompt_all = 1'b0;
  endtask

  // After a reset every beat up to the first tlast is dropped, uncounted and at once.
  task automatic reset_rule();
    step = "reset rule";
    if (host_tx_sync) begin
      $error("tb_tx_framer: HOST_TX_SYNC set before the first tlast");
      errors++;
    end
    send(host_frame(40, HOST_DISCARDED, 0));
    send(host_frame(10, HOST_SENT, 0));
    repeat (2) @(negedge clk);
    if (!host_tx_sync) begin
      $error("tb_tx_framer: HOST_TX_SYNC clear after the first tlast");
      errors++;
    end
    drain(step);
  endtask

  // A frame behind a waiting 2,048-byte frame fills the buffer up to its last beat, which is over
  // the cap or aborted. Its drop frees the room, so the 60-byte frame behind goes at once.
  task automatic full_last_beat(input logic abort, input string what);
    step = what;
    cfg.enable = 1'b0;
    fork
      begin
        send(host_frame(HOST_CAP, HOST_SENT));
        if (abort) begin
          send(host_frame(HOST_CAP + 2, HOST_ABORTED, -1, beat_count(HOST_CAP + 2) - 1));
        end else begin
          send(host_frame(HOST_CAP + 1, HOST_OVER_CAP));
        end
        send(host_frame(60, HOST_SENT, 0));
        host_done = 1'b1;
      end
      release_on_stall(1'b0);
    join
    drain(what);
  endtask

  // A third frame waits for room in its middle, behind two that stay. The first frame
  // leaves and its room takes the third frame up to its faulty last beat, and the 60-byte frame
  // behind must then go at once. Frame starts stand in for tx_ready here, because the framer reads
  // one more line after its stream stops, which would give the last beat room.
  task automatic fault_after_wait(input logic keep_fault, input string what);
    int third;
    int last;
    int sent;

    step = what;
    third = host_tag + 3;
    last = beat_count(1990) - 1;
    cfg.enable = 1'b0;
    fork
      begin
        send(host_frame(1000, HOST_SENT));
        send(host_frame(HOST_CAP, HOST_SENT));
        send(host_frame(60, HOST_SENT));
        if (keep_fault) begin
          send(host_frame(1990, HOST_ABORTED, -1, -1, last));
        end else begin
          send(host_frame(1990, HOST_ABORTED, -1, last));
        end
        send(host_frame(60, HOST_SENT, 0));
        host_done = 1'b1;
      end
      begin
        wait_stall(third, STALL_CYCLES, what);
        sent = host_sent;
        cfg.enable = 1'b1;
        while (host_sent == sent) begin
          @(negedge clk);
        end
        cfg.enable = 1'b0;
        release_on_stall(1'b0);
      end
    join
    drain(what);
  endtask

  // HOST_TX_EN falls while the third frame waits for room in its middle. The rest of it
  // and the frame behind are dropped at once, and after the bit is set again a frame goes at once.
  task automatic disable_in_wait(input string what);
    int third;

    step = what;
    third = host_tag + 2;
    cfg.enable = 1'b1;
    take_on = 1'b0;
    fork
      begin
        send(host_frame(HOST_CAP, HOST_SENT));
        send(host_frame(1200, HOST_SENT));
        send(host_frame(1800, HOST_DISCARDED));
        send(host_frame(60, HOST_DISCARDED, 0));
        prompt_all = 1'b0;
        cfg.host_tx_en = 1'b1;
        repeat (2) @(negedge clk);
        send(host_frame(60, HOST_SENT, 0));
        host_done = 1'b1;
      end
      clear_enable(third, what);
      release_on_stall(1'b1);
    join
    drain(what);
  endtask

  // The first-beat cases start from a buffer with three free lines, one short of a first beat, and
  // end with a 60-byte frame that must wait for room until the transmit side goes.
  task automatic fill_buffer();
    cfg.enable = 1'b0;
    send(host_frame(HOST_CAP, HOST_SENT));
    send(host_frame(2000, HOST_SENT));
  endtask

  // The frame's first beat must still go at once, since the frame before it is dropped.
  task automatic end_full();
    int longest;
    int first_wait;

    send_frame(host_frame(60, HOST_SENT), longest, first_wait);
    if (first_wait > PROMPT_CYCLES) begin
      $error("tb_tx_framer: %s: 60-byte frame waited %0d cycles for its first beat", step,
             first_wait);
      errors++;
    end
    if (longest < HOLD_CYCLES) begin
      $error("tb_tx_framer: %s: 60-byte frame waited %0d cycles, so the buffer had room", step,
             longest);
      errors++;
    end
    host_done = 1'b1;
  endtask

  task automatic first_faults(input string what);
    step = what;
    fork
      begin
        fill_buffer();
        send(host_frame(10, HOST_ABORTED, 0, 0));
        send(host_frame(10, HOST_ABORTED, 0, 0));
        send(host_frame(10, HOST_ABORTED, 0, -1, 0));
        send(host_frame(48, HOST_ABORTED, 0, -1, 0));
        send(host_frame(48, HOST_ABORTED, 0, 0));
        send(host_frame(1, HOST_ABORTED, 0, -1, 0));
        end_full();
      end
      release_on_stall(1'b0);
    join
    drain(what);
  endtask

  task automatic first_over_cap(input string what);
    step = what;
    fork
      begin
        fill_buffer();
        repeat (4) @(negedge clk);
        cfg.host_tx_cap = LEN_W'(8);
        send(host_frame(40, HOST_OVER_CAP, 0));
        send(host_frame(9, HOST_OVER_CAP, 0));
        repeat (4) @(negedge clk);
        cfg.host_tx_cap = LEN_W'(HOST_CAP);
        end_full();
      end
      release_on_stall(1'b0);
    join
    drain(what);
  endtask

  task automatic first_enable_low(input string what);
    step = what;
    fork
      begin
        fill_buffer();
        cfg.host_tx_en = 1'b0;
        send(host_frame(48, HOST_DISCARDED, 0));
        send(host_frame(10, HOST_DISCARDED, 0));
        send(host_frame(48, HOST_DISCARDED, 0, 1));
        cfg.host_tx_en = 1'b1;
        end_full();
      end
      release_on_stall(1'b0);
    join
    drain(what);
  endtask

  task automatic first_enable_falls(input string what);
    int probe;

    step  = what;
    probe = host_tag + 2;
    fork
      begin
        fill_buffer();
        send(host_frame(48, HOST_DISCARDED));
        send(host_frame(10, HOST_DISCARDED, 0));
        prompt_all = 1'b0;
        cfg.host_tx_en = 1'b1;
        repeat (2) @(negedge clk);
        end_full();
      end
      clear_enable(probe, what);
      release_on_stall(1'b0);
    join
    drain(what);
  endtask

  task automatic enable_rises(input string what);
    int probe;

    step  = what;
    probe = host_tag + 2;
    fork
      begin
        fill_buffer();
        cfg.host_tx_en = 1'b0;
        send(host_frame(64, HOST_DISCARDED, 0));
        end_full();
      end
      begin
        while (!((taken_tag == probe) && (taken_beat == 1))) begin
          @(negedge clk);
        end
        cfg.host_tx_en = 1'b1;
      end
      release_on_stall(1'b0);
    join
    drain(what);
  endtask

  // The last beat of a frame waits for room in the input register, seen as a stall of the frame
  // behind it, when HOST_TX_EN falls. The port took that beat while the bit was high, so its frame
  // is kept, and the frame behind is taken once the bit is back.
  task automatic last_beat_waits(input int length, input string what);
    int probe;
    int filler;

    step = what;
    filler = 4096 - HOST_CAP - BEAT_BYTES * (beat_count(length) - 1);
    probe = host_tag + 2;
    cfg.enable = 1'b0;
    fork
      begin
        send(host_frame(HOST_CAP, HOST_SENT));
        send(host_frame(filler, HOST_SENT));
        send(host_frame(length, HOST_SENT));
        send(host_frame(60, HOST_SENT));
        host_done = 1'b1;
      end
      begin
        wait_stall(probe + 1, STALL_CYCLES, what);
        if ((taken_tag != probe) || (taken_beat != beat_count(length) - 1)) begin
          $error("tb_tx_framer: %s: frame %0d beat %0d waits, not the last beat of frame %0d",
                 what, taken_tag, taken_beat, probe);
          errors++;
        end
        cfg.host_tx_en = 1'b0;
        repeat (STALL_CYCLES) @(negedge clk);
        cfg.host_tx_en = 1'b1;
        repeat (2) @(negedge clk);
        cfg.enable = 1'b1;
      end
    join
    drain(what);
  endtask

  // A reset in the middle of a frame. The rest of that frame is dropped by the reset rule, and the
  // frame after it is sent.
  task automatic reset_in_frame(input string what);
    int probe;

    step = what;
    probe = host_tag;
    cfg.enable = 1'b1;
    fork
      send(host_frame(700, HOST_DISCARDED));
      begin
        while (!((taken_tag == probe) && (taken_beat == 10))) begin
          @(negedge clk);
        end
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
      end
    join
    send(host_frame(100, HOST_SENT, 0));
    drain(what);
  endtask

  // Random host frames with aborts, tkeep holes and cap changes between frames, while the
  // transmit side and ENABLE come and go, so that drops rewind the ring while lines are read.
  logic random_on = 1'b0;

  task automatic random_sides();
    while (random_on) begin
      repeat ($urandom_range(300, 1)) @(negedge clk);
      take_on = ($urandom_range(3) != 0);
      cfg.enable = ($urandom_range(2) != 0);
    end
  endtask

  task automatic random_frames(input int count, input string what);
    int cap;

    step = what;
    cap = HOST_CAP;
    random_on = 1'b1;
    fork
      begin
        for (int index = 0; index < count; index++) begin
          int length;
          int beats;
          int pick;
          int abort_beat;
          int keep_beat;
          host_fate_e fate;

          if ($urandom_range(9) == 0) begin
            case ($urandom_range(
                4
            ))
              0: cap = 0;
              1: cap = 60;
              2: cap = 1000;
              3: cap = 17;
              default: cap = HOST_CAP;
            endcase
            cfg.host_tx_cap = LEN_W'(cap);
          end
          pick = $urandom_range(7);
          case (pick)
            0: length = $urandom_range(16, 1);
            1: length = $urandom_range(80, 17);
            2: length = cap;
            3: length = cap + 1;
            4: length = $urandom_range(HOST_CAP + 40, 1000);
            default: length = $urandom_range(400, 1);
          endcase
          if (length < 1) begin
            length = 1;
          end
          beats = beat_count(length);
          abort_beat = ($urandom_range(6) == 0) ? $urandom_range(beats - 1) : -1;
          keep_beat = ($urandom_range(8) == 0) ? $urandom_range(beats - 1) : -1;
          if ((abort_beat >= 0) || (keep_beat >= 0)) begin
            fate = HOST_ABORTED;
          end else if (length > cap) begin
            fate = HOST_OVER_CAP;
          end else begin
            fate = HOST_SENT;
          end
          send(host_frame(length, fate, -1, abort_beat, keep_beat));
          repeat ($urandom_range(2)) @(negedge clk);
        end
        random_on = 1'b0;
        host_done = 1'b1;
      end
      random_sides();
    join
    cfg.host_tx_cap = LEN_W'(HOST_CAP);
    drain(what);
  endtask

  task automatic host_test();
    cfg.mode = MODE_10G;
    cfg.host_tx_cap = LEN_W'(HOST_CAP);
    cfg.host_tx_en = 1'b1;
    host_watch = 1'b1;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    reset_rule();
    full_last_beat(1'b0, "last beat over the cap in a full buffer");
    full_last_beat(1'b1, "last beat aborted in a full buffer");
    fault_after_wait(1'b0, "abort after a wait for room");
    fault_after_wait(1'b1, "tkeep hole after a wait for room");
    disable_in_wait("HOST_TX_EN falls while a frame waits");
    first_faults("faults on the first beat");
    first_over_cap("cap overrun on the first beat");
    first_enable_low("HOST_TX_EN low on the first beat");
    first_enable_falls("HOST_TX_EN falls while the first beat waits");
    enable_rises("HOST_TX_EN set in the middle of a frame");
    if ($test$plusargs("extra")) begin
      last_beat_waits(10, "one-beat frame waits when HOST_TX_EN falls");
      last_beat_waits(96, "last beat waits when HOST_TX_EN falls");
      random_frames(600, "random drops while lines are read");
      reset_in_frame("reset in the middle of a frame");
    end

    if (host_frames_left != expected_sent) begin
      $error("tb_tx_framer: %0d host frames left, %0d expected", host_frames_left, expected_sent);
      errors++;
    end
  endtask

  initial begin
    string test;

    cfg = '0;
    fire = '0;
    tmpl_pre = '0;
    head_valid = 1'b0;
    head_order = '0;
    head_start_ok = 1'b0;
    tmpl_seq = '0;
    tram_cmd = '0;
    host_tdata = '0;
    host_tkeep = '0;
    host_tlast = 1'b0;
    host_tuser = '0;
    host_tvalid = 1'b0;

    if (!$value$plusargs("test=%s", test)) begin
      test = "late";
    end
    case (test)
      "late": late_test();
      "host": host_test();
      default: begin
        $error("tb_tx_framer: unknown test %s", test);
        errors++;
      end
    endcase

    finish_test();
  end

endmodule
