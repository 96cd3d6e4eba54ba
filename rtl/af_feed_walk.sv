// Feed message walk: follows the length prefixes of a UDP payload from payload offset 8
//
// Each step reads one length prefix in the beat and moves the next start on by it, and a message
// whose type byte is in the beat is given out with its start and length. Each length is worked
// out for every lane at once and picked by the registered lane, so the beat's data meets only
// adds, compares and picks. The positions move on every readable length, while the checks against
// the payload end and the message minimum only stop the walk. Positions are registered relative
// to the beat they were found in, beside its byte count, which the next beat subtracts from
// registers.
module af_feed_walk
  import af_pkg::*;
#(
    // length prefixes read per beat: 1 for 8-byte beats, 2 for 16-byte beats
    parameter int unsigned STEPS = 2
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          act,
    input  logic                                          sof,
    input  logic                                          on,
    input  logic                                          on_early,
    input  logic [           LEN_W-1:0]                   pay_len,
    input  logic [             LEN_W:0]                   first_room,
    input  logic [                 7:0]                   udp_len_hi,
    input  logic [           LEN_W-1:0]                   offset,
    input  logic [           LEN_W-1:0]                   head_rel,
    input  logic [           LEN_W-1:0]                   head_next,
    input  logic [      BEAT_BYTES-1:0]                   head_hot,
    input  logic [      BEAT_BYTES-1:0]                   head_lane,
    input  logic [$clog2(BEAT_BYTES):0]                   beat_bytes,
    input  logic [      BEAT_BYTES-1:0]                   keep,
    input  logic [      BEAT_BYTES-1:0][             7:0] data,
    input  logic [    NUM_MSG_TMPL-1:0]                   tmpl_en,
    input  logic [    NUM_MSG_TMPL-1:0][             7:0] tmpl_type,
    output logic [    BEAT_BYTES/8-1:0]                   msg_valid,
    output logic [    BEAT_BYTES/8-1:0][       LEN_W-1:0] msg_start,
    output logic [    BEAT_BYTES/8-1:0][       LEN_W-1:0] msg_len,
    output logic [    BEAT_BYTES/8-1:0][NUM_MSG_TMPL-1:0] msg_pick,
    output logic                                          msg_short,
    output logic                                          msg_trunc
);

  localparam int unsigned IDX_W = $clog2(BEAT_BYTES);
  localparam int unsigned MSG_SLOTS = BEAT_BYTES / 8;
  localparam int unsigned FEED_HDR = 8;
  localparam int unsigned MSG_MIN = 8;
  localparam int unsigned UDP_HDR = 8;
  localparam int unsigned UDP_LEN_LOW = 5;
  localparam int unsigned HEAD_GAP = UDP_HDR + FEED_HDR - UDP_LEN_LOW;
  localparam int unsigned HEAD_ROOM_MAX = (1 << LEN_W) - 1 - FEED_HDR;
  localparam int unsigned ROOM_W = LEN_W + 1;
  localparam logic [BEAT_BYTES-1:0] LANE_0 = 1;

  typedef logic [LEN_W-1:0] len_t;
  typedef logic [ROOM_W-1:0] room_t;
  typedef logic [ROOM_W:0] end_t;

  function automatic logic byte_here(input len_t rel, input logic [BEAT_BYTES-1:0] keep_bits);
    return (rel < len_t'(BEAT_BYTES)) && keep_bits[rel[IDX_W-1:0]];
  endfunction

  // the length runs past the payload end, with a negative room when the start is already past it
  function automatic logic runs_over(input logic [15:0] length, input room_t room);
    return room[ROOM_W-1] || (length > 16'(room[LEN_W-1:0]));
  endfunction

  // The payload end moves by small steps only, so the low bits are added alone and the high
  // bits are taken from copies one up and one down, which come early from the register.
  localparam int unsigned LOW_W = IDX_W + 1;

  typedef logic [ROOM_W-LOW_W:0] high_t;

  function automatic end_t end_step(input end_t value, input high_t high_up, input high_t high_down,
                                    input logic signed [LOW_W+1:0] delta);
    logic signed [LOW_W+1:0] low;
    low = $signed({2'b00, value[LOW_W-1:0]}) + delta;
    if (low < 0) begin
      return {high_down, low[LOW_W-1:0]};
    end else if (low >= (LOW_W + 2)'(1 << LOW_W)) begin
      return {high_up, low[LOW_W-1:0]};
    end
    return {value[ROOM_W:LOW_W], low[LOW_W-1:0]};
  endfunction

  // lane of the length high byte for a next start at rel
  function automatic logic [BEAT_BYTES-1:0] hot_of(input len_t rel);
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      hot_of[j] = (rel + len_t'(1)) == len_t'(j);
    end
  endfunction

  function automatic logic [BEAT_BYTES-1:0] hot_at(input len_t rel);
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      hot_at[j] = rel == len_t'(j);
    end
  endfunction

  // Lane of the byte ahead of rel once the beat has moved on by bytes. The count is only
  // compared, never subtracted, so the lanes come from the registers in one step.
  function automatic logic [BEAT_BYTES-1:0] hot_after(input len_t rel, input logic [IDX_W:0] bytes,
                                                      input len_t ahead);
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      hot_after[j] = (rel + ahead - len_t'(j)) == len_t'(bytes);
    end
  endfunction

  // A beat moves a position back by BEAT_BYTES at most, so only the low bits wait on the beat's
  // byte count and the high bits are taken from a copy one down.
  function automatic len_t beat_back(input len_t position, input logic [IDX_W:0] bytes);
    logic [LOW_W:0] low;
    logic [LEN_W-LOW_W-1:0] high;
    low  = {1'b0, position[LOW_W-1:0]} - {1'b0, bytes};
    high = position[LEN_W-1:LOW_W];
    return {low[LOW_W] ? high - 1'b1 : high, low[LOW_W-1:0]};
  endfunction

  function automatic logic [BEAT_BYTES-1:0] lanes_from(input len_t rel);
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      lanes_from[j] = len_t'(j) >= rel;
    end
  endfunction

  function automatic logic [IDX_W-1:0] lane_of(input logic [BEAT_BYTES-1:0] lanes);
    lane_of = '0;
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      lane_of = lane_of | (lanes[j] ? IDX_W'(unsigned'(j)) : '0);
    end
  endfunction

  // the lowest enabled template of this type, matched on the type byte before the walk decides
  function automatic logic [NUM_MSG_TMPL-1:0] pick_of(input logic [7:0] type_byte);
    logic taken;
    logic hit;
    taken = 1'b0;
    for (int m = 0; m < int'(NUM_MSG_TMPL); m++) begin
      hit = tmpl_en[m] && (tmpl_type[m] == type_byte);
      pick_of[m] = hit && !taken;
      taken = taken || hit;
    end
  endfunction

  logic started_q;
  logic active_q;
  len_t base_q;
  len_t rel_q;
  logic [IDX_W:0] bytes_q;
  logic have_lo_q;
  logic [7:0] lo_q;
  logic ptype_q;
  len_t pstart_q;
  len_t plen_q;
  len_t pay_len_q;
  end_t end_q;
  logic at_end_q;
  logic at_last_q;

  logic first;
  logic run_start;
  len_t bound;
  len_t start_next;
  len_t start_rel;
  logic [BEAT_BYTES-1:0] start_lane;
  logic start_end;
  logic start_last;
  logic active_d;
  logic have_lo_d;
  logic [7:0] lo_d;
  logic ptype_d;
  len_t pstart_d;
  len_t plen_d;
  len_t rel_d;
  end_t end_d;
  logic at_end_d;
  logic at_last_d;
  logic overflow;
  logic [BEAT_BYTES-1:0][15:0] head_udp;
  logic [BEAT_BYTES-1:0] head_end;
  logic [BEAT_BYTES-1:0] head_last;
  logic [BEAT_BYTES-1:0] head_over;
  logic [BEAT_BYTES-1:0] head_fit_end;
  logic [BEAT_BYTES-1:0] head_fit_last;
  high_t end_up;
  high_t end_down;
  logic [BEAT_BYTES-1:0] udp_lane;
  logic [BEAT_BYTES-1:0][15:0] udp_at;
  logic [15:0] head_len;
  logic head_empty;
  logic head_one;
  end_t head_base;
  end_t head_end_here;
  high_t head_end_down;
  logic signed [LOW_W+1:0] head_end_low;
  end_t head_end_next;
  end_t [BEAT_BYTES:0] lane_room;
  logic lo_taken;
  logic [7:0] lo_seen;
  logic [7:0] last_byte;

  // With 8-byte beats the first length prefix is always at least one beat after the UDP length,
  // so a single-step walk does nothing in its first beat and then works from its own registers
  // alone. A two-step walk starts its first beat on the registered form of the walk flag, which
  // leaves out only the keep of the UDP length byte. When that byte is not kept, no lane of the
  // walk is either (p_early_start). Until the walk starts, its steps take payload offset 8 and
  // its lane from the header registers.
  always_comb begin
    first = !started_q;
    if (STEPS == 1) begin
      run_start = act && !sof && started_q && active_q;
      bound = pay_len_q;
    end else begin
      run_start = act && !sof && (first ? on_early : active_q);
      bound = first ? pay_len : pay_len_q;
    end
    start_next = base_q + rel_q;
    if (first) begin
      start_rel  = head_rel;
      start_lane = hot_at(head_rel);
      start_end  = (start_lane & head_end) != '0;
      start_last = (start_lane & head_last) != '0;
    end else begin
      start_rel  = beat_back(rel_q, bytes_q);
      start_lane = hot_after(rel_q, bytes_q, 0);
      start_end  = at_end_q;
      start_last = at_last_q;
    end
  end

  // The first step is worked out for every lane that can hold its length's high byte, and the
  // registered position picks one lane. The adds and compares then start from the beat data
  // rather than from a byte mux, and the position only drives the pick.
  logic [BEAT_BYTES-1:0] first_hot;
  logic [BEAT_BYTES-1:0][15:0] cand_len;
  logic [BEAT_BYTES-1:0] cand_short;
  logic [BEAT_BYTES-1:0] cand_over;
  logic [BEAT_BYTES-1:0] cand_end;
  logic [BEAT_BYTES-1:0] cand_last;
  len_t [BEAT_BYTES-1:0] lane_pos;
  len_t [BEAT_BYTES-1:0] cand_next;
  len_t [BEAT_BYTES-1:0] cand_pos;
  logic [BEAT_BYTES-1:0][BEAT_BYTES-1:0] cand_lo_hot;
  logic [BEAT_BYTES-1:0][BEAT_BYTES-1:0] cand_hi_hot;
  logic [BEAT_BYTES-1:0][BEAT_BYTES-1:0] cand_type_hot;
  logic [BEAT_BYTES-1:0][NUM_MSG_TMPL-1:0] lane_pick;
  logic [BEAT_BYTES-1:0] after_lo_kept;
  logic [BEAT_BYTES-1:0] after_hi_kept;
  logic [BEAT_BYTES-1:0] after_type_kept;
  logic [BEAT_BYTES-1:0][7:0] after_lo;
  logic [BEAT_BYTES-1:0][NUM_MSG_TMPL-1:0] after_pick;
  logic [BEAT_BYTES-1:0] second_short;
  logic [BEAT_BYTES-1:0] second_over;
  logic [BEAT_BYTES-1:0] second_end;
  logic [BEAT_BYTES-1:0] second_last;
  logic [BEAT_BYTES-1:0] second_lo_kept;
  logic [15:0] first_len;
  logic first_short;
  logic first_over;
  logic first_end;
  logic first_last;
  len_t first_next;
  len_t first_rel;

  always_comb begin
    // Once started, the walk keeps the payload end as a position in the beat, so each lane's next
    // start is compared with a register. The first beat of a two-step walk takes the checks of
    // the UDP length instead. Lane 0 takes a low byte held from the previous beat. The first
    // beat decodes its lane from the registered position of payload offset 8 rather than taking
    // the parser's registered lane, whose add waits on the parser's byte count.
    first_hot = first ? hot_at(head_rel + len_t'(1)) : hot_after(rel_q, bytes_q, 1);

    // room for a start at lane j - 1
    end_up = end_q[ROOM_W:LOW_W] + high_t'(1);
    end_down = end_q[ROOM_W:LOW_W] - high_t'(1);
    for (int j = 0; j <= int'(BEAT_BYTES); j++) begin
      lane_room[j] = end_step(end_q, end_up, end_down, (LOW_W + 2)'(1 - j));
    end
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      cand_len[j]   = {data[j], (j == 0) ? lo_q : data[(j+int'(BEAT_BYTES)-1)%int'(BEAT_BYTES)]};
      cand_short[j] = cand_len[j] < 16'(MSG_MIN);
      cand_over[j]  = lane_room[j][ROOM_W] || (cand_len[j] > 16'(lane_room[j][ROOM_W-1:0]));
      cand_end[j]   = !lane_room[j][ROOM_W] && (cand_len[j] == 16'(lane_room[j][ROOM_W-1:0]));
      cand_last[j]  = !lane_room[j+1][ROOM_W] && (cand_len[j] == 16'(lane_room[j+1][ROOM_W-1:0]));
      lane_pos[j]   = offset + len_t'(j) - len_t'(1);
      cand_next[j]  = lane_pos[j] + len_t'(cand_len[j]);
      cand_pos[j]   = len_t'(cand_len[j]) + len_t'(j) - len_t'(1);

      // A length of MSG_MIN or more puts the next start's bytes in lane k when it equals the
      // distance to k, so each lane is a compare with a constant and needs no add. A shorter
      // length stops the walk, so its lanes are never used.
      for (int k = 0; k < int'(BEAT_BYTES); k++) begin
        int distance;
        distance = k - j;
        cand_lo_hot[j][k] = (distance + 1 >= int'(MSG_MIN))
                          && (cand_len[j] == 16'(unsigned'(distance + 1)));
        cand_hi_hot[j][k] = (distance >= int'(MSG_MIN))
                          && (cand_len[j] == 16'(unsigned'(distance)));
        cand_type_hot[j][k] = (distance - 1 >= int'(MSG_MIN))
                            && (cand_len[j] == 16'(unsigned'(distance - 1)));
      end

      lane_pick[j] = pick_of(data[j]);
    end

    last_byte = '0;
    for (int k = 0; k < int'(BEAT_BYTES); k++) begin
      if (keep[k] && ((k == int'(BEAT_BYTES) - 1) || !keep[(k+1)%int'(BEAT_BYTES)])) begin
        last_byte = last_byte | data[k];
      end
    end

    // what the next start after each lane finds in the beat
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      after_lo_kept[j] = (cand_lo_hot[j] & keep) != '0;
      after_hi_kept[j] = (cand_hi_hot[j] & keep) != '0;
      after_type_kept[j] = (cand_type_hot[j] & keep) != '0;
      after_lo[j] = '0;
      after_pick[j] = '0;
      for (int k = 0; k < int'(BEAT_BYTES); k++) begin
        after_lo[j]   = after_lo[j] | (cand_lo_hot[j][k] ? data[k] : '0);
        after_pick[j] = after_pick[j] | (cand_type_hot[j][k] ? lane_pick[k] : '0);
      end
    end

    // The checks of a second length are gathered for each lane of the first, so the steps only
    // pick them by the registered lane. The one-hot lane of the second length then drives only
    // the values that the steps select last.
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      second_short[j] = (cand_hi_hot[j] & cand_short) != '0;
      second_over[j] = (cand_hi_hot[j] & cand_over) != '0;
      second_end[j] = (cand_hi_hot[j] & cand_end) != '0;
      second_last[j] = (cand_hi_hot[j] & cand_last) != '0;
      second_lo_kept[j] = (cand_hi_hot[j] & after_lo_kept) != '0;
    end

    first_len   = '0;
    first_short = 1'b0;
    first_over  = 1'b0;
    first_end   = 1'b0;
    first_last  = 1'b0;
    first_next  = '0;
    first_rel   = '0;
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      first_len   = first_len | (first_hot[j] ? cand_len[j] : '0);
      first_short = first_short | (first_hot[j] && cand_short[j]);
      first_over  = first_over | (first_hot[j] && cand_over[j]);
      first_end   = first_end | (first_hot[j] && cand_end[j]);
      first_last  = first_last | (first_hot[j] && cand_last[j]);
      first_next  = first_next | (first_hot[j] ? cand_next[j] : '0);
      first_rel   = first_rel | (first_hot[j] ? cand_pos[j] : '0);
    end

    if (STEPS > 1 && first) begin
      first_over = (start_lane & head_over) != '0;
      first_end  = (start_lane & head_fit_end) != '0;
      first_last = (start_lane & head_fit_last) != '0;
    end
  end

  // In the first walk beat the UDP length sits a fixed HEAD_GAP lanes below payload offset 8
  // (p_first_steps), so its room checks are made for each lane of offset 8 straight from the
  // beat data, with the high byte taken from the held header when it came a beat earlier. This
  // keeps the header's byte select and the room subtract off the first step. The checks against
  // HEAD_ROOM_MAX cover a UDP length whose payload is clamped to the length range.
  always_comb begin
    for (int u = 0; u < int'(BEAT_BYTES); u++) begin
      udp_at[u] = {(u > 0) ? data[(u+int'(BEAT_BYTES)-1)%int'(BEAT_BYTES)] : udp_len_hi, data[u]};
    end

    // The payload end for the next beat is taken from the UDP length picked at its own lane, a
    // register compare, rather than from the header view, whose select waits on the keep.
    udp_lane = hot_at(head_rel - len_t'(HEAD_GAP));
    head_len = '0;
    for (int u = 0; u < int'(BEAT_BYTES); u++) begin
      head_len = head_len | (udp_lane[u] ? udp_at[u] : '0);
    end
    head_empty = head_len == 16'(UDP_HDR + FEED_HDR);
    head_one   = head_len == 16'(UDP_HDR + FEED_HDR + 1);

    // The end is moved back by the beat's bytes in the low bits alone, with the high bits taken
    // from a copy one down that is added beside it, so the count only meets a short add.
    head_base  = end_t'(head_rel) - end_t'(UDP_HDR + FEED_HDR);
    if (head_len > 16'(UDP_HDR + FEED_HDR + HEAD_ROOM_MAX)) begin
      head_end_here = end_t'(head_rel) + end_t'(HEAD_ROOM_MAX);
      head_end_down = high_t'((end_t'(head_rel) + end_t'(HEAD_ROOM_MAX - (1 << LOW_W))) >> LOW_W);
    end else begin
      head_end_here = head_base + end_t'(head_len);
      head_end_down = high_t'((head_base - end_t'(1 << LOW_W) + end_t'(head_len)) >> LOW_W);
    end
    head_end_low = $signed({2'b00, head_end_here[LOW_W-1:0]}) - signed'((LOW_W + 2)'(beat_bytes));
    head_end_next = {
      (head_end_low < 0) ? head_end_down : head_end_here[ROOM_W:LOW_W], head_end_low[LOW_W-1:0]
    };

    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      logic [15:0] length;
      logic big;
      length = '0;
      big = 1'b0;
      head_udp[j] = '0;
      head_end[j] = 1'b0;
      head_last[j] = 1'b0;
      head_over[j] = 1'b0;
      head_fit_end[j] = 1'b0;
      head_fit_last[j] = 1'b0;
      if (j >= int'(HEAD_GAP)) begin
        head_udp[j]  = udp_at[j-int'(HEAD_GAP)];
        head_end[j]  = head_udp[j] == 16'(UDP_HDR + FEED_HDR);
        head_last[j] = head_udp[j] == 16'(UDP_HDR + FEED_HDR + 1);
      end
      if ((j >= int'(HEAD_GAP)) && (j + 1 < int'(BEAT_BYTES))) begin
        length = cand_len[j+1];
        big = head_udp[j] > 16'(UDP_HDR + FEED_HDR + HEAD_ROOM_MAX);
        head_over[j] = ({1'b0, length} + 17'(UDP_HDR + FEED_HDR) > {1'b0, head_udp[j]})
                     || (length > 16'(HEAD_ROOM_MAX));
        head_fit_end[j] = big ? (length == 16'(HEAD_ROOM_MAX))
                        : ({1'b0, length} + 17'(UDP_HDR + FEED_HDR) == {1'b0, head_udp[j]});
        head_fit_last[j] = big ? (length == 16'(HEAD_ROOM_MAX - 1))
                         : ({1'b0, length} + 17'(UDP_HDR + FEED_HDR + 1) == {1'b0, head_udp[j]});
      end
    end
  end

  function automatic logic [7:0] byte_pick(input logic [BEAT_BYTES-1:0] lanes,
                                           input logic [BEAT_BYTES-1:0][7:0] bytes);
    byte_pick = '0;
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      byte_pick = byte_pick | (lanes[j] ? bytes[j] : '0);
    end
  endfunction

  function automatic logic [NUM_MSG_TMPL-1:0] type_pick(
      input logic [BEAT_BYTES-1:0] lanes, input logic [BEAT_BYTES-1:0][NUM_MSG_TMPL-1:0] picks);
    type_pick = '0;
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      type_pick = type_pick | (lanes[j] ? picks[j] : '0);
    end
  endfunction

  function automatic len_t len_pick(input logic [BEAT_BYTES-1:0] lanes,
                                    input len_t [BEAT_BYTES-1:0] values);
    len_pick = '0;
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      len_pick = len_pick | (lanes[j] ? values[j] : '0);
    end
  endfunction

  function automatic logic [BEAT_BYTES-1:0] lanes_pick(
      input logic [BEAT_BYTES-1:0] lanes, input logic [BEAT_BYTES-1:0][BEAT_BYTES-1:0] hots);
    lanes_pick = '0;
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      lanes_pick = lanes_pick | (lanes[j] ? hots[j] : '0);
    end
  endfunction

  // Positions are kept relative to the beat, so a second length in the same beat needs no add
  // of the first. Within the beat the next start is carried as the one-hot lane of its high byte,
  // and what its low and type bytes find in the beat comes from the lane candidates, so a second
  // length costs picks rather than byte selects by a computed index. The first beat of a
  // two-step walk never reaches a second length (p_first_steps), which keeps the UDP length of
  // that beat off the later steps.
  //
  // The positions, the held low byte and the pending start move on every readable length, even
  // one that stops the walk, so their wide picks wait only on the keep and the length bytes. The
  // checks against the payload end and the message minimum then drive single bits alone: the walk
  // flag, the pending type and the message flags. A stopped walk never reads its positions again,
  // because only a new frame restarts it (p_stopped_walk).
  logic [BEAT_BYTES-1:0] type_hot;
  logic [BEAT_BYTES-1:0] second_hot;
  logic lo_kept_first;
  logic hi_kept_first;
  logic type_kept_first;
  logic lo_kept_second;
  logic hi_kept_second;
  logic type_kept_second;
  logic lo_kept_third;
  logic read_first;
  logic read_second;
  logic move_first;
  logic move_second;
  logic hold_low;
  logic pend_here;
  len_t pend_rel;
  len_t second_len;
  logic second_end_at;
  logic second_last_at;
  logic second_short_at;
  logic second_over_at;
  len_t first_start;
  logic ok_first;
  logic ok_second;
  logic stop;
  logic short_found;
  logic trunc_found;

  // positions and held bytes
  always_comb begin
    first_start = first ? len_t'(FEED_HDR) : start_next;
    type_hot = first ? hot_at(head_rel + len_t'(2)) : hot_after(rel_q, bytes_q, 2);
    lo_kept_first = (start_lane & keep) != '0;
    hi_kept_first = (first_hot & keep) != '0;
    type_kept_first = (type_hot & keep) != '0;
    read_first = (have_lo_q || lo_kept_first) && hi_kept_first;
    move_first = run_start && read_first;

    // a later step follows a whole length, so it never takes a held low byte
    second_hot = lanes_pick(first_hot, cand_hi_hot);
    lo_kept_second = (first_hot & after_lo_kept) != '0;
    hi_kept_second = (first_hot & after_hi_kept) != '0;
    type_kept_second = (first_hot & after_type_kept) != '0;
    lo_kept_third = (first_hot & second_lo_kept) != '0;
    read_second = (STEPS > 1) && !first && lo_kept_second && hi_kept_second;
    move_second = move_first && read_second;

    second_len = '0;
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      second_len = second_len | (second_hot[j] ? len_t'(cand_len[j]) : '0);
    end

    // The next start is registered relative to this beat, beside the beat's byte count and
    // payload offset. The next beat subtracts the count and adds the offset from registers, which
    // keeps the count, whose keep and start lane come late, off this beat's paths. Only a start of frame leaves a gap between
    // beats. Until the walk starts, its steps take payload offset 8 from the header registers,
    // because the tags and the IHL can still move it (p_head_moves).
    if (move_second) begin
      rel_d = len_pick(second_hot, cand_pos);
    end else if (move_first) begin
      rel_d = first_rel;
    end else begin
      rel_d = start_rel;
    end

    // The lane checks of the first beat cover only an offset 8 inside the beat, so the end flags
    // are taken from the UDP length itself when no length moved the start.
    if (move_second) begin
      at_end_d  = (first_hot & second_end) != '0;
      at_last_d = (first_hot & second_last) != '0;
    end else if (move_first) begin
      at_end_d  = first_end;
      at_last_d = first_last;
    end else if (first) begin
      at_end_d  = head_empty;
      at_last_d = head_one;
    end else begin
      at_end_d  = at_end_q;
      at_last_d = at_last_q;
    end

    // a length whose low byte is the last kept byte waits for its high byte
    if (!move_first) begin
      hold_low = run_start && lo_kept_first;
      lo_seen  = byte_pick(start_lane, data);
    end else if (!move_second) begin
      hold_low = lo_kept_second;
      lo_seen  = byte_pick(first_hot, after_lo);
    end else begin
      hold_low = lo_kept_third;
      lo_seen  = byte_pick(second_hot, after_lo);
    end
    lo_taken = hold_low;
    have_lo_d = (hold_low || (have_lo_q && !move_first)) && !sof && on;

    // A low byte is held only when its high byte is not kept, so it is always the last kept byte
    // of the beat (p_held_low_byte), and the steps only decide whether to take it.
    lo_d = hold_low ? last_byte : lo_q;

    // The start and length of the last message read are kept for a type byte that comes in a
    // later beat. A length can only be read after the type byte of the message before it, so
    // a pending type never loses its start here.
    if (move_second) begin
      pstart_d = first_next;
      plen_d   = second_len;
    end else if (move_first) begin
      pstart_d = first_start;
      plen_d   = len_t'(first_len);
    end else begin
      pstart_d = pstart_q;
      plen_d   = plen_q;
    end
  end

  // stop checks
  always_comb begin
    short_found = 1'b0;
    trunc_found = 1'b0;
    stop = 1'b0;
    ok_first = 1'b0;
    ok_second = 1'b0;
    second_end_at = (first_hot & second_end) != '0;
    second_last_at = (first_hot & second_last) != '0;
    second_short_at = (first_hot & second_short) != '0;
    second_over_at = (first_hot & second_over) != '0;

    if (run_start) begin
      if (start_end) begin
        stop = 1'b1;
      end else if (start_last) begin
        trunc_found = lo_kept_first;
      end else if (read_first) begin
        if (first_short) begin
          short_found = 1'b1;
        end else if (first_over) begin
          trunc_found = 1'b1;
        end else begin
          ok_first = 1'b1;
        end
      end
    end

    if (ok_first && (STEPS > 1)) begin
      if (first_end) begin
        stop = 1'b1;
      end else if (first_last) begin
        trunc_found = lo_kept_second;
      end else if (read_second) begin
        if (second_short_at) begin
          short_found = 1'b1;
        end else if (second_over_at) begin
          trunc_found = 1'b1;
        end else begin
          ok_second = 1'b1;
        end
      end
    end

    // the next start can still fall in this beat with its length split over two beats
    if ((STEPS == 1) && ok_first) begin
      stop = first_end;
      trunc_found = !first_end && first_last && lo_kept_second;
    end
    if ((STEPS > 1) && ok_second) begin
      stop = second_end_at;
      trunc_found = !second_end_at && second_last_at && lo_kept_third;
    end
  end

  // messages and walk flag
  logic [NUM_MSG_TMPL-1:0] pend_pick;
  logic [NUM_MSG_TMPL-1:0] first_pick;
  logic [NUM_MSG_TMPL-1:0] second_pick;
  logic first_out;
  logic second_out;

  // A pending type byte takes the first slot and shifts the messages of this beat's lengths up
  // by one. A second length can only be read behind the type byte of the first (p_second_slot),
  // so the slots are picked by the pending type alone.
  always_comb begin
    pend_rel = pstart_q + len_t'(2) - offset;
    pend_here = act && !sof && ptype_q && byte_here(pend_rel, keep);
    pend_pick = type_pick(hot_at(pend_rel), lane_pick);
    first_pick = type_pick(type_hot, lane_pick);
    second_pick = type_pick(first_hot, after_pick);
    first_out = ok_first && type_kept_first;
    second_out = ok_second && type_kept_second;
    overflow = pend_here && first_out && second_out;

    if (pend_here) begin
      msg_valid = {first_out, 1'b1};
      msg_start = {first_start, pstart_q};
      msg_len   = {len_t'(first_len), plen_q};
      msg_pick  = {first_pick, pend_pick};
    end else begin
      msg_valid = {second_out, first_out};
      msg_start = {first_next, first_start};
      msg_len   = {second_len, len_t'(first_len)};
      msg_pick  = {second_pick, first_pick};
    end

    msg_short = short_found;
    msg_trunc = trunc_found;

    ptype_d   = ptype_q && !pend_here;
    if ((ok_first && !type_kept_first) || (ok_second && !type_kept_second)) begin
      ptype_d = 1'b1;
    end

    active_d = (first ? on : active_q) && !stop && !short_found && !trunc_found;
    if (run_start && first && head_empty) begin
      active_d = 1'b0;
    end

    // The payload end moves with the beat alone, whatever the steps did. It is registered
    // relative to the next beat, unlike the positions, so the lane rooms come from it by
    // constant steps.
    if (first) begin
      end_d = head_end_next;
    end else begin
      end_d = end_step(end_q, end_up, end_down, -signed'((LOW_W + 2)'(beat_bytes)));
    end

    // A new frame, or one that is no feed, clears the walk. The steps above read the registered
    // low byte and pending type, which the start of frame has already cleared, so this late
    // input stays off their path.
    if (sof || !on) begin
      active_d = 1'b0;
      ptype_d  = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      active_q <= 1'b0;
      base_q <= '0;
      rel_q <= '0;
      bytes_q <= '0;
      have_lo_q <= 1'b0;
      lo_q <= '0;
      ptype_q <= 1'b0;
      pstart_q <= '0;
      plen_q <= '0;
      pay_len_q <= '0;
      end_q <= '0;
      at_end_q <= 1'b0;
      at_last_q <= 1'b0;
    end else if (act) begin
      started_q <= on && !sof;
      active_q <= active_d;
      base_q <= offset;
      rel_q <= rel_d;
      bytes_q <= beat_bytes;
      have_lo_q <= have_lo_d;
      lo_q <= lo_d;
      ptype_q <= ptype_d;
      pstart_q <= pstart_d;
      plen_q <= plen_d;
      pay_len_q <= pay_len;
      end_q <= end_d;
      at_end_q <= at_end_d;
      at_last_q <= at_last_d;
    end
  end

  // checks
  property p_message_slots;
    @(posedge clk) disable iff (!rst_n) act |-> !overflow;
  endproperty
  a_message_slots :
  assert property (p_message_slots)
  else $error("more message types in one beat than walk slots");

  // a start left in the beat with its whole length after the last step would be lost
  property p_walk_steps;
    @(posedge clk) disable iff (!rst_n)
      (act && active_d && (rel_d + offset != bound) && (rel_d + offset + len_t'(1) != bound))
      |-> !(byte_here(
        rel_d, keep
    ) && byte_here(
        rel_d + len_t'(1), keep
    ));
  endproperty
  a_walk_steps :
  assert property (p_walk_steps)
  else $error("a second length prefix in one beat needs STEPS of 2");

  // the beat offset moves on by the registered byte count
  property p_beat_position;
    @(posedge clk) disable iff (!rst_n) (act && !sof && !first) |-> (start_next == offset + start_rel);
  endproperty
  a_beat_position :
  assert property (p_beat_position)
  else $error("walk position out of step with the beat offset");

  property p_hot_lane;
    @(posedge clk) disable iff (!rst_n)
      act |-> ((first_hot == (LANE_0 << (start_rel + len_t'(1))))
               && (start_lane == (LANE_0 << start_rel)));
  endproperty
  a_hot_lane :
  assert property (p_hot_lane)
  else $error("lane of the next length out of step with the walk position");

  // a walk that goes on has moved exactly as far as its stop checks allow
  property p_stopped_walk;
    @(posedge clk) disable iff (!rst_n)
      (act && active_d) |-> ((move_first == ok_first) && (move_second == ok_second));
  endproperty
  a_stopped_walk :
  assert property (p_stopped_walk)
  else $error("walk moved past a length that its stop checks refused");

  // a pending type byte comes before the next length, so no length is read while it waits
  property p_pending_start;
    @(posedge clk) disable iff (!rst_n) (act && ptype_q && !pend_here) |-> !move_first;
  endproperty
  a_pending_start :
  assert property (p_pending_start)
  else $error("length read while an earlier type byte still waits");

  property p_second_slot;
    @(posedge clk) disable iff (!rst_n) (act && move_second) |-> (move_first && type_kept_first);
  endproperty
  a_second_slot :
  assert property (p_second_slot)
  else $error("second length read without the type byte of the first");

  property p_held_low_byte;
    @(posedge clk) disable iff (!rst_n) (act && lo_taken) |-> (lo_seen == last_byte);
  endproperty
  a_held_low_byte :
  assert property (p_held_low_byte)
  else $error("held low byte is not the last kept byte of the beat");

  // the first step takes a held low byte only from lane -1
  property p_held_low_lane;
    @(posedge clk) disable iff (!rst_n) (act && run_start && have_lo_q) |-> (start_rel == '1);
  endproperty
  a_held_low_lane :
  assert property (p_held_low_lane)
  else $error("held low byte with the next start inside the beat");

  // the room of lane 1 is the payload end, and each lane's room is one less than the one before
  end_t end_here;
  assign end_here = end_q;

  for (genvar i = 0; i <= BEAT_BYTES; i++) begin : g_lane_room
    a_lane_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      act |-> (lane_room[i] == end_here - end_t'(i) + end_t'(1)))
    else $error("lane room out of step with the payload end");
  end

  // the payload end in the first beat, from the room after the packet header
  end_t head_end_at;
  assign head_end_at = {first_room[ROOM_W-1], first_room} + end_t'(head_rel);

  // a first beat sets the payload end only when the walk starts in it
  property p_end_step;
    @(posedge clk) disable iff (!rst_n)
      (act && (!first || (on && !sof)))
      |-> (end_d == (first ? head_end_at : end_q) - end_t'(beat_bytes));
  endproperty
  a_end_step :
  assert property (p_end_step)
  else $error("payload end stepped by other than the beat's bytes");

  // the payload end is the payload length less the beat offset, in the low bits
  property p_end_offset;
    @(posedge clk) disable iff (!rst_n)
      (act && !first) |-> (len_t'(end_here[LEN_W-1:0]) == bound - offset);
  endproperty
  a_end_offset :
  assert property (p_end_offset)
  else $error("registered payload end out of step with the beat offset");

  // the end flags give the room after the next start, while the walk goes on
  logic [IDX_W-1:0] hot_lane;
  end_t start_pos;
  assign hot_lane  = lane_of(first_hot);
  assign start_pos = end_t'(hot_lane) - end_t'(1);

  property p_end_flags;
    @(posedge clk) disable iff (!rst_n)
      (act && started_q && active_q && (first_hot != '0))
      |-> ((at_end_q == (end_here == start_pos))
           && (at_last_q == (end_here == start_pos + end_t'(1))));
  endproperty
  a_end_flags :
  assert property (p_end_flags)
  else $error("registered end flags out of step with the payload end");

  property p_head_next;
    @(posedge clk) disable iff (!rst_n) act |-> (head_hot == hot_of(
        head_next
    ));
  endproperty
  a_head_next :
  assert property (p_head_next)
  else $error("lane of payload offset 8 out of step with its position");

  // Once the walk starts, the next beat finds payload offset 8 by the byte count alone, as the
  // header that could still move it has ended.
  property p_head_moves;
    @(posedge clk) disable iff (!rst_n)
      (act && !sof && first && on)
      |-> ((head_next == head_rel - len_t'(beat_bytes))
           && (head_hot == hot_after(
        head_rel, beat_bytes, 1
    )));
  endproperty
  a_head_moves :
  assert property (p_head_moves)
  else $error("payload offset 8 moved by other than the byte count after the walk started");

  // the position of payload offset 8 in the beat comes registered with its lane
  property p_first_position;
    @(posedge clk) disable iff (!rst_n)
      act |-> ((head_rel == len_t'(FEED_HDR) - offset) && (head_lane == hot_of(
        head_rel
    )));
  endproperty
  a_first_position :
  assert property (p_first_position)
  else $error("registered start of the walk out of step with the payload offset");

  property p_head_len;
    @(posedge clk) disable iff (!rst_n)
      (act && !sof && first && on) |-> ((head_len > 16'(UDP_HDR + FEED_HDR + HEAD_ROOM_MAX))
                                        ? (first_room == room_t'(HEAD_ROOM_MAX))
                                        : (first_room == room_t'(head_len - 16'(UDP_HDR + FEED_HDR))));
  endproperty
  a_head_len :
  assert property (p_head_len)
  else $error("UDP length at its lane out of step with the room after the packet header");

  property p_first_room;
    @(posedge clk) disable iff (!rst_n)
      (act && on) |-> ((pay_len < len_t'(FEED_HDR)) ? first_room[LEN_W]
                       : (first_room == room_t'({1'b0, pay_len}) - room_t'(FEED_HDR)));
  endproperty
  a_first_room :
  assert property (p_first_room)
  else $error("room after the packet header out of step with the payload length");

  // the lane checks of the first beat agree with the room after the packet header
  logic room_over;
  logic room_end;
  logic room_last;
  assign room_over = runs_over(first_len, first_room);
  assign room_end  = first_len == 16'(first_room[LEN_W-1:0]);
  assign room_last = first_len + 16'd1 == 16'(first_room);

  property p_head_checks;
    @(posedge clk) disable iff (!rst_n)
      (act && !sof && first && on && (first_hot != '0) && (STEPS > 1))
      |-> ((start_end == (first_room == '0)) && (start_last == (first_room == room_t'(1)))
           && (first_over == room_over)
           && (room_over || ((first_end == room_end) && (first_last == room_last))));
  endproperty
  a_head_checks :
  assert property (p_head_checks)
  else $error("first beat checks out of step with the room after the packet header");

  property p_first_beat_empty;
    @(posedge clk) disable iff (!rst_n) (act && !sof && first && on && (STEPS == 1)) |-> !byte_here(
        len_t'(FEED_HDR) - offset, keep
    );
  endproperty
  a_first_beat_empty :
  assert property (p_first_beat_empty)
  else $error("payload byte 8 in the first walk beat needs STEPS of 2");

  // The first walk beat holds the low byte of the UDP length, HEAD_GAP bytes before the first
  // length prefix, so a length that goes on leaves the second prefix for a later beat.
  property p_first_steps;
    @(posedge clk) disable iff (!rst_n)
      (act && !sof && first && on) |-> ((head_rel - len_t'(HEAD_GAP)) < len_t'(BEAT_BYTES));
  endproperty
  a_first_steps :
  assert property (p_first_steps)
  else $error("first walk beat without the low byte of the UDP length");

  if ((STEPS > 1) && (HEAD_GAP + MSG_MIN < BEAT_BYTES)) begin : g_first_steps_check
    $error("a second length prefix can share the first walk beat");
  end

  if (MSG_SLOTS != 2) begin : g_slots_check
    $error("the walk gives two message slots per beat");
  end

  // the checks of a later step are gathered for the second length only
  if (STEPS > 2) begin : g_steps_check
    $error("the walk reads at most two length prefixes per beat");
  end

  // the registered walk flag differs only where the UDP length byte, and so the walk, is not kept
  property p_early_start;
    @(posedge clk) disable iff (!rst_n)
      (act && !sof && first && (on != on_early)) |-> (on_early && ((keep & lanes_from(
        head_rel - len_t'(HEAD_GAP)
    )) == '0));
  endproperty
  a_early_start :
  assert property (p_early_start)
  else $error("registered walk flag differs where the walk has kept lanes");

endmodule
