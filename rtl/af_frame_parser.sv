// Frame parser: frame IDs, header checks, length prediction and the feed message walk
//
// Every beat is placed in its frame by byte offset. Header fields are read from the current beat
// or from registers that hold the frame's bytes 12 to 41, so a field at any alignment resolves in
// the beat that completes it. Values that always come from an earlier beat (the IHL and the header
// end for the UDP header, the IP payload length, the length prediction) are taken from registers,
// and so are the lane selects of the header bytes, to keep the beat's logic short. Frame state is
// cleared at the frame end rather than at the next start, so the start flag stays off the beat's
// paths. Causes go to the verdict as soon as they are known, and the walk follows the feed message
// lengths so that the feed framer gets each message's start, length and type one beat ahead of
// its fields. A beat with close ends the open frame with no bytes and opens the next one, so we
// mask the state of the old frame in that beat and take its final causes from registers.
module af_frame_parser
  import af_pkg::*;
#(
    parameter type cfg_t = af_pkg::af_dp_cfg_t,
    parameter type beat_t = af_pkg::af_beat_t,
    parameter type pbeat_t = af_pkg::af_pbeat_t,
    parameter type parse_evt_t = af_pkg::af_parse_evt_t,
    parameter type live_t = af_pkg::af_rx_live_t,
    parameter type walk_t = af_pkg::af_walk_t,
    // length prefixes read per beat: 1 for 8-byte beats, 2 for 16-byte beats
    parameter int unsigned WALK_STEPS = 2
) (
    input  logic       clk,
    input  logic       rst_n,
    input  cfg_t       cfg,
    input  beat_t      beat,
    output pbeat_t     pbeat,
    output parse_evt_t parse_evt,
    output live_t      live,
    output walk_t      walk,
    output af_events_t events,
    output af_events_t events_second
);

  localparam int unsigned IDX_W = $clog2(BEAT_BYTES);
  localparam int unsigned ALIGN = 4;
  localparam int unsigned ALIGN_W = $clog2(ALIGN);
  localparam int unsigned WALK_SLOTS = BEAT_BYTES / 8;
  localparam int unsigned CAP_FIRST = 12;
  localparam int unsigned CAP_LAST = 41;
  localparam int unsigned PRED_W = 18;
  localparam int unsigned MIN_FRAME = 64;
  localparam int unsigned ETH_HDR = 14;
  localparam int unsigned TAG_BYTES = 4;
  localparam int unsigned MAX_TAGS = 2;
  localparam int unsigned UDP_HDR = 8;
  localparam int unsigned FEED_HDR = 8;
  localparam int unsigned FCS_BYTES = 4;
  localparam logic [15:0] ETH_IPV4 = 16'h0800;
  localparam logic [15:0] ETH_VLAN = 16'h8100;
  localparam logic [15:0] ETH_QINQ = 16'h88A8;
  localparam logic [7:0] PROTO_UDP = 8'd17;
  localparam logic [3:0] IHL_MIN = 4'd5;
  localparam logic [LEN_W-1:0] LEN_MAX = '1;

  typedef logic [LEN_W-1:0] len_t;
  typedef logic signed [LEN_W+1:0] hdr_pos_t;
  typedef logic signed [PRED_W:0] gap_t;

  function automatic logic is_tag(input logic [15:0] value);
    return (value == ETH_VLAN) || (value == ETH_QINQ);
  endfunction

  function automatic len_t l2_bytes(input logic [1:0] tag_count);
    return len_t'(ETH_HDR) + len_t'(TAG_BYTES) * len_t'(tag_count);
  endfunction

  function automatic logic [BEAT_BYTES-1:0] lane_hot(input hdr_pos_t position);
    for (int k = 0; k < int'(BEAT_BYTES); k++) begin
      lane_hot[k] = position == hdr_pos_t'(k);
    end
  endfunction

  function automatic logic [BEAT_BYTES-1:0] lanes_below(input len_t bound);
    for (int k = 0; k < int'(BEAT_BYTES); k++) begin
      lanes_below[k] = len_t'(unsigned'(k)) < bound;
    end
  endfunction

  // frame state
  logic open_q;
  logic discard_q;
  logic ipv4_q;
  logic [FID_W-1:0] fid_q;
  logic [FID_W-1:0] fid_next_q;
  len_t count_q;
  af_cause_t seen_q;
  logic [3:0][7:0] udp_q;
  logic [16:0] ip_payload_q;
  logic group_q;
  logic [1:0] tags_q;
  logic [3:0] ihl_q;
  logic ver_seen_q;
  len_t walk_offset_q;
  len_t walk_first_q;
  logic [BEAT_BYTES-1:0] walk_first_lane_q;
  logic pred_known_q;
  logic [PRED_W-1:0] expected_q;
  logic [PRED_W-1:0] allowed_max_q;
  logic pad_allowed_q;

  // Each frame keeps the maximum length of its start, with the bytes left before it for the next
  // beat, so the byte cut is a compare with a lane number. The maximum is held at 64 or more, as
  // the register block does, so a start of frame beat is never cut.
  len_t max_frame;
  len_t max_frame_q;
  len_t room_q;
  logic [BEAT_BYTES-1:0] room_lanes_q;

  assign max_frame = (cfg.max_frame < len_t'(MIN_FRAME)) ? len_t'(MIN_FRAME) : cfg.max_frame;

  // beat placement
  logic act;
  logic sof;
  logic sof_raw;
  logic close_raw;
  logic close_end;
  len_t count_base;
  logic [BEAT_BYTES-1:0] keep_here;
  logic [BEAT_BYTES-1:0] keep_open;
  logic [BEAT_BYTES-1:0] keep_cut;
  logic [IDX_W:0] run_end;
  logic [IDX_W:0] nbytes;
  logic [LEN_W:0] count_raw;
  len_t count_sum;
  logic giant_cut;
  len_t frame_max;
  len_t room;
  logic [BEAT_BYTES-1:0] room_lanes;
  logic frame_end;
  logic [FID_W-1:0] fid_now;
  af_cause_t seen_base;
  logic ver_seen;

  // The header view, the checksum and the byte count take the beat without the act gate, and
  // their selects take the start flag without the valid gate, to keep both off their paths.
  // Everything they feed is registered or reported only on an act beat. A close beat opens the
  // next frame over the old frame's state, which is masked here by the raw close flag rather than
  // cleared, because no frame end came before it.
  always_comb begin
    sof = beat.valid && beat.sof;
    sof_raw = beat.sof;
    close_raw = beat.close;
    close_end = beat.valid && beat.close && open_q && !discard_q;
    act = sof || (beat.valid && open_q && !discard_q);
    fid_now = sof ? fid_next_q : fid_q;
    seen_base = close_raw ? '0 : seen_q;
    ver_seen = ver_seen_q && !close_raw;
    count_base = close_raw ? '0 : count_q;

    // The kept lanes are one run that starts at lane 0 or at the start lane, so the byte count
    // is the end of the run less its start, with no adder tree over the keep.
    run_end = '0;
    for (int k = 0; k < int'(BEAT_BYTES); k++) begin
      if (beat.keep[k] && ((k == int'(BEAT_BYTES) - 1) || !beat.keep[(k+1)%int'(BEAT_BYTES)])) begin
        run_end = run_end | (IDX_W + 1)'(unsigned'(k + 1));
      end
    end
    nbytes = run_end - (sof_raw ? (IDX_W + 1)'(beat.sof_idx) : '0);
    frame_max = sof_raw ? max_frame : max_frame_q;
    count_raw = {1'b0, count_base} + (LEN_W + 1)'(nbytes);
    count_sum = count_raw[LEN_W-1:0];

    // The lanes still below the maximum are registered as a mask. A start of frame beat finds
    // them all set, so it is never cut, and the mask of a closed frame is ignored. The count is
    // not held at the maximum on a cut, because the frame end then clears all that it feeds.
    for (int k = 0; k < int'(BEAT_BYTES); k++) begin
      keep_here[k] = beat.keep[k] && (room_lanes_q[k] || close_raw);
    end
    // The walk and the UDP length flag ignore a start of frame beat, so they take the lanes
    // without the close term, which is only needed there.
    keep_open = beat.keep & room_lanes_q;
    giant_cut = act && !close_raw && ((beat.keep & ~room_lanes_q) != '0);
    keep_cut = act ? keep_here : '0;

    room = (sof_raw ? max_frame : room_q) - len_t'(nbytes);
    room_lanes = lanes_below(room);

    frame_end = act && (beat.eof || giant_cut);
  end

  // fixed header bytes
  logic [BEAT_BYTES-1:0] sof_at;
  logic [CAP_LAST:CAP_FIRST][7:0] view;
  logic [CAP_LAST:CAP_FIRST] got;

  af_hdr_capture #(
      .CAP_FIRST(CAP_FIRST),
      .CAP_LAST (CAP_LAST)
  ) u_capture (
      .clk      (clk),
      .rst_n    (rst_n),
      .data     (beat.data),
      .keep     (beat.keep),
      .sof_raw  (sof_raw),
      .sof_idx  (beat.sof_idx),
      .act      (act),
      .frame_end(frame_end),
      .count    (count_sum),
      .sof_at   (sof_at),
      .view     (view),
      .got      (got)
  );

  // Ethernet and VLAN tags
  logic tag1;
  logic tag2;
  logic type_known;
  logic [15:0] ether_type;
  logic [1:0] tags;
  logic [MAX_TAGS:0] tag_hot;
  logic ipv4;

  always_comb begin
    tag1 = got[13] && is_tag({view[12], view[13]});
    tag2 = tag1 && got[17] && is_tag({view[16], view[17]});
    if (tag2) begin
      type_known = got[21];
      ether_type = {view[20], view[21]};
      tags = 2'd2;
    end else if (tag1) begin
      type_known = got[17];
      ether_type = {view[16], view[17]};
      tags = 2'd1;
    end else begin
      type_known = got[13];
      ether_type = {view[12], view[13]};
      tags = 2'd0;
    end
    tag_hot = {tag2, tag1 && !tag2, !tag1};
    // the new frame of a close beat has no header bytes yet
    ipv4 = act && !close_raw && type_known && (ether_type == ETH_IPV4);
  end

  // IPv4 header
  function automatic logic [7:0] ip_byte(input logic [1:0] tag_count,
                                         input logic [CAP_LAST:CAP_FIRST][7:0] bytes,
                                         input int unsigned c);
    case (tag_count)
      2'd0: return bytes[int'(ETH_HDR+c)];
      2'd1: return bytes[int'(ETH_HDR+TAG_BYTES+c)];
      default: return bytes[int'(ETH_HDR+MAX_TAGS*TAG_BYTES+c)];
    endcase
  endfunction

  function automatic logic ip_got(input logic [1:0] tag_count,
                                  input logic [CAP_LAST:CAP_FIRST] arrived, input int unsigned c);
    case (tag_count)
      2'd0: return arrived[int'(ETH_HDR+c)];
      2'd1: return arrived[int'(ETH_HDR+TAG_BYTES+c)];
      default: return arrived[int'(ETH_HDR+MAX_TAGS*TAG_BYTES+c)];
    endcase
  endfunction

  logic ver_here;
  logic total_here;
  logic [3:0] ihl;
  hdr_pos_t [MAX_TAGS:0] hdr_to_q;
  hdr_pos_t end_rel;
  logic [IDX_W-1:0] end_lane;
  logic [16:0] ip_payload_next;
  logic [31:0] dst_addr;
  logic ip_complete;
  logic fmt_bad;
  logic total_bad;
  logic [MAX_TAGS:0] fmt_bad_at;
  logic [MAX_TAGS:0] total_bad_at;
  logic [MAX_TAGS:0] udp_ok_at;
  logic [MAX_TAGS:0][3:0] ihl_at;

  // The header checks are made for every tag count beside the tag compare, which then picks one.
  always_comb begin
    for (int unsigned t = 0; t <= MAX_TAGS; t++) begin
      logic [ 7:0] first_at;
      logic [ 5:0] flags_at;
      logic [15:0] total_at;
      first_at = ip_byte(2'(t), view, 0);
      flags_at = 6'(ip_byte(2'(t), view, 6));
      total_at = {ip_byte(2'(t), view, 2), ip_byte(2'(t), view, 3)};
      fmt_bad_at[t] = ip_got(2'(t), got, 0) &&
          ((first_at[7:4] != 4'd4) || (first_at[3:0] < IHL_MIN));
      total_bad_at[t] = ip_got(2'(t), got, 3) && (first_at[3:0] >= IHL_MIN) &&
          (total_at < {10'd0, first_at[3:0], 2'b00});
      udp_ok_at[t] = ip_got(2'(t), got, 9) && (first_at[7:4] == 4'd4) &&
          (first_at[3:0] >= IHL_MIN) && !flags_at[5] && (
          {flags_at[4:0], ip_byte(2'(t), view, 7)} == '0) && (ip_byte(2'(t), view, 9) == PROTO_UDP);
    end
  end

  // The IP payload length is worked out for every tag count, and the tag count settled in this
  // beat picks one.
  always_comb begin
    ip_payload_next = '0;
    for (int unsigned t = 0; t <= MAX_TAGS; t++) begin
      ihl_at[t] = 4'(ip_byte(2'(t), view, 0));
      if (tag_hot[t]) begin
        ip_payload_next = ip_payload_next |
            ({1'b0, ip_byte(2'(t), view, 2), ip_byte(2'(t), view, 3)} -
             {11'd0, (ihl_at[t] < IHL_MIN) ? IHL_MIN : ihl_at[t], 2'b00});
      end
    end
  end

  always_comb begin
    ver_here = ipv4 && ip_got(tags, got, 0);
    total_here = ipv4 && ip_got(tags, got, 3);

    ihl = 4'(ip_byte(tags, view, 0));
    // the header end, registered for the tag count known since an earlier beat
    // at most two tags, so the top index only guards the unused count
    end_rel = hdr_to_q[(tags_q>2'(MAX_TAGS))?2'(MAX_TAGS) : tags_q];
    end_lane = IDX_W'(unsigned'(end_rel));
    // the address is never in the beat that settles the tags
    dst_addr = {
      ip_byte(tags_q, view, 16),
      ip_byte(tags_q, view, 17),
      ip_byte(tags_q, view, 18),
      ip_byte(tags_q, view, 19)
    };

    // The last IPv4 header byte always comes in a later beat than the IHL, so its position is
    // registered and the same-beat IHL stays off this path.
    ip_complete = ipv4 && ver_seen && ((end_rel <= 0)
                || ((end_rel <= hdr_pos_t'(BEAT_BYTES)) && keep_here[end_lane - IDX_W'(1'b1)]));
    fmt_bad = ipv4 && ((fmt_bad_at & tag_hot) != '0);
    total_bad = ipv4 && ((total_bad_at & tag_hot) != '0);
  end

  // IPv4 header checksum
  hdr_pos_t [MAX_TAGS:0] hdr_to;
  logic csum_folds;
  logic csum_bad;
  len_t walk_offset_next;
  len_t walk_first;
  logic [BEAT_BYTES-1:0] walk_first_lane;

  af_ipv4_csum #(
      .hdr_pos_t(hdr_pos_t),
      .MAX_TAGS (MAX_TAGS)
  ) u_csum (
      .clk      (clk),
      .rst_n    (rst_n),
      .data     (beat.data),
      .keep     (beat.keep),
      .act      (act),
      .frame_end(frame_end),
      .close    (close_raw),
      .sof_raw  (sof_raw),
      .sof_at   (sof_at),
      .nbytes   (nbytes),
      .ihl      (ihl_at),
      .tag_hot  (tag_hot),
      .hdr_to   (hdr_to),
      .hdr_to_q (hdr_to_q),
      .folds    (csum_folds)
  );

  // The UDP header lanes of the next beat are decoded here and registered, so the UDP length
  // reaches the walk through a one-hot pick rather than the header end's add and compare.
  hdr_pos_t end_next;
  logic [3:0][BEAT_BYTES-1:0] udp_lanes;
  logic [3:0] udp_before;
  logic [3:0][BEAT_BYTES-1:0] udp_lanes_q;
  logic [3:0] udp_before_q;

  always_comb begin
    end_next = hdr_to[(tags>2'(MAX_TAGS))?2'(MAX_TAGS) : tags];
    for (int c = 0; c < 4; c++) begin
      udp_lanes[c]  = lane_hot(end_next + hdr_pos_t'(c + 2));
      udp_before[c] = end_next < -hdr_pos_t'(c + 2);
    end
  end

  // payload offset and checksum result
  always_comb begin
    walk_offset_next = '0;
    for (int unsigned t = 0; t <= MAX_TAGS; t++) begin
      if (tag_hot[t]) begin
        walk_offset_next = walk_offset_next
                         | len_t'(unsigned'(hdr_pos_t'(0) - hdr_to[t] - hdr_pos_t'(UDP_HDR)));
      end
    end
    csum_bad = ip_complete && (ihl_q >= IHL_MIN) && !csum_folds;

    // Payload offset 8 relative to lane 0 of the next beat, and the lane of its length high byte,
    // are taken from the header end of each tag count with one add or a compare, to keep them
    // off the payload offset's subtracts.
    walk_first = '0;
    walk_first_lane = '0;
    for (int unsigned t = 0; t <= MAX_TAGS; t++) begin
      if (tag_hot[t]) begin
        walk_first = walk_first | len_t'(unsigned'(hdr_to[t] + hdr_pos_t'(UDP_HDR + FEED_HDR)));
        for (int k = 0; k < int'(BEAT_BYTES); k++) begin
          walk_first_lane[k] = walk_first_lane[k]
                             || (hdr_to[t] == hdr_pos_t'(k) - hdr_pos_t'(UDP_HDR + FEED_HDR + 1));
        end
      end
    end
  end

  // length prediction, registered for the beats after the total length
  logic [MAX_TAGS:0][PRED_W-1:0] predicted_at;
  logic [MAX_TAGS:0][PRED_W-1:0] padded_at;
  logic [MAX_TAGS:0] short_at;
  logic [MAX_TAGS:0] pad_at;
  logic [PRED_W-1:0] predicted;
  logic [PRED_W-1:0] expected;
  logic [PRED_W-1:0] padded_max;
  logic pad_allowed;
  logic [PRED_W-1:0] allowed_max;
  logic pred_known;
  gap_t expected_gap;
  gap_t allowed_gap;
  logic over_max;
  logic at_expected;
  logic past_expected;
  logic length_early;
  logic length_end;

  always_comb begin
    for (int unsigned t = 0; t <= MAX_TAGS; t++) begin
      predicted_at[t] = PRED_W'(l2_bytes(2'(t))) +
          PRED_W'({ip_byte(2'(t), view, 2), ip_byte(2'(t), view, 3)}) + PRED_W'(FCS_BYTES);
      padded_at[t] = PRED_W'(MIN_FRAME) + PRED_W'(TAG_BYTES) * PRED_W'(t);
      short_at[t] = predicted_at[t] < PRED_W'(MIN_FRAME);
      pad_at[t] = (t != 0) && (predicted_at[t] < padded_at[t]);
    end
    predicted  = '0;
    padded_max = '0;
    for (int unsigned t = 0; t <= MAX_TAGS; t++) begin
      predicted  = predicted | (tag_hot[t] ? predicted_at[t] : '0);
      padded_max = padded_max | (tag_hot[t] ? padded_at[t] : '0);
    end
    expected = ((short_at & tag_hot) != '0) ? PRED_W'(MIN_FRAME) : predicted;
    pad_allowed = (pad_at & tag_hot) != '0;
    allowed_max = pad_allowed ? padded_max : expected;
    pred_known = pred_known_q && !close_raw;

    // A giant ends at its maximum length. Every other beat compares its byte count with the
    // bytes that were left before the expected and the largest allowed length.
    expected_gap = gap_t'(expected_q) - gap_t'(count_q);
    allowed_gap = gap_t'(allowed_max_q) - gap_t'(count_q);
    if (giant_cut) begin
      over_max = PRED_W'(max_frame_q) > allowed_max_q;
      at_expected = PRED_W'(max_frame_q) == expected_q;
      past_expected = PRED_W'(max_frame_q) >= expected_q;
    end else begin
      over_max = gap_t'(nbytes) > allowed_gap;
      at_expected = gap_t'(nbytes) == expected_gap;
      past_expected = gap_t'(nbytes) >= expected_gap;
    end
    length_early = pred_known && over_max;
    length_end = frame_end && ipv4
               && (!ip_complete || !pred_known
                   || !(at_expected || (pad_allowed_q && past_expected && !over_max)));
  end

  // UDP header and group match
  logic udp_on;
  logic udp_ok;
  logic udp_ok_q;
  logic [3:0][7:0] udp;
  logic port_here;
  logic len_here;
  logic walk_on;
  logic [15:0] udp_port;
  logic [15:0] udp_len;
  logic [3:0] udp_here;
  logic udp_bad;
  logic group_now;
  logic group_hit;
  logic feed;

  always_comb begin
    udp_ok = (udp_ok_at & tag_hot) != '0;
    udp_on = ipv4 && ver_seen && udp_ok;
    for (int c = 0; c < 4; c++) begin
      logic [7:0] picked;
      picked = '0;
      for (int k = 0; k < int'(BEAT_BYTES); k++) begin
        picked = picked | (udp_lanes_q[c][k] ? beat.data[k] : '0);
      end
      udp_here[c] = (udp_lanes_q[c] & keep_open) != '0;
      udp[c] = udp_here[c] ? picked : udp_q[c];
    end
    port_here = udp_on && (udp_here[1] || udp_before_q[1]);
    // The IP header bytes that allow a UDP header all come a beat or more before the UDP length,
    // so its flag takes them from registers and the walk start stays off the header view. The
    // walk ignores it in a start of frame beat, so only the other users take the close.
    walk_on   = act && ipv4_q && ver_seen_q && udp_ok_q && (udp_here[3] || udp_before_q[3]);
    len_here  = walk_on && !close_raw;
    udp_port  = {udp[0], udp[1]};
    udp_len   = {udp[2], udp[3]};
    // the UDP length is always a beat or more after the IP total length
    udp_bad   = len_here && ({1'b0, udp_len} != ip_payload_q);

    group_now = 1'b0;
    for (int g = 0; g < int'(NUM_GROUPS); g++) begin
      group_now = group_now
                | (cfg.group_en[g] && (cfg.group_addr[g] == dst_addr)
                   && (cfg.group_port[g] == udp_port));
    end
    group_hit = port_here && (group_now || group_q);
    feed = group_hit && len_here && !udp_bad && !(seen_base.ip_header || fmt_bad || total_bad)
         && !csum_bad;
  end

  // feed message walk
  logic walk_on_early;
  len_t pay_len;
  logic [LEN_W:0] first_room;
  len_t walk_offset;
  logic [BEAT_BYTES-1:0] walk_keep;
  len_t [BEAT_BYTES-1:0] lane_offset;

  always_comb begin
    // The walk starts its steps on the flag taken from registers alone, without the keep of the
    // UDP length byte, which comes late.
    walk_on_early = ipv4_q && ver_seen_q && udp_ok_q && ((udp_lanes_q[3] != '0) || udp_before_q[3]);

    if (udp_len < 16'(UDP_HDR)) begin
      pay_len = '0;
    end else if (udp_len - 16'(UDP_HDR) > 16'(LEN_MAX)) begin
      pay_len = LEN_MAX;
    end else begin
      pay_len = len_t'(udp_len - 16'(UDP_HDR));
    end
    // The room after the packet header is pay_len less 8 with one subtract. Under 16 bytes it is
    // left negative without the clamp of pay_len, because the walk treats every negative room
    // alike.
    if (udp_len > 16'(UDP_HDR + LEN_MAX)) begin
      first_room = (LEN_W + 1)'(LEN_MAX) - (LEN_W + 1)'(FEED_HDR);
    end else begin
      first_room = (LEN_W + 1)'(udp_len - 16'(UDP_HDR + FEED_HDR));
    end
    walk_offset = walk_offset_q;
    // Each lane's payload offset is compared with the UDP length itself, so the payload length
    // subtract and its clamp stay off the keep.
    for (int k = 0; k < int'(BEAT_BYTES); k++) begin
      lane_offset[k] = walk_offset + len_t'(k);
      walk_keep[k] = len_here && keep_cut[k]
                   && ({5'd0, lane_offset[k]} + 17'(UDP_HDR) < {1'b0, udp_len})
                   && (lane_offset[k] < LEN_MAX);
    end
  end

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
      .udp_len_hi(udp_q[2]),
      .offset    (walk_offset),
      .head_rel  (walk_first_q),
      .head_next (walk_first),
      .head_hot  (walk_first_lane),
      .head_lane (walk_first_lane_q),
      .beat_bytes(nbytes),
      .keep      (keep_open),
      .data      (beat.data),
      .tmpl_en   (cfg.msg_en),
      .tmpl_type (cfg.msg_type),
      .msg_valid (msg_valid),
      .msg_start (msg_start),
      .msg_len   (msg_len),
      .msg_pick  (msg_pick),
      .msg_short (msg_short),
      .msg_trunc (msg_trunc)
  );

  // causes
  af_cause_t found;
  af_cause_t fresh;
  af_cause_t close_found;
  logic close_complete;

  always_comb begin
    found = '0;
    found.pcs = act && beat.err;
    found.giant = giant_cut;
    found.runt = frame_end && (count_raw < (LEN_W + 1)'(MIN_FRAME));
    found.length = ipv4 && (length_early || length_end);
    found.ip_header = ipv4 && (fmt_bad || total_bad || csum_bad);
    found.udp_length = udp_bad;
    fresh = found & ~seen_base;
  end

  // The frame that a close ends gets what a terminate with no bytes would have given it, all
  // from registers. Its bad event would meet the new frame's, so its causes go out only with its
  // done event.
  always_comb begin
    close_complete = ver_seen_q && (end_rel <= 0);
    close_found = '0;
    close_found.pcs = 1'b1;
    close_found.runt = count_q < len_t'(MIN_FRAME);
    close_found.length = ipv4_q && (!close_complete || !pred_known_q
        || !((expected_gap == 0) || (pad_allowed_q && (expected_gap <= 0) && (allowed_gap >= 0))));
  end

  // frame and header state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      discard_q <= 1'b0;
      ipv4_q <= 1'b0;
      fid_q <= '0;
      fid_next_q <= '0;
      count_q <= '0;
      max_frame_q <= '0;
      room_q <= LEN_MAX;
      room_lanes_q <= '1;
      seen_q <= '0;
      udp_q <= '0;
      udp_lanes_q <= '0;
      udp_before_q <= '0;
      udp_ok_q <= 1'b0;
      ip_payload_q <= '0;
      group_q <= 1'b0;
      tags_q <= '0;
      ihl_q <= '0;
      ver_seen_q <= 1'b0;
      walk_offset_q <= '0;
      walk_first_q <= len_t'(FEED_HDR);
      walk_first_lane_q <= lane_hot(hdr_pos_t'(FEED_HDR + 1));
      pred_known_q <= 1'b0;
      expected_q <= '0;
      allowed_max_q <= '0;
      pad_allowed_q <= 1'b0;
    end else begin
      if (sof) begin
        fid_q <= fid_next_q;
        fid_next_q <= fid_next_q + 1'b1;
      end

      if (frame_end) begin
        open_q <= 1'b0;
        discard_q <= !beat.eof;
      end else if (sof) begin
        open_q <= 1'b1;
        discard_q <= 1'b0;
      end else if (beat.valid && beat.eof) begin
        discard_q <= 1'b0;
      end

      if (act) begin
        ipv4_q <= ipv4;
        count_q <= count_sum;
        max_frame_q <= frame_max;
        room_q <= room;
        room_lanes_q <= room_lanes;
        seen_q <= seen_base | found;
        udp_q <= udp;
        udp_lanes_q <= udp_lanes;
        udp_before_q <= udp_before;
        udp_ok_q <= udp_ok;
        ip_payload_q <= ip_payload_next;
        group_q <= group_hit;
        tags_q <= tags;
        ihl_q <= ihl;
        ver_seen_q <= ver_seen || ver_here;
        walk_offset_q <= walk_offset_next;
        walk_first_q <= walk_first;
        walk_first_lane_q <= lane_hot(signed'({2'b00, walk_first + len_t'(1)}));
        pred_known_q <= pred_known || total_here;
        expected_q <= expected;
        allowed_max_q <= allowed_max;
        pad_allowed_q <= pad_allowed;

        // the next beat opens a frame, which finds its state cleared
        if (frame_end) begin
          ipv4_q <= 1'b0;
          count_q <= '0;
          room_q <= LEN_MAX;
          room_lanes_q <= '1;
          seen_q <= '0;
          group_q <= 1'b0;
          ver_seen_q <= 1'b0;
          pred_known_q <= 1'b0;
        end
      end
    end
  end

  // outputs
  gap_t remain_gap[BEAT_BYTES+1];
  len_t remain_at [BEAT_BYTES+1];
  len_t remain;
  logic [PRED_W-IDX_W-1:0] gap_high;
  logic [PRED_W-IDX_W-1:0] gap_high_down;

  // The floored and clamped remainder is formed for every byte count from registers, and the
  // beat's count only selects one, to keep the subtract and both compares off the keep. A count
  // moves the gap back by one beat at most, so only the low bits are subtracted for each count,
  // beside a copy of the high bits one down.
  always_comb begin
    gap_high = unsigned'(expected_gap[PRED_W:IDX_W+1]);
    gap_high_down = gap_high - 1'b1;
    for (int unsigned k = 0; k <= BEAT_BYTES; k++) begin
      logic signed [IDX_W+2:0] low;
      low = $signed({2'b00, expected_gap[IDX_W:0]}) - signed'((IDX_W + 3)'(k));
      remain_gap[k] = signed'({(low < 0) ? gap_high_down : gap_high, low[IDX_W:0]});
      if (remain_gap[k] <= 0) begin
        remain_at[k] = '0;
      end else if (remain_gap[k] > gap_t'(LEN_MAX)) begin
        remain_at[k] = LEN_MAX;
      end else begin
        remain_at[k] = len_t'(unsigned'(remain_gap[k]));
      end
    end
    remain = '0;
    for (int unsigned k = 0; k <= BEAT_BYTES; k++) begin
      remain = remain | ((nbytes == (IDX_W + 1)'(k)) ? remain_at[k] : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pbeat <= '0;
      parse_evt <= '0;
      live <= '0;
      walk <= '0;
      events <= '0;
    end else begin
      pbeat.beat.valid <= beat.valid;
      pbeat.beat.data <= beat.data;
      pbeat.beat.keep <= keep_cut;
      pbeat.beat.close <= close_end;
      pbeat.beat.sof <= sof;
      pbeat.beat.sof_idx <= beat.sof_idx;
      pbeat.beat.eof <= frame_end;
      pbeat.beat.err <= act && (beat.err || giant_cut);
      pbeat.beat.stamp <= beat.stamp;
      pbeat.fid <= fid_now;
      pbeat.close_fid <= fid_q;

      parse_evt.alloc <= sof;
      parse_evt.alloc_id <= fid_next_q;
      parse_evt.bad <= act && (fresh != '0);
      parse_evt.bad_id <= fid_now;
      parse_evt.bad_cause <= act ? fresh : '0;
      parse_evt.done <= frame_end || close_end;
      parse_evt.done_id <= close_end ? fid_q : fid_now;
      if (close_end) begin
        parse_evt.done_cause <= seen_q | close_found;
      end else begin
        parse_evt.done_cause <= frame_end ? (seen_base | found) : '0;
      end

      if (act) begin
        live.open <= !frame_end;
        live.fid <= fid_now;
        live.known <= !frame_end && ipv4 && pred_known;
        live.remain <= (frame_end || !(ipv4 && pred_known)) ? '0 : remain;
      end

      walk.valid <= act;
      walk.sof <= sof;
      walk.fid <= fid_now;
      walk.feed <= feed;
      walk.pay_len <= pay_len;
      walk.data <= beat.data;
      walk.keep <= walk_keep;
      walk.offset <= walk_offset;
      walk.msg_valid <= msg_valid;
      walk.msg_start <= msg_start;
      walk.msg_len <= msg_len;
      walk.msg_pick <= msg_pick;
      walk.msg_short <= msg_short;
      walk.msg_trunc <= msg_trunc;
      walk.stamp <= beat.stamp;

      events <= '0;
      events[CNT_RX_FRAMES] <= sof;
      events[CNT_FEED_FRAMES] <= group_hit && !group_q;
    end
  end

  // one frame opens and one feed frame is found per beat at most
  assign events_second = '0;

  // checks
  property p_sof_closed;
    @(posedge clk) disable iff (!rst_n) (beat.valid && beat.sof && !beat.close) |-> !open_q;
  endproperty
  a_sof_closed :
  assert property (p_sof_closed)
  else $error("start of frame while a frame is open");

  // a close opens the next frame in slot 1 and ends only the frame the decoder had open
  property p_close_form;
    @(posedge clk) disable iff (!rst_n)
      (beat.valid && beat.close) |-> (beat.sof && !beat.eof && beat.sof_idx[IDX_W-1]
                                      && (open_q || discard_q));
  endproperty
  a_close_form :
  assert property (p_close_form)
  else $error("close without a start in slot 1 or without an open frame");

  // a close and a frame end never share a beat
  property p_two_ends;
    @(posedge clk) disable iff (!rst_n) !(close_end && frame_end);
  endproperty
  a_two_ends :
  assert property (p_two_ends)
  else $error("two frames end in one beat");

  property p_alloc_sequence;
    @(posedge clk) disable iff (!rst_n)
      parse_evt.alloc |-> (fid_next_q == parse_evt.alloc_id + 1'b1);
  endproperty
  a_alloc_sequence :
  assert property (p_alloc_sequence)
  else $error("frame ID out of sequence");

  property p_bad_of_open;
    @(posedge clk) disable iff (!rst_n) parse_evt.bad |-> (parse_evt.bad_id == live.fid);
  endproperty
  a_bad_of_open :
  assert property (p_bad_of_open)
  else $error("cause reported for a frame other than the current one");

  property p_frame_room;
    @(posedge clk) disable iff (!rst_n)
      open_q |-> ((room_q == max_frame_q - count_q) && (room_lanes_q == lanes_below(
        room_q
    )));
  endproperty
  a_frame_room :
  assert property (p_frame_room)
  else $error("bytes left before the maximum out of step with the count");

  property p_keep_run;
    @(posedge clk) disable iff (!rst_n) act |-> (int'(nbytes) == $countones(
        beat.keep
    ));
  endproperty
  a_keep_run :
  assert property (p_keep_run)
  else $error("kept lanes of a beat are not one run from its first lane");

  // the capture selects and checksum words rely on block-aligned beats
  property p_beat_aligned;
    @(posedge clk) disable iff (!rst_n)
      act |-> (sof ? (beat.sof_idx[ALIGN_W-1:0] == '0) : (count_q[ALIGN_W-1:0] == '0));
  endproperty
  a_beat_aligned :
  assert property (p_beat_aligned)
  else $error("beat starts off a 4-byte boundary of the frame");

  property p_len_here;
    @(posedge clk) disable iff (!rst_n) len_here == (udp_on && (udp_here[3] || udp_before_q[3]));
  endproperty
  a_len_here :
  assert property (p_len_here)
  else $error("UDP length flag differs from the one of this beat's header view");

  // the registered UDP lanes follow the header end of an open frame
  for (genvar c = 0; c < 4; c++) begin : g_udp_lanes
    a_udp_lanes :
    assert property (@(posedge clk) disable iff (!rst_n)
      (act && !sof) |-> ((udp_lanes_q[c] == lane_hot(
        end_rel + hdr_pos_t'(c + 2)
    )) && (udp_before_q[c] == (end_rel < -hdr_pos_t'(c + 2)))))
    else $error("UDP header lanes out of step with the header end");
  end

  property p_count_limit;
    @(posedge clk) disable iff (!rst_n) open_q |-> (count_q <= max_frame_q);
  endproperty
  a_count_limit :
  assert property (p_count_limit)
  else $error("frame kept past the maximum length");

  // the split subtract of each byte count agrees with the whole one
  for (genvar k = 0; k <= BEAT_BYTES; k++) begin : g_remain_gap
    a_remain_gap :
    assert property (@(posedge clk) disable iff (!rst_n) remain_gap[k] == expected_gap - gap_t'(k))
    else $error("remainder of the length prediction out of step with its gap");
  end

endmodule
