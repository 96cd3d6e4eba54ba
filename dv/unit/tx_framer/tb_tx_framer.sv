// TX framer testbench for 40GBASE-R orders that start from the kept pre-read lines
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
      .host_tdata      ('0),
      .host_tkeep      ('0),
      .host_tlast      (1'b0),
      .host_tuser      ('0),
      .host_tvalid     (1'b0),
      .host_tready     (host_tready),
      .host_tx_sync    (host_tx_sync),
      .events          (events)
  );

  // stream taker, every offered block
  assign blk_take = blk[1].valid ? TAKE_W'(2) : TAKE_W'(blk[0].valid);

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

  initial begin
    logic [127:0] line_data;

    cfg = '0;
    cfg.mode = MODE_40G;
    cfg.margin = LEN_W'(128);
    cfg.desc[TMPL].length = 9'(LENGTH);
    cfg.desc[TMPL].ip_off = 8'(IP_OFF);
    cfg.desc[TMPL].udp_off = 8'(UDP_OFF);
    cfg.desc[TMPL].patch_seq = 1'b1;
    cfg.desc[TMPL].seq_off = 8'(SEQ_OFF);
    fire = '0;
    tmpl_pre = '0;
    head_valid = 1'b0;
    head_order = '0;
    head_start_ok = 1'b0;
    tmpl_seq = '0;
    tram_cmd = '0;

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

    if (errors == 0) begin
      $display("tb_tx_framer: PASS");
    end else begin
      $display("tb_tx_framer: FAIL with %0d errors", errors);
    end
    $finish;
  end

endmodule
