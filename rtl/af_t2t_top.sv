// The top level joins the receive, trigger and transmit paths of one port on a single clock. The
// asynchronous reset is synchronized once here for every unit, and a free-running cycle stamp
// marks received blocks and sent start blocks for the latency capture. The counter events of
// every unit are summed per counter here, so the registers can count every event of a cycle.
module af_t2t_top
  import af_pkg::*;
#(
    parameter af_cfg_t CFG = AF_CFG
) (
    input logic clk,
    input logic rst_n,

    // lanes
    input  logic [LANES-1:0][BLOCK_W-1:0] rx_block,
    input  logic [LANES-1:0]              rx_valid,
    output logic [LANES-1:0]              rx_slip,
    input  logic [LANES-1:0]              tx_ready,
    output logic [LANES-1:0][BLOCK_W-1:0] tx_block,
    output logic [LANES-1:0]              tx_valid,

    // register slave
    input  logic [15:0] s_axil_awaddr,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    input  logic [15:0] s_axil_araddr,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,

    // RX copy master
    output logic [127:0] m_axis_rx_tdata,
    output logic [ 15:0] m_axis_rx_tkeep,
    output logic         m_axis_rx_tlast,
    output logic [  0:0] m_axis_rx_tuser,
    output logic         m_axis_rx_tvalid,
    input  logic         m_axis_rx_tready,

    // host TX slave
    input  logic [127:0] s_axis_tx_tdata,
    input  logic [ 15:0] s_axis_tx_tkeep,
    input  logic         s_axis_tx_tlast,
    input  logic [  0:0] s_axis_tx_tuser,
    input  logic         s_axis_tx_tvalid,
    output logic         s_axis_tx_tready
);

  // reset and cycle stamp
  logic rst_sync_n;
  logic [STAMP_W-1:0] stamp;

  af_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      stamp <= '0;
    end else begin
      stamp <= stamp + 1'b1;
    end
  end

  // configuration and status
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned VSTATE_W = $bits(af_vstate_e);

  af_dp_cfg_t cfg;
  logic mode_40g;
  logic cnt_clear;
  logic [15:0] ip_id;
  logic [NUM_TMPL-1:0][31:0] tmpl_seq;
  logic [NUM_TMPL-1:0] tmpl_seq_inc;
  logic ip_id_inc;
  logic [NUM_TMPL-1:0][QUEUE_COUNT_W-1:0] tmpl_in_use;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic [LANES-1:0] lane_locked;
  logic [LANES-1:0] am_locked;
  logic aligned;
  logic link_up;
  logic host_tx_sync;
  logic lat_valid;
  logic [STAMP_W-1:0] lat_cycles;
  logic [NUM_CHANNELS-1:0][31:0] seq_expected;
  logic [NUM_CHANNELS-1:0] seq_valid;
  af_tt_cmd_t tt_cmd;
  af_tt_rsp_t tt_rsp;
  af_tram_cmd_t tram_cmd;
  af_tram_rsp_t tram_rsp;

  assign mode_40g = (cfg.mode == MODE_40G);

  // counter events, summed per counter
  localparam int unsigned UNIT_EVENTS = 15;

  af_events_t ev_lane[LANES];
  af_events_t ev_am[LANES];
  af_events_t ev_deskew;
  af_events_t ev_decode;
  af_events_t ev_parser;
  af_events_t ev_verdict;
  af_events_t ev_feed;
  af_events_t ev_table;
  af_events_t ev_queue;
  af_events_t ev_framer;
  af_events_t ev_commit;
  af_events_t ev_copy;
  af_events_t ev_decode_second;
  af_events_t ev_parser_second;
  af_events_t ev_verdict_second;
  af_events_t ev_feed_second;
  af_events_t ev_copy_second;
  af_events_t [UNIT_EVENTS-1:0] ev_unit;
  af_event_counts_t events;

  assign ev_unit = {
    ev_deskew,
    ev_decode,
    ev_parser,
    ev_verdict,
    ev_feed,
    ev_table,
    ev_queue,
    ev_framer,
    ev_commit,
    ev_copy,
    ev_decode_second,
    ev_parser_second,
    ev_verdict_second,
    ev_feed_second,
    ev_copy_second
  };

  // No counter has more than four sources that can fire in one cycle, so three bits hold the sum.
  always_comb begin
    for (int unsigned index = 0; index < NUM_COUNTERS; index++) begin
      events[index] = '0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        events[index] = events[index] + EVENT_COUNT_W'(ev_lane[lane][index])
                      + EVENT_COUNT_W'(ev_am[lane][index]);
      end
      for (int unsigned unit = 0; unit < UNIT_EVENTS; unit++) begin
        events[index] = events[index] + EVENT_COUNT_W'(ev_unit[unit][index]);
      end
    end
  end

  af_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .cfg           (cfg),
      .cnt_clear     (cnt_clear),
      .events        (events),
      .lat_valid     (lat_valid),
      .lat_cycles    (lat_cycles),
      .ip_id         (ip_id),
      .ip_id_inc     (ip_id_inc),
      .tmpl_seq      (tmpl_seq),
      .tmpl_seq_inc  (tmpl_seq_inc),
      .tmpl_in_use   (tmpl_in_use),
      .queue_count   (queue_count),
      .lane_locked   (lane_locked),
      .am_locked     (am_locked),
      .aligned       (aligned),
      .link_up       (link_up),
      .host_tx_sync  (host_tx_sync),
      .seq_expected  (seq_expected),
      .seq_valid     (seq_valid),
      .tt_cmd        (tt_cmd),
      .tt_rsp        (tt_rsp),
      .tram_cmd      (tram_cmd),
      .tram_rsp      (tram_rsp)
  );

  // lane lock, lane 0 alone in 10G and 25G
  af_lane_blk_t lane_blk[LANES];
  logic [LANES-1:0] lane_used;

  assign lane_used = mode_40g ? {LANES{1'b1}} : {{(LANES - 1) {1'b0}}, 1'b1};

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    af_lane_lock #(
        .LANE(lane)
    ) u_lane_lock (
        .clk     (clk),
        .rst_n   (rst_sync_n),
        .used    (lane_used[lane]),
        .rx_block(rx_block[lane]),
        .rx_valid(rx_valid[lane]),
        .rx_slip (rx_slip[lane]),
        .lane_blk(lane_blk[lane]),
        .locked  (lane_locked[lane]),
        .stamp   (stamp),
        .events  (ev_lane[lane])
    );
  end

  // 40GBASE-R marker lock and deskew, bypassed in 10G and 25G
  af_am_state_t am_state[LANES];
  af_lane_blk_t deskew_blk[SLOTS];
  af_lane_blk_t dec_in[SLOTS];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_am
    af_am_lock u_am_lock (
        .clk         (clk),
        .rst_n       (rst_sync_n),
        .used        (mode_40g),
        .block_locked(lane_locked[lane]),
        .am          (cfg.am),
        .lane_blk    (lane_blk[lane]),
        .state       (am_state[lane]),
        .events      (ev_am[lane])
    );

    assign am_locked[lane] = am_state[lane].locked;
  end

  af_deskew u_deskew (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .active      (mode_40g),
      .block_locked(lane_locked),
      .lane_blk    (lane_blk),
      .am_state    (am_state),
      .out_blk     (deskew_blk),
      .aligned     (aligned),
      .events      (ev_deskew)
  );

  always_comb begin
    if (mode_40g) begin
      dec_in = deskew_blk;
    end else begin
      dec_in[0] = lane_blk[0];
      dec_in[1] = '0;
    end
  end

  assign link_up = mode_40g ? (&lane_locked && &am_locked && aligned) : lane_locked[0];

  af_beat_t beat;

  af_rx_decode u_rx_decode (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .enable       (cfg.enable),
      .link_up      (link_up),
      .seed_first   (mode_40g),
      .in_blk       (dec_in),
      .beat         (beat),
      .events       (ev_decode),
      .events_second(ev_decode_second)
  );

  // parser
  af_pbeat_t pbeat;
  af_parse_evt_t parse_evt;
  af_rx_live_t live;
  af_walk_t walk;

  // two walk steps in every build, because the mode is chosen at run time
  af_frame_parser #(
      .WALK_STEPS(2)
  ) u_frame_parser (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .cfg          (cfg),
      .beat         (beat),
      .pbeat        (pbeat),
      .parse_evt    (parse_evt),
      .live         (live),
      .walk         (walk),
      .events       (ev_parser),
      .events_second(ev_parser_second)
  );

  // FCS and verdict
  af_fcs_res_t fcs_res;
  af_vbc_t vbc;
  logic [NUM_FIDS-1:0][VSTATE_W-1:0] vstate;

  af_fcs_check u_fcs_check (
      .clk    (clk),
      .rst_n  (rst_sync_n),
      .beat   (beat),
      .fcs_res(fcs_res)
  );

  af_verdict u_verdict (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .parse_evt    (parse_evt),
      .fcs_res      (fcs_res),
      .vbc          (vbc),
      .vstate       (vstate),
      .events       (ev_verdict),
      .events_second(ev_verdict_second)
  );

  // feed framer
  af_lookup_t lookup;

  af_feed_framer u_feed_framer (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .cfg          (cfg),
      .cnt_clear    (cnt_clear),
      .walk         (walk),
      .vbc          (vbc),
      .lookup       (lookup),
      .seq_expected (seq_expected),
      .seq_valid    (seq_valid),
      .events       (ev_feed),
      .events_second(ev_feed_second)
  );

  // trigger table
  af_fire_t fire;
  af_tmpl_pre_t tmpl_pre;
  logic queue_full;

  af_trigger_table u_trigger_table (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .cfg       (cfg),
      .lookup    (lookup),
      .vstate    (vstate),
      .vbc       (vbc),
      .live      (live),
      .queue_full(queue_full),
      .fire      (fire),
      .tmpl_pre  (tmpl_pre),
      .tt_cmd    (tt_cmd),
      .tt_rsp    (tt_rsp),
      .events    (ev_table)
  );

  // order queue
  logic head_valid;
  af_order_t head_order;
  logic [QIDX_W-1:0] head_idx;
  logic head_start_ok;
  logic [QIDX_W-1:0] fire_idx;
  logic fire_pass;
  logic order_start;
  logic order_start_fire;
  logic order_done;
  logic [QIDX_W-1:0] order_done_idx;
  logic [QUEUE_DEPTH-1:0][VSTATE_W-1:0] qstate;

  af_order_queue u_order_queue (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .cfg             (cfg),
      .fire            (fire),
      .vbc             (vbc),
      .vstate          (vstate),
      .parse_evt       (parse_evt),
      .live            (live),
      .full            (queue_full),
      .count           (queue_count),
      .head_valid      (head_valid),
      .head_order      (head_order),
      .head_idx        (head_idx),
      .head_start_ok   (head_start_ok),
      .fire_idx        (fire_idx),
      .fire_pass       (fire_pass),
      .order_start     (order_start),
      .order_start_fire(order_start_fire),
      .order_done      (order_done),
      .order_done_idx  (order_done_idx),
      .qstate          (qstate),
      .tmpl_in_use     (tmpl_in_use),
      .events          (ev_queue)
  );

  // TX framer, commit point and output stage
  af_txblk_t frame_blk[SLOTS];
  logic [TAKE_W-1:0] frame_blk_take;
  af_txblk_t commit_blk[SLOTS];
  logic [TAKE_W-1:0] commit_blk_take;
  logic fast_start;
  logic fast_data_next;
  logic fast_full_rate;
  logic frame_open;

  af_tx_framer u_tx_framer (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .cfg             (cfg),
      .fire            (fire),
      .tmpl_pre        (tmpl_pre),
      .head_valid      (head_valid),
      .head_order      (head_order),
      .head_idx        (head_idx),
      .head_start_ok   (head_start_ok),
      .fire_idx        (fire_idx),
      .fire_pass       (fire_pass),
      .order_start     (order_start),
      .order_start_fire(order_start_fire),
      .fast_start      (fast_start),
      .fast_data_next  (fast_data_next),
      .fast_full_rate  (fast_full_rate),
      .frame_open      (frame_open),
      .ip_id           (ip_id),
      .ip_id_inc       (ip_id_inc),
      .tmpl_seq        (tmpl_seq),
      .tmpl_seq_inc    (tmpl_seq_inc),
      .tram_cmd        (tram_cmd),
      .tram_rsp        (tram_rsp),
      .blk             (frame_blk),
      .blk_take        (frame_blk_take),
      .host_tdata      (s_axis_tx_tdata),
      .host_tkeep      (s_axis_tx_tkeep),
      .host_tlast      (s_axis_tx_tlast),
      .host_tuser      (s_axis_tx_tuser),
      .host_tvalid     (s_axis_tx_tvalid),
      .host_tready     (s_axis_tx_tready),
      .host_tx_sync    (host_tx_sync),
      .events          (ev_framer)
  );

  af_tx_commit u_tx_commit (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .in_blk        (frame_blk),
      .in_take       (frame_blk_take),
      .out_blk       (commit_blk),
      .out_take      (commit_blk_take),
      .qstate        (qstate),
      .order_done    (order_done),
      .order_done_idx(order_done_idx),
      .events        (ev_commit)
  );

  af_tx_lanes u_tx_lanes (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .cfg           (cfg),
      .stamp         (stamp),
      .fire          (fire),
      .fast_start    (fast_start),
      .fast_data_next(fast_data_next),
      .fast_full_rate(fast_full_rate),
      .frame_open    (frame_open),
      .blk           (commit_blk),
      .blk_take      (commit_blk_take),
      .tx_ready      (tx_ready),
      .tx_block      (tx_block),
      .tx_valid      (tx_valid),
      .lat_valid     (lat_valid),
      .lat_cycles    (lat_cycles)
  );

  // RX copy
  af_rx_copy u_rx_copy (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .cfg          (cfg),
      .pbeat        (pbeat),
      .vbc          (vbc),
      .m_tdata      (m_axis_rx_tdata),
      .m_tkeep      (m_axis_rx_tkeep),
      .m_tlast      (m_axis_rx_tlast),
      .m_tuser      (m_axis_rx_tuser),
      .m_tvalid     (m_axis_rx_tvalid),
      .m_tready     (m_axis_rx_tready),
      .events       (ev_copy),
      .events_second(ev_copy_second)
  );

endmodule
