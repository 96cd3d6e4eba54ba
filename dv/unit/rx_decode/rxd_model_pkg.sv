// Reference model of the receive decode: scrambler, Clause 49 block rules and the beat format
package rxd_model_pkg;

  // block kinds as the receive rules name them
  typedef enum int {
    KIND_DATA,
    KIND_INVALID,
    KIND_START,
    KIND_TERMINATE,
    KIND_CONTROL,
    KIND_GAP
  } kind_e;

  // sync headers as stored, bit 0 first on the wire
  localparam bit [1:0] HDR_DATA = 2'b10;
  localparam bit [1:0] HDR_CTRL = 2'b01;

  localparam bit [6:0] CODE_IDLE = 7'h00;
  localparam bit [6:0] CODE_ERROR = 7'h1E;

  // Self-synchronizing scrambler, 1 + x^39 + x^58, payload bit 0 first. The same register serves
  // for both directions, because it always holds the last 58 scrambled bits.
  class scrambler;
    bit [57:0] last;

    function new();
      last = '1;
    endfunction

    function bit [63:0] scramble(bit [63:0] plain);
      bit [63:0] out;
      for (int i = 0; i < 64; i++) begin
        out[i] = plain[i] ^ last[38] ^ last[57];
        last   = {last[56:0], out[i]};
      end
      return out;
    endfunction

    function bit [63:0] descramble(bit [63:0] line);
      bit [63:0] out;
      for (int i = 0; i < 64; i++) begin
        out[i] = line[i] ^ last[38] ^ last[57];
        last   = {last[56:0], line[i]};
      end
      return out;
    endfunction
  endclass

  // one decoded block
  typedef struct {
    kind_e kind;
    bit header_bad;
    bit type_bad;
    int first_lane;
    int term_bytes;
    bit [7:0][7:0] bytes;
  } block_info_t;

  function automatic bit code_ok(bit [63:0] payload, int index);
    bit [6:0] code;
    code = payload[8+7*index+:7];
    return (code == CODE_IDLE) || (code == CODE_ERROR);
  endfunction

  // Clause 49 block classes from the sync header and the descrambled payload
  function automatic block_info_t classify(bit [65:0] block, bit [63:0] payload);
    block_info_t info;
    bit [7:0] block_type;
    int terms;

    info.kind = KIND_CONTROL;
    info.header_bad = 1'b0;
    info.type_bad = 1'b0;
    info.first_lane = 0;
    info.term_bytes = 0;
    for (int i = 0; i < 8; i++) begin
      info.bytes[i] = payload[8*i+:8];
    end

    if (block[1:0] == HDR_DATA) begin
      info.kind = KIND_DATA;
      return info;
    end
    if (block[1:0] != HDR_CTRL) begin
      info.kind = KIND_INVALID;
      info.header_bad = 1'b1;
      return info;
    end

    block_type = payload[7:0];
    terms = -1;
    case (block_type)
      8'h1E: begin
        for (int c = 0; c < 8; c++) begin
          if (!code_ok(payload, c)) info.kind = KIND_INVALID;
        end
      end
      8'h2D, 8'h4B, 8'h55: info.kind = KIND_CONTROL;
      8'h78: info.kind = KIND_START;
      8'h33, 8'h66: begin
        info.kind = KIND_START;
        info.first_lane = 4;
      end
      8'h87: terms = 0;
      8'h99: terms = 1;
      8'hAA: terms = 2;
      8'hB4: terms = 3;
      8'hCC: terms = 4;
      8'hD2: terms = 5;
      8'hE1: terms = 6;
      8'hFF: terms = 7;
      default: info.kind = KIND_INVALID;
    endcase

    // terminate: data bytes after the type byte, then codes of the lanes past /T/
    if (terms >= 0) begin
      info.kind = KIND_TERMINATE;
      info.term_bytes = terms;
      for (int c = terms + 1; c < 8; c++) begin
        if (!code_ok(payload, c)) info.kind = KIND_INVALID;
      end
    end
    if (info.kind == KIND_TERMINATE) begin
      for (int i = 0; i < 8; i++) begin
        info.bytes[i] = (i < 7) ? payload[8+8*i+:8] : 8'd0;
      end
    end
    info.type_bad = (info.kind == KIND_INVALID);
    return info;
  endfunction

  // expected beat and events of one cycle
  typedef struct {
    bit valid;
    bit [15:0][7:0] data;
    bit [15:0] keep;
    bit close;
    bit sof;
    int sof_idx;
    bit eof;
    bit err;
    bit stamp_known;
    bit [1:0][15:0] stamp;
    int sync_hdr;
    int block_type;
    int sequence_errors;
    int opens;
    int ends;
    int end_slot;
    int open_slot;
  } expect_t;

  typedef enum int {
    ENTRY_IDLE,
    ENTRY_PREAMBLE,
    ENTRY_OPEN,
    ENTRY_POISONED
  } entry_e;

  class rxd_model;
    scrambler descrambler;
    bit in_frame;
    bit failed;
    bit pending;
    int pending_lane;
    bit primed;
    kind_e last_kind[2];

    function new();
      descrambler = new();
      reset();
    endfunction

    function void reset();
      descrambler.last = '1;
      in_frame = 1'b0;
      failed = 1'b0;
      pending = 1'b0;
      pending_lane = 0;
      primed = 1'b0;
    endfunction

    function entry_e entry();
      if (in_frame) return failed ? ENTRY_POISONED : ENTRY_OPEN;
      if (pending) return ENTRY_PREAMBLE;
      return ENTRY_IDLE;
    endfunction

    // One cycle at the decoder input. The descrambler follows every valid block, and blocks are
    // decoded only while the link is up. With seed_first, the first valid block after link-up
    // only loads the descrambler.
    function expect_t step(bit valid[2], bit [65:0] block[2], bit [15:0] stamp[2], bit link_up,
                           bit enable, bit seed_first);
      expect_t e;
      bit receive;
      bit end_err;
      bit ended;

      e = '{default: 0};
      e.end_slot = -1;
      e.open_slot = -1;
      receive = link_up && enable;
      ended = 1'b0;
      end_err = 1'b0;

      if (!receive && in_frame) begin
        e.ends++;
        ended   = 1'b1;
        end_err = 1'b1;
        e.valid = 1'b1;
      end
      if (!receive) begin
        in_frame = 1'b0;
        pending  = 1'b0;
      end
      if (!link_up) primed = 1'b0;

      for (int s = 0; s < 2; s++) begin
        block_info_t info;
        bit [63:0] payload;
        last_kind[s] = KIND_GAP;
        if (!valid[s]) continue;
        payload = descrambler.descramble(block[s][65:2]);
        if (!link_up) continue;
        e.valid = 1'b1;
        e.stamp_known = 1'b1;
        e.stamp[s] = stamp[s];
        e.stamp[1-s] = valid[1-s] ? stamp[1-s] : stamp[s];
        if (seed_first && !primed) begin
          primed = 1'b1;
          last_kind[s] = KIND_CONTROL;
          continue;
        end
        primed = 1'b1;
        info = classify(block[s], payload);
        last_kind[s] = info.kind;
        e.sync_hdr += info.header_bad;
        e.block_type += info.type_bad;
        if (!receive) continue;

        case (info.kind)
          KIND_DATA, KIND_INVALID: begin
            if (pending) begin
              pending  = 1'b0;
              in_frame = 1'b1;
              failed   = (info.kind == KIND_INVALID);
              e.opens++;
              e.open_slot = s;
              e.sof_idx   = 8 * s + pending_lane;
              for (int b = pending_lane; b < 8; b++) begin
                e.keep[8*s+b] = 1'b1;
                e.data[8*s+b] = info.bytes[b];
              end
            end else if (in_frame) begin
              if (info.kind == KIND_INVALID) failed = 1'b1;
              for (int b = 0; b < 8; b++) begin
                e.keep[8*s+b] = 1'b1;
                e.data[8*s+b] = info.bytes[b];
              end
            end
          end
          KIND_TERMINATE: begin
            if (in_frame) begin
              for (int b = 0; b < info.term_bytes; b++) begin
                e.keep[8*s+b] = 1'b1;
                e.data[8*s+b] = info.bytes[b];
              end
              e.ends++;
              e.end_slot = s;
              ended = 1'b1;
              end_err = failed;
            end
            in_frame = 1'b0;
            pending  = 1'b0;
          end
          KIND_START: begin
            if (in_frame) begin
              e.ends++;
              e.end_slot = s;
              e.sequence_errors++;
              ended   = 1'b1;
              end_err = 1'b1;
            end
            in_frame = 1'b0;
            pending = 1'b1;
            pending_lane = info.first_lane;
          end
          default: begin
            if (in_frame) begin
              e.ends++;
              e.end_slot = s;
              e.sequence_errors++;
              ended   = 1'b1;
              end_err = 1'b1;
            end
            in_frame = 1'b0;
            pending  = 1'b0;
          end
        endcase
      end

      // beat format: an end in slot 0 ahead of an open in slot 1 is a close
      e.close = (e.end_slot == 0) && (e.open_slot == 1);
      e.sof   = (e.opens != 0);
      e.eof   = ended && !e.close;
      if (e.close || in_frame) begin
        e.err = failed;
      end else begin
        e.err = ended && end_err;
      end
      return e;
    endfunction
  endclass

  // plaintext block builders
  function automatic bit [65:0] control_block(bit [7:0] block_type, bit [55:0] rest);
    return {rest, block_type, HDR_CTRL};
  endfunction

  function automatic bit [65:0] idle_block(bit error = 1'b0);
    bit [55:0] rest;
    for (int c = 0; c < 8; c++) rest[7*c+:7] = error ? CODE_ERROR : CODE_IDLE;
    return control_block(8'h1E, rest);
  endfunction

  function automatic bit [65:0] data_block(bit [63:0] bytes);
    return {bytes, HDR_DATA};
  endfunction

  // start with the frame's first byte at lane 0 or 4 of the next block
  function automatic bit [65:0] start_block(int first_lane, int flavour = 0);
    bit [55:0] rest;
    if (first_lane == 0) begin
      rest = {8'hD5, {6{8'h55}}};
      return control_block(8'h78, rest);
    end
    rest = '0;
    rest[55:32] = {8'h55, 8'h55, 8'h55};
    if (flavour == 0) return control_block(8'h33, rest);
    rest[27:24] = 4'h0;
    return control_block(8'h66, rest);
  endfunction

  // terminate after count data bytes, with /I/ or /E/ in the lanes after it
  function automatic bit [65:0] terminate_block(int count, bit [55:0] bytes,
                                                bit error_codes = 1'b0);
    bit [ 7:0] types[8] = '{8'h87, 8'h99, 8'hAA, 8'hB4, 8'hCC, 8'hD2, 8'hE1, 8'hFF};
    bit [55:0] rest;
    rest = '0;
    for (int b = 0; b < count; b++) rest[8*b+:8] = bytes[8*b+:8];
    for (int c = count + 1; c < 8; c++) begin
      rest[7*c+:7] = error_codes ? CODE_ERROR : CODE_IDLE;
    end
    return control_block(types[count], rest);
  endfunction

  function automatic bit [65:0] ordered_set_block();
    bit [55:0] rest;
    rest = {8'h00, 8'h00, 8'h01, 8'h9C, 4'h0, 28'h0};
    return control_block(8'h4B, rest);
  endfunction

  function automatic string kind_name(kind_e kind);
    case (kind)
      KIND_DATA: return "data";
      KIND_INVALID: return "invalid";
      KIND_START: return "start";
      KIND_TERMINATE: return "term";
      KIND_CONTROL: return "control";
      default: return "gap";
    endcase
  endfunction

  function automatic string entry_name(entry_e entry);
    case (entry)
      ENTRY_IDLE: return "idle";
      ENTRY_PREAMBLE: return "preamble";
      ENTRY_OPEN: return "open";
      default: return "poisoned";
    endcase
  endfunction

endpackage
