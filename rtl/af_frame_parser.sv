// Frame parser: frame IDs, header checks, length prediction and the feed message walk
//
// Every beat is placed in its frame by byte offset, and the header fields are read at any
// alignment from the beat or from registers that hold the frame's bytes 12 to 41. Each check
// sends its cause to the verdict in the beat that decides it, and the UDP datagram of a matching
// group goes to the walk. A beat with close ends the open frame with no bytes and opens the next
// one, so the old frame's state is masked in that beat and its final causes come from registers.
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
  localparam int unsigned CAP_FIRST = 12;
  localparam int unsigned CAP_LAST = 41;
  localparam int unsigned PRED_W = 18;
  localparam int unsigned LOW_W = 6;
  localparam int unsigned MIN_FRAME = 64;
  localparam int unsigned ETH_TYPE = 12;
  localparam int unsigned ETH_HDR = 14;
  localparam int unsigned TAG_BYTES = 4;
  localparam int unsigned MAX_TAGS = 2;
  localparam int unsigned FCS_BYTES = 4;
  localparam logic [15:0] ETH_IPV4 = 16'h0800;
  localparam logic [15:0] ETH_VLAN = 16'h8100;
  localparam logic [15:0] ETH_QINQ = 16'h88A8;
  localparam logic [7:0] PROTO_UDP = 8'd17;
  localparam logic [3:0] IP_VERSION = 4'd4;
  localparam logic [3:0] IHL_MIN = 4'd5;
  localparam logic [LEN_W-1:0] LEN_MAX = '1;

  typedef logic [LEN_W-1:0] len_t;
  typedef logic signed [LEN_W+1:0] hdr_pos_t;
  typedef logic signed [PRED_W:0] gap_t;
  typedef logic signed [LOW_W+1:0] low_t;

  function automatic logic is_tag(input logic [15:0] value);
    return (value == ETH_VLAN) || (value == ETH_QINQ);
  endfunction

  function automatic len_t l2_bytes(input logic [1:0] tag_count);
    return len_t'(ETH_HDR) + len_t'(TAG_BYTES) * len_t'(tag_count);
  endfunction

  function automatic logic [BEAT_BYTES-1:0] lanes_below(input len_t bound);
    for (int k = 0; k < int'(BEAT_BYTES); k++) begin
      lanes_below[k] = len_t'(unsigned'(k)) < bound;
    end
  endfunction

  // A gap less a beat's bytes, with only the low bits subtracted beside a copy of the high bits
  // one down. In the beat after the prediction becomes known the gap is formed from the bound
  // itself, because the count is then still under 64 and fits the low bits.
  function automatic gap_t gap_less(input logic from_bound, input gap_t gap,
                                    input logic [PRED_W-1:0] bound,
                                    input logic [LOW_W-1:0] count_low, input logic [IDX_W:0] bytes);
    low_t low;
    logic [PRED_W-LOW_W:0] high;
    if (from_bound) begin
      high = {1'b0, bound[PRED_W-1:LOW_W]};
      low  = low_t'(bound[LOW_W-1:0]) - low_t'(count_low) - low_t'(bytes);
    end else begin
      high = unsigned'(gap[PRED_W:LOW_W]);
      low  = low_t'(gap[LOW_W-1:0]) - low_t'(bytes);
    end
    return signed'({(low < 0) ? high - 1'b1 : high, low[LOW_W-1:0]});
  endfunction

  // frame state
  logic open_q;
  logic discard_q;
  logic ipv4_q;
  logic [FID_W-1:0] fid_q;
  logic [FID_W-1:0] fid_next_q;
  len_t count_q;
  af_cause_t seen_q;
  logic [1:0] tags_q;
  logic [3:0] ihl_q;
  logic ver_seen_q;
  logic pred_known_q;
  logic pred_new_q;
  logic [PRED_W-1:0] expected_q;
  logic [PRED_W-1:0] allowed_max_q;
  logic pad_allowed_q;
  gap_t expected_gap_q;
  gap_t allowed_gap_q;

  // maximum length and room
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
  // Everything they feed is registered or reported only on an act beat.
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

    // byte count of the kept run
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

    // A start of frame beat finds the mask of lanes below the maximum all set, so it is never
    // cut, and the walk ignores that beat, so its lanes leave out the close term. The count is not
    // held at the maximum on a cut, because the frame end then clears all that it feeds.
    for (int k = 0; k < int'(BEAT_BYTES); k++) begin
      keep_here[k] = beat.keep[k] && (room_lanes_q[k] || close_raw);
    end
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
  logic [MAX_TAGS:0][15:0] type_at;
  logic [MAX_TAGS:0] type_got;
  logic tag1;
  logic tag2;
  logic type_known;
  logic [15:0] ether_type;
  logic [1:0] tags;
  logic [MAX_TAGS:0] tag_hot;
  logic ipv4;

  always_comb begin
    for (int t = 0; t <= int'(MAX_TAGS); t++) begin
      type_at[t] = {
        view[int'(ETH_TYPE)+int'(TAG_BYTES)*t], view[int'(ETH_TYPE)+int'(TAG_BYTES)*t+1]
      };
      type_got[t] = got[int'(ETH_TYPE)+int'(TAG_BYTES)*t+1];
    end
    tag1 = type_got[0] && is_tag(type_at[0]);
    tag2 = tag1 && type_got[1] && is_tag(type_at[1]);
    if (tag2) begin
      type_known = type_got[2];
      ether_type = type_at[2];
      tags = 2'd2;
    end else if (tag1) begin
      type_known = type_got[1];
      ether_type = type_at[1];
      tags = 2'd1;
    end else begin
      type_known = type_got[0];
      ether_type = type_at[0];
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

  // Each check is made for every tag count beside the tag compare, which then picks one.
  always_comb begin
    for (int unsigned t = 0; t <= MAX_TAGS; t++) begin
      logic [ 7:0] first_at;
      logic [ 5:0] flags_at;
      logic [15:0] total_at;
      first_at = ip_byte(2'(t), view, 0);
      flags_at = 6'(ip_byte(2'(t), view, 6));
      total_at = {ip_byte(2'(t), view, 2), ip_byte(2'(t), view, 3)};
      fmt_bad_at[t] = ip_got(2'(t), got, 0) &&
          ((first_at[7:4] != IP_VERSION) || (first_at[3:0] < IHL_MIN));
      total_bad_at[t] = ip_got(2'(t), got, 3) && (first_at[3:0] >= IHL_MIN) &&
          (total_at < {10'd0, first_at[3:0], 2'b00});
      udp_ok_at[t] = ip_got(2'(t), got, 9) && (first_at[7:4] == IP_VERSION) &&
          (first_at[3:0] >= IHL_MIN) && !flags_at[5] && (
          {flags_at[4:0], ip_byte(2'(t), view, 7)} == '0) && (ip_byte(2'(t), view, 9) == PROTO_UDP);
    end
  end

  // IP payload length for each tag count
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
    // header end of the tags settled in an earlier beat, with the unused count clamped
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

  assign csum_bad = ip_complete && (ihl_q >= IHL_MIN) && !csum_folds;

  // length prediction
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
    expected_gap = gap_less(pred_new_q, expected_gap_q, expected_q, count_q[LOW_W-1:0], '0);
    allowed_gap = gap_less(pred_new_q, allowed_gap_q, allowed_max_q, count_q[LOW_W-1:0], '0);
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

  // UDP header, group match and message walk
  logic udp_ok;
  logic ip_bad;
  logic udp_bad;
  logic feed_new;

  always_comb begin
    udp_ok = (udp_ok_at & tag_hot) != '0;
    ip_bad = seen_base.ip_header || fmt_bad || total_bad || csum_bad;
  end

  af_udp_walk #(
      .cfg_t     (cfg_t),
      .walk_t    (walk_t),
      .hdr_pos_t (hdr_pos_t),
      .MAX_TAGS  (MAX_TAGS),
      .WALK_STEPS(WALK_STEPS)
  ) u_udp (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .data      (beat.data),
      .stamp     (beat.stamp),
      .act       (act),
      .sof       (sof),
      .close     (close_raw),
      .frame_end (frame_end),
      .fid       (fid_now),
      .nbytes    (nbytes),
      .keep_open (keep_open),
      .keep_cut  (keep_cut),
      .ipv4      (ipv4),
      .ipv4_q    (ipv4_q),
      .ver_seen  (ver_seen),
      .ver_seen_q(ver_seen_q),
      .udp_ok    (udp_ok),
      .ip_bad    (ip_bad),
      .ip_payload(ip_payload_next),
      .dst_addr  (dst_addr),
      .tags      (tags),
      .tag_hot   (tag_hot),
      .hdr_to    (hdr_to),
      .end_rel   (end_rel),
      .walk      (walk),
      .udp_bad   (udp_bad),
      .feed_new  (feed_new)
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

  // remainder of the live count
  gap_t remain_gap[BEAT_BYTES+1];
  len_t remain_at[BEAT_BYTES+1];
  len_t remain;
  gap_t expected_gap_left;
  gap_t allowed_gap_left;

  // The gaps to the expected and the largest allowed length are registers that each beat moves
  // back by its bytes, so no subtract of the count lies ahead of the compares. The remainder is
  // formed for every byte count, and the count only picks one, to keep the compares off the keep.
  always_comb begin
    for (int unsigned k = 0; k <= BEAT_BYTES; k++) begin
      remain_gap[k] =
          gap_less(pred_new_q, expected_gap_q, expected_q, count_q[LOW_W-1:0], (IDX_W + 1)'(k));
      if (remain_gap[k] <= 0) begin
        remain_at[k] = '0;
      end else if (remain_gap[k] > gap_t'(LEN_MAX)) begin
        remain_at[k] = LEN_MAX;
      end else begin
        remain_at[k] = len_t'(unsigned'(remain_gap[k]));
      end
    end
    remain = '0;
    expected_gap_left = '0;
    for (int unsigned k = 0; k <= BEAT_BYTES; k++) begin
      remain = remain | ((nbytes == (IDX_W + 1)'(k)) ? remain_at[k] : '0);
      expected_gap_left = expected_gap_left
          | ((nbytes == (IDX_W + 1)'(k)) ? remain_gap[k] : gap_t'(0));
    end
    allowed_gap_left =
        gap_less(pred_new_q, allowed_gap_q, allowed_max_q, count_q[LOW_W-1:0], nbytes);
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
      tags_q <= '0;
      ihl_q <= '0;
      ver_seen_q <= 1'b0;
      pred_known_q <= 1'b0;
      pred_new_q <= 1'b0;
      expected_q <= '0;
      allowed_max_q <= '0;
      pad_allowed_q <= 1'b0;
      expected_gap_q <= '0;
      allowed_gap_q <= '0;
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
        tags_q <= tags;
        ihl_q <= ihl;
        ver_seen_q <= ver_seen || ver_here;
        pred_known_q <= pred_known || total_here;
        pred_new_q <= !pred_known && total_here;
        expected_q <= expected;
        allowed_max_q <= allowed_max;
        pad_allowed_q <= pad_allowed;
        expected_gap_q <= expected_gap_left;
        allowed_gap_q <= allowed_gap_left;

        // cleared for the next frame
        if (frame_end) begin
          ipv4_q <= 1'b0;
          count_q <= '0;
          room_q <= LEN_MAX;
          room_lanes_q <= '1;
          seen_q <= '0;
          ver_seen_q <= 1'b0;
          pred_known_q <= 1'b0;
          pred_new_q <= 1'b0;
        end
      end
    end
  end

  // outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pbeat <= '0;
      parse_evt <= '0;
      live <= '0;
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

      events <= '0;
      events[CNT_RX_FRAMES] <= sof;
      events[CNT_FEED_FRAMES] <= feed_new;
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

  // a cause in a beat that opens no frame goes to the frame that was open before it
  property p_bad_of_open;
    @(posedge clk) disable iff (!rst_n) (parse_evt.bad && !parse_evt.alloc) |-> $past(
        live.open
    ) && (parse_evt.bad_id == $past(
        live.fid
    ));
  endproperty
  a_bad_of_open :
  assert property (p_bad_of_open)
  else $error("cause reported for a frame that is not open");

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

  // the total length ends by byte 25, so the count is under 64 in the beat after it
  property p_pred_new;
    @(posedge clk) disable iff (!rst_n) pred_new_q |-> pred_known_q && (count_q < len_t'(2 ** LOW_W));
  endproperty
  a_pred_new :
  assert property (p_pred_new)
  else $error("count past the low bits of the gaps in the beat after the prediction");

  // the gaps agree with the whole subtract while the prediction is known
  property p_gap_known;
    @(posedge clk) disable iff (!rst_n)
      pred_known_q |-> (expected_gap == gap_t'(expected_q) - gap_t'(count_q))
                       && (allowed_gap == gap_t'(allowed_max_q) - gap_t'(count_q))
                       && (pred_new_q || ((expected_gap_q == expected_gap)
                                          && (allowed_gap_q == allowed_gap)));
  endproperty
  a_gap_known :
  assert property (p_gap_known)
  else $error("gaps out of step with the prediction and the count");

endmodule
