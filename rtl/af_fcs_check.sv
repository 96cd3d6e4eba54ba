// CRC-32 check of every frame in the beat stream. The first stage masks the frame bytes, shifts
// them to the top of the beat and folds them into a 32-bit term. The second stage advances the
// running remainder by the byte count and checks the residue at the frame end. Frame IDs follow the
// frame starts, 0 after reset.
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
  localparam int unsigned SHIFT_W = $clog2(BEAT_BYTES);
  localparam int unsigned COUNT_W = $clog2(BEAT_BYTES + 1);
  localparam logic [CRC_W-1:0] CRC_INIT = '1;
  localparam logic [CRC_W-1:0] CRC_RESIDUE = 32'hDEBB20E3;

  typedef logic [CRC_W-1:0][CRC_W-1:0] state_matrix_t;
  typedef state_matrix_t [BEAT_BYTES:0] advance_table_t;
  typedef logic [CRC_W-1:0][DATA_W-1:0] data_matrix_t;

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

  localparam advance_table_t ADVANCE_ROWS = advance_rows();
  localparam data_matrix_t DATA_ROWS = data_rows();

  logic [FID_W-1:0] frame_fid;
  logic [FID_W-1:0] beat_fid;
  logic [DATA_W-1:0] frame_bytes;
  logic unused_fields;
  logic [SHIFT_W-1:0] top_gap;
  logic [BEAT_BYTES:0] count_select;
  logic [DATA_W-1:0] aligned;
  logic [CRC_W-1:0] data_term;

  logic stage_valid;
  logic stage_sof;
  logic stage_eof;
  logic [FID_W-1:0] stage_fid;
  logic [BEAT_BYTES:0] stage_count;
  logic [CRC_W-1:0] stage_term;

  logic [CRC_W-1:0] remainder;
  logic [CRC_W-1:0] state_in;
  logic [BEAT_BYTES:0][CRC_W-1:0] advanced;
  logic [CRC_W-1:0] state_advanced;
  logic [CRC_W-1:0] state_next;

  // the PCS error and the stamp are the verdict's business
  assign unused_fields = ^{beat.err, beat.stamp};

  // frame IDs, the first frame after reset gets 0
  assign beat_fid = beat.sof ? frame_fid + 1'b1 : frame_fid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_fid <= '1;
    end else if (beat.valid && beat.sof) begin
      frame_fid <= beat_fid;
    end
  end

  // frame bytes to the top of the beat
  always_comb begin
    logic [COUNT_W-1:0] byte_count;
    top_gap = '0;
    byte_count = '0;
    for (int unsigned index = 0; index < BEAT_BYTES; index++) begin
      frame_bytes[8*index+:8] = beat.keep[index] ? beat.data[index] : 8'h00;
      if (beat.keep[index]) begin
        top_gap = SHIFT_W'(BEAT_BYTES - 1 - index);
      end
      byte_count = byte_count + COUNT_W'(beat.keep[index]);
    end
    count_select = '0;
    count_select[byte_count] = 1'b1;
    aligned = frame_bytes << (8 * top_gap);
    for (int unsigned target = 0; target < CRC_W; target++) begin
      data_term[target] = ^(aligned & DATA_ROWS[target]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_sof   <= 1'b0;
      stage_eof   <= 1'b0;
      stage_fid   <= '0;
      stage_count <= '0;
      stage_term  <= '0;
    end else begin
      stage_valid <= beat.valid;
      stage_sof   <= beat.valid && beat.sof;
      stage_eof   <= beat.valid && beat.eof;
      stage_fid   <= beat_fid;
      stage_count <= count_select;
      stage_term  <= data_term;
    end
  end

  // remainder advanced by the byte count, one product per count
  always_comb begin
    state_in = stage_sof ? CRC_INIT : remainder;
    state_advanced = '0;
    for (int unsigned bytes = 0; bytes <= BEAT_BYTES; bytes++) begin
      for (int unsigned target = 0; target < CRC_W; target++) begin
        advanced[bytes][target] = ^(state_in & ADVANCE_ROWS[bytes][target]);
      end
      state_advanced = state_advanced | (advanced[bytes] & {CRC_W{stage_count[bytes]}});
    end
    state_next = state_advanced ^ stage_term;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remainder <= CRC_INIT;
      fcs_res   <= '0;
    end else begin
      if (stage_valid) begin
        remainder <= state_next;
      end
      fcs_res.valid <= stage_valid && stage_eof;
      fcs_res.fid   <= stage_fid;
      fcs_res.ok    <= (state_next == CRC_RESIDUE);
    end
  end

  // checks
  a_count_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid |-> $onehot(stage_count))
  else $error("af_fcs_check: byte count select not one-hot");

  a_result_follows_eof :
  assert property (@(posedge clk) disable iff (!rst_n) (stage_valid && stage_eof) |=> fcs_res.valid)
  else $error("af_fcs_check: frame end without a result");

  a_sof_first_byte :
  assert property (@(posedge clk) disable iff (!rst_n)
    (beat.valid && beat.sof) |-> beat.keep[beat.sof_idx])
  else $error("af_fcs_check: frame start without its first byte");

endmodule
