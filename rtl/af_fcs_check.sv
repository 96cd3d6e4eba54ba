// CRC-32 check of every frame in the beat stream, one beat per cycle in a single stage. The frame
// bytes of the beat are shifted to the top and folded into a 32-bit term, and the running
// remainder is advanced by the byte count and checked against the residue at the frame end. A
// beat with close ends the open frame on the remainder it holds and starts the next one, so each
// frame end gives one result.
module af_fcs_check
  import af_pkg::*;
#(
    parameter type beat_t = af_pkg::af_beat_t,
    parameter type fcs_res_t = af_pkg::af_fcs_res_t
) (
    input  logic     clk,
    input  logic     rst_n,
    input  beat_t    beat,
    output fcs_res_t fcs_res
);

  localparam int unsigned CRC_W = 32;
  localparam int unsigned DATA_W = BEAT_BYTES * 8;
  localparam logic [CRC_W-1:0] CRC_INIT = '1;
  localparam logic [CRC_W-1:0] CRC_RESIDUE = 32'hDEBB20E3;

  typedef logic [CRC_W-1:0][CRC_W-1:0] state_matrix_t;
  typedef state_matrix_t [BEAT_BYTES:0] advance_table_t;
  typedef logic [CRC_W-1:0][DATA_W-1:0] data_matrix_t;
  typedef logic [BEAT_BYTES:0][CRC_W-1:0] count_states_t;

  // remainder after some zero bytes, from a given remainder
  function automatic logic [CRC_W-1:0] advance(input logic [CRC_W-1:0] state,
                                               input int unsigned bytes);
    logic [CRC_W-1:0] result;
    result = state;
    for (int unsigned count = 0; count < bytes; count++) begin
      result = crc32_byte(result, 8'h00);
    end
    return result;
  endfunction

  // row i selects the remainder bits that feed bit i after a given number of bytes
  function automatic advance_table_t advance_rows();
    advance_table_t rows;
    logic [CRC_W-1:0] column;
    for (int unsigned bytes = 0; bytes <= BEAT_BYTES; bytes++) begin
      for (int unsigned source = 0; source < CRC_W; source++) begin
        column = advance(CRC_W'(1'b1) << source, bytes);
        for (int unsigned target = 0; target < CRC_W; target++) begin
          rows[bytes][target][source] = column[target];
        end
      end
    end
    return rows;
  endfunction

  // row i selects the beat bits that feed bit i when the data ends at the last byte
  function automatic data_matrix_t data_rows();
    data_matrix_t rows;
    logic [CRC_W-1:0] column;
    for (int unsigned source = 0; source < DATA_W; source++) begin
      column = crc32_byte('0, 8'(1'b1) << (source % 8));
      column = advance(column, BEAT_BYTES - 1 - source / 8);
      for (int unsigned target = 0; target < CRC_W; target++) begin
        rows[target][source] = column[target];
      end
    end
    return rows;
  endfunction

  // the initial remainder after each byte count
  function automatic count_states_t init_states();
    count_states_t states;
    for (int unsigned bytes = 0; bytes <= BEAT_BYTES; bytes++) begin
      states[bytes] = advance(CRC_INIT, bytes);
    end
    return states;
  endfunction

  localparam advance_table_t ADVANCE_ROWS = advance_rows();
  localparam data_matrix_t DATA_ROWS = data_rows();
  localparam count_states_t INIT_STATES = init_states();

  logic [FID_W-1:0] frame_fid;
  logic [FID_W-1:0] next_fid;
  logic start;
  logic closed;
  logic ended;
  logic [DATA_W-1:0] frame_bytes;
  logic unused_fields;
  logic [BEAT_BYTES-1:0] first_byte;
  logic [BEAT_BYTES-1:0] last_byte;
  logic [BEAT_BYTES:0] count_select;
  logic [DATA_W-1:0] aligned;
  logic [CRC_W-1:0] data_term;

  logic [CRC_W-1:0] remainder;
  count_states_t held_advanced;
  logic [CRC_W-1:0] held_selected;
  logic [CRC_W-1:0] init_selected;
  logic [CRC_W-1:0] held_next;
  logic [CRC_W-1:0] init_next;
  logic [CRC_W-1:0] state_next;
  logic held_ok;
  logic init_ok;

  // the PCS error, the start index and the stamp are the verdict's and the parser's business
  assign unused_fields = ^{beat.err, beat.sof_idx, beat.stamp};

  // frame IDs, the first frame after reset gets 0
  assign next_fid = frame_fid + 1'b1;
  assign start = beat.valid && beat.sof;
  assign closed = beat.valid && beat.close;
  assign ended = beat.valid && beat.eof;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_fid <= '1;
    end else if (start) begin
      frame_fid <= next_fid;
    end
  end

  // Frame bytes to the top of the beat. The kept bytes are one run, so the shift is selected by
  // the one-hot position of its last byte rather than by an encoded amount, and the byte count
  // by the pair of its first and last byte rather than by an adder.
  assign first_byte = beat.keep & ~(beat.keep << 1);
  assign last_byte  = beat.keep & ~(beat.keep >> 1);

  always_comb begin
    count_select = '0;
    count_select[0] = (beat.keep == '0);
    for (int unsigned first = 0; first < BEAT_BYTES; first++) begin
      for (int unsigned last = first; last < BEAT_BYTES; last++) begin
        count_select[last-first+1] |= first_byte[first] && last_byte[last];
      end
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < BEAT_BYTES; index++) begin
      frame_bytes[8*index+:8] = beat.keep[index] ? beat.data[index] : 8'h00;
    end
    aligned = '0;
    for (int unsigned last = 0; last < BEAT_BYTES; last++) begin
      aligned = aligned | ((frame_bytes << (8 * (BEAT_BYTES - 1 - last)))
                           & {DATA_W{last_byte[last]}});
    end
    for (int unsigned target = 0; target < CRC_W; target++) begin
      data_term[target] = ^(aligned & DATA_ROWS[target]);
    end
  end

  // Remainder advanced by the byte count, one product per count. The start of a frame picks the
  // initial value after the products, not ahead of them, to keep sof off the deep XOR trees.
  always_comb begin
    held_selected = '0;
    init_selected = '0;
    for (int unsigned bytes = 0; bytes <= BEAT_BYTES; bytes++) begin
      for (int unsigned target = 0; target < CRC_W; target++) begin
        held_advanced[bytes][target] = ^(remainder & ADVANCE_ROWS[bytes][target]);
      end
      held_selected = held_selected | (held_advanced[bytes] & {CRC_W{count_select[bytes]}});
      init_selected = init_selected | (INIT_STATES[bytes] & {CRC_W{count_select[bytes]}});
    end
    held_next = held_selected ^ data_term;
    init_next = init_selected ^ data_term;
    held_ok = (held_next == CRC_RESIDUE);
    init_ok = (init_next == CRC_RESIDUE);
    state_next = beat.sof ? init_next : held_next;
  end

  // A closed frame has no bytes in its closing beat, so its check is on the remainder it holds.
  // The frame that opens in that beat cannot end in it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remainder <= CRC_INIT;
      fcs_res   <= '0;
    end else begin
      if (beat.valid) begin
        remainder <= state_next;
      end
      fcs_res.valid <= closed || ended;
      if (beat.close) begin
        fcs_res.fid <= frame_fid;
        fcs_res.ok  <= (remainder == CRC_RESIDUE);
      end else begin
        fcs_res.fid <= beat.sof ? next_fid : frame_fid;
        fcs_res.ok  <= beat.sof ? init_ok : held_ok;
      end
    end
  end

  // checks
  logic frame_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open <= 1'b0;
    end else if (ended) begin
      frame_open <= 1'b0;
    end else if (start) begin
      frame_open <= 1'b1;
    end
  end

  // the frame IDs follow the parser's only while starts and ends alternate
  a_start_closed :
  assert property (@(posedge clk) disable iff (!rst_n) start && !closed |-> !frame_open)
  else $error("af_fcs_check: frame start while a frame is open");

  a_end_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      (closed || ended) |-> frame_open || (start && !closed))
  else $error("af_fcs_check: frame end without an open frame");

  a_sof_first_byte :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> beat.keep[beat.sof_idx])
  else $error("af_fcs_check: frame start without its first byte");

  a_keep_one_run :
  assert property (@(posedge clk) disable iff (!rst_n) beat.valid |-> $onehot0(last_byte))
  else $error("af_fcs_check: frame bytes of the beat not in one run");

  a_close_with_start :
  assert property (@(posedge clk) disable iff (!rst_n) closed |-> beat.sof && !beat.eof)
  else $error("af_fcs_check: close without a new frame, or with a frame end");

endmodule
