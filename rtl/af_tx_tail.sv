// TX frame tail with the FCS, terminate and idle gap blocks
//
// From the frame length mod 8, the data bytes of the last partial block and the final CRC we build
// the two blocks that close a frame: a terminate T4 to T7 holding the last data bytes and the whole
// FCS followed by an idle, or a data block with the first FCS bytes and a terminate T0 to T3 with
// the rest. The gap needs one idle after T0 to T4 and two after T5 to T7, and tail_three asks the
// writer for the one that does not fit here.
module af_tx_tail
  import af_pkg::*;
#(
    parameter type txblk_t = af_pkg::af_txblk_t,
    localparam int unsigned BLOCK_BYTES = PAYLOAD_W / 8,
    localparam int unsigned TAIL_BLOCKS = 2
) (
    input  logic   [            2:0]      rest,
    input  logic   [BLOCK_BYTES-1:0][7:0] data,
    input  logic   [           31:0]      crc,
    input  logic                          order,
    input  logic   [     QIDX_W-1:0]      qidx,
    input  logic   [    STAMP_W-1:0]      stamp,
    output txblk_t [TAIL_BLOCKS-1:0]      tail_blk,
    output logic                          tail_three
);

  localparam int unsigned FCS_BYTES = 4;
  localparam int unsigned TAIL_BYTES = BLOCK_BYTES + FCS_BYTES;

  localparam logic [7:0] TERM_TYPE[BLOCK_BYTES] = '{
      BT_T0,
      BT_T1,
      BT_T2,
      BT_T3,
      BT_T4,
      BT_T5,
      BT_T6,
      BT_T7
  };

  function automatic logic [7:0] fcs_byte(input logic [31:0] value, input logic [1:0] index);
    return value[{index, 3'b000}+:8];
  endfunction

  // data bytes, then the FCS least significant byte first
  logic [31:0] fcs;
  logic [2:0] term_k;
  logic [TAIL_BYTES-1:0][7:0] tail_bytes;

  assign fcs = ~crc;
  assign term_k = rest + 3'(FCS_BYTES);

  always_comb begin
    for (int unsigned index = 0; index < BLOCK_BYTES; index++) begin
      tail_bytes[index] = (index < 32'(rest)) ? data[index] : fcs_byte(fcs, 2'(index - 32'(rest)));
    end
    for (int unsigned index = BLOCK_BYTES; index < TAIL_BYTES; index++) begin
      tail_bytes[index] = fcs_byte(fcs, 2'(index - 32'(rest)));
    end
  end

  // blocks
  always_comb begin
    logic [PAYLOAD_W-1:0] payload;

    tail_blk = '0;
    for (int unsigned index = 0; index < TAIL_BLOCKS; index++) begin
      tail_blk[index].valid = 1'b1;
      tail_blk[index].block = BLOCK_IDLE;
    end

    payload = '0;
    payload[7:0] = TERM_TYPE[term_k];
    if (rest <= 3'd3) begin
      // the terminate holds the last data bytes and the whole FCS
      for (int unsigned index = 1; index < BLOCK_BYTES; index++) begin
        if (index <= 32'(term_k)) begin
          payload[8*index+:8] = tail_bytes[index-1];
        end
      end
      tail_blk[0] = tx_frame_blk({payload, SYNC_CTRL}, order, qidx, stamp);
      for (int unsigned index = 1; index < BLOCK_BYTES; index++) begin
        tail_blk[0].fcs_mask[index] = (index > 32'(rest)) && (index <= 32'(term_k));
      end
      tail_blk[0].commit = 1'b1;
      tail_blk[0].term = 1'b1;
      tail_blk[0].last = 1'b1;
      tail_three = (term_k >= 3'd5);
    end else begin
      // a data block with the first FCS bytes, then a terminate with the rest
      tail_blk[0] = tx_frame_blk({tail_bytes[BLOCK_BYTES-1:0], SYNC_DATA}, order, qidx, stamp);
      for (int unsigned index = 0; index < BLOCK_BYTES; index++) begin
        tail_blk[0].fcs_mask[index] = (index >= 32'(rest));
      end
      tail_blk[0].commit = 1'b1;

      for (int unsigned index = 1; index < BLOCK_BYTES; index++) begin
        if (index <= 32'(term_k)) begin
          payload[8*index+:8] = tail_bytes[BLOCK_BYTES+index-1];
        end
      end
      tail_blk[1] = tx_frame_blk({payload, SYNC_CTRL}, order, qidx, stamp);
      for (int unsigned index = 1; index < BLOCK_BYTES; index++) begin
        tail_blk[1].fcs_mask[index] = (index <= 32'(term_k));
      end
      tail_blk[1].term = 1'b1;
      tail_blk[1].last = 1'b1;
      tail_three = 1'b1;
    end
  end

endmodule
