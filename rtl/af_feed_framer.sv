// The feed framer checks the packet header of each feed frame, tracks the sequence number of every
// channel and turns each matched message into a trigger table lookup. The walk gives a message's
// start, length and template in the beat that holds its type byte, and we register the field
// positions there, so each field byte is taken from the previous beat, the current beat or the
// bytes held so far, and the lookup leaves in the beat that holds the last field byte. A frame's
// header is kept per frame ID until its verdict, and only a pass moves its channel's expected
// sequence number.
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

  // beat sizes
  localparam int unsigned BLOCK_BYTES = PAYLOAD_W / 8;
  localparam int unsigned IDX_W = $clog2(BEAT_BYTES);
  localparam int unsigned BLOCK_IDX_W = $clog2(BLOCK_BYTES);
  localparam int unsigned SLOT_W = IDX_W - BLOCK_IDX_W;
  localparam int unsigned CHAN_W = $clog2(NUM_CHANNELS);

  // packet header layout
  localparam int unsigned FEED_HDR = 8;
  localparam int unsigned HDR_CHANNEL = 0;
  localparam int unsigned HDR_COUNT = 2;
  localparam int unsigned HDR_SEQ = 4;
  localparam int unsigned COUNT_BYTES = 2;
  localparam int unsigned SEQ_BYTES = 4;
  localparam int unsigned SEQ_W = 8 * SEQ_BYTES;

  // message fields
  localparam int unsigned INSTR_BYTES = 4;
  localparam int unsigned PRICE_BYTES = 8;
  localparam int unsigned QTY_BYTES = 4;
  localparam int unsigned TMPL_OFF_W = 8;
  localparam int unsigned OFF_W = TMPL_OFF_W + 1;

  typedef logic [LEN_W-1:0] len_t;

  typedef struct packed {
    logic [BEAT_BYTES-1:0][7:0] data;
    logic [BEAT_BYTES-1:0] keep;
    len_t offset;
  } beat_bytes_t;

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

  // current and previous beat
  logic prev_valid_q;
  logic [BEAT_BYTES-1:0][7:0] prev_data_q;
  logic [BEAT_BYTES-1:0] prev_keep_q;
  len_t prev_offset_q;
  beat_bytes_t current_beat;
  beat_bytes_t previous_beat;

  assign current_beat  = '{data: walk.data, keep: walk.keep, offset: walk.offset};
  assign previous_beat = '{data: prev_data_q, keep: prev_keep_q, offset: prev_offset_q};

  // packet header
  logic [FEED_HDR-1:0][7:0] hdr_q;
  logic hdr_flagged_q;
  logic chan_known_q;
  logic [FEED_HDR-1:0][7:0] hdr;
  logic chan_known;
  logic chan_ok;
  logic hdr_ok;
  logic hdr_bad;
  logic hdr_done;

  always_comb begin
    for (int c = 0; c < int'(FEED_HDR); c++) begin
      hdr[c] = byte_here(len_t'(c), walk.offset, walk.keep) ?
          byte_at(len_t'(c), walk.offset, walk.data) : hdr_q[c];
    end
    chan_known = byte_here(len_t'(HDR_CHANNEL), walk.offset, walk.keep) ||
        (chan_known_q && !walk.sof);
    chan_ok = hdr[HDR_CHANNEL] < 8'(NUM_CHANNELS);
    hdr_ok = walk.valid && walk.feed && (walk.pay_len >= len_t'(FEED_HDR)) && chan_known && chan_ok;
    hdr_bad = walk.valid && walk.feed && !(hdr_flagged_q && !walk.sof)
            && ((walk.pay_len < len_t'(FEED_HDR)) || (chan_known && !chan_ok));
    hdr_done = hdr_ok && byte_here(len_t'(FEED_HDR - 1), walk.offset, walk.keep);
  end

  // template ends
  logic [NUM_MSG_TMPL-1:0][OFF_W-1:0] tmpl_end;
  logic [NUM_MSG_TMPL-1:0][OFF_W-1:0] tmpl_end_q;
  logic [NUM_MSG_TMPL-1:0][OFF_W-1:0] tmpl_last_q;
  logic [NUM_MSG_TMPL-1:0][TMPL_OFF_W-1:0] tmpl_instr_q;
  logic [NUM_MSG_TMPL-1:0][TMPL_OFF_W-1:0] tmpl_price_q;
  logic [NUM_MSG_TMPL-1:0][TMPL_OFF_W-1:0] tmpl_qty_q;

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

  // template fit and pick
  logic [SLOTS-1:0] overrun_at;
  logic overrun;
  logic new_pend;
  len_t new_instr;
  len_t new_price;
  len_t new_qty;
  len_t new_last;

  always_comb begin
    new_pend  = 1'b0;
    new_instr = '0;
    new_price = '0;
    new_qty   = '0;
    new_last  = '0;
    overrun   = 1'b0;
    for (int slot = 0; slot < int'(SLOTS); slot++) begin
      logic [NUM_MSG_TMPL-1:0] pick;
      logic [NUM_MSG_TMPL-1:0] fits;
      logic taken;
      logic [TMPL_OFF_W-1:0] instr_off;
      logic [TMPL_OFF_W-1:0] price_off;
      logic [TMPL_OFF_W-1:0] qty_off;
      logic [OFF_W-1:0] last_off;
      pick  = walk.msg_pick[slot];
      taken = pick != '0;
      for (int m = 0; m < int'(NUM_MSG_TMPL); m++) begin
        fits[m] = len_t'(tmpl_end_q[m]) <= walk.msg_len[slot];
      end
      overrun_at[slot] = walk.msg_valid[slot] && taken && ((pick & fits) == '0);

      instr_off = '0;
      price_off = '0;
      qty_off = '0;
      last_off = '0;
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
  logic [INSTR_BYTES-1:0][7:0] instr_q;
  logic [PRICE_BYTES-1:0][7:0] price_q;
  logic [QTY_BYTES-1:0][7:0] qty_q;
  logic [INSTR_BYTES-1:0][7:0] instr;
  logic [PRICE_BYTES-1:0][7:0] price;
  logic [QTY_BYTES-1:0][7:0] qty;

  function automatic logic [7:0] gather(input len_t position, input logic [7:0] held,
                                        input beat_bytes_t current, input logic prev_valid,
                                        input beat_bytes_t previous);
    if (byte_here(position, current.offset, current.keep)) begin
      return byte_at(position, current.offset, current.data);
    end else if (prev_valid && byte_here(position, previous.offset, previous.keep)) begin
      return byte_at(position, previous.offset, previous.data);
    end
    return held;
  endfunction

  always_comb begin
    for (int j = 0; j < int'(INSTR_BYTES); j++) begin
      instr[j] =
          gather(instr_pos_q + len_t'(j), instr_q[j], current_beat, prev_valid_q, previous_beat);
    end
    for (int j = 0; j < int'(PRICE_BYTES); j++) begin
      price[j] =
          gather(price_pos_q + len_t'(j), price_q[j], current_beat, prev_valid_q, previous_beat);
    end
    for (int j = 0; j < int'(QTY_BYTES); j++) begin
      qty[j] = gather(qty_pos_q + len_t'(j), qty_q[j], current_beat, prev_valid_q, previous_beat);
    end
  end

  // lookup
  logic fire_lookup;
  logic [31:0] instr_word;
  logic [SLOT_W-1:0] last_slot;

  always_comb begin
    fire_lookup = pend_q && !walk.sof && hdr_ok && byte_here(last_pos_q, walk.offset, walk.keep);
    instr_word = 32'(instr);
    last_slot = SLOT_W'((last_pos_q - walk.offset) >> BLOCK_IDX_W);
    lookup = '0;
    lookup.valid = fire_lookup;
    lookup.fid = walk.fid;
    lookup.set = instr_word[SET_W-1:0] ^ instr_word[2*SET_W-1:SET_W]
               ^ instr_word[3*SET_W-1:2*SET_W] ^ SET_W'(instr_word[31:3*SET_W]);
    lookup.instr = instr_word;
    lookup.price = signed'(64'(price));
    lookup.qty = 32'(qty);
    lookup.stamp = walk.stamp[last_slot];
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

  // frame headers by ID and channel state
  logic [NUM_FIDS-1:0] held_valid_q;
  logic [NUM_FIDS-1:0][CHAN_W-1:0] held_chan_q;
  logic [NUM_FIDS-1:0][SEQ_W-1:0] held_seq_q;
  logic [NUM_FIDS-1:0][SEQ_W-1:0] held_next_q;
  logic [NUM_CHANNELS-1:0][SEQ_W-1:0] expected_q;
  logic [NUM_CHANNELS-1:0] known_q;

  logic next_pend_q;
  logic [FID_W-1:0] next_fid_q;
  logic [SEQ_W-1:0] next_sum;

  // pass and commit
  logic pass;
  logic [SEQ_W-1:0] pass_next;
  logic [CHAN_W-1:0] pass_chan;
  logic [SEQ_W-1:0] pass_expected;
  logic pass_q;
  logic [CHAN_W-1:0] pass_chan_q;
  logic [SEQ_W-1:0] pass_seq_q;
  logic [SEQ_W-1:0] pass_next_q;
  logic [SEQ_W-1:0] pass_expected_q;

  logic commit;
  logic [CHAN_W-1:0] commit_chan;
  logic [SEQ_W-1:0] commit_expected;
  logic [SEQ_W-1:0] seq_diff;
  logic [SEQ_W-1:0] next_diff;
  logic seq_gap;
  logic seq_dup;
  logic seq_advance;

  // The sequence number after the frame is added from the held header in the cycle after the
  // header completes, and a pass in that cycle takes the sum directly.
  always_comb begin
    next_sum  = SEQ_W'(hdr_q[HDR_SEQ+:SEQ_BYTES]) + SEQ_W'(hdr_q[HDR_COUNT+:COUNT_BYTES]);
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

  // serial-number compare
  always_comb begin
    commit = pass_q;
    commit_chan = pass_chan_q;
    commit_expected = pass_expected_q;
    seq_diff = pass_seq_q - commit_expected;
    next_diff = pass_next_q - commit_expected;
    seq_gap = commit && known_q[commit_chan] && !seq_diff[SEQ_W-1] && (seq_diff != '0);
    seq_dup = commit && known_q[commit_chan] && seq_diff[SEQ_W-1];
    seq_advance = !known_q[commit_chan] || (!next_diff[SEQ_W-1] && (next_diff != '0));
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
        held_chan_q[walk.fid]  <= CHAN_W'(hdr[HDR_CHANNEL]);
        held_seq_q[walk.fid]   <= SEQ_W'(hdr[HDR_SEQ+:SEQ_BYTES]);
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
  logic overrun_both_q;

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
  property p_lookup_header_held;
    @(posedge clk) disable iff (!rst_n) lookup.valid |-> held_valid_q[lookup.fid];
  endproperty
  a_lookup_header_held :
  assert property (p_lookup_header_held)
  else $error("lookup for a frame whose packet header is not held");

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

  // The pick ORs the template offsets together, so the walk must give at most one template.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_pick_check
    property p_pick_one_hot;
      @(posedge clk) disable iff (!rst_n) walk.msg_valid[slot] |-> $onehot0(
          walk.msg_pick[slot]
      );
    endproperty
    a_pick_one_hot :
    assert property (p_pick_one_hot)
    else $error("walk picked more than one template for a message");
  end

  property p_messages_in_beat;
    @(posedge clk) disable iff (!rst_n) (walk.msg_valid != '0) |-> walk.valid;
  endproperty
  a_messages_in_beat :
  assert property (p_messages_in_beat)
  else $error("walk message outside a beat");

endmodule
