// TX framer block writer with the CRC, frame tail and block stream
//
// We write a frame into the block stream as its start block, then up to two data blocks for
// each patched line, then the FCS, terminate and idle blocks once the CRC of the last line is
// final. Only one of these writers can go in a cycle, and the blocks are picked from the frame
// state alone, so the late go decisions reach only the write count.
module af_tx_block_write
  import af_pkg::*;
#(
    parameter type txblk_t = af_pkg::af_txblk_t,
    localparam int unsigned LINE_BYTES = BEAT_BYTES,
    localparam int unsigned BLOCK_BYTES = PAYLOAD_W / 8,
    localparam int unsigned BYTE_W = $clog2(LINE_BYTES),
    localparam int unsigned COUNT_W = $clog2(LINE_BYTES + 1)
) (
    input logic clk,
    input logic rst_n,

    // frame state
    input logic               frame_lines,
    input logic               frame_fcs,
    input logic               frame_end,
    input logic               frame_order,
    input logic [ QIDX_W-1:0] frame_qidx,
    input logic [STAMP_W-1:0] frame_stamp,
    input logic [ BYTE_W-1:0] frame_rest,
    input logic               start_pending,
    input logic               line_valid,
    input logic               frame_inflight,

    // patched line
    input logic                       patch_go,
    input logic                       line_first,
    input logic                       line_last,
    input logic [LINE_BYTES-1:0][7:0] line_out,
    input logic [   COUNT_W-1:0]      line_bytes,
    input logic [           1:0]      line_blocks,
    input logic                       line_order,
    input logic [    QIDX_W-1:0]      line_qidx,
    input logic [   STAMP_W-1:0]      line_stamp,

    // writers
    output logic start_go,
    output logic tail_first_go,
    output logic tail_end_go,
    output logic tail_three,

    // block stream
    output logic   room_one,
    output logic   room_two,
    output logic   stream_idle,
    output txblk_t blk,
    input  logic   blk_take
);

  localparam int unsigned STREAM_HALF_DEPTH = 4;

  function automatic txblk_t make_blk(input logic [BLOCK_W-1:0] block, input logic order,
                                      input logic [QIDX_W-1:0] qidx,
                                      input logic [STAMP_W-1:0] order_stamp);
    txblk_t value;
    value = '0;
    value.valid = 1'b1;
    value.block = block;
    value.order = order;
    value.qidx = qidx;
    value.stamp = order_stamp;
    return value;
  endfunction

  function automatic logic [BLOCK_W-1:0] data_block(input logic [BLOCK_BYTES-1:0][7:0] bytes);
    return {bytes, SYNC_DATA};
  endfunction

  // block stream
  logic   [1:0] write_count;
  txblk_t [1:0] write_blk;

  af_tx_stream #(
      .txblk_t   (txblk_t),
      .HALF_DEPTH(STREAM_HALF_DEPTH)
  ) u_stream (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_count(write_count),
      .write_blk  (write_blk),
      .room_one   (room_one),
      .room_two   (room_two),
      .empty      (stream_idle),
      .blk        (blk),
      .blk_take   (blk_take)
  );

  // CRC
  logic [31:0] crc;
  logic crc_done;

  af_tx_crc u_crc (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(patch_go),
      .in_first(line_first),
      .in_last (line_last),
      .in_data (line_out),
      .in_bytes(line_bytes),
      .crc     (crc),
      .crc_done(crc_done)
  );

  // Bytes of the block that also carries the first FCS byte. The last line is patched the same in
  // every cycle it waits at the head, so it is taken without waiting for the patch decision.
  logic [BLOCK_BYTES-1:0][7:0] tail_data_q;

  always_ff @(posedge clk) begin
    if (line_valid && line_last) begin
      if (frame_rest[BYTE_W-1]) begin
        tail_data_q <= line_out[LINE_BYTES-1:BLOCK_BYTES];
      end else begin
        tail_data_q <= line_out[BLOCK_BYTES-1:0];
      end
    end
  end

  // tail: FCS, terminate and idle gap
  txblk_t [2:0] tail_blk;

  af_tx_tail #(
      .txblk_t(txblk_t)
  ) u_tail (
      .rest      (frame_rest[BYTE_W-2:0]),
      .data      (tail_data_q),
      .crc       (crc),
      .order     (frame_order),
      .qidx      (frame_qidx),
      .stamp     (frame_stamp),
      .tail_blk  (tail_blk),
      .tail_three(tail_three)
  );

  assign tail_first_go = frame_fcs && crc_done && room_two;
  assign tail_end_go = frame_end && room_one;
  assign start_go = start_pending && (line_valid || frame_inflight) && room_one;

  // stream write

  txblk_t start_blk;

  always_comb begin
    start_blk = make_blk(BLOCK_START, frame_order, frame_qidx, frame_stamp);
    start_blk.start = 1'b1;
  end

  always_comb begin
    write_count = '0;
    if (start_go) begin
      write_count = 2'd1;
    end else if (patch_go) begin
      write_count = line_blocks;
    end else if (tail_first_go) begin
      write_count = 2'd2;
    end else if (tail_end_go) begin
      write_count = 2'd1;
    end
  end

  // The blocks are picked from registers alone, because the stream stores them only on a count.
  // A start block is pending ahead of its frame's lines, and a pre-read line is patched when idle.
  always_comb begin
    write_blk = '0;
    if (start_pending) begin
      write_blk[0] = start_blk;
    end else if (frame_lines) begin
      write_blk[0] =
          make_blk(data_block(line_out[BLOCK_BYTES-1:0]), line_order, line_qidx, line_stamp);
      write_blk[1] = make_blk(data_block(line_out[LINE_BYTES-1:BLOCK_BYTES]), line_order, line_qidx,
                              line_stamp);
    end else if (frame_fcs) begin
      write_blk[0] = tail_blk[0];
      write_blk[1] = tail_blk[1];
    end else begin
      write_blk[0] = tail_blk[2];
    end
  end

  // checks

  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {start_go, patch_go, tail_first_go, tail_end_go}
  ))
  else $error("af_tx_block_write: two stream writers in one cycle");

  a_write_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!start_go || start_pending)
    && (!patch_go || (!start_pending && frame_lines))
    && (!tail_first_go || (!start_pending && frame_fcs))
    && (!tail_end_go || (!start_pending && frame_end)))
  else $error("af_tx_block_write: stream write from a source the block select does not pick");

endmodule
