// Stimulus and reference model of the RX check testbench
package rc_model_pkg;
  import af_pkg::*;

  localparam logic [31:0] CRC_POLY = 32'hEDB88320;
  localparam logic [31:0] CRC_RESIDUE = 32'hDEBB20E3;
  localparam int MIN_FRAME = 64;
  localparam int CAUSES = $bits(af_cause_t);

  // cause bit positions in af_cause_t
  localparam int C_UDP_LENGTH = 0;
  localparam int C_GIANT = 1;
  localparam int C_RUNT = 2;
  localparam int C_LENGTH = 3;
  localparam int C_IP_HEADER = 4;
  localparam int C_FCS = 5;
  localparam int C_PCS = 6;

  typedef byte unsigned bytes_t[$];

  // CRC-32 register over bytes, bit by bit, least significant bit first, no final inversion
  function automatic logic [31:0] crc_run(logic [31:0] crc, const ref bytes_t data);
    for (int i = 0; i < data.size(); i++) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (crc[0] ^ data[i][bit_index]) begin
          crc = (crc >> 1) ^ CRC_POLY;
        end else begin
          crc = crc >> 1;
        end
      end
    end
    return crc;
  endfunction

  // payload with its FCS, least significant byte first
  function automatic bytes_t with_fcs(bytes_t payload, bit corrupt);
    bytes_t frame;
    logic [31:0] fcs;
    frame = payload;
    fcs   = ~crc_run('1, payload);
    if (corrupt) begin
      fcs[$urandom_range(31)] ^= 1'b1;
    end
    for (int i = 0; i < 4; i++) begin
      frame.push_back(fcs[8*i+:8]);
    end
    return frame;
  endfunction

  function automatic bytes_t random_bytes(int count);
    bytes_t data;
    for (int i = 0; i < count; i++) begin
      data.push_back(8'($urandom));
    end
    return data;
  endfunction

  typedef enum int {
    BK_IDLE,
    BK_START,
    BK_DATA,
    BK_INVALID,
    BK_TERM
  } block_kind_e;

  typedef struct {
    block_kind_e kind;
    int lane;
    int count;
    bit first_cause;
    byte unsigned data[8];
    bit wide;
    int empty_before;
  } block_t;

  typedef enum int {
    END_TERM,
    END_IDLE,
    END_START
  } end_kind_e;

  // one frame as the decoder opened it
  class frame_rec;
    int index;
    int fid;
    bytes_t bytes;
    int byte_beats[$];
    int byte_counts[$];
    int first_beat;
    int end_beat;
    bit ended;
    bit closed;
    bit error_end;
    int err_beat;
    bit crc_ok;
    af_cause_t causes;
    int known_beat[CAUSES];
    bit in_bad[CAUSES];
    bit first_cause;
    bit fail;
    int verdict_beat;
    bit broadcast_seen;

    // copy side
    bit decided;
    bit admitted;
    bit cut;
    bytes_t copy_bytes;

    function new(int index, int fid, int first_beat);
      this.index = index;
      this.fid = fid;
      this.first_beat = first_beat;
      this.end_beat = -1;
      this.err_beat = -1;
      for (int c = 0; c < CAUSES; c++) begin
        known_beat[c] = -1;
      end
    endfunction
  endclass

  // Block stream, its decoding into beats by the receive rules and the parser's outputs
  class rc_stream;
    block_t blocks[$];
    bit wide;
    int wide_count;
    int pending_empty;
    int planned;

    af_beat_t beats[$];
    af_pbeat_t pbeats[$];
    af_parse_evt_t pevts[$];
    int pair_lag[$];
    frame_rec frames[$];

    // statistics of the beat stream
    int n_close;
    int n_close_flush;
    int n_sof_eof;
    int n_term_start;
    int n_bare_end;

    // random cause settings
    int cause_pct;

    function new();
      wide = 1'b0;
      wide_count = 0;
      pending_empty = 0;
      planned = 0;
      cause_pct = 0;
    endfunction

    function void push(block_t block);
      block.wide = wide;
      block.empty_before = pending_empty;
      pending_empty = 0;
      blocks.push_back(block);
      if (wide) begin
        wide_count++;
      end
    endfunction

    function void idle(int count = 1);
      block_t block;
      block = '{kind: BK_IDLE, default: 0};
      block.kind = BK_IDLE;
      for (int i = 0; i < count; i++) begin
        push(block);
      end
    endfunction

    // empty beats before the next beat
    function void empty(int count);
      pending_empty += count;
    endfunction

    // switch between one and two blocks per beat, between frames only
    function void set_wide(bit on);
      if (wide && (wide_count % 2 != 0)) begin
        idle();
      end
      wide = on;
      wide_count = 0;
    endfunction

    // idles until the next block falls in the given slot of a 16-byte beat
    function void to_slot(int slot);
      if (wide && (wide_count % 2 != slot)) begin
        idle();
      end
    endfunction

    function void start(int lane, bit first_cause = 1'b0);
      block_t block;
      block = '{kind: BK_IDLE, default: 0};
      block.kind = BK_START;
      block.lane = lane;
      block.first_cause = first_cause;
      push(block);
    endfunction

    function void data_block(bytes_t data, bit invalid);
      block_t block;
      block = '{kind: BK_IDLE, default: 0};
      block.kind = invalid ? BK_INVALID : BK_DATA;
      for (int i = 0; i < 8; i++) begin
        block.data[i] = (i < data.size()) ? data[i] : 8'($urandom);
      end
      push(block);
    endfunction

    function void term(bytes_t data);
      block_t block;
      block = '{kind: BK_IDLE, default: 0};
      block.kind = BK_TERM;
      block.count = data.size();
      for (int i = 0; i < 8; i++) begin
        block.data[i] = (i < data.size()) ? data[i] : 8'($urandom);
      end
      push(block);
    endfunction

    // A frame from its start block. END_IDLE and END_START end it after whole blocks, and
    // END_START leaves the closing start to the next frame. After a start in lane 4 the first
    // block holds the preamble end and four frame bytes. A terminate right after the start opens
    // nothing. invalid_at marks one data block (from 1) as invalid, and first_cause gives
    // the frame a header cause known at its first beat.
    function void frame(bytes_t bytes, int lane, end_kind_e end_kind, int invalid_at = 0,
                        bit first_cause = 1'b0);
      bytes_t rest;
      bytes_t chunk;
      int block_index;
      planned++;
      start(lane, first_cause);
      rest = bytes;
      block_index = 1;
      if (lane == 4) begin
        chunk = '{8'h55, 8'h55, 8'h55, 8'hD5};
        for (int i = 0; i < 4 && rest.size() > 0; i++) begin
          chunk.push_back(rest.pop_front());
        end
        data_block(chunk, invalid_at == block_index);
        block_index++;
      end
      while (rest.size() >= 8 || ((end_kind != END_TERM) && (rest.size() > 0))) begin
        chunk = {};
        for (int i = 0; i < 8 && rest.size() > 0; i++) begin
          chunk.push_back(rest.pop_front());
        end
        data_block(chunk, invalid_at == block_index);
        block_index++;
      end
      case (end_kind)
        END_TERM: term(rest);
        END_IDLE: idle();
        default:  ;
      endcase
    endfunction

    // decode the blocks into beats by the receive rules, then tag them as the parser does
    function void build(int gap_pct);
      int index;
      frame_rec cur;
      int pending;
      bit pending_cause;
      int next_fid;
      int frame_count;
      int last_fid;
      index = 0;
      cur = null;
      pending = -1;
      pending_cause = 1'b0;
      next_fid = 0;
      frame_count = 0;
      last_fid = 0;
      if (wide && (wide_count % 2 != 0)) begin
        idle();
      end
      while (index < blocks.size()) begin
        af_beat_t beat;
        af_pbeat_t pbeat;
        int slots;
        frame_rec beat_frame;
        frame_rec closed_by_start;
        bit error_here;
        int beat_index;
        int frame_bytes;
        int empties;

        empties = blocks[index].empty_before;
        if ((gap_pct > 0) && ($urandom_range(99) < gap_pct)) begin
          empties += $urandom_range(2, 1);
        end
        for (int e = 0; e < empties; e++) begin
          beat = '0;
          beat.data = {$urandom, $urandom, $urandom, $urandom};
          beats.push_back(beat);
          pbeat = '0;
          pbeat.beat = beat;
          pbeat.fid = FID_W'(last_fid);
          pbeats.push_back(pbeat);
          pevts.push_back('0);
          pair_lag.push_back(0);
        end

        beat_index = beats.size();
        slots = blocks[index].wide ? 2 : 1;
        beat = '0;
        beat.valid = 1'b1;
        beat.data = {$urandom, $urandom, $urandom, $urandom};
        beat_frame = null;
        closed_by_start = null;
        error_here = 1'b0;
        frame_bytes = 0;
        for (int slot = 0; slot < slots; slot++) begin
          block_t block;
          block = blocks[index+slot];
          case (block.kind)
            BK_START: begin
              if (cur != null) begin
                cur.error_end = 1'b1;
                cur.ended = 1'b1;
                cur.end_beat = beat_index;
                if (slot == 0) begin
                  closed_by_start = cur;
                end else begin
                  beat_frame = cur;
                  beat.eof   = 1'b1;
                  error_here = 1'b1;
                end
                cur = null;
              end
              pending = block.lane;
              pending_cause = block.first_cause;
            end
            BK_DATA, BK_INVALID: begin
              int first;
              first = -1;
              if (pending >= 0) begin
                cur = new(frame_count, next_fid, beat_index);
                cur.first_cause = pending_cause;
                frames.push_back(cur);
                frame_count++;
                last_fid = next_fid;
                next_fid = (next_fid + 1) % NUM_FIDS;
                first = pending;
                pending = -1;
                beat.sof = 1'b1;
                beat.sof_idx = 4'(8 * slot + first);
              end else if (cur != null) begin
                first = 0;
              end
              if (first >= 0) begin
                for (int b = first; b < 8; b++) begin
                  beat.data[8*slot+b] = block.data[b];
                  beat.keep[8*slot+b] = 1'b1;
                  cur.bytes.push_back(block.data[b]);
                  frame_bytes++;
                end
                beat_frame = cur;
                if (block.kind == BK_INVALID) begin
                  error_here = 1'b1;
                  if (cur.err_beat < 0) begin
                    cur.err_beat = beat_index;
                  end
                end
              end
            end
            BK_TERM: begin
              if (pending >= 0) begin
                pending = -1;
              end else if (cur != null) begin
                for (int b = 0; b < block.count; b++) begin
                  beat.data[8*slot+b] = block.data[b];
                  beat.keep[8*slot+b] = 1'b1;
                  cur.bytes.push_back(block.data[b]);
                  frame_bytes++;
                end
                cur.ended = 1'b1;
                cur.end_beat = beat_index;
                beat_frame = cur;
                beat.eof = 1'b1;
                cur = null;
              end
            end
            default: begin
              if (pending >= 0) begin
                pending = -1;
              end else if (cur != null) begin
                cur.error_end = 1'b1;
                cur.ended = 1'b1;
                cur.end_beat = beat_index;
                beat_frame = cur;
                beat.eof = 1'b1;
                error_here = 1'b1;
                cur = null;
              end
            end
          endcase
        end
        index += slots;

        // a start in slot 0 that closes a frame is a close only if slot 1 opens the next one
        pbeat = '0;
        if (closed_by_start != null) begin
          if (beat.sof) begin
            beat.close = 1'b1;
            closed_by_start.closed = 1'b1;
            pbeat.close_fid = FID_W'(closed_by_start.fid);
            n_close++;
            if (closed_by_start.bytes.size() % 16 != 0) begin
              n_close_flush++;
            end
          end else begin
            beat_frame = closed_by_start;
            beat.eof   = 1'b1;
            error_here = 1'b1;
            n_bare_end++;
          end
        end
        if (beat.sof && beat.eof) begin
          n_sof_eof++;
        end
        if (slots == 2 && beat.eof && !beat.sof && blocks[index-1].kind == BK_START
            && blocks[index-2].kind == BK_TERM) begin
          n_term_start++;
        end
        beat.err = error_here;
        if (beat_frame != null) begin
          beat_frame.byte_beats.push_back(beat_index);
          beat_frame.byte_counts.push_back(frame_bytes);
          if (error_here && (beat_frame.err_beat < 0)) begin
            beat_frame.err_beat = beat_index;
          end
        end
        pbeat.beat = beat;
        pbeat.fid  = FID_W'((beat_frame != null) ? beat_frame.fid : last_fid);
        beats.push_back(beat);
        pbeats.push_back(pbeat);
        pevts.push_back('0);
        pair_lag.push_back((slots == 2) ? 3 : 2);
      end
      if (cur != null) begin
        $fatal(1, "rc_model: stream ends inside a frame");
      end
      foreach (frames[i]) begin
        assign_causes(frames[i]);
      end
      foreach (frames[i]) begin
        add_events(frames[i]);
      end
    endfunction

    // the parser's causes and the beats at which each becomes known
    function void assign_causes(frame_rec f);
      int current_beats[$];
      current_beats = f.byte_beats;
      if (f.closed) begin
        // the close beat belongs to the new frame, so causes found there come with done only
        f.known_beat[C_PCS] = f.end_beat;
      end else if (f.err_beat >= 0) begin
        f.known_beat[C_PCS] = f.err_beat;
        f.in_bad[C_PCS] = 1'b1;
      end else if (f.error_end) begin
        f.known_beat[C_PCS] = f.end_beat;
        f.in_bad[C_PCS] = 1'b1;
      end
      if (f.bytes.size() < MIN_FRAME) begin
        f.known_beat[C_RUNT] = f.end_beat;
        f.in_bad[C_RUNT] = !f.closed;
      end
      foreach (current_beats[i]) begin
        if (current_beats[i] == f.end_beat && f.closed) begin
          current_beats.delete(i);
          break;
        end
      end
      if (f.first_cause) begin
        f.known_beat[C_IP_HEADER] = f.first_beat;
        f.in_bad[C_IP_HEADER] = 1'b1;
      end
      for (int c = 0; c < CAUSES; c++) begin
        if ((c == C_IP_HEADER || c == C_LENGTH || c == C_UDP_LENGTH) && (f.known_beat[c] < 0)
            && (cause_pct > 0)
            && ($urandom_range(
                99
            ) < cause_pct)) begin
          f.known_beat[c] = current_beats[$urandom_range(current_beats.size()-1)];
          f.in_bad[c] = 1'b1;
        end
      end
      f.causes = '0;
      for (int c = 0; c < CAUSES; c++) begin
        if (f.known_beat[c] >= 0) begin
          f.causes[c] = 1'b1;
        end
      end
      f.crc_ok = (crc_run('1, f.bytes) == CRC_RESIDUE);
      f.fail   = (f.causes != '0) || !f.crc_ok;
      if (!f.fail) begin
        f.verdict_beat = f.end_beat;
      end else begin
        f.verdict_beat = f.end_beat;
        for (int c = 0; c < CAUSES; c++) begin
          if (f.known_beat[c] >= 0 && f.in_bad[c] && f.known_beat[c] < f.verdict_beat) begin
            f.verdict_beat = f.known_beat[c];
          end
        end
      end
    endfunction

    // alloc at the first beat, bad as causes become known, done with the final set
    function void add_events(frame_rec f);
      af_parse_evt_t evt;
      evt = pevts[f.first_beat];
      evt.alloc = 1'b1;
      evt.alloc_id = FID_W'(f.fid);
      pevts[f.first_beat] = evt;
      for (int c = 0; c < CAUSES; c++) begin
        if (f.known_beat[c] >= 0 && f.in_bad[c]) begin
          evt = pevts[f.known_beat[c]];
          if (evt.bad && (evt.bad_id != FID_W'(f.fid))) begin
            $fatal(1, "rc_model: two frames report early failures in one beat");
          end
          evt.bad = 1'b1;
          evt.bad_id = FID_W'(f.fid);
          evt.bad_cause[c] = 1'b1;
          pevts[f.known_beat[c]] = evt;
        end
      end
      evt = pevts[f.end_beat];
      evt.done = 1'b1;
      evt.done_id = FID_W'(f.fid);
      evt.done_cause = f.causes;
      pevts[f.end_beat] = evt;
    endfunction
  endclass

endpackage
