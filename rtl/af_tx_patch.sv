// Order template line patch
//
// Places the enabled order fields over one 16-byte template line and rewrites the IPv4 and UDP
// checksums that fall in it. The template holds zero in every patch field, so a checksum C becomes
// ~(~C + W), where W is the ones'-complement sum of the new field words. The framer prepares W and
// takes C out of the line as it arrives from the RAM, to keep that byte select off this path. Both
// checksums must start at an even frame offset, so neither straddles two lines.
module af_tx_patch
  import af_pkg::*;
#(
    parameter type tmpl_desc_t = af_pkg::af_tmpl_desc_t,
    localparam int unsigned LINE_BYTES = BEAT_BYTES,
    localparam int unsigned LINE_INDEX_W = $clog2(TMPL_LINES),
    localparam int unsigned BYTE_W = $clog2(LINE_BYTES),
    localparam int unsigned POS_W = LINE_INDEX_W + BYTE_W,
    localparam int unsigned SUM_W = 16
) (
    input  logic       [LINE_INDEX_W-1:0]      line_index,
    input  logic       [  LINE_BYTES-1:0][7:0] line_in,
    input  tmpl_desc_t                         desc,
    input  logic       [            63:0]      price,
    input  logic       [            31:0]      qty,
    input  logic       [            31:0]      instr,
    input  logic       [            31:0]      seq,
    input  logic       [            15:0]      ip_id,
    input  logic       [       SUM_W-1:0]      udp_sum,
    input  logic       [       SUM_W-1:0]      ip_csum_old,
    input  logic       [       SUM_W-1:0]      udp_csum_old,
    output logic       [  LINE_BYTES-1:0][7:0] line_out,
    output logic                               udp_csum_here
);

  localparam int unsigned PRICE_BYTES = 8;
  localparam int unsigned WORD_BYTES = 4;
  localparam int unsigned IP_ID_BYTES = 2;
  localparam logic [POS_W:0] IP_ID_OFFSET = 4;
  localparam logic [POS_W:0] IP_CSUM_OFFSET = 10;
  localparam logic [POS_W:0] UDP_CSUM_OFFSET = 6;

  // Byte index of a frame position inside a field, or -1 when the position is outside it
  function automatic logic [POS_W:0] field_index(input logic [POS_W-1:0] pos,
                                                 input logic [POS_W-1:0] offset);
    return {1'b0, pos} - {1'b0, offset};
  endfunction

  function automatic logic in_field(input logic [POS_W:0] index, input logic [3:0] size);
    return !index[POS_W] && (index[POS_W-1:0] < POS_W'(size));
  endfunction

  // Byte of a little-endian field of size bytes at a frame position, or the template byte. Every
  // call takes a constant size, so a word field selects from its four bytes alone.
  function automatic logic [7:0] field_byte(
      input logic [7:0] template_byte, input logic enable, input logic [POS_W-1:0] pos,
      input logic [POS_W-1:0] offset, input int unsigned size, input logic [63:0] value);
    logic [POS_W:0] index;
    logic [2:0] byte_index;
    index = field_index(pos, offset);
    byte_index = (size > WORD_BYTES) ? index[2:0] : {1'b0, index[1:0]};
    return (enable && in_field(index, 4'(size))) ? value[{byte_index, 3'b000}+:8] : template_byte;
  endfunction

  // ~(~C + W) with the end-around carry taken by a carry-select pair
  function automatic logic [SUM_W-1:0] csum_update(input logic [SUM_W-1:0] csum,
                                                   input logic [SUM_W-1:0] words);
    logic [  SUM_W:0] plain;
    logic [SUM_W-1:0] plus_one;
    plain = {1'b0, ~csum} + {1'b0, words};
    plus_one = ~csum + words + 1'b1;
    return ~(plain[SUM_W] ? plus_one : plain[SUM_W-1:0]);
  endfunction

  // checksum positions
  logic ip_csum_here;
  logic unused_desc;
  logic [POS_W:0] ip_csum_pos;
  logic [POS_W:0] udp_csum_pos;
  logic [BYTE_W-1:0] ip_byte;
  logic [BYTE_W-1:0] udp_byte;
  logic udp_patched;
  logic [SUM_W-1:0] ip_csum_new;
  logic [SUM_W-1:0] udp_csum_sum;
  logic [SUM_W-1:0] udp_csum_new;

  assign unused_desc = ^{desc.enable, desc.length};
  assign ip_csum_pos = {1'b0, desc.ip_off} + IP_CSUM_OFFSET;
  assign udp_csum_pos = {1'b0, desc.udp_off} + UDP_CSUM_OFFSET;
  assign ip_byte = ip_csum_pos[BYTE_W-1:0];
  assign udp_byte = udp_csum_pos[BYTE_W-1:0];
  assign udp_patched = desc.patch_price || desc.patch_qty || desc.patch_instr || desc.patch_seq;
  assign ip_csum_here = desc.patch_ipid && (ip_csum_pos[POS_W:BYTE_W] == {1'b0, line_index});
  assign udp_csum_here = udp_patched && (udp_csum_pos[POS_W:BYTE_W] == {1'b0, line_index});

  assign ip_csum_new = csum_update(ip_csum_old, ip_id);
  assign udp_csum_sum = csum_update(udp_csum_old, udp_sum);

  // A template UDP checksum of zero means none, so it stays zero. A computed zero is sent as
  // 0xFFFF, its other form in ones' complement.
  always_comb begin
    if (udp_csum_old == '0) begin
      udp_csum_new = '0;
    end else if (udp_csum_sum == '0) begin
      udp_csum_new = '1;
    end else begin
      udp_csum_new = udp_csum_sum;
    end
  end

  // field bytes over the template
  always_comb begin
    logic [POS_W-1:0] pos;
    logic [  POS_W:0] index;

    line_out = line_in;
    for (int unsigned lane = 0; lane < LINE_BYTES; lane++) begin
      pos = {line_index, BYTE_W'(lane)};

      line_out[lane] =
          field_byte(line_out[lane], desc.patch_price, pos, desc.price_off, PRICE_BYTES, price);
      line_out[lane] =
          field_byte(line_out[lane], desc.patch_qty, pos, desc.qty_off, WORD_BYTES, 64'(qty));
      line_out[lane] =
          field_byte(line_out[lane], desc.patch_instr, pos, desc.instr_off, WORD_BYTES, 64'(instr));
      line_out[lane] =
          field_byte(line_out[lane], desc.patch_seq, pos, desc.seq_off, WORD_BYTES, 64'(seq));

      // IP identification, big-endian
      index = {1'b0, pos} - ({1'b0, desc.ip_off} + IP_ID_OFFSET);
      if (desc.patch_ipid && in_field(index, 4'(IP_ID_BYTES))) begin
        line_out[lane] = index[0] ? ip_id[7:0] : ip_id[15:8];
      end

      // checksums, big-endian
      if (ip_csum_here && (BYTE_W'(lane) == ip_byte)) begin
        line_out[lane] = ip_csum_new[15:8];
      end
      if (ip_csum_here && (BYTE_W'(lane) == ip_byte + 1'b1)) begin
        line_out[lane] = ip_csum_new[7:0];
      end
      if (udp_csum_here && (BYTE_W'(lane) == udp_byte)) begin
        line_out[lane] = udp_csum_new[15:8];
      end
      if (udp_csum_here && (BYTE_W'(lane) == udp_byte + 1'b1)) begin
        line_out[lane] = udp_csum_new[7:0];
      end
    end
  end

endmodule
