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

  // beat placement
  logic act;
  logic sof;
  logic [BEAT_BYTES-1:0] keep_in;
  logic [BEAT_BYTES-1:0] keep_cut;
  len_t base;
  len_t count_before;
  logic [IDX_W:0] nbytes;
  logic [LEN_W:0] count_raw;
  len_t count_after;
  logic giant_cut;
  logic frame_end;
  logic [FID_W-1:0] fid_now;
  af_cause_t seen_base;
  logic ver_seen;

  always_comb begin
    sof = beat.valid && beat.sof;
    act = sof || (beat.valid && open_q && !discard_q);
    keep_in = act ? beat.keep : '0;
    base = sof ? (len_t'(0) - len_t'(beat.sof_idx)) : count_q;
    count_before = sof ? '0 : count_q;
    fid_now = sof ? fid_next_q : fid_q;
    seen_base = sof ? '0 : seen_q;
    ver_seen = !sof && ver_seen_q;

    nbytes = '0;
    for (int k = 0; k < int'(BEAT_BYTES); k++) begin
      nbytes = nbytes + (IDX_W + 1)'(keep_in[k]);
    end
    count_raw   = {1'b0, count_before} + (LEN_W + 1)'(nbytes);
    giant_cut   = act && (count_raw > {1'b0, cfg.max_frame});
    count_after = giant_cut ? cfg.max_frame : count_raw[LEN_W-1:0];

    for (int k = 0; k < int'(BEAT_BYTES); k++) begin
      keep_cut[k] = keep_in[k] && ((base + len_t'(k)) < cfg.max_frame);
    end

    frame_end = act && (beat.eof || giant_cut);
  end

  // fixed header bytes
  logic [CAP_LAST:CAP_FIRST][7:0] view;
  logic [CAP_LAST:CAP_FIRST] got;

  always_comb begin
    for (int position = int'(CAP_FIRST); position <= int'(CAP_LAST); position++) begin
      len_t rel;
      logic hit;
      rel = len_t'(position) - base;
      hit = byte_here(rel, keep_cut);
      view[position] = hit ? byte_at(IDX_W'(rel), beat.data) : cap_q[position];
      got[position] = hit || (count_before > len_t'(position));
    end
  end

  // Ethernet and VLAN tags
  logic tag1;
  logic tag2;
  logic type_known;
  logic [15:0] ether_type;
  logic [1:0] tags;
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
    l2_len = l2_bytes(tags);
    ipv4   = act && type_known && (ether_type == ETH_IPV4);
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

  logic [7:0] ip_first;
  logic [5:0] ip_flags;
  logic ver_here;
  logic total_here;
  logic proto_here;
  logic [3:0] ip_version;
  logic [3:0] ihl;
  logic [3:0] ihl_late;
  logic [15:0] total_len;
  logic fragment;
  logic [7:0] protocol;
  logic [31:0] dst_addr;
  len_t ip_hdr_len;
  logic ip_complete;
  logic fmt_bad;
  logic total_bad;

  always_comb begin
    ip_first = ip_byte(tags, view, 0);
    ip_flags = 6'(ip_byte(tags, view, 6));
    ver_here = ipv4 && ip_got(tags, got, 0);
    total_here = ipv4 && ip_got(tags, got, 3);
    proto_here = ipv4 && ip_got(tags, got, 9);

    ip_version = ip_first[7:4];
    ihl = ip_first[3:0];
    total_len = {ip_byte(tags, view, 2), ip_byte(tags, view, 3)};
    fragment = ip_flags[5] || ({ip_flags[4:0], ip_byte(tags, view, 7)} != '0);
    protocol = ip_byte(tags, view, 9);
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
    fmt_bad = ver_here && ((ip_version != 4'd4) || (ihl < IHL_MIN));
    total_bad = total_here && (ihl >= IHL_MIN) && (total_len < {10'd0, ihl, 2'b00});
  end

  // IPv4 header checksum: the words of each beat are summed under a mask for each possible L2
  // length, and the carries are folded only at the check
  logic [CSUM_W-1:0] csum_sum;
  logic csum_bad;

  always_comb begin
    logic [3:0][BEAT_BYTES-1:0] in_hdr;
    logic [11:0] high_sum;
    logic [11:0] low_sum;
    for (int unsigned t = 0; t < 4; t++) begin
      for (int k = 0; k < int'(BEAT_BYTES); k++) begin
        in_hdr[t][k] = (base + len_t'(k) - l2_bytes(2'(t))) < ip_hdr_len;
      end
    end
    high_sum = '0;
    low_sum  = '0;
    for (int k = 0; k < int'(BEAT_BYTES); k++) begin
      if (keep_cut[k] && in_hdr[tags][k]) begin
        if (base[0] != (k % 2 == 1)) begin
          low_sum = low_sum + 12'(beat.data[k]);
        end else begin
          high_sum = high_sum + 12'(beat.data[k]);
        end
      end
    end
    csum_sum = (sof ? '0 : csum_q) + {1'b0, high_sum, 8'd0} + CSUM_W'(low_sum);
    // a sum below 2^21 folds to 0xFFFF exactly when its low 16 bits plus its top 5 bits make 0xFFFF
    csum_bad = ip_complete && (ihl_q >= IHL_MIN)
             && !((csum_sum[15:5] == '1) && (csum_sum[4:0] == ~csum_sum[20:16]));
  end

  // length prediction, registered for the beats after the total length
  logic [PRED_W-1:0] predicted;
  logic [PRED_W-1:0] expected;
  logic [PRED_W-1:0] padded_max;
  logic pad_allowed;
  logic pred_known;
  logic length_early;
  logic length_end;

  always_comb begin
    predicted = PRED_W'(l2_len) + PRED_W'(total_len) + PRED_W'(FCS_BYTES);
    expected = (predicted < PRED_W'(MIN_FRAME)) ? PRED_W'(MIN_FRAME) : predicted;
    padded_max = PRED_W'(MIN_FRAME) + PRED_W'(TAG_BYTES) * PRED_W'(tags);
    pad_allowed = (tags != 2'd0) && (predicted < padded_max);
    pred_known = !sof && pred_known_q;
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
    udp_on = proto_here && ver_seen && (ip_version == 4'd4) && (ihl >= IHL_MIN) && !fragment
           && (protocol == PROTO_UDP);
    for (int c = 0; c < 4; c++) begin
      len_t rel;
      rel = udp_base_q + len_t'(c + 2) - base;
      udp[c] = byte_here(rel, keep_cut) ? byte_at(IDX_W'(rel), beat.data) : udp_q[c];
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
    group_hit = port_here && (group_now || (!sof && group_q));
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
  logic [WALK_SLOTS-1:0][7:0] msg_type;
  logic msg_short;
  logic msg_trunc;

  af_feed_walk #(
      .STEPS(WALK_STEPS)
  ) u_walk (
      .clk      (clk),
      .rst_n    (rst_n),
      .act      (act),
      .sof      (sof),
      .on       (len_here),
      .pay_len  (pay_len),
      .offset   (walk_offset),
      .keep     (keep_cut),
      .data     (beat.data),
      .msg_valid(msg_valid),
      .msg_start(msg_start),
      .msg_len  (msg_len),
      .msg_type (msg_type),
      .msg_short(msg_short),
      .msg_trunc(msg_trunc)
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
      seen_q <= '0;
      cap_q <= '0;
      udp_q <= '0;
      csum_q <= '0;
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
        seen_q <= seen_base | found;
        cap_q <= view;
        udp_q <= udp;
        csum_q <= csum_sum;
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
      walk.msg_type <= msg_type;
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

  property p_count_limit;
    @(posedge clk) disable iff (!rst_n) open_q |-> (count_q <= cfg.max_frame);
  endproperty
  a_count_limit :
  assert property (p_count_limit)
  else $error("frame kept past the maximum length");

endmodule
