// TX framer UDP checksum sum of an order's patched fields
//
// We add up the ones'-complement words of the fields an order patches into the UDP payload, so
// that the patch stage can adjust the template's UDP checksum. The order that can start from the
// pre-read lines is summed from the fire register while it waits, and a queued order from the
// frame's registered fields after its start, so the late start decision only picks a register. The
// pick is folded to 16 bits before line 2, the first line that can hold the UDP checksum.
module af_tx_udp_sum #(
    parameter type tmpl_desc_t = af_pkg::af_tmpl_desc_t,
    localparam int unsigned SUM_W = 16
) (
    input logic clk,
    input logic rst_n,

    // pre-read template and the order that can start from its lines
    input tmpl_desc_t        pre_desc,
    input logic              pre_start,
    input logic              pre_wait,
    input logic       [63:0] pre_price,
    input logic       [31:0] pre_qty,
    input logic       [31:0] pre_instr,
    input logic       [31:0] pre_seq,

    // order starts and the started frame's fields
    input logic              pre_go,
    input logic              queued_go,
    input logic              order_go,
    input tmpl_desc_t        frame_desc,
    input logic       [63:0] frame_price,
    input logic       [31:0] frame_qty,
    input logic       [31:0] frame_instr,
    input logic       [31:0] frame_seq,

    output logic [SUM_W-1:0] udp_sum,
    output logic             udp_sum_valid
);

  localparam int unsigned RAW_SUM_W = 20;
  localparam int unsigned FIELDS = 4;
  localparam int unsigned QUEUED_STAGES = 3;
  localparam logic [FIELDS-1:0] PRICE_QTY = 4'b0011;
  localparam logic [FIELDS-1:0] INSTR_SEQ = 4'b1100;

  // UDP checksum words of one little-endian field. A field at an even distance from the UDP header
  // puts its first byte in the high half of a word, so its 16-bit pieces go in byte-swapped.
  function automatic logic [RAW_SUM_W-1:0] field_words(
      input logic [63:0] value, input int unsigned halves, input logic swap, input logic enable);
    logic [RAW_SUM_W-1:0] sum;
    logic [15:0] word;
    sum = '0;
    for (int unsigned half = 0; half < halves; half++) begin
      word = value[16*half+:16];
      sum  = sum + RAW_SUM_W'(swap ? {word[7:0], word[15:8]} : word);
    end
    return enable ? sum : '0;
  endfunction

  function automatic logic [RAW_SUM_W-1:0] udp_words(
      input logic [FIELDS-1:0] enable, input logic [FIELDS-1:0] swap, input logic [63:0] price,
      input logic [31:0] qty, input logic [31:0] instr, input logic [31:0] seq);
    return field_words(price, 4, swap[0], enable[0]) +
        field_words({32'd0, qty}, 2, swap[1], enable[1]) +
        field_words({32'd0, instr}, 2, swap[2], enable[2]) +
        field_words({32'd0, seq}, 2, swap[3], enable[3]);
  endfunction

  // patch enables and word swaps of the pre-read template, ready before its fire
  logic [FIELDS-1:0] pre_patch_q;
  logic [FIELDS-1:0] pre_swap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_patch_q <= '0;
      pre_swap_q  <= '0;
    end else if (pre_start) begin
      pre_patch_q <= {
        pre_desc.patch_seq, pre_desc.patch_instr, pre_desc.patch_qty, pre_desc.patch_price
      };
      pre_swap_q <= {pre_desc.seq_off[0], pre_desc.instr_off[0], pre_desc.qty_off[0],
                     pre_desc.price_off[0]} ~^ {4{pre_desc.udp_off[0]}};
    end
  end

  // A queued order has time to spare, so its sum starts from the registered fields.
  logic [FIELDS-1:0] frame_patch;
  logic [FIELDS-1:0] frame_swap;

  assign frame_patch = {
    frame_desc.patch_seq, frame_desc.patch_instr, frame_desc.patch_qty, frame_desc.patch_price
  };
  assign frame_swap = {frame_desc.seq_off[0], frame_desc.instr_off[0], frame_desc.qty_off[0],
                       frame_desc.price_off[0]} ~^ {4{frame_desc.udp_off[0]}};

  logic [RAW_SUM_W-1:0] fast_sum_q;
  logic [1:0][RAW_SUM_W-1:0] head_part_q;
  logic [RAW_SUM_W-1:0] head_sum_q;
  logic sum_fast_q;
  logic [QUEUED_STAGES-1:0] sum_head_q;
  logic [RAW_SUM_W-1:0] raw_sum;
  logic [SUM_W:0] fold_sum;
  logic [SUM_W-1:0] folded;

  assign raw_sum  = sum_head_q[QUEUED_STAGES-1] ? head_sum_q : fast_sum_q;
  assign fold_sum = {1'b0, raw_sum[SUM_W-1:0]} + (SUM_W + 1)'(raw_sum[RAW_SUM_W-1:SUM_W]);
  assign folded   = fold_sum[SUM_W-1:0] + SUM_W'(fold_sum[SUM_W]);

  // The pre-read sum is taken again in every cycle the kept lines wait, because TD_SEQ can be
  // written before a late start and the order carries the value of its start cycle.
  always_ff @(posedge clk) begin
    if (pre_wait) begin
      fast_sum_q <= udp_words(pre_patch_q, pre_swap_q, pre_price, pre_qty, pre_instr, pre_seq);
    end
    head_part_q[0] <= udp_words(
        frame_patch & PRICE_QTY, frame_swap, frame_price, frame_qty, frame_instr, frame_seq
    );
    head_part_q[1] <= udp_words(
        frame_patch & INSTR_SEQ, frame_swap, frame_price, frame_qty, frame_instr, frame_seq
    );
    head_sum_q <= head_part_q[0] + head_part_q[1];
  end

  // A start from the pre-read lines folds its sum in the next cycle. A queued start sums over the
  // next two cycles and folds in the third. The held sum is cleared by the framer's own start term
  // (order_go), because the same term rebuilt here from pre_go and queued_go gave the framer's
  // patch stage a slower netlist in synthesis.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_fast_q <= 1'b0;
      sum_head_q <= '0;
      udp_sum <= '0;
      udp_sum_valid <= 1'b0;
    end else begin
      sum_fast_q <= pre_go;
      sum_head_q <= {sum_head_q[QUEUED_STAGES-2:0], queued_go};
      if (order_go) begin
        udp_sum_valid <= 1'b0;
      end else if (sum_fast_q || sum_head_q[QUEUED_STAGES-1]) begin
        udp_sum <= folded;
        udp_sum_valid <= 1'b1;
      end
    end
  end

  logic unused_desc;

  assign unused_desc = ^{pre_desc.enable, pre_desc.length, pre_desc.ip_off, pre_desc.patch_ipid,
                         frame_desc.enable, frame_desc.length, frame_desc.ip_off,
                         frame_desc.patch_ipid};

  // checks

  a_one_go :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(pre_go && queued_go) && (order_go == (pre_go || queued_go)))
  else $error("af_tx_udp_sum: order starts disagree");

  a_sum_fields :
  assert property (@(posedge clk) disable iff (!rst_n) sum_fast_q |-> fast_sum_q == udp_words(
      pre_patch_q, pre_swap_q, frame_price, frame_qty, frame_instr, frame_seq
  ))
  else $error("af_tx_udp_sum: sum taken from other fields than the frame carries");

endmodule
