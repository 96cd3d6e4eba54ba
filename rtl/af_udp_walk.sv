// UDP header, group match and message walk of the frame parser
//
// We pick the UDP destination port and length out of the beat through lane selects that were
// decoded from the IPv4 header end one beat earlier, and check the length against the IP payload
// length. A datagram whose destination address and port match an enabled group is a feed frame,
// and its payload is walked from offset 8 by the message lengths, so that the feed framer gets
// each message's start, length and template one beat ahead of its fields.
module af_udp_walk
  import af_pkg::*;
#(
    parameter type cfg_t = af_pkg::af_dp_cfg_t,
    parameter type walk_t = af_pkg::af_walk_t,
    parameter type hdr_pos_t = logic signed [LEN_W+1:0],
    parameter int unsigned MAX_TAGS = 2,
    // length prefixes read per beat: 1 for 8-byte beats, 2 for 16-byte beats
    parameter int unsigned WALK_STEPS = 2
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  cfg_t                                         cfg,
    input  logic     [      BEAT_BYTES-1:0][        7:0] data,
    input  logic     [           SLOTS-1:0][STAMP_W-1:0] stamp,
    input  logic                                         act,
    input  logic                                         sof,
    input  logic                                         close,
    input  logic                                         frame_end,
    input  logic     [           FID_W-1:0]              fid,
    input  logic     [$clog2(BEAT_BYTES):0]              nbytes,
    input  logic     [      BEAT_BYTES-1:0]              keep_open,
    input  logic     [      BEAT_BYTES-1:0]              keep_cut,
    input  logic                                         ipv4,
    input  logic                                         ipv4_q,
    input  logic                                         ver_seen,
    input  logic                                         ver_seen_q,
    input  logic                                         udp_ok,
    input  logic                                         ip_bad,
    input  logic     [                16:0]              ip_payload,
    input  logic     [                31:0]              dst_addr,
    input  logic     [                 1:0]              tags,
    input  logic     [          MAX_TAGS:0]              tag_hot,
    input  hdr_pos_t [          MAX_TAGS:0]              hdr_to,
    input  hdr_pos_t                                     end_rel,
    output walk_t                                        walk,
    output logic                                         udp_bad,
    output logic                                         feed_new
);

  localparam int unsigned WALK_SLOTS = BEAT_BYTES / 8;
  localparam int unsigned UDP_HDR = 8;
  localparam int unsigned FEED_HDR = 8;
  // destination port and length, from UDP header byte 2
  localparam int unsigned UDP_PICK_FIRST = 2;
  localparam int unsigned UDP_PICK_BYTES = 4;
  localparam int unsigned PORT_HIGH = 0;
  localparam int unsigned PORT_LOW = 1;
  localparam int unsigned LEN_HIGH = 2;
  localparam int unsigned LEN_LOW = 3;
  localparam logic [LEN_W-1:0] LEN_MAX = '1;

  typedef logic [LEN_W-1:0] len_t;

  function automatic logic [BEAT_BYTES-1:0] lane_hot(input hdr_pos_t position);
    for (int k = 0; k < int'(BEAT_BYTES); k++) begin
      lane_hot[k] = position == hdr_pos_t'(k);
    end
  endfunction

  logic [UDP_PICK_BYTES-1:0][7:0] udp_q;
  logic [UDP_PICK_BYTES-1:0][BEAT_BYTES-1:0] udp_lanes_q;
  logic [UDP_PICK_BYTES-1:0] udp_before_q;
  logic udp_ok_q;
  logic [16:0] ip_payload_q;
  logic group_q;
  len_t walk_offset_q;
  len_t walk_first_q;
  logic [BEAT_BYTES-1:0] walk_first_lane_q;

  // UDP header lanes for the next beat
  hdr_pos_t end_next;
  logic [UDP_PICK_BYTES-1:0][BEAT_BYTES-1:0] udp_lanes;
  logic [UDP_PICK_BYTES-1:0] udp_before;

  always_comb begin
    end_next = hdr_to[(tags>2'(MAX_TAGS))?2'(MAX_TAGS) : tags];
    for (int c = 0; c < int'(UDP_PICK_BYTES); c++) begin
      udp_lanes[c]  = lane_hot(end_next + hdr_pos_t'(c + int'(UDP_PICK_FIRST)));
      udp_before[c] = end_next < -hdr_pos_t'(c + int'(UDP_PICK_FIRST));
    end
  end

  // Payload offset 8 relative to lane 0 of the next beat, and the lane of its length high byte,
  // are taken straight from the header end of each tag count, to keep them off the payload
  // offset's subtracts.
  len_t walk_offset_next;
  len_t walk_first;
  logic [BEAT_BYTES-1:0] walk_first_lane;

  always_comb begin
    walk_offset_next = '0;
    walk_first = '0;
    walk_first_lane = '0;
    for (int unsigned t = 0; t <= MAX_TAGS; t++) begin
      if (tag_hot[t]) begin
        walk_offset_next = walk_offset_next
                         | len_t'(unsigned'(hdr_pos_t'(0) - hdr_to[t] - hdr_pos_t'(UDP_HDR)));
        walk_first = walk_first | len_t'(unsigned'(hdr_to[t] + hdr_pos_t'(UDP_HDR + FEED_HDR)));
        for (int k = 0; k < int'(BEAT_BYTES); k++) begin
          walk_first_lane[k] = walk_first_lane[k]
                             || (hdr_to[t] == hdr_pos_t'(k) - hdr_pos_t'(UDP_HDR + FEED_HDR + 1));
        end
      end
    end
  end

  // UDP header and group match
  logic udp_on;
  logic [UDP_PICK_BYTES-1:0][7:0] udp;
  logic [UDP_PICK_BYTES-1:0] udp_here;
  logic port_here;
  logic walk_on;
  logic len_here;
  logic [15:0] udp_port;
  logic [15:0] udp_len;
  logic group_now;
  logic group_hit;
  logic feed;

  always_comb begin
    udp_on = ipv4 && ver_seen && udp_ok;
    for (int c = 0; c < int'(UDP_PICK_BYTES); c++) begin
      logic [7:0] picked;
      picked = '0;
      for (int k = 0; k < int'(BEAT_BYTES); k++) begin
        picked = picked | (udp_lanes_q[c][k] ? data[k] : '0);
      end
      udp_here[c] = (udp_lanes_q[c] & keep_open) != '0;
      udp[c] = udp_here[c] ? picked : udp_q[c];
    end
    port_here = udp_on && (udp_here[PORT_LOW] || udp_before_q[PORT_LOW]);
    // The IP header bytes that allow a UDP header all come a beat or more before the UDP length,
    // so its flag takes them from registers and the walk start stays off the header view. The
    // walk ignores it in a start of frame beat, so only the other users take the close.
    walk_on   = act && ipv4_q && ver_seen_q && udp_ok_q && (udp_here[LEN_LOW] || udp_before_q[LEN_LOW]);
    len_here = walk_on && !close;
    udp_port = {udp[PORT_HIGH], udp[PORT_LOW]};
    udp_len = {udp[LEN_HIGH], udp[LEN_LOW]};
    // the UDP length is always a beat or more after the IP total length
    udp_bad = len_here && ({1'b0, udp_len} != ip_payload_q);

    group_now = 1'b0;
    for (int g = 0; g < int'(NUM_GROUPS); g++) begin
      group_now = group_now
                | (cfg.group_en[g] && (cfg.group_addr[g] == dst_addr)
                   && (cfg.group_port[g] == udp_port));
    end
    // The group is matched once, in the beat that holds the port, and later beats of the frame
    // take that result from its register. A group write during the frame then cannot turn the
    // rest of it into a feed frame after its packet header has gone by.
    group_hit = port_here && (udp_before_q[PORT_LOW] ? group_q : group_now);
    feed = group_hit && len_here && !udp_bad && !ip_bad;
    feed_new = group_hit && !group_q;
  end

  // walk set-up
  logic walk_on_early;
  len_t pay_len;
  logic [LEN_W:0] first_room;
  len_t walk_offset;
  logic [BEAT_BYTES-1:0] walk_keep;
  len_t [BEAT_BYTES-1:0] lane_offset;

  always_comb begin
    // walk start from registers alone
    walk_on_early = ipv4_q && ver_seen_q && udp_ok_q && ((udp_lanes_q[LEN_LOW] != '0) || udp_before_q[LEN_LOW]);

    if (udp_len < 16'(UDP_HDR)) begin
      pay_len = '0;
    end else if (udp_len - 16'(UDP_HDR) > 16'(LEN_MAX)) begin
      pay_len = LEN_MAX;
    end else begin
      pay_len = len_t'(udp_len - 16'(UDP_HDR));
    end
    // The room after the packet header is pay_len less 8, taken from the UDP length with one
    // subtract and clamped at both ends where pay_len is. It goes negative for a payload under
    // 8 bytes.
    if (udp_len > 16'(UDP_HDR + LEN_MAX)) begin
      first_room = (LEN_W + 1)'(LEN_MAX) - (LEN_W + 1)'(FEED_HDR);
    end else if (udp_len < 16'(UDP_HDR)) begin
      first_room = -(LEN_W + 1)'(FEED_HDR);
    end else begin
      first_room = (LEN_W + 1)'(udp_len - 16'(UDP_HDR + FEED_HDR));
    end
    walk_offset = walk_offset_q;
    // payload keep against the UDP length
    for (int k = 0; k < int'(BEAT_BYTES); k++) begin
      lane_offset[k] = walk_offset + len_t'(k);
      walk_keep[k] = len_here && keep_cut[k]
                   && (17'(lane_offset[k]) + 17'(UDP_HDR) < {1'b0, udp_len})
                   && (lane_offset[k] < LEN_MAX);
    end
  end

  // message walk
  logic [WALK_SLOTS-1:0] msg_valid;
  logic [WALK_SLOTS-1:0][LEN_W-1:0] msg_start;
  logic [WALK_SLOTS-1:0][LEN_W-1:0] msg_len;
  logic [WALK_SLOTS-1:0][NUM_MSG_TMPL-1:0] msg_pick;
  logic msg_short;
  logic msg_trunc;

  af_feed_walk #(
      .STEPS(WALK_STEPS)
  ) u_walk (
      .clk       (clk),
      .rst_n     (rst_n),
      .act       (act),
      .sof       (sof),
      .on        (walk_on),
      .on_early  (walk_on_early),
      .pay_len   (pay_len),
      .first_room(first_room),
      .udp_len_hi(udp_q[LEN_HIGH]),
      .offset    (walk_offset),
      .head_rel  (walk_first_q),
      .head_next (walk_first),
      .head_hot  (walk_first_lane),
      .head_lane (walk_first_lane_q),
      .beat_bytes(nbytes),
      .keep      (keep_open),
      .data      (data),
      .tmpl_en   (cfg.msg_en),
      .tmpl_type (cfg.msg_type),
      .msg_valid (msg_valid),
      .msg_start (msg_start),
      .msg_len   (msg_len),
      .msg_pick  (msg_pick),
      .msg_short (msg_short),
      .msg_trunc (msg_trunc)
  );

  // UDP header state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      udp_q <= '0;
      udp_lanes_q <= '0;
      udp_before_q <= '0;
      udp_ok_q <= 1'b0;
      ip_payload_q <= '0;
      group_q <= 1'b0;
      walk_offset_q <= '0;
      walk_first_q <= len_t'(FEED_HDR);
      walk_first_lane_q <= lane_hot(hdr_pos_t'(FEED_HDR + 1));
    end else if (act) begin
      udp_q <= udp;
      udp_lanes_q <= udp_lanes;
      udp_before_q <= udp_before;
      udp_ok_q <= udp_ok;
      ip_payload_q <= ip_payload;
      group_q <= group_hit && !frame_end;
      walk_offset_q <= walk_offset_next;
      walk_first_q <= walk_first;
      walk_first_lane_q <= lane_hot(signed'({2'b00, walk_first + len_t'(1)}));
    end
  end

  // walk beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk <= '0;
    end else begin
      walk.valid <= act;
      walk.sof <= sof;
      walk.fid <= fid;
      walk.feed <= feed;
      walk.pay_len <= pay_len;
      walk.data <= data;
      walk.keep <= walk_keep;
      walk.offset <= walk_offset;
      walk.msg_valid <= msg_valid;
      walk.msg_start <= msg_start;
      walk.msg_len <= msg_len;
      walk.msg_pick <= msg_pick;
      walk.msg_short <= msg_short;
      walk.msg_trunc <= msg_trunc;
      walk.stamp <= stamp;
    end
  end

  // checks
  property p_len_here;
    @(posedge clk) disable iff (!rst_n) len_here == (udp_on && (udp_here[LEN_LOW] || udp_before_q[LEN_LOW]));
  endproperty
  a_len_here :
  assert property (p_len_here)
  else $error("UDP length flag differs from the one of this beat's header view");

  // one group decision per frame
  logic feed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_q <= 1'b0;
    end else if (act) begin
      feed_q <= feed && !frame_end;
    end
  end

  property p_feed_held;
    @(posedge clk) disable iff (!rst_n) (len_here && udp_before_q[LEN_LOW]) |-> (feed == feed_q);
  endproperty
  a_feed_held :
  assert property (p_feed_held)
  else $error("feed flag changed after the beat that decided it");

  // the registered UDP lanes follow the header end of an open frame
  for (genvar c = 0; c < int'(UDP_PICK_BYTES); c++) begin : g_udp_lanes
    a_udp_lanes :
    assert property (@(posedge clk) disable iff (!rst_n)
      (act && !sof) |-> ((udp_lanes_q[c] == lane_hot(
        end_rel + hdr_pos_t'(c + int'(UDP_PICK_FIRST))
    )) && (udp_before_q[c] == (end_rel < -hdr_pos_t'(c + int'(UDP_PICK_FIRST))))))
    else $error("UDP header lanes out of step with the header end");
  end

endmodule
