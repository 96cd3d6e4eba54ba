// Feed message walk: follows the length prefixes of a UDP payload from payload offset 8
//
// Each step reads one length prefix in the beat and moves the next start on by it, and a message
// whose type byte is in the beat is given out with its start and length. A length split over two
// beats keeps its low byte, and a type byte that falls in a later beat than its length waits
// there. A short length, or a message or length field that runs past the payload end, stops the
// walk for the rest of the frame. Each length is worked out for every lane at once, and the
// registered position or the previous length picks one, so the beat's data meets only adds,
// compares and picks. The payload end is kept as a position in the beat, so the lane candidates
// are checked against a register rather than against a room left by an earlier length.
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

  // Lane of the length high byte for a next start at rel, decoded beside each value of rel so the
  // late pick between them is the last step. The beat's byte count is only compared, never
  // subtracted, in the version for a position still relative to this beat.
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

  function automatic logic [BEAT_BYTES-1:0] hot_after(input len_t rel, input logic [IDX_W:0] bytes);
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      hot_after[j] = (rel + len_t'(1) - len_t'(j)) == len_t'(bytes);
    end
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
  len_t next_q;
  len_t rel_q;
  logic [BEAT_BYTES-1:0] hot_q;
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
  len_t next_d;
  logic have_lo_d;
  logic [7:0] lo_d;
  logic ptype_d;
  len_t pstart_d;
  len_t plen_d;
  len_t rel_d;
  logic [BEAT_BYTES-1:0] hot_d;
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
  end_t head_end_at;
  high_t head_end_up;
  high_t head_end_down;
  end_t [BEAT_BYTES:0] lane_room;
  logic lo_taken;
  logic [7:0] lo_seen;
  logic [7:0] last_byte;

  // With 8-byte beats the first length prefix is always at least one beat after the UDP length,
  // so a single-step walk does nothing in its first beat and then works from its own registers
  // alone. A two-step walk starts its first beat on the registered form of the walk flag, which
  // leaves out only the keep of the UDP length byte. When that byte is not kept, no lane of the
  // walk is either (p_early_start). Until the walk starts, its position registers follow payload
  // offset 8, so the steps always start from them (p_head_loaded).
  always_comb begin
    first = !started_q;
    if (STEPS == 1) begin
      run_start = act && !sof && started_q && active_q;
      bound = pay_len_q;
    end else begin
      run_start = act && !sof && (first ? on_early : active_q);
      bound = first ? pay_len : pay_len_q;
    end
    start_next = next_q;
    start_rel  = rel_q;
    start_lane = hot_at(rel_q);
    if (first) begin
      start_end  = (start_lane & head_end) != '0;
      start_last = (start_lane & head_last) != '0;
    end else begin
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
  len_t [BEAT_BYTES-1:0] cand_rel;
  logic [BEAT_BYTES-1:0][BEAT_BYTES-1:0] cand_hot;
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
  logic [BEAT_BYTES-1:0] first_lanes;

  always_comb begin
    // Once started, the walk keeps the payload end as a position in the beat, so each lane's next
    // start is compared with a register. The first beat of a two-step walk takes the checks of
    // the UDP length instead. Lane 0 takes a low byte held from the previous beat.
    first_hot = hot_q;
    // the payload end in the first beat, from the room after the packet header
    head_end_at = {first_room[ROOM_W-1], first_room} + end_t'(head_rel);
    head_end_up = head_end_at[ROOM_W:LOW_W] + high_t'(1);
    head_end_down = head_end_at[ROOM_W:LOW_W] - high_t'(1);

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
      cand_rel[j]   = (len_t'(j) - len_t'(1) - len_t'(beat_bytes)) + len_t'(cand_len[j]);
      cand_hot[j]   = hot_of(cand_rel[j]);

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
    first_lanes = '0;
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      first_len   = first_len | (first_hot[j] ? cand_len[j] : '0);
      first_short = first_short | (first_hot[j] && cand_short[j]);
      first_over  = first_over | (first_hot[j] && cand_over[j]);
      first_end   = first_end | (first_hot[j] && cand_end[j]);
      first_last  = first_last | (first_hot[j] && cand_last[j]);
      first_next  = first_next | (first_hot[j] ? cand_next[j] : '0);
      first_rel   = first_rel | (first_hot[j] ? cand_rel[j] : '0);
      first_lanes = first_lanes | (first_hot[j] ? cand_hot[j] : '0);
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
        head_udp[j] = {
          (j > int'(HEAD_GAP)) ? data[j-int'(HEAD_GAP)-1] : udp_len_hi, data[j-int'(HEAD_GAP)]
        };
        head_end[j] = head_udp[j] == 16'(UDP_HDR + FEED_HDR);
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
  always_comb begin
    logic run;
    len_t rel;
    logic [BEAT_BYTES-1:0] lo_hot;
    logic [BEAT_BYTES-1:0] type_hot;
    logic [BEAT_BYTES-1:0] hi_hot;
    logic lo_kept;
    logic hi_kept;
    logic type_kept;
    logic [7:0] lo_byte;
    logic [NUM_MSG_TMPL-1:0] type_sel;
    logic at_end;
    logic at_last;
    logic [15:0] length;
    logic is_short;
    logic is_over;
    logic low_ok;
    logic readable;
    logic moved;
    int unsigned slot;

    active_d = first ? on : active_q;
    next_d = first ? len_t'(FEED_HDR) : start_next;
    have_lo_d = have_lo_q;
    lo_d = lo_q;
    ptype_d = ptype_q;
    pstart_d = pstart_q;
    plen_d = plen_q;
    msg_valid = '0;
    msg_start = '0;
    msg_len = '0;
    msg_pick = '0;
    msg_short = 1'b0;
    msg_trunc = 1'b0;
    overflow = 1'b0;
    slot = 0;
    length = '0;
    is_short = 1'b0;
    is_over = 1'b0;
    low_ok = 1'b0;
    readable = 1'b0;
    moved = 1'b0;
    lo_taken = 1'b0;
    lo_seen = '0;

    // type byte of a message whose length came in an earlier beat
    rel = pstart_q + len_t'(2) - offset;
    if (act && !sof && ptype_q && byte_here(rel, keep)) begin
      msg_valid[slot] = 1'b1;
      msg_start[slot] = pstart_d;
      msg_len[slot] = plen_d;
      msg_pick[slot] = type_pick(hot_at(rel), lane_pick);
      slot = slot + 1;
      ptype_d = 1'b0;
    end

    // length prefixes
    run = run_start;
    lo_hot = start_lane;
    type_hot = hot_at(start_rel + len_t'(2));
    hi_hot = first_hot;
    lo_kept = (lo_hot & keep) != '0;
    hi_kept = (hi_hot & keep) != '0;
    type_kept = (type_hot & keep) != '0;
    lo_byte = byte_pick(lo_hot, data);
    type_sel = type_pick(type_hot, lane_pick);
    // The next beat starts where this one ends, since only a start of frame leaves a gap. Until
    // the walk starts, payload offset 8 can still move with the tags and the IHL, so its position
    // for the next beat comes from the header instead.
    if (first) begin
      rel_d = head_next;
      hot_d = head_hot;
    end else begin
      rel_d = start_rel - len_t'(beat_bytes);
      hot_d = hot_after(start_rel, beat_bytes);
    end
    at_end  = start_end;
    at_last = start_last;
    for (int step = 0; step < int'(STEPS); step++) begin
      low_ok   = have_lo_d || lo_kept;
      readable = low_ok && hi_kept && ((step == 0) || !first);
      if (run) begin
        if (at_end) begin
          active_d = 1'b0;
          run = 1'b0;
        end else if (at_last) begin
          if (lo_kept) begin
            msg_trunc = 1'b1;
            active_d  = 1'b0;
          end
          run = 1'b0;
        end else if (readable) begin
          // a later step follows a whole length, so it never takes a held low byte
          if (step == 0) begin
            length   = first_len;
            is_short = first_short;
            is_over  = first_over;
          end else begin
            length = '0;
            for (int j = 0; j < int'(BEAT_BYTES); j++) begin
              length = length | (hi_hot[j] ? cand_len[j] : '0);
            end
            is_short = (first_hot & second_short) != '0;
            is_over  = (first_hot & second_over) != '0;
          end
          have_lo_d = 1'b0;
          if (is_short) begin
            msg_short = 1'b1;
            active_d = 1'b0;
            run = 1'b0;
          end else if (is_over) begin
            msg_trunc = 1'b1;
            active_d = 1'b0;
            run = 1'b0;
          end else begin
            if (type_kept) begin
              overflow = slot >= MSG_SLOTS;
              msg_valid[slot] = 1'b1;
              msg_start[slot] = next_d;
              msg_len[slot] = len_t'(length);
              msg_pick[slot] = type_sel;
              slot = slot + 1;
            end else begin
              ptype_d  = 1'b1;
              pstart_d = next_d;
              plen_d   = len_t'(length);
            end
            moved = 1'b1;
            if (step == 0) begin
              next_d  = first_next;
              rel_d   = first_rel;
              hot_d   = first_lanes;
              at_end  = first_end;
              at_last = first_last;
            end else begin
              next_d  = len_pick(hi_hot, cand_next);
              rel_d   = len_pick(hi_hot, cand_rel);
              hot_d   = lanes_pick(hi_hot, cand_hot);
              at_end  = (first_hot & second_end) != '0;
              at_last = (first_hot & second_last) != '0;
            end
            if (step == 0) begin
              lo_kept = (hi_hot & after_lo_kept) != '0;
            end else begin
              lo_kept = (first_hot & second_lo_kept) != '0;
            end
            hi_kept   = (hi_hot & after_hi_kept) != '0;
            type_kept = (hi_hot & after_type_kept) != '0;
            lo_byte   = byte_pick(hi_hot, after_lo);
            type_sel  = type_pick(hi_hot, after_pick);
            hi_hot    = lanes_pick(hi_hot, cand_hi_hot);
          end
        end else begin
          if (lo_kept) begin
            have_lo_d = 1'b1;
            lo_taken  = 1'b1;
            lo_seen   = lo_byte;
          end
          run = 1'b0;
        end
      end
    end

    // the next start can still fall in this beat with its length split over two beats
    if (run) begin
      if (at_end) begin
        active_d = 1'b0;
      end else if (lo_kept) begin
        if (at_last) begin
          msg_trunc = 1'b1;
          active_d  = 1'b0;
        end else begin
          have_lo_d = 1'b1;
          lo_taken  = 1'b1;
          lo_seen   = lo_byte;
        end
      end
    end

    // A low byte is held only when its high byte is not kept, so it is always the last kept byte of
    // the beat (p_held_low_byte), and the steps only decide whether to take it.
    if (lo_taken) begin
      lo_d = last_byte;
    end

    // The lane checks of the first beat cover only an offset 8 inside the beat, so the end flags
    // are taken from the room itself when no length moved the start. This is off the step path.
    at_end_d  = at_end;
    at_last_d = at_last;
    if (first && !moved) begin
      at_end_d  = first_room == '0;
      at_last_d = first_room == room_t'(1);
    end
    if (run_start && first && (first_room == '0)) begin
      active_d = 1'b0;
    end

    // the payload end moves with the beat alone, whatever the steps did
    if (first) begin
      end_d = end_step(head_end_at, head_end_up, head_end_down, -signed'((LOW_W + 2)'(beat_bytes)));
    end else begin
      end_d = end_step(end_q, end_up, end_down, -signed'((LOW_W + 2)'(beat_bytes)));
    end

    // A new frame, or one that is no feed, clears the walk. The steps above read the registered
    // low byte and pending type, which the start of frame has already cleared, so this late
    // input stays off their path.
    if (sof || !on) begin
      active_d  = 1'b0;
      have_lo_d = 1'b0;
      ptype_d   = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      active_q <= 1'b0;
      next_q <= '0;
      rel_q <= '0;
      hot_q <= '0;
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
      next_q <= next_d;
      rel_q <= rel_d;
      hot_q <= hot_d;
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
      (act && active_d && (next_d != bound) && (next_d + len_t'(1) != bound))
      |-> !(byte_here(
        next_d - offset, keep
    ) && byte_here(
        next_d + len_t'(1) - offset, keep
    ));
  endproperty
  a_walk_steps :
  assert property (p_walk_steps)
  else $error("a second length prefix in one beat needs STEPS of 2");

  property p_beat_position;
    @(posedge clk) disable iff (!rst_n) (act && !sof && !first) |-> (rel_q == next_q - offset);
  endproperty
  a_beat_position :
  assert property (p_beat_position)
  else $error("walk position out of step with the beat offset");

  property p_hot_lane;
    @(posedge clk) disable iff (!rst_n)
      (act && started_q) |-> (hot_q == (LANE_0 << (rel_q + len_t'(1))));
  endproperty
  a_hot_lane :
  assert property (p_hot_lane)
  else $error("registered lane of the next length out of step with the walk position");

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
      act |-> (lane_room[i] == end_q - end_t'(i) + end_t'(1)))
    else $error("lane room out of step with the payload end");
  end

  property p_end_step;
    @(posedge clk) disable iff (!rst_n)
      act |-> (end_d == (first ? head_end_at : end_q) - end_t'(beat_bytes));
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

  // the end flags give the room after the next start, whose lane comes registered
  logic [IDX_W-1:0] hot_lane;
  end_t start_pos;
  assign hot_lane  = lane_of(hot_q);
  assign start_pos = end_t'(hot_lane) - end_t'(1);

  property p_end_flags;
    @(posedge clk) disable iff (!rst_n)
      (act && started_q && (hot_q != '0))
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

  // before the walk starts, its position registers hold payload offset 8 and its lane
  property p_head_loaded;
    @(posedge clk) disable iff (!rst_n)
      (act && !sof && first && on_early)
      |-> ((rel_q == head_rel) && (hot_q == head_lane) && (next_q == len_t'(FEED_HDR)));
  endproperty
  a_head_loaded :
  assert property (p_head_loaded)
  else $error("walk position registers out of step with payload offset 8");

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
      (act && !sof && first && on && (hot_q != '0) && (STEPS > 1))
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
