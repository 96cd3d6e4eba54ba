// Unit testbench for the frame parser and the feed framer
module tb_parser_feed;
  import af_pkg::*;
  import af_pf_model_pkg::*;

  localparam int unsigned VERDICT_DELAY = 3;

  logic clk;
  logic rst_n;
  af_dp_cfg_t cfg;
  af_beat_t beat;
  af_pbeat_t pbeat;
  af_parse_evt_t parse_evt;
  af_rx_live_t live;
  af_walk_t walk;
  af_events_t ev_parser;
  af_events_t ev_parser_second;
  af_events_t ev_feed;
  af_events_t ev_feed_second;
  logic cnt_clear;
  af_vbc_t vbc;
  af_lookup_t lookup;
  logic [NUM_CHANNELS-1:0][31:0] seq_expected;
  logic [NUM_CHANNELS-1:0] seq_valid;

  // 16-byte beats as in 40GBASE-R, or 8-byte beats with the walk of either width
`ifdef PF_BEAT16
  localparam int unsigned BEAT_WIDTH = 16;
  localparam int unsigned WALK_STEPS = 2;
`elsif PF_WALK2
  localparam int unsigned BEAT_WIDTH = 8;
  localparam int unsigned WALK_STEPS = 2;
`else
  localparam int unsigned BEAT_WIDTH = 8;
  localparam int unsigned WALK_STEPS = 1;
`endif

  af_frame_parser #(
      .WALK_STEPS(WALK_STEPS)
  ) u_parser (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .beat         (beat),
      .pbeat        (pbeat),
      .parse_evt    (parse_evt),
      .live         (live),
      .walk         (walk),
      .events       (ev_parser),
      .events_second(ev_parser_second)
  );

  af_feed_framer u_framer (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .cnt_clear    (cnt_clear),
      .walk         (walk),
      .vbc          (vbc),
      .lookup       (lookup),
      .seq_expected (seq_expected),
      .seq_valid    (seq_valid),
      .events       (ev_feed),
      .events_second(ev_feed_second)
  );

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  // run state
  string test_name;
  int variant;
  int beat_bytes;
  int gap_percent;
  longint cycle;
  longint cycle_limit;
  int errors;
  pf_model model;
  bit group_toggle;

  task automatic fail(string text);
    errors++;
    $error("%0d: %s", cycle, text);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) begin
      $error("watchdog: no finish after %0d cycles", cycle);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // frames in flight

  // how the stream driver ends a frame: terminate, the next frame's start, or an idle block
  typedef enum int {
    END_TERM,
    END_START,
    END_CTRL
  } end_e;

  class tb_frame;
    bytes_t bytes;
    bit pcs_err;
    bit fcs_bad;
    int sof_idx;
    int index;
    pf_result res;
    int stamp_of[$];
    bit done_seen;
    af_cause_t bad_union = '0;
    bit expect_pass;
    int pbeat_bytes;
    int pbeat_ends;
    // stream driver: lane of the first byte, the end, the data blocks sent before an early end,
    // an invalid data block, idle blocks before the start and slot choices for directed beats
    int sof_lane;
    end_e end_kind = END_TERM;
    int cut_blocks = -1;
    int bad_block = -1;
    int idles;
    bit start_slot0;
    bit first_slot0;
    bit end_slot0;
    bit end_in_close;
    int live_kept;
    bit live_closed;
    // group decision seen at the ports while the group changes under the frames
    int feed_seen;
    int lookups_seen;
  endclass

  tb_frame frames[$];
  int frames_sent;
  int allocs;
  pf_lookup_t lookups_expected[$];
  int lookup_fid[$];
  int lookup_frame[$];

  // counters from the design and from the model
  int ev_count[NUM_COUNTERS];
  int exp_count[NUM_COUNTERS];

  // ---------------------------------------------------------------------------------------------
  // frame builders

  function automatic void put16(ref bytes_t b, input int value);
    b.push_back(8'(value >> 8));
    b.push_back(8'(value));
  endfunction

  function automatic void put16le(ref bytes_t b, input int value);
    b.push_back(8'(value));
    b.push_back(8'(value >> 8));
  endfunction

  function automatic void put32(ref bytes_t b, input bit [31:0] value);
    for (int i = 3; i >= 0; i--) b.push_back(value[8*i+:8]);
  endfunction

  function automatic void put32le(ref bytes_t b, input bit [31:0] value);
    for (int i = 0; i < 4; i++) b.push_back(value[8*i+:8]);
  endfunction

  function automatic void put_random(ref bytes_t b, input int count);
    for (int i = 0; i < count; i++) b.push_back(8'($urandom));
  endfunction

  typedef struct {
    int tags;
    bit [15:0] ether_type;
    bit pre_tag_pad;
    int extra;
  } l2_opt_t;

  // Ethernet frame around an L3 packet, padded and with four FCS bytes
  function automatic bytes_t make_frame(l2_opt_t opt, bytes_t l3);
    bytes_t b;
    int pad_to;
    put_random(b, 12);
    for (int t = 0; t < opt.tags; t++) begin
      put16(b, ($urandom_range(0, 1) != 0) ? 16'h8100 : 16'h88A8);
      put16(b, int'($urandom_range(0, 16'hFFFF)));
    end
    put16(b, int'(opt.ether_type));
    foreach (l3[i]) b.push_back(l3[i]);
    pad_to = opt.pre_tag_pad ? 60 + 4 * opt.tags : 60;
    while (b.size() < pad_to) b.push_back(8'h00);
    if (opt.extra > 0) put_random(b, opt.extra);
    for (int i = 0; i < -opt.extra && b.size() > 0; i++) void'(b.pop_back());
    put_random(b, 4);
    return b;
  endfunction

  typedef struct {
    int ihl;
    int protocol;
    bit [31:0] dst;
    bit more_fragments;
    int frag_offset;
    bit bad_csum;
    int version;
    int total_delta;
  } ip_opt_t;

  function automatic ip_opt_t ip_default(bit [31:0] dst);
    ip_opt_t o;
    o.ihl = 5;
    o.protocol = 17;
    o.dst = dst;
    o.more_fragments = 0;
    o.frag_offset = 0;
    o.bad_csum = 0;
    o.version = 4;
    o.total_delta = 0;
    return o;
  endfunction

  function automatic bytes_t make_ipv4(ip_opt_t o, bytes_t body);
    bytes_t b;
    int unsigned sum;
    int total;
    total = 4 * o.ihl + body.size() + o.total_delta;
    b.push_back(8'({4'(o.version), 4'(o.ihl)}));
    b.push_back(8'h00);
    put16(b, total);
    put16(b, int'($urandom_range(0, 16'hFFFF)));
    put16(b,
          (o.more_fragments ? 16'h2000 : 16'h0000) | (o.frag_offset & 16'h1FFF) | (($urandom_range(
          0, 1) != 0) ? 16'h4000 : 16'h0000));
    b.push_back(8'd64);
    b.push_back(8'(o.protocol));
    put16(b, 0);
    put32(b, $urandom);
    put32(b, o.dst);
    put_random(b, 4 * o.ihl - 20);
    sum = 0;
    for (int i = 0; i < 4 * o.ihl; i += 2) sum += {b[i], b[i+1]};
    while (sum > 16'hFFFF) sum = (sum & 16'hFFFF) + (sum >> 16);
    sum = ~sum & 16'hFFFF;
    if (o.bad_csum) sum = sum ^ (1 << $urandom_range(0, 15));
    b[10] = 8'(sum >> 8);
    b[11] = 8'(sum);
    foreach (body[i]) b.push_back(body[i]);
    return b;
  endfunction

  function automatic bytes_t make_udp(int port, bytes_t payload, int length_delta);
    bytes_t b;
    put16(b, int'($urandom_range(1024, 65535)));
    put16(b, port);
    put16(b, 8 + payload.size() + length_delta);
    put16(b, 0);
    foreach (payload[i]) b.push_back(payload[i]);
    return b;
  endfunction

  function automatic void feed_header(ref bytes_t b, input int channel, input int count,
                                      input bit [31:0] seq);
    b.push_back(8'(channel));
    b.push_back(8'($urandom));
    put16le(b, count);
    put32le(b, seq);
  endfunction

  // one message of the given length; a matching template's fields are filled at its offsets
  function automatic void put_message(ref bytes_t b, input int length, input int type_code,
                                      input int tmpl);
    int start;
    start = b.size();
    put16le(b, length);
    if (length > 2) b.push_back(8'(type_code));
    if (length > 3) put_random(b, length - 3);
    if (tmpl >= 0) begin
      bit [63:0] value;
      value = {$urandom, $urandom};
      if ($urandom_range(0, 3) == 0) value[63] = 1'b1;
      for (int i = 0; i < 4; i++) begin
        if (start + cfg.msg_instr_off[tmpl] + i < b.size()) begin
          b[start+cfg.msg_instr_off[tmpl]+i] = 8'($urandom);
        end
      end
      for (int i = 0; i < 8; i++) begin
        if (start + cfg.msg_price_off[tmpl] + i < b.size()) begin
          b[start+cfg.msg_price_off[tmpl]+i] = value[8*i+:8];
        end
      end
    end
  endfunction

  function automatic int fields_end(int tmpl);
    int e;
    e = cfg.msg_instr_off[tmpl] + 4;
    if (cfg.msg_price_off[tmpl] + 8 > e) e = cfg.msg_price_off[tmpl] + 8;
    if (cfg.msg_qty_off[tmpl] + 4 > e) e = cfg.msg_qty_off[tmpl] + 4;
    return e;
  endfunction

  // an enabled template that wins its type code, so messages built for it match it
  function automatic int enabled_template();
    int m;
    do m = $urandom_range(0, NUM_MSG_TMPL - 1); while (!cfg.msg_en[m]);
    for (int lower = 0; lower < m; lower++) begin
      if (cfg.msg_en[lower] && cfg.msg_type[lower] == cfg.msg_type[m]) return lower;
    end
    return m;
  endfunction

  function automatic int enabled_group();
    int g;
    do g = $urandom_range(0, NUM_GROUPS - 1); while (!cfg.group_en[g]);
    return g;
  endfunction

  // a type code that no enabled template holds
  function automatic int idle_type();
    int t;
    bit used;
    do begin
      t = $urandom_range(0, 255);
      used = 0;
      for (int m = 0; m < NUM_MSG_TMPL; m++) used |= cfg.msg_en[m] && cfg.msg_type[m] == t;
    end while (used);
    return t;
  endfunction

  // random feed payload: header and messages, with the ending chosen by tail
  typedef enum int {
    TAIL_CLEAN,
    TAIL_SHORT,
    TAIL_TRUNC,
    TAIL_TRUNC_ONE,
    TAIL_TRUNC_LENGTH,
    TAIL_OVERRUN
  } tail_e;

  function automatic bytes_t feed_payload(int channel, bit [31:0] seq, int messages, tail_e tail,
                                          int min_length);
    bytes_t b;
    feed_header(b, channel, messages, seq);
    for (int i = 0; i < messages; i++) begin
      int kind;
      kind = $urandom_range(0, 9);
      if (kind < 6) begin
        int m;
        m = enabled_template();
        put_message(b, fields_end(m) + $urandom_range(0, 12), cfg.msg_type[m], m);
      end else begin
        put_message(b, $urandom_range(min_length, 30), idle_type(), -1);
      end
    end
    case (tail)
      TAIL_SHORT: begin
        put_message(b, $urandom_range(0, 7), idle_type(), -1);
        put_random(b, $urandom_range(0, 20));
      end
      TAIL_TRUNC: begin
        int m;
        int length;
        m = enabled_template();
        length = fields_end(m) + $urandom_range(0, 8);
        put_message(b, length, cfg.msg_type[m], m);
        repeat ($urandom_range(1, length - 1)) void'(b.pop_back());
      end
      TAIL_TRUNC_ONE: begin
        int m;
        m = enabled_template();
        put_message(b, fields_end(m), cfg.msg_type[m], m);
        void'(b.pop_back());
      end
      TAIL_TRUNC_LENGTH: b.push_back(8'($urandom));
      TAIL_OVERRUN: begin
        int m;
        m = enabled_template();
        put_message(b, $urandom_range(8, fields_end(m) - 1), cfg.msg_type[m], m);
      end
      default: ;
    endcase
    return b;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // beat driver, as the decoder would present frames

  typedef struct {
    bit check;
    bit open;
    int fid;
    bit known;
    int remain;
  } live_exp_t;

  live_exp_t live_now;
  live_exp_t live_q;

  task automatic idle_cycles(int count);
    repeat (count) begin
      @(posedge clk);
      beat <= '0;
      live_now.check <= 1'b0;
    end
  endtask

  task automatic gap();
    if ($urandom_range(0, 99) < gap_percent) idle_cycles($urandom_range(1, 3));
  endtask

  // the model's verdict on a frame in the order of sending, with its lookups and counts
  function automatic void register_frame(tb_frame f, int err_at);
    f.index = frames_sent;
    f.res = model.evaluate(f.bytes, err_at);
    f.expect_pass = (f.res.causes() == '0) && !f.fcs_bad;
    frames.push_back(f);
    frames_sent++;
    exp_count[CNT_RX_FRAMES]++;
    exp_count[CNT_FEED_HEADER] += f.res.hdr_event;
    exp_count[CNT_FEED_SHORT] += f.res.short_event;
    exp_count[CNT_FEED_TRUNC] += f.res.trunc_event;
    exp_count[CNT_FEED_OVERRUN] += f.res.overruns;

    // with a changing group the lookups and feed frames are counted per frame at the end
    if (group_toggle) return;
    foreach (f.res.lookups[i]) begin
      lookups_expected.push_back(f.res.lookups[i]);
      lookup_fid.push_back(f.index % NUM_FIDS);
      lookup_frame.push_back(f.index);
    end
    exp_count[CNT_FEED_FRAMES] += f.res.group;
    exp_count[CNT_MSG_MATCH] += f.res.lookups.size();
  endfunction

  task automatic send(tb_frame f);
    int n;
    int blocks_first[$];
    int blocks_count[$];
    bit blocks_term [$];
    int pos;
    int lane;
    int kept;
    int fid;
    int err_beat;
    int err_at;
    int beat_blocks [$];
    int beats;
    bit closed;

    n = f.bytes.size();
    fid = frames_sent % NUM_FIDS;

    // blocks: the first starts at lane sof_idx mod 8, a terminate carries 0 to 7 bytes
    pos = 0;
    lane = f.sof_idx % 8;
    while (pos < n) begin
      int take;
      take = 8 - lane;
      if (n - pos < take) take = n - pos;
      blocks_first.push_back(pos);
      blocks_count.push_back(take);
      blocks_term.push_back(lane == 0 && take < 8);
      pos += take;
      lane = 0;
    end
    if (!blocks_term[blocks_term.size()-1]) begin
      blocks_first.push_back(n);
      blocks_count.push_back(0);
      blocks_term.push_back(1'b1);
    end

    // blocks per beat: one in 10G and 25G, one or two in a 16-byte beat
    beat_blocks = {};
    for (int blk = 0; blk < blocks_first.size();) begin
      int take;
      int used;
      take = (beat_bytes == 16 && !(blk == 0 && f.sof_idx >= 8)) ? $urandom_range(1, 2) : 1;
      used = 0;
      while (used < take && blk < blocks_first.size()) begin
        used++;
        blk++;
        if (blocks_term[blk-1]) break;
      end
      beat_blocks.push_back(used);
    end

    // a PCS error marks one beat; once the frame is closed at the maximum length it is ignored
    err_beat = f.pcs_err ? $urandom_range(0, beat_blocks.size() - 1) : -1;
    err_at   = -1;
    begin
      int blk;
      blk = 0;
      foreach (beat_blocks[i]) begin
        if (i == err_beat) err_at = blocks_first[blk];
        blk += beat_blocks[i];
      end
    end

    register_frame(f, err_at);

    beats = 0;
    kept = 0;
    closed = 0;
    f.stamp_of = {};
    for (int blk = 0; blk < blocks_first.size();) begin
      af_beat_t b;
      int first_slot;
      int raw;
      b = '0;
      b.valid = 1'b1;
      // the slots get different stamps, so a lookup that takes the wrong slot's is seen
      b.stamp[0] = 16'(cycle + 1) ^ 16'h8000;
      b.stamp[1] = 16'(cycle + 1);
      first_slot = (blk == 0 && f.sof_idx >= 8) ? 1 : 0;
      for (int slot = first_slot; slot < first_slot + beat_blocks[beats]; slot++) begin
        int first_lane;
        first_lane = (blk == 0) ? f.sof_idx % 8 : 0;
        for (int i = 0; i < blocks_count[blk]; i++) begin
          b.data[8*slot+first_lane+i] = f.bytes[blocks_first[blk]+i];
          b.keep[8*slot+first_lane+i] = 1'b1;
          f.stamp_of.push_back(int'(b.stamp[slot]));
        end
        if (blk == 0) begin
          b.sof = 1'b1;
          b.sof_idx = 4'(8 * slot + first_lane);
        end
        if (blocks_term[blk]) b.eof = 1'b1;
        blk++;
      end
      if (beats == err_beat) b.err = 1'b1;
      raw = 0;
      for (int k = 0; k < BEAT_BYTES; k++) raw += b.keep[k];
      @(posedge clk);
      beat <= b;
      if (!closed) begin
        live_exp_t e;
        int kept_before;
        kept_before = kept;
        kept += raw;
        e.check = 1'b1;
        e.fid   = fid;
        if (b.eof || kept > int'(cfg.max_frame)) begin
          closed   = 1;
          e.open   = 0;
          e.known  = 0;
          e.remain = 0;
        end else begin
          e.open   = 1;
          e.known  = f.res.ipv4 && kept_before >= f.res.known_from;
          e.remain = e.known ? f.res.remain_after(kept) : 0;
        end
        live_now <= e;
      end else begin
        live_now.check <= 1'b0;
      end
      beats++;
      if (!b.eof) gap();
    end
  endtask

  // blocks between frames that carry no frame bytes
  task automatic between_frames();
    int count;
    count = $urandom_range(0, 2);
    repeat (count) begin
      af_beat_t b;
      b = '0;
      b.valid = 1'b1;
      @(posedge clk);
      beat <= b;
      live_now.check <= 1'b0;
      gap();
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // stream driver: the frames of a batch as one block stream, packed one or two blocks to a beat
  // and marked as the decoder marks them, so one beat can end a frame and open the next

  typedef enum int {
    BK_IDLE,
    BK_START,
    BK_DATA,
    BK_TERM,
    BK_CTRL
  } block_kind_e;

  typedef struct {
    block_kind_e kind;
    int frame;
    int first;
    int count;
    int lane;
    bit bad;
    bit slot0;
  } tb_block_t;

  typedef struct {
    af_beat_t beat;
    int act_frame;
    bit act_ends;
  } tb_beat_t;

  bit pack_dense;
  int close_beats;
  int runt_beats;
  int second_events;

  // data blocks of a frame: the first from its start lane, then whole blocks, then a terminate
  function automatic int data_blocks(tb_frame f);
    int n;
    n = f.bytes.size() - (8 - f.sof_lane);
    return 1 + n / 8;
  endfunction

  function automatic void frame_blocks(ref tb_block_t blocks[$], input tb_frame f, input int frame,
                                       input bit after_close);
    tb_block_t blk;
    int pos;
    int count;
    int sent;
    blk = '{kind: BK_IDLE, frame: frame, first: 0, count: 0, lane: 0, bad: 0, slot0: 0};
    if (!after_close) begin
      repeat (f.idles) blocks.push_back(blk);
    end
    blk.kind  = BK_START;
    blk.slot0 = f.start_slot0;
    blocks.push_back(blk);

    count = data_blocks(f);
    sent  = (f.end_kind == END_TERM) ? count : f.cut_blocks;
    pos   = 0;
    for (int d = 0; d < sent; d++) begin
      blk.kind  = BK_DATA;
      blk.first = pos;
      blk.lane  = (d == 0) ? f.sof_lane : 0;
      blk.count = 8 - blk.lane;
      blk.bad   = d == f.bad_block;
      blk.slot0 = (d == 0) && f.first_slot0;
      blocks.push_back(blk);
      pos += blk.count;
    end
    blk.bad   = 0;
    blk.lane  = 0;
    blk.first = pos;
    blk.slot0 = f.end_slot0;
    if (f.end_kind == END_TERM) begin
      blk.kind  = BK_TERM;
      blk.count = f.bytes.size() - pos;
      blocks.push_back(blk);
    end else if (f.end_kind == END_CTRL) begin
      blk.kind  = BK_CTRL;
      blk.count = 0;
      blocks.push_back(blk);
    end
  endfunction

  // a random end: terminate mostly, else an early end after some data blocks
  function automatic void random_end(tb_frame f, int early_percent);
    f.end_kind = END_TERM;
    if ($urandom_range(0, 99) < early_percent) begin
      f.end_kind   = ($urandom_range(0, 1) != 0) ? END_START : END_CTRL;
      f.cut_blocks = $urandom_range(1, data_blocks(f));
    end
  endfunction

  // Frames of a batch are sent as one stream. Early ends cut the frame's bytes, and every PCS
  // mark is placed by the beat it falls in, before the model judges the frame.
  task automatic send_stream(tb_frame batch[$]);
    tb_block_t blocks[$];
    tb_beat_t beats[$];
    int err_at[$];
    int kept[$];
    int open_frame;
    int pending;
    bit poison;

    foreach (batch[i]) begin
      tb_frame f;
      f = batch[i];
      if (f.sof_lane == 0 && f.bytes.size() < 8) f.sof_lane = 4;
      if (f.end_kind == END_START && i == batch.size() - 1) f.end_kind = END_CTRL;
      if (f.end_kind != END_TERM) begin
        int count;
        count = data_blocks(f);
        if (f.cut_blocks < 1 || f.cut_blocks > count) f.cut_blocks = count;
        while (f.bytes.size() > (8 - f.sof_lane) + 8 * (f.cut_blocks - 1))
        void'(f.bytes.pop_back());
      end
      if (f.bad_block >= ((f.end_kind == END_TERM) ? data_blocks(f) : f.cut_blocks)) begin
        f.bad_block = -1;
      end
      f.sof_idx = f.sof_lane;
      frame_blocks(blocks, f, i, i > 0 && batch[i-1].end_kind == END_START);
      err_at.push_back(-1);
      kept.push_back(0);
    end
    blocks.push_back('{kind: BK_IDLE, frame: -1, first: 0, count: 0, lane: 0, bad: 0,
                     slot0: 0});

    // pack and mark, slot 0 then slot 1
    open_frame = -1;
    pending = -1;
    poison = 0;
    for (int i = 0; i < blocks.size();) begin
      tb_beat_t tb;
      int used;
      int end_frame;
      int end_slot;
      int sof_slot;
      int open_before;
      used = 1;
      if (BEAT_WIDTH == 16 && i + 1 < blocks.size() && !blocks[i+1].slot0
          && (pack_dense || $urandom_range(
              0, 2
          ) != 0)) begin
        used = 2;
      end
      tb.beat = '0;
      tb.beat.valid = 1'b1;
      end_frame = -1;
      end_slot = -1;
      sof_slot = -1;
      open_before = open_frame;
      for (int slot = 0; slot < used; slot++) begin
        tb_block_t blk;
        blk = blocks[i+slot];
        case (blk.kind)
          BK_START: begin
            if (open_frame >= 0) begin
              end_frame = open_frame;
              end_slot  = slot;
              poison    = 1;
            end
            open_frame = -1;
            pending = blk.frame;
          end
          BK_DATA: begin
            if (pending == blk.frame) begin
              tb.beat.sof = 1'b1;
              tb.beat.sof_idx = 4'(8 * slot + blk.lane);
              sof_slot = slot;
              open_frame = pending;
              pending = -1;
              poison = 0;
            end
            if (open_frame == blk.frame) begin
              for (int k = 0; k < blk.count; k++) begin
                tb.beat.data[8*slot+blk.lane+k] = batch[blk.frame].bytes[blk.first+k];
                tb.beat.keep[8*slot+blk.lane+k] = 1'b1;
              end
              if (blk.bad) poison = 1;
            end
          end
          BK_TERM: begin
            if (open_frame == blk.frame) begin
              for (int k = 0; k < blk.count; k++) begin
                tb.beat.data[8*slot+k] = batch[blk.frame].bytes[blk.first+k];
                tb.beat.keep[8*slot+k] = 1'b1;
              end
              end_frame = open_frame;
              end_slot  = slot;
            end
            open_frame = -1;
            pending = -1;
          end
          BK_CTRL: begin
            if (open_frame >= 0) begin
              end_frame = open_frame;
              end_slot  = slot;
              poison    = 1;
            end
            open_frame = -1;
            pending = -1;
          end
          default: pending = -1;
        endcase
      end
      tb.beat.close = (end_slot == 0) && (sof_slot == 1);
      tb.beat.eof   = (end_frame >= 0) && !tb.beat.close;
      tb.beat.err   = ((open_frame >= 0) || (end_frame >= 0)) && poison;
      for (int k = 0; k < 16; k++) begin
        if (k >= BEAT_WIDTH && tb.beat.keep[k]) $fatal(1, "bytes past the beat width");
      end

      // the frame that owns the beat's bytes and its error mark, as the parser sees it
      tb.act_frame = tb.beat.sof ? open_frame : open_before;
      if (tb.beat.sof && tb.beat.eof) tb.act_frame = end_frame;
      tb.act_ends = tb.beat.eof && (tb.act_frame == end_frame);
      if (tb.beat.close) begin
        batch[end_frame].end_in_close = 1;
        close_beats++;
        if (err_at[end_frame] < 0) err_at[end_frame] = kept[end_frame];
      end
      if (tb.beat.sof && tb.beat.eof) runt_beats++;
      if (tb.act_frame >= 0) begin
        if (tb.beat.err && err_at[tb.act_frame] < 0) err_at[tb.act_frame] = kept[tb.act_frame];
        kept[tb.act_frame] += $countones(tb.beat.keep);
      end
      if (tb.beat.valid && tb.beat.keep == '0 && !tb.beat.sof && !tb.beat.eof) begin
        tb.act_frame = -1;
      end
      beats.push_back(tb);
      i += used;
    end

    foreach (batch[i]) register_frame(batch[i], err_at[i]);

    foreach (beats[i]) begin
      tb_beat_t  tb;
      live_exp_t e;
      tb = beats[i];
      @(posedge clk);
      tb.beat.stamp[0] = 16'(cycle) ^ 16'h8000;
      tb.beat.stamp[1] = 16'(cycle);
      beat <= tb.beat;
      e.check = 1'b0;
      if (tb.act_frame >= 0 && !batch[tb.act_frame].live_closed) begin
        tb_frame f;
        int kept_before;
        f = batch[tb.act_frame];
        for (int k = 0; k < BEAT_BYTES; k++) begin
          if (tb.beat.keep[k]) f.stamp_of.push_back(int'(tb.beat.stamp[k/8]));
        end
        kept_before = f.live_kept;
        f.live_kept += $countones(tb.beat.keep);
        e.check = 1'b1;
        e.fid   = f.index % NUM_FIDS;
        if (tb.act_ends || f.live_kept > int'(cfg.max_frame)) begin
          f.live_closed = 1;
          e.open = 0;
          e.known = 0;
          e.remain = 0;
        end else begin
          e.open   = 1;
          e.known  = f.res.ipv4 && kept_before >= f.res.known_from;
          e.remain = e.known ? f.res.remain_after(f.live_kept) : 0;
        end
      end else if (tb.act_frame >= 0) begin
        tb_frame f;
        f = batch[tb.act_frame];
        for (int k = 0; k < BEAT_BYTES; k++) begin
          if (tb.beat.keep[k]) f.stamp_of.push_back(int'(tb.beat.stamp[k/8]));
        end
      end
      live_now <= e;
      gap();
    end
  endtask

  always @(posedge clk) live_q <= live_now;

  always @(negedge clk) begin
    if (rst_n && live_q.check) begin
      if (live.open !== live_q.open || int'(live.fid) != live_q.fid || live.known !== live_q.known
          || int'(live.remain) != live_q.remain) begin
        fail($sformatf(
             "live open %0b fid %0d known %0b remain %0d, expected %0b %0d %0b %0d",
             live.open,
             live.fid,
             live.known,
             live.remain,
             live_q.open,
             live_q.fid,
             live_q.known,
             live_q.remain
             ));
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // parse events, verdict stub, lookups and counters

  typedef struct {
    longint due;
    int fid;
    bit pass;
    int index;
  } verdict_t;

  verdict_t verdicts[$];
  int dones;

  function automatic int stamp_at(tb_frame owner, int position);
    return (position < owner.stamp_of.size()) ? owner.stamp_of[position] : -1;
  endfunction

  task automatic check_lookup(pf_lookup_t e, int fid, int stamp);
    if (lookup.instr != e.instr || lookup.price != e.price || lookup.qty != e.qty
        || lookup.set != e.set || int'(lookup.fid) != fid || int'(lookup.stamp) != stamp) begin
      fail($sformatf(
           "lookup fid %0d instr %h price %h qty %h set %h stamp %0d, expected %0d %h %h %h %h %0d",
           lookup.fid,
           lookup.instr,
           lookup.price,
           lookup.qty,
           lookup.set,
           lookup.stamp,
           fid,
           e.instr,
           e.price,
           e.qty,
           e.set,
           stamp
           ));
    end
  endtask

  // the newest opened frame with this ID, which holds while fewer than 16 frames are in flight
  function automatic tb_frame frame_of_fid(int fid);
    for (int k = allocs - 1; k >= 0; k--) begin
      if (frames[k].index % NUM_FIDS == fid) return frames[k];
    end
    return null;
  endfunction

  task automatic tagged_end(tb_frame f);
    f.pbeat_ends++;
    if (f.pbeat_bytes != f.res.kept) begin
      fail($sformatf(
           "frame %0d tagged with %0d bytes, expected %0d", f.index, f.pbeat_bytes, f.res.kept));
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      if (parse_evt.alloc) begin
        if (int'(parse_evt.alloc_id) != allocs % NUM_FIDS) begin
          fail($sformatf("alloc id %0d, expected %0d", parse_evt.alloc_id, allocs % NUM_FIDS));
        end
        if (allocs >= frames.size()) fail("alloc without a frame");
        allocs++;
      end

      // tagged beats: the frame's kept bytes, one end, and the error mark on a giant's close
      if (pbeat.beat.valid && pbeat.beat.close) begin
        if (pbeat.beat.eof || !pbeat.beat.sof) fail("close without a start or with an end");
        if (allocs < 2) begin
          fail("close before two allocs");
        end else begin
          if (int'(pbeat.close_fid) != (allocs - 2) % NUM_FIDS) begin
            fail($sformatf("close fid %0d", pbeat.close_fid));
          end
          tagged_end(frames[allocs-2]);
        end
      end
      if (pbeat.beat.valid && (pbeat.beat.keep != '0 || pbeat.beat.eof)) begin
        if (allocs == 0) begin
          fail("frame bytes before any alloc");
        end else begin
          tb_frame f;
          f = frames[allocs-1];
          if (int'(pbeat.fid) != f.index % NUM_FIDS) fail($sformatf("pbeat fid %0d", pbeat.fid));
          if (f.pbeat_ends != 0)
            fail($sformatf("frame %0d has tagged bytes after its end", f.index));
          foreach (pbeat.beat.keep[k]) f.pbeat_bytes += pbeat.beat.keep[k];
          if (pbeat.beat.eof) begin
            tagged_end(f);
            if (f.res.giant && !pbeat.beat.err) fail("giant closed without an error mark");
          end
        end
      end

      // a bad event belongs to the newest frame, and done events come in frame order
      if (parse_evt.bad) begin
        if (allocs == 0) begin
          fail("cause before any alloc");
        end else begin
          tb_frame f;
          f = frames[allocs-1];
          if (int'(parse_evt.bad_id) != f.index % NUM_FIDS) fail("bad id");
          if (parse_evt.bad_cause == '0) fail("bad without a cause");
          if ((parse_evt.bad_cause & ~f.res.causes()) != '0) begin
            fail($sformatf(
                 "frame %0d bad cause %b, model %b", f.index, parse_evt.bad_cause, f.res.causes()));
          end
          f.bad_union |= parse_evt.bad_cause;
        end
      end
      if (parse_evt.done) begin
        if (dones >= allocs) begin
          fail("done before its alloc");
        end else begin
          tb_frame  f;
          verdict_t v;
          f = frames[dones];
          dones++;
          if (int'(parse_evt.done_id) != f.index % NUM_FIDS) fail("done id");
          if (f.done_seen) fail($sformatf("frame %0d done twice", f.index));
          f.done_seen = 1;
          if (parse_evt.done_cause != f.res.causes()) begin
            fail($sformatf(
                 "frame %0d done cause %b, model %b", f.index, parse_evt.done_cause, f.res.causes()
                 ));
          end
          // a frame ended by a close reports its last causes with its done event only
          if ((f.bad_union & ~parse_evt.done_cause) != '0
              || (!f.end_in_close && f.bad_union != parse_evt.done_cause)) begin
            fail($sformatf(
                 "frame %0d bad causes %b, done causes %b",
                 f.index,
                 f.bad_union,
                 parse_evt.done_cause
                 ));
          end
          v.due   = cycle + VERDICT_DELAY;
          v.fid   = f.index % NUM_FIDS;
          v.pass  = f.expect_pass;
          v.index = f.index;
          verdicts.push_back(v);
        end
      end

      // the frame of a feed frame event, while the group changes under the frames
      if (group_toggle && ev_parser[CNT_FEED_FRAMES]) begin
        tb_frame owner;
        owner = frame_of_fid(int'(pbeat.fid));
        if (owner == null) fail($sformatf("feed frame event for fid %0d", pbeat.fid));
        else owner.feed_seen++;
      end

      if (lookup.valid && group_toggle) begin
        tb_frame owner;
        owner = frame_of_fid(int'(lookup.fid));
        if (owner == null || owner.lookups_seen >= owner.res.lookups.size()) begin
          fail($sformatf("unexpected lookup fid %0d instr %h", lookup.fid, lookup.instr));
        end else begin
          pf_lookup_t e;
          e = owner.res.lookups[owner.lookups_seen];
          owner.lookups_seen++;
          check_lookup(e, owner.index % NUM_FIDS, stamp_at(owner, e.last_byte));
        end
      end else if (lookup.valid) begin
        if (lookups_expected.size() == 0) begin
          fail($sformatf("unexpected lookup instr %h", lookup.instr));
        end else begin
          pf_lookup_t e;
          int fid;
          e   = lookups_expected.pop_front();
          fid = lookup_fid.pop_front();
          check_lookup(e, fid, stamp_at(frames[lookup_frame.pop_front()], e.last_byte));
        end
      end

      for (int c = 0; c < NUM_COUNTERS; c++) begin
        ev_count[c] += ev_parser[c] + ev_parser_second[c] + ev_feed[c] + ev_feed_second[c];
      end
      second_events += $countones(ev_parser_second) + $countones(ev_feed_second);
    end
  end

  // the clear can be raised with the next pass, which it must win over
  bit clear_with_pass;
  bit clear_release;

  always @(posedge clk) begin
    vbc <= '0;
    if (clear_release) begin
      cnt_clear <= 1'b0;
      clear_release = 1'b0;
    end
    if (verdicts.size() > 0 && verdicts[0].due <= cycle) begin
      verdict_t v;
      v = verdicts.pop_front();
      vbc.valid <= 1'b1;
      vbc.fid   <= 4'(v.fid);
      vbc.pass  <= v.pass;
      if (v.pass && clear_with_pass) begin
        cnt_clear <= 1'b1;
        clear_with_pass = 1'b0;
        clear_release   = 1'b1;
        model.clear();
      end else if (v.pass && (!group_toggle || frames[v.index].feed_seen != 0)) begin
        model.commit(frames[v.index].res);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // configuration

  function automatic void random_templates();
    for (int m = 0; m < NUM_MSG_TMPL; m++) begin
      int order[3];
      int at;
      int sizes[3];
      sizes = '{4, 8, 4};
      order = '{0, 1, 2};
      order.shuffle();
      at = 3 + $urandom_range(0, 6);
      foreach (order[i]) begin
        case (order[i])
          0: cfg.msg_instr_off[m] = 8'(at);
          1: cfg.msg_price_off[m] = 8'(at);
          default: cfg.msg_qty_off[m] = 8'(at);
        endcase
        at += sizes[order[i]] + $urandom_range(0, 5);
      end
      cfg.msg_type[m] = 8'($urandom_range(0, 15));
      cfg.msg_en[m]   = $urandom_range(0, 3) != 0;
    end
    cfg.msg_en[0] = 1'b1;
  endfunction

  function automatic void random_groups();
    for (int g = 0; g < NUM_GROUPS; g++) begin
      cfg.group_addr[g] = {8'hEF, 8'($urandom_range(0, 3)), 8'($urandom_range(0, 3)), 8'(g)};
      cfg.group_port[g] = 16'(20000 + $urandom_range(0, 3));
      cfg.group_en[g]   = $urandom_range(0, 1);
    end
    cfg.group_en[5] = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // frame recipes

  int seq_next[NUM_CHANNELS];

  typedef struct {
    int tags;
    int ihl;
    bit feed;
    int channel;
    int messages;
    tail_e tail;
    bit bad_csum;
    bit fragment;
    bit pre_tag_pad;
    int extra;
    int udp_delta;
    bit pcs_err;
    bit fcs_bad;
    int seq_step;
    int min_length;
  } recipe_t;

  function automatic recipe_t recipe_default();
    recipe_t r;
    r.tags = 0;
    r.ihl = 5;
    r.feed = 1;
    r.channel = 0;
    r.messages = 4;
    r.tail = TAIL_CLEAN;
    r.bad_csum = 0;
    r.fragment = 0;
    r.pre_tag_pad = 0;
    r.extra = 0;
    r.udp_delta = 0;
    r.pcs_err = 0;
    r.fcs_bad = 0;
    r.seq_step = 0;
    r.min_length = 8;
    return r;
  endfunction

  function automatic tb_frame feed_frame(recipe_t r);
    tb_frame f;
    l2_opt_t l2;
    ip_opt_t ip;
    bytes_t payload;
    int g;
    g = r.feed ? enabled_group() : $urandom_range(0, NUM_GROUPS - 1);
    payload = feed_payload(
        r.channel,
        32'(seq_next[r.channel%NUM_CHANNELS] + r.seq_step),
        r.messages,
        r.tail,
        r.min_length
    );
    if (r.channel < NUM_CHANNELS) seq_next[r.channel] += r.messages + r.seq_step;
    ip = ip_default(cfg.group_addr[g]);
    ip.ihl = r.ihl;
    ip.bad_csum = r.bad_csum;
    if (r.fragment) begin
      ip.more_fragments = $urandom_range(0, 1);
      ip.frag_offset = ip.more_fragments ? 0 : $urandom_range(1, 100);
    end
    l2.tags = r.tags;
    l2.ether_type = 16'h0800;
    l2.pre_tag_pad = r.pre_tag_pad;
    l2.extra = r.extra;
    f = new();
    f.bytes = make_frame(
        l2, make_ipv4(ip, make_udp(r.feed ? int'(cfg.group_port[g]) : 1234, payload, r.udp_delta)));
    f.sof_idx = (beat_bytes == 16) ? 4 * $urandom_range(0, 3) : 4 * $urandom_range(0, 1);
    f.pcs_err = r.pcs_err;
    f.fcs_bad = r.fcs_bad;
    return f;
  endfunction

  function automatic tb_frame raw_frame(int length, bit [15:0] ether_type, int tags);
    tb_frame f;
    l2_opt_t l2;
    bytes_t  body;
    put_random(body, length);
    l2.tags = tags;
    l2.ether_type = ether_type;
    l2.pre_tag_pad = 0;
    l2.extra = 0;
    f = new();
    f.bytes = make_frame(l2, body);
    f.sof_idx = (beat_bytes == 16) ? 4 * $urandom_range(0, 3) : 4 * $urandom_range(0, 1);
    return f;
  endfunction

  function automatic tb_frame runt_frame(int length);
    tb_frame f;
    f = new();
    put_random(f.bytes, length);
    if (length > 13 && $urandom_range(0, 1) != 0) begin
      f.bytes[12] = 8'h08;
      f.bytes[13] = 8'h00;
    end
    f.sof_idx = 4 * $urandom_range(0, 1);
    return f;
  endfunction

  function automatic recipe_t random_recipe();
    recipe_t r;
    int pick;
    r = recipe_default();
    r.tags = $urandom_range(0, 2);
    r.ihl = ($urandom_range(0, 2) == 0) ? $urandom_range(6, 15) : 5;
    r.channel = $urandom_range(0, 7);
    r.messages = $urandom_range(0, 12);
    r.min_length = 8;
    r.seq_step = ($urandom_range(0, 5) == 0) ? int'($urandom_range(0, 6)) - 3 : 0;
    r.fcs_bad = $urandom_range(0, 19) == 0;
    r.pre_tag_pad = $urandom_range(0, 1);
    pick = $urandom_range(0, 99);
    if (pick < 5) r.tail = TAIL_SHORT;
    else if (pick < 10) r.tail = TAIL_TRUNC;
    else if (pick < 13) r.tail = TAIL_TRUNC_LENGTH;
    else if (pick < 18) r.tail = TAIL_OVERRUN;
    pick = $urandom_range(0, 99);
    if (pick < 4) r.bad_csum = 1;
    else if (pick < 8) r.fragment = 1;
    else if (pick < 12) r.feed = 0;
    else if (pick < 15)
      r.extra = int'($urandom_range(1, 9)) * (($urandom_range(0, 1) != 0) ? 1 : -1);
    else if (pick < 18) r.udp_delta = int'($urandom_range(0, 4)) - 2;
    else if (pick < 21) r.pcs_err = 1;
    else if (pick < 23) r.channel = $urandom_range(64, 255);
    return r;
  endfunction

  task automatic run_random(int count);
    for (int i = 0; i < count; i++) begin
      int pick;
      tb_frame f;
      pick = $urandom_range(0, 99);
      if (pick < 80) begin
        f = feed_frame(random_recipe());
      end else if (pick < 85) begin
        f = raw_frame($urandom_range(20, 200), 16'h86DD, $urandom_range(0, 2));
      end else if (pick < 87) begin
        f = raw_frame(int'(cfg.max_frame) - 18 + int'($urandom_range(0, 12)) - 4, 16'h86DD, 0);
      end else if (pick < 90) begin
        f = runt_frame($urandom_range(5, 63));
      end else if (pick < 95) begin
        recipe_t r;
        r = random_recipe();
        r.messages = 60 + $urandom_range(0, 40);
        f = feed_frame(r);
      end else begin
        recipe_t r;
        r = random_recipe();
        r.messages = $urandom_range(20, 40);
        r.min_length = 8;
        f = feed_frame(r);
        f.pcs_err = $urandom_range(0, 1);
      end
      send(f);
      between_frames();
      gap();
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // directed cases

  task automatic expect_seq(int channel, bit [31:0] value, int gaps, int dups);
    idle_cycles(20);
    if (!seq_valid[channel] || seq_expected[channel] != value) begin
      fail($sformatf(
           "channel %0d expected %h valid %0b, want %h",
           channel,
           seq_expected[channel],
           seq_valid[channel],
           value
           ));
    end
    if (ev_count[CNT_SEQ_GAP] != gaps || ev_count[CNT_SEQ_DUP] != dups) begin
      fail($sformatf(
           "gaps %0d dups %0d, want %0d %0d",
           ev_count[CNT_SEQ_GAP],
           ev_count[CNT_SEQ_DUP],
           gaps,
           dups
           ));
    end
  endtask

  task automatic run_directed();
    recipe_t r;
    tb_frame f;

    // a trigger message at every alignment: filler messages of 8 to 15 bytes move it along
    for (int shift = 0; shift < 16; shift++) begin
      for (int sof = 0; sof < 2; sof++) begin
        bytes_t payload;
        l2_opt_t l2;
        int g;
        g = enabled_group();
        feed_header(payload, 1, 3, 32'(seq_next[1]));
        seq_next[1] += 3;
        put_message(payload, 8 + shift % 8, idle_type(), -1);
        if (shift >= 8) put_message(payload, 8, idle_type(), -1);
        put_message(payload, fields_end(0) + shift, cfg.msg_type[0], 0);
        l2.tags = shift % 3;
        l2.ether_type = 16'h0800;
        l2.pre_tag_pad = 0;
        l2.extra = 0;
        f = new();
        f.bytes = make_frame(
            l2,
            make_ipv4(
                ip_default(cfg.group_addr[g]), make_udp(int'(cfg.group_port[g]), payload, 0))
        );
        f.sof_idx = 4 * sof;
        send(f);
        between_frames();
      end
    end

    // sequence wrap on channel 2: expected 0xFFFFFFF0, then 0xFFFFFFF8 with 16, then 0x00000008
    r = recipe_default();
    r.channel = 2;
    r.messages = 16;
    seq_next[2] = 32'hFFFFFFE0;
    send(feed_frame(r));
    expect_seq(2, 32'hFFFFFFF0, 0, 0);
    seq_next[2] = 32'hFFFFFFF8;
    send(feed_frame(r));
    expect_seq(2, 32'h00000008, 1, 0);
    r.messages = 5;
    send(feed_frame(r));
    expect_seq(2, 32'h0000000D, 1, 0);

    // the same wrap with no gap: 0xFFFFFFF0 with 24 messages lands on 0x00000008
    r.channel   = 3;
    r.messages  = 16;
    seq_next[3] = 32'hFFFFFFE0;
    send(feed_frame(r));
    r.messages = 24;
    send(feed_frame(r));
    r.messages = 4;
    send(feed_frame(r));
    expect_seq(3, 32'h0000000C, 1, 0);

    // a duplicate and a gap on channel 4, and a failed frame that changes nothing
    r.channel  = 4;
    r.messages = 4;
    send(feed_frame(r));
    r.seq_step = -2;
    send(feed_frame(r));
    r.seq_step = 3;
    send(feed_frame(r));
    r.seq_step = 0;
    r.fcs_bad  = 1;
    send(feed_frame(r));
    r.fcs_bad = 0;
    expect_seq(4, 32'(seq_next[4] - 4), 2, 1);

    // the clear forgets every channel
    idle_cycles(4);
    @(posedge clk);
    cnt_clear <= 1'b1;
    @(posedge clk);
    cnt_clear <= 1'b0;
    model.clear();
    idle_cycles(2);
    if (seq_valid != '0) fail("sequence state survives the clear");

    // a clear in the cycle of a pass wins, so the channel stays unknown
    r = recipe_default();
    r.channel = 6;
    clear_with_pass = 1'b1;
    send(feed_frame(r));
    idle_cycles(20);
    if (clear_with_pass) fail("no pass came for the clear to meet");
    if (seq_valid != '0) fail("a pass in the cycle of the clear moved the sequence state");

    // message endings
    r = recipe_default();
    r.channel = 5;
    r.tail = TAIL_SHORT;
    send(feed_frame(r));
    r.tail = TAIL_TRUNC;
    send(feed_frame(r));
    r.tail = TAIL_TRUNC_ONE;
    send(feed_frame(r));
    r.tail = TAIL_TRUNC_LENGTH;
    send(feed_frame(r));
    r.tail = TAIL_OVERRUN;
    send(feed_frame(r));
    r.tail = TAIL_CLEAN;

    // header and length cases
    r.bad_csum = 1;
    send(feed_frame(r));
    r.bad_csum = 0;
    r.fragment = 1;
    send(feed_frame(r));
    r.fragment = 0;
    r.ihl = 15;
    r.tags = 2;
    send(feed_frame(r));
    r.ihl = 5;
    r.udp_delta = 1;
    send(feed_frame(r));
    r.udp_delta = 0;
    r.extra = 3;
    send(feed_frame(r));
    r.extra = -5;
    send(feed_frame(r));
    r.extra   = 0;
    r.pcs_err = 1;
    send(feed_frame(r));
    r.pcs_err = 0;
    r.channel = 70;
    send(feed_frame(r));
    r.channel = 5;
    send(runt_frame(40));
    send(runt_frame(63));

    // 68 bytes with one tag, padded before it was tagged: passes
    r.tags = 1;
    r.messages = 0;
    r.pre_tag_pad = 1;
    f = feed_frame(r);
    if (f.bytes.size() != 68) fail($sformatf("padded frame is %0d bytes", f.bytes.size()));
    send(f);
    if (f.res.causes() != '0) fail("tagged padded frame fails in the model");
    r.pre_tag_pad = 0;
    r.tags = 0;

    // giants: closed at the maximum length, also in the middle of a long feed datagram
    r.messages = 200;
    send(feed_frame(r));
    send(raw_frame(int'(cfg.max_frame) + 20, 16'h0800, 0));
    for (int extra = -1; extra <= 9; extra++) begin
      send(raw_frame(int'(cfg.max_frame) - 18 + extra, 16'h86DD, 0));
    end

    // back to back: a frame end and the next start in consecutive beats
    r.messages = 3;
    for (int i = 0; i < 6; i++) begin
      send(feed_frame(r));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // stream cases

  function automatic tb_frame payload_frame(int channel, bytes_t messages, int count);
    tb_frame f;
    bytes_t payload;
    l2_opt_t l2;
    int g;
    g = enabled_group();
    feed_header(payload, channel, count, 32'(seq_next[channel]));
    seq_next[channel] += count;
    foreach (messages[i]) payload.push_back(messages[i]);
    l2.tags = 0;
    l2.ether_type = 16'h0800;
    l2.pre_tag_pad = 0;
    l2.extra = 0;
    f = new();
    f.bytes = make_frame(l2, make_ipv4(ip_default(cfg.group_addr[g]),
                                       make_udp(int'(cfg.group_port[g]), payload, 0)));
    return f;
  endfunction

  function automatic tb_frame tiny_frame(int length, int lane);
    tb_frame f;
    f = new();
    put_random(f.bytes, length);
    if (length >= 14) begin
      f.bytes[12] = 8'h08;
      f.bytes[13] = 8'h00;
    end
    f.sof_lane = lane;
    return f;
  endfunction

  task automatic check_seen(string what, int count);
    if (count == 0) fail($sformatf("no %s in the stream", what));
  endtask

  task automatic run_boundary();
    recipe_t r;
    tb_frame batch[$];
    tb_frame f;
    pack_dense = 1;

    // a start in slot 0 closes the open frame, and the next opens in slot 1 at byte 8 or 12
    for (int lane = 0; lane <= 4; lane += 4) begin
      for (int cut = 0; cut < 6; cut++) begin
        r = recipe_default();
        r.channel = 7;
        r.messages = 3;
        r.tags = cut % 3;
        // a wrong UDP length known before the close stays with the old frame
        r.udp_delta = (cut == 5) ? 2 : 0;
        f = feed_frame(r);
        f.sof_lane = 4 * (cut % 2);
        f.end_kind = END_START;
        case (cut)
          0: f.cut_blocks = 1;
          1: f.cut_blocks = 3;
          2: f.cut_blocks = 5;
          3: f.cut_blocks = data_blocks(f) - 1;
          4: f.cut_blocks = data_blocks(f);
          default: f.cut_blocks = 7;
        endcase
        batch = {f};
        f = feed_frame(r);
        f.sof_lane = lane;
        f.start_slot0 = 1;
        // the error mark of a close beat belongs to the new frame
        f.bad_block = (cut == 1) ? 0 : -1;
        batch.push_back(f);
        send_stream(batch);
      end

      // a close just short of the maximum, where the new frame must not be cut
      f = raw_frame(int'(cfg.max_frame) + 30, 16'h86DD, 0);
      f.sof_lane = 4 - lane;
      f.end_kind = END_START;
      f.cut_blocks = (int'(cfg.max_frame) - (4 + lane)) / 8 + 1;
      batch = {f};
      f = feed_frame(recipe_default());
      f.sof_lane = lane;
      f.start_slot0 = 1;
      batch.push_back(f);
      send_stream(batch);

      // the close of a giant that was already cut ends nothing more
      f = raw_frame(int'(cfg.max_frame) + 30, 16'h0800, 0);
      f.sof_lane = lane;
      f.end_kind = END_START;
      f.cut_blocks = data_blocks(f);
      batch = {f};
      f = feed_frame(recipe_default());
      f.sof_lane = 4 - lane;
      f.start_slot0 = 1;
      batch.push_back(f);
      send_stream(batch);
    end

    // one frame of up to 15 bytes opens and ends in a beat, closed by a terminate or a control
    // block, then the next frame starts in the next beat
    batch = {};
    for (int lane = 0; lane <= 4; lane += 4) begin
      for (int length = 8 - lane; length <= 15 - lane; length++) begin
        f = tiny_frame(length, lane);
        f.first_slot0 = 1;
        if (length % 3 == 0) begin
          f.end_kind   = END_CTRL;
          f.cut_blocks = 1;
        end
        if (length % 4 == 1) f.bad_block = 0;
        batch.push_back(f);
      end
    end
    send_stream(batch);

    // a terminate in slot 0 and the next start in slot 1, the next frame's bytes a beat later
    batch = {};
    for (int i = 0; i < 8; i++) begin
      r = recipe_default();
      r.channel = 7;
      r.messages = $urandom_range(0, 4);
      f = feed_frame(r);
      f.sof_lane = 4 * (i % 2);
      f.end_slot0 = 1;
      batch.push_back(f);
    end
    send_stream(batch);

    // back-to-back close beats: every frame is one block closed by the next start
    batch = {};
    for (int i = 0; i < 24; i++) begin
      f = tiny_frame((i % 3 == 0) ? 8 : 4, (i % 3 == 0) ? 0 : 4);
      f.end_kind = END_START;
      f.cut_blocks = 1;
      if (i % 5 == 2) f.bad_block = 0;
      batch.push_back(f);
    end
    send_stream(batch);

    // short frames back to back with every end and no idle block between
    batch = {};
    for (int i = 0; i < 60; i++) begin
      f = tiny_frame($urandom_range(4, 40), 4 * $urandom_range(0, 1));
      random_end(f, 40);
      f.start_slot0 = $urandom_range(0, 3) == 0;
      f.first_slot0 = $urandom_range(0, 3) == 0;
      batch.push_back(f);
    end
    send_stream(batch);

    // back-to-back 64-byte frames at 16 bytes per beat
    batch = {};
    for (int i = 0; i < 32; i++) begin
      r = recipe_default();
      r.channel = 8;
      r.messages = 0;
      f = feed_frame(r);
      if (f.bytes.size() != 64) fail($sformatf("short feed frame is %0d bytes", f.bytes.size()));
      f.sof_lane = 4 * $urandom_range(0, 1);
      batch.push_back(f);
    end
    send_stream(batch);

    // 8-byte messages back to back: two matched types that overrun can share a beat, and a
    // trigger message among them is still looked up
    for (int shift = 0; shift < 8; shift++) begin
      bytes_t messages;
      int count;
      int m;
      m = enabled_template();
      count = 0;
      for (int i = 0; i < shift; i++) begin
        put_message(messages, 8, idle_type(), -1);
        count++;
      end
      for (int i = 0; i < 12; i++) begin
        put_message(messages, 8, cfg.msg_type[m], m);
        count++;
      end
      put_message(messages, fields_end(m) + shift, cfg.msg_type[m], m);
      count++;
      for (int i = 0; i < 6; i++) begin
        put_message(messages, 8, (i % 2 == 0) ? cfg.msg_type[m] : idle_type(),
                    (i % 2 == 0) ? m : -1);
        count++;
      end
      f = payload_frame(9, messages, count);
      f.sof_lane = 4 * (shift % 2);
      f.start_slot0 = shift >= 4;
      batch = {f};
      send_stream(batch);
    end

    // giants and runts at every start lane and packing
    pack_dense = 0;
    for (int extra = -1; extra <= 9; extra++) begin
      for (int lane = 0; lane <= 4; lane += 4) begin
        f = raw_frame(int'(cfg.max_frame) - 18 + extra, 16'h86DD, 0);
        f.sof_lane = lane;
        f.start_slot0 = extra % 2 == 0;
        batch = {f};
        send_stream(batch);
      end
    end
    r = recipe_default();
    r.messages = 200;
    f = feed_frame(r);
    f.sof_lane = 4;
    batch = {f};
    send_stream(batch);
    batch = {};
    for (int length = 4; length <= 64; length++) begin
      f = runt_frame(length);
      f.sof_lane = (length < 8) ? 4 : 4 * $urandom_range(0, 1);
      f.start_slot0 = $urandom_range(0, 1);
      f.first_slot0 = $urandom_range(0, 1);
      batch.push_back(f);
    end
    send_stream(batch);

    idle_cycles(20);
    if (BEAT_WIDTH == 16) begin
      check_seen("close beat", close_beats);
      check_seen("beat with a whole frame", runt_beats);
      check_seen("second event of a kind in a cycle", second_events);
    end
  endtask

  // random frames in streams of one to six, with early ends, invalid blocks and every packing
  task automatic run_stream(int count);
    int sent;
    sent = 0;
    pack_dense = 0;
    while (sent < count) begin
      tb_frame batch[$];
      int size;
      size = $urandom_range(1, 6);
      for (int i = 0; i < size; i++) begin
        int pick;
        tb_frame f;
        pick = $urandom_range(0, 99);
        if (pick < 75) begin
          f = feed_frame(random_recipe());
        end else if (pick < 80) begin
          f = raw_frame($urandom_range(20, 200), 16'h86DD, $urandom_range(0, 2));
        end else if (pick < 83) begin
          f = raw_frame(int'(cfg.max_frame) - 18 + int'($urandom_range(0, 12)) - 4, 16'h86DD, 0);
        end else if (pick < 90) begin
          f = runt_frame($urandom_range(4, 63));
        end else begin
          recipe_t r;
          r = random_recipe();
          r.messages = 20 + $urandom_range(0, 40);
          r.min_length = 8;
          f = feed_frame(r);
        end
        f.sof_lane = 4 * $urandom_range(0, 1);
        random_end(f, 25);
        if (f.pcs_err || $urandom_range(0, 49) == 0) begin
          f.bad_block = $urandom_range(0, data_blocks(f) - 1);
        end
        f.idles = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 3);
        f.start_slot0 = $urandom_range(0, (i > 0 && batch[i-1].end_kind == END_START) ? 1 : 4) == 0;
        f.first_slot0 = $urandom_range(0, 4) == 0;
        f.end_slot0 = $urandom_range(0, 4) == 0;
        batch.push_back(f);
      end
      send_stream(batch);
      sent += size;
      gap();
    end

    // frames that open and end in one beat, whatever the random draws gave
    if (BEAT_WIDTH == 16) begin
      tb_frame tiny[$];
      tb_frame f;
      for (int i = 0; i < 8; i++) begin
        f = tiny_frame(8 + i, 0);
        f.first_slot0 = 1'b1;
        tiny.push_back(f);
      end
      send_stream(tiny);
    end

    idle_cycles(20);
    if (BEAT_WIDTH == 16) begin
      check_seen("close beat", close_beats);
      check_seen("beat with a whole frame", runt_beats);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // group writes under passing frames

  localparam int unsigned TOGGLE_GROUP = 0;

  bit toggle_value;
  longint toggle_due[$];

  // one enable write per due cycle, alternately 0 and 1, seen from the next cycle as a register
  // write would be
  always @(posedge clk) begin
    if (toggle_due.size() > 0 && toggle_due[0] <= cycle) begin
      void'(toggle_due.pop_front());
      toggle_value = !toggle_value;
      cfg.group_en[TOGGLE_GROUP] <= toggle_value;
    end
  end

  // template 0 with its fields in the first 19 bytes, so every message of 20 bytes or more fits
  function automatic void toggle_setup();
    group_toggle = 1'b1;
    toggle_value = 1'b1;
    cfg.group_en[TOGGLE_GROUP] = 1'b1;
    cfg.msg_en[0] = 1'b1;
    cfg.msg_instr_off[0] = 8'd3;
    cfg.msg_price_off[0] = 8'd7;
    cfg.msg_qty_off[0] = 8'd15;
  endfunction

  function automatic tb_frame toggle_frame(int channel, int count);
    tb_frame f;
    bytes_t  payload;
    l2_opt_t l2;
    feed_header(payload, channel, count, 32'(seq_next[channel]));
    seq_next[channel] += count;
    for (int i = 0; i < count; i++) begin
      put_message(payload, $urandom_range(20, 30), cfg.msg_type[0], 0);
    end
    l2.tags = $urandom_range(0, 2);
    l2.ether_type = 16'h0800;
    l2.pre_tag_pad = 0;
    l2.extra = 0;
    f = new();
    f.bytes = make_frame(
        l2,
        make_ipv4(
            ip_default(
                cfg.group_addr[TOGGLE_GROUP]
            ),
            make_udp(
                int'(cfg.group_port[TOGGLE_GROUP]), payload, 0))
    );
    f.sof_idx = (beat_bytes == 16) ? 4 * $urandom_range(0, 3) : 4 * $urandom_range(0, 1);
    return f;
  endfunction

  // Frames of two to eight matched messages go back to back to the group, and its enable is
  // written once per frame, 0 to 40 cycles after the frame is queued.
  task automatic run_group_toggle(int count);
    gap_percent = 0;
    for (int i = 0; i < count; i++) begin
      tb_frame f;
      f = toggle_frame($urandom_range(0, 3), $urandom_range(2, 8));
      toggle_due.push_back(cycle + longint'($urandom_range(0, 40)));
      toggle_due.sort();
      send(f);
    end
    idle_cycles(60);
  endtask

  // The same as streams, where a frame can end early and the next start in the same beat
  task automatic run_group_toggle_stream(int count);
    int sent;
    sent = 0;
    while (sent < count) begin
      tb_frame batch[$];
      int size;
      size = $urandom_range(1, 4);
      for (int i = 0; i < size; i++) begin
        tb_frame f;
        f = toggle_frame($urandom_range(0, 3), $urandom_range(2, 8));
        f.sof_lane = 4 * $urandom_range(0, 1);
        random_end(f, 20);
        f.idles = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 3);
        f.start_slot0 = $urandom_range(0, (i > 0 && batch[i-1].end_kind == END_START) ? 1 : 4) == 0;
        toggle_due.push_back(cycle + longint'($urandom_range(0, 30 * (i + 1))));
        batch.push_back(f);
      end
      toggle_due.sort();
      send_stream(batch);
      sent += size;
    end
    idle_cycles(60);
    if (BEAT_WIDTH == 16) check_seen("close beat", close_beats);
  endtask

  // A frame is a feed frame throughout or not at all: its feed frame event, every lookup of its
  // messages and its sequence number, or none of them.
  task automatic check_group_toggle();
    int fed;
    int skipped;
    fed = 0;
    skipped = 0;
    foreach (frames[i]) begin
      tb_frame f;
      f = frames[i];
      if (f.feed_seen > 1) fail($sformatf("frame %0d found %0d times", i, f.feed_seen));
      if (f.lookups_seen != ((f.feed_seen != 0) ? f.res.lookups.size() : 0)) begin
        fail($sformatf(
             "frame %0d: %0d of %0d lookups, %0d feed frame events",
             i,
             f.lookups_seen,
             f.res.lookups.size(),
             f.feed_seen
             ));
      end
      if (f.feed_seen != 0) begin
        fed++;
        exp_count[CNT_FEED_FRAMES]++;
        exp_count[CNT_MSG_MATCH] += f.res.lookups.size();
      end else begin
        skipped++;
      end
    end
    check_seen("feed frame", fed);
    check_seen("frame outside the group", skipped);
  endtask

  // ---------------------------------------------------------------------------------------------
  // UDP lengths that no feed frame can have

  // A UDP length that agrees with the IP total length is sent with the UDP header alone or with
  // that much payload. One that does not is sent in a 64-byte frame at IHL 5.
  function automatic tb_frame udp_length_frame(int udp_length, bit agree, bit to_group, int ihl);
    tb_frame f;
    bytes_t payload;
    l2_opt_t l2;
    ip_opt_t ip;
    int g;
    int port;
    int fill;
    g = enabled_group();
    port = to_group ? int'(cfg.group_port[g]) : 1234;
    fill = agree ? udp_length - 8 : 18;
    if (fill >= 8) begin
      feed_header(payload, $urandom_range(0, 7), 0, $urandom);
      put_random(payload, fill - 8);
    end else if (fill > 0) begin
      put_random(payload, fill);
    end
    ip = ip_default(cfg.group_addr[g]);
    ip.ihl = ihl;
    ip.total_delta = (agree && udp_length < 8) ? udp_length - 8 : 0;
    l2.tags = $urandom_range(0, 2);
    l2.ether_type = 16'h0800;
    l2.pre_tag_pad = 0;
    l2.extra = 0;
    f = new();
    f.bytes =
        make_frame(l2, make_ipv4(ip, make_udp(port, payload, udp_length - 8 - payload.size())));
    f.sof_idx = (beat_bytes == 16) ? 4 * $urandom_range(0, 3) : 4 * $urandom_range(0, 1);
    return f;
  endfunction

  function automatic tb_frame follow_frame();
    recipe_t r;
    r = recipe_default();
    r.channel = $urandom_range(0, 7);
    r.messages = $urandom_range(1, 5);
    return feed_frame(r);
  endfunction

  // Each length goes to a group and to another port, with and without the IP total length
  // agreeing, and is followed by feed frames, first one frame at a time and then in streams.
  task automatic run_udp_length();
    int lengths[$];
    tb_frame batch[$];
    for (int length = 0; length <= 17; length++) lengths.push_back(length);
    lengths = {lengths, 25, 27, 4103, 4104, 4200, 65535};
    for (int round = 0; round < 2; round++) begin
      foreach (lengths[i]) begin
        for (int agree = 0; agree < 2; agree++) begin
          for (int to_group = 0; to_group < 2; to_group++) begin
            tb_frame f;
            if (agree && lengths[i] > 1000) continue;
            f = udp_length_frame(lengths[i], agree, to_group, (i % 3 == 2) ? 6 : 5);
            if (round == 0) begin
              send(f);
              send(follow_frame());
              between_frames();
            end else begin
              batch = {f, follow_frame(), follow_frame()};
              foreach (batch[k]) batch[k].sof_lane = 4 * $urandom_range(0, 1);
              send_stream(batch);
            end
          end
        end
      end
    end
    idle_cycles(20);
    check_seen("feed header event", exp_count[CNT_FEED_HEADER]);
  endtask

  // ---------------------------------------------------------------------------------------------

  initial begin
    int count;
    errors = 0;
    cycle = 0;
    allocs = 0;
    dones = 0;
    close_beats = 0;
    runt_beats = 0;
    second_events = 0;
    pack_dense = 0;
    frames_sent = 0;
    model = new();
    foreach (ev_count[c]) begin
      ev_count[c]  = 0;
      exp_count[c] = 0;
    end
    foreach (seq_next[c]) seq_next[c] = $urandom;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("variant=%d", variant)) variant = 0;
    if (!$value$plusargs("frames=%d", count)) count = 300;
    beat_bytes = BEAT_WIDTH;
    gap_percent = (variant == 2) ? 40 : 10;
    cycle_limit = 400000;

    cfg = '0;
    cfg.enable = 1'b1;
    cfg.max_frame = (variant == 1) ? 12'd400 : 12'd1522;
    random_templates();
    random_groups();
    group_toggle = 1'b0;
    if (test_name == "group_toggle") toggle_setup();
    model.cfg = cfg;

    beat = '0;
    live_now = '{default: 0};
    cnt_clear = 1'b0;
    clear_with_pass = 1'b0;
    clear_release = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if (test_name == "directed") run_directed();
    else if (test_name == "boundary") run_boundary();
    else if (test_name == "stream") run_stream(count);
    else if (test_name == "random") run_random(count);
    else if (test_name == "group_toggle") begin
      if ($test$plusargs("stream")) run_group_toggle_stream(count);
      else run_group_toggle(count);
    end else if (test_name == "udp_length") run_udp_length();
    else fail($sformatf("unknown test %s", test_name));

    idle_cycles(40);
    if (lookups_expected.size() != 0)
      fail($sformatf("%0d lookups missing", lookups_expected.size()));
    foreach (frames[i]) begin
      if (!frames[i].done_seen) fail($sformatf("frame %0d never done", i));
      if (frames[i].pbeat_ends != 1) begin
        fail($sformatf("frame %0d ends %0d times in the tagged beats", i, frames[i].pbeat_ends));
      end
    end
    if (allocs != frames_sent) fail($sformatf("%0d allocs for %0d frames", allocs, frames_sent));
    if (group_toggle) check_group_toggle();
    exp_count[CNT_SEQ_GAP] = model.seq_gaps;
    exp_count[CNT_SEQ_DUP] = model.seq_dups;
    foreach (exp_count[c]) begin
      if (ev_count[c] != exp_count[c]) begin
        fail($sformatf("counter %0d: %0d events, model %0d", c, ev_count[c], exp_count[c]));
      end
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (seq_valid[c] != model.seq_known[c]
          || (seq_valid[c] && seq_expected[c] != model.seq_expected[c])) begin
        fail($sformatf(
             "channel %0d state %0b %h, model %0b %h",
             c,
             seq_valid[c],
             seq_expected[c],
             model.seq_known[c],
             model.seq_expected[c]
             ));
      end
    end
    begin
      int cause_frames[7];
      foreach (frames[i]) begin
        af_cause_t c;
        c = frames[i].res.causes();
        for (int k = 0; k < 7; k++) cause_frames[k] += c[k];
      end
      $display("tb_parser_feed: %0d frames in %0d cycles, %0d feed frames, %0d lookups",
               frames_sent, cycle, ev_count[CNT_FEED_FRAMES], ev_count[CNT_MSG_MATCH]);
      $display("tb_parser_feed: header %0d short %0d trunc %0d overrun %0d gap %0d dup %0d",
               ev_count[CNT_FEED_HEADER], ev_count[CNT_FEED_SHORT], ev_count[CNT_FEED_TRUNC],
               ev_count[CNT_FEED_OVERRUN], ev_count[CNT_SEQ_GAP], ev_count[CNT_SEQ_DUP]);
      $display("tb_parser_feed: close beats %0d whole-frame beats %0d second events %0d",
               close_beats, runt_beats, second_events);
      $display("tb_parser_feed: causes pcs %0d ip %0d length %0d runt %0d giant %0d udp %0d",
               cause_frames[6], cause_frames[4], cause_frames[3], cause_frames[2], cause_frames[1],
               cause_frames[0]);
    end
    if (errors == 0) $display("tb_parser_feed: PASS");
    else $display("tb_parser_feed: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
