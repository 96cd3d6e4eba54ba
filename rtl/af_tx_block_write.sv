// TX framer block writer with the CRC, frame tail and block stream
//
// We write a frame into the block stream as its start block, then up to two data blocks for
// each patched line, then the FCS and terminate blocks in the cycle after the last line, and the
// idle that ends the gap together with the next frame's start block when one is waiting. Only one
// of these writers can go in a cycle, and the blocks are picked from the frame state alone, so the
// late go decisions reach only the write count.
module af_tx_block_write
  import af_pkg::*;
#(
    parameter type txblk_t = af_pkg::af_txblk_t,
    parameter int unsigned STREAM_HALF_DEPTH = 4,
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
    input logic               frame_wide,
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
    input logic                       line_hold,
    input logic                       line_held,
    input logic [LINE_BYTES-1:0][7:0] line_out,
    input logic [   COUNT_W-1:0]      line_bytes,
    input logic [           1:0]      line_blocks,
    input logic                       line_order,
    input logic [    QIDX_W-1:0]      line_qidx,
    input logic [   STAMP_W-1:0]      line_stamp,

    // writers
    output logic start_go,
    output logic tail_go,
    output logic gap_pending,

    // block stream
    output logic                room_one,
    output logic                room_two,
    output logic                stream_idle,
    output logic   [       1:0] stream_lasts,
    output txblk_t              blk         [SLOTS],
    input  logic   [TAKE_W-1:0] blk_take
);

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
      .last_count (stream_lasts),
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

  // In 40GBASE-R, when the last line holds no whole block, the line before it writes only its first
  // block and keeps the second for the last line to write, so no cycle of the frame writes nothing.
  logic [BLOCK_BYTES-1:0][7:0] held_data_q;

  always_ff @(posedge clk) begin
    if (line_valid && line_hold) begin
      held_data_q <= line_out[LINE_BYTES-1:BLOCK_BYTES];
    end
  end

  // FCS, terminate and idle gap
  txblk_t [1:0] tail_blk;
  logic tail_three;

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

  // In 10GBASE-R and 25GBASE-R the tail is held two more cycles, three after the last line. The
  // queue's start and cancel decisions follow the cycle the framer becomes free, and those modes
  // keep the timing that the design document gives for them (Orders, Queue and start rule).
  logic [1:0] crc_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_wait_q <= '0;
    end else if (patch_go && line_first) begin
      crc_wait_q <= '0;
    end else begin
      crc_wait_q <= {crc_wait_q[0], crc_done};
    end
  end

  assign tail_go = frame_fcs && crc_done && (frame_wide || crc_wait_q[1]) && room_two;

  // The idle a three-block tail still owes is written on its own, or ahead of the next start block.
  logic gap_go;
  logic gap_pending_q;

  assign start_go = start_pending && (line_valid || frame_inflight)
                 && (gap_pending_q ? room_two : room_one);
  assign gap_go = gap_pending_q && !start_pending && room_one;
  assign gap_pending = gap_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_pending_q <= 1'b0;
    end else if (tail_go) begin
      gap_pending_q <= tail_three;
    end else if (gap_go || start_go) begin
      gap_pending_q <= 1'b0;
    end
  end

  // stream write

  txblk_t start_blk;
  txblk_t idle_blk;

  always_comb begin
    start_blk = tx_frame_blk(BLOCK_START, frame_order, frame_qidx, frame_stamp);
    start_blk.start = 1'b1;
    idle_blk = '0;
    idle_blk.valid = 1'b1;
    idle_blk.block = BLOCK_IDLE;
  end

  always_comb begin
    write_count = '0;
    if (start_go) begin
      write_count = gap_pending_q ? 2'd2 : 2'd1;
    end else if (gap_go) begin
      write_count = 2'd1;
    end else if (patch_go) begin
      write_count = line_blocks;
    end else if (tail_go) begin
      write_count = 2'd2;
    end
  end

  // The blocks are picked from registers alone, because the stream stores them only on a count.
  // A start block is pending ahead of its frame's lines, and a pre-read line is patched when idle.
  // The tail comes first in the select, because its FCS is the latest input here.
  always_comb begin
    write_blk = '0;
    if (frame_fcs) begin
      write_blk[0] = tail_blk[0];
      write_blk[1] = tail_blk[1];
    end else if (start_pending) begin
      write_blk[0] = gap_pending_q ? idle_blk : start_blk;
      write_blk[1] = start_blk;
    end else if (gap_pending_q) begin
      write_blk[0] = idle_blk;
    end else if (frame_lines) begin
      write_blk[0] = tx_frame_blk(
        data_block(
          line_held ? held_data_q : line_out[BLOCK_BYTES-1:0]
        ),
        line_order,
        line_qidx,
        line_stamp
      );
      write_blk[1] = tx_frame_blk(data_block(line_out[LINE_BYTES-1:BLOCK_BYTES]), line_order,
                                  line_qidx, line_stamp);
    end
  end

  // checks

  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {start_go, gap_go, patch_go, tail_go}
  ))
  else $error("af_tx_block_write: two stream writers in one cycle");

  a_write_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!start_go || (start_pending && !frame_fcs))
    && (!gap_go || (!start_pending && gap_pending_q && !frame_fcs))
    && (!patch_go || (!start_pending && !gap_pending_q && frame_lines && !frame_fcs))
    && (!tail_go || (!start_pending && !gap_pending_q && frame_fcs)))
  else $error("af_tx_block_write: stream write from a source the block select does not pick");

  a_hold_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    patch_go && line_hold |-> (line_blocks == 2'd1) && !line_last)
  else $error("af_tx_block_write: held block from a line that is not the one before a short last");

  a_hold_wide :
  assert property (@(posedge clk) disable iff (!rst_n) line_hold || line_held |-> frame_wide)
  else $error("af_tx_block_write: held block outside 40GBASE-R");

  a_held_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    patch_go && line_held |-> line_last && (line_blocks == 2'd1))
  else $error("af_tx_block_write: held block written by a line that is not the last");

endmodule
