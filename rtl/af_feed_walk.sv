// Feed message walk: follows the length prefixes of a feed payload from payload offset 8
//
// Each step reads one length prefix and moves the next start on by it, and a message whose type
// byte is in the beat is given out with its start, length and template pick. Each length is worked
// out for every lane at once and picked by a lane decoded from registers, so the beat's data meets
// only adds, compares and picks. The positions move on every readable length, while the checks
// against the payload end and the message minimum only stop the walk.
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
  localparam int unsigned FIELD_W = 16;
  localparam int unsigned FEED_HDR = 8;
  localparam int unsigned MSG_MIN = 8;
  localparam int unsigned UDP_HDR = 8;
  localparam int unsigned UDP_LEN_LOW = 5;
  localparam int unsigned FIRST_MSG = UDP_HDR + FEED_HDR;
  localparam int unsigned HEAD_GAP = FIRST_MSG - UDP_LEN_LOW;
  localparam int unsigned HEAD_ROOM_MAX = (1 << LEN_W) - 1 - FEED_HDR;
  localparam int unsigned LEN_HI_BYTE = 1;
  localparam int unsigned TYPE_BYTE = 2;
  localparam int unsigned ROOM_W = LEN_W + 1;
  localparam int unsigned LOW_W = IDX_W + 1;
  localparam logic [BEAT_BYTES-1:0] LANE_0 = 1;

  typedef logic [LEN_W-1:0] len_t;
  typedef logic [ROOM_W-1:0] room_t;
  typedef logic [ROOM_W:0] end_t;
  typedef logic [ROOM_W-LOW_W:0] high_t;
  typedef logic [FIELD_W-1:0] field_t;
  typedef logic [FIELD_W:0] field_sum_t;
  typedef logic [BEAT_BYTES-1:0] lanes_t;

  typedef struct packed {
    logic stop;
    logic trunc;
    logic too_short;
    logic ok;
  } check_t;

  // lane decodes
  function automatic lanes_t hot_at(input len_t rel);
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      hot_at[j] = rel == len_t'(j);
    end
  endfunction

  // Lane of the byte ahead of rel once the beat has moved on by bytes. The count is only
  // compared, never subtracted, so the lanes come from the registers in one step.
  function automatic lanes_t hot_after(input len_t rel, input logic [IDX_W:0] bytes,
                                       input len_t ahead);
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      hot_after[j] = (rel + ahead - len_t'(j)) == len_t'(bytes);
    end
  endfunction

  // one-hot picks
  function automatic logic [7:0] byte_pick(input lanes_t lanes,
                                           input logic [BEAT_BYTES-1:0][7:0] bytes);
    byte_pick = '0;
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      byte_pick = byte_pick | (lanes[j] ? bytes[j] : '0);
    end
  endfunction

  function automatic field_t field_pick(input lanes_t lanes, input field_t [BEAT_BYTES-1:0] values);
    field_pick = '0;
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      field_pick = field_pick | (lanes[j] ? values[j] : '0);
    end
  endfunction

  function automatic len_t len_pick(input lanes_t lanes, input len_t [BEAT_BYTES-1:0] values);
    len_pick = '0;
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      len_pick = len_pick | (lanes[j] ? values[j] : '0);
    end
  endfunction

  function automatic lanes_t lanes_pick(input lanes_t lanes, input lanes_t [BEAT_BYTES-1:0] hots);
    lanes_pick = '0;
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      lanes_pick = lanes_pick | (lanes[j] ? hots[j] : '0);
    end
  endfunction

  function automatic logic [NUM_MSG_TMPL-1:0] type_pick(
      input lanes_t lanes, input logic [BEAT_BYTES-1:0][NUM_MSG_TMPL-1:0] picks);
    type_pick = '0;
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      type_pick = type_pick | (lanes[j] ? picks[j] : '0);
    end
  endfunction

  // lowest enabled template of type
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

  // The payload end moves by small steps only, so the low bits are added alone and the high
  // bits are taken from copies one up and one down, which come early from the register.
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

  // A beat moves a position back by BEAT_BYTES at most, so only the low bits wait on the beat's
  // byte count and the high bits are taken from a copy one down.
  function automatic len_t beat_back(input len_t position, input logic [IDX_W:0] bytes);
    logic [LOW_W:0] low;
    logic [LEN_W-LOW_W-1:0] high;
    low  = {1'b0, position[LOW_W-1:0]} - {1'b0, bytes};
    high = position[LEN_W-1:LOW_W];
    return {low[LOW_W] ? high - 1'b1 : high, low[LOW_W-1:0]};
  endfunction

  // checks of one step
  function automatic check_t step_check(input logic run, input logic at_end, input logic at_last,
                                        input logic lo_kept, input logic read,
                                        input logic too_short, input logic over);
    step_check = '0;
    if (run) begin
      if (at_end) begin
        step_check.stop = 1'b1;
      end else if (at_last) begin
        step_check.trunc = lo_kept;
      end else if (read) begin
        if (too_short) begin
          step_check.too_short = 1'b1;
        end else if (over) begin
          step_check.trunc = 1'b1;
        end else begin
          step_check.ok = 1'b1;
        end
      end
    end
  endfunction

  // byte and lane helpers
  function automatic logic byte_here(input len_t rel, input lanes_t keep_bits);
    return (rel < len_t'(BEAT_BYTES)) && keep_bits[rel[IDX_W-1:0]];
  endfunction

  function automatic logic runs_over(input field_t length, input room_t room);
    return room[ROOM_W-1] || (length > field_t'(room[LEN_W-1:0]));
  endfunction

  function automatic lanes_t lanes_from(input len_t rel);
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      lanes_from[j] = len_t'(j) >= rel;
    end
  endfunction

  function automatic logic [IDX_W-1:0] lane_of(input lanes_t lanes);
    lane_of = '0;
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      lane_of = lane_of | (lanes[j] ? IDX_W'(unsigned'(j)) : '0);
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
  lanes_t start_lane;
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
  field_t [BEAT_BYTES-1:0] head_udp;
  lanes_t head_end;
  lanes_t head_last;
  lanes_t head_over;
  lanes_t head_fit_end;
  lanes_t head_fit_last;
  high_t end_up;
  high_t end_down;
  lanes_t udp_lane;
  field_t [BEAT_BYTES-1:0] udp_at;
  field_t head_len;
  logic head_empty;
  logic head_one;
  end_t head_base;
  end_t head_end_here;
  high_t head_end_down;
  logic signed [LOW_W+1:0] head_end_low;
  end_t head_end_next;
  end_t [BEAT_BYTES:0] lane_room;
  logic [7:0] last_byte;

  // With 8-byte beats the first length prefix is always at least one beat after the UDP length,
  // so a single-step walk does nothing in its first beat and then works from its own registers
  // alone. A two-step walk starts its first beat on the registered walk flag, which leaves out
  // only the keep of the UDP length byte, and when that byte is not kept no lane of the walk is
  // either (p_early_start).
  always_comb begin
    first = !started_q;
    if (STEPS == 1) begin
      run_start = act && !sof && started_q && active_q;
      bound = pay_len_q;
    end else begin
      run_start = act && !sof && (first ? on_early : active_q);
      bound = first ? pay_len : pay_len_q;
    end

    // next start in this beat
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

  lanes_t first_hot;
  field_t [BEAT_BYTES-1:0] cand_len;
  lanes_t cand_short;
  lanes_t cand_over;
  lanes_t cand_end;
  lanes_t cand_last;
  len_t [BEAT_BYTES-1:0] lane_pos;
  len_t [BEAT_BYTES-1:0] cand_next;
  len_t [BEAT_BYTES-1:0] cand_pos;
  lanes_t [BEAT_BYTES-1:0] cand_lo_hot;
  lanes_t [BEAT_BYTES-1:0] cand_hi_hot;
  lanes_t [BEAT_BYTES-1:0] cand_type_hot;
  logic [BEAT_BYTES-1:0][NUM_MSG_TMPL-1:0] lane_pick;
  lanes_t after_lo_kept;
  lanes_t after_hi_kept;
  lanes_t after_type_kept;
  logic [BEAT_BYTES-1:0][7:0] after_lo;
  logic [BEAT_BYTES-1:0][NUM_MSG_TMPL-1:0] after_pick;
  lanes_t second_short;
  lanes_t second_over;
  lanes_t second_end;
  lanes_t second_last;
  lanes_t second_lo_kept;
  field_t first_len;
  logic first_short;
  logic first_over;
  logic first_end;
  logic first_last;
  len_t first_next;
  len_t first_rel;

  always_comb begin
    // The first beat decodes the lane of the length high byte from the registered position of
    // payload offset 8, not from the parser's registered lane, whose add waits on its byte count.
    first_hot = first ? hot_at(head_rel + len_t'(LEN_HI_BYTE)) :
        hot_after(rel_q, bytes_q, len_t'(LEN_HI_BYTE));

    // room per start lane
    end_up = end_q[ROOM_W:LOW_W] + high_t'(1);
    end_down = end_q[ROOM_W:LOW_W] - high_t'(1);
    for (int j = 0; j <= int'(BEAT_BYTES); j++) begin
      lane_room[j] = end_step(end_q, end_up, end_down, (LOW_W + 2)'(1 - j));
    end

    // length candidates per lane
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      cand_len[j] = {data[j], (j == 0) ? lo_q : data[(j+int'(BEAT_BYTES)-1)%int'(BEAT_BYTES)]};
      cand_short[j] = cand_len[j] < field_t'(MSG_MIN);
      cand_over[j] = lane_room[j][ROOM_W] || (cand_len[j] > field_t'(lane_room[j][ROOM_W-1:0]));
      cand_end[j] = !lane_room[j][ROOM_W] && (cand_len[j] == field_t'(lane_room[j][ROOM_W-1:0]));
      cand_last[j]  = !lane_room[j+1][ROOM_W]
                   && (cand_len[j] == field_t'(lane_room[j+1][ROOM_W-1:0]));

      // Positions keep only LEN_W bits of the length. A longer length runs past the payload end
      // and stops the walk, which then never reads them.
      lane_pos[j] = offset + len_t'(j) - len_t'(1);
      cand_next[j] = lane_pos[j] + len_t'(cand_len[j]);
      cand_pos[j] = len_t'(cand_len[j]) + len_t'(j) - len_t'(1);

      // next start lanes per length
      for (int k = 0; k < int'(BEAT_BYTES); k++) begin
        int distance;
        distance = k - j;
        cand_lo_hot[j][k] = (distance + 1 >= int'(MSG_MIN))
                          && (cand_len[j] == field_t'(unsigned'(distance + 1)));
        cand_hi_hot[j][k] = (distance >= int'(MSG_MIN))
                          && (cand_len[j] == field_t'(unsigned'(distance)));
        cand_type_hot[j][k] = (distance - 1 >= int'(MSG_MIN))
                            && (cand_len[j] == field_t'(unsigned'(distance - 1)));
      end

      lane_pick[j] = pick_of(data[j]);
    end

    // last kept byte
    last_byte = '0;
    for (int k = 0; k < int'(BEAT_BYTES); k++) begin
      if (keep[k] && ((k == int'(BEAT_BYTES) - 1) || !keep[(k+1)%int'(BEAT_BYTES)])) begin
        last_byte = last_byte | data[k];
      end
    end

    // bytes after each length
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      after_lo_kept[j] = (cand_lo_hot[j] & keep) != '0;
      after_hi_kept[j] = (cand_hi_hot[j] & keep) != '0;
      after_type_kept[j] = (cand_type_hot[j] & keep) != '0;
      after_lo[j] = byte_pick(cand_lo_hot[j], data);
      after_pick[j] = type_pick(cand_type_hot[j], lane_pick);
    end

    // second length checks
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      second_short[j] = (cand_hi_hot[j] & cand_short) != '0;
      second_over[j] = (cand_hi_hot[j] & cand_over) != '0;
      second_end[j] = (cand_hi_hot[j] & cand_end) != '0;
      second_last[j] = (cand_hi_hot[j] & cand_last) != '0;
      second_lo_kept[j] = (cand_hi_hot[j] & after_lo_kept) != '0;
    end

    // first length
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

  // In the first walk beat the UDP length sits HEAD_GAP lanes below payload offset 8
  // (p_first_steps), so its room checks are made for each lane straight from the beat data, with
  // the high byte from the held header when it came a beat earlier. This keeps the header's byte
  // select and the room subtract off the first step. A UDP length over FIRST_MSG + HEAD_ROOM_MAX
  // stands for a payload clamped to the length range, and one under UDP_HDR for an empty payload.
  always_comb begin
    for (int u = 0; u < int'(BEAT_BYTES); u++) begin
      udp_at[u] = {(u > 0) ? data[(u+int'(BEAT_BYTES)-1)%int'(BEAT_BYTES)] : udp_len_hi, data[u]};
    end

    // UDP length at its lane
    udp_lane   = hot_at(head_rel - len_t'(HEAD_GAP));
    head_len   = field_pick(udp_lane, udp_at);
    head_empty = head_len == field_t'(FIRST_MSG);
    head_one   = head_len == field_t'(FIRST_MSG + 1);

    // Next beat payload end. A UDP length under 8 leaves no payload, so the end is put at payload
    // offset 0, where the parser clamps the payload length. Both clamped ends come from registers
    // and the length compares only select them, which keeps the compares off the add.
    head_base  = end_t'(head_rel) - end_t'(FIRST_MSG);
    if (head_len > field_t'(FIRST_MSG + HEAD_ROOM_MAX)) begin
      head_end_here = end_t'(head_rel) + end_t'(HEAD_ROOM_MAX);
      head_end_down = high_t'((end_t'(head_rel) + end_t'(HEAD_ROOM_MAX - (1 << LOW_W))) >> LOW_W);
    end else if (head_len < field_t'(UDP_HDR)) begin
      head_end_here = end_t'(head_rel) - end_t'(FEED_HDR);
      head_end_down = high_t'((end_t'(head_rel) - end_t'(FEED_HDR + (1 << LOW_W))) >> LOW_W);
    end else begin
      head_end_here = head_base + end_t'(head_len);
      head_end_down = high_t'((head_base - end_t'(1 << LOW_W) + end_t'(head_len)) >> LOW_W);
    end
    head_end_low = $signed({2'b00, head_end_here[LOW_W-1:0]}) - signed'((LOW_W + 2)'(beat_bytes));
    head_end_next = {
      (head_end_low < 0) ? head_end_down : head_end_here[ROOM_W:LOW_W], head_end_low[LOW_W-1:0]
    };

    // room checks per lane
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      field_t length;
      logic   big;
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
        head_end[j]  = head_udp[j] == field_t'(FIRST_MSG);
        head_last[j] = head_udp[j] == field_t'(FIRST_MSG + 1);
      end
      if ((j >= int'(HEAD_GAP)) && (j + 1 < int'(BEAT_BYTES))) begin
        length = cand_len[j+1];
        big = head_udp[j] > field_t'(FIRST_MSG + HEAD_ROOM_MAX);
        head_over[j] = ({1'b0, length} + field_sum_t'(FIRST_MSG) > {1'b0, head_udp[j]})
                     || (length > field_t'(HEAD_ROOM_MAX));
        head_fit_end[j] = big ? (length == field_t'(HEAD_ROOM_MAX))
                        : ({1'b0, length} + field_sum_t'(FIRST_MSG) == {1'b0, head_udp[j]});
        head_fit_last[j] = big ? (length == field_t'(HEAD_ROOM_MAX - 1))
                         : ({1'b0, length} + field_sum_t'(FIRST_MSG + 1) == {1'b0, head_udp[j]});
      end
    end
  end

  lanes_t type_hot;
  lanes_t second_hot;
  logic   lo_kept_first;
  logic   hi_kept_first;
  logic   type_kept_first;
  logic   lo_kept_second;
  logic   hi_kept_second;
  logic   type_kept_second;
  logic   lo_kept_third;
  logic   read_first;
  logic   read_second;
  logic   move_first;
  logic   move_second;
  logic   hold_low;
  logic   pend_here;
  len_t   pend_rel;
  len_t   second_len;
  logic   second_end_at;
  logic   second_last_at;
  logic   second_short_at;
  logic   second_over_at;
  len_t   first_start;
  check_t check_first;
  check_t check_second;
  logic   ok_first;
  logic   ok_second;
  logic   stop;
  logic   short_found;
  logic   trunc_found;

  always_comb begin
    // first step
    first_start = first ? len_t'(FEED_HDR) : start_next;
    type_hot = first ? hot_at(head_rel + len_t'(TYPE_BYTE)) :
        hot_after(rel_q, bytes_q, len_t'(TYPE_BYTE));
    lo_kept_first = (start_lane & keep) != '0;
    hi_kept_first = (first_hot & keep) != '0;
    type_kept_first = (type_hot & keep) != '0;
    read_first = (have_lo_q || lo_kept_first) && hi_kept_first;
    move_first = run_start && read_first;

    // second step
    second_hot = lanes_pick(first_hot, cand_hi_hot);
    lo_kept_second = (first_hot & after_lo_kept) != '0;
    hi_kept_second = (first_hot & after_hi_kept) != '0;
    type_kept_second = (first_hot & after_type_kept) != '0;
    lo_kept_third = (first_hot & second_lo_kept) != '0;
    read_second = (STEPS > 1) && !first && lo_kept_second && hi_kept_second;
    move_second = move_first && read_second;
    second_len = len_t'(field_pick(second_hot, cand_len));
    second_end_at = (first_hot & second_end) != '0;
    second_last_at = (first_hot & second_last) != '0;
    second_short_at = (first_hot & second_short) != '0;
    second_over_at = (first_hot & second_over) != '0;

    // next start position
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
      at_end_d  = second_end_at;
      at_last_d = second_last_at;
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

    // A low byte is held only when its high byte is not kept, so it is always the last kept byte
    // of the beat (p_held_low_byte), and the steps only decide whether to take it.
    if (!move_first) begin
      hold_low = run_start && lo_kept_first;
    end else if (!move_second) begin
      hold_low = lo_kept_second;
    end else begin
      hold_low = lo_kept_third;
    end
    have_lo_d = (hold_low || (have_lo_q && !move_first)) && !sof && on;
    lo_d = hold_low ? last_byte : lo_q;

    // A length can only be read after the type byte of the message before it, so a pending type
    // never loses its start here (p_pending_start).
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
    check_first = step_check(run_start, start_end, start_last, lo_kept_first, read_first,
                             first_short, first_over);
    check_second = step_check(
      check_first.ok,
      first_end,
      first_last,
      lo_kept_second,
      read_second,
      second_short_at,
      second_over_at
    );
    ok_first = check_first.ok;
    ok_second = check_second.ok;
    short_found = check_first.too_short || check_second.too_short;

    // start after the second length
    stop = check_first.stop || check_second.stop || (check_second.ok && second_end_at);
    trunc_found = check_first.trunc || check_second.trunc
                || (check_second.ok && !second_end_at && second_last_at && lo_kept_third);
  end

  // messages and walk flag
  logic [NUM_MSG_TMPL-1:0] pend_pick;
  logic [NUM_MSG_TMPL-1:0] first_pick;
  logic [NUM_MSG_TMPL-1:0] second_pick;
  logic first_out;
  logic second_out;

  // A pending type byte takes the first slot and shifts this beat's messages up by one. A second
  // length is only read behind the type byte of the first (p_second_slot), so the pending type
  // alone picks the slots.
  always_comb begin
    pend_rel = pstart_q + len_t'(TYPE_BYTE) - offset;
    pend_here = act && !sof && ptype_q && byte_here(pend_rel, keep);
    pend_pick = type_pick(hot_at(pend_rel), lane_pick);
    first_pick = type_pick(type_hot, lane_pick);
    second_pick = type_pick(first_hot, after_pick);
    first_out = ok_first && type_kept_first;
    second_out = ok_second && type_kept_second;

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

    // walk flag and pending type
    ptype_d   = ptype_q && !pend_here;
    if ((ok_first && !type_kept_first) || (ok_second && !type_kept_second)) begin
      ptype_d = 1'b1;
    end

    active_d = (first ? on : active_q) && !stop && !short_found && !trunc_found;
    if (run_start && first && head_empty) begin
      active_d = 1'b0;
    end

    // payload end
    if (first) begin
      end_d = head_end_next;
    end else begin
      end_d = end_step(end_q, end_up, end_down, -signed'((LOW_W + 2)'(beat_bytes)));
    end

    // A new frame, or one that is no feed, clears the walk here rather than in the steps, which
    // read the low byte and pending type from registers, so this late input stays off their path.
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

  // message slots per beat
  property p_message_slots;
    @(posedge clk) disable iff (!rst_n) act |-> !(pend_here && first_out && second_out);
  endproperty
  a_message_slots :
  assert property (p_message_slots)
  else $error("more message types in one beat than walk slots");

  // steps per beat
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

  // positions against the beat offset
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

  // stopped walk
  property p_stopped_walk;
    @(posedge clk) disable iff (!rst_n)
      (act && active_d) |-> ((move_first == ok_first) && (move_second == ok_second));
  endproperty
  a_stopped_walk :
  assert property (p_stopped_walk)
  else $error("walk moved past a length that its stop checks refused");

  // pending type and slots
  property p_pending_start;
    @(posedge clk) disable iff (!rst_n) (act && ptype_q && !pend_here) |-> !move_first;
  endproperty
  a_pending_start :
  assert property (p_pending_start)
  else $error("length read while an earlier type byte still waits");

  property p_second_slot;
    @(posedge clk) disable iff (!rst_n) (act && move_second) |-> type_kept_first;
  endproperty
  a_second_slot :
  assert property (p_second_slot)
  else $error("second length read without the type byte of the first");

  // held low byte
  logic [7:0] lo_seen;
  always_comb begin
    if (!move_first) begin
      lo_seen = byte_pick(start_lane, data);
    end else if (!move_second) begin
      lo_seen = byte_pick(first_hot, after_lo);
    end else begin
      lo_seen = byte_pick(second_hot, after_lo);
    end
  end

  property p_held_low_byte;
    @(posedge clk) disable iff (!rst_n) (act && hold_low) |-> (lo_seen == last_byte);
  endproperty
  a_held_low_byte :
  assert property (p_held_low_byte)
  else $error("held low byte is not the last kept byte of the beat");

  property p_held_low_lane;
    @(posedge clk) disable iff (!rst_n) (act && run_start && have_lo_q) |-> (start_rel == '1);
  endproperty
  a_held_low_lane :
  assert property (p_held_low_lane)
  else $error("held low byte with the next start inside the beat");

  // payload end
  end_t head_end_at;
  assign head_end_at = {first_room[ROOM_W-1], first_room} + end_t'(head_rel);

  property p_end_step;
    @(posedge clk) disable iff (!rst_n)
      (act && first && on && !sof) |-> (end_d == head_end_at - end_t'(beat_bytes));
  endproperty
  a_end_step :
  assert property (p_end_step)
  else $error("payload end of the first beat out of step with the room after the packet header");

  property p_end_offset;
    @(posedge clk) disable iff (!rst_n)
      (act && !first) |-> (len_t'(end_q[LEN_W-1:0]) == bound - offset);
  endproperty
  a_end_offset :
  assert property (p_end_offset)
  else $error("registered payload end out of step with the beat offset");

  // end flags
  logic [IDX_W-1:0] hot_lane;
  end_t start_pos;
  assign hot_lane  = lane_of(first_hot);
  assign start_pos = end_t'(hot_lane) - end_t'(1);

  property p_end_flags;
    @(posedge clk) disable iff (!rst_n)
      (act && started_q && active_q && (first_hot != '0))
      |-> ((at_end_q == (end_q == start_pos))
           && (at_last_q == (end_q == start_pos + end_t'(1))));
  endproperty
  a_end_flags :
  assert property (p_end_flags)
  else $error("registered end flags out of step with the payload end");

  // offset 8 from the parser
  property p_head_next;
    @(posedge clk) disable iff (!rst_n) act |-> (head_hot == hot_at(
        head_next + len_t'(LEN_HI_BYTE)
    ));
  endproperty
  a_head_next :
  assert property (p_head_next)
  else $error("lane of payload offset 8 out of step with its position");

  // offset 8 once started
  property p_head_moves;
    @(posedge clk) disable iff (!rst_n)
      (act && !sof && first && on)
      |-> ((head_next == head_rel - len_t'(beat_bytes))
           && (head_hot == hot_after(
        head_rel, beat_bytes, len_t'(LEN_HI_BYTE)
    )));
  endproperty
  a_head_moves :
  assert property (p_head_moves)
  else $error("payload offset 8 moved by other than the byte count after the walk started");

  property p_first_position;
    @(posedge clk) disable iff (!rst_n)
      act |-> ((head_rel == len_t'(FEED_HDR) - offset)
               && (head_lane == hot_at(
        head_rel + len_t'(LEN_HI_BYTE)
    )));
  endproperty
  a_first_position :
  assert property (p_first_position)
  else $error("registered start of the walk out of step with the payload offset");

  // UDP length and room
  property p_head_len;
    @(posedge clk) disable iff (!rst_n)
      (act && !sof && first && on)
      |-> ((head_len > field_t'(FIRST_MSG + HEAD_ROOM_MAX)) ? (first_room == room_t'(HEAD_ROOM_MAX))
           : (head_len < field_t'(UDP_HDR)) ? (first_room == -room_t'(FEED_HDR))
           : (first_room == room_t'(head_len - field_t'(FIRST_MSG))));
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

  // first beat checks
  logic room_over;
  logic room_end;
  logic room_last;
  assign room_over = runs_over(first_len, first_room);
  assign room_end  = first_len == field_t'(first_room[LEN_W-1:0]);
  assign room_last = first_len + field_t'(1) == field_t'(first_room);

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

  // UDP length in first beat
  property p_first_steps;
    @(posedge clk) disable iff (!rst_n)
      (act && !sof && first && on) |-> ((head_rel - len_t'(HEAD_GAP)) < len_t'(BEAT_BYTES));
  endproperty
  a_first_steps :
  assert property (p_first_steps)
  else $error("first walk beat without the low byte of the UDP length");

  // early walk flag
  property p_early_start;
    @(posedge clk) disable iff (!rst_n)
      (act && !sof && first && (on != on_early)) |-> (on_early && ((keep & lanes_from(
        head_rel - len_t'(HEAD_GAP)
    )) == '0));
  endproperty
  a_early_start :
  assert property (p_early_start)
  else $error("registered walk flag differs where the walk has kept lanes");

  // parameter checks
  if ((STEPS > 1) && (HEAD_GAP + MSG_MIN < BEAT_BYTES)) begin : g_first_steps_check
    $error("a second length prefix can share the first walk beat");
  end

  if (MSG_SLOTS != 2) begin : g_slots_check
    $error("the walk gives two message slots per beat");
  end

  if (STEPS > 2) begin : g_steps_check
    $error("the walk reads at most two length prefixes per beat");
  end

endmodule
