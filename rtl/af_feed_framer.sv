// Feed framer: packet header, sequence tracking, message template match and field extraction
//
// The walk gives each message's start, length and matching template in the beat that holds its
// type byte. We register the field positions there, so the fields are gathered from the
// previous beat, the current beat and the bytes held so far, and the lookup leaves in the beat
// that holds the last field byte. A feed frame's header is kept per frame ID until its verdict,
// and only a pass moves the channel's expected sequence number.
module af_feed_framer
  import af_pkg::*;
#(
    parameter type cfg_t = af_pkg::af_dp_cfg_t,
    parameter type walk_t = af_pkg::af_walk_t,
    parameter type vbc_t = af_pkg::af_vbc_t,
    parameter type lookup_t = af_pkg::af_lookup_t
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  cfg_t                                cfg,
    input  logic                                cnt_clear,
    input  walk_t                               walk,
    input  vbc_t                                vbc,
    output lookup_t                             lookup,
    output logic       [NUM_CHANNELS-1:0][31:0] seq_expected,
    output logic       [NUM_CHANNELS-1:0]       seq_valid,
    output af_events_t                          events,
    output af_events_t                          events_second
);

  localparam int unsigned IDX_W = $clog2(BEAT_BYTES);
  localparam int unsigned SLOTS_W = BEAT_BYTES / 8;
  localparam int unsigned CHAN_W = $clog2(NUM_CHANNELS);
  localparam int unsigned FEED_HDR = 8;
  localparam int unsigned INSTR_BYTES = 4;
  localparam int unsigned PRICE_BYTES = 8;
  localparam int unsigned QTY_BYTES = 4;
  localparam int unsigned OFF_W = 9;

  typedef logic [LEN_W-1:0] len_t;

  function automatic logic byte_here(input len_t position, input len_t offset,
                                     input logic [BEAT_BYTES-1:0] keep_bits);
    len_t rel;
    rel = position - offset;
    return (rel < len_t'(BEAT_BYTES)) && keep_bits[rel[IDX_W-1:0]];
  endfunction

  function automatic logic [7:0] byte_at(input len_t position, input len_t offset,
                                         input logic [BEAT_BYTES-1:0][7:0] data);
    logic [IDX_W-1:0] index;
    index = IDX_W'(position - offset);
    return data[index];
  endfunction

  // packet header
  logic [FEED_HDR-1:0][7:0] hdr_q;
  logic hdr_flagged_q;
  logic chan_known_q;
  logic [FEED_HDR-1:0][7:0] hdr;
  logic chan_known;
  logic hdr_ok;
  logic hdr_bad;
  logic hdr_done;

  always_comb begin
    for (int c = 0; c < int'(FEED_HDR); c++) begin
      hdr[c] = byte_here(len_t'(c), walk.offset, walk.keep) ?
          byte_at(len_t'(c), walk.offset, walk.data) : hdr_q[c];
    end
    chan_known = byte_here('0, walk.offset, walk.keep) || (chan_known_q && !walk.sof);
    hdr_ok = walk.valid && walk.feed && (walk.pay_len >= len_t'(FEED_HDR)) && chan_known
           && (hdr[0] < 8'(NUM_CHANNELS));
    hdr_bad = walk.valid && walk.feed && !(hdr_flagged_q && !walk.sof)
            && ((walk.pay_len < len_t'(FEED_HDR)) || (chan_known && (hdr[0] >= 8'(NUM_CHANNELS))));
    hdr_done = hdr_ok && byte_here(len_t'(FEED_HDR - 1), walk.offset, walk.keep);
  end

  // message template match
  logic [NUM_MSG_TMPL-1:0][OFF_W-1:0] tmpl_end;
  logic [NUM_MSG_TMPL-1:0][OFF_W-1:0] tmpl_end_q;
  logic [NUM_MSG_TMPL-1:0][OFF_W-1:0] tmpl_last_q;
  logic [NUM_MSG_TMPL-1:0][7:0] tmpl_instr_q;
  logic [NUM_MSG_TMPL-1:0][7:0] tmpl_price_q;
  logic [NUM_MSG_TMPL-1:0][7:0] tmpl_qty_q;
  logic new_pend;
  len_t new_instr;
  len_t new_price;
  len_t new_qty;
  len_t new_last;
  logic overrun;

  always_comb begin
    for (int m = 0; m < int'(NUM_MSG_TMPL); m++) begin
      tmpl_end[m] = OFF_W'(cfg.msg_instr_off[m]) + OFF_W'(INSTR_BYTES);
      if (OFF_W'(cfg.msg_price_off[m]) + OFF_W'(PRICE_BYTES) > tmpl_end[m]) begin
        tmpl_end[m] = OFF_W'(cfg.msg_price_off[m]) + OFF_W'(PRICE_BYTES);
      end
      if (OFF_W'(cfg.msg_qty_off[m]) + OFF_W'(QTY_BYTES) > tmpl_end[m]) begin
        tmpl_end[m] = OFF_W'(cfg.msg_qty_off[m]) + OFF_W'(QTY_BYTES);
      end
    end
  end

  // The templates are registered here, so a message meets the same configuration cycle as the
  // type match that the walk made a cycle earlier.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmpl_end_q   <= '0;
      tmpl_last_q  <= '0;
      tmpl_instr_q <= '0;
      tmpl_price_q <= '0;
      tmpl_qty_q   <= '0;
    end else begin
      for (int m = 0; m < int'(NUM_MSG_TMPL); m++) begin
        tmpl_end_q[m]   <= tmpl_end[m];
        tmpl_last_q[m]  <= tmpl_end[m] - 1'b1;
        tmpl_instr_q[m] <= cfg.msg_instr_off[m];
        tmpl_price_q[m] <= cfg.msg_price_off[m];
        tmpl_qty_q[m]   <= cfg.msg_qty_off[m];
      end
    end
  end

  // The walk has already matched the type byte with the templates, so the pick comes straight
  // from a register and each template's fit is checked beside it.
  always_comb begin
    new_pend  = 1'b0;
    new_instr = '0;
    new_price = '0;
    new_qty   = '0;
    new_last  = '0;
    overrun   = 1'b0;
    for (int slot = 0; slot < int'(SLOTS_W); slot++) begin
      logic [NUM_MSG_TMPL-1:0] pick;
      logic [NUM_MSG_TMPL-1:0] fits;
      logic taken;
      logic [7:0] instr_off;
      logic [7:0] price_off;
      logic [7:0] qty_off;
      logic [OFF_W-1:0] last_off;
      pick  = walk.msg_pick[slot];
      taken = pick != '0;
      for (int m = 0; m < int'(NUM_MSG_TMPL); m++) begin
        fits[m] = len_t'(tmpl_end_q[m]) <= walk.msg_len[slot];
      end
      instr_off = '0;
      price_off = '0;
      qty_off   = '0;
      last_off  = '0;
      for (int m = 0; m < int'(NUM_MSG_TMPL); m++) begin
        if (pick[m]) begin
          instr_off = instr_off | tmpl_instr_q[m];
          price_off = price_off | tmpl_price_q[m];
          qty_off   = qty_off | tmpl_qty_q[m];
          last_off  = last_off | tmpl_last_q[m];
        end
      end
      if (hdr_ok && walk.msg_valid[slot] && taken) begin
        if ((pick & fits) == '0) begin
          overrun = 1'b1;
        end else begin
          new_pend  = 1'b1;
          new_instr = walk.msg_start[slot] + len_t'(instr_off);
          new_price = walk.msg_start[slot] + len_t'(price_off);
          new_qty   = walk.msg_start[slot] + len_t'(qty_off);
          new_last  = walk.msg_start[slot] + len_t'(last_off);
        end
      end
    end
  end

  // field gather
  logic pend_q;
  len_t instr_pos_q;
  len_t price_pos_q;
  len_t qty_pos_q;
  len_t last_pos_q;
  logic prev_valid_q;
  logic [BEAT_BYTES-1:0][7:0] prev_data_q;
  logic [BEAT_BYTES-1:0] prev_keep_q;
  len_t prev_offset_q;
  logic [INSTR_BYTES-1:0][7:0] instr_q;
  logic [PRICE_BYTES-1:0][7:0] price_q;
  logic [QTY_BYTES-1:0][7:0] qty_q;
  logic [INSTR_BYTES-1:0][7:0] instr;
  logic [PRICE_BYTES-1:0][7:0] price;
  logic [QTY_BYTES-1:0][7:0] qty;

  function automatic logic [7:0] gather(
      input len_t position, input logic [7:0] held, input len_t offset,
      input logic [BEAT_BYTES-1:0][7:0] data, input logic [BEAT_BYTES-1:0] keep,
      input logic prev_valid, input logic [BEAT_BYTES-1:0][7:0] prev_data,
      input logic [BEAT_BYTES-1:0] prev_keep, input len_t prev_offset);
    if (byte_here(position, offset, keep)) begin
      return byte_at(position, offset, data);
    end else if (prev_valid && byte_here(position, prev_offset, prev_keep)) begin
      return byte_at(position, prev_offset, prev_data);
    end
    return held;
  endfunction

  always_comb begin
    for (int j = 0; j < int'(INSTR_BYTES); j++) begin
      instr[j] = gather(
        instr_pos_q + len_t'(j),
        instr_q[j],
        walk.offset,
        walk.data,
        walk.keep,
        prev_valid_q,
        prev_data_q,
        prev_keep_q,
        prev_offset_q
      );
    end
    for (int j = 0; j < int'(PRICE_BYTES); j++) begin
      price[j] = gather(
        price_pos_q + len_t'(j),
        price_q[j],
        walk.offset,
        walk.data,
        walk.keep,
        prev_valid_q,
        prev_data_q,
        prev_keep_q,
        prev_offset_q
      );
    end
    for (int j = 0; j < int'(QTY_BYTES); j++) begin
      qty[j] = gather(
        qty_pos_q + len_t'(j),
        qty_q[j],
        walk.offset,
        walk.data,
        walk.keep,
        prev_valid_q,
        prev_data_q,
        prev_keep_q,
        prev_offset_q
      );
    end
  end

  // lookup
  logic fire_lookup;
  logic [31:0] instr_word;
  logic [IDX_W-1:0] last_index;

  always_comb begin
    fire_lookup = pend_q && !walk.sof && hdr_ok && byte_here(last_pos_q, walk.offset, walk.keep);
    instr_word = 32'(instr);
    lookup = '0;
    lookup.valid = fire_lookup;
    lookup.fid = walk.fid;
    lookup.set = instr_word[9:0] ^ instr_word[19:10] ^ instr_word[29:20]
               ^ {8'd0, instr_word[31:30]};
    lookup.instr = instr_word;
    lookup.price = signed'(64'(price));
    lookup.qty = 32'(qty);
    last_index = IDX_W'(last_pos_q - walk.offset);
    lookup.stamp = walk.stamp[last_index[IDX_W-1]];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_q <= '0;
      hdr_flagged_q <= 1'b0;
      chan_known_q <= 1'b0;
      pend_q <= 1'b0;
      instr_pos_q <= '0;
      price_pos_q <= '0;
      qty_pos_q <= '0;
      last_pos_q <= '0;
      prev_valid_q <= 1'b0;
      prev_data_q <= '0;
      prev_keep_q <= '0;
      prev_offset_q <= '0;
      instr_q <= '0;
      price_q <= '0;
      qty_q <= '0;
    end else if (walk.valid) begin
      hdr_q <= hdr;
      hdr_flagged_q <= (hdr_flagged_q && !walk.sof) || hdr_bad;
      chan_known_q <= chan_known;
      prev_valid_q <= 1'b1;
      prev_data_q <= walk.data;
      prev_keep_q <= walk.keep;
      prev_offset_q <= walk.offset;
      instr_q <= instr;
      price_q <= price;
      qty_q <= qty;
      if (new_pend) begin
        pend_q <= 1'b1;
        instr_pos_q <= new_instr;
        price_pos_q <= new_price;
        qty_pos_q <= new_qty;
        last_pos_q <= new_last;
      end else if (fire_lookup || walk.sof) begin
        pend_q <= 1'b0;
      end
    end
  end

  // sequence state
  logic [NUM_FIDS-1:0] held_valid_q;
  logic [NUM_FIDS-1:0][CHAN_W-1:0] held_chan_q;
  logic [NUM_FIDS-1:0][31:0] held_seq_q;
  logic [NUM_FIDS-1:0][31:0] held_next_q;
  logic [NUM_CHANNELS-1:0][31:0] expected_q;
  logic [NUM_CHANNELS-1:0] known_q;

  logic next_pend_q;
  logic [FID_W-1:0] next_fid_q;
  logic [31:0] next_sum;

  logic pass;
  logic [31:0] pass_next;
  logic [CHAN_W-1:0] pass_chan;
  logic [31:0] pass_expected;
  logic pass_q;
  logic [CHAN_W-1:0] pass_chan_q;
  logic [31:0] pass_seq_q;
  logic [31:0] pass_next_q;
  logic [31:0] pass_expected_q;

  logic commit;
  logic [CHAN_W-1:0] commit_chan;
  logic [31:0] commit_expected;
  logic [31:0] seq_diff;
  logic [31:0] next_diff;
  logic seq_gap;
  logic seq_dup;
  logic seq_advance;

  // The sequence number after the frame is added from the held header in the cycle after the
  // header completes, and a pass in that cycle takes the sum directly.
  always_comb begin
    next_sum  = {hdr_q[7], hdr_q[6], hdr_q[5], hdr_q[4]} + 32'({hdr_q[3], hdr_q[2]});
    pass      = vbc.valid && vbc.pass && held_valid_q[vbc.fid] && !cnt_clear;
    pass_next = (next_pend_q && (next_fid_q == vbc.fid)) ? next_sum : held_next_q[vbc.fid];
  end

  // A pass reads its frame's header and its channel's expected number in its own cycle and
  // compares them in the next, so the channel select is not in series with the compare and the
  // write that follows. A commit in the same cycle to the same channel writes first, so its value
  // is taken over (p_expected_read). A counter clear blocks the pass of its cycle.
  always_comb begin
    pass_chan = held_chan_q[vbc.fid];
    if (commit && seq_advance && (commit_chan == pass_chan)) begin
      pass_expected = pass_next_q;
    end else begin
      pass_expected = expected_q[pass_chan];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q <= 1'b0;
      pass_chan_q <= '0;
      pass_seq_q <= '0;
      pass_next_q <= '0;
      pass_expected_q <= '0;
    end else begin
      pass_q <= pass;
      pass_chan_q <= pass_chan;
      pass_seq_q <= held_seq_q[vbc.fid];
      pass_next_q <= pass_next;
      pass_expected_q <= pass_expected;
    end
  end

  always_comb begin
    commit = pass_q;
    commit_chan = pass_chan_q;
    commit_expected = pass_expected_q;
    seq_diff = pass_seq_q - commit_expected;
    next_diff = pass_next_q - commit_expected;
    seq_gap = commit && known_q[commit_chan] && !seq_diff[31] && (seq_diff != '0);
    seq_dup = commit && known_q[commit_chan] && seq_diff[31];
    seq_advance = !known_q[commit_chan] || (!next_diff[31] && (next_diff != '0));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= '0;
      held_chan_q  <= '0;
      held_seq_q   <= '0;
      held_next_q  <= '0;
      next_pend_q  <= 1'b0;
      next_fid_q   <= '0;
    end else begin
      next_pend_q <= hdr_done;
      next_fid_q  <= walk.fid;
      if (next_pend_q) begin
        held_next_q[next_fid_q] <= next_sum;
      end
      if (pass) begin
        held_valid_q[vbc.fid] <= 1'b0;
      end
      if (walk.valid && walk.sof) begin
        held_valid_q[walk.fid] <= 1'b0;
      end else if (hdr_done) begin
        held_valid_q[walk.fid] <= 1'b1;
        held_chan_q[walk.fid]  <= CHAN_W'(hdr[0]);
        held_seq_q[walk.fid]   <= {hdr[7], hdr[6], hdr[5], hdr[4]};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q <= '0;
      known_q <= '0;
    end else if (cnt_clear) begin
      expected_q <= '0;
      known_q <= '0;
    end else if (commit) begin
      known_q[commit_chan] <= 1'b1;
      if (seq_advance) begin
        expected_q[commit_chan] <= pass_next_q;
      end
    end
  end

  assign seq_expected = expected_q;
  assign seq_valid = known_q;

  // counter events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events <= '0;
      events[CNT_FEED_HEADER] <= hdr_bad;
      events[CNT_FEED_SHORT] <= hdr_ok && walk.msg_short;
      events[CNT_FEED_TRUNC] <= hdr_ok && walk.msg_trunc;
      events[CNT_FEED_OVERRUN] <= overrun;
      events[CNT_MSG_MATCH] <= fire_lookup;
      events[CNT_SEQ_GAP] <= seq_gap;
      events[CNT_SEQ_DUP] <= seq_dup;
    end
  end

  // Two short matched messages can both overrun in one beat, and each counts. Every other event
  // comes once per beat at most. The header check is taken from the first event's register, so
  // this adds no load to it.
  logic [SLOTS_W-1:0] overrun_at;
  logic overrun_both_q;

  always_comb begin
    for (int slot = 0; slot < int'(SLOTS_W); slot++) begin
      logic [NUM_MSG_TMPL-1:0] fits;
      for (int m = 0; m < int'(NUM_MSG_TMPL); m++) begin
        fits[m] = len_t'(tmpl_end_q[m]) <= walk.msg_len[slot];
      end
      overrun_at[slot] = walk.msg_valid[slot] && (walk.msg_pick[slot] != '0)
                       && ((walk.msg_pick[slot] & fits) == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overrun_both_q <= 1'b0;
    end else begin
      overrun_both_q <= &overrun_at;
    end
  end

  always_comb begin
    events_second = '0;
    events_second[CNT_FEED_OVERRUN] = events[CNT_FEED_OVERRUN] && overrun_both_q;
  end

  // checks
  property p_lookup_in_beat;
    @(posedge clk) disable iff (!rst_n) lookup.valid |-> walk.valid && walk.feed;
  endproperty
  a_lookup_in_beat :
  assert property (p_lookup_in_beat)
  else $error("lookup without a feed beat");

  // a second message matched before the first has its lookup would need two lookups later
  property p_one_lookup;
    @(posedge clk) disable iff (!rst_n) (walk.valid && pend_q && new_pend) |-> fire_lookup;
  endproperty
  a_one_lookup :
  assert property (p_one_lookup)
  else $error("message matched while an earlier one still waits for its lookup");

  property p_expected_read;
    @(posedge clk) disable iff (!rst_n) commit |-> (commit_expected == expected_q[commit_chan]);
  endproperty
  a_expected_read :
  assert property (p_expected_read)
  else $error("expected number read at the pass out of step with the channel state");

  property p_messages_in_beat;
    @(posedge clk) disable iff (!rst_n) (walk.msg_valid != '0) |-> walk.valid;
  endproperty
  a_messages_in_beat :
  assert property (p_messages_in_beat)
  else $error("walk message outside a beat");

endmodule
