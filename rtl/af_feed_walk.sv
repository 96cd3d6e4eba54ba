// Feed message walk: follows the length prefixes of a UDP payload from payload offset 8
//
// Each step reads one length prefix in the beat and moves the next start on by it, and a message
// whose type byte is in the beat is given out with its start and length. A length split over two
// beats keeps its low byte, and a type byte that falls in a later beat than its length waits
// there. A short length, or a message or length field that runs past the payload end, stops the
// walk for the rest of the frame. Each length is worked out for every lane at once, and the
// registered position or the previous length picks one, so the beat's data meets only adds,
// compares and picks.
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
    input  logic [           LEN_W-1:0]                   pay_len,
    input  logic [             LEN_W:0]                   first_room,
    input  logic [           LEN_W-1:0]                   offset,
    input  logic [           LEN_W-1:0]                   head_rel,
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
  localparam int unsigned ROOM_W = LEN_W + 1;
  localparam logic [BEAT_BYTES-1:0] LANE_0 = 1;

  typedef logic [LEN_W-1:0] len_t;
  typedef logic [ROOM_W-1:0] room_t;

  function automatic logic byte_here(input len_t rel, input logic [BEAT_BYTES-1:0] keep_bits);
    return (rel < len_t'(BEAT_BYTES)) && keep_bits[rel[IDX_W-1:0]];
  endfunction

  // the length runs past the payload end, with a negative room when the start is already past it
  function automatic logic runs_over(input logic [15:0] length, input room_t room);
    return room[ROOM_W-1] || (length > 16'(room[LEN_W-1:0]));
  endfunction

  // Position of the next start after a length read in the beat, or BEAT_BYTES when it is past the
  // beat. A length is only read with its start in [-1, BEAT_BYTES - 2], so a narrow add suffices.
  function automatic len_t skip(input logic [IDX_W:0] rel, input logic [15:0] length);
    logic [IDX_W+2:0] sum;
    sum = {{2{rel[IDX_W]}}, rel} + (IDX_W + 3)'(length[IDX_W:0]);
    if ((length[15:IDX_W+1] != '0) || (sum >= (IDX_W + 3)'(BEAT_BYTES))) begin
      return len_t'(BEAT_BYTES);
    end
    return len_t'(sum[IDX_W-1:0]);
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
  room_t room_q;

  logic first;
  logic run_start;
  len_t bound;
  len_t start_next;
  len_t start_rel;
  logic active_d;
  len_t next_d;
  logic have_lo_d;
  logic [7:0] lo_d;
  logic ptype_d;
  len_t pstart_d;
  len_t plen_d;
  len_t rel_d;
  logic [BEAT_BYTES-1:0] hot_d;
  room_t room_d;
  logic overflow;

  // With 8-byte beats the first length prefix is always at least one beat after the UDP length,
  // so a single-step walk does nothing in its first beat and then works from its own registers
  // alone. This keeps the UDP length bytes and the start select off the walk path.
  always_comb begin
    first = !started_q;
    if (STEPS == 1) begin
      run_start = act && !sof && started_q && active_q;
      bound = pay_len_q;
      start_next = next_q;
      start_rel = rel_q;
    end else begin
      run_start = act && !sof && (first ? on : active_q);
      bound = first ? pay_len : pay_len_q;
      start_next = first ? len_t'(FEED_HDR) : next_q;
      start_rel = first ? head_rel : rel_q;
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
  len_t [BEAT_BYTES-1:0] cand_next;
  len_t [BEAT_BYTES-1:0] cand_rel;
  len_t [BEAT_BYTES-1:0] cand_near;
  logic [BEAT_BYTES-1:0][BEAT_BYTES-1:0] cand_lo_hot;
  logic [BEAT_BYTES-1:0][BEAT_BYTES-1:0] cand_hi_hot;
  logic [BEAT_BYTES-1:0][BEAT_BYTES-1:0] cand_type_hot;
  logic [BEAT_BYTES-1:0][NUM_MSG_TMPL-1:0] lane_pick;
  room_t room_start;
  room_t room_start_less;
  logic [15:0] first_len;
  logic first_short;
  logic first_over;
  logic first_end;
  logic first_last;
  len_t first_next;
  len_t first_rel;

  always_comb begin
    // Once started, the walk keeps its room before the payload end and the lane of its next
    // length high byte in registers, so the pick needs no compare of the position. Lane 0 takes a
    // low byte held from the previous beat.
    if (STEPS == 1 || !first) begin
      room_start = room_q;
    end else begin
      room_start = first_room;
    end
    room_start_less = room_start - room_t'(1);

    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      if (STEPS == 1 || !first) begin
        first_hot[j] = hot_q[j];
      end else begin
        first_hot[j] = head_lane[j];
      end
      cand_len[j] = {data[j], (j == 0) ? lo_q : data[(j+int'(BEAT_BYTES)-1)%int'(BEAT_BYTES)]};
      cand_short[j] = cand_len[j] < 16'(MSG_MIN);
      cand_over[j] = runs_over(cand_len[j], room_start);
      cand_end[j] = cand_len[j] == 16'(room_start[LEN_W-1:0]);
      cand_last[j] = cand_len[j] == 16'(room_start_less[LEN_W-1:0]);
      cand_next[j] = start_next + len_t'(cand_len[j]);
      cand_rel[j] = (len_t'(j) - len_t'(1) - len_t'(beat_bytes)) + len_t'(cand_len[j]);
      cand_near[j] = skip((IDX_W + 1)'(unsigned'(j) - 1), cand_len[j]);
      cand_lo_hot[j] = hot_at(cand_near[j]);
      cand_hi_hot[j] = hot_at(cand_near[j] + len_t'(1));
      cand_type_hot[j] = hot_at(cand_near[j] + len_t'(2));
      lane_pick[j] = pick_of(data[j]);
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
      first_rel   = first_rel | (first_hot[j] ? cand_rel[j] : '0);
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

  function automatic logic [BEAT_BYTES-1:0] lanes_pick(
      input logic [BEAT_BYTES-1:0] lanes, input logic [BEAT_BYTES-1:0][BEAT_BYTES-1:0] hots);
    lanes_pick = '0;
    for (int j = 0; j < int'(BEAT_BYTES); j++) begin
      lanes_pick = lanes_pick | (lanes[j] ? hots[j] : '0);
    end
  endfunction

  // Positions are kept relative to the beat, so a second length in the same beat needs only an
  // add of the first length and no new subtract. Within the beat the next start is carried as
  // one-hot lanes of its low, high and type bytes, which after a length come from the lane
  // candidates, so a second length costs picks rather than byte selects by a computed index.
  always_comb begin
    logic run;
    len_t rel;
    logic [BEAT_BYTES-1:0] lo_hot;
    logic [BEAT_BYTES-1:0] hi_hot;
    logic [BEAT_BYTES-1:0] type_hot;
    room_t room;
    room_t room_less;
    logic at_end;
    logic at_last;
    logic [15:0] length;
    logic is_short;
    logic is_over;
    logic low_ok;
    int unsigned slot;

    active_d = first ? on : active_q;
    next_d = start_next;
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
    lo_hot = hot_at(start_rel);
    hi_hot = first_hot;
    type_hot = hot_at(start_rel + len_t'(2));
    // the next beat starts where this one ends, since only a start of frame leaves a gap
    rel_d = start_rel - len_t'(beat_bytes);
    hot_d = hot_after(start_rel, beat_bytes);
    room = room_start;
    room_less = room_start_less;
    at_end = room == room_t'(0);
    at_last = room == room_t'(1);
    for (int step = 0; step < int'(STEPS); step++) begin
      low_ok = have_lo_d || ((lo_hot & keep) != '0);
      if (run) begin
        if (at_end) begin
          active_d = 1'b0;
          run = 1'b0;
        end else if (at_last) begin
          if ((lo_hot & keep) != '0) begin
            msg_trunc = 1'b1;
            active_d  = 1'b0;
          end
          run = 1'b0;
        end else if (low_ok && ((hi_hot & keep) != '0)) begin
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
            is_short = (hi_hot & cand_short) != '0;
            is_over  = runs_over(length, room);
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
            if ((type_hot & keep) != '0) begin
              overflow = slot >= MSG_SLOTS;
              msg_valid[slot] = 1'b1;
              msg_start[slot] = next_d;
              msg_len[slot] = len_t'(length);
              msg_pick[slot] = type_pick(type_hot, lane_pick);
              slot = slot + 1;
            end else begin
              ptype_d  = 1'b1;
              pstart_d = next_d;
              plen_d   = len_t'(length);
            end
            if (step == 0) begin
              next_d  = first_next;
              rel_d   = first_rel;
              hot_d   = hot_after(start_rel + len_t'(first_len), beat_bytes);
              at_end  = first_end;
              at_last = first_last;
            end else begin
              next_d  = next_d + len_t'(length);
              rel_d   = rel_d + len_t'(length);
              hot_d   = hot_of(rel_d);
              at_end  = length == 16'(room[LEN_W-1:0]);
              at_last = length == 16'(room_less[LEN_W-1:0]);
            end
            lo_hot = lanes_pick(hi_hot, cand_lo_hot);
            type_hot = lanes_pick(hi_hot, cand_type_hot);
            hi_hot = lanes_pick(hi_hot, cand_hi_hot);
            room = room - room_t'({1'b0, len_t'(length)});
            room_less = room_less - room_t'({1'b0, len_t'(length)});
          end
        end else begin
          if ((lo_hot & keep) != '0) begin
            have_lo_d = 1'b1;
            lo_d = byte_pick(lo_hot, data);
          end
          run = 1'b0;
        end
      end
    end

    // the next start can still fall in this beat with its length split over two beats
    if (run) begin
      if (at_end) begin
        active_d = 1'b0;
      end else if ((lo_hot & keep) != '0) begin
        if (at_last) begin
          msg_trunc = 1'b1;
          active_d  = 1'b0;
        end else begin
          have_lo_d = 1'b1;
          lo_d = byte_pick(lo_hot, data);
        end
      end
    end

    room_d = room;

    // a single-step walk loads its first start here
    if (STEPS == 1 && first) begin
      next_d = len_t'(FEED_HDR);
      rel_d  = head_rel - len_t'(beat_bytes);
      hot_d  = hot_after(head_rel, beat_bytes);
      room_d = first_room;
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
      room_q <= '0;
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
      room_q <= room_d;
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

  // the first step takes a held low byte only from lane -1
  property p_held_low_lane;
    @(posedge clk) disable iff (!rst_n) (act && run_start && have_lo_q) |-> (start_rel == '1);
  endproperty
  a_held_low_lane :
  assert property (p_held_low_lane)
  else $error("held low byte with the next start inside the beat");

  property p_room;
    @(posedge clk) disable iff (!rst_n)
      (act && !first) |-> (room_start == room_t'({1'b0, bound}) - room_t'({1'b0, start_next}));
  endproperty
  a_room :
  assert property (p_room)
  else $error("room before the payload end out of step with the next start");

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

  property p_first_beat_empty;
    @(posedge clk) disable iff (!rst_n) (act && !sof && first && on && (STEPS == 1)) |-> !byte_here(
        len_t'(FEED_HDR) - offset, keep
    );
  endproperty
  a_first_beat_empty :
  assert property (p_first_beat_empty)
  else $error("payload byte 8 in the first walk beat needs STEPS of 2");

endmodule
