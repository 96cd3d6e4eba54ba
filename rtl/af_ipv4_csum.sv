// IPv4 header checksum of the frame parser
//
// The header bounds of every tag count are kept relative to lane 0 of the next beat, so the lane
// mask of a beat is a compare of registers with constants. The beat's header words and the running
// sum are added modulo 0xFFFF in carry-save form, and the sum stays in that form between beats.
// The header passes when the two vectors of the settled tag count add to a multiple of 0xFFFF.
module af_ipv4_csum
  import af_pkg::*;
#(
    parameter type hdr_pos_t = logic signed [LEN_W+1:0],
    parameter int unsigned MAX_TAGS = 2
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic     [      BEAT_BYTES-1:0][7:0] data,
    input  logic     [      BEAT_BYTES-1:0]      keep,
    input  logic                                 act,
    input  logic                                 frame_end,
    input  logic                                 close,
    input  logic                                 sof_raw,
    input  logic     [      BEAT_BYTES-1:0]      sof_at,
    input  logic     [$clog2(BEAT_BYTES):0]      nbytes,
    input  logic     [          MAX_TAGS:0][3:0] ihl,
    input  logic     [          MAX_TAGS:0]      tag_hot,
    output hdr_pos_t [          MAX_TAGS:0]      hdr_to,
    output hdr_pos_t [          MAX_TAGS:0]      hdr_to_q,
    output logic                                 folds
);

  localparam int unsigned CSUM_W = 16;
  localparam int unsigned WORDS = BEAT_BYTES / 2;
  localparam int unsigned ETH_HDR = 14;
  localparam int unsigned TAG_BYTES = 4;
  localparam logic [3:0] IHL_MIN = 4'd5;

  typedef logic [LEN_W-1:0] len_t;

  function automatic len_t l2_bytes(input logic [1:0] tag_count);
    return len_t'(ETH_HDR) + len_t'(TAG_BYTES) * len_t'(tag_count);
  endfunction

  // 3:2 adder modulo 0xFFFF: sum, then carry with bit 15 rotated into bit 0
  function automatic logic [1:0][CSUM_W-1:0] add3(
      input logic [CSUM_W-1:0] a, input logic [CSUM_W-1:0] b, input logic [CSUM_W-1:0] c);
    logic [CSUM_W-1:0] carry;
    carry = (a & b) | (a & c) | (b & c);
    return {{carry[CSUM_W-2:0], carry[CSUM_W-1]}, a ^ b ^ c};
  endfunction

  logic [1:0][CSUM_W-1:0] csum_q;
  logic [1:0][CSUM_W-1:0] csum_sum;
  hdr_pos_t [MAX_TAGS:0] hdr_from_q;

  // header bounds and lane mask
  logic [MAX_TAGS:0][BEAT_BYTES-1:0] in_hdr;
  hdr_pos_t [MAX_TAGS:0] hdr_start;
  hdr_pos_t [MAX_TAGS:0] hdr_end;
  hdr_pos_t [MAX_TAGS:0] hdr_from;

  // A start of frame beat holds no byte past the first 20 of the header. The raw keep is enough
  // for the words, because a header cut at the maximum length is never complete.
  always_comb begin
    for (int unsigned t = 0; t <= MAX_TAGS; t++) begin
      hdr_start[t] = sof_raw ? hdr_pos_t'(l2_bytes(2'(t))) : hdr_from_q[t];
      hdr_end[t] = hdr_start[t] + hdr_pos_t'({(ihl[t] < IHL_MIN) ? IHL_MIN : ihl[t], 2'b00});
      hdr_from[t] = hdr_start[t] - hdr_pos_t'(nbytes);
      hdr_to[t] = hdr_end[t] - hdr_pos_t'(nbytes);
      for (int k = 0; k < int'(BEAT_BYTES); k++) begin
        in_hdr[t][k] = (hdr_pos_t'(k) >= hdr_from_q[t]) && (hdr_pos_t'(k) < hdr_to_q[t]);
        if (k >= int'(l2_bytes(2'(t)))) begin
          for (int j = 0; j <= k - int'(l2_bytes(2'(t))); j++) begin
            in_hdr[t][k] = in_hdr[t][k] || sof_at[j];
          end
        end
      end
    end
  end

  // Each carry out of bit 15 is fed back into bit 0, so no carry chain is needed. An all-zero
  // header would pass too, but its version has already failed.
  always_comb begin
    logic [MAX_TAGS:0][WORDS-1:0][CSUM_W-1:0] word;
    logic [MAX_TAGS:0][1:0][CSUM_W-1:0] part_a;
    logic [MAX_TAGS:0][1:0][CSUM_W-1:0] part_b;
    logic [MAX_TAGS:0][1:0][CSUM_W-1:0] part_c;
    logic [MAX_TAGS:0][1:0][CSUM_W-1:0] part_d;
    logic [MAX_TAGS:0][1:0][CSUM_W-1:0] part_e;
    logic [MAX_TAGS:0][1:0][CSUM_W-1:0] part_f;
    logic [MAX_TAGS:0][1:0][CSUM_W-1:0] part_g;
    logic [MAX_TAGS:0][1:0][CSUM_W-1:0] pair;
    logic [MAX_TAGS:0] folds_at;
    for (int unsigned t = 0; t <= MAX_TAGS; t++) begin
      for (int w = 0; w < int'(WORDS); w++) begin
        word[t][w] = {
          (in_hdr[t][2*w] && keep[2*w]) ? data[2*w] : 8'd0,
          (in_hdr[t][2*w+1] && keep[2*w+1]) ? data[2*w+1] : 8'd0
        };
      end

      // ten terms to two
      part_a[t] = add3(word[t][0], word[t][1], word[t][2]);
      part_b[t] = add3(word[t][3], word[t][4], word[t][5]);
      part_c[t] = add3(word[t][6], word[t][7], csum_q[0]);
      part_d[t] = add3(part_a[t][0], part_a[t][1], part_b[t][0]);
      part_e[t] = add3(part_b[t][1], part_c[t][0], part_c[t][1]);
      part_f[t] = add3(part_d[t][0], part_d[t][1], part_e[t][0]);
      part_g[t] = add3(part_f[t][0], part_f[t][1], part_e[t][1]);
      pair[t] = add3(part_g[t][0], part_g[t][1], csum_q[1]);

      folds_at[t] = ((pair[t][0] ^ pair[t][1]) == '1) || ((pair[t][0] & pair[t][1]) == '1)
                  || ((pair[t][0] | pair[t][1]) == '0);
    end
    csum_sum = '0;
    for (int unsigned t = 0; t <= MAX_TAGS; t++) begin
      for (int h = 0; h < 2; h++) begin
        csum_sum[h] = csum_sum[h] | (tag_hot[t] ? pair[t][h] : '0);
      end
    end
    folds = (folds_at & tag_hot) != '0;
  end

  // Running sum and bounds, cleared at the frame end. A close beat adds the old frame's bounds
  // and sum, but the new frame has no header byte in it yet, so its sum starts from zero.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csum_q <= '0;
      hdr_from_q <= '0;
      hdr_to_q <= '0;
    end else if (act) begin
      csum_q <= csum_sum;
      hdr_from_q <= hdr_from;
      hdr_to_q <= hdr_to;
      if (close) begin
        csum_q <= '0;
      end
      if (frame_end) begin
        csum_q <= '0;
        hdr_from_q <= '0;
        hdr_to_q <= '0;
      end
    end
  end

  // checks
  if (WORDS != 8) begin : g_words_check
    $error("the checksum adder tree takes 16-byte beats");
  end

  // The IHL comes in an earlier beat than the header's last bytes, so once the header end is
  // within reach it no longer moves.
  for (genvar t = 0; t <= MAX_TAGS; t++) begin : g_settled
    a_hdr_end_settled :
    assert property (@(posedge clk) disable iff (!rst_n)
      act && !sof_raw && (hdr_to_q[t] <= hdr_pos_t'(BEAT_BYTES))
      |-> (hdr_to[t] == hdr_to_q[t] - hdr_pos_t'(nbytes)))
    else $error("IPv4 header end moved after its last beat began");
  end

endmodule
