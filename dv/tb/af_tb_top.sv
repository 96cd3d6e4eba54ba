`timescale 1ns / 1ps

// Top-level testbench of the port engine
module af_tb_top;
  import af_tb_pkg::*;

  // clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;

  always #1.25 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ports
  logic [3:0][65:0] rx_block;
  logic [3:0] rx_valid;
  logic [3:0] rx_slip;
  logic [3:0] tx_ready = '0;
  logic [3:0][65:0] tx_block;
  logic [3:0] tx_valid;

  logic [15:0] s_axil_awaddr = '0;
  logic s_axil_awvalid = 1'b0;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready = 1'b1;
  logic [15:0] s_axil_araddr = '0;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready = 1'b1;

  logic [127:0] m_axis_rx_tdata;
  logic [15:0] m_axis_rx_tkeep;
  logic m_axis_rx_tlast;
  logic [0:0] m_axis_rx_tuser;
  logic m_axis_rx_tvalid;
  logic m_axis_rx_tready = 1'b0;

  logic [127:0] s_axis_tx_tdata = '0;
  logic [15:0] s_axis_tx_tkeep = '0;
  logic s_axis_tx_tlast = 1'b0;
  logic [0:0] s_axis_tx_tuser = '0;
  logic s_axis_tx_tvalid = 1'b0;
  logic s_axis_tx_tready;

  af_t2t_top dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rx_block        (rx_block),
      .rx_valid        (rx_valid),
      .rx_slip         (rx_slip),
      .tx_ready        (tx_ready),
      .tx_block        (tx_block),
      .tx_valid        (tx_valid),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .m_axis_rx_tdata (m_axis_rx_tdata),
      .m_axis_rx_tkeep (m_axis_rx_tkeep),
      .m_axis_rx_tlast (m_axis_rx_tlast),
      .m_axis_rx_tuser (m_axis_rx_tuser),
      .m_axis_rx_tvalid(m_axis_rx_tvalid),
      .m_axis_rx_tready(m_axis_rx_tready),
      .s_axis_tx_tdata (s_axis_tx_tdata),
      .s_axis_tx_tkeep (s_axis_tx_tkeep),
      .s_axis_tx_tlast (s_axis_tx_tlast),
      .s_axis_tx_tuser (s_axis_tx_tuser),
      .s_axis_tx_tvalid(s_axis_tx_tvalid),
      .s_axis_tx_tready(s_axis_tx_tready)
  );

  int unsigned rx_slip_count;

  always @(posedge clk) if (rx_slip[0]) rx_slip_count++;

  // RX lane models
  af_tb_rx_lane #(
      .LANE(0)
  ) u_lane0 (
      .clk  (clk),
      .cycle(cycle),
      .slip (rx_slip[0]),
      .block(rx_block[0]),
      .valid(rx_valid[0])
  );

  af_tb_rx_lane #(
      .LANE(1)
  ) u_lane1 (
      .clk  (clk),
      .cycle(cycle),
      .slip (rx_slip[1]),
      .block(rx_block[1]),
      .valid(rx_valid[1])
  );

  af_tb_rx_lane #(
      .LANE(2)
  ) u_lane2 (
      .clk  (clk),
      .cycle(cycle),
      .slip (rx_slip[2]),
      .block(rx_block[2]),
      .valid(rx_valid[2])
  );

  af_tb_rx_lane #(
      .LANE(3)
  ) u_lane3 (
      .clk  (clk),
      .cycle(cycle),
      .slip (rx_slip[3]),
      .block(rx_block[3]),
      .valid(rx_valid[3])
  );

  // TX gearbox requests, the four lanes in the same cycle
  real tx_rate = 0.390625;
  real tx_credit = 0.5;
  bit  tx_run;

  // A lane requests at most every other cycle where the block rate allows it (all but 25GBASE-R).
  always @(posedge clk) begin
    if (tx_run) begin
      tx_credit += tx_rate;
      if (tx_credit >= 1.0 && !(tx_ready[0] && tx_rate < 0.5)) begin
        tx_credit -= 1.0;
        tx_ready <= '1;
      end else begin
        tx_ready <= '0;
      end
    end else begin
      tx_ready <= '0;
    end
  end

  // test state
  string test_name;
  int mode;
  real lane_rate;
  int seed;
  int unsigned watchdog_cycles;
  bit in_reset = 1;
  int unsigned blocks_since_reset[4];
  bit checks_on;
  int unsigned reset_edges;
  real copy_stall;
  bit copy_hold;
  string pcap_path;
  int verbose;

  // reset window as the block sees it: low, then two more rising edges
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_edges <= 0;
      in_reset <= 1'b1;
    end else if (reset_edges < 1) begin
      reset_edges <= reset_edges + 1;
    end else begin
      in_reset <= 1'b0;
    end
  end

  // The block is in reset as soon as rst_n is low, and only the release passes the synchronizer.
  // Every output register has been cleared, or has loaded tx_ready, by the first rising edge with
  // rst_n low, even in a netlist that starts from x. The reset checks therefore start in the cycle
  // after that edge. At a later reset checks_on adds the edge itself, because the ports were known.
  bit reset_taken;

  always @(posedge clk) begin
    if (!rst_n) reset_taken <= 1'b1;
    else if (!in_reset) reset_taken <= 1'b0;
  end

  //--------------------------------------------------------------------------------------------
  // port monitor: every model call happens here, in a fixed order within the cycle
  //--------------------------------------------------------------------------------------------

  // register slave
  bit [15:0] read_addr_pending[$];
  bit write_wait_b;
  bit [15:0] write_addr_held;
  bit [31:0] write_data_held;
  bit [3:0] write_strb_held;
  bit read_wait_r;
  int unsigned bresp_seen;
  int unsigned rresp_seen;
  bit [31:0] rdata_seen;
  int unsigned write_accepts;
  int unsigned write_responses;
  bit write_unanswered;
  int unsigned read_accepts;
  int unsigned read_responses;
  longint unsigned write_accept_cycle;
  longint unsigned read_accept_cycle;
  longint unsigned first_cycle_after_reset;
  int unsigned host_beats;

  // host TX stream
  bit host_abort_seen;

  // RX copy stream
  bit copy_stalled;
  bit [127:0] copy_last_data;
  bit [15:0] copy_last_keep;
  bit copy_last_last;
  int unsigned copy_frames;
  int unsigned copy_failed;

  // RX gaps per lane
  bit [3:0] rx_valid_before;
  int unsigned rx_gap[4];
  bit rx_seen[4];

  // TX lanes
  bit [3:0] tx_ready_before;
  bit [57:0] tx_scramble_state;
  bit tx_in_frame;
  byte unsigned tx_frame[$];
  longint unsigned tx_start_cycle;
  int tx_idles_after;
  int tx_idles_needed;
  bit [65:0] tx_idle_lane[4];
  bit tx_idle_known[4];
  bit first_cycle_out;
  longint unsigned tx_request_cycles[$];
  bit tx_accept_lane4;
  int tx_preamble_left;

  // MODE as the block holds it, and the 40GBASE-R receiver of the TX lanes
  int dut_mode;
  bit dut_enabled;
  int tx_mode_settle;
  bit tx_load_only;
  bit tx40_locked;
  bit tx40_first;
  int tx40_rounds;
  int tx40_early_rounds;
  int unsigned tx40_markers;
  bit [7:0] tx40_bip[4];
  int unsigned tx40_bip_errors;
  longint tx40_marker_cycles[$];
  bit tx40_bip_errors_expected;
  int tx40_grace;

  // the 40GBASE-R self-test runs the model on the RX lanes only
  bit model_rx_only;

  function automatic string mode_name();
    return (mode == 2) ? "40G" : (mode == 1) ? "25G" : "10G";
  endfunction

  // the block holds MODE while enabled, and ignores the value 3
  function automatic void note_ctrl_write(bit [31:0] data, bit [3:0] strb);
    int written = data[2:1];
    if (!strb[0]) return;
    if (!dut_enabled && written != 3 && written != dut_mode) begin
      dut_mode = written;
      tx_mode_settle = 8;
      tx40_locked = 0;
      tx40_first = (written == 2);
      tx40_early_rounds = 0;
      for (int lane = 0; lane < 4; lane++) tx_idle_known[lane] = 0;
    end
    dut_enabled = data[0];
  endfunction

  // One round of the four TX lanes in 40GBASE-R: markers, their spacing and BIP, then the blocks
  // in PCS lane order through the descrambler and decoder
  function automatic void tx_round40();
    bit [65:0] blocks[4];
    int markers = 0;

    if (tx_valid != 4'hF) begin
      fail($sformatf("TX lanes answer apart in 40GBASE-R: tx_valid %b", tx_valid));
      return;
    end
    for (int l = 0; l < 4; l++) begin
      blocks[l] = tx_block[l];
      if (marker_lane(blocks[l]) >= 0) markers++;
    end

    if (!tx40_locked) begin
      if (markers == 4) begin
        for (int l = 0; l < 4; l++) begin
          if (marker_lane(blocks[l]) != l)
            fail($sformatf("TX lane %0d sends the marker of PCS lane %0d", l, marker_lane(blocks[l])
                 ));
          if (tx40_first && marker_bip3(blocks[l]) != 0) begin
            fail($sformatf(
                 "first TX marker round after entering 40GBASE-R has BIP3 %h on lane %0d",
                 marker_bip3(
                     blocks[l]
                 ),
                 l
                 ));
          end
          if (marker_bip7(blocks[l]) != ~marker_bip3(blocks[l]))
            fail($sformatf("TX marker on lane %0d: BIP7 is not ~BIP3", l));
          tx40_bip[l] = bip3_of(blocks[l]);
        end
        tx40_first  = 0;
        tx40_locked = 1;
        tx40_rounds = 0;
        tx40_markers++;
        tx_load_only = 1;
      end else if (markers != 0) begin
        fail($sformatf("TX marker round with markers on %0d lanes", markers));
      end else if (tx_mode_settle == 0) begin
        tx40_early_rounds++;
        if (tx40_early_rounds == 2)
          fail("TX data rounds before the first marker round in 40GBASE-R");
      end
      return;
    end

    // An AM_INTERVAL write can leave the rounds sent at or above the new interval. The marker
    // round may then wait for tx40_grace more rounds.
    if (tx40_rounds >= am_interval && (markers != 0 || tx40_grace == 0)) begin
      compared_one(CMP_TX_MARKERS);
      tx40_grace = 0;
      for (int l = 0; l < 4; l++) begin
        if (!marker_matches(blocks[l], l)) begin
          fail($sformatf(
               "TX lane %0d: no marker after %0d rounds, block %h", l, am_interval, blocks[l]));
        end else begin
          if (marker_bip3(blocks[l]) != tx40_bip[l]) begin
            tx40_bip_errors++;
            if (!tx40_bip_errors_expected) begin
              fail(
                  $sformatf(
                  "TX lane %0d: marker BIP3 %h, computed %h", l, marker_bip3(blocks[l]), tx40_bip[l]
                  ));
            end
          end
          if (marker_bip7(blocks[l]) != ~marker_bip3(blocks[l]))
            fail($sformatf("TX marker on lane %0d: BIP7 is not ~BIP3", l));
        end
        tx40_bip[l] = bip3_of(blocks[l]);
      end
      tx40_rounds = 0;
      tx40_markers++;
      tx40_marker_cycles.push_back(cycle);
      if (tx40_marker_cycles.size() > 64) void'(tx40_marker_cycles.pop_front());
      return;
    end
    if (markers != 0)
      fail($sformatf("TX marker in data round %0d of %0d", tx40_rounds + 1, am_interval));
    if (tx40_grace > 0) tx40_grace--;
    for (int l = 0; l < 4; l++) tx40_bip[l] ^= bip3_of(blocks[l]);
    tx40_rounds++;
    for (int l = 0; l < 4; l++) tx_decode(blocks[l]);
  endfunction

  function automatic void tx_frame_end(int how);
    int model_result;
    longint model_trigger;
    int model_kind;

    model_result = 0;
    model_trigger = -1;
    model_kind = 0;
`ifndef AF_TB_NO_MODEL
    if (!model_rx_only) begin
      foreach (tx_frame[i]) afm_tx_byte(tx_frame[i]);
      model_result = afm_tx_end(how, tx_start_cycle);
      model_trigger = longint'(afm_last_trigger_cycle());
      model_kind = afm_last_tx_kind();
    end
    if (model_result != 0) begin
      fail($sformatf(
           "model rejects TX frame of %0d bytes ended by %s, started in cycle %0d",
           tx_frame.size(),
           how ? "an error block" : "a terminate",
           tx_start_cycle
           ));
    end
    if (verbose > 0 && (model_kind == 1 || model_kind == 2)) begin
      if (model_trigger != -1) begin
        $display("tb: order started in cycle %0d, model trigger cycle %0d, latency %0d",
                 tx_start_cycle, model_trigger, longint'(tx_start_cycle) - model_trigger);
      end
    end
`endif
    if (verbose > 0) begin
      $display("tb: TX frame of %0d bytes from cycle %0d to %0d, %s", tx_frame.size(),
               tx_start_cycle, cycle, how ? "error block" : "terminate");
    end
    order_seen(tx_frame, how, longint'(tx_start_cycle));
`ifndef AF_TB_NO_MODEL
    // only a good order's price is sure to be the message's, since noise may have hit a killed one
    if ((model_kind == 1) && tx_frame.size() >= ORDER_PRICE_OFF + 8) begin
      int id = int'(get_le(tx_frame, ORDER_PRICE_OFF, 8));
      if (triggers.exists(id) && triggers[id].done_cycle >= 0) compared_one(CMP_TRIGGER_CYCLES);
      if (triggers.exists(
              id
          ) && triggers[id].done_cycle >= 0 && model_trigger != triggers[id].done_cycle) begin
        fail($sformatf(
             "trigger %0d completed in cycle %0d, the model says %0d",
             id,
             triggers[id].done_cycle,
             model_trigger
             ));
      end
    end
`endif
    if (how == 0 && fcs_good(tx_frame)) begin
      for (int i = 0; i < tx_frame.size() - 4; i++) tb_pcap_byte(tx_frame[i]);
      tb_pcap_end(tx_start_cycle);
      compared_one(CMP_PCAP_FRAMES);
    end
    tx_frame.delete();
    tx_in_frame = 0;
  endfunction

  function automatic void tx_decode(bit [65:0] line);
    bit [63:0] payload;
    byte unsigned block_type;
    int k;

    // descrambled inline, because a nested inout argument loses its update in one simulator
    for (int i = 0; i < 64; i++) begin
      payload[i] = line[i+2] ^ tx_scramble_state[38] ^ tx_scramble_state[57];
      tx_scramble_state = {tx_scramble_state[56:0], line[i+2]};
    end
    block_type = payload[7:0];
    compared_one(CMP_TX_BLOCKS);

    // after a mode change or a marker lock the first block only loads the descrambler
    if (tx_load_only) begin
      tx_load_only = 0;
      return;
    end

    if (line[1:0] == SYNC_DATA) begin
      if (!tx_in_frame) begin
        fail("TX data block outside a frame");
      end else begin
        for (int i = 0; i < 8; i++) begin
          if (tx_preamble_left > 0) begin
            if (payload[8*i+:8] != ((tx_preamble_left == 1) ? 8'hD5 : 8'h55))
              fail("TX preamble after a lane 4 start");
            tx_preamble_left--;
          end else begin
            tx_frame.push_back(payload[8*i+:8]);
          end
        end
      end
      return;
    end
    if (line[1:0] != SYNC_CTRL) begin
      fail($sformatf("TX block with sync header %b", line[1:0]));
      return;
    end

    if (block_type == 8'h78) begin
      if (tx_in_frame) fail("TX start inside a frame");
      if (payload[63:8] != 56'hD5_5555_5555_5555) fail($sformatf("TX preamble %h", payload[63:8]));
      if (tx_idles_after < tx_idles_needed) begin
        fail($sformatf("TX start after %0d idle blocks, %0d needed", tx_idles_after, tx_idles_needed
             ));
      end
      tx_in_frame = 1;
      tx_frame.delete();
      tx_start_cycle = cycle;
      return;
    end

    if (block_type == 8'h33 && tx_accept_lane4) begin
      if (tx_in_frame) fail("TX start inside a frame");
      if (payload[63:40] != 24'h55_5555 || payload[35:8] != 0) fail("TX lane 4 start block");
      tx_in_frame = 1;
      tx_preamble_left = 4;
      tx_frame.delete();
      tx_start_cycle = cycle;
      return;
    end

    if (block_type == 8'h1E) begin
      if (payload[63:8] == 56'h0) begin
        if (tx_in_frame) fail("TX idle inside a frame");
        tx_idles_after++;
        return;
      end
      if (payload[63:8] == error_block() >> 10) begin
        if (!tx_in_frame) fail("TX error block outside a frame");
        else tx_frame_end(1);
        tx_idles_after  = 0;
        tx_idles_needed = 1;
        return;
      end
      fail($sformatf("TX control block with codes %h", payload[63:8]));
      return;
    end

    k = term_bytes(block_type);
    if (k >= 0) begin
      if (!tx_in_frame) begin
        fail("TX terminate outside a frame");
        return;
      end
      for (int i = 0; i < k; i++) tx_frame.push_back(payload[8+8*i+:8]);
      if ((payload >> (8 + 8 * k)) != 0)
        fail($sformatf("TX terminate T%0d with codes that are not idle", k));
      tx_frame_end(0);
      tx_idles_after  = 0;
      tx_idles_needed = (k >= 5) ? 2 : 1;
      return;
    end
    fail($sformatf("TX control block of type %h", block_type));
  endfunction

  function automatic void unknown_port(string port, string when, string value);
    fail($sformatf("%s unknown %s: %s", port, when, value));
  endfunction

  // The control outputs and the responses must be known in every cycle in which the reset checks
  // run and after reset, and data whenever its valid is high. The bytes of a copy beat that
  // tkeep leaves out carry no data, so only the kept ones must be known.
  function automatic void check_known();
    string when;

    if (in_reset && !(checks_on || reset_taken)) return;
    when = in_reset ? "in reset" : "after reset";

    // control outputs
    if ($isunknown(s_axil_awready))
      unknown_port("s_axil_awready", when, $sformatf("%b", s_axil_awready));
    if ($isunknown(s_axil_wready))
      unknown_port("s_axil_wready", when, $sformatf("%b", s_axil_wready));
    if ($isunknown(s_axil_bvalid))
      unknown_port("s_axil_bvalid", when, $sformatf("%b", s_axil_bvalid));
    if ($isunknown(s_axil_bresp)) unknown_port("s_axil_bresp", when, $sformatf("%b", s_axil_bresp));
    if ($isunknown(s_axil_arready))
      unknown_port("s_axil_arready", when, $sformatf("%b", s_axil_arready));
    if ($isunknown(s_axil_rvalid))
      unknown_port("s_axil_rvalid", when, $sformatf("%b", s_axil_rvalid));
    if ($isunknown(s_axil_rresp)) unknown_port("s_axil_rresp", when, $sformatf("%b", s_axil_rresp));
    if ($isunknown(m_axis_rx_tvalid))
      unknown_port("m_axis_rx_tvalid", when, $sformatf("%b", m_axis_rx_tvalid));
    if ($isunknown(s_axis_tx_tready))
      unknown_port("s_axis_tx_tready", when, $sformatf("%b", s_axis_tx_tready));
    if ($isunknown(rx_slip)) unknown_port("rx_slip", when, $sformatf("%b", rx_slip));
    if ($isunknown(tx_valid)) unknown_port("tx_valid", when, $sformatf("%b", tx_valid));

    // responses and data with their valid
    for (int lane = 0; lane < 4; lane++) begin
      if (tx_valid[lane] === 1'b1 && $isunknown(tx_block[lane])) begin
        unknown_port($sformatf("tx_block[%0d]", lane), "with tx_valid", $sformatf(
                     "%h", tx_block[lane]));
      end
    end
    if (s_axil_rvalid === 1'b1 && $isunknown(s_axil_rdata))
      unknown_port("s_axil_rdata", "with s_axil_rvalid", $sformatf("%h", s_axil_rdata));
    if (m_axis_rx_tvalid === 1'b1) begin
      if ($isunknown(m_axis_rx_tkeep))
        unknown_port("m_axis_rx_tkeep", "with m_axis_rx_tvalid", $sformatf("%h", m_axis_rx_tkeep));
      if ($isunknown(m_axis_rx_tlast))
        unknown_port("m_axis_rx_tlast", "with m_axis_rx_tvalid", $sformatf("%b", m_axis_rx_tlast));
      if ($isunknown(m_axis_rx_tuser))
        unknown_port("m_axis_rx_tuser", "with m_axis_rx_tvalid", $sformatf("%b", m_axis_rx_tuser));
      for (int i = 0; i < 16; i++) begin
        if (m_axis_rx_tkeep[i] === 1'b1 && $isunknown(m_axis_rx_tdata[8*i+:8])) begin
          unknown_port("m_axis_rx_tdata", $sformatf("in kept byte %0d", i), $sformatf(
                       "%h", m_axis_rx_tdata));
          break;
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    now_cycle = cycle;
`ifndef AF_TB_NO_MODEL
    afm_cycle(cycle);
`endif
    check_known();

    // reset behaviour of the ports
    if (in_reset && (checks_on || reset_taken)) begin
      compared_one(CMP_RESET_CYCLES);
      if (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid) begin
        fail("register slave active in reset");
      end
      if (m_axis_rx_tvalid || s_axis_tx_tready) fail("stream port active in reset");
      if (rx_slip != 0) fail("rx_slip in reset");
      for (int lane = 0; lane < 4; lane++) begin
        if (tx_valid[lane] && tx_block[lane] != error_block()) begin
          fail($sformatf("TX lane %0d sends %h in reset, not the error block", lane, tx_block[lane]
               ));
        end
      end
      read_addr_pending.delete();
      write_wait_b = 0;
      write_unanswered = 0;
      read_wait_r = 0;
      host_abort_seen = 0;
      copy_stalled = 0;
      tx_in_frame = 0;
      tx_frame.delete();
      tx_scramble_state = '1;
      tx_idles_after = 2;
      tx_idles_needed = 0;
      for (int lane = 0; lane < 4; lane++) tx_idle_known[lane] = 0;
      dut_mode = 0;
      dut_enabled = 0;
      tx40_locked = 0;
      tx_load_only = 0;
      tx_mode_settle = 0;
    end

    if (verbose > 2) begin
      $display("tb: cycle %0d: aw %b%b w %b%b b %b%b ar %b%b r %b%b", cycle, s_axil_awvalid,
               s_axil_awready, s_axil_wvalid, s_axil_wready, s_axil_bvalid, s_axil_bready,
               s_axil_arvalid, s_axil_arready, s_axil_rvalid, s_axil_rready);
    end

    // register writes and reads
    if (!in_reset) begin
      if (write_wait_b && !s_axil_bvalid) fail("bvalid did not rise in the cycle after the write");
      if (write_wait_b && s_axil_arready) fail("arready high in the cycle in which bvalid rises");
      if (s_axil_bvalid && !write_unanswered)
        fail("bvalid without a write waiting for its response");
      // a write takes effect at the end of the cycle in which bvalid rises, so the model hears of it then
`ifndef AF_TB_NO_MODEL
      if (write_wait_b) afm_reg_write(write_addr_held, write_data_held, write_strb_held);
`endif
      if (write_wait_b && write_addr_held == addr(R_CTRL))
        note_ctrl_write(write_data_held, write_strb_held);
      write_wait_b = 0;
      if (s_axil_bvalid && s_axil_bready) begin
        bresp_seen = s_axil_bresp;
        write_responses++;
        write_unanswered = 0;
`ifndef AF_TB_NO_MODEL
        if (afm_reg_write_check(write_addr_held, s_axil_bresp) != 0) begin
          fail($sformatf("model rejects write response %0d to %h", s_axil_bresp, write_addr_held));
        end
`endif
      end
      if (s_axil_awvalid && s_axil_wvalid && (s_axil_awready != s_axil_wready)) begin
        fail("awready and wready differ");
      end
      if (s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready) begin
        write_addr_held = s_axil_awaddr;
        write_data_held = s_axil_wdata;
        write_strb_held = s_axil_wstrb;
        write_wait_b = 1;
        write_unanswered = 1;
        write_accepts++;
        write_accept_cycle = cycle;
      end

      if (read_wait_r && !s_axil_rvalid) fail("rvalid did not rise in the cycle after the read");
      if (s_axil_rvalid && s_axil_rready) begin
        if (read_addr_pending.size() == 0) begin
          fail("read data without a read");
        end else begin
`ifndef AF_TB_NO_MODEL
          if (afm_reg_read_check(read_addr_pending[0], s_axil_rdata, s_axil_rresp) != 0) begin
            fail($sformatf(
                 "model rejects read of %h: data %h resp %0d",
                 read_addr_pending[0],
                 s_axil_rdata,
                 s_axil_rresp
                 ));
          end
`endif
          void'(read_addr_pending.pop_front());
          rresp_seen = s_axil_rresp;
          rdata_seen = s_axil_rdata;
          read_responses++;
        end
      end
      read_wait_r = 0;
      if (s_axil_arvalid && s_axil_arready) begin
        read_addr_pending.push_back(s_axil_araddr);
        read_wait_r = 1;
        read_accepts++;
        read_accept_cycle = cycle;
      end
    end

    if (!in_reset && first_cycle_out) first_cycle_after_reset = cycle;

    // host TX beats
    if (!in_reset && s_axis_tx_tvalid && s_axis_tx_tready) begin
      host_beats++;
      for (int i = 0; i < 16; i++) begin
        if (s_axis_tx_tkeep[i]) begin
`ifndef AF_TB_NO_MODEL
          afm_host_tx_byte(s_axis_tx_tdata[8*i+:8]);
`endif
        end
      end
      // the model learns of a broken tkeep as an abort, which is what it must cause
      if (s_axis_tx_tuser[0]) host_abort_seen = 1;
      if (!s_axis_tx_tlast && s_axis_tx_tkeep != '1) host_abort_seen = 1;
      if (s_axis_tx_tlast && (s_axis_tx_tkeep == 0 || ((s_axis_tx_tkeep + 1) & s_axis_tx_tkeep) != 0)) begin
        host_abort_seen = 1;
      end
      if (s_axis_tx_tlast) begin
`ifndef AF_TB_NO_MODEL
        if (afm_host_tx_end(host_abort_seen) != 0) fail("model rejects a host frame");
`endif
        host_abort_seen = 0;
      end
    end

    // RX lanes, with the gaps before each block. The block ignores rx_block in reset.
    for (int lane = 0; lane < 4; lane++) begin
      if (rx_valid[lane] && !in_reset) begin
`ifndef AF_TB_NO_MODEL
        if (rx_gap[lane] != 0 && rx_seen[lane]) afm_rx_gap(lane, rx_gap[lane]);
        afm_rx_block(lane, rx_block[lane][65:2], rx_block[lane][1:0], cycle);
`endif
        rx_gap[lane]  = 0;
        rx_seen[lane] = 1;
      end else begin
        rx_gap[lane]++;
      end
    end

    if (!in_reset && dut_mode != 2 && rx_slip[3:1] != 0) fail("rx_slip on an unused lane");

    // slips against the lock rule, after the blocks of the cycle
`ifndef AF_TB_NO_MODEL
    for (int lane = 0; lane < 4; lane++) if (!in_reset && rx_slip[lane]) afm_rx_slip(lane);
`endif

    // the interface's spacing of valid blocks in 40GBASE-R, kept by the lane models
    for (int lane = 0; lane < 4; lane++) begin
      if (dut_mode == 2 && rx_valid[lane] && rx_valid_before[lane]) begin
        fail($sformatf("lane model sends valid blocks on lane %0d in adjacent cycles", lane));
      end
    end
    rx_valid_before = rx_valid;

    // a slip answers an invalid header, so none can come before a block has arrived since reset
    for (int lane = 0; lane < 4; lane++) begin
      if (in_reset) begin
        blocks_since_reset[lane] = 0;
      end else begin
        if (rx_slip[lane] && blocks_since_reset[lane] == 0) begin
          fail($sformatf("rx_slip on lane %0d before any block since reset", lane));
        end
        if (rx_valid[lane]) blocks_since_reset[lane]++;
      end
    end

    // TX lanes
    if (checks_on || reset_taken) compared_one(CMP_TX_HANDSHAKE);
    for (int lane = 0; lane < 4 && (checks_on || reset_taken); lane++) begin
      if (tx_valid[lane] !== tx_ready_before[lane]) begin
        fail($sformatf(
             "TX lane %0d: tx_valid %b, tx_ready one cycle earlier %b",
             lane,
             tx_valid[lane],
             tx_ready_before[lane]
             ));
      end
    end
    tx_ready_before = tx_ready;
    if (tx_ready[0]) begin
      tx_request_cycles.push_back(cycle);
      if (tx_request_cycles.size() > 256) void'(tx_request_cycles.pop_front());
    end
    if (!in_reset) begin
      // The request of the last cycle in reset may still be answered with the raw error block.
      if (tx_mode_settle > 0) tx_mode_settle--;
      if (dut_mode == 2) begin
        if (tx_valid != 0) tx_round40();
      end else if (tx_valid[0] && tx_mode_settle > 0) begin
        tx_load_only = 1;
        tx_decode(tx_block[0]);
      end else if (tx_valid[0] && !(first_cycle_out && tx_block[0] == error_block())) begin
        tx_decode(tx_block[0]);
      end
      for (int lane = 1; lane < 4; lane++) begin
        if (tx_valid[lane] && dut_mode != 2 && tx_mode_settle == 0 && !(first_cycle_out && tx_block[lane] == error_block())) begin
          if (!tx_idle_known[lane]) begin
            tx_idle_lane[lane]  = tx_block[lane];
            tx_idle_known[lane] = 1;
          end else begin
            compared_one(CMP_TX_UNUSED_LANES);
            if (tx_block[lane] != tx_idle_lane[lane]) begin
              fail($sformatf("unused TX lane %0d changed its block", lane));
              tx_idle_lane[lane] = tx_block[lane];
            end
          end
        end
      end
    end

    // RX copy beats
    if (!in_reset) begin
      if (copy_stalled) begin
        if (!m_axis_rx_tvalid || m_axis_rx_tdata != copy_last_data || m_axis_rx_tkeep != copy_last_keep
            || m_axis_rx_tlast != copy_last_last) begin
          fail("RX copy beat changed while stalled");
        end
      end
      copy_stalled   = m_axis_rx_tvalid && !m_axis_rx_tready;
      copy_last_data = m_axis_rx_tdata;
      copy_last_keep = m_axis_rx_tkeep;
      copy_last_last = m_axis_rx_tlast;
      if (m_axis_rx_tvalid && m_axis_rx_tready) begin
        compared_one(CMP_COPY_BEATS);
        if (!m_axis_rx_tlast && m_axis_rx_tkeep != '1) fail("RX copy beat not full before tlast");
        if (m_axis_rx_tlast && (m_axis_rx_tkeep == 0 || ((m_axis_rx_tkeep + 1) & m_axis_rx_tkeep) != 0)) begin
          fail($sformatf("RX copy last beat tkeep %h", m_axis_rx_tkeep));
        end
        if (!m_axis_rx_tlast && m_axis_rx_tuser[0])
          fail("RX copy tuser on a beat that is not the last");
        for (int i = 0; i < 16; i++) begin
          if (m_axis_rx_tkeep[i]) begin
`ifndef AF_TB_NO_MODEL
            afm_copy_byte(m_axis_rx_tdata[8*i+:8]);
`endif
          end
        end
        if (m_axis_rx_tlast) begin
`ifndef AF_TB_NO_MODEL
          if (afm_copy_end(m_axis_rx_tuser[0]) != 0) fail("model rejects an RX copy frame");
`endif
          copy_frames++;
          if (m_axis_rx_tuser[0]) copy_failed++;
        end
      end
    end
    first_cycle_out = in_reset;
  end

  // RX copy sink readiness
  always @(posedge clk) begin
    if (copy_hold) m_axis_rx_tready <= 1'b0;
    else m_axis_rx_tready <= (copy_stall == 0.0) || (real'($urandom) / 4294967296.0 >= copy_stall);
  end

  //--------------------------------------------------------------------------------------------
  // register master
  //--------------------------------------------------------------------------------------------

  // Handshakes are taken from the monitor, which samples at the edge, and the masters look at its
  // record a little after the edge. Two simulators order a resumed task and the edge's updates
  // differently, so a task never samples the block's outputs itself.
  task automatic after_edge();
    @(posedge clk);
    #0.1;
  endtask

  task automatic reg_write(input int unsigned address, input int unsigned data,
                           input bit [3:0] strb = 4'hF);
    int unsigned accepts;
    int unsigned responses;
    #0.1;
    accepts = write_accepts;
    responses = write_responses;
    s_axil_awaddr = address[15:0];
    s_axil_wdata = data;
    s_axil_wstrb = strb;
    s_axil_awvalid = 1'b1;
    s_axil_wvalid = 1'b1;
    s_axil_bready = 1'b1;
    do after_edge(); while (write_accepts == accepts);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    while (write_responses == responses) after_edge();
    if (verbose > 1)
      $display("tb: cycle %0d: write %h to %h, response %0d", cycle, data, address, bresp_seen);
  endtask

  task automatic reg_read(input int unsigned address, output int unsigned data);
    int unsigned accepts;
    int unsigned responses;
    #0.1;
    accepts = read_accepts;
    responses = read_responses;
    s_axil_araddr = address[15:0];
    s_axil_arvalid = 1'b1;
    s_axil_rready = 1'b1;
    do after_edge(); while (read_accepts == accepts);
    s_axil_arvalid = 1'b0;
    while (read_responses == responses) after_edge();
    data = rdata_seen;
    if (verbose > 1)
      $display("tb: cycle %0d: read %h from %h, response %0d", cycle, data, address, rresp_seen);
  endtask

  task automatic reg_expect(input int unsigned address, input int unsigned expected,
                            input string name);
    int unsigned data;
    reg_read(address, data);
    compared_one(CMP_REG_EXPECT);
    if (data != expected) fail($sformatf("%s reads %h, expected %h", name, data, expected));
  endtask

  task automatic wait_status_clear(input int unsigned mask, input string name);
    int unsigned status;
    for (int i = 0; i < 200; i++) begin
      reg_read(addr(R_STATUS), status);
      if ((status & mask) == 0) return;
    end
    fail($sformatf("%s stays busy", name));
  endtask

  //--------------------------------------------------------------------------------------------
  // configuration
  //--------------------------------------------------------------------------------------------

  task automatic config_feed();
    reg_write(addr(R_GROUP_ADDR, 0), FEED_GROUP);
    reg_write(addr(R_GROUP_PORT, 0), 32'h8000_0000 | FEED_PORT);
    reg_write(addr(R_MT_OFFSETS, 0), MSG_INSTR_OFF | (MSG_PRICE_OFF << 8) | (MSG_QTY_OFF << 16));
    reg_write(addr(R_MT_TYPE, 0), 32'h8000_0000 | MSG_TYPE_TRADE);
  endtask

  task automatic load_template(input int index, input int length, input bit udp_checksum = 1);
    byte unsigned image [$];
    int unsigned  word;
    int unsigned  patch;

    build_order_template(image, length, udp_checksum, index);
    while (image.size() % 16 != 0) image.push_back(8'h00);
    for (int line = 0; line < image.size() / 16; line++) begin
      for (int w = 0; w < 4; w++) begin
        word = {
          image[16*line+4*w+3], image[16*line+4*w+2], image[16*line+4*w+1], image[16*line+4*w]
        };
        reg_write(addr(R_TR_DATA, w), word);
      end
      reg_write(addr(R_TR_CMD), line | (index << 4) | 32'h100);
      wait_status_clear(STATUS_TR_BUSY, "TR_BUSY");
    end
    patch = 32'h0F | ((length >= ORDER_SEQ_OFF + 4) ? 32'h10 : 32'h0);
    reg_write(addr(R_TD_HDR, index), ORDER_IP_OFF | (ORDER_UDP_OFF << 8));
    reg_write(addr(R_TD_PATCH, index), patch);
    reg_write(
        addr(R_TD_OFFSETS, index),
        ORDER_PRICE_OFF | (ORDER_QTY_OFF << 8) | (ORDER_INSTR_OFF << 16) | (ORDER_SEQ_OFF << 24));
    reg_write(addr(R_TD_SEQ, index), 32'h1000_0000 + (index << 16));
    reg_write(addr(R_TD_CTRL, index), 1 | (length << 16));
    template_length[index] = length;
    template_seq[index] = 32'h1000_0000 + (index << 16);
  endtask

  task automatic table_command(input int unsigned instr, input int unsigned op,
                               input int template_index = 0, input int unsigned quantity = 10,
                               input longint threshold = 64'h7FFF_FFFF_FFFF_FFFF,
                               input bit sense = 0, input int way = 0, input bit valid = 1);
    reg_write(addr(R_TT_DATA, 0), threshold[31:0]);
    reg_write(addr(R_TT_DATA, 1), threshold[63:32]);
    reg_write(addr(R_TT_DATA, 2), instr);
    reg_write(addr(R_TT_DATA, 3),
              (quantity & 32'hFF_FFFF) | (template_index << 24) | (sense << 28) | (valid << 31));
    reg_write(addr(R_TT_CMD), tb_tt_set(instr) | (way << 12) | (op << 16));
    if (op == OP_WRITE_ARM || op == OP_ARM) note_arm(instr);
    if (op == OP_WRITE_ARM || op == OP_WRITE_KEEP || op == OP_WRITE_DISARM) begin
      entry_qty[instr] = quantity & 32'hFF_FFFF;
      entry_template[instr] = template_index;
    end
    wait_status_clear(STATUS_TT_BUSY, "TT_BUSY");
  endtask

  task automatic arm(input int unsigned instr, input int template_index = 0,
                     input int unsigned quantity = 10);
    table_command(instr, OP_WRITE_ARM, template_index, quantity);
  endtask

  // In 40GBASE-R the link is up once all four lanes hold block and marker lock and are aligned.
  task automatic wait_lock();
    int unsigned status;
    int tries = (dut_mode == 2) ? am_interval + 1500 : 3000;
    for (int i = 0; i < tries; i++) begin
      reg_read(addr(R_STATUS), status);
      if (dut_mode != 2 && status[0]) return;
      if (dut_mode == 2 && status[3:0] == 4'hF && status[7:4] == 4'hF && status[8] && status[9])
        return;
      repeat (8) @(posedge clk);
    end
    if (dut_mode == 2) fail($sformatf("the 40GBASE-R lanes never align, STATUS %h", status));
    else fail("lane 0 never locks");
  endtask

  // marker settings, written while the datapath is disabled
  task automatic config_40g();
    reg_write(addr(R_AM_INTERVAL), am_interval);
    reg_write(addr(R_AM_BIP_POS), am_bip_pos);
    for (int l = 0; l < 4; l++) reg_write(addr(R_AM_MARKER, l), am_marker[l]);
  endtask

  // The far end in 40GBASE-R: physical lane k carries PCS lane order[k] with its own skew in
  // blocks and its own bit position.
  int lane_order[4] = '{0, 1, 2, 3};
  int lane_skew [4];

  // back to one lane: lane 0 encodes on its own again and the others fall silent
  task automatic stop_lanes40();
    u_lane0.pcs40 = 0;
    u_lane0.source40 = 0;
    u_lane1.pcs40 = 0;
    u_lane2.pcs40 = 0;
    u_lane3.pcs40 = 0;
    u_lane1.active = 0;
    u_lane2.active = 0;
    u_lane3.active = 0;
    u_lane0.allow_lane4 = 1;
    lane_running = '{0, 0, 0, 0};
  endtask

  // line faults on one physical lane
  task automatic lane_burst(input int lane, input int blocks, input int skew_change = 0);
    case (lane)
      0: begin
        u_lane0.header_burst = blocks;
        u_lane0.add_skew(skew_change);
      end
      1: begin
        u_lane1.header_burst = blocks;
        u_lane1.add_skew(skew_change);
      end
      2: begin
        u_lane2.header_burst = blocks;
        u_lane2.add_skew(skew_change);
      end
      default: begin
        u_lane3.header_burst = blocks;
        u_lane3.add_skew(skew_change);
      end
    endcase
  endtask

  // One ppm offset for the link and a small one of each lane's own, which the two-block bound
  // between lanes absorbs.
  task automatic lanes_noise(input real header_rate, input real payload_rate, input real gap,
                             input real ppm, input real ppm_spread);
    u_lane0.set_noise(header_rate, payload_rate, gap, ppm + ppm_spread * ($urandom_range(200, 0
                      ) - 100) / 100.0);
    u_lane1.set_noise(header_rate, payload_rate, gap, ppm + ppm_spread * ($urandom_range(200, 0
                      ) - 100) / 100.0);
    u_lane2.set_noise(header_rate, payload_rate, gap, ppm + ppm_spread * ($urandom_range(200, 0
                      ) - 100) / 100.0);
    u_lane3.set_noise(header_rate, payload_rate, gap, ppm + ppm_spread * ($urandom_range(200, 0
                      ) - 100) / 100.0);
  endtask

  function automatic int unsigned lane_errors();
    return u_lane0.header_errors + u_lane1.header_errors + u_lane2.header_errors + u_lane3.header_errors
           + u_lane0.payload_errors + u_lane1.payload_errors + u_lane2.payload_errors + u_lane3.payload_errors;
  endfunction

  task automatic start_lanes40();
    $display(
        "tb: 40G physical lanes 0 to 3 carry PCS lanes %0d %0d %0d %0d with skews %0d %0d %0d %0d blocks",
        lane_order[0], lane_order[1], lane_order[2], lane_order[3], lane_skew[0], lane_skew[1],
        lane_skew[2], lane_skew[3]);
    u_lane0.pcs40 = 1;
    u_lane1.pcs40 = 1;
    u_lane2.pcs40 = 1;
    u_lane3.pcs40 = 1;
    u_lane0.allow_lane4 = 0;
    u_lane0.pcs_lane = lane_order[0];
    u_lane1.pcs_lane = lane_order[1];
    u_lane2.pcs_lane = lane_order[2];
    u_lane3.pcs_lane = lane_order[3];
    u_lane0.start_source40();

    // lane 0 keeps its bit position when the mode changes under it
    u_lane0.start(lane_rate, u_lane0.active ? u_lane0.bit_offset : 1 + $urandom_range(64, 0),
                  lane_skew[0]);
    u_lane1.start(lane_rate, 1 + $urandom_range(64, 0), lane_skew[1]);
    u_lane2.start(lane_rate, 1 + $urandom_range(64, 0), lane_skew[2]);
    u_lane3.start(lane_rate, 1 + $urandom_range(64, 0), lane_skew[3]);
  endtask

  // a random order other than the straight one, and random skews up to the given one
  function automatic void shuffle_lanes(int max_skew);
    do begin
      lane_order.shuffle();
    end while (lane_order[0] == 0 && lane_order[1] == 1 && lane_order[2] == 2);
    foreach (lane_skew[k]) lane_skew[k] = $urandom_range(max_skew, 0);
    lane_skew[$urandom_range(3, 0)] = 0;
  endfunction

  task automatic enable(input bit host_tx = 1);
    reg_write(addr(R_CTRL), (mode << 1));
    reg_write(addr(R_CTRL), (mode << 1) | CTRL_ENABLE | (host_tx ? CTRL_HOST_TX_EN : 0));
  endtask

  // Reset with a write and a read held from inside reset, both due in the first cycle after it
  task automatic reset_block(input int low_cycles = 5, input bit first_cycle_access = 1);
    int unsigned writes_before;
    int unsigned reads_before;
    int unsigned responses_before;

`ifndef AF_TB_NO_MODEL
    afm_reset();
`endif
    orders_good = 0;
    orders_killed = 0;
    next_ip_id = 0;
    entry_qty.delete();
    entry_template.delete();
    #0.1;
    rst_n = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axis_tx_tvalid = 1'b0;
    repeat (low_cycles) after_edge();
    checks_on = 1;
    if (first_cycle_access) begin
      s_axil_awaddr  = addr(R_MARGIN_10G) [15:0];
      s_axil_wdata   = 32'd32;
      s_axil_wstrb   = 4'hF;
      s_axil_awvalid = 1'b1;
      s_axil_wvalid  = 1'b1;
      s_axil_bready  = 1'b1;
      s_axil_araddr  = addr(R_ID) [15:0];
      s_axil_arvalid = 1'b1;
      s_axil_rready  = 1'b1;
    end
    writes_before = write_accepts;
    reads_before = read_accepts;
    responses_before = read_responses;
    after_edge();
    rst_n = 1'b1;
    repeat (3) after_edge();
    if (first_cycle_access) begin
      if (write_accepts != writes_before + 1 || write_accept_cycle != first_cycle_after_reset) begin
        fail("write held through reset not accepted in the first cycle after it");
      end
      if (read_accepts != reads_before + 1 || read_accept_cycle != first_cycle_after_reset) begin
        fail("read held through reset not accepted in the first cycle after it");
      end
      s_axil_awvalid = 1'b0;
      s_axil_wvalid  = 1'b0;
      s_axil_arvalid = 1'b0;
      after_edge();
      if (read_responses != responses_before + 1)
        fail("no read data in the cycle after the first-cycle read");
      if (rdata_seen != tb_reg_const(0))
        fail($sformatf("ID read in the first cycle after reset gives %h", rdata_seen));
    end
  endtask

  // ID and version, then the feed, one template and the lane
  task automatic bring_up(input int template_length = 64, input bit first_cycle_access = 1);
    reset_block(5, first_cycle_access);
    if (verbose > 0) $display("tb: cycle %0d: out of reset", cycle);
    reg_expect(addr(R_ID), tb_reg_const(0), "ID");
    reg_expect(addr(R_VERSION), tb_reg_const(1), "VERSION");
    config_feed();
    load_template(0, template_length);
    if (verbose > 0) $display("tb: cycle %0d: configured", cycle);
    if (mode == 2) config_40g();
    reg_write(addr(R_CTRL), (mode << 1));
    wait_lock();
    if (verbose > 0) $display("tb: cycle %0d: lane 0 locked", cycle);
    enable();
    host_sync();
    if (verbose > 0) $display("tb: cycle %0d: enabled", cycle);
  endtask

  //--------------------------------------------------------------------------------------------
  // host TX master
  //--------------------------------------------------------------------------------------------

  real host_gap_chance;
  bit  host_bad_keep;

  task automatic host_send(const ref byte unsigned frame[$], input bit abort = 0,
                           input int stop_after_beats = -1);
    int beats = (frame.size() + 15) / 16;
    int unsigned beats_before;
    #0.1;
    for (int beat = 0; beat < beats; beat++) begin
      if (stop_after_beats >= 0 && beat == stop_after_beats) return;
      while (host_gap_chance > 0.0 && real'($urandom) / 4294967296.0 < host_gap_chance) begin
        s_axis_tx_tvalid = 1'b0;
        after_edge();
      end
      for (int i = 0; i < 16; i++) begin
        s_axis_tx_tdata[8*i+:8] = (16 * beat + i < frame.size()) ? frame[16*beat+i] : 8'h00;
        s_axis_tx_tkeep[i] = (16 * beat + i < frame.size());
      end
      if (host_bad_keep && beat == beats - 1) s_axis_tx_tkeep = 16'h00F5;
      s_axis_tx_tlast = (beat == beats - 1);
      s_axis_tx_tuser = abort && (beat == beats - 1);
      s_axis_tx_tvalid = 1'b1;
      beats_before = host_beats;
      do after_edge(); while (host_beats == beats_before);
    end
    s_axis_tx_tvalid = 1'b0;
  endtask

  // the rest of a frame whose head was sent before a reset
  task automatic host_send_tail(const ref byte unsigned frame[$], input int from_beat);
    int beats = (frame.size() + 15) / 16;
    int unsigned beats_before;
    #0.1;
    for (int beat = from_beat; beat < beats; beat++) begin
      for (int i = 0; i < 16; i++) begin
        s_axis_tx_tdata[8*i+:8] = (16 * beat + i < frame.size()) ? frame[16*beat+i] : 8'h00;
        s_axis_tx_tkeep[i] = (16 * beat + i < frame.size());
      end
      s_axis_tx_tlast = (beat == beats - 1);
      s_axis_tx_tuser = 1'b0;
      s_axis_tx_tvalid = 1'b1;
      beats_before = host_beats;
      do after_edge(); while (host_beats == beats_before);
    end
    s_axis_tx_tvalid = 1'b0;
  endtask

  int host_serial;

  function automatic void make_host_frame(ref byte unsigned frame[$], input int length);
    frame.delete();
    for (int i = 0; i < 6; i++) frame.push_back(8'hFF);
    frame.push_back(8'h02);
    for (int i = 0; i < 4; i++) frame.push_back(8'h00);
    frame.push_back(8'h77);
    frame.push_back(8'h88);
    frame.push_back(8'hB5);
    host_serial++;
    for (int i = 0; i < 4; i++) frame.push_back(byte'(host_serial >> (8 * i)));
    while (frame.size() < length) frame.push_back(byte'($urandom));
  endfunction

  // the dummy frame that software sends after reset
  task automatic host_sync();
    byte unsigned frame  [$];
    int unsigned  status;
    frame.push_back(8'h00);
    host_send(frame, 1);
    reg_read(addr(R_STATUS), status);
    if ((status & STATUS_HOST_TX_SYNC) == 0) fail("HOST_TX_SYNC low after the first tlast");
  endtask

  //--------------------------------------------------------------------------------------------
  // feed traffic
  //--------------------------------------------------------------------------------------------

  int feed_sequence[64];

  // Send a built feed frame on lane 0 and register its triggers. Returns the frame ID.
  function automatic int send_feed(feed_frame frame, input bit bad = 0, input int gap = 12,
                                   input bit not_feed = 0);
    int frame_id = new_frame(bad || frame.bad_fcs || frame.bad_ip_checksum);
    int ids[$];
    int ends[$];
    foreach (frame.messages[m]) begin
      if (frame.messages[m].trigger) begin
        int id = new_trigger(frame_id, frame.messages[m].instr);
        frame.messages[m].price = id;
        if (not_feed || frame.messages[m].length < feed_frame::field_end(
                frame.messages[m]
            ) || (frame.cut_last_message > 0 && m == frame.messages.size() - 1)) begin
          triggers[id].may_fire = 0;
        end
        ids.push_back(id);
      end
    end
    frame.build();
    foreach (frame.messages[m]) begin
      if (frame.messages[m].trigger) ends.push_back(frame.fields_end[m]);
    end
    u_lane0.send_frame(frame.bytes, frame_id, gap, ids, ends);
    return frame_id;
  endfunction

  function automatic feed_frame new_feed(input int channel = 0);
    feed_frame frame = new();
    frame.channel = channel;
    frame.seq_number = feed_sequence[channel];
    return frame;
  endfunction

  function automatic void count_feed(feed_frame frame);
    feed_sequence[frame.channel] += frame.messages.size();
  endfunction

  // In 40GBASE-R the dealt blocks still have to cross the lanes and their skew.
  task automatic wait_lane_idle();
    longint dealt;
    while (!u_lane0.idle_now()) @(posedge clk);
    if (u_lane0.source40) begin
      dealt = u_lane0.generated_blocks;
      while (u_lane0.source40 && u_lane0.next_check < dealt) @(posedge clk);
    end
  endtask

  function automatic longint lane_last_index(input int lane);
    case (lane)
      0: return u_lane0.last_index;
      1: return u_lane1.last_index;
      2: return u_lane2.last_index;
      default: return u_lane3.last_index;
    endcase
  endfunction

  // until the physical lane has sent a block of the frame
  task automatic wait_lane_in_frame(input int lane, input int frame_id);
    for (int i = 0; i < 4000; i++) begin
      longint index = lane_last_index(lane);
      if (frame40.exists(index) && frame40[index] == frame_id) return;
      @(posedge clk);
    end
    fail($sformatf("lane %0d never sent a block of frame %0d", lane, frame_id));
  endtask

  // wait for the lane, the queue and the TX side to go quiet
  task automatic drain(input int extra = 400);
    int unsigned status;
    bit drained = 0;
    wait_lane_idle();
    repeat (extra) @(posedge clk);
    for (int i = 0; i < 200 && !drained; i++) begin
      reg_read(addr(R_STATUS), status);
      drained = status[23:20] == 0 && !tx_in_frame;
      if (!drained) repeat (50) @(posedge clk);
    end
    if (!drained) begin
      fail($sformatf(
           "not drained after 200 polls: QUEUE_COUNT %0d, TX %s",
           status[23:20],
           tx_in_frame ? "in a frame" : "idle"
           ));
    end
    repeat (100) @(posedge clk);
  endtask

  //--------------------------------------------------------------------------------------------
  // end of test
  //--------------------------------------------------------------------------------------------

  int unsigned counter_value[64];
  int unsigned counter_base [64];

  task automatic read_counters();
    int counters = tb_reg_const(2);
    for (int i = 0; i < counters; i++) begin
      reg_read(addr(R_COUNTER, i), counter_value[i]);
    end
  endtask

  task automatic finish_counters_check();
    int counters = tb_reg_const(2);
    read_counters();
`ifndef AF_TB_NO_MODEL
    for (int i = 0; i < counters; i++) begin
      if (afm_counter_check(i, counter_value[i]) != 0) begin
        fail($sformatf(
             "counter %0d reads %0d, model expects %0d", i, counter_value[i], afm_counter(i)));
      end
    end
`endif
  endtask

  // The summary of every comparison made, the model's and the testbench's own. Each name in
  // REQUIRED (separated by spaces) must have been reached at least once.
  task automatic report_comparisons(input string required);
    int unsigned counts[string];
    string line = "";
    string name = "";

`ifndef AF_TB_NO_MODEL
    for (int kind = 0; afm_check_name(kind) != ""; kind++) begin
      counts[afm_check_name(kind)] = afm_check_count(kind);
      line = {line, $sformatf(" %s=%0d", afm_check_name(kind), afm_check_count(kind))};
    end
`endif
    line = {line, " |"};
    for (int kind = 0; kind < CMP_KINDS; kind++) begin
      counts[COMPARISON_NAMES[kind]] = compared[kind];
      line = {line, $sformatf(" %s=%0d", COMPARISON_NAMES[kind], compared[kind])};
    end
    $display("tb: compared, model then testbench:%s", line);

    required = {required, " "};
    for (int i = 0; i < required.len(); i++) begin
      if (required[i] != " ") begin
        name = {name, required.substr(i, i)};
      end else if (name != "") begin
        if (!counts.exists(name)) fail($sformatf("no comparison is named %s", name));
        else if (counts[name] == 0) fail($sformatf("%s never compared", name));
        name = "";
      end
    end
  endtask

  // Comparisons every test must reach, besides those of its own purpose
  localparam string REQUIRED_ALWAYS = "write_resp status_reads counters_exact final order_counters tx_blocks";

  task automatic finish_test(input string required = "");
    int unsigned data;

    drain();
    finish_counters_check();
    begin
      string line = "";
      for (int i = 0; i < tb_reg_const(2); i++) begin
        if (counter_value[i] != 0) line = {line, $sformatf(" %0d:%0d", i, counter_value[i])};
      end
      $display("tb: counters (index:value)%s", line);
    end
`ifndef AF_TB_NO_MODEL
    if (afm_final() != 0) fail("model final check fails");
    $display("tb: model expected %0d orders, saw %0d", afm_orders_expected(), afm_orders_seen());
    if (afm_orders_expected() != afm_orders_seen())
      fail("orders expected by the model and seen differ");
`endif
    compared_one(CMP_ORDER_COUNTERS, 2);
    if (counter_value[tb_reg_const(9)] != orders_good) begin
      fail($sformatf(
           "ORDER_GOOD %0d, good orders decoded %0d", counter_value[tb_reg_const(9)], orders_good));
    end
    if (counter_value[tb_reg_const(8)] != orders_killed) begin
      fail($sformatf(
           "KILL %0d, killed orders decoded %0d", counter_value[tb_reg_const(8)], orders_killed));
    end
    reg_read(addr(R_LAT_COUNT), data);
    $display("tb: LAT_COUNT %0d", data);
    tb_pcap_close();
    report_comparisons({REQUIRED_ALWAYS, (mode == 2) ? " tx_markers " : " ", required});
    $display(
        "tb: %s %s: %0d good orders, %0d killed, %0d host frames on TX, %0d copies (%0d flagged), %0d errors",
        test_name, mode_name(), orders_good, orders_killed, host_frames_seen, copy_frames,
        copy_failed, error_count);
    if (error_count != 0) $fatal(1, "tb: %s failed with %0d errors", test_name, error_count);
    $display("tb: PASS");
    $finish;
  endtask

  `include "af_tb_tests.svh"

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("MODE=%d", mode)) mode = 0;
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = 200000;
    if (!$value$plusargs("PCAP=%s", pcap_path)) pcap_path = "";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    loop40 = $test$plusargs("LOOP40");
    trace_noise = $test$plusargs("TRACE_NOISE");
    void'($urandom(seed));
    lane_rate = (mode == 1) ? 0.9765625 : 0.390625;
    tx_rate = lane_rate;
    tx_run = 1;
    if (mode == 2) begin
      int max_skew;
      if (!$value$plusargs("AM_INTERVAL=%d", am_interval)) am_interval = 255;
      if (!$value$plusargs("SKEW=%d", max_skew)) max_skew = 32;
      if (!$value$plusargs("AM_BIP_POS=%d", am_bip_pos)) am_bip_pos = 3;
      if ($test$plusargs("AM_CUSTOM"))
        am_marker = '{24'h1A2B3C, 24'h4D5E6F, 24'h708192, 24'hA3B4C5};
      shuffle_lanes(max_skew);

      // the latest lane the whole skew behind the others
      if ($test$plusargs("MAX_SKEW")) begin
        lane_skew = '{0, 0, 0, 0};
        lane_skew[$urandom_range(3, 0)] = 32;
      end
    end
    if (pcap_path != "" && tb_pcap_open(pcap_path) != 0)
      fail($sformatf("cannot open %s", pcap_path));
`ifndef AF_TB_NO_MODEL
    if (!$value$plusargs("MODEL_VERBOSE=%d", verbose)) verbose = 0;
    afm_set_verbose(verbose);
    afm_slip_reports(1);
`endif
    if (mode == 2) start_lanes40();
    else u_lane0.start(lane_rate, 1 + $urandom_range(64, 0));
    run_test(test_name);
  end

  // cycle watchdog
  initial begin
    #1;
    wait (watchdog_cycles != 0);
    while (cycle < watchdog_cycles) @(posedge clk);
    fail($sformatf("watchdog: %s still running after %0d cycles", test_name, watchdog_cycles));
    $fatal(1, "tb: watchdog");
  end

endmodule
