// Cover points placed in the port engine top
bind af_t2t_top af_cover_points u_cover_points (
    .clk             (clk),
    .rst_n           (rst_sync_n),
    .cfg             (cfg),
    .beat            (beat),
    .dec_in          (dec_in),
    .link_up         (link_up),
    .lane_locked     (lane_locked),
    .lane_used       (lane_used),
    .walk            (walk),
    .lookup          (lookup),
    .fire            (fire),
    .order_start     (order_start),
    .events          (events),
    .m_axis_rx_tvalid(m_axis_rx_tvalid),
    .m_axis_rx_tready(m_axis_rx_tready),
    .m_axis_rx_tlast (m_axis_rx_tlast),
    .s_axil_awvalid  (s_axil_awvalid),
    .s_axil_awready  (s_axil_awready),
    .s_axil_arvalid  (s_axil_arvalid),
    .s_axil_arready  (s_axil_arready)
);
