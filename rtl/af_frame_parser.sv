// Frame parser: frame IDs, header checks, length prediction and the feed message walk
//
// Every beat is placed in its frame by byte offset. Header fields are read from the current beat
// or from registers that hold the frame's bytes 12 to 41, so a field at any alignment resolves in
// the beat that completes it. Values that always come from an earlier beat (the IHL for the UDP
// header, the L2 length for the payload, the length prediction) are taken from registers to keep
// the beat's logic short. Causes go to the verdict as soon as they are known, and the walk follows
// the feed message lengths so that the feed framer gets each message's start, length and type one
// beat ahead of its fields.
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
    parameter int unsigned WALK_STEPS = 1
) (
    input  logic       clk,
    input  logic       rst_n,
    input  cfg_t       cfg,
    input  beat_t      beat,
    output pbeat_t     pbeat,
    output parse_evt_t parse_evt,
    output live_t      live,
    output walk_t      walk,
    output af_events_t events
);

  localparam int unsigned IDX_W = $clog2(BEAT_BYTES);
  localparam int unsigned WALK_SLOTS = BEAT_BYTES / 8;
  localparam int unsigned CAP_FIRST = 12;
  localparam int unsigned CAP_LAST = 41;
  localparam int unsigned PRED_W = 18;
  localparam int unsigned CSUM_W = 21;
  localparam int unsigned MIN_FRAME = 64;
  localparam int unsigned ETH_HDR = 14;
  localparam int unsigned TAG_BYTES = 4;
  localparam int unsigned MAX_TAGS = 2;
  localparam int unsigned UDP_HDR = 8;
  localparam int unsigned FCS_BYTES = 4;
  localparam logic [15:0] ETH_IPV4 = 16'h0800;
  localparam logic [15:0] ETH_VLAN = 16'h8100;
  localparam logic [15:0] ETH_QINQ = 16'h88A8;
  localparam logic [7:0] PROTO_UDP = 8'd17;
  localparam logic [3:0] IHL_MIN = 4'd5;
  localparam logic [LEN_W-1:0] LEN_MAX = '1;

  typedef logic [LEN_W-1:0] len_t;
  typedef logic signed [LEN_W+1:0] hdr_pos_t;

  function automatic logic byte_here(input len_t rel, input logic [BEAT_BYTES-1:0] keep_bits);
    return (rel < len_t'(BEAT_BYTES)) && keep_bits[rel[IDX_W-1:0]];
  endfunction

  function automatic logic [7:0] byte_at(input logic [IDX_W-1:0] index,
                                         input logic [BEAT_BYTES-1:0][7:0] data);
    return data[index];
  endfunction

  function automatic logic is_tag(input logic [15:0] value);
    return (value == ETH_VLAN) || (value == ETH_QINQ);
  endfunction

  function automatic len_t l2_bytes(input logic [1:0] tag_count);
    return len_t'(ETH_HDR) + len_t'(TAG_BYTES) * len_t'(tag_count);
  endfunction

  // frame state
  logic open_q;
  logic discard_q;
  logic [FID_W-1:0] fid_q;
  logic [FID_W-1:0] fid_next_q;
  len_t count_q;
  af_cause_t seen_q;
  logic [CAP_LAST:CAP_FIRST][7:0] cap_q;
  logic [3:0][7:0] udp_q;
  logic [CSUM_W-1:0] csum_q;
  hdr_pos_t [MAX_TAGS:0] hdr_from_q;
  hdr_pos_t [MAX_TAGS:0] hdr_to_q;
  logic group_q;
  logic [1:0] tags_q;
  logic [3:0] ihl_q;
  logic ver_seen_q;
  len_t udp_base_q;
  len_t walk_offset_q;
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

  assign max_frame = (cfg.max_frame < len_t'(MIN_FRAME)) ? len_t'(MIN_FRAME) : cfg.max_frame;

  // beat placement
  logic act;
  logic sof;
  logic sof_raw;
  logic [BEAT_BYTES-1:0] keep_here;
  logic [BEAT_BYTES-1:0] keep_cut;
  logic base_odd;
  len_t count_before;
  logic [IDX_W:0] nbytes;
  logic [LEN_W:0] count_raw;
  len_t count_after;
  logic giant_cut;
  len_t frame_max;
  len_t room;
  logic frame_end;
  logic [FID_W-1:0] fid_now;
  af_cause_t seen_base;
  logic ver_seen;

  // The header view, the checksum and the byte count take the beat without the act gate, and
  // their selects take the start flag without the valid gate, to keep both off their paths.
  // Everything they feed is registered or reported only on an act beat.
  always_comb begin
    sof = beat.valid && beat.sof;
    sof_raw = beat.sof;
    act = sof || (beat.valid && open_q && !discard_q);
    base_odd = sof_raw ? beat.sof_idx[0] : count_q[0];
    count_before = sof_raw ? '0 : count_q;
    fid_now = sof ? fid_next_q : fid_q;
    seen_base = sof_raw ? '0 : seen_q;
    ver_seen = !sof_raw && ver_seen_q;

    nbytes = '0;
    for (int k = 0; k < int'(BEAT_BYTES); k++) begin
      nbytes = nbytes + (IDX_W + 1)'(beat.keep[k]);
    end
    frame_max   = sof_raw ? max_frame : max_frame_q;
    count_raw   = {1'b0, count_before} + (LEN_W + 1)'(nbytes);
    giant_cut   = act && (count_raw > {1'b0, frame_max});
    count_after = giant_cut ? frame_max : count_raw[LEN_W-1:0];

    for (int k = 0; k < int'(BEAT_BYTES); k++) begin
      keep_here[k] = beat.keep[k] && (sof_raw || (len_t'(unsigned'(k)) < room_q));
    end
    keep_cut = act ? keep_here : '0;

    room = (sof_raw ? max_frame : room_q) - len_t'(nbytes);

    frame_end = act && (beat.eof || giant_cut);
  end

  // fixed header bytes
  logic [CAP_LAST:CAP_FIRST][7:0] view;
  logic [CAP_LAST:CAP_FIRST] got;
  logic [CAP_LAST:CAP_FIRST] in_next;
  logic [CAP_LAST:CAP_FIRST] past_next;
  logic [CAP_LAST:CAP_FIRST] in_next_q;
  logic [CAP_LAST:CAP_FIRST] past_next_q;
  logic [CAP_LAST:CAP_FIRST][IDX_W-1:0] lane_next;
  logic [CAP_LAST:CAP_FIRST][IDX_W-1:0] lane_q;

  // Where each header byte falls in the next beat, if it does, is registered, so the beat needs
  // no compare or subtract of the count, whose bits would otherwise drive every position.
  always_comb begin
    for (int position = int'(CAP_FIRST); position <= int'(CAP_LAST); position++) begin
      logic [IDX_W-1:0] lane;
      logic hit;
      in_next[position] = (count_after <= len_t'(position))
                        && (len_t'(position) - count_after < len_t'(BEAT_BYTES));
      past_next[position] = count_after > len_t'(position);
      lane_next[position] = IDX_W'(len_t'(position) - count_after);
      if (sof_raw && (position < int'(BEAT_BYTES))) begin
        lane = IDX_W'(unsigned'(position)) + beat.sof_idx;
        hit  = byte_here(len_t'(position) + len_t'(beat.sof_idx), keep_here);
      end else begin
        lane = lane_q[position];
        hit  = !sof_raw && in_next_q[position] && keep_here[lane];
      end
      view[position] = hit ? byte_at(lane, beat.data) : cap_q[position];
      got[position]  = hit || (!sof_raw && past_next_q[position]);
    end
  end

  // Ethernet and VLAN tags
  logic tag1;
  logic tag2;
  logic type_known;
  logic [15:0] ether_type;
  logic [1:0] tags;
  logic [MAX_TAGS:0] tag_hot;
  len_t l2_len;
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
    l2_len = l2_bytes(tags);
    ipv4 = act && type_known && (ether_type == ETH_IPV4);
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
  logic [3:0] ihl_late;
  logic [15:0] total_len;
  logic [31:0] dst_addr;
  len_t ip_hdr_len;
  logic ip_complete;
  logic fmt_bad;
  logic total_bad;
  logic [MAX_TAGS:0] fmt_bad_at;
  logic [MAX_TAGS:0] total_bad_at;
  logic [MAX_TAGS:0] udp_ok_at;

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

  always_comb begin
    ver_here = ipv4 && ip_got(tags, got, 0);
    total_here = ipv4 && ip_got(tags, got, 3);

    ihl = 4'(ip_byte(tags, view, 0));
    total_len = {ip_byte(tags, view, 2), ip_byte(tags, view, 3)};
    // the address is never in the beat that settles the tags
    dst_addr = {
      ip_byte(tags_q, view, 16),
      ip_byte(tags_q, view, 17),
      ip_byte(tags_q, view, 18),
      ip_byte(tags_q, view, 19)
    };

    // Bytes past the first 20 of the IPv4 header, and the UDP header, always come in a later beat
    // than the IHL, so they use the registered IHL and keep the same-beat IHL off those paths.
    ihl_late = (ihl_q < IHL_MIN) ? IHL_MIN : ihl_q;
    ip_hdr_len = len_t'({ihl_late, 2'b00});
    ip_complete = ipv4 && ver_seen && (count_after >= l2_bytes(tags_q) + ip_hdr_len);
    fmt_bad = ipv4 && ((fmt_bad_at & tag_hot) != '0);
    total_bad = ipv4 && ((total_bad_at & tag_hot) != '0);
  end

  // IPv4 header checksum: the words of each beat are summed under a mask for each possible L2
  // length, and the carries are folded only at the check
  logic [CSUM_W-1:0] csum_sum;
  logic csum_bad;
  logic [MAX_TAGS:0][BEAT_BYTES-1:0] in_hdr;
  hdr_pos_t [MAX_TAGS:0] hdr_from;
  hdr_pos_t [MAX_TAGS:0] hdr_to;

  // The header bounds of the next beat are registered relative to its lane 0, so the mask is a
  // compare with a constant. A start of frame beat holds no byte past the first 20 of the header.
  always_comb begin
    for (int unsigned t = 0; t <= MAX_TAGS; t++) begin
      logic [3:0] ihl_at;
      ihl_at = 4'(ip_byte(2'(t), view, 0));
      hdr_from[t] = (sof_raw ? hdr_pos_t'(l2_bytes(2'(t))) : hdr_from_q[t]) - hdr_pos_t'(nbytes);
      hdr_to[t] = hdr_from[t] + hdr_pos_t'({(ihl_at < IHL_MIN) ? IHL_MIN : ihl_at, 2'b00});
      for (int k = 0; k < int'(BEAT_BYTES); k++) begin
        if (sof_raw) begin
          in_hdr[t][k] = len_t'(unsigned'(k)) >= len_t'(beat.sof_idx) + l2_bytes(2'(t));
        end else begin
          in_hdr[t][k] = (hdr_pos_t'(k) >= hdr_from_q[t]) && (hdr_pos_t'(k) < hdr_to_q[t]);
        end
      end
    end
  end

  // The beat is summed and checked for every tag count, and the tag count settled in this beat
  // picks one sum and one check at the end. The frame position parity picks the high and low byte
  // sums.
  always_comb begin
    logic [MAX_TAGS:0][1:0][11:0] lane_sum;
    logic [MAX_TAGS:0][CSUM_W-1:0] sum_at;
    logic [MAX_TAGS:0] folds_at;
    for (int unsigned t = 0; t <= MAX_TAGS; t++) begin
      lane_sum[t] = '0;
      for (int k = 0; k < int'(BEAT_BYTES); k++) begin
        if (keep_here[k] && in_hdr[t][k]) begin
          lane_sum[t][k%2] = lane_sum[t][k%2] + 12'(beat.data[k]);
        end
      end
      sum_at[t] = (sof_raw ? '0 : csum_q) + {1'b0, lane_sum[t][base_odd], 8'd0}
                + CSUM_W'(lane_sum[t][!base_odd]);
      // a sum below 2^21 folds to 0xFFFF exactly when its low 16 bits plus its top 5 bits make
      // 0xFFFF
      folds_at[t] = (sum_at[t][15:5] == '1) && (sum_at[t][4:0] == ~sum_at[t][20:16]);
    end
    csum_sum = '0;
    for (int unsigned t = 0; t <= MAX_TAGS; t++) begin
      csum_sum = csum_sum | (tag_hot[t] ? sum_at[t] : '0);
    end
    csum_bad = ip_complete && (ihl_q >= IHL_MIN) && ((folds_at & tag_hot) == '0);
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
  logic pred_known;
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
    pred_known = !sof_raw && pred_known_q;
    length_early = pred_known && (PRED_W'(count_after) > allowed_max_q);
    length_end = frame_end && ipv4
               && (!ip_complete || !pred_known
                   || !((PRED_W'(count_after) == expected_q)
                        || (pad_allowed_q && (PRED_W'(count_after) >= expected_q)
                            && (PRED_W'(count_after) <= allowed_max_q))));
  end

  // UDP header and group match
  logic udp_on;
  logic [3:0][7:0] udp;
  logic port_here;
  logic len_here;
  logic [15:0] udp_port;
  logic [15:0] udp_len;
  logic [16:0] ip_payload;
  logic udp_bad;
  logic group_now;
  logic group_hit;
  logic feed;

  always_comb begin
    udp_on = ipv4 && ver_seen && ((udp_ok_at & tag_hot) != '0);
    for (int c = 0; c < 4; c++) begin
      len_t rel;
      rel = udp_base_q + len_t'(c + 2) - count_q;
      udp[c] = (!sof_raw && byte_here(rel, keep_here)) ? byte_at(IDX_W'(rel), beat.data) : udp_q[c];
    end
    port_here = udp_on && (count_after > udp_base_q + len_t'(3));
    len_here = udp_on && (count_after > udp_base_q + len_t'(5));
    udp_port = {udp[0], udp[1]};
    udp_len = {udp[2], udp[3]};
    ip_payload = {1'b0, total_len} - {11'd0, ihl_late, 2'b00};
    udp_bad = len_here && ({1'b0, udp_len} != ip_payload);

    group_now = 1'b0;
    for (int g = 0; g < int'(NUM_GROUPS); g++) begin
      group_now = group_now
                | (cfg.group_en[g] && (cfg.group_addr[g] == dst_addr)
                   && (cfg.group_port[g] == udp_port));
    end
    group_hit = port_here && (group_now || (!sof_raw && group_q));
    feed = group_hit && len_here && !udp_bad && !(seen_base.ip_header || fmt_bad || total_bad)
         && !csum_bad;
  end

  // feed message walk
  len_t pay_len;
  len_t walk_offset;
  logic [BEAT_BYTES-1:0] walk_keep;

  always_comb begin
    if (udp_len < 16'(UDP_HDR)) begin
      pay_len = '0;
    end else if (udp_len - 16'(UDP_HDR) > 16'(LEN_MAX)) begin
      pay_len = LEN_MAX;
    end else begin
      pay_len = len_t'(udp_len - 16'(UDP_HDR));
    end
    walk_offset = walk_offset_q;
    for (int k = 0; k < int'(BEAT_BYTES); k++) begin
      walk_keep[k] = len_here && keep_cut[k] && ((walk_offset + len_t'(k)) < pay_len);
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
      .on        (len_here),
      .pay_len   (pay_len),
      .offset    (walk_offset),
      .beat_bytes(nbytes),
      .keep      (keep_here),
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

  always_comb begin
    found = '0;
    found.pcs = act && beat.err;
    found.giant = giant_cut;
    found.runt = frame_end && (count_after < len_t'(MIN_FRAME));
    found.length = ipv4 && (length_early || length_end);
    found.ip_header = ipv4 && (fmt_bad || total_bad || csum_bad);
    found.udp_length = udp_bad;
    fresh = found & ~seen_base;
  end

  // frame and header state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      discard_q <= 1'b0;
      fid_q <= '0;
      fid_next_q <= '0;
      count_q <= '0;
      max_frame_q <= '0;
      room_q <= '0;
      seen_q <= '0;
      cap_q <= '0;
      in_next_q <= '0;
      past_next_q <= '0;
      lane_q <= '0;
      udp_q <= '0;
      csum_q <= '0;
      hdr_from_q <= '0;
      hdr_to_q <= '0;
      group_q <= 1'b0;
      tags_q <= '0;
      ihl_q <= '0;
      ver_seen_q <= 1'b0;
      udp_base_q <= '0;
      walk_offset_q <= '0;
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
      end else if (beat.valid && beat.eof) begin
        discard_q <= 1'b0;
      end

      if (act) begin
        count_q <= count_after;
        max_frame_q <= frame_max;
        room_q <= room;
        seen_q <= seen_base | found;
        cap_q <= view;
        in_next_q <= in_next;
        past_next_q <= past_next;
        lane_q <= lane_next;
        udp_q <= udp;
        csum_q <= csum_sum;
        hdr_from_q <= hdr_from;
        hdr_to_q <= hdr_to;
        group_q <= group_hit;
        tags_q <= tags;
        ihl_q <= ihl;
        ver_seen_q <= ver_seen || ver_here;
        udp_base_q <= l2_len + len_t'({(ihl < IHL_MIN) ? IHL_MIN : ihl, 2'b00});
        walk_offset_q <= count_after - l2_len - len_t'({(ihl < IHL_MIN) ? IHL_MIN : ihl, 2'b00})
                       - len_t'(UDP_HDR);
        pred_known_q <= pred_known || total_here;
        expected_q <= expected;
        allowed_max_q <= pad_allowed ? padded_max : expected;
        pad_allowed_q <= pad_allowed;
      end
    end
  end

  // outputs
  logic [PRED_W-1:0] remain_full;

  always_comb begin
    remain_full = (expected_q > PRED_W'(count_after)) ? (expected_q - PRED_W'(count_after)) : '0;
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
      pbeat.beat.sof <= sof;
      pbeat.beat.sof_idx <= beat.sof_idx;
      pbeat.beat.eof <= frame_end;
      pbeat.beat.err <= act && (beat.err || giant_cut);
      pbeat.beat.stamp <= beat.stamp;
      pbeat.fid <= fid_now;

      parse_evt.alloc <= sof;
      parse_evt.alloc_id <= fid_next_q;
      parse_evt.bad <= act && (fresh != '0);
      parse_evt.bad_id <= fid_now;
      parse_evt.bad_cause <= act ? fresh : '0;
      parse_evt.done <= frame_end;
      parse_evt.done_id <= fid_now;
      parse_evt.done_cause <= frame_end ? (seen_base | found) : '0;

      if (act) begin
        live.open  <= !frame_end;
        live.fid   <= fid_now;
        live.known <= !frame_end && ipv4 && pred_known;
        if (frame_end || !(ipv4 && pred_known)) begin
          live.remain <= '0;
        end else if (remain_full > PRED_W'(LEN_MAX)) begin
          live.remain <= LEN_MAX;
        end else begin
          live.remain <= remain_full[LEN_W-1:0];
        end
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
      events[CNT_FEED_FRAMES] <= group_hit && !(!sof && group_q);
    end
  end

  // checks
  property p_sof_closed;
    @(posedge clk) disable iff (!rst_n) (beat.valid && beat.sof) |-> !open_q;
  endproperty
  a_sof_closed :
  assert property (p_sof_closed)
  else $error("start of frame while a frame is open");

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
    @(posedge clk) disable iff (!rst_n) open_q |-> (room_q == max_frame_q - count_q);
  endproperty
  a_frame_room :
  assert property (p_frame_room)
  else $error("bytes left before the maximum out of step with the count");

  property p_count_limit;
    @(posedge clk) disable iff (!rst_n) open_q |-> (count_q <= max_frame_q);
  endproperty
  a_count_limit :
  assert property (p_count_limit)
  else $error("frame kept past the maximum length");

endmodule
