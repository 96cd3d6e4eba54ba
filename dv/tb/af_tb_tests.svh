// Test sequences, included in the testbench top

// order-like frame with its checksums computed here, for the self-test
function automatic void make_order_like(ref byte unsigned frame[$], input int length,
                                        input int trigger_id, input int unsigned instr,
                                        input int ip_id, input bit bad_checksum);
  int unsigned sum;
  int udp_length = length - ORDER_UDP_OFF;
  build_order_template(frame, length, 0, 0);
  put_le(frame, ORDER_PRICE_OFF, trigger_id, 8);
  put_le(frame, ORDER_QTY_OFF, 10, 4);
  put_le(frame, ORDER_INSTR_OFF, instr, 4);
  put_be16(frame, ORDER_IP_OFF + 4, ip_id);
  put_be16(frame, ORDER_IP_OFF + 10, 0);
  sum = ones_sum(frame, ORDER_IP_OFF, 20);
  put_be16(frame, ORDER_IP_OFF + 10, ~sum & 16'hFFFF);
  sum = ones_sum(frame, 26, 8);
  sum = ones_sum(frame, ORDER_UDP_OFF, udp_length, sum + 17 + udp_length);
  sum = ~sum & 16'hFFFF;
  put_be16(frame, ORDER_UDP_OFF + 6,
           ((sum == 0) ? 16'hFFFF : sum) ^ (bad_checksum ? 16'h0010 : 16'h0000));
  append_fcs(frame);
endfunction

// Lane model against the loopback stand-in: encoder, scrambler, slips and the TX decoder
task automatic test_selftest();
  byte unsigned frame[$];
  int sent_orders = 0;
  int sent_host = 0;
  int frame_id;
  int no_ids[$];
  int no_ends[$];
  int bad_checksum;

  if (!$value$plusargs("BADCSUM=%d", bad_checksum)) bad_checksum = 0;
  tx_accept_lane4 = 1;
  reset_block(5, 0);
  repeat (6000) @(posedge clk);
  if (u_lane0.bit_offset != 0)
    fail($sformatf("lane 0 locked at bit %0d of the block", u_lane0.bit_offset));
  for (int i = 0; i < 48; i++) begin
    frame_id = new_frame(0);
    if (i % 3 == 0) begin
      int trigger_id = new_trigger(frame_id, 32'h100 + i);
      make_order_like(frame, 60 + 5 * i, trigger_id, 32'h100 + i, sent_orders, bad_checksum != 0);
      sent_orders++;
    end else begin
      make_host_frame(frame, 60 + 7 * i);
      append_fcs(frame);
      sent_host++;
    end
    u_lane0.send_frame(frame, frame_id, 12 + (i % 5), no_ids, no_ends);
  end
  wait_lane_idle();
  repeat (500) @(posedge clk);
  if (orders_good != sent_orders)
    fail($sformatf("%0d order-like frames looped back, %0d sent", orders_good, sent_orders));
  if (host_frames_seen != sent_host)
    fail($sformatf("%0d host-like frames looped back, %0d sent", host_frames_seen, sent_host));
  if (rx_slip_count == 0) fail("lane 0 found lock without a slip");
  foreach (frames[f])
    if (frames[f].noise_hit) fail($sformatf("frame %0d marked as hit by noise on a clean lane", f));
  tb_pcap_close();
  report_comparisons("orders_traced fcs_zlib tx_blocks pcap_frames");
  $display(
      "tb: selftest: %0d order-like and %0d host-like frames looped back, %0d slips, %0d errors",
      orders_good, host_frames_seen, rx_slip_count, error_count);
  if (error_count != 0) $fatal(1, "tb: selftest failed");
  $display("tb: PASS");
  $finish;
endtask

// The 40GBASE-R lanes against the model's marker lock, deskew and decode, with the far end's
// dealt stream looped to the TX receiver
task automatic test_selftest40();
  byte unsigned frame[$];
  int sent_orders = 0;
  int sent_host = 0;
  int frame_id;
  int no_ids[$];
  int no_ends[$];
  int unsigned status;

  reset_block(5, 0);
  dut_mode = 2;
  tx40_first = 1;
  tx40_bip_errors_expected = 1;
`ifndef AF_TB_NO_MODEL
  model_rx_only = 1;
  afm_copy_backpressure(1);
  afm_reg_write(addr(R_AM_INTERVAL), am_interval, 4'hF);
  afm_reg_write(addr(R_CTRL), 32'h4, 4'hF);
  afm_reg_write(addr(R_CTRL), 32'h5, 4'hF);
  for (int i = 0; i < 40 && (afm_status() & 32'h1FF) != 32'h1FF; i++)
  repeat (3 * am_interval) @(posedge clk);
  status = afm_status();
  if ((status & 32'h1FF) != 32'h1FF)
    fail($sformatf("model never aligns the lanes, status %h", status));
`endif
  for (int i = 0; i < 48; i++) begin
    frame_id = new_frame(0);
    if (i % 3 == 0) begin
      int trigger_id = new_trigger(frame_id, 32'h100 + i);
      make_order_like(frame, 60 + 5 * i, trigger_id, 32'h100 + i, sent_orders, 0);
      sent_orders++;
    end else begin
      make_host_frame(frame, 60 + 7 * i);
      append_fcs(frame);
      sent_host++;
    end
    u_lane0.send_frame(frame, frame_id, 12 + (i % 5), no_ids, no_ends);
    if (i == 20) u_lane0.bip_flips[2] = 1;
  end
  wait_lane_idle();
  repeat (3 * am_interval + 500) @(posedge clk);
  if (orders_good != sent_orders)
    fail($sformatf("%0d order-like frames looped back, %0d sent", orders_good, sent_orders));
  if (host_frames_seen != sent_host)
    fail($sformatf("%0d host-like frames looped back, %0d sent", host_frames_seen, sent_host));
  if (tx40_bip_errors != 1)
    fail($sformatf("TX receiver found %0d BIP errors, one was sent", tx40_bip_errors));
  if (tx40_markers < 3) fail($sformatf("TX receiver saw %0d marker rounds", tx40_markers));
  foreach (frames[f])
    if (frames[f].noise_hit) fail($sformatf("frame %0d marked as hit by noise on clean lanes", f));
`ifndef AF_TB_NO_MODEL
  begin
    int unsigned expected[int];
    expected[0] = 48;
    expected[1] = 48;
    expected[tb_reg_const(10)+2] = 1;
    for (int i = 0; i < tb_reg_const(2); i++) begin
      int unsigned want = expected.exists(i) ? expected[i] : 0;
      // lane lock losses, sync headers and block types are not part of this check
      if (i == 3 || i == 4 || (i >= 13 && i <= 17) || i >= 24) continue;
      if (afm_counter(i) != want)
        fail($sformatf("model counter %0d is %0d, expected %0d", i, afm_counter(i), want));
    end
  end
`endif
  tb_pcap_close();
  report_comparisons("orders_traced fcs_zlib tx_blocks tx_markers pcap_frames");
  $display(
      "tb: selftest 40G: %0d order-like and %0d host-like frames looped back, %0d marker rounds, lanes %0d %0d %0d %0d, skews %0d %0d %0d %0d, %0d errors",
      orders_good, host_frames_seen, tx40_markers, lane_order[0], lane_order[1], lane_order[2],
      lane_order[3], lane_skew[0], lane_skew[1], lane_skew[2], lane_skew[3], error_count);
  if (error_count != 0) $fatal(1, "tb: selftest failed");
  $display("tb: PASS");
  $finish;
endtask

// The monitor's checks for unknown outputs. FORCE_X names the port that is forced to x on the
// testbench side of the port engine: rx_slip in reset, s_axis_tx_tready after it, s_axil_rdata
// while a read's rvalid is high, or tx_block over several TX requests. Without FORCE_X nothing is
// forced and the run must pass.
task automatic test_selftest_unknown();
  string port;
  int unsigned data;

  if (!$value$plusargs("FORCE_X=%s", port)) port = "";
  if (port != "") $display("tb: selftest-unknown: x forced onto %s", port);

  // one cycle in the middle of reset
  if (port == "rx_slip") begin
    fork
      begin
        repeat (3) after_edge();
        force rx_slip = 'x;
        after_edge();
        release rx_slip;
      end
    join_none
  end
  reset_block(5, 1);

  if (port == "s_axis_tx_tready") begin
    force s_axis_tx_tready = 1'bx;
    repeat (2) after_edge();
    release s_axis_tx_tready;
  end
  reg_expect(addr(R_ID), tb_reg_const(0), "ID");

  if (port == "s_axil_rdata") begin
    force s_axil_rdata = 'x;
    reg_read(addr(R_VERSION), data);
    release s_axil_rdata;
  end
  reg_expect(addr(R_VERSION), tb_reg_const(1), "VERSION");

  if (port == "tx_block") begin
    force tx_block = 'x;
    repeat (8) after_edge();
    release tx_block;
  end

  repeat (200) after_edge();
  finish_test("reset_cycles tx_handshake");
endtask

// One triggering message gives one good order
task automatic test_smoke();
  feed_frame frame;
  int frame_id;

  bring_up(64);
  arm(32'h0000_1234);
  frame = new_feed(0);
  frame.add_filler(24);
  frame.add_trigger(32'h1234, 0, 50);
  frame_id = send_feed(frame);
  count_feed(frame);
  drain();
  if (orders_good != 1 || orders_killed != 0) begin
    fail($sformatf(
         "smoke: %0d good and %0d killed orders, expected one good", orders_good, orders_killed));
  end
  foreach (latencies[i]) begin
    $display("tb: smoke latency %0d cycles", latencies[i]);
    compared_one(CMP_LATENCY_TARGET);
    if (latencies[i] > 16) fail($sformatf("latency %0d cycles over 16", latencies[i]));
  end
  if (latencies.size() != 1) fail("no latency measured for the smoke order");
  finish_test("orders_good verdicts copies latency_target trigger_cycles pcap_frames");
endtask


//----------------------------------------------------------------------------------------------
// helpers
//----------------------------------------------------------------------------------------------

// 0 no order, 1 good order, 2 killed order
function automatic int outcome(int id);
  if (!triggers.exists(id) || triggers[id].orders == 0) return 0;
  return triggers[id].killed ? 2 : 1;
endfunction

function automatic void expect_outcome(int id, int allowed_mask, string label);
  int seen = outcome(id);
  string names[3] = '{"no order", "a good order", "a killed order"};
  if (((allowed_mask >> seen) & 1) == 0)
    fail($sformatf("%s: trigger %0d gave %s", label, id, names[seen]));
  else $display("tb: %s: %s", label, names[seen]);
endfunction

localparam int NONE = 1;
localparam int GOOD = 2;
localparam int KILLED = 4;

// one frame with a trigger after the given filler, and more filler after it
function automatic int trigger_frame(input int unsigned instr, input int head_bytes,
                                     input int tail_bytes, output int frame_id,
                                     input int channel = 0);
  feed_frame frame = new_feed(channel);
  int id;
  if (head_bytes > 0) frame.add_filler(head_bytes);
  frame.add_trigger(instr, 0, 50);
  if (tail_bytes > 0) frame.add_filler(tail_bytes);
  frame_id = send_feed(frame);
  count_feed(frame);
  id = next_trigger - 1;
  return id;
endfunction

task automatic await_order(input int id, input int limit = 3000);
  for (int i = 0; i < limit && triggers[id].orders == 0; i++) @(posedge clk);
endtask

task automatic settle(input int cycles = 300);
  wait_lane_idle();
  repeat (cycles) @(posedge clk);
endtask

// CANCEL, TRIG_BAD and QUEUE_FULL moved by the given amounts since counter_delta_start. A negative
// cancels or trig_bad leaves that counter free and asks for the given sum of the two instead.
task automatic check_fire_outcomes(input string label, input int cancels, input int trig_bad,
                                   input int queue_full, input int cancels_or_trig_bad = -1);
  int unsigned cancel_delta;
  int unsigned trig_bad_delta;
  int unsigned queue_full_delta;
  read_counters();
  cancel_delta = counter_delta(tb_reg_const(13));
  trig_bad_delta = counter_delta(tb_reg_const(14));
  queue_full_delta = counter_delta(tb_reg_const(15));
  compared_one(CMP_FIRE_OUTCOMES);
  if ((cancels >= 0 && cancel_delta != cancels) || (trig_bad >= 0 && trig_bad_delta != trig_bad)
      || queue_full_delta != queue_full
      || (cancels_or_trig_bad >= 0 && cancel_delta + trig_bad_delta != cancels_or_trig_bad)) begin
    fail($sformatf(
         "%s: CANCEL, TRIG_BAD and QUEUE_FULL moved by %0d, %0d and %0d",
         label,
         cancel_delta,
         trig_bad_delta,
         queue_full_delta
         ));
  end
endtask

task automatic counter_delta_start();
  read_counters();
  for (int i = 0; i < 64; i++) counter_base[i] = counter_value[i];
endtask

function automatic int unsigned counter_delta(int index);
  return counter_value[index] - counter_base[index];
endfunction

//----------------------------------------------------------------------------------------------
// orders sent and killed for every cause
//----------------------------------------------------------------------------------------------

task automatic test_kill();
  feed_frame frame;
  int frame_id;
  int id;
  int ids[$];
  int unsigned instr = 32'h2000;
  byte unsigned host[$];

  // With the 40GBASE-R margin of 128 bytes a 128-byte order waits for the end of its frame, so
  // the cases that must start before the fault take a 256-byte template there.
  bring_up((mode == 2) ? 256 : 128);

  // FCS
  arm(instr);
  frame = new_feed(0);
  frame.add_filler(16);
  frame.add_trigger(instr, 0, 50);
  frame.bad_fcs = 1;
  void'(send_feed(frame));
  id = next_trigger - 1;
  settle();
  expect_outcome(id, KILLED | NONE, "bad FCS");
  instr++;

  // PCS poison in the last block, after the order has started
  arm(instr);
  frame = new_feed(0);
  frame.add_filler(16);
  frame.add_trigger(instr, 0, 50);
  frame.add_filler(60);
  frame.build();
  u_lane0.fault_byte = frame.bytes.size() - 2;
  u_lane0.fault_kind = 5;
  void'(send_feed(frame, 1));
  id = next_trigger - 1;
  settle();
  expect_outcome(id, KILLED, "PCS poison after start");
  instr++;

  // PCS poison behind a deferred order. The fault comes after the trigger fields, so it may stop
  // the fire (TRIG_BAD) or cancel the order, but not both.
  counter_delta_start();
  arm(instr);
  frame = new_feed(0);
  frame.add_trigger(instr, 0, 50);
  frame.add_filler(300);
  frame.build();
  u_lane0.fault_byte = 90;
  u_lane0.fault_kind = 5;
  void'(send_feed(frame, 1));
  id = next_trigger - 1;
  settle();
  expect_outcome(id, NONE, "PCS poison, deferred order cancelled");
  check_fire_outcomes("PCS poison behind a deferred order", -1, -1, 0, 1);
  instr++;

  // lock loss mid-frame, then relock
  arm(instr);
  frame = new_feed(0);
  frame.add_trigger(instr, 0, 50);
  frame.add_filler(400);
  frame.build();
  // 40 bad headers in a row hold 16 in one window of 64 wherever the window starts
  u_lane0.fault_byte   = 120;
  u_lane0.fault_kind   = 6;
  u_lane0.burst_length = (mode == 2) ? 40 : 24;
  void'(send_feed(frame, 1));
  id = next_trigger - 1;
  settle();
  wait_lock();
  expect_outcome(id, NONE | KILLED, "lock loss mid-frame");
  read_counters();
  if (counter_value[13] + counter_value[14] + counter_value[15] + counter_value[16] == 0) begin
    fail("header burst did not lose lock");
  end
  instr++;
  arm(instr);
  id = trigger_frame(instr, 24, 0, frame_id);
  settle();
  expect_outcome(id, GOOD, "trigger after relock");
  instr++;

  // length longer and shorter than the IP header says
  arm(instr);
  frame = new_feed(0);
  frame.add_filler(16);
  frame.add_trigger(instr, 0, 50);
  frame.extra_tail = 8;
  void'(send_feed(frame, 1));
  id = next_trigger - 1;
  settle();
  expect_outcome(id, KILLED | NONE, "frame longer than its IP length");
  instr++;
  arm(instr);
  frame = new_feed(0);
  frame.add_filler(16);
  frame.add_trigger(instr, 0, 50);
  frame.add_filler(16);
  frame.ip_length_delta = 8;
  void'(send_feed(frame, 1));
  id = next_trigger - 1;
  settle();
  expect_outcome(id, KILLED | NONE, "frame shorter than its IP length");
  instr++;

  // giant
  reg_write(addr(R_MAX_FRAME), 200);
  arm(instr);
  frame = new_feed(0);
  frame.add_filler(40);
  frame.add_trigger(instr, 0, 50);
  frame.add_filler(200);
  void'(send_feed(frame, 1));
  id = next_trigger - 1;
  settle();
  expect_outcome(id, KILLED | NONE, "giant");
  reg_write(addr(R_MAX_FRAME), tb_reg_const(5));
  instr++;

  // bad IP header checksum and a runt, where no order may start
  arm(instr);
  frame = new_feed(0);
  frame.add_filler(16);
  frame.add_trigger(instr, 0, 50);
  frame.bad_ip_checksum = 1;
  void'(send_feed(frame, 1));
  id = next_trigger - 1;
  settle();
  expect_outcome(id, NONE, "bad IP header checksum");
  frame = new_feed(0);
  frame.add_trigger(instr, 0, 50);
  frame.cut_last_message = 12;
  frame.pad_to = 56;
  void'(send_feed(frame, 1));
  id = next_trigger - 1;
  settle();
  expect_outcome(id, NONE, "runt");
  instr++;

  // deferred order on a frame with a bad FCS starts before the FCS and is killed
  arm(instr);
  frame = new_feed(0);
  frame.add_trigger(instr, 0, 50);
  frame.add_filler(300);
  frame.bad_fcs = 1;
  void'(send_feed(frame));
  id = next_trigger - 1;
  settle();
  expect_outcome(id, KILLED, "deferred order on a bad FCS");
  instr++;

  // cancel: ENABLE cleared while an order waits, the frame long enough to be open then in 40G
  counter_delta_start();
  arm(instr);
  frame = new_feed(0);
  frame.add_trigger(instr, 0, 50);
  frame.add_filler((mode == 2) ? 1400 : 600);
  frame_id = send_feed(frame, 1);
  id = next_trigger - 1;
  while (triggers[id].done_cycle < 0) @(posedge clk);
  repeat (20) @(posedge clk);
  reg_write(addr(R_CTRL), (mode << 1) | CTRL_HOST_TX_EN);
  settle();
  expect_outcome(id, NONE, "order cancelled by clearing ENABLE");
  check_fire_outcomes("ENABLE cleared behind a waiting order", 1, 0, 0);
  enable();
  instr++;

  // deferred start on a good frame
  arm(instr);
  id = trigger_frame(instr, 0, 500, frame_id);
  settle();
  expect_outcome(id, GOOD, "deferred start");
  if (triggers[id].done_cycle >= 0 && triggers[id].start_cycle - triggers[id].done_cycle <= 16) begin
    fail("deferred order started at once");
  end
  instr++;

  // queue full: ten deferred triggers in one frame, eight fit
  counter_delta_start();
  frame = new_feed(0);
  for (int i = 0; i < 10; i++) begin
    arm(instr + i);
    frame.add_trigger(instr + i, 0, 50);
  end
  frame.add_filler(900);
  void'(send_feed(frame));
  ids.delete();
  for (int i = 0; i < 10; i++) ids.push_back(next_trigger - 10 + i);
  settle(1500);
  for (int i = 0; i < 10; i++)
    expect_outcome(ids[i], (i < 8) ? GOOD : NONE, $sformatf("queue full, trigger %0d", i));
  check_fire_outcomes("queue full", 0, 0, 2);
  instr += 10;

  // two orders from one frame
  arm(instr);
  arm(instr + 1);
  frame = new_feed(0);
  frame.add_filler(16);
  frame.add_trigger(instr, 0, 50);
  frame.add_trigger(instr + 1, 0, 50);
  void'(send_feed(frame));
  settle();
  expect_outcome(next_trigger - 2, GOOD, "first of two orders");
  expect_outcome(next_trigger - 1, GOOD, "second of two orders");
  instr += 2;

  // an order behind a host frame
  arm(instr);
  make_host_frame(host, 1400);
  fork
    host_send(host);
  join_none
  while (!tx_in_frame) @(posedge clk);
  id = trigger_frame(instr, 16, 0, frame_id);
  settle(800);
  expect_outcome(id, GOOD, "order behind a host frame");
  if (host_frames_seen != 1) fail($sformatf("%0d host frames sent, expected 1", host_frames_seen));

  // the model holds a cancel as sure only outside 40GBASE-R
  finish_test({
              "orders_good orders_killed verdict_killed host_frames fire_outcomes",
              (mode == 2) ? "" : " cancels"
              });
endtask

// a good order and a killed one, the short form of the kill test
task automatic test_kill_smoke();
  feed_frame frame;
  int frame_id;
  int id;

  bring_up(256);
  arm(32'h2100);
  id = trigger_frame(32'h2100, 16, 0, frame_id);
  settle();
  expect_outcome(id, GOOD, "good order");
  arm(32'h2101);
  frame = new_feed(0);
  frame.add_trigger(32'h2101, 0, 50);
  frame.add_filler(300);
  frame.bad_fcs = 1;
  void'(send_feed(frame));
  id = next_trigger - 1;
  settle();
  expect_outcome(id, KILLED, "deferred order on a bad FCS");
  finish_test("orders_good orders_killed verdict_killed");
endtask

//----------------------------------------------------------------------------------------------
// latency at every TX request phase
//----------------------------------------------------------------------------------------------

task automatic test_latency();
  int frame_id;
  int id;
  int count = 96;
  longint minimum = 1 << 30;
  longint maximum = 0;
  longint last = 0;
  longint latency;
  int unsigned data;
  int period = (mode == 1) ? 128 : 64;
  int histogram[32];
  bit [7:0] phases;
  string line = "";

  bring_up(60);
  for (int i = 0; i < count; i++) arm(32'h3000 + i);
  for (int i = 0; i < count; i++) begin
    id = trigger_frame(32'h3000 + i, 8 * $urandom_range(4, 0), 0, frame_id);
    wait_lane_idle();
    await_order(id);
    settle(40 + $urandom_range(period - 1, 0));
    tx_credit = real'($urandom_range(999, 0)) / 1000.0;
    if (outcome(id) != 1) begin
      fail($sformatf("latency trigger %0d gave no good order", id));
      continue;
    end
    latency = triggers[id].start_cycle - triggers[id].done_cycle;
    if (latency >= 0 && latency < 32) histogram[latency]++;

    // TX request phase: cycles from the completing block to the next request
    foreach (tx_request_cycles[r]) begin
      if (tx_request_cycles[r] >= triggers[id].done_cycle) begin
        if (tx_request_cycles[r] - triggers[id].done_cycle < 8)
          phases[tx_request_cycles[r]-triggers[id].done_cycle] = 1;
        break;
      end
    end
    if (latency < minimum) minimum = latency;
    if (latency > maximum) maximum = latency;
    last = latency;
    compared_one(CMP_LATENCY_TARGET);
    if (latency > 16) fail($sformatf("latency %0d cycles over the target of 16", latency));
  end
  $display(
      "tb: latency %s over %0d orders at random TX request phases: min %0d, max %0d cycles (target 16)",
      mode_name(), count, minimum, maximum);
  foreach (histogram[i])
    if (histogram[i] != 0) line = {line, $sformatf(" %0d:%0d", i, histogram[i])};
  $display("tb: latency histogram (cycles:orders)%s, TX request phases seen %b", line, phases);
  if (phases != ((mode == 1) ? 8'b011 : 8'b111))
    fail("latency not measured at every TX request phase");
  check_latency_final(last, minimum, maximum, count);
  finish_test("orders_good latency_target latency_ports latency_regs");
endtask

// With the lanes in step (SKEW=0), LANE_STAGGER gives every lane a new random phase within its
// block period every 4 orders. Only some phases make the read-out pair a block with one that
// arrived later, so that the two slots of a beat carry different stamps, and no setup that we
// tried gave them in every run, so we go through many.
task automatic latency_lane_stagger(input int order);
  if (!$test$plusargs("LANE_STAGGER") || order % 4 != 0) return;
  @(posedge clk);
  #0.1;
  u_lane0.credit = u_lane0.chance();
  u_lane1.credit = u_lane1.chance();
  u_lane2.credit = u_lane2.chance();
  u_lane3.credit = u_lane3.chance();
endtask

// The latency registers after each order, against the count from the ports. The trigger cycle of
// the testbench is the latest arrival up to the completing block, which is the stamp that the
// completing slot must carry, so the registers must match it exactly.
task automatic check_latency_registers(input int id, input longint latency, input longint minimum,
                                       input longint maximum, input int orders,
                                       inout int mismatches);
  int unsigned data[4];
  reg_read(addr(R_LAT_LAST), data[0]);
  reg_read(addr(R_LAT_MIN), data[1]);
  reg_read(addr(R_LAT_MAX), data[2]);
  reg_read(addr(R_LAT_COUNT), data[3]);
  compared_one(CMP_LATENCY_PORTS, 4);
  if (data[0] != latency || data[1] != minimum || data[2] != maximum || data[3] != orders) begin
    mismatches++;
    fail($sformatf(
         "latency registers after trigger %0d (PCS lane %0d): LAT_LAST %0d, LAT_MIN %0d, LAT_MAX %0d, LAT_COUNT %0d, measured %0d, %0d, %0d over %0d orders",
         id,
         triggers[id].done_lane,
         data[0],
         data[1],
         data[2],
         data[3],
         latency,
         minimum,
         maximum,
         orders
         ));
  end
endtask

// the latency registers at the end of a latency test, against the count from the ports
task automatic check_latency_final(input longint last, input longint minimum, input longint maximum,
                                   input int count);
  int unsigned data;
  compared_one(CMP_LATENCY_PORTS, 4);
  reg_read(addr(R_LAT_LAST), data);
  if (data != last) fail($sformatf("LAT_LAST %0d, measured %0d", data, last));
  reg_read(addr(R_LAT_MIN), data);
  if (data != minimum) fail($sformatf("LAT_MIN %0d, measured %0d", data, minimum));
  reg_read(addr(R_LAT_MAX), data);
  if (data != maximum) fail($sformatf("LAT_MAX %0d, measured %0d", data, maximum));
  reg_read(addr(R_LAT_COUNT), data);
  if (data != count) fail($sformatf("LAT_COUNT %0d, orders %0d", data, count));
endtask

//----------------------------------------------------------------------------------------------
// 40GBASE-R latency: every TX request phase with the completing block on each PCS lane, the
// latest lane the whole skew behind, and marker rounds due on TX
//----------------------------------------------------------------------------------------------

task automatic test_latency40();
  int frame_id;
  int id;
  int count;
  longint minimum = 1 << 30;
  longint maximum = 0;
  longint last = 0;
  longint latency;
  int unsigned data;
  bit [2:0] phases[4];
  int marker_next = 0;
  bit marker_round;
  int histogram[32];
  int register_mismatches = 0;
  string line = "";

  if (!$value$plusargs("FRAMES=%d", count)) count = 240;
  bring_up(60);
  for (int i = 0; i < count; i++) arm(32'h3000 + i);
  for (int i = 0; i < count; i++) begin
    int phase = -1;
    latency_lane_stagger(i);
    id = trigger_frame(32'h3000 + i, $urandom_range(1, 0) ? 0 : 8 + 4 * $urandom_range(12, 0), 0,
                       frame_id);
    wait_lane_idle();
    await_order(id);
    settle(40 + $urandom_range(63, 0));
    tx_credit = real'($urandom_range(999, 0)) / 1000.0;
    if (outcome(id) != 1) begin
      fail($sformatf("latency trigger %0d gave no good order", id));
      continue;
    end
    latency = triggers[id].start_cycle - triggers[id].done_cycle;
    if (latency >= 0 && latency < 32) histogram[latency]++;
    foreach (tx_request_cycles[r]) begin
      if (tx_request_cycles[r] >= triggers[id].done_cycle) begin
        phase = tx_request_cycles[r] - triggers[id].done_cycle;
        break;
      end
    end
    if (phase >= 0 && phase < 3 && triggers[id].done_lane >= 0)
      phases[triggers[id].done_lane][phase] = 1;
    marker_round = 0;
    foreach (tx40_marker_cycles[c]) begin
      if (tx40_marker_cycles[c] >= triggers[id].done_cycle && tx40_marker_cycles[c] <= triggers[id].start_cycle) begin
        marker_round = 1;
      end
    end
    marker_next += marker_round;
    if (latency < minimum) minimum = latency;
    if (latency > maximum) maximum = latency;
    last = latency;
    compared_one(CMP_LATENCY_TARGET);
    if (latency > 16) begin
      fail($sformatf(
           "latency %0d cycles over the target of 16 (trigger cycle %0d, completing block on PCS lane %0d, TX phase %0d, %s TX marker round)",
           latency,
           triggers[id].done_cycle,
           triggers[id].done_lane,
           phase,
           marker_round ? "after a" : "no"
           ));
    end
    check_latency_registers(id, latency, minimum, maximum, i + 1, register_mismatches);
  end
  $display(
      "tb: latency 40G over %0d orders: min %0d, max %0d cycles (target 16), %0d with a TX marker round before the start",
      count, minimum, maximum, marker_next);
  foreach (histogram[i])
    if (histogram[i] != 0) line = {line, $sformatf(" %0d:%0d", i, histogram[i])};
  $display(
      "tb: latency histogram (cycles:orders)%s, TX phases per PCS lane %b %b %b %b, skews %0d %0d %0d %0d",
      line, phases[0], phases[1], phases[2], phases[3], lane_skew[0], lane_skew[1], lane_skew[2],
      lane_skew[3]);
  foreach (phases[l])
    if (phases[l] != 3'b111)
      fail($sformatf(
           "latency not measured at every TX phase with the completing block on PCS lane %0d", l));
  if (marker_next == 0) fail("no order had a TX marker round between its trigger and its start");
  $display("tb: latency registers checked after each of %0d orders, %0d mismatches", count,
           register_mismatches);
  check_latency_final(last, minimum, maximum, count);
  finish_test("orders_good latency_target latency_ports latency_regs");
endtask

//----------------------------------------------------------------------------------------------
// 40GBASE-R latency of orders that start at once
//----------------------------------------------------------------------------------------------

// A 256-byte template (F = 264) and at most 132 bytes of frame after the trigger fields keep
// R + M <= F at the fire with the reset margin, so the speculation rule lets every order start
// at once. We count R from the end of the trigger fields, which bounds R at the fire from above.
// Two triggers in three are timed to complete a few cycles before a TX marker round is due.
task automatic test_latency_fast40();
  localparam int TEMPLATE_LENGTH = 256;
  localparam int ORDER_BYTES = TEMPLATE_LENGTH + 8;
  int count;
  int id;
  int head;
  int tail;
  int rest;
  int rest_least = 1 << 30;
  int rest_most = 0;
  int unsigned margin;
  int unsigned data;
  longint minimum = 1 << 30;
  longint maximum = 0;
  longint last = 0;
  longint latency;
  longint sent_cycle;
  longint round_before;
  real delay_base = -1.0;
  real marker_period = real'(am_interval + 1) / tx_rate;
  bit [2:0] phases[4];
  bit [2:0] next_phases[4];
  int marker_met = 0;
  int marker_next = 0;
  int timed = 0;
  bit marker_between;
  bit marker_before;
  int histogram[32];
  int next_histogram[32];
  int register_mismatches = 0;
  string line = "";
  string next_line = "";
  feed_frame frame;

  if (mode != 2) begin
    fail("the latency-fast test runs in 40GBASE-R only");
    $fatal(1, "tb: latency-fast needs MODE=2");
  end
  if (!$value$plusargs("FRAMES=%d", count)) count = 480;
  bring_up(TEMPLATE_LENGTH);
  reg_read(addr(R_MARGIN_40G), margin);
  for (int i = 0; i < count; i++) arm(32'h3400 + i);

  for (int i = 0; i < count; i++) begin
    int phase = -1;
    int message;

    latency_lane_stagger(i);
    settle(20 + $urandom_range(63, 0));
    tx_credit = real'($urandom_range(999, 0)) / 1000.0;
    if (tx_in_frame) fail($sformatf("TX busy before latency trigger %0d", i));

    head = $urandom_range(1, 0) ? 0 : 8 + 4 * $urandom_range(12, 0);
    case ($urandom_range(
        2, 0
    ))
      0: tail = 0;
      1: tail = 8 + $urandom_range(123, 0);
      default: tail = ORDER_BYTES - margin - 4;
    endcase
    frame = new_feed(0);
    if (head > 0) frame.add_filler(head);
    frame.add_trigger(32'h3400 + i, 0, 50);
    message = frame.messages.size() - 1;
    if (tail > 0) frame.add_filler(tail);
    frame.build();

    // Send so that the next TX marker round falls 2 to 16 cycles after the completing block,
    // from the delay between send and completing block that the last order showed.
    if (i % 3 != 0 && delay_base >= 0.0) begin
      real marker_at = real'(cycle) + real'(am_interval - tx40_rounds + 1) / tx_rate;
      real send_at = marker_at - delay_base - real'(frame.fields_end[message]) / 12.5 - real'($urandom_range(
          16, 2
      ));
      while (send_at < real'(cycle)) send_at += marker_period;
      while (real'(cycle) < send_at) @(posedge clk);
      timed++;
    end

    sent_cycle = cycle;
    void'(send_feed(frame));
    count_feed(frame);
    id   = next_trigger - 1;
    rest = frame.bytes.size() - frame.fields_end[message];
    if (rest < rest_least) rest_least = rest;
    if (rest > rest_most) rest_most = rest;
    if (rest + margin > ORDER_BYTES) begin
      fail($sformatf(
           "latency trigger %0d leaves %0d bytes after its fields, so the rule may defer it",
           id,
           rest
           ));
    end

    wait_lane_idle();
    await_order(id);
    if (outcome(id) != 1) begin
      fail($sformatf("latency trigger %0d gave no good order", id));
      continue;
    end
    delay_base = real'(triggers[id].done_cycle - sent_cycle) - real'(frame.fields_end[message]) / 12.5;
    latency = triggers[id].start_cycle - triggers[id].done_cycle;
    if (latency >= 0 && latency < 32) histogram[latency]++;

    // TX phase, and the round before the start round (rounds reach tx_block a cycle after their request)
    round_before = -1;
    foreach (tx_request_cycles[r]) begin
      if (phase < 0 && tx_request_cycles[r] >= triggers[id].done_cycle)
        phase = tx_request_cycles[r] - triggers[id].done_cycle;
      if (tx_request_cycles[r] + 1 < triggers[id].start_cycle)
        round_before = tx_request_cycles[r] + 1;
    end
    if (phase >= 0 && phase < 3 && triggers[id].done_lane >= 0)
      phases[triggers[id].done_lane][phase] = 1;

    marker_between = 0;
    marker_before  = 0;
    foreach (tx40_marker_cycles[c]) begin
      if (tx40_marker_cycles[c] >= triggers[id].done_cycle && tx40_marker_cycles[c] <= triggers[id].start_cycle)
        marker_between = 1;
      if (tx40_marker_cycles[c] == round_before && round_before >= triggers[id].done_cycle)
        marker_before = 1;
    end
    marker_met += marker_between;
    if (marker_before) begin
      marker_next++;
      if (latency >= 0 && latency < 32) next_histogram[latency]++;
      if (phase >= 0 && phase < 3 && triggers[id].done_lane >= 0)
        next_phases[triggers[id].done_lane][phase] = 1;
    end

    if (latency < minimum) minimum = latency;
    if (latency > maximum) maximum = latency;
    last = latency;
    compared_one(CMP_LATENCY_TARGET);
    if (latency > 16) begin
      fail($sformatf(
           "latency %0d cycles over the target of 16 (trigger %0d completed in cycle %0d on PCS lane %0d, %0d bytes after its fields, TX phase %0d, %s)",
           latency,
           id,
           triggers[id].done_cycle,
           triggers[id].done_lane,
           rest,
           phase,
           marker_before ? "a TX marker round just before the start" : marker_between ? "a TX marker round before the start" : "no TX marker round"
           ));
    end
    check_latency_registers(id, latency, minimum, maximum, i + 1, register_mismatches);
  end

  foreach (histogram[i])
    if (histogram[i] != 0) line = {line, $sformatf(" %0d:%0d", i, histogram[i])};
  foreach (next_histogram[i])
    if (next_histogram[i] != 0)
      next_line = {next_line, $sformatf(" %0d:%0d", i, next_histogram[i])};
  $display(
      "tb: latency 40G of orders that start at once, over %0d orders: min %0d, max %0d cycles (target 16)",
      count, minimum, maximum);
  $display(
      "tb: %0d orders with a TX marker round between the completing block and the start, %0d with it in the round just before the start (%0d timed for one)",
      marker_met, marker_next, timed);
  $display(
      "tb: latency histogram (cycles:orders)%s, TX phases per PCS lane %b %b %b %b, skews %0d %0d %0d %0d",
      line, phases[0], phases[1], phases[2], phases[3], lane_skew[0], lane_skew[1], lane_skew[2],
      lane_skew[3]);
  $display(
      "tb: latency histogram with a TX marker round just before the start (cycles:orders)%s, TX phases per PCS lane %b %b %b %b",
      next_line, next_phases[0], next_phases[1], next_phases[2], next_phases[3]);
  $display("tb: bytes after the trigger fields %0d to %0d, margin %0d, F %0d", rest_least,
           rest_most, margin, ORDER_BYTES);
  $display("tb: latency registers checked after each of %0d orders, %0d mismatches", count,
           register_mismatches);
  foreach (phases[l])
    if (phases[l] != 3'b111)
      fail($sformatf(
           "latency not measured at every TX phase with the completing block on PCS lane %0d", l));
  if (marker_next < count / 8)
    fail($sformatf(
         "only %0d of %0d orders had a TX marker round just before the start", marker_next, count));
  if ((next_phases[0] | next_phases[1] | next_phases[2] | next_phases[3]) != 3'b111) begin
    fail("orders with a TX marker round just before the start not seen at every TX phase");
  end
  check_latency_final(last, minimum, maximum, count);
  finish_test("orders_good latency_target latency_ports latency_regs");
endtask

//----------------------------------------------------------------------------------------------
// 40GBASE-R corner cases
//----------------------------------------------------------------------------------------------

task automatic corner40(inout int unsigned instr);
  feed_frame frame;
  int frame_id;
  int id;
  int closing;
  int least = 0;

  // a terminate followed by a start in the next block, with the pair at every PCS lane
  counter_delta_start();
  for (int length = 64; length < 96; length++) begin
    frame = new_feed(7);
    frame.add_filler(length - 54);
    void'(send_feed(frame, 0, 1));
    count_feed(frame);
    if (frame.bytes.size() != length)
      fail($sformatf("boundary sweep frame of %0d bytes", frame.bytes.size()));
  end
  settle(200);
  read_counters();
  if (counter_delta(1) != 32 || counter_delta(2) != 0) begin
    fail($sformatf(
         "terminate-start sweep: RX_PASS %0d and RX_FAIL %0d of 32 frames",
         counter_delta(
             1
         ),
         counter_delta(
             2
         )
         ));
  end

  // a start that closes a frame without its terminate, the new frame's data in the next block
  for (int k = 0; k < 8; k++) begin
    frame = new_feed(8);
    frame.add_filler(64 + 8 * k - 54);
    frame.build();
    u_lane0.fault_byte = 0;
    u_lane0.fault_kind = 8;
    closing = send_feed(frame, 1, 0);
    arm(instr);
    id = trigger_frame(instr, 8 * (k % 3), 0, frame_id);
    settle(150);
    expect_outcome(id, GOOD, $sformatf(
                   "trigger in the frame whose start closed an errored one, shift %0d", k));
    instr++;
  end

  // long frames with late triggers, so that marker rounds arrive inside frames
  for (int i = 0; i < 6; i++) begin
    arm(instr);
    id = trigger_frame(instr, 1400, 24, frame_id);
    settle(100);
    expect_outcome(id, GOOD, "trigger late in a 1,500-byte frame");
    instr++;
  end

  // lock loss mid-frame on the least skewed lane, which comes back 32 blocks later
  foreach (lane_skew[k]) if (lane_skew[k] < lane_skew[least]) least = k;
  arm(instr);
  frame = new_feed(0);
  frame.add_trigger(instr, 0, 50);
  frame.add_filler(1000);
  frame_id = send_feed(frame);
  id = next_trigger - 1;
  counter_delta_start();
  wait_lane_in_frame(least, frame_id);
  lane_burst(least, 40, 32);
  lane_skew[least] += 32;
  settle();
  wait_lock();
  expect_outcome(id, NONE | KILLED, "lock loss mid-frame");
  if (!frame_is_bad(frame_id)) fail("the header burst missed the frame");
  read_counters();
  if (counter_delta(13 + least) != 1)
    fail($sformatf(
         "LOCK_LOSS[%0d] moved by %0d after a header burst", least, counter_delta(13 + least)));
  if (counter_delta(19) == 0) fail("ALIGN_LOSS did not move after a lane lost lock");
  instr++;
  arm(instr);
  id = trigger_frame(instr, 24, 0, frame_id);
  settle();
  expect_outcome(id, GOOD, "trigger after relock with 32 more blocks of skew");
  instr++;

  // two invalid headers in one read-out pair, then two lanes losing signal in the same cycle
  arm(instr);
  frame = new_feed(0);
  frame.add_filler(16);
  frame.add_trigger(instr, 0, 50);
  frame.add_filler(200);
  frame.build();
  u_lane0.fault_byte = 100;
  u_lane0.fault_kind = 5;
  u_lane0.fault_pair = 1;
  counter_delta_start();
  void'(send_feed(frame, 1));
  id = next_trigger - 1;
  settle();
  expect_outcome(id, NONE | KILLED, "two invalid headers in one beat");
  read_counters();
  if (counter_delta(3) != 2)
    fail($sformatf("SYNC_HDR moved by %0d for two invalid headers in one beat", counter_delta(3)));
  instr++;
  // both lanes' last blocks in the same cycle, so that both time out together
  counter_delta_start();
  u_lane3.credit = u_lane1.credit;
  for (int i = 0; i < 100 && !(rx_valid[1] && rx_valid[3]); i++) after_edge();
  if (!(rx_valid[1] && rx_valid[3])) fail("lanes 1 and 3 never send in the same cycle");
  u_lane1.signal_lost = 1;
  u_lane3.signal_lost = 1;
  repeat (200) @(posedge clk);
  u_lane1.signal_lost = 0;
  u_lane3.signal_lost = 0;
  settle();
  wait_lock();
  read_counters();
  if (counter_delta(17) != 2)
    fail($sformatf("RX_TIMEOUT moved by %0d when two lanes lost signal together", counter_delta(17)
         ));
  if (counter_delta(14) != 1 || counter_delta(16) != 1)
    fail("LOCK_LOSS misses a lane that lost signal");
  arm(instr);
  id = trigger_frame(instr, 24, 0, frame_id);
  settle();
  expect_outcome(id, GOOD, "trigger after two lanes lost signal");
  instr++;

  // three markers missed on one lane keep marker lock, the fourth loses it
  counter_delta_start();
  u_lane2.markers_to_spoil = 3;
  repeat (5 * (am_interval + 1) * 3) @(posedge clk);
  read_counters();
  if (counter_delta(18) != 0)
    fail($sformatf("AM_LOCK_LOSS moved by %0d after three missed markers", counter_delta(18)));
  counter_delta_start();
  u_lane2.markers_to_spoil = 4;
  repeat (6 * (am_interval + 1) * 3) @(posedge clk);
  wait_lock();
  read_counters();
  if (counter_delta(18) != 1)
    fail($sformatf("AM_LOCK_LOSS moved by %0d after four missed markers", counter_delta(18)));
  if (counter_delta(19) != 1)
    fail($sformatf("ALIGN_LOSS moved by %0d after a marker lock loss", counter_delta(19)));
  arm(instr);
  id = trigger_frame(instr, 24, 0, frame_id);
  settle();
  expect_outcome(id, GOOD, "trigger after a marker lock loss");
  instr++;

  // one BIP error on each PCS lane
  counter_delta_start();
  u_lane0.bip_flips = '{1, 1, 1, 1};
  repeat (3 * (am_interval + 1)) @(posedge clk);
  read_counters();
  for (int l = 0; l < 4; l++) begin
    if (counter_delta(20 + l) != 1)
      fail($sformatf("BIP[%0d] moved by %0d after one BIP error", l, counter_delta(20 + l)));
  end
endtask

//----------------------------------------------------------------------------------------------
// 40GBASE-R beats with two frame boundaries
//----------------------------------------------------------------------------------------------

// Read-out pairs PCS lanes 0 and 1, then 2 and 3, only when the four blocks of a round arrive
// together. The lanes run with no skew, so we give them the same credit once they have sent the same
// number of blocks, and check that they stay in step on the same round.
function automatic bit lanes_match();
  longint round0 = (u_lane0.last_index - u_lane0.source_base) / 4;
  if (u_lane1.valid != u_lane0.valid || u_lane2.valid != u_lane0.valid || u_lane3.valid != u_lane0.valid)
    return 0;
  if ((u_lane1.last_index - u_lane0.source_base) / 4 != round0) return 0;
  if ((u_lane2.last_index - u_lane0.source_base) / 4 != round0) return 0;
  return (u_lane3.last_index - u_lane0.source_base) / 4 == round0;
endfunction

task automatic lanes_in_step();
  real lowest;
  int  steady;
  for (int tries = 0; tries < 2000; tries++) begin
    after_edge();
    if (lane_ticks[1] != lane_ticks[0] || lane_ticks[2] != lane_ticks[0] || lane_ticks[3] != lane_ticks[0])
      continue;
    lowest = u_lane0.credit;
    if (u_lane1.credit < lowest) lowest = u_lane1.credit;
    if (u_lane2.credit < lowest) lowest = u_lane2.credit;
    if (u_lane3.credit < lowest) lowest = u_lane3.credit;
    u_lane0.credit = lowest;
    u_lane1.credit = lowest;
    u_lane2.credit = lowest;
    u_lane3.credit = lowest;
    steady = 0;
    after_edge();
    after_edge();
    while (steady < 200 && lanes_match()) begin
      steady++;
      after_edge();
    end
    if (steady == 200) return;
  end
  fail("the 40GBASE-R lanes never run in step");
endtask

// feed frame of exactly the given length with one trigger
function automatic feed_frame sized_trigger_frame(input int unsigned instr, input int length);
  feed_frame frame = new_feed(9);
  frame.add_trigger(instr, 0, 50);
  frame.add_filler(length - 74);
  frame.build();
  if (frame.bytes.size() != length)
    fail($sformatf("trigger frame of %0d bytes, wanted %0d", frame.bytes.size(), length));
  return frame;
endfunction

// The frames of one case go to the lane model in one time step, so the dealer sees them as one
// stream. The first start then takes PCS lane 0 of a fresh round.
task automatic wait_dealer_idle();
  while (!u_lane0.idle_now()) @(posedge clk);
  after_edge();
endtask

// The model's read-out must have put the case's two boundaries in one beat, or the case has
// missed what it is for.
function automatic int unsigned beats_of(input int kind);
`ifndef AF_TB_NO_MODEL
  return afm_beat_count(kind);
`else
  return 0;
`endif
endfunction

task automatic check_beat(input string label, input int kind, input int unsigned count_before);
  string names[3] = '{
      "a close with the new frame at beat byte 8",
      "a close with the new frame at beat byte 12",
      "a frame opening and ending"
  };
  if (beats_of(kind) != count_before + 1)
    fail($sformatf(
         "%s: %0d beats with %s, expected one", label, beats_of(kind) - count_before, names[kind]));
endtask

task automatic check_deltas(input string label, input int frames_delta, input int pass_delta,
                            input int fail_delta, input int sequence_delta, input int pcs_delta,
                            input int runt_delta);
  read_counters();
  if (counter_delta(
          0
      ) != frames_delta || counter_delta(
          1
      ) != pass_delta || counter_delta(
          2
      ) != fail_delta || counter_delta(
          5
      ) != sequence_delta || counter_delta(
          6
      ) != pcs_delta || counter_delta(
          10
      ) != runt_delta) begin
    fail($sformatf(
         "%s: RX_FRAMES %0d, RX_PASS %0d, RX_FAIL %0d, SEQUENCE %0d, FRAME_PCS %0d, RUNT %0d, expected %0d %0d %0d %0d %0d %0d",
         label,
         counter_delta(
             0
         ),
         counter_delta(
             1
         ),
         counter_delta(
             2
         ),
         counter_delta(
             5
         ),
         counter_delta(
             6
         ),
         counter_delta(
             10
         ),
         frames_delta,
         pass_delta,
         fail_delta,
         sequence_delta,
         pcs_delta,
         runt_delta
         ));
  end
endtask

task automatic test_boundary40();
  feed_frame frame;
  int frame_id;
  int cut_id;
  int id;
  int unsigned instr = 32'h7800;
  int unsigned beats_before;
  byte unsigned runt_bytes[$];
  int no_ids[$];
  int no_ends[$];
  string label;
  // lengths of the cut frame whose closing start lands on PCS lane 0 (11 and 15 data blocks
  // after a start on PCS lane 0) and on PCS lane 2 (13 blocks)
  int cut_lengths[3] = '{88, 120, 104};

  if (mode != 2) begin
    fail("the boundary test runs in 40GBASE-R only");
    finish_test("orders_good");
  end
  bring_up();
  lanes_in_step();

  // A start closes a frame that has no terminate, and the next frame's first data block is
  // beside it in the same beat. A 0x78 start opens the new frame at beat byte 8, a 0x33 start
  // (four idles first) at beat byte 12.
  for (int lane4 = 0; lane4 < 2; lane4++) begin
    foreach (cut_lengths[c]) begin
      label = $sformatf(
          "%s start closing a frame of %0d bytes on PCS lane %0d",
          lane4 ? "0x33" : "0x78",
          cut_lengths[c],
          (c == 2) ? 2 : 0
      );
      arm(instr);
      arm(instr + 1);
      wait_dealer_idle();
      counter_delta_start();
      wait_dealer_idle();
      u_lane0.allow_lane4 = lane4;
      beats_before = beats_of(lane4);
      frame = sized_trigger_frame(instr, cut_lengths[c]);
      u_lane0.fault_byte = 0;
      u_lane0.fault_kind = 8;
      void'(send_feed(frame, 1, 0));
      cut_id = next_trigger - 1;
      if (lane4) for (int i = 0; i < 4; i++) u_lane0.push_char(CH_IDLE, 1, -1, 0, 0);
      id = trigger_frame(instr + 1, 24, 0, frame_id);
      settle(200);
      u_lane0.allow_lane4 = 0;
      expect_outcome(cut_id, NONE | KILLED, {label, ", trigger in the cut frame"});
      expect_outcome(id, GOOD, {label, ", trigger in the next frame"});
      check_deltas(label, 2, 1, 1, 1, 1, 0);
      check_beat(label, lane4, beats_before);
      instr += 2;
    end
  end

  // A frame of 4 to 15 bytes whose one data block and terminate share a beat: its start on PCS
  // lane 1 or 3 behind idle blocks, each followed by a feed frame with a trigger
  for (int lane4 = 0; lane4 < 2; lane4++) begin
    for (int start_lane = 1; start_lane < 4; start_lane += 2) begin
      for (int tail = 0; tail < 8; tail++) begin
        int length = (lane4 ? 4 : 8) + tail;
        label = $sformatf(
            "%0d-byte frame after a %s start on PCS lane %0d",
            length,
            lane4 ? "0x33" : "0x78",
            start_lane
        );
        arm(instr);
        wait_dealer_idle();
        counter_delta_start();
        wait_dealer_idle();
        u_lane0.allow_lane4 = lane4;
        beats_before = beats_of(2);
        runt_bytes.delete();
        for (int i = 0; i < length; i++) runt_bytes.push_back(8'hA0 + i);
        for (int i = 0; i < start_lane; i++) u_lane0.send_raw(idle_block());
        if (lane4) for (int i = 0; i < 4; i++) u_lane0.push_char(CH_IDLE, 1, -1, 0, 0);
        u_lane0.send_frame(runt_bytes, new_frame(1), 12, no_ids, no_ends);
        id = trigger_frame(instr, 16, 0, frame_id);
        settle(200);
        u_lane0.allow_lane4 = 0;
        expect_outcome(id, GOOD, {label, ", trigger in the next frame"});
        check_deltas(label, 2, 1, 1, 0, 0, 1);
        check_beat(label, 2, beats_before);
        instr++;
      end
    end
  end
  finish_test("orders_good");
endtask

//----------------------------------------------------------------------------------------------
// mode changes 10GBASE-R to 40GBASE-R and back, with the datapath disabled
//----------------------------------------------------------------------------------------------

task automatic test_modes();
  int frame_id;
  int id;
  int unsigned instr = 32'hE000;

  bring_up(64);
  arm(instr);
  id = trigger_frame(instr, 16, 0, frame_id);
  settle();
  expect_outcome(id, GOOD, "order in 10GBASE-R");
  instr++;

  for (int step = 0; step < 2; step++) begin
    reg_write(addr(R_CTRL), (mode << 1) | CTRL_HOST_TX_EN);
    settle(100);
    if (step == 0) begin
      mode = 2;
      am_interval = 255;
      shuffle_lanes(32);
      start_lanes40();
      config_40g();
    end else begin
      mode = 0;
      stop_lanes40();
    end
    reg_write(addr(R_CTRL), (mode << 1) | CTRL_HOST_TX_EN);
    wait_lock();
    enable();
    arm(instr);
    id = trigger_frame(instr, 16, 0, frame_id);
    settle();
    expect_outcome(id, GOOD, $sformatf("order after the change to %s", mode_name()));
    instr++;
    arm(instr);
    id = trigger_frame(instr, 40, 300, frame_id);
    settle();
    expect_outcome(id, GOOD, $sformatf("deferred order after the change to %s", mode_name()));
    instr++;
  end
  finish_test("orders_good tx_markers");
endtask

//----------------------------------------------------------------------------------------------
// pre-FCS sweep at 10G with the smallest and largest templates
//----------------------------------------------------------------------------------------------

task automatic test_prefcs();
  int frame_id;
  int id;
  int fields_end;
  int message_start;
  int head_bytes;
  int tail_bytes;
  int worst = 1 << 30;
  int misses = 0;
  int unsigned instr = 32'h4000;
  feed_frame frame;

  bring_up(60);
  load_template(1, 256);
  for (int template_index = 0; template_index < 2; template_index++) begin
    for (
        int distance = 64;
        distance <= 1426;
        distance = (distance + 42 > 1426 && distance != 1426) ? 1426 : distance + 42
    ) begin
      // frame of 1,500 bytes whose trigger fields end this many bytes before the FCS
      fields_end = 1496 - distance;
      message_start = fields_end - MSG_TRIGGER_LEN;
      head_bytes = message_start - 50;
      if (head_bytes > 0 && head_bytes < 8) continue;
      tail_bytes = 1496 - fields_end;
      arm(instr, template_index);
      frame = new_feed(0);
      if (head_bytes > 0) frame.add_filler(head_bytes);
      frame.add_trigger(instr, 0, 50);
      frame.add_filler(tail_bytes);
      frame_id = send_feed(frame);
      count_feed(frame);
      id = next_trigger - 1;
      if (frame.bytes.size() != 1500)
        fail($sformatf("sweep frame of %0d bytes", frame.bytes.size()));
      settle(200);
      if (outcome(id) != 1) begin
        fail($sformatf(
             "pre-FCS sweep, template %0d, %0d bytes before the FCS: no good order",
             template_index,
             distance
             ));
      end else begin
        int lead = frames[frame_id].fcs_cycle - triggers[id].start_cycle;
        if (lead < worst) worst = lead;
        if (lead <= 0) begin
          misses++;
          fail($sformatf(
               "pre-FCS sweep, template %0d, trigger %0d bytes before the FCS: start %0d cycles after the FCS block",
               template_index,
               distance,
               -lead
               ));
        end
      end
      instr++;
    end
  end
  $display("tb: pre-FCS sweep 10G: %0d positions, %0d late, smallest lead %0d cycles",
           instr - 32'h4000, misses, worst);
  finish_test("orders_good trigger_cycles");
endtask

//----------------------------------------------------------------------------------------------
// back-to-back minimum frames
//----------------------------------------------------------------------------------------------

task automatic test_b2b();
  feed_frame frame;
  int frames_sent = 0;
  int matched = 0;

  bring_up(60);
  if (mode != 2) begin
    u_lane1.start(lane_rate, 5);
    u_lane2.start(lane_rate * 0.5, 0);
    u_lane3.start(1.0, 33);
  end
  table_command(32'h5000, OP_WRITE_ARM, 0, 10, 0);
  counter_delta_start();
  // 400 frames at a 12-byte gap, then 200 with a start in the block after each terminate
  for (int i = 0; i < 600; i++) begin
    frame = new_feed(1);
    if (i % 4 == 3) begin
      frame.add_trigger(32'h5000, 0, 50);
      matched++;
    end else begin
      frame.add_filler(10);
    end
    void'(send_feed(frame, 0, (i < 400) ? 12 : 1));
    count_feed(frame);
    if (i % 4 != 3 && frame.bytes.size() != 64)
      fail($sformatf("b2b frame of %0d bytes", frame.bytes.size()));
    frames_sent++;
  end
  settle(500);
  read_counters();
  $display(
      "tb: back-to-back %s: %0d frames, RX_PASS %0d, FEED_FRAMES %0d, MSG_MATCH %0d, LOOKUPS %0d, SEQ_GAP %0d",
      mode_name(), frames_sent, counter_delta(1), counter_delta(42), counter_delta(30),
      counter_delta(43), counter_delta(28));
  if (counter_delta(1) != frames_sent) fail("RX_PASS misses frames");
  if (counter_delta(42) != frames_sent) fail("FEED_FRAMES misses frames");
  if (counter_delta(30) != matched || counter_delta(43) != matched) fail("messages missed");
  if (counter_delta(28) != 0 || counter_delta(29) != 0) fail("sequence errors at minimum gap");
  if (orders_good + orders_killed != 0) fail("orders from triggers that cannot fire");
  finish_test("copies copy_flags_passed");
endtask

//----------------------------------------------------------------------------------------------
// noise on headers and payload
//----------------------------------------------------------------------------------------------

// Long noise frames carry a trigger near their start, one near their end, or both, and the first
// trigger takes a template of 232 or 256 bytes seven times in eight. The speculation rule then
// starts most first orders while their frame is still arriving, so a frame hit by noise anywhere
// after its first trigger kills an order that is already on the wire.
localparam int NOISE_SPECULATIVE_MIN = 50;

function automatic feed_frame noise_long_frame(
    ref int unsigned pool[$], ref int unsigned big_pool[$], ref int unsigned used[$]);
  feed_frame frame = new_feed(2);
  int target = 700 + $urandom_range(600, 0);
  int length = 0;
  int place = $urandom_range(3, 0);

  if (place != 3) begin
    if ($urandom_range(1, 0)) begin
      int filler = 8 + $urandom_range(48, 0);
      frame.add_filler(filler);
      length += filler;
    end
    if (big_pool.size() > 4 && $urandom_range(7, 0) != 0) used.push_back(big_pool.pop_front());
    else if (pool.size() > 8) used.push_back(pool.pop_front());
    if (used.size() != 0) begin
      frame.add_trigger(used[used.size()-1], 0, 50);
      length += MSG_TRIGGER_LEN;
    end
  end
  while (length < target - 130) begin
    int filler = 8 + $urandom_range(120, 0);
    frame.add_filler(filler);
    length += filler;
  end
  if (place >= 2) begin
    int unsigned instr;
    bit found = 1;
    if (used.size() == 0 && big_pool.size() > 4 && $urandom_range(7, 0) != 0)
      instr = big_pool.pop_front();
    else if (pool.size() > 8) instr = pool.pop_front();
    else found = 0;
    if (found) begin
      used.push_back(instr);
      frame.add_trigger(instr, 0, 50);
    end
    if ($urandom_range(1, 0)) frame.add_filler(8 + $urandom_range(100, 0));
  end
  return frame;
endfunction

task automatic test_noise();
  real rate;
  int frame_count;
  int long_count;
  int unsigned pool[$];
  int unsigned big_pool[$];
  int unsigned rearm_instr[$];
  longint rearm_cycle[$];
  bit rearm_big[$];
  int unsigned used[$];
  feed_frame frame;
  int hit = 0;
  int triggered = 0;
  bit traffic_done = 0;
  int frame_id;
  int margin;
  int unsigned cancelled;
  int early_killed = 0;
  int early_passed = 0;
  int late_killed = 0;
  int late_passed = 0;
  int good_killed = 0;

  if (!$value$plusargs("ERROR_RATE=%f", rate)) rate = 1.0e-4;
  if (!$value$plusargs("FRAMES=%d", frame_count)) frame_count = 1500;
  if (!$value$plusargs("LONG_FRAMES=%d", long_count)) long_count = 0;
  bring_up(60);
  load_template(1, 128);
  load_template(2, 256);
  load_template(3, 232);
  for (int i = 0; i < 48; i++) begin
    arm(32'h6000 + i, i % 2);
    pool.push_back(32'h6000 + i);
  end
  for (int i = 0; i < 32; i++) begin
    arm(32'h6100 + i, 2 + i % 2);
    big_pool.push_back(32'h6100 + i);
  end
  u_lane0.allow_lane4 = 0;
  tx_rate = lane_rate * (1.0 - 100.0e-6);
  if (mode == 2) begin
    lanes_noise(rate, rate, 0.01, 100.0, 20.0);
  end else begin
    u_lane0.ppm = 100.0;
    u_lane0.gap_chance = 0.01;
    u_lane0.header_error_rate = rate;
    u_lane0.payload_error_rate = rate;
  end

  // A zero margin starts orders early, so good ones may be killed but bad ones must never escape.
  if ($value$plusargs("MARGIN=%d", margin)) begin
    reg_write(addr((mode == 2) ? R_MARGIN_40G : (mode == 1) ? R_MARGIN_25G : R_MARGIN_10G), margin);
    allow_good_kill = 1;
  end

  fork
    begin
      for (int n = 0; n < frame_count; n++) begin
        int triggers_here = $urandom_range(2, 1);
        while (u_lane0.char_value.size() > 400) @(posedge clk);
        frame = new_feed(2);
        frame.add_filler(8 + $urandom_range(60, 0));
        for (int t = 0; t < triggers_here && pool.size() > 8; t++) begin
          int unsigned instr = pool.pop_front();
          frame.add_trigger(instr, 0, 50);
          rearm_instr.push_back(instr);
          rearm_cycle.push_back(cycle + 600);
          rearm_big.push_back(0);
          triggered++;
          if ($urandom_range(1, 0)) frame.add_filler(8 + $urandom_range(40, 0));
        end
        if ($urandom_range(3, 0) == 0) frame.add_filler(8 + $urandom_range(300, 0));
        frame_id = send_feed(frame);
        count_feed(frame);
      end

      // A long frame keeps its instruments for 600 cycles and one more per byte, well past its end.
      for (int n = 0; n < long_count; n++) begin
        while (u_lane0.char_value.size() > 400) @(posedge clk);
        used.delete();
        frame = noise_long_frame(pool, big_pool, used);
        frame_id = send_feed(frame);
        count_feed(frame);
        if (frame.bytes.size() > 1522)
          fail($sformatf(
               "long noise frame %0d of %0d bytes is over MAX_FRAME", frame_id, frame.bytes.size()
               ));
        foreach (used[u]) begin
          rearm_instr.push_back(used[u]);
          rearm_cycle.push_back(cycle + 600 + frame.bytes.size());
          rearm_big.push_back(used[u] >= 32'h6100);
          triggered++;
        end
      end
      traffic_done = 1;
    end
    begin
      while (!traffic_done || rearm_instr.size() != 0) begin
        if (rearm_instr.size() != 0 && rearm_cycle[0] <= cycle) begin
          table_command(rearm_instr[0], OP_ARM);
          if (rearm_big[0]) big_pool.push_back(rearm_instr.pop_front());
          else pool.push_back(rearm_instr.pop_front());
          void'(rearm_cycle.pop_front());
          void'(rearm_big.pop_front());
        end else begin
          @(posedge clk);
        end
      end
    end
  join
  settle(1000);
  if (mode == 2) lanes_noise(0.0, 0.0, 0.01, 100.0, 0.0);
  u_lane0.header_error_rate  = 0.0;
  u_lane0.payload_error_rate = 0.0;
  drain();

  // A pass is broadcast 4 cycles after the block that ends the frame is at rx_block (5 or 6 in
  // 40GBASE-R), and a start block reaches tx_block a cycle after the start at the earliest. So an
  // order whose start block left no later than 4 (40GBASE-R 5) cycles after that block was started
  // before its verdict. Orders whose fields noise changed cannot be traced and are left out.
  foreach (triggers[t]) begin
    int f = triggers[t].frame;
    bit early;
    if (triggers[t].orders == 0) continue;
    early = frames.exists(f) && frames[f].end_cycle >= 0 &&
        triggers[t].start_cycle <= frames[f].end_cycle + ((mode == 2) ? 5 : 4);
    if (triggers[t].killed && !frame_is_bad(f)) good_killed++;
    else if (triggers[t].killed) begin
      if (early) early_killed++;
      else late_killed++;
    end else if (early) begin
      early_passed++;
    end else begin
      late_passed++;
    end
  end
  reg_read(addr(R_COUNTER, tb_reg_const(13)), cancelled);

  foreach (frames[f]) if (frames[f].noise_hit) hit++;
  if (mode == 2) begin
    $display("tb: noise 40G: %0d line errors on four lanes, %0d markers hit", lane_errors(),
             u_lane0.markers_hit + u_lane1.markers_hit + u_lane2.markers_hit + u_lane3.markers_hit);
  end
  $display(
      "tb: noise %s at %g per block: %0d frames (%0d long) in %0d cycles, %0d hit, %0d triggers, %0d header and %0d payload errors, %0d good and %0d killed orders",
      mode_name(), rate, frame_count + long_count, long_count, cycle, hit, triggered,
      u_lane0.header_errors, u_lane0.payload_errors, orders_good, orders_killed);
  $display("tb: noise: %0d killed orders carried fields changed by noise", noise_orders);
  $display(
      "tb: noise orders started before their verdict: %0d killed on hit frames, %0d passed; %0d cancelled (CANCEL)",
      early_killed, early_passed, cancelled);
  $display(
      "tb: noise orders started later: %0d killed on hit frames, %0d passed; %0d killed on good frames",
      late_killed, late_passed, good_killed);
  if (long_count > 0 && early_killed < NOISE_SPECULATIVE_MIN) begin
    fail($sformatf(
         "only %0d orders started before their verdict and were killed, fewer than %0d",
         early_killed,
         NOISE_SPECULATIVE_MIN
         ));
  end
  if (long_count > 0 && early_passed < NOISE_SPECULATIVE_MIN) begin
    fail($sformatf(
         "only %0d orders started before their verdict and passed, fewer than %0d",
         early_passed,
         NOISE_SPECULATIVE_MIN
         ));
  end
  finish_test({"orders_good orders_killed verdicts copy_flags_failed", (mode == 2) ? "" : " cancels"
              });
endtask

//----------------------------------------------------------------------------------------------
// corner cases
//----------------------------------------------------------------------------------------------

task automatic test_corner();
  feed_frame frame;
  int frame_id;
  int id;
  int unsigned instr = 32'h7000;
  int unsigned data;
  int killed_before;
  int length;

  bring_up(60);

  // trigger fields at every alignment against the blocks
  for (int shift = 0; shift < 16; shift++) begin
    arm(instr);
    frame = new_feed(0);
    if (shift > 0) frame.add_filler(8 + shift);
    frame.add_trigger(instr, 0, 50);
    void'(send_feed(frame, 0, 12 + shift % 5));
    count_feed(frame);
    id = next_trigger - 1;
    settle(100);
    expect_outcome(id, GOOD, $sformatf("trigger shifted by %0d bytes", shift));
    instr++;
  end

  // every terminate, with the trigger around R = F - M
  killed_before = orders_killed;
  for (int residue = 0; residue < 8; residue++) begin
    for (int r = 28; r <= 44; r++) begin
      // frame length 130 + residue with FCS, fields ending r bytes before its end
      length = 130 + residue;
      arm(instr);
      frame = new_feed(0);
      frame.add_filler(length - r - 50 - MSG_TRIGGER_LEN);
      frame.add_trigger(instr, 0, 50);
      frame.add_filler(r - 4);
      void'(send_feed(frame, 0, 12 + (r % 4)));
      count_feed(frame);
      if (frame.bytes.size() != length)
        fail($sformatf("terminate sweep frame of %0d bytes", frame.bytes.size()));
      id = next_trigger - 1;
      settle(60);
      if (outcome(id) != 1)
        fail($sformatf("terminate sweep: %0d bytes, R %0d: outcome %0d", length, r, outcome(id)));
      instr++;
    end
  end
  for (int k = 0; k < 8; k++) begin
    if (u_lane0.terminates_sent[k] == 0) fail($sformatf("terminate sweep sent no T%0d", k));
  end
  if (orders_killed != killed_before) fail("good orders killed in the terminate sweep");

  // last message cut by the IP length
  arm(instr);
  frame = new_feed(0);
  frame.add_filler(16);
  frame.add_trigger(instr, 0, 50, 28);
  frame.cut_last_message = 6;
  void'(send_feed(frame));
  count_feed(frame);
  id = next_trigger - 1;
  settle();
  expect_outcome(id, NONE, "last message cut by the IP length");
  instr++;

  // sequence wrap, gap and duplicate on channel 5
  begin
    int unsigned numbers[4] = '{32'hFFFF_FFF0, 32'h0000_0000, 32'h0000_0010, 32'h0000_0004};
    int counts[4] = '{16, 2, 2, 1};
    counter_delta_start();
    foreach (numbers[i]) begin
      frame = new_feed(5);
      frame.seq_number = numbers[i];
      for (int m = 0; m < counts[i]; m++) frame.add_filler(10);
      void'(send_feed(frame));
      settle(50);
    end
    read_counters();
    if (counter_delta(28) != 1 || counter_delta(29) != 1) begin
      fail($sformatf(
           "sequence: SEQ_GAP %0d and SEQ_DUP %0d, expected one each",
           counter_delta(
               28
           ),
           counter_delta(
               29
           )
           ));
    end
    reg_expect(addr(R_SEQ_EXPECTED, 5), 32'h12, "SEQ_EXPECTED[5]");
    reg_read(addr(R_SEQ_VALID, 0), data);
    if (!data[5]) fail("SEQ_VALID misses channel 5");
  end

  // corrupted terminate followed by idles, then a good frame
  arm(instr);
  frame = new_feed(0);
  frame.add_filler(16);
  frame.add_trigger(instr, 0, 50);
  frame.build();
  u_lane0.fault_byte = 0;
  u_lane0.fault_kind = 7;
  void'(send_feed(frame, 1));
  id = next_trigger - 1;
  settle();
  expect_outcome(id, KILLED | NONE, "corrupted terminate");
  instr++;
  arm(instr);
  id = trigger_frame(instr, 16, 0, frame_id);
  settle();
  expect_outcome(id, GOOD, "frame after a corrupted terminate");
  instr++;

  // an ordered set between frames changes nothing, one inside a frame closes it
  wait_lane_idle();
  u_lane0.send_raw(local_fault_block());
  arm(instr);
  id = trigger_frame(instr, 16, 0, frame_id);
  settle();
  expect_outcome(id, GOOD, "frame after an ordered set");
  instr++;
  // In 40GBASE-R the far end deals ahead of the lanes, so the ordered set goes in while 400
  // characters of the frame are still to be dealt.
  arm(instr);
  frame = new_feed(0);
  frame.add_trigger(instr, 0, 50);
  frame.add_filler((mode == 2) ? 1200 : 300);
  void'(send_feed(frame, 1));
  id = next_trigger - 1;
  if (mode == 2) begin
    while (u_lane0.char_value.size() > 400) @(posedge clk);
  end else begin
    while (triggers[id].done_cycle < 0) @(posedge clk);
    repeat (10) @(posedge clk);
  end
  u_lane0.send_raw(local_fault_block());
  settle();
  expect_outcome(id, NONE | KILLED, "frame closed by an ordered set");
  instr++;
  arm(instr);
  id = trigger_frame(instr, 16, 0, frame_id);
  settle();
  expect_outcome(id, GOOD, "frame after one closed by an ordered set");
  instr++;

  // VLAN-tagged short frame padded before tagging
  counter_delta_start();
  frame = new_feed(6);
  frame.vlan_tags = 1;
  frame.pad_to = 64;
  void'(send_feed(frame));
  if (frame.bytes.size() != 68)
    fail($sformatf("tagged short frame of %0d bytes", frame.bytes.size()));
  settle();
  read_counters();
  if (counter_delta(1) != 1 || counter_delta(2) != 0)
    fail("tagged short frame of 68 bytes does not pass");

  // a second enabled template of the same type, laid out otherwise, is not used
  reg_write(addr(R_MT_OFFSETS, 5), 30 | (40 << 8) | (5 << 16));
  reg_write(addr(R_MT_TYPE, 5), 32'h8000_0000 | MSG_TYPE_TRADE);
  arm(instr);
  id = trigger_frame(instr, 16, 0, frame_id);
  settle();
  expect_outcome(id, GOOD, "trigger with two templates of its type enabled");
  reg_write(addr(R_MT_TYPE, 5), 0);
  instr++;

  // WRITE_KEEP racing a fire
  for (int offset = 0; offset < 8; offset++) begin
    table_command(instr, OP_WRITE_ARM);
    frame = new_feed(0);
    frame.add_filler(16);
    frame.add_trigger(instr, 0, 50);
    frame.add_filler(16);
    frame.add_trigger(instr, 0, 50);
    void'(send_feed(frame));
    count_feed(frame);
    id = next_trigger - 2;
    reg_write(addr(R_TT_DATA, 0), 32'hFFFF_FFF0 - offset);
    reg_write(addr(R_TT_DATA, 1), 32'h7FFF_FFFF);
    reg_write(addr(R_TT_DATA, 2), instr);
    reg_write(addr(R_TT_DATA, 3), 10 | (1 << 31));
    while (triggers[id].done_cycle < 0) @(posedge clk);
    repeat (offset) @(posedge clk);
    reg_write(addr(R_TT_CMD), tb_tt_set(instr) | (OP_WRITE_KEEP << 16));
    wait_status_clear(STATUS_TT_BUSY, "TT_BUSY");
    settle();
    if (triggers[id].orders + triggers[id+1].orders != 1) begin
      fail($sformatf(
           "WRITE_KEEP race at offset %0d: %0d orders",
           offset,
           triggers[id].orders + triggers[id+1].orders
           ));
    end
  end
  table_command(instr, OP_READ);
  reg_expect(addr(R_TT_RARM), 0, "TT_RARM after WRITE_KEEP races");
  instr++;

  if (mode == 2) corner40(instr);
  finish_test("orders_good copy_flags_failed");
endtask

//----------------------------------------------------------------------------------------------
// loss of signal with a deferred order
//----------------------------------------------------------------------------------------------

task automatic test_los();
  feed_frame frame;
  int frame_id;
  int id;
  byte unsigned host[$];
  int host_before;

  bring_up(60);
  arm(32'h7800);
  frame = new_feed(0);
  frame.add_trigger(32'h7800, 0, 50);

  // Lane 0 can run 32 of its blocks ahead of the latest lane in 40GBASE-R, so the frame is long
  // enough there for lane 0 to be still inside it when the trigger completes.
  frame.add_filler((mode == 2) ? 1400 : 600);
  frame_id = send_feed(frame, 1);
  id = next_trigger - 1;
  while (triggers[id].done_cycle < 0) @(posedge clk);
  if (mode == 2) wait_lane_in_frame(0, frame_id);
  else repeat (30) @(posedge clk);
  u_lane0.signal_lost = 1;
  repeat (300) @(posedge clk);
  expect_outcome(id, NONE | KILLED, "order waiting on a frame cut by loss of signal");

  // the transmit side is not held
  host_before = host_frames_seen;
  make_host_frame(host, 200);
  host_send(host);
  repeat (400) @(posedge clk);
  if (host_frames_seen != host_before + 1) fail("host frame not sent after loss of signal");

  read_counters();
  if (counter_value[17] != 1)
    fail($sformatf("RX_TIMEOUT %0d after one loss of signal", counter_value[17]));
  u_lane0.signal_lost = 0;
  settle();
  wait_lock();
  arm(32'h7801);
  id = trigger_frame(32'h7801, 16, 0, frame_id);
  settle();
  expect_outcome(id, GOOD, "trigger after the signal returns");
  finish_test("host_frames orders_good");
endtask

//----------------------------------------------------------------------------------------------
// host TX priority and cap, RX copy under backpressure
//----------------------------------------------------------------------------------------------

task automatic test_host();
  byte unsigned host[$];
  int frame_id;
  int id;
  int sent = 0;
  int expected_sent = 0;
  int unsigned instr = 32'h8000;
  bit host_done = 0;

  bring_up(64);
  reg_write(addr(R_HOST_TX_CAP), 1000);
  for (int i = 0; i < 24; i++) arm(instr + i);
  host_gap_chance = 0.3;
  copy_stall = 0.5;
`ifndef AF_TB_NO_MODEL
  afm_copy_backpressure(1);
`endif

  fork
    begin
      for (int i = 0; i < 40; i++) begin
        int length = (i % 7 == 0) ? 1001 + $urandom_range(400, 0) : 1 + $urandom_range(999, 0);
        bit abort = (i % 9 == 4);
        if (i == 5) length = 1000;
        make_host_frame(host, (length < 18) ? 18 : length);
        host_send(host, abort);
        if (!abort && host.size() <= 1000) expected_sent++;
      end
      host_done = 1;
    end
    begin
      for (int i = 0; i < 24; i++) begin
        id = trigger_frame(instr + i, 8 * $urandom_range(6, 0), 0, frame_id);
        repeat ($urandom_range(600, 100)) @(posedge clk);
      end
    end
    begin
      // template RAM writes to an idle template while host frames stream
      for (int round = 0; round < 4; round++) begin
        load_template(5, 120 + 40 * round);
        reg_write(addr(R_TD_CTRL, 5), (120 + 40 * round) << 16);
        repeat ($urandom_range(400, 50)) @(posedge clk);
      end
      load_template(5, 200);
    end
  join
  settle(3000);
  for (int i = 0; i < 24; i++)
    expect_outcome(next_trigger - 24 + i, GOOD, "order among host frames");

  // the template written during host traffic sends its order intact
  arm(instr + 100, 5);
  id = trigger_frame(instr + 100, 16, 0, frame_id);
  settle();
  expect_outcome(id, GOOD, "order of a template written while host frames were sent");
  if (host_frames_seen != expected_sent) begin
    fail($sformatf(
         "%0d host frames sent, %0d expected under the cap", host_frames_seen, expected_sent));
  end

  // host TX disabled drops frames, and setting it mid-frame drops that frame too
  host_gap_chance = 0.0;
  begin
    int seen_before = host_frames_seen;
    reg_write(addr(R_CTRL), (mode << 1) | CTRL_ENABLE);
    make_host_frame(host, 300);
    host_send(host);
    make_host_frame(host, 400);
    host_send(host, 0, 10);
    reg_write(addr(R_CTRL), (mode << 1) | CTRL_ENABLE | CTRL_HOST_TX_EN);
    host_send_tail(host, 10);
    make_host_frame(host, 100);
    host_send(host);
    settle(1000);
    if (host_frames_seen != seen_before + 1) begin
      fail($sformatf(
           "%0d host frames sent around HOST_TX_EN, expected 1", host_frames_seen - seen_before));
    end

    // a beat whose tkeep has a hole aborts its frame
    make_host_frame(host, 40);
    host_bad_keep = 1;
    host_send(host);
    host_bad_keep = 0;
    settle(400);
    if (host_frames_seen != seen_before + 1) fail("host frame with a broken tkeep was sent");
  end

  // hold the copy stream so that the buffer fills and frames are dropped
  copy_hold = 1;
  for (int i = 0; i < 30; i++) begin
    feed_frame frame = new_feed(3);
    frame.add_filler(200);
    void'(send_feed(frame));
    count_feed(frame);
  end
  settle(200);
  copy_hold  = 0;
  copy_stall = 0.0;
  settle(2000);

  // two frames after the release, so that the model matches copies beyond the dropped ones
  for (int i = 0; i < 2; i++) begin
    feed_frame frame = new_feed(3);
    frame.add_filler(200);
    void'(send_feed(frame));
    count_feed(frame);
  end
  settle(400);
  read_counters();
  if (counter_value[41] == 0) fail("no copy dropped under full backpressure");
  finish_test("host_frames host_overtake copy_flags_passed copies_dropped");
endtask

//----------------------------------------------------------------------------------------------
// host frames longer than the buffer, under a cap written above it
//----------------------------------------------------------------------------------------------

// A cap written above the 4,096-byte buffer stores 2,048, so a frame longer than the buffer is
// dropped whole and the frames behind it are sent. A stuck buffer stops host_send on tready and
// ends the run at the watchdog.
task automatic test_host_cap();
  byte unsigned host[$];
  int seen_before;

  bring_up(64);
  reg_write(addr(R_HOST_TX_CAP), 9000);
  reg_expect(addr(R_HOST_TX_CAP), 2048, "HOST_TX_CAP after 9000");
  counter_delta_start();
  seen_before = host_frames_seen;

  make_host_frame(host, 5000);
  host_send(host);
  make_host_frame(host, 2049);
  host_send(host);
  make_host_frame(host, 2048);
  host_send(host);
  make_host_frame(host, 300);
  host_send(host);
  settle(3000);

  if (host_frames_seen != seen_before + 2) begin
    fail($sformatf("%0d host frames sent around the cap, expected 2", host_frames_seen - seen_before
         ));
  end
  read_counters();
  if (counter_delta(38) != 2)
    fail($sformatf("HOST_OVER_CAP moved by %0d, expected 2", counter_delta(38)));
  finish_test();
endtask

//----------------------------------------------------------------------------------------------
// dropped host frames against a full buffer
//----------------------------------------------------------------------------------------------

localparam int CNT_HOST_TX = 37;
localparam int CNT_HOST_OVER_CAP = 38;
localparam int CNT_HOST_ABORT = 39;

// tready may be low only while the buffer lacks room for a beat, and a frame that is dropped needs
// no room. Every beat that is dropped, or that finds room, must therefore be taken within
// DROP_BEAT_BOUND cycles of being presented. The bound leaves time for the input register and the
// room count to settle, and is far below the time the transmit side takes to free a line.
localparam int DROP_BEAT_BOUND = 4;

// A beat still waiting after this many cycles has already failed. We then let the transmit side
// go, so that the run reaches its other cases and the end-of-test checks.
localparam int DROP_BEAT_LIMIT = 1000;

int drop_waits[$];
longint unsigned drop_accepts[$];
int drop_wait_now;
bit drop_sending;
bit drop_releasing;
bit drop_host_tx_en;
int drop_sent;
int drop_seen_before;
int unsigned drop_checks[string];

task automatic drop_release();
  tx_run = 1;
  if (!dut_enabled) begin
    reg_write(addr(R_CTRL), (mode << 1) | CTRL_ENABLE | (drop_host_tx_en ? CTRL_HOST_TX_EN : 0));
  end
  drop_releasing = 0;
endtask

// One host frame with tuser[0] on beat ABORT_BEAT and a broken tkeep on beat HOLE_BEAT (-1 for
// none). The cycles each beat waited for tready, and the cycle it was taken, are kept.
task automatic drop_send(input byte unsigned frame[$], input int abort_beat = -1,
                         input int hole_beat = -1);
  int beats = (frame.size() + 15) / 16;
  int unsigned beats_before;

  drop_waits.delete();
  drop_accepts.delete();
  drop_sending = 1;
  #0.1;
  for (int beat = 0; beat < beats; beat++) begin
    for (int i = 0; i < 16; i++) begin
      s_axis_tx_tdata[8*i+:8] = (16 * beat + i < frame.size()) ? frame[16*beat+i] : 8'h00;
      s_axis_tx_tkeep[i] = (16 * beat + i < frame.size());
    end
    if (beat == hole_beat) s_axis_tx_tkeep = (beat == beats - 1) ? 16'h00F5 : 16'hFF7F;
    s_axis_tx_tlast = (beat == beats - 1);
    s_axis_tx_tuser = (beat == abort_beat);
    s_axis_tx_tvalid = 1'b1;
    beats_before = host_beats;
    drop_wait_now = -1;
    do begin
      after_edge();
      drop_wait_now++;
      if (drop_wait_now == DROP_BEAT_LIMIT) begin
        drop_releasing = 1;
        fork
          drop_release();
        join_none
      end
    end while (host_beats == beats_before);
    drop_waits.push_back(drop_wait_now);
    drop_accepts.push_back(cycle);
  end
  s_axis_tx_tvalid = 1'b0;
  s_axis_tx_tuser = 1'b0;
  drop_sending = 0;
  wait (!drop_releasing);
endtask

// Every beat of the last frame from FIRST to LAST must have been taken within the bound
function automatic void drop_expect_prompt(input string kind, input string label,
                                           input int first = 0, input int last = -1);
  int late = 0;
  int worst_beat = first;
  if (last < 0 || last >= drop_waits.size()) last = drop_waits.size() - 1;
  for (int beat = first; beat <= last; beat++) begin
    drop_checks[kind]++;
    if (drop_waits[beat] > DROP_BEAT_BOUND) late++;
    if (drop_waits[beat] > drop_waits[worst_beat]) worst_beat = beat;
  end
  if (late != 0) begin
    fail($sformatf(
         "%s: %0d of beats %0d to %0d waited over %0d cycles for tready, beat %0d waited %0d",
         label,
         late,
         first,
         last,
         DROP_BEAT_BOUND,
         worst_beat,
         drop_waits[worst_beat]
         ));
  end
endfunction

task automatic drop_await_sent(input int frames);
  for (int i = 0; i < 20000 && host_frames_seen - drop_seen_before < frames; i++) @(posedge clk);
  if (host_frames_seen - drop_seen_before < frames) begin
    fail($sformatf(
         "%0d host frames on the wire after 20000 cycles, expected %0d",
         host_frames_seen - drop_seen_before,
         frames
         ));
  end
endtask

// Lets every good frame so far leave, then holds tx_ready low so that nothing more is read from
// the buffer
task automatic drop_hold_tx();
  tx_run = 1;
  drop_await_sent(drop_sent);
  repeat (20) @(posedge clk);
  tx_run = 0;
endtask

// Two 2,048-byte frames fill the 4,096-byte buffer. CTRL.ENABLE is held low, because with tx_ready
// alone held low the transmit side still reads some lines of the first frame ahead.
task automatic drop_fill_buffer();
  byte unsigned host[$];
  drop_await_sent(drop_sent);
  reg_write(addr(R_CTRL), (mode << 1) | (drop_host_tx_en ? CTRL_HOST_TX_EN : 0));
  repeat (2) begin
    make_host_frame(host, 2048);
    drop_send(host);
    drop_expect_prompt("good_beats", "2,048-byte frame into a buffer with room");
    drop_sent++;
  end
endtask

// Once the first frame of a full buffer has left, a 60-byte frame has room and must be taken at once
task automatic drop_next_frame(input string label);
  byte unsigned host[$];
  tx_run = 1;
  if (!dut_enabled) begin
    reg_write(addr(R_CTRL), (mode << 1) | CTRL_ENABLE | (drop_host_tx_en ? CTRL_HOST_TX_EN : 0));
  end
  drop_await_sent(drop_sent - 1);
  make_host_frame(host, 60);
  drop_send(host);
  drop_expect_prompt("next_frames", {"60-byte frame ", label});
  drop_sent++;
endtask

// A frame that waits for room in its middle. REACTION 0 sets CTRL.ENABLE until the first frame
// of the buffer has started and clears it again, so that exactly that frame leaves. REACTION 1
// clears CTRL.HOST_TX_EN. Returns the beat that was waiting, or -1 if the frame never waited.
task automatic drop_send_stalled(input byte unsigned frame[$], input int abort_beat,
                                 input int hole_beat, input int reaction, output int waiting_beat,
                                 output longint unsigned write_cycle);
  waiting_beat  = -1;
  write_cycle   = 0;
  drop_sending  = 1;
  drop_wait_now = 0;
  fork
    drop_send(frame, abort_beat, hole_beat);
    begin
      while (drop_sending && drop_wait_now < 20) @(posedge clk);
      if (drop_sending) begin
        waiting_beat = drop_waits.size();
        if (reaction == 0) begin
          reg_write(addr(R_CTRL), (mode << 1) | CTRL_ENABLE | CTRL_HOST_TX_EN);
          while (!tx_in_frame) @(posedge clk);
          reg_write(addr(R_CTRL), (mode << 1) | CTRL_HOST_TX_EN);
        end else begin
          reg_write(addr(R_CTRL), (mode << 1) | CTRL_ENABLE);
          drop_host_tx_en = 0;
          write_cycle = cycle;
        end
      end
    end
  join
  if (waiting_beat < 0) fail("the frame never waited for room in its middle");
endtask

task automatic drop_start();
  bring_up(64);
  reg_write(addr(R_HOST_TX_CAP), 2048);
  counter_delta_start();
  drop_seen_before = host_frames_seen;
  drop_sent = 0;
  drop_host_tx_en = 1;
endtask

// Lets the transmit side go, checks the frames on the wire and the host counters, and fails the
// run if one of the REQUIRED comparisons of this group was never made
task automatic drop_finish(input int over_cap, input int aborted, input string required);
  int unsigned sent_delta;
  int unsigned over_cap_delta;
  int unsigned abort_delta;
  string line = "";
  string name = "";

  tx_run = 1;
  if (!dut_enabled) reg_write(addr(R_CTRL), (mode << 1) | CTRL_ENABLE | CTRL_HOST_TX_EN);
  drop_await_sent(drop_sent);
  drain();

  drop_checks["wire_frames"]++;
  if (host_frames_seen - drop_seen_before != drop_sent) begin
    fail($sformatf(
         "%0d host frames on the wire, expected %0d", host_frames_seen - drop_seen_before, drop_sent
         ));
  end
  read_counters();
  sent_delta = counter_delta(CNT_HOST_TX);
  over_cap_delta = counter_delta(CNT_HOST_OVER_CAP);
  abort_delta = counter_delta(CNT_HOST_ABORT);
  drop_checks["host_counters"]++;
  if (sent_delta != drop_sent || over_cap_delta != over_cap || abort_delta != aborted) begin
    fail($sformatf(
         "HOST_TX, HOST_OVER_CAP and HOST_ABORT moved by %0d, %0d and %0d, expected %0d, %0d and %0d",
         sent_delta,
         over_cap_delta,
         abort_delta,
         drop_sent,
         over_cap,
         aborted
         ));
  end

  foreach (drop_checks[kind]) line = {line, $sformatf(" %s=%0d", kind, drop_checks[kind])};
  $display("tb: host beat waits compared:%s", line);
  required = {required, " wire_frames host_counters "};
  for (int i = 0; i < required.len(); i++) begin
    if (required[i] != " ") begin
      name = {name, required.substr(i, i)};
    end else if (name != "") begin
      if (!drop_checks.exists(name) || drop_checks[name] == 0)
        fail($sformatf("%s never compared", name));
      name = "";
    end
  end
  finish_test("host_frames fcs_zlib");
endtask

// Frames over the cap by one byte, and over it and aborted on their last beat, each behind a
// 2,048-byte frame that the buffer keeps while CTRL.ENABLE is low. The dropped frame's last beat
// finds the buffer full and the 60-byte frame behind it must be taken at once.
task automatic test_host_drop_cap();
  byte unsigned host[$];

  drop_start();
  for (int variant = 0; variant < 2; variant++) begin
    string label = (variant == 0) ? "2,049-byte frame over the cap" :
        "2,050-byte frame aborted on its last beat";

    drop_await_sent(drop_sent);
    reg_write(addr(R_CTRL), (mode << 1) | CTRL_HOST_TX_EN);

    make_host_frame(host, 2048);
    drop_send(host);
    drop_expect_prompt("good_beats", "2,048-byte frame into an empty buffer");

    make_host_frame(host, 2049 + variant);
    drop_send(host, (variant == 0) ? -1 : 128);
    drop_expect_prompt("dropped_beats", label);

    make_host_frame(host, 60);
    drop_send(host);
    drop_expect_prompt("next_frames", {"60-byte frame after the ", label});

    reg_write(addr(R_CTRL), (mode << 1) | CTRL_ENABLE | CTRL_HOST_TX_EN);
    drop_sent += 2;
  end
  drop_finish(1, 1, "good_beats dropped_beats next_frames");
endtask

// Frames of 1,344, 2,048 and 320 bytes wait in the buffer while CTRL.ENABLE is low and leave
// 384 bytes free. A 1,736-byte frame runs out of room at its beat 24, and only the first of them is
// let go, which gives room for its beats up to 107. Its last beat 108 carries tuser[0] or a tkeep
// with a hole and finds the buffer full. The frame is dropped, so the 60-byte frame behind it has
// room.
task automatic test_host_drop_last();
  byte unsigned host[$];
  int waiting_beat;
  longint unsigned write_cycle;

  drop_start();
  for (int variant = 0; variant < 2; variant++) begin
    string label = (variant == 0) ? "tuser[0]" : "a tkeep with a hole";

    drop_await_sent(drop_sent);
    reg_write(addr(R_CTRL), (mode << 1) | CTRL_HOST_TX_EN);
    make_host_frame(host, 1344);
    drop_send(host);
    drop_expect_prompt("good_beats", "1,344-byte frame into an empty buffer");
    make_host_frame(host, 2048);
    drop_send(host);
    drop_expect_prompt("good_beats", "2,048-byte frame into a buffer with room");
    make_host_frame(host, 320);
    drop_send(host);
    drop_expect_prompt("good_beats", "320-byte frame into a buffer with room");

    make_host_frame(host, 1736);
    drop_send_stalled(host, (variant == 0) ? 108 : -1, (variant == 0) ? -1 : 108, 0, waiting_beat,
                      write_cycle);
    drop_expect_prompt("good_beats", "1,736-byte frame up to the end of the room", 0, 23);
    $display("tb: 1,736-byte frame waited for room at beat %0d", waiting_beat);

    make_host_frame(host, 60);
    drop_send(host);
    drop_expect_prompt("next_frames", {
                       "60-byte frame after a frame dropped for ", label, " on its last beat"});

    reg_write(addr(R_CTRL), (mode << 1) | CTRL_ENABLE | CTRL_HOST_TX_EN);
    drop_sent += 4;
  end
  drop_finish(0, 2, "good_beats next_frames");
endtask

// A 1,800-byte frame waits for room in its middle and software clears CTRL.HOST_TX_EN. The rest
// of it and a 300-byte frame behind it are dropped and need no room. Its head is released with
// it, so once the bit is set again a 60-byte frame has room.
task automatic test_host_drop_enable();
  byte unsigned host[$];
  int waiting_beat;
  longint unsigned write_cycle;

  drop_start();
  drop_hold_tx();
  make_host_frame(host, 2048);
  drop_send(host);
  drop_expect_prompt("good_beats", "2,048-byte frame into an empty buffer");
  make_host_frame(host, 1200);
  drop_send(host);
  drop_expect_prompt("good_beats", "1,200-byte frame into a buffer with room");

  make_host_frame(host, 1800);
  drop_send_stalled(host, -1, -1, 1, waiting_beat, write_cycle);

  // The waiting beat is due in the cycle after the one in which bvalid rose.
  if (waiting_beat >= 0) begin
    drop_checks["dropped_beats"]++;
    if (drop_accepts[waiting_beat] > write_cycle + 1 + DROP_BEAT_BOUND) begin
      fail($sformatf(
           "1,800-byte frame: beat %0d was taken %0d cycles after HOST_TX_EN was cleared, bound %0d",
           waiting_beat,
           drop_accepts[waiting_beat] - write_cycle - 1,
           DROP_BEAT_BOUND
           ));
    end
    drop_expect_prompt("dropped_beats", "rest of the 1,800-byte frame after HOST_TX_EN was cleared",
                       waiting_beat + 1);
  end

  make_host_frame(host, 300);
  drop_send(host);
  drop_expect_prompt("dropped_beats", "300-byte frame while HOST_TX_EN is low");

  reg_write(addr(R_CTRL), (mode << 1) | CTRL_ENABLE | CTRL_HOST_TX_EN);
  drop_host_tx_en = 1;
  make_host_frame(host, 60);
  drop_send(host);
  drop_expect_prompt("next_frames", "60-byte frame after the frames dropped for HOST_TX_EN");
  drop_sent += 3;
  drop_finish(0, 0, "good_beats dropped_beats next_frames");
endtask

// Frames known to be dropped from their first beat, each sent into a full buffer: one-beat frames
// with tuser[0], then 1,000-byte frames with tuser[0] or a broken tkeep on the first beat, over a
// cap of 8 bytes, and with CTRL.HOST_TX_EN low.
task automatic test_host_drop_first();
  byte unsigned host[$];
  int aborted = 0;

  drop_start();

  drop_fill_buffer();
  for (int frame = 0; frame < 3; frame++) begin
    make_host_frame(host, 16);
    host = host[0:15];
    drop_send(host, 0);
    drop_expect_prompt("dropped_beats", $sformatf(
                       "one-beat frame %0d of 3 with tuser[0] into a full buffer", frame + 1));
    aborted++;
  end
  drop_next_frame("after one-beat frames with tuser[0]");

  drop_fill_buffer();
  make_host_frame(host, 1000);
  drop_send(host, 0);
  drop_expect_prompt("dropped_beats", "1,000-byte frame with tuser[0] on its first beat");
  aborted++;
  drop_next_frame("after a frame with tuser[0] on its first beat");

  drop_fill_buffer();
  make_host_frame(host, 1000);
  drop_send(host, -1, 0);
  drop_expect_prompt("dropped_beats",
                     "1,000-byte frame with a hole in the tkeep of its first beat");
  aborted++;
  drop_next_frame("after a frame with a broken tkeep on its first beat");

  drop_fill_buffer();
  reg_write(addr(R_HOST_TX_CAP), 8);
  make_host_frame(host, 1000);
  drop_send(host);
  drop_expect_prompt("dropped_beats", "1,000-byte frame over a cap of 8 bytes");
  reg_write(addr(R_HOST_TX_CAP), 2048);
  drop_next_frame("after a frame over the cap from its first beat");

  drop_fill_buffer();
  reg_write(addr(R_CTRL), (mode << 1));
  drop_host_tx_en = 0;
  make_host_frame(host, 1000);
  drop_send(host);
  drop_expect_prompt("dropped_beats", "1,000-byte frame while HOST_TX_EN is low");
  reg_write(addr(R_CTRL), (mode << 1) | CTRL_HOST_TX_EN);
  drop_host_tx_en = 1;
  drop_next_frame("after a frame dropped for HOST_TX_EN");

  drop_finish(1, aborted, "good_beats dropped_beats next_frames");
endtask

//----------------------------------------------------------------------------------------------
// reset in mid-traffic, and host TX across a reset
//----------------------------------------------------------------------------------------------

task automatic test_reset();
  byte unsigned host[$];
  byte unsigned head[$];
  int frame_id;
  int id;
  int host_before;
  int unsigned instr = 32'h9000;

  bring_up(64);
  for (int i = 0; i < 8; i++) arm(instr + i);
  make_host_frame(head, 600);
  fork
    begin
      for (int i = 0; i < 8; i++) begin
        id = trigger_frame(instr + i, 8 * $urandom_range(40, 0), 8 * $urandom_range(20, 0),
                           frame_id);
        repeat ($urandom_range(120, 20)) @(posedge clk);
      end
    end
    host_send(head, 0, 20);
  join_any
  repeat ($urandom_range(200, 50)) @(posedge clk);

  // reset in the middle of it all; the head of the host frame stays outstanding
  allow_good_kill = 1;
  disable fork;
  instr += 8;
  bring_up_no_sync();
  allow_good_kill = 0;

  // the tail of the cut frame is dropped, then frames flow again
  host_before = host_frames_seen;
  host_send_tail(head, 20);
  repeat (600) @(posedge clk);
  if (host_frames_seen != host_before) fail("tail of a host frame cut by reset was sent");
  make_host_frame(host, 300);
  host_send(host);
  repeat (600) @(posedge clk);
  if (host_frames_seen != host_before + 1) fail("host frame after reset not sent");
  settle();
  for (int i = 0; i < 4; i++) begin
    arm(instr + i);
    id = trigger_frame(instr + i, 16, 0, frame_id);
    settle();
    expect_outcome(id, GOOD, "trigger after reset");
  end
  instr += 4;

  // again, with the copy stream held and orders waiting
  copy_hold = 1;
`ifndef AF_TB_NO_MODEL
  afm_copy_backpressure(1);
`endif
  for (int i = 0; i < 4; i++) begin
    arm(instr + i);
    id = trigger_frame(instr + i, 0, 400, frame_id);
  end
  repeat ($urandom_range(300, 100)) @(posedge clk);
  allow_good_kill = 1;
  bring_up(64);
  allow_good_kill = 0;
  copy_hold = 0;
  instr += 4;
  for (int i = 0; i < 4; i++) begin
    arm(instr + i);
    id = trigger_frame(instr + i, 16, 0, frame_id);
    settle();
    expect_outcome(id, GOOD, "trigger after the second reset");
  end
  finish_test("host_frames reset_cycles orders_good");
endtask

task automatic bring_up_no_sync();
  reset_block(5, 1);
  if (mode == 2) config_40g();
  u_lane0.char_value.delete();
  u_lane0.char_ctrl.delete();
  u_lane0.char_frame.delete();
  u_lane0.char_event.delete();
  u_lane0.char_event_id.delete();
  reg_expect(addr(R_ID), tb_reg_const(0), "ID");
  config_feed();
  load_template(0, 64);
  reg_write(addr(R_CTRL), (mode << 1));
  wait_lock();
  enable();
endtask

//----------------------------------------------------------------------------------------------
// hitless table updates under traffic
//----------------------------------------------------------------------------------------------

task automatic test_hitless();
  int frame_id;
  int id;
  int unsigned fire_instr[$];
  int unsigned neighbour;
  bit traffic_done = 0;
  int unsigned data;

  bring_up(60);
  for (int i = 0; i < 32; i++) begin
    fire_instr.push_back(32'hA000 + 7 * i);
    arm(32'hA000 + 7 * i);
    // a neighbour in the same set, another way
    neighbour = (32'hA000 + 7 * i) ^ 32'h401;
    table_command(neighbour, OP_WRITE_DISARM, 0, 10, 64'h7FFF_FFFF_FFFF_FFFF, 0, 1);
  end

  fork
    begin
      foreach (fire_instr[i]) begin
        id = trigger_frame(fire_instr[i], 8 * $urandom_range(10, 0), 8 * $urandom_range(10, 0),
                           frame_id);
        repeat ($urandom_range(80, 10)) @(posedge clk);
      end
      traffic_done = 1;
    end
    begin
      while (!traffic_done) begin
        int i = $urandom_range(31, 0);
        neighbour = fire_instr[i] ^ 32'h401;
        case ($urandom_range(
            3, 0
        ))
          0: table_command(neighbour, OP_WRITE_KEEP, 0, 10, $urandom, 0, 1);
          1: table_command(neighbour, OP_DISARM, 0, 10, 0, 0, 1);
          2: table_command(neighbour, OP_WRITE_DISARM, 1, 20, 64'h7FFF_FFFF_FFFF_FFFF, 0, 1);
          default: begin
            table_command(neighbour, OP_READ, 0, 10, 0, 0, 1);
            reg_expect(addr(R_TT_RARM), 0, "neighbour arm");
          end
        endcase
        if ($urandom_range(3, 0) == 0) begin
          template_seq[0] = -1;
          reg_write(addr(R_TD_SEQ, 0), $urandom);
        end
      end
    end
  join
  settle(1000);
  for (int i = 0; i < 32; i++)
    expect_outcome(next_trigger - 32 + i, GOOD, "trigger under table updates");
  foreach (fire_instr[i]) begin
    table_command(fire_instr[i], OP_READ);
    reg_expect(addr(R_TT_RARM), 0, "arm after its fire");
  end
  finish_test("orders_good reg_reads");
endtask

//----------------------------------------------------------------------------------------------
// register map rules
//----------------------------------------------------------------------------------------------

task automatic reg_write_resp(input int unsigned address, input int unsigned data,
                              input bit [3:0] strb, input int expected_resp, input string name);
  reg_write(address, data, strb);
  compared_one(CMP_WRITE_RESP_EXPECT);
  if (bresp_seen != expected_resp)
    fail($sformatf("%s: write answered %0d, expected %0d", name, bresp_seen, expected_resp));
endtask

task automatic test_regs();
  int unsigned data;
  feed_frame frame;
  int frame_id;
  int id;

  bring_up(64);

  // strobes, read-only and unmapped addresses
  reg_write(addr(R_MARGIN_10G), 32'h0000_0ABC, 4'b0001);
  reg_expect(addr(R_MARGIN_10G), 32'h0000_00BC, "MARGIN_10G after a byte write");
  reg_write(addr(R_MARGIN_10G), 32'h0000_0020);
  reg_write_resp(addr(R_ID), 32'h1234_5678, 4'hF, 0, "write to ID");
  reg_expect(addr(R_ID), tb_reg_const(0), "ID after a write");
  reg_write_resp(32'h0038, 32'h1, 4'hF, 2, "write to an unmapped address");
  reg_read(32'h0038, data);
  if (rresp_seen != 2 || data != 0)
    fail($sformatf("unmapped read gives %h with response %0d", data, rresp_seen));
  reg_read(32'h20B0, data);
  if (rresp_seen != 0 || data != 0) fail("reserved counter address is not zero with OKAY");
  reg_read(32'h7FFC, data);
  if (rresp_seen != 2) fail("read far outside the map answers OKAY");

  // saturating lengths
  reg_write(addr(R_MAX_FRAME), 3000);
  reg_expect(addr(R_MAX_FRAME), 2048, "MAX_FRAME after 3000");
  reg_write(addr(R_MAX_FRAME), 10);
  reg_expect(addr(R_MAX_FRAME), 64, "MAX_FRAME after 10");
  reg_write(addr(R_MAX_FRAME), tb_reg_const(5));
  reg_write(addr(R_HOST_TX_CAP), 3000);
  reg_expect(addr(R_HOST_TX_CAP), 2048, "HOST_TX_CAP after 3000");
  reg_write(addr(R_HOST_TX_CAP), tb_reg_const(6));

  // A value with bits set above the 12-bit field: saturated whole, or masked first?
  if ($test$plusargs("WIDE_WRITES")) begin
    reg_write(addr(R_HOST_TX_CAP), 5000);
    reg_expect(addr(R_HOST_TX_CAP), 2048, "HOST_TX_CAP after 5000");
    reg_write(addr(R_MAX_FRAME), 5000);
    reg_expect(addr(R_MAX_FRAME), 2048, "MAX_FRAME after 5000");
    reg_write(addr(R_HOST_TX_CAP), tb_reg_const(6));
    reg_write(addr(R_MAX_FRAME), tb_reg_const(5));
  end

  // mode held while enabled, flags cleared by writing ones
  reg_write(addr(R_CTRL), (((mode + 1) % 3) << 1) | CTRL_ENABLE | CTRL_HOST_TX_EN);
  reg_read(addr(R_CTRL), data);
  if (data[2:1] != mode) fail("MODE changed while enabled");
  reg_read(addr(R_FLAGS), data);
  if (!data[0]) fail("MODE_IGNORED not set");
  reg_write(addr(R_FLAGS), 32'h1);
  reg_expect(addr(R_FLAGS), 0, "FLAGS after clearing MODE_IGNORED");

  // marker registers are held while enabled, and AM_BIP_POS keeps its unused bit 2
  if (mode == 2) begin
    reg_expect(addr(R_MARGIN_40G), tb_reg_const(11), "MARGIN_40G after reset");
    reg_write(addr(R_AM_INTERVAL), 77);
    reg_write(addr(R_AM_BIP_POS), 1);
    reg_write(addr(R_AM_MARKER, 2), 32'h0012_3456);
    reg_expect(addr(R_AM_INTERVAL), am_interval, "AM_INTERVAL after a write while enabled");
    reg_expect(addr(R_AM_MARKER, 2), am_marker[2], "AM_MARKER[2] after a write while enabled");
    reg_read(addr(R_FLAGS), data);
    if (!data[0]) fail("MODE_IGNORED not set by a marker register write while enabled");
    reg_write(addr(R_FLAGS), 32'h1);
    reg_write(addr(R_CTRL), (mode << 1) | CTRL_HOST_TX_EN);
    reg_write(addr(R_AM_BIP_POS), 32'hFFFF_FFFC | am_bip_pos);
    reg_expect(addr(R_AM_BIP_POS), 4 | am_bip_pos, "AM_BIP_POS with bit 2 set");
    reg_write(addr(R_AM_MARKER, 3), 32'hFF00_0000 | am_marker[3]);
    reg_expect(addr(R_AM_MARKER, 3), am_marker[3], "AM_MARKER[3] with bits above 23");
    reg_write(addr(R_AM_INTERVAL), 32'h7_0000 | am_interval);
    reg_expect(addr(R_AM_INTERVAL), am_interval, "AM_INTERVAL with bits above 15");
    reg_expect(addr(R_FLAGS), 0, "FLAGS after marker writes while disabled");
    reg_read(addr(R_STATUS), data);
    if (data[9:8] != 2'b11 || data[7:4] != 4'hF)
      fail($sformatf("STATUS %h: the lanes lost alignment over an unused BIP_POS bit", data));
    enable();
  end

  // refused configuration
  reg_write(addr(R_MT_OFFSETS, 1), 32'h0010_0802);
  reg_expect(addr(R_MT_OFFSETS, 1), 0, "MT_OFFSETS with an offset under 3");
  reg_write(addr(R_MT_OFFSETS, 1), 32'h0008_0404);
  reg_expect(addr(R_MT_OFFSETS, 1), 0, "MT_OFFSETS with overlapping fields");
  reg_write(addr(R_MT_TYPE, 1), 32'h8000_0042);
  reg_read(addr(R_MT_TYPE, 1), data);
  if (data[31]) fail("MT_TYPE enabled with offsets that break the rule");
  reg_write(addr(R_TD_HDR, 0), 32'h0000_2210);
  reg_expect(addr(R_TD_HDR, 0), ORDER_IP_OFF | (ORDER_UDP_OFF << 8),
             "TD_HDR of an enabled template");
  reg_write(addr(R_TD_CTRL, 2), 32'h0010_0000);
  reg_expect(addr(R_TD_CTRL, 2), 60 << 16, "TD_CTRL with LENGTH 16");
  reg_write(addr(R_TR_CMD), 32'h100);
  reg_write(addr(R_TT_CMD), 7 << 16);
  reg_read(addr(R_FLAGS), data);
  if ((data & 32'h1E) != 32'h1E) fail($sformatf("FLAGS %h after refused writes", data));
  reg_write(addr(R_FLAGS), 32'h3F);
  reg_expect(addr(R_FLAGS), 0, "FLAGS after clearing all");

  // a template stays busy while an order of it waits, even once disabled
  load_template(1, 100);
  arm(32'hB100, 1);
  begin
    feed_frame waiting = new_feed(0);
    waiting.add_trigger(32'hB100, 0, 50);
    waiting.add_filler(700);
    void'(send_feed(waiting));
    count_feed(waiting);
    id = next_trigger - 1;
  end
  while (triggers[id].done_cycle < 0) @(posedge clk);
  repeat (20) @(posedge clk);
  reg_write(addr(R_TD_CTRL, 1), 100 << 16);
  reg_read(addr(R_TD_STATUS, 1), data);
  if (data[3:0] != 1) fail($sformatf("TD_STATUS[1] IN_USE %0d with one order waiting", data[3:0]));
  reg_write(addr(R_TD_OFFSETS, 1), 32'h0101_0101);
  reg_write(addr(R_TD_CTRL, 1), 120 << 16);
  reg_write(addr(R_TR_DATA, 0), 32'hFFFF_FFFF);
  reg_write(addr(R_TR_CMD), 2 | (1 << 4) | 32'h100);
  wait_status_clear(STATUS_TR_BUSY, "TR_BUSY");
  reg_read(addr(R_FLAGS), data);
  if ((data & 32'hC) != 32'hC) fail($sformatf("FLAGS %h after writes to a busy template", data));
  reg_write(addr(R_FLAGS), 32'h3F);
  settle();
  expect_outcome(id, GOOD, "order of a template rewritten while it waited");
  reg_expect(addr(R_TD_STATUS, 1), 0, "TD_STATUS[1] after the order");
  reg_write(
      addr(R_TD_OFFSETS, 1),
      ORDER_PRICE_OFF | (ORDER_QTY_OFF << 8) | (ORDER_INSTR_OFF << 16) | (ORDER_SEQ_OFF << 24));
  reg_read(addr(R_FLAGS), data);
  if (data[2]) fail("TD_OFFSETS write refused once the template was idle");

  // an entry read back through the read command, reserved bits zero
  table_command(32'h0012_3456, OP_WRITE_DISARM, 3, 32'h00AB_CDEF, 64'h8000_0012_3456_789A, 1, 2);
  table_command(32'h0012_3456, OP_READ, 0, 0, 0, 0, 2);
  reg_expect(addr(R_TT_RDATA, 0), 32'h3456_789A, "TT_RDATA[0] after a read");
  reg_expect(addr(R_TT_RDATA, 1), 32'h8000_0012, "TT_RDATA[1] after a read");
  reg_expect(addr(R_TT_RDATA, 2), 32'h0012_3456, "TT_RDATA[2] after a read");
  reg_expect(addr(R_TT_RDATA, 3), 32'h93AB_CDEF, "TT_RDATA[3] after a read");
  reg_expect(addr(R_TT_RARM), 0, "TT_RARM after a read of a disarmed entry");

  // an order, then the clear
  arm(32'hB000);
  id = trigger_frame(32'hB000, 16, 0, frame_id);
  settle();
  expect_outcome(id, GOOD, "order before the counter clear");
  reg_expect(addr(R_IP_ID), 2, "IP_ID after two orders");
  reg_expect(addr(R_TD_SEQ, 0), 32'h1000_0001, "TD_SEQ after one order");
  finish_counters_check();
  reg_write(addr(R_CMD), 1);
  orders_good   = 0;
  orders_killed = 0;
  reg_expect(addr(R_LAT_MIN), 32'hFFFF_FFFF, "LAT_MIN after the clear");
  reg_expect(addr(R_LAT_COUNT), 0, "LAT_COUNT after the clear");
  reg_expect(addr(R_COUNTER, 32), 0, "FIRE after the clear");
  finish_test("reg_reads unmapped_reads write_resp_expect seq_regs reg_expect");
endtask

//----------------------------------------------------------------------------------------------
// random traffic of every kind, with the model as the judge of each order
//----------------------------------------------------------------------------------------------

task automatic test_random();
  int frame_count;
  int unsigned pool[$];
  int unsigned rearm_instr[$];
  longint rearm_cycle[$];
  bit traffic_done = 0;
  int kinds[8];
  byte unsigned host[$];

  if (!$value$plusargs("FRAMES=%d", frame_count)) frame_count = 3000;
  bring_up(64);
  load_template(1, 60);
  load_template(2, 100, 0);
  load_template(3, 256);

  // groups 0 to 3 enabled, 4 programmed but disabled
  for (int g = 1; g < 5; g++) begin
    reg_write(addr(R_GROUP_ADDR, g), FEED_GROUP + g);
    reg_write(addr(R_GROUP_PORT, g), ((g < 4) ? 32'h8000_0000 : 0) | (FEED_PORT + g));
  end

  // message templates 1 and 2 with other layouts
  reg_write(addr(R_MT_OFFSETS, 1), 12 | (3 << 8) | (16 << 16));
  reg_write(addr(R_MT_TYPE, 1), 32'h8000_0042);
  reg_write(addr(R_MT_OFFSETS, 2), 30 | (40 << 8) | (5 << 16));
  reg_write(addr(R_MT_TYPE, 2), 32'h8000_0043);

  // instruments with every template, sense and quantity
  for (int i = 0; i < 96; i++) begin
    int unsigned instr = 32'hC000 + 3 * i;
    bit sense = ($urandom_range(3, 0) == 0);
    longint threshold = sense ? 64'h0000_0000_0000_4000 : 64'h7FFF_FFFF_FFFF_FFFF - $urandom;
    table_command(instr, OP_WRITE_ARM, i % 4, $urandom_range(40, 1), threshold, sense);
    pool.push_back(instr);
  end
  copy_stall = 0.2;
`ifndef AF_TB_NO_MODEL
  afm_copy_backpressure(1);
`endif
  reg_write(addr(R_MAX_FRAME), 1000);

  fork
    begin
      for (int n = 0; n < frame_count; n++) begin
        feed_frame frame;
        int kind = $urandom_range(99, 0);
        int group = $urandom_range(4, 0);
        int channel = $urandom_range(3, 0);
        int message_count = $urandom_range(6, 1);
        bit not_feed = (group == 4);
        while (u_lane0.char_value.size() > 600) @(posedge clk);

        frame = new_feed(channel);
        frame.group_addr = FEED_GROUP + group;
        frame.group_port = FEED_PORT + group;
        frame.vlan_tags = $urandom_range(2, 0);
        frame.ip_option_words = ($urandom_range(3, 0) == 0) ? $urandom_range(3, 1) : 0;
        if ($urandom_range(9, 0) == 0) frame.seq_number += $urandom_range(3, 0) - 1;

        for (int m = 0; m < message_count; m++) begin
          int choice = $urandom_range(9, 0);
          if (choice < 5 && pool.size() > 12) begin
            int unsigned instr = pool.pop_front();
            int unsigned quantity = $urandom_range(60, 1);
            case ($urandom_range(
                2, 0
            ))
              0:
              frame.add_trigger_at(8'h41, MSG_INSTR_OFF, MSG_PRICE_OFF, MSG_QTY_OFF, instr,
                                   quantity, 20 + $urandom_range(8, 0));
              1:
              frame.add_trigger_at(8'h42, 12, 3, 16, instr, quantity, 20 + $urandom_range(12, 0));
              default:
              frame.add_trigger_at(8'h43, 30, 40, 5, instr, quantity, 48 + $urandom_range(4, 0));
            endcase
            if ($urandom_range(29, 0) == 0) frame.messages[frame.messages.size()-1].length = 12;
            rearm_instr.push_back(instr);
            rearm_cycle.push_back(cycle + 3000);
          end else if (choice < 9) begin
            frame.add_filler(8 + $urandom_range(80, 0));
          end else begin
            frame.add_filler(3 + $urandom_range(4, 0));
          end
        end

        // a few frames of other kinds, and faults
        case (kind)
          0, 1, 2: frame.bad_fcs = 1;
          3, 4: frame.bad_ip_checksum = 1;
          5: frame.udp_length_delta = 2;
          6: frame.extra_tail = $urandom_range(20, 1);
          7: frame.ip_length_delta = 4;
          8, 9: frame.cut_last_message = $urandom_range(6, 1);
          10, 11: begin
            frame.more_fragments = 1;
            not_feed = 1;
          end
          12, 13: begin
            frame.protocol = 6;
            not_feed = 1;
          end
          14: begin
            frame.version_ihl = 8'h44;
            not_feed = 1;
          end
          15: begin
            frame.channel = 64 + $urandom_range(100, 0);
            not_feed = 1;
          end
          16: frame.count_override = 0;
          17: frame.add_filler(1100);
          default: ;
        endcase
        kinds[(kind<17)?kind/3 : 7]++;
        void'(send_feed(
            frame,
            (kind < 10 && kind != 8 && kind != 9) || kind == 17,
            ($urandom_range(
                3, 0
            ) == 0) ? $urandom_range(
                11, 1
            ) : 12 + $urandom_range(
                8, 0
            ),
            not_feed
        ));
        if (frame.channel < 64 && kind != 15) count_feed(frame);
      end
      traffic_done = 1;
    end
    begin
      while (!traffic_done || rearm_instr.size() != 0) begin
        if (rearm_instr.size() != 0 && rearm_cycle[0] <= cycle) begin
          table_command(rearm_instr[0], OP_ARM);
          pool.push_back(rearm_instr.pop_front());
          void'(rearm_cycle.pop_front());
        end else begin
          @(posedge clk);
        end
      end
    end
    begin
      while (!traffic_done) begin
        repeat ($urandom_range(4000, 500)) @(posedge clk);
        make_host_frame(host, $urandom_range(300, 18));
        host_send(host, $urandom_range(9, 0) == 0);
      end
    end
  join
  copy_stall = 0.0;
  settle(3000);
  $display("tb: random %s: %0d frames, %0d good and %0d killed orders", mode_name(), frame_count,
           orders_good, orders_killed);
  // In 40GBASE-R the margin holds most orders until their verdict, so a random run can end
  // without a killed order. The kill and noise tests require them there.
  finish_test({
              "orders_good host_frames copy_flags_failed",
              (mode == 2) ? "" : " orders_killed verdict_killed"
              });
endtask

task automatic run_test(input string name);
  case (name)
    "selftest": test_selftest();
    "selftest40": test_selftest40();
    "selftest-unknown": test_selftest_unknown();
    "smoke": test_smoke();
    "kill": test_kill();
    "kill-smoke": test_kill_smoke();
    "latency":
    if (mode == 2) test_latency40();
    else test_latency();
    "latency-fast": test_latency_fast40();
    "modes": test_modes();
    "prefcs": test_prefcs();
    "b2b": test_b2b();
    "noise": test_noise();
    "corner": test_corner();
    "boundary": test_boundary40();
    "los": test_los();
    "host": test_host();
    "host-cap": test_host_cap();
    "host-drop-cap": test_host_drop_cap();
    "host-drop-last": test_host_drop_last();
    "host-drop-enable": test_host_drop_enable();
    "host-drop-first": test_host_drop_first();
    "reset": test_reset();
    "hitless": test_hitless();
    "regs": test_regs();
    "random": test_random();
    "skew-edge": test_skew_edge();
    "am-interval": test_am_interval();
    "group-race": test_group_race();
    "udp-short": test_udp_short();
    default: begin
      fail($sformatf("unknown test %s", name));
      $fatal(1, "tb: unknown test");
    end
  endcase
endtask

//----------------------------------------------------------------------------------------------
// 40GBASE-R deskew at the marker interval bound for the skew
//----------------------------------------------------------------------------------------------

// four spoiled markers in a row take the lane out of marker lock, and it keeps its block lock and skew
task automatic spoil_markers(input int lane);
  case (lane)
    0: u_lane0.markers_to_spoil = 4;
    1: u_lane1.markers_to_spoil = 4;
    2: u_lane2.markers_to_spoil = 4;
    default: u_lane3.markers_to_spoil = 4;
  endcase
  wait (u_lane0.markers_to_spoil == 0 && u_lane1.markers_to_spoil == 0 && u_lane2.markers_to_spoil == 0
        && u_lane3.markers_to_spoil == 0);
  repeat (20) @(posedge clk);
endtask

// New phases within the block period for every lane, set in a cycle in which all four have sent
// the same number of blocks. Their counts then never differ by more than one, so the skew that the
// lanes were set up with grows by less than a block.
task automatic rephase_lanes();
  for (int tries = 0; tries < 2000; tries++) begin
    after_edge();
    if (lane_ticks[1] == lane_ticks[0] && lane_ticks[2] == lane_ticks[0] && lane_ticks[3] == lane_ticks[0]) begin
      u_lane0.credit = u_lane0.chance();
      u_lane1.credit = u_lane1.chance();
      u_lane2.credit = u_lane2.chance();
      u_lane3.credit = u_lane3.chance();
      return;
    end
  end
  fail("the 40GBASE-R lanes never have sent the same number of blocks");
endtask

// Each round takes one lane out of marker lock, so that it is the last lane to gain marker lock
// again. When that is a lane ahead of the latest one, the latest lane is only AM_INTERVAL + 1
// minus the skew blocks past its marker at that moment, and the start guard alone keeps the lanes
// on the same round. A trigger after each relock must then give a good order. Below the bound the
// guard may align the lanes a round apart, and the stream they give is not whole, so there only
// the rounds in which the latest lane relocks last must give a good order. The last round is one
// of those, so that the counters are read from a whole stream.
task automatic test_skew_edge();
  int rounds;
  int latest = 0;
  bit bound_met;
  int frame_id;
  int id;
  int good_rounds = 0;
  int frames_sent = 0;
  int unsigned instr = 32'hA000;

  // whole turns of the four lanes, ending on the latest
  if (!$value$plusargs("FRAMES=%d", rounds)) rounds = 24;
  rounds = 4 * ((rounds + 3) / 4);
  foreach (lane_skew[k]) if (lane_skew[k] > lane_skew[latest]) latest = k;
  bound_met = am_interval + 1 > 40 + lane_skew[latest];
  allow_good_kill = !bound_met;
  $display("tb: skew edge: AM_INTERVAL %0d, largest skew %0d blocks on lane %0d, bound %s",
           am_interval, lane_skew[latest], latest, bound_met ? "met" : "not met");

  bring_up(60);
  counter_delta_start();
  arm(instr);
  id = trigger_frame(instr, 24, 0, frame_id);
  frames_sent++;
  settle();
  expect_outcome(id, bound_met ? GOOD : (GOOD | NONE | KILLED), "trigger after bring-up");
  instr++;

  for (int round = 0; round < rounds; round++) begin
    int lane = (latest + 1 + round) % 4;
    int unsigned base[64];

    rephase_lanes();
    repeat ($urandom_range(3 * am_interval, 0)) @(posedge clk);

    read_counters();
    base = counter_value;
    spoil_markers(lane);
    wait_lock();
    read_counters();
    if (counter_value[18] - base[18] != 1 || counter_value[19] - base[19] != 1) begin
      fail($sformatf(
           "round %0d: AM_LOCK_LOSS moved by %0d and ALIGN_LOSS by %0d after four spoiled markers on lane %0d",
           round,
           counter_value[18] - base[18],
           counter_value[19] - base[19],
           lane
           ));
    end

    arm(instr);
    id = trigger_frame(instr, 24, 0, frame_id);
    frames_sent++;
    settle();
    if (outcome(id) == 1) good_rounds++;
    expect_outcome(id, (bound_met || lane == latest) ? GOOD : (GOOD | NONE | KILLED), $sformatf(
                   "round %0d, lane %0d with skew %0d relocked last", round, lane, lane_skew[lane]
                   ));
    instr++;
  end

  read_counters();
  $display(
      "tb: skew edge %s: %0d rounds, %0d with a good order, RX_PASS %0d, RX_FAIL %0d, LOOKUPS %0d, ALIGN_LOSS %0d",
      mode_name(), rounds, good_rounds, counter_delta(1), counter_delta(2), counter_delta(43),
      counter_delta(19));
  if (bound_met) begin
    if (counter_delta(1) != frames_sent || counter_delta(2) != 0)
      fail("frames lost or failed at the bound");
    if (counter_delta(43) != frames_sent) fail("triggers not looked up at the bound");
  end
  finish_test();
endtask

//----------------------------------------------------------------------------------------------
// AM_INTERVAL written while the 40GBASE-R datapath is disabled
//----------------------------------------------------------------------------------------------

// The write takes effect in the cycle whose edge reg_write returns after, so the rounds the TX
// receiver has counted by then are the rounds sent before it. When they already reach the new
// interval, the marker round may come in the first or the second round after the write.
task automatic am_interval_write(input int unsigned value, input string label,
                                 inout int unsigned checked);
  int unsigned sent;
  int unsigned markers_before;
  longint unsigned written_cycle;

  repeat ($urandom_range(2, 0)) @(posedge clk);
  reg_write(addr(R_AM_INTERVAL), value);
  written_cycle = cycle;
  sent = tx40_rounds;
  am_interval = value;
  tx40_grace = (sent >= value) ? 1 : 0;
  markers_before = tx40_markers;
  $display("tb: %s: AM_INTERVAL %0d written in cycle %0d, %0d rounds after the last marker round",
           label, value, written_cycle, sent);

  // the next marker round, then three at the new interval
  for (int i = 0; i < 4; i++) begin
    for (int waited = 0; tx40_markers == markers_before + i; waited++) begin
      if (waited > 4 * (value + 1100)) begin
        fail($sformatf("%s: no TX marker round within %0d cycles", label, waited));
        return;
      end
      @(posedge clk);
    end
  end
  checked++;
endtask

task automatic test_am_interval();
  int unsigned checked = 0;
  int unsigned sent;
  int unsigned value;
  int unsigned instr = 32'h3_1000;
  int frame_id;
  int ids[$];
  int good_before;
  int unsigned status;

  if (mode != 2) begin
    fail("the AM_INTERVAL test runs in 40GBASE-R only");
    $fatal(1, "tb: wrong mode");
  end

  // bring-up with the datapath left disabled
  reset_block(5, 0);
  config_feed();
  load_template(0, 64);
  config_40g();
  reg_write(addr(R_CTRL), (mode << 1));
  wait_lock();

  for (int step = 0; step < 3; step++) begin
    // raised back to 1000 where the last step left a shorter interval
    if (am_interval < 901) begin
      while (tx40_rounds < am_interval / 2) @(posedge clk);
      am_interval_write(1000, $sformatf("step %0d, raised to 1000", step), checked);
    end

    // lowered below the rounds already sent
    sent = $urandom_range(900, 500);
    while (tx40_rounds >= sent) @(posedge clk);
    while (tx40_rounds < sent) @(posedge clk);
    value = $urandom_range(400, 100);
    am_interval_write(value, $sformatf("step %0d, lowered below the rounds sent", step), checked);

    // raised
    while (tx40_rounds < am_interval / 2) @(posedge clk);
    value = $urandom_range(1000, 901);
    am_interval_write(value, $sformatf("step %0d, raised", step), checked);

    // lowered, still above the rounds sent
    sent = $urandom_range(450, 100);
    while (tx40_rounds >= sent) @(posedge clk);
    while (tx40_rounds < sent) @(posedge clk);
    value = $urandom_range(am_interval - 20, tx40_rounds + 20);
    am_interval_write(value, $sformatf("step %0d, lowered above the rounds sent", step), checked);
  end

  // the last value written to 1000 again, with the far end following at its next marker
  while (tx40_rounds < 10) @(posedge clk);
  am_interval_write(1000, "back to 1000", checked);
  if (checked < 10) fail($sformatf("%0d AM_INTERVAL writes checked, 10 or more expected", checked));

  // The far end has changed its interval with every write, so the RX lanes lose marker lock and
  // find it again at 1000. Where their slots fall right after a write is open, so nothing is read
  // until they must be aligned again, and the counters of the change are cleared.
  repeat (12 * 1001 * 3) @(posedge clk);
  wait_lock();
  reg_write(addr(R_CMD), 1);
  reg_read(addr(R_STATUS), status);
  if (status[8] == 0)
    fail($sformatf("lanes not aligned after the interval changes, STATUS %h", status));

  // traffic through the realigned lanes
  enable();
  host_sync();
  good_before = orders_good;
  for (int i = 0; i < 8; i++) begin
    arm(instr);
    ids.push_back(trigger_frame(instr, 16 + 8 * i, 40, frame_id));
    instr++;
  end
  settle(1000);
  foreach (ids[i])
    expect_outcome(ids[i], GOOD, $sformatf("order %0d after the interval changes", i));
  read_counters();
  if (counter_value[1] != 8 || counter_value[2] != 0)
    fail($sformatf(
         "RX_PASS %0d and RX_FAIL %0d after the interval changes, 8 frames sent",
         counter_value[1],
         counter_value[2]
         ));
  $display("tb: AM_INTERVAL %s: %0d writes checked, %0d TX marker rounds, %0d good orders",
           mode_name(), checked, tx40_markers, orders_good - good_before);
  finish_test("orders_good verdicts trigger_cycles tx_markers");
endtask

//----------------------------------------------------------------------------------------------
// group enabled and disabled while feed frames arrive
//----------------------------------------------------------------------------------------------

`ifndef AF_TB_NO_MODEL
import "DPI-C" function void afm_group_either(input int unsigned on);
`endif

typedef struct {
  int trigger;
  int channel;
  int unsigned seq_number;
  int messages;
} race_frame_t;

// Every frame carries one trigger of its own instrument among matched messages, so its order
// shows whether it was taken as a feed frame. Those that were must account for every lookup and
// message match, and their sequence numbers for every gap.
task automatic test_group_race();
  int bursts;
  int frames_per_burst = 50;
  int unsigned next_instr = 32'h6_0000;
  int serial = 0;
  bit seq_valid[int];
  int unsigned seq_next[int];
  int taken_total = 0;
  int frames_total = 0;
  int frame_id;
  int ids[$];

  if (!$value$plusargs("FRAMES=%d", bursts)) bursts = 400;
  bursts = (bursts + frames_per_burst - 1) / frames_per_burst;
  bring_up(60);
`ifndef AF_TB_NO_MODEL
  afm_group_either(1);
`endif

  for (int burst = 0; burst < bursts; burst++) begin
    race_frame_t sent[$];
    int unsigned first_instr = next_instr;
    int taken = 0;
    int messages_taken = 0;
    int gaps = 0;
    int threshold = (mode == 2) ? 700 : 200;

    for (int i = 0; i < frames_per_burst; i++) begin
      arm(next_instr + i);
    end
    counter_delta_start();

    for (int i = 0; i < frames_per_burst; i++) begin
      feed_frame frame;
      race_frame_t record;
      int count = $urandom_range(8, 2);
      int position = $urandom_range(count - 1, 0);

      while (u_lane0.char_value.size() > threshold) @(posedge clk);
      record.channel = 20 + $urandom_range(3, 0);
      frame = new_feed(record.channel);
      for (int m = 0; m < count; m++) begin
        if (m == position) frame.add_trigger(next_instr, 0, 50, $urandom_range(30, 20));
        else frame.add_filler($urandom_range(30, 20), MSG_TYPE_TRADE);
      end
      void'(send_feed(frame));
      record.trigger = next_trigger - 1;
      record.seq_number = frame.seq_number;
      record.messages = count;
      count_feed(frame);
      sent.push_back(record);
      next_instr++;

      repeat ($urandom_range(40, 0)) @(posedge clk);
      reg_write(addr(R_GROUP_PORT, 0), ((serial % 2) ? 32'h8000_0000 : 0) | FEED_PORT);
      serial++;
    end
    settle(600);

    // what the frames taken as feed frames account for
    foreach (sent[i]) begin
      int c = sent[i].channel;
      if (outcome(sent[i].trigger) == 2)
        fail($sformatf("burst %0d: order of trigger %0d killed", burst, sent[i].trigger));
      if (outcome(sent[i].trigger) == 0) continue;
      taken++;
      messages_taken += sent[i].messages;
      if (seq_valid.exists(c) && sent[i].seq_number > seq_next[c]) gaps++;
      if (!seq_valid.exists(c) || sent[i].seq_number + sent[i].messages > seq_next[c])
        seq_next[c] = sent[i].seq_number + sent[i].messages;
      seq_valid[c] = 1;
    end
    read_counters();
    $display(
        "tb: group race %s, burst %0d: %0d of %0d frames taken with %0d messages, FEED_FRAMES %0d, MSG_MATCH %0d, LOOKUPS %0d, FIRE %0d, SEQ_GAP %0d (%0d expected)",
        mode_name(), burst, taken, frames_per_burst, messages_taken, counter_delta(42),
        counter_delta(30), counter_delta(43), counter_delta(32), counter_delta(28), gaps);
    compared_one(CMP_FIRE_OUTCOMES);
    if (counter_delta(1) != frames_per_burst || counter_delta(2) != 0)
      fail($sformatf(
           "burst %0d: RX_PASS %0d and RX_FAIL %0d for %0d frames",
           burst,
           counter_delta(
               1
           ),
           counter_delta(
               2
           ),
           frames_per_burst
           ));
    if (counter_delta(42) != taken || counter_delta(32) != taken)
      fail($sformatf(
           "burst %0d: FEED_FRAMES %0d and FIRE %0d, but %0d frames gave an order",
           burst,
           counter_delta(
               42
           ),
           counter_delta(
               32
           ),
           taken
           ));
    if (counter_delta(30) != messages_taken || counter_delta(43) != messages_taken)
      fail($sformatf(
           "burst %0d: MSG_MATCH %0d and LOOKUPS %0d, but the frames that gave an order hold %0d messages",
           burst,
           counter_delta(
               30
           ),
           counter_delta(
               43
           ),
           messages_taken
           ));
    if (counter_delta(28) != gaps || counter_delta(29) != 0)
      fail($sformatf(
           "burst %0d: SEQ_GAP %0d and SEQ_DUP %0d, expected %0d and 0",
           burst,
           counter_delta(
               28
           ),
           counter_delta(
               29
           ),
           gaps
           ));
    taken_total += taken;
    frames_total += frames_per_burst;
  end
  if (taken_total == 0 || taken_total == frames_total)
    fail($sformatf(
         "%0d of %0d frames taken as feed frames, so the race never showed",
         taken_total,
         frames_total
         ));

  // the group steady again, on a channel of its own
  reg_write(addr(R_GROUP_PORT, 0), 32'h8000_0000 | FEED_PORT);
  settle(200);
`ifndef AF_TB_NO_MODEL
  afm_group_either(0);
`endif
  for (int i = 0; i < 8; i++) begin
    arm(next_instr);
    ids.push_back(trigger_frame(next_instr, 8 * i, 24, frame_id, 30));
    next_instr++;
  end
  settle(600);
  foreach (ids[i]) expect_outcome(ids[i], GOOD, $sformatf("order %0d with the group steady", i));
  $display("tb: group race %s: %0d of %0d frames taken as feed frames", mode_name(), taken_total,
           frames_total);
  finish_test("orders_good verdicts trigger_cycles orders_traced fire_outcomes");
endtask

//----------------------------------------------------------------------------------------------
// UDP lengths 0 to 7 among feed frames
//----------------------------------------------------------------------------------------------

task automatic test_udp_short();
  int unsigned instr = 32'h7_0000;
  int cases[$];
  int ids[$];
  int bad_sent = 0;
  int bad_to_group = 0;
  int good_sent = 0;
  int threshold = (mode == 2) ? 700 : 200;

  bring_up(60);
  for (int i = 0; i < 48; i++) arm(instr + i);
  counter_delta_start();

  for (int round = 0; round < 3; round++) begin
    cases.delete();
    for (int c = 0; c < 16; c++) cases.push_back(c);
    cases.shuffle();
    foreach (cases[k]) begin
      feed_frame frame;
      int udp_length = cases[k] % 8;
      bit to_group = cases[k] < 8;

      // 64 bytes with a good header checksum and FCS, to the group's port or another one
      while (u_lane0.char_value.size() > threshold) @(posedge clk);
      frame = new_feed(3);
      if (!to_group) frame.group_port = FEED_PORT + 100;
      if ($urandom_range(1, 0)) frame.add_filler($urandom_range(10, 8));
      frame.udp_length_delta = udp_length - (8 + frame.payload_length());
      void'(send_feed(frame, 1, 12, 1));
      if (frame.bytes.size() != 64 || {frame.bytes[38], frame.bytes[39]} != udp_length)
        fail($sformatf(
             "UDP length %0d frame of %0d bytes carries UDP length %0d",
             udp_length,
             frame.bytes.size(),
             {
               frame.bytes[38], frame.bytes[39]
             }
             ));
      bad_sent++;
      if (to_group) bad_to_group++;

      // a feed frame right behind it
      frame = new_feed(2);
      frame.add_filler($urandom_range(30, 8));
      frame.add_trigger(instr, 0, 50);
      void'(send_feed(frame));
      count_feed(frame);
      ids.push_back(next_trigger - 1);
      good_sent++;
      instr++;
    end
  end
  settle(800);

  foreach (ids[i]) expect_outcome(ids[i], GOOD, $sformatf("feed frame %0d", i));
  read_counters();
  $display(
      "tb: UDP length %s: %0d short and %0d feed frames, UDP_LENGTH %0d, RX_FAIL %0d, RX_PASS %0d, FEED_FRAMES %0d, LOOKUPS %0d",
      mode_name(), bad_sent, good_sent, counter_delta(12), counter_delta(2), counter_delta(1),
      counter_delta(42), counter_delta(43));
  if (counter_delta(12) != bad_sent || counter_delta(2) != bad_sent)
    fail($sformatf(
         "UDP_LENGTH %0d and RX_FAIL %0d for %0d short UDP lengths",
         counter_delta(
             12
         ),
         counter_delta(
             2
         ),
         bad_sent
         ));
  // FEED_FRAMES counts a match of an enabled group, which a short UDP length to the group's port
  // may be taken as or not.
  if (counter_delta(
          1
      ) != good_sent || counter_delta(
          42
      ) < good_sent || counter_delta(
          42
      ) > good_sent + bad_to_group)
    fail($sformatf(
         "RX_PASS %0d and FEED_FRAMES %0d for %0d feed frames",
         counter_delta(
             1
         ),
         counter_delta(
             42
         ),
         good_sent
         ));
  if (counter_delta(30) != good_sent || counter_delta(43) != good_sent)
    fail($sformatf(
         "MSG_MATCH %0d and LOOKUPS %0d for %0d triggers",
         counter_delta(
             30
         ),
         counter_delta(
             43
         ),
         good_sent
         ));
  if (counter_delta(24) != 0 || counter_delta(25) != 0 || counter_delta(26) != 0)
    fail("feed header, short or truncated message counted for a frame that is no feed frame");
  finish_test("orders_good verdicts trigger_cycles orders_traced");
endtask
