// Receive decode unit testbench: directed slot combinations and random block streams checked against rxd_model
module tb_rx_decode;
  import af_pkg::*;
  import rxd_model_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int SETTLE = 6;
  localparam int REPORT_LIMIT = 20;
  localparam int KINDS = 6;
  localparam int ENTRIES = 4;

  logic clk;
  logic rst_n;
  logic enable;
  logic link_up;
  logic seed_first;
  af_lane_blk_t in_blk[SLOTS];
  af_beat_t beat;
  af_events_t events;
  af_events_t events_second;

  af_rx_decode u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (enable),
      .link_up      (link_up),
      .seed_first   (seed_first),
      .in_blk       (in_blk),
      .beat         (beat),
      .events       (events),
      .events_second(events_second)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // one block before scrambling, with the damage done to it on the line
  typedef struct {
    bit [65:0] block;
    bit force_header;
    bit [1:0] header;
    bit [63:0] flip;
  } line_blk_t;

  // one cycle at the decoder input; a dropped cycle is scrambled but never reaches the decoder
  typedef struct {
    bit valid[2];
    line_blk_t blk[2];
    bit link_up;
    bit enable;
    bit seed_first;
    bit drop;
    int tag;
  } cycle_t;

  // settings
  string test_name;
  int variant;
  longint cycle_limit;
  int errors;

  rxd_model model;
  scrambler line_scrambler;
  cycle_t plan[$];
  expect_t expected[$];
  int expected_tag[$];

  // link state for generated cycles
  bit gen_link_up;
  bit gen_enable;
  bit gen_seed_first;
  int pattern_two_pct;
  int pattern_one_pct;
  int pattern_late_pct;
  int noise_pct;

  longint cur;
  bit checking;
  bit refill_on;
  int current_tag;

  // frames rebuilt from the beats, against the frames sent when the stream is clean
  bit frame_check;
  bit rebuild_open;
  byte unsigned rebuild_bytes[$];
  bit rebuild_err;
  typedef byte unsigned frame_bytes_t[$];
  frame_bytes_t sent_frames[$];
  int n_frames_checked;

  // statistics from the beats
  int n_beats;
  int n_close;
  int n_short;
  int n_sof;
  int n_eof;
  int n_err_eof;
  int n_second_hdr;
  int n_second_type;
  int n_seed;
  int n_loss_close;
  int case_cover[ENTRIES][KINDS][KINDS];

  // enumeration log, one line per combination
  string case_line[ENTRIES][KINDS][KINDS];
  int case_entry[int];

  function automatic void fail(string message);
    errors++;
    if (errors <= REPORT_LIMIT) $error("tb_rx_decode: cycle %0d: %s", cur, message);
  endfunction

  // block makers

  function automatic line_blk_t plain(bit [65:0] block);
    line_blk_t b;
    b.block = block;
    b.force_header = 1'b0;
    b.header = '0;
    b.flip = '0;
    return b;
  endfunction

  function automatic bit [7:0] unknown_type();
    bit [7:0] value;
    do begin
      value = 8'($urandom);
    end while (value inside {8'h1E, 8'h2D, 8'h33, 8'h66, 8'h55, 8'h78, 8'h4B, 8'h87, 8'h99, 8'hAA,
                             8'hB4, 8'hCC, 8'hD2, 8'hE1, 8'hFF});
    return value;
  endfunction

  function automatic bit [6:0] bad_code();
    bit [6:0] value;
    do begin
      value = 7'($urandom);
    end while (value inside {CODE_IDLE, CODE_ERROR});
    return value;
  endfunction

  // a block of the given kind; flavour picks among the ways to make it
  function automatic line_blk_t make_block(kind_e kind, int unsigned flavour);
    line_blk_t b;
    bit [55:0] rest;
    case (kind)
      KIND_DATA: b = plain(data_block({$urandom, $urandom}));
      KIND_START: b = plain(start_block((flavour % 3 == 0) ? 0 : 4, flavour % 2));
      KIND_TERMINATE: begin
        rest = {$urandom, $urandom};
        b = plain(terminate_block(flavour % 8, rest, (flavour / 8) % 2));
      end
      KIND_CONTROL: begin
        case (flavour % 3)
          0: b = plain(idle_block());
          1: b = plain(idle_block(1'b1));
          default: b = plain(ordered_set_block());
        endcase
      end
      KIND_INVALID: begin
        case (flavour % 5)
          0: begin
            b = plain(data_block({$urandom, $urandom}));
            b.force_header = 1'b1;
            b.header = 2'b00;
          end
          1: begin
            b = plain(idle_block());
            b.force_header = 1'b1;
            b.header = 2'b11;
          end
          2: b = plain(control_block(unknown_type(), {$urandom, $urandom}));
          3: begin
            b = plain(idle_block());
            b.block[10+7*($urandom%8)+:7] = bad_code();
          end
          default: begin
            int count;
            int code;
            count = $urandom % 7;
            code = count + 1 + $urandom % (7 - count);
            b = plain(terminate_block(count, {$urandom, $urandom}));
            b.block[10+7*code+:7] = bad_code();
          end
        endcase
      end
      default: b = plain(idle_block());
    endcase
    return b;
  endfunction

  function automatic cycle_t quiet_cycle();
    cycle_t c;
    c.valid = '{0, 0};
    c.blk[0] = plain(idle_block());
    c.blk[1] = plain(idle_block());
    c.link_up = gen_link_up;
    c.enable = gen_enable;
    c.seed_first = gen_seed_first;
    c.drop = 1'b0;
    c.tag = -1;
    return c;
  endfunction

  function automatic void push_pair(line_blk_t b0, bit v0, line_blk_t b1, bit v1, int tag = -1);
    cycle_t c;
    c = quiet_cycle();
    c.valid = '{v0, v1};
    c.blk[0] = b0;
    c.blk[1] = b1;
    c.tag = tag;
    plan.push_back(c);
  endfunction

  function automatic void push_kinds(kind_e k0, kind_e k1, int tag = -1);
    push_pair(make_block(k0, $urandom), k0 != KIND_GAP, make_block(k1, $urandom), k1 != KIND_GAP,
              tag);
  endfunction

  function automatic void push_idle_pairs(int count);
    repeat (count) push_pair(plain(idle_block()), 1'b1, plain(idle_block()), 1'b1);
  endfunction

  // block streams packed into beats by the slot pattern in force

  line_blk_t stream[$];

  function automatic void pack_stream(int blocks = -1);
    int stop;
    stop = (blocks < 0) ? 0 : (stream.size() > blocks) ? stream.size() - blocks : 0;
    while (stream.size() > stop) begin
      int roll;
      cycle_t c;
      c = quiet_cycle();
      roll = $urandom % 100;
      if (roll < pattern_two_pct && stream.size() >= 2) begin
        c.valid  = '{1, 1};
        c.blk[0] = stream.pop_front();
        c.blk[1] = stream.pop_front();
      end else if (roll < pattern_two_pct + pattern_one_pct) begin
        c.valid  = '{1, 0};
        c.blk[0] = stream.pop_front();
      end else if (roll < pattern_two_pct + pattern_one_pct + pattern_late_pct) begin
        c.valid  = '{0, 1};
        c.blk[1] = stream.pop_front();
      end
      plan.push_back(c);
    end
  endfunction

  // one frame of len bytes; a lane-4 start needs 4 bytes or more, a lane-0 start 8 or more
  function automatic void stream_frame(int len, int first_lane, int flavour);
    byte unsigned frame[$];
    bit [63:0] word;
    int at;
    for (int i = 0; i < len; i++) frame.push_back(8'($urandom));
    stream.push_back(plain(start_block(first_lane, flavour)));
    at = 0;
    if (first_lane == 4) begin
      word = {32'h0, 8'hD5, 8'h55, 8'h55, 8'h55};
      for (int b = 4; b < 8; b++) word[8*b+:8] = frame[at++];
      stream.push_back(plain(data_block(word)));
    end
    while (len - at >= 8) begin
      for (int b = 0; b < 8; b++) word[8*b+:8] = frame[at++];
      stream.push_back(plain(data_block(word)));
    end
    begin
      bit [55:0] rest;
      int count;
      count = len - at;
      rest  = '0;
      for (int b = 0; b < count; b++) rest[8*b+:8] = frame[at++];
      stream.push_back(plain(terminate_block(count, rest, $urandom % 4 == 0)));
    end
    if (frame_check) sent_frames.push_back(frame);
  endfunction

  function automatic void stream_gap(int count);
    repeat (count) begin
      case ($urandom % 6)
        0: stream.push_back(plain(idle_block(1'b1)));
        1: stream.push_back(plain(ordered_set_block()));
        default: stream.push_back(plain(idle_block()));
      endcase
    end
  endfunction

  function automatic int frame_length(int first_lane, int spread);
    int low;
    low = (first_lane == 4) ? 4 : 8;
    case ($urandom % 4)
      0: return low + $urandom % 12;
      1: return 60 + $urandom % 40;
      default: return low + $urandom % spread;
    endcase
  endfunction

  // damage to a block already in the stream
  function automatic line_blk_t add_noise(line_blk_t b);
    case ($urandom % 9)
      0: begin
        b.force_header = 1'b1;
        b.header = ($urandom % 2) ? 2'b00 : 2'b11;
      end
      1: b = make_block(KIND_INVALID, $urandom);
      2: b.flip[$urandom%64] = 1'b1;
      3: begin
        b.flip[$urandom%64] = 1'b1;
        b.flip[$urandom%64] = 1'b1;
      end
      4: b = make_block(KIND_CONTROL, $urandom);
      5: b = make_block(KIND_START, $urandom);
      6: b = make_block(KIND_TERMINATE, $urandom);
      7: b = make_block(KIND_DATA, $urandom);
      default: b.flip = {$urandom, $urandom};
    endcase
    return b;
  endfunction

  // link loss: the link is down for a few cycles, with blocks lost on the way
  function automatic void plan_link_loss(int cycles, bit new_seed_first);
    gen_link_up = 1'b0;
    for (int i = 0; i < cycles; i++) begin
      cycle_t c;
      c = quiet_cycle();
      if (gen_seed_first) begin
        c.drop  = ($urandom % 2 == 0);
        c.valid = '{c.drop, c.drop};
      end else begin
        c.valid = '{$urandom % 2, 1'b0};
      end
      c.blk[0] = make_block(KIND_DATA, 0);
      c.blk[1] = make_block(KIND_DATA, 0);
      plan.push_back(c);
    end
    gen_seed_first = new_seed_first;
    gen_link_up = 1'b1;
  endfunction

  function automatic void plan_disable(int cycles);
    gen_enable = 1'b0;
    for (int i = 0; i < cycles; i++) push_kinds(KIND_DATA, KIND_DATA);
    gen_enable = 1'b1;
  endfunction

  // random traffic refill, one frame at a time, with link loss or disable anywhere in it
  function automatic void refill_random();
    int roll;
    int first_lane;
    first_lane = ($urandom % 2) ? 4 : 0;
    stream_frame(frame_length(first_lane, (variant == 3) ? 20 : 200), first_lane, $urandom);
    stream_gap((variant == 3) ? $urandom % 2 : $urandom % 4);
    if (noise_pct != 0) begin
      foreach (stream[i]) begin
        if ($urandom % 1000 < noise_pct) stream[i] = add_noise(stream[i]);
      end
    end
    roll = $urandom % 1000;
    if ((variant >= 2) && (roll < 40)) begin
      pack_stream($urandom % (stream.size() + 1));
      if (roll < 20) begin
        plan_disable(1 + $urandom % 6);
      end else if ((variant == 3) && (roll < 30)) begin
        plan_link_loss(1 + $urandom % 12, $urandom % 2);
        set_patterns();
      end else begin
        plan_link_loss(1 + $urandom % 12, gen_seed_first);
      end
    end
    pack_stream();
  endfunction

  function automatic void set_patterns();
    if (!gen_seed_first && ($urandom % 2 == 0)) begin
      // one block per beat in slot 0, as in 10GBASE-R and 25GBASE-R
      pattern_two_pct  = 0;
      pattern_one_pct  = 70 + $urandom % 30;
      pattern_late_pct = 0;
    end else begin
      pattern_two_pct  = 60 + $urandom % 30;
      pattern_one_pct  = $urandom % 10;
      pattern_late_pct = (variant == 1) ? 0 : $urandom % 5;
    end
  endfunction

  // drive and check

  function automatic void drive(cycle_t c);
    link_up = c.link_up;
    enable = c.enable;
    seed_first = c.seed_first;
    for (int s = 0; s < 2; s++) begin
      bit [65:0] line;
      line[1:0] = c.blk[s].block[1:0];
      if (c.valid[s]) begin
        line[65:2] = line_scrambler.scramble(c.blk[s].block[65:2]) ^ c.blk[s].flip;
      end else begin
        line[65:2] = {$urandom, $urandom};
      end
      if (c.blk[s].force_header) line[1:0] = c.blk[s].header;
      in_blk[s].valid = c.valid[s];
      in_blk[s].block = line;
      in_blk[s].stamp = 16'($urandom);
    end
  endfunction

  function automatic void scramble_dropped(cycle_t c);
    for (int s = 0; s < 2; s++) begin
      if (c.valid[s]) void'(line_scrambler.scramble(c.blk[s].block[65:2]));
    end
  endfunction

  function automatic void rebuild(af_beat_t b);
    if (b.close) begin
      if (!rebuild_open) fail("close with no frame open");
      finish_frame(1'b1);
    end
    if (b.sof) begin
      if (rebuild_open) fail("sof with the previous frame still open");
      rebuild_open = 1'b1;
      rebuild_err  = 1'b0;
      rebuild_bytes.delete();
    end
    for (int k = 0; k < BEAT_BYTES; k++) begin
      if (b.keep[k]) begin
        if (!rebuild_open) fail($sformatf("frame byte %0d outside a frame", k));
        rebuild_bytes.push_back(b.data[k]);
      end
    end
    if (rebuild_open && b.err) rebuild_err = 1'b1;
    if (b.eof) begin
      if (!rebuild_open) fail("eof with no frame open");
      finish_frame(b.err);
    end
  endfunction

  function automatic void finish_frame(bit err);
    rebuild_open = 1'b0;
    if (!frame_check) return;
    if (sent_frames.size() == 0) begin
      fail("frame out that was never sent");
      return;
    end
    begin
      frame_bytes_t want;
      want = sent_frames.pop_front();
      n_frames_checked++;
      if (err || rebuild_err) fail($sformatf("clean frame %0d marked failed", n_frames_checked));
      if (want != rebuild_bytes) begin
        fail($sformatf(
             "frame %0d: %0d bytes out, %0d sent",
             n_frames_checked,
             rebuild_bytes.size(),
             want.size()
             ));
      end
    end
  endfunction

  function automatic void compare(expect_t e, int tag);
    string where;
    where = (tag >= 0) ? $sformatf(" (case %0d)", tag) : "";
    if (beat.valid !== e.valid)
      fail($sformatf("valid %0b, expected %0b%s", beat.valid, e.valid, where));
    if (beat.keep !== e.keep) fail($sformatf("keep %h, expected %h%s", beat.keep, e.keep, where));
    if (beat.close !== e.close)
      fail($sformatf("close %0b, expected %0b%s", beat.close, e.close, where));
    if (beat.sof !== e.sof) fail($sformatf("sof %0b, expected %0b%s", beat.sof, e.sof, where));
    if (e.sof && (beat.sof_idx !== 4'(e.sof_idx))) begin
      fail($sformatf("sof_idx %0d, expected %0d%s", beat.sof_idx, e.sof_idx, where));
    end
    if (beat.eof !== e.eof) fail($sformatf("eof %0b, expected %0b%s", beat.eof, e.eof, where));
    if (beat.err !== e.err) fail($sformatf("err %0b, expected %0b%s", beat.err, e.err, where));
    for (int k = 0; k < BEAT_BYTES; k++) begin
      if (e.keep[k] && (beat.data[k] !== e.data[k])) begin
        fail($sformatf("data[%0d] %h, expected %h%s", k, beat.data[k], e.data[k], where));
      end
    end
    if (e.stamp_known && (beat.stamp !== e.stamp)) begin
      fail($sformatf("stamp %h, expected %h%s", beat.stamp, e.stamp, where));
    end
    if ((e.sync_hdr > 2) || (e.block_type > 2) || (e.sequence_errors > 1) || (e.opens > 1) || (e.ends > 1)) begin
      fail($sformatf(
           "model: %0d opens, %0d ends, %0d sequence errors in one beat",
           e.opens,
           e.ends,
           e.sequence_errors
           ));
    end
    check_event("SYNC_HDR", CNT_SYNC_HDR, e.sync_hdr);
    check_event("BLOCK_TYPE", CNT_BLOCK_TYPE, e.block_type);
    check_event("SEQUENCE", CNT_SEQUENCE, e.sequence_errors);
    for (int n = 0; n < NUM_COUNTERS; n++) begin
      if (!(n inside {CNT_SYNC_HDR, CNT_BLOCK_TYPE, CNT_SEQUENCE}) && (events[n] || events_second[n])) begin
        fail($sformatf("event %0d from the decoder", n));
      end
    end
  endfunction

  function automatic void check_event(string name, int index, int count);
    if ((events[index] !== (count >= 1)) || (events_second[index] !== (count >= 2))) begin
      fail($sformatf(
           "%s events %0b/%0b, expected %0d", name, events[index], events_second[index], count));
    end
  endfunction

  function automatic void tally();
    n_beats += beat.valid;
    n_close += beat.close;
    n_short += beat.sof && beat.eof;
    n_sof += beat.sof;
    n_eof += beat.eof;
    n_err_eof += beat.eof && beat.err;
    n_second_hdr += events_second[CNT_SYNC_HDR];
    n_second_type += events_second[CNT_BLOCK_TYPE];
  endfunction

  // the model steps on the inputs the decoder samples at this edge
  always @(posedge clk) begin
    if (rst_n && checking) begin
      bit valid[2];
      bit [65:0] block[2];
      bit [15:0] stamp[2];
      int tag;
      entry_e entry;
      expect_t e;
      for (int s = 0; s < 2; s++) begin
        valid[s] = in_blk[s].valid;
        block[s] = in_blk[s].block;
        stamp[s] = in_blk[s].stamp;
      end
      tag   = current_tag;
      entry = model.entry();
      if (seed_first && link_up && !model.primed && (valid[0] || valid[1])) n_seed++;
      if (!(link_up && enable) && (entry inside {ENTRY_OPEN, ENTRY_POISONED})) n_loss_close++;
      e = model.step(valid, block, stamp, link_up, enable, seed_first);
      if (tag >= 0) record_case(tag, entry, e);
      expected.push_back(e);
      expected_tag.push_back(tag);
    end
  end

  function automatic string pad(string text, int width);
    string out;
    out = text;
    while (out.len() < width) out = {out, " "};
    return out;
  endfunction

  function automatic void record_case(int tag, entry_e entry, expect_t e);
    kind_e k0;
    kind_e k1;
    k0 = model.last_kind[0];
    k1 = model.last_kind[1];
    if (case_entry.exists(tag) && (entry_e'(case_entry[tag]) != entry)) begin
      fail($sformatf(
           "case %0d entered in state %s, planned %s",
           tag,
           entry_name(
               entry
           ),
           entry_name(
               entry_e'(case_entry[tag])
           )
           ));
    end
    case_cover[entry][k0][k1]++;
    if (case_line[entry][k0][k1] == "") begin
      case_line[entry][k0][k1] = $sformatf(
          "%s %s %s| %s%s%s%s%s seq %0d hdr %0d type %0d",
          pad(
              entry_name(entry), 9
          ),
          pad(
              kind_name(k0), 8
          ),
          pad(
              kind_name(k1), 8
          ),
          e.close ? "close " : "",
          e.sof ? $sformatf(
              "sof@%0d ", e.sof_idx
          ) : "",
          e.eof ? "eof " : "",
          e.err ? "err " : "",
          (e.keep != 0) ? $sformatf(
              "keep %h ", e.keep
          ) : "",
          e.sequence_errors,
          e.sync_hdr,
          e.block_type
      );
    end
  endfunction

  // compare what the decoder registered at the last edge, then drive the next cycle
  always @(negedge clk) begin
    if (rst_n && checking && (expected.size() != 0)) begin
      compare(expected.pop_front(), expected_tag.pop_front());
      rebuild(beat);
      tally();
    end
    if (checking) begin
      cycle_t c;
      if (plan.size() == 0) begin
        if (refill_on) refill_random();
      end
      c = (plan.size() != 0) ? plan.pop_front() : quiet_cycle();
      while (c.drop) begin
        scramble_dropped(c);
        c = (plan.size() != 0) ? plan.pop_front() : quiet_cycle();
      end
      current_tag = c.tag;
      drive(c);
      cur++;
    end
  end

  task automatic run_plan();
    while (plan.size() != 0) @(posedge clk);
    repeat (SETTLE) @(posedge clk);
  endtask

  // directed parts

  // Bring the decoder to an entry state with the blocks of earlier beats, then test one beat.
  task automatic enumerate(int reps);
    int tag;
    tag = 0;
    for (int rep = 0; rep < reps; rep++) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        for (int k0 = 0; k0 < KINDS; k0++) begin
          for (int k1 = 0; k1 < KINDS; k1++) begin
            push_idle_pairs(2);
            case (entry_e'(entry))
              ENTRY_PREAMBLE:
              push_pair(plain(idle_block()), 1'b1, make_block(KIND_START, rep), 1'b1);
              ENTRY_OPEN: push_kinds(KIND_START, KIND_DATA);
              ENTRY_POISONED: begin
                push_kinds(KIND_START, KIND_DATA);
                push_pair(make_block(KIND_INVALID, $urandom), 1'b1, make_block(KIND_DATA, 0), 1'b1);
              end
              default: ;
            endcase
            case_entry[tag] = entry;
            push_kinds(kind_e'(k0), kind_e'(k1), tag);
            tag++;
          end
        end
      end
      run_plan();
    end
    push_idle_pairs(2);
    run_plan();
  endtask

  task automatic check_cover();
    for (int entry = 0; entry < ENTRIES; entry++) begin
      for (int k0 = 0; k0 < KINDS; k0++) begin
        for (int k1 = 0; k1 < KINDS; k1++) begin
          if (case_cover[entry][k0][k1] == 0) begin
            fail($sformatf(
                 "combination %s %s %s never seen",
                 entry_name(
                     entry_e'(entry)
                 ),
                 kind_name(
                     kind_e'(k0)
                 ),
                 kind_name(
                     kind_e'(k1)
                 )
                 ));
          end
        end
      end
    end
  endtask

  task automatic print_cases();
    $display("tb_rx_decode: entry     slot 0   slot 1  | marks");
    for (int entry = 0; entry < ENTRIES; entry++) begin
      for (int k0 = 0; k0 < KINDS; k0++) begin
        for (int k1 = 0; k1 < KINDS; k1++) begin
          if (case_line[entry][k0][k1] != "")
            $display("tb_rx_decode: %s", case_line[entry][k0][k1]);
        end
      end
    end
  endtask

  // beats with two boundaries, one after another
  task automatic two_boundaries(int count);
    int close_before;
    int short_before;
    close_before = n_close;
    short_before = n_short;
    push_pair(plain(idle_block()), 1'b1, make_block(KIND_START, 0), 1'b1);
    push_kinds(KIND_DATA, KIND_DATA);
    // every beat ends the open frame at its start and opens the next
    repeat (count)
      push_pair(make_block(KIND_START, $urandom), 1'b1, make_block(KIND_DATA, 0), 1'b1);
    // every beat opens a frame in slot 0 and ends it at the start in slot 1
    push_pair(make_block(KIND_START, 0), 1'b1, plain(idle_block()), 1'b1);
    push_pair(plain(idle_block()), 1'b1, make_block(KIND_START, 1), 1'b1);
    repeat (count)
      push_pair(make_block(KIND_DATA, 0), 1'b1, make_block(KIND_START, $urandom), 1'b1);
    // mixed: close, short frame ended by a terminate or a control block, terminate then start
    repeat (count) begin
      case ($urandom % 4)
        0: push_pair(make_block(KIND_START, $urandom), 1'b1, make_block(KIND_DATA, 0), 1'b1);
        1: push_pair(make_block(KIND_DATA, 0), 1'b1, make_block(KIND_START, $urandom), 1'b1);
        2:
        push_pair(make_block(KIND_TERMINATE, $urandom), 1'b1, make_block(KIND_START, $urandom),
                  1'b1);
        default:
        push_pair(make_block(KIND_START, $urandom), 1'b1, make_block(KIND_INVALID, $urandom), 1'b1);
      endcase
    end
    push_idle_pairs(2);
    run_plan();
    if (n_close - close_before < count) fail($sformatf("%0d close beats", n_close - close_before));
    if (n_short - short_before < count)
      fail($sformatf("%0d short-frame beats", n_short - short_before));
  endtask

  // invalid blocks in both slots, inside and outside a frame
  task automatic double_invalid();
    int hdr_before;
    int type_before;
    hdr_before  = n_second_hdr;
    type_before = n_second_type;
    for (int i = 0; i < 20; i++) begin
      int f0;
      int f1;
      f0 = i % 5;
      f1 = (i / 5) % 5;
      if (i % 2 == 0) begin
        push_pair(plain(idle_block()), 1'b1, make_block(KIND_START, i), 1'b1);
        push_kinds(KIND_DATA, KIND_DATA);
      end
      push_pair(make_block(KIND_INVALID, f0), 1'b1, make_block(KIND_INVALID, f1), 1'b1);
      push_pair(make_block(KIND_INVALID, 0), 1'b1, make_block(KIND_INVALID, 1), 1'b1);
      push_pair(make_block(KIND_INVALID, 2), 1'b1, make_block(KIND_INVALID, 3), 1'b1);
      push_pair(make_block(KIND_TERMINATE, i), 1'b1, plain(idle_block()), 1'b1);
    end
    push_idle_pairs(2);
    run_plan();
    if (n_second_hdr - hdr_before < 20) fail("too few double SYNC_HDR beats");
    if (n_second_type - type_before < 20) fail("too few double BLOCK_TYPE beats");
  endtask

  // link loss and disable with a frame open, a start pending or a block arriving
  task automatic loss_and_disable();
    int loss_before;
    loss_before = n_loss_close;
    for (int i = 0; i < 16; i++) begin
      push_pair(plain(idle_block()), 1'b1, make_block(KIND_START, i), 1'b1);
      if (i % 4 != 1) push_kinds(KIND_DATA, (i % 3 == 0) ? KIND_INVALID : KIND_DATA);
      if (i % 2 == 0) begin
        plan_link_loss(1 + i % 3, gen_seed_first);
      end else begin
        plan_disable(1 + i % 3);
      end
      push_kinds(KIND_DATA, KIND_TERMINATE);
      push_idle_pairs(1);
    end
    run_plan();
    if (n_loss_close - loss_before < 8) fail("too few frames closed by link loss or disable");
  endtask

  // 40GBASE-R: the first block after link-up only loads the descrambler
  task automatic first_block();
    int seed_before;
    seed_before = n_seed;
    for (int i = 0; i < 24; i++) begin
      kind_e k0;
      kind_e k1;
      plan_link_loss(2 + i % 4, 1'b1);
      k0 = kind_e'(i % 6);
      k1 = (i % 3 == 0) ? KIND_START : kind_e'((i / 6) % 6);
      push_kinds(k0, k1);
      push_kinds(KIND_DATA, KIND_DATA);
      push_pair(make_block(KIND_TERMINATE, i), 1'b1, make_block(KIND_START, i), 1'b1);
      push_kinds(KIND_DATA, KIND_TERMINATE);
      push_idle_pairs(1);
    end
    run_plan();
    if (n_seed - seed_before < 20) fail($sformatf("%0d seed blocks", n_seed - seed_before));
  endtask

  // clean frames of every short length in every slot pattern, rebuilt and compared
  task automatic clean_frames();
    frame_check = 1'b1;
    for (int len = 4; len < 48; len++) begin
      for (int lane = 0; lane < 8; lane += 4) begin
        if ((lane == 0) && (len < 8)) continue;
        for (int ipg = 0; ipg < 3; ipg++) begin
          stream_frame(len, lane, $urandom);
          stream_gap(ipg);
          pack_stream();
        end
      end
    end
    run_plan();
    frame_check = 1'b0;
    if (sent_frames.size() != 0)
      fail($sformatf("%0d clean frames never came out", sent_frames.size()));
  endtask

  task automatic reset_dut();
    checking = 1'b0;
    rst_n = 1'b0;
    gen_link_up = 1'b0;
    gen_enable = 1'b1;
    drive(quiet_cycle());
    repeat (RESET_CYCLES) @(posedge clk);
    model.reset();
    line_scrambler = new();
    @(negedge clk);
    rst_n = 1'b1;
    checking = 1'b1;
  endtask

  initial begin
    errors = 0;
    cur = 0;
    checking = 1'b0;
    frame_check = 1'b0;
    rebuild_open = 1'b0;
    current_tag = -1;
    refill_on = 1'b0;
    model = new();
    line_scrambler = new();
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("variant=%d", variant)) variant = 0;
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 100000;
    gen_seed_first = 1'b1;
    pattern_two_pct = 80;
    pattern_one_pct = 10;
    pattern_late_pct = 5;
    noise_pct = 0;
    reset_dut();

    if (test_name == "directed") begin
      // 40GBASE-R first, then one pass in the mode without the seed block
      plan_link_loss(2, 1'b1);
      enumerate(4);
      check_cover();
      print_cases();
      two_boundaries(12);
      double_invalid();
      loss_and_disable();
      first_block();
      clean_frames();
      plan_link_loss(2, 1'b0);
      enumerate(2);
      two_boundaries(8);
      loss_and_disable();
      pattern_two_pct  = 0;
      pattern_one_pct  = 80;
      pattern_late_pct = 0;
      clean_frames();
      if ((n_close == 0) || (n_short == 0)) fail("no two-boundary beats");
    end else if (test_name == "random") begin
      gen_seed_first = (variant != 3);
      set_patterns();
      noise_pct   = (variant == 1) ? 0 : (variant == 2) ? 30 : 60;
      frame_check = (variant == 1);
      plan_link_loss(2, gen_seed_first);
      push_idle_pairs(1);
      refill_on = 1'b1;
      while (cur < cycle_limit) @(posedge clk);
      refill_on = 1'b0;
      run_plan();
      if (variant == 1) begin
        if (sent_frames.size() != 0)
          fail($sformatf("%0d clean frames never came out", sent_frames.size()));
        if (n_frames_checked < 1000) fail($sformatf("only %0d frames checked", n_frames_checked));
      end else begin
        if ((n_close == 0) || (n_short == 0) || (n_second_hdr == 0) || (n_second_type == 0) ||
            (n_loss_close == 0)) begin
          fail("random traffic too thin");
        end
      end
    end else begin
      fail($sformatf("unknown test %s", test_name));
    end

    checking = 1'b0;
    $display(
        "tb_rx_decode %s/%0d: %0d cycles, %0d beats, %0d sof, %0d eof (%0d failed), %0d close, %0d short frames, %0d double SYNC_HDR, %0d double BLOCK_TYPE, %0d seed blocks, %0d closed by loss, %0d frames rebuilt",
        test_name, variant, cur, n_beats, n_sof, n_eof, n_err_eof, n_close, n_short, n_second_hdr,
        n_second_type, n_seed, n_loss_close, n_frames_checked);
    if (errors != 0) begin
      $fatal(1, "tb_rx_decode: FAIL, %0d errors", errors);
    end
    $display("tb_rx_decode: PASS");
    $finish;
  end

endmodule
