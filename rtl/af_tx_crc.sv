// TX frame CRC-32 over patched lines
//
// Lines arrive at most one per cycle, every one full except the frame's last. Each line is
// registered here first, and in the next cycle we fold in the whole line, or the last line's
// 1 to 16 bytes as whole words and then the remaining 0 to 3 bytes. The frame's CRC is therefore
// final in the cycle after its last line, and it is held until the next frame's first line.
module af_tx_crc
  import af_pkg::*;
#(
    localparam int unsigned LINE_BYTES = BEAT_BYTES,
    localparam int unsigned COUNT_W = $clog2(LINE_BYTES + 1),
    localparam int unsigned CRC_W = 32
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    input  logic                       in_first,
    input  logic                       in_last,
    input  logic [LINE_BYTES-1:0][7:0] in_data,
    input  logic [   COUNT_W-1:0]      in_bytes,
    output logic [     CRC_W-1:0]      crc,
    output logic                       crc_done
);

  localparam logic [CRC_W-1:0] CRC_INIT = '1;
  localparam int unsigned WORD_BYTES = 4;
  localparam int unsigned REST_BYTES = WORD_BYTES - 1;
  localparam int unsigned MASK_W = CRC_W + 8 * LINE_BYTES;

  typedef logic [LINE_BYTES-1:0][7:0] line_t;
  typedef logic [CRC_W-1:0][MASK_W-1:0] crc_masks_t;

  function automatic logic [CRC_W-1:0] crc_bytes(input logic [CRC_W-1:0] state, input line_t data,
                                                 input int unsigned count);
    logic [CRC_W-1:0] value;
    value = state;
    for (int unsigned index = 0; index < count; index++) begin
      value = crc32_byte(value, data[index]);
    end
    return value;
  endfunction

  // The CRC after count bytes is linear in {data, state}. We tabulate, for every result bit, the
  // input bits it depends on, so synthesis sees one balanced XOR tree per bit instead of a chain.
  function automatic crc_masks_t crc_masks(input int unsigned count);
    crc_masks_t masks;
    logic [MASK_W-1:0] unit;
    logic [CRC_W-1:0] value;
    masks = '0;
    for (int unsigned bit_index = 0; bit_index < CRC_W + 8 * count; bit_index++) begin
      unit = '0;
      unit[bit_index] = 1'b1;
      value = crc_bytes(unit[CRC_W-1:0], line_t'(unit[MASK_W-1:CRC_W]), count);
      for (int unsigned out_bit = 0; out_bit < CRC_W; out_bit++) begin
        masks[out_bit][bit_index] = value[out_bit];
      end
    end
    return masks;
  endfunction

  function automatic logic [CRC_W-1:0] crc_apply(input crc_masks_t masks,
                                                 input logic [CRC_W-1:0] state, input line_t data);
    logic [CRC_W-1:0] value;
    for (int unsigned out_bit = 0; out_bit < CRC_W; out_bit++) begin
      value[out_bit] = ^({data, state} & masks[out_bit]);
    end
    return value;
  endfunction

  localparam crc_masks_t MASKS_4 = crc_masks(4);
  localparam crc_masks_t MASKS_8 = crc_masks(8);
  localparam crc_masks_t MASKS_12 = crc_masks(12);
  localparam crc_masks_t MASKS_16 = crc_masks(16);
  localparam crc_masks_t MASKS_1 = crc_masks(1);
  localparam crc_masks_t MASKS_2 = crc_masks(2);
  localparam crc_masks_t MASKS_3 = crc_masks(3);

  // Input register. It loads in every cycle without an enable, because the rest is read only
  // behind in_valid_q, and that keeps the late valid off the data flops.
  logic in_valid_q;
  logic in_first_q;
  logic in_last_q;
  line_t data_q;
  logic [COUNT_W-1:0] bytes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_first_q <= 1'b0;
      in_last_q <= 1'b0;
      bytes_q <= '0;
    end else begin
      in_valid_q <= in_valid;
      in_first_q <= in_first;
      in_last_q <= in_last;
      bytes_q <= in_bytes;
    end
  end

  always_ff @(posedge clk) begin
    data_q <= in_data;
  end

  // whole words, then the last 0 to 3 bytes
  logic [CRC_W-1:0] word_crc;
  logic [REST_BYTES-1:0][7:0] rest;
  logic [CRC_W-1:0] line_crc;
  logic [CRC_W-1:0] state_q;

  always_comb begin
    case (bytes_q[COUNT_W-1:2])
      3'd1: begin
        word_crc = crc_apply(MASKS_4, state_q, data_q);
        rest = data_q[WORD_BYTES+:REST_BYTES];
      end
      3'd2: begin
        word_crc = crc_apply(MASKS_8, state_q, data_q);
        rest = data_q[2*WORD_BYTES+:REST_BYTES];
      end
      3'd3: begin
        word_crc = crc_apply(MASKS_12, state_q, data_q);
        rest = data_q[3*WORD_BYTES+:REST_BYTES];
      end
      3'd4: begin
        word_crc = crc_apply(MASKS_16, state_q, data_q);
        rest = '0;
      end
      default: begin
        word_crc = state_q;
        rest = data_q[0+:REST_BYTES];
      end
    endcase
  end

  always_comb begin
    case (bytes_q[1:0])
      2'd1: line_crc = crc_apply(MASKS_1, word_crc, line_t'(rest));
      2'd2: line_crc = crc_apply(MASKS_2, word_crc, line_t'(rest));
      2'd3: line_crc = crc_apply(MASKS_3, word_crc, line_t'(rest));
      default: line_crc = word_crc;
    endcase
  end

  // Only full lines feed back, because every line but the last is full. The state goes back to
  // its initial value after the last line, so no first-line select sits in the loop or in front of
  // the last line's CRC, which goes out in the cycle after its line for the tail to use at once.
  logic done_q;
  logic [CRC_W-1:0] crc_q;
  logic final_now;

  assign final_now = in_valid_q && in_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CRC_INIT;
      crc_q   <= CRC_INIT;
      done_q  <= 1'b0;
    end else begin
      if (final_now) begin
        state_q <= CRC_INIT;
      end else if (in_valid_q) begin
        state_q <= word_crc;
      end
      if (final_now) begin
        crc_q <= line_crc;
      end
      if (in_valid && in_first) begin
        done_q <= 1'b0;
      end else if (final_now) begin
        done_q <= 1'b1;
      end
    end
  end

  assign crc = final_now ? line_crc : crc_q;
  assign crc_done = final_now || done_q;

  // checks
  a_full_unless_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && !in_last |-> (in_bytes == COUNT_W'(LINE_BYTES)))
  else $error("af_tx_crc: short line before the last");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> (in_bytes != '0) && (in_bytes <= COUNT_W'(LINE_BYTES)))
  else $error("af_tx_crc: line byte count out of range");

  a_first_from_init :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid_q && in_first_q |-> state_q == CRC_INIT)
  else $error("af_tx_crc: frame's first line on a state left over from another frame");

  a_last_settles :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_last |=> !in_valid)
  else $error("af_tx_crc: line right after the frame's last");

endmodule
