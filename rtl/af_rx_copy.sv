// Copy of every received frame to the host stream. Beats from the parser are aligned, packed into
// 16-byte lines from frame byte 0 and written to a 4 KB line buffer. A frame is admitted at its
// first byte only while the buffer has room for a frame of MAX_FRAME bytes, so the receive side
// never waits. Once a frame has ended and its verdict has arrived, its length and verdict go to a
// descriptor FIFO, and the read side streams its lines with tuser[0] set on the last beat of a
// failed frame.
module af_rx_copy
  import af_pkg::*;
#(
    parameter type cfg_t = af_pkg::af_dp_cfg_t,
    parameter type pbeat_t = af_pkg::af_pbeat_t,
    parameter type vbc_t = af_pkg::af_vbc_t,
    parameter type events_t = af_pkg::af_events_t
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  cfg_t                     cfg,
    input  pbeat_t                   pbeat,
    input  vbc_t                     vbc,
    output logic    [         127:0] m_tdata,
    output logic    [BEAT_BYTES-1:0] m_tkeep,
    output logic                     m_tlast,
    output logic    [           0:0] m_tuser,
    output logic                     m_tvalid,
    input  logic                     m_tready,
    output events_t                  events,
    output events_t                  events_second
);

  localparam int unsigned LINE_W = 8 * BEAT_BYTES;
  localparam int unsigned BUF_LINES = RX_COPY_BYTES / BEAT_BYTES;
  localparam int unsigned ADDR_W = $clog2(BUF_LINES);
  localparam int unsigned PTR_W = ADDR_W + 1;
  localparam int unsigned BYTE_IDX_W = $clog2(BEAT_BYTES);
  localparam int unsigned BYTE_COUNT_W = $clog2(BEAT_BYTES + 1);
  localparam int unsigned FILL_W = BYTE_COUNT_W + 1;
  localparam int unsigned BEATS_W = LEN_W - BYTE_IDX_W + 1;
  localparam int unsigned DESC_DEPTH = 64;
  localparam int unsigned HELD_W = $clog2(DESC_DEPTH + 1);
  localparam int unsigned END_DEPTH = 4;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned NEW_LINES = 2;
  localparam int unsigned WQ_DEPTH = 3;
  localparam int unsigned WQ_COUNT_W = $clog2(WQ_DEPTH + 1);
  localparam int unsigned ROOM_STEPS = 5;
  localparam int unsigned ROOM_W = PTR_W + 2;

  localparam logic [PTR_W-1:0] BUF_LINES_PTR = PTR_W'(BUF_LINES);
  localparam logic [BEATS_W-1:0] NEED_RESET = BEATS_W'(MAX_LEN_LIMIT / BEAT_BYTES);
  localparam logic [FILL_W-1:0] LINE_BYTES = FILL_W'(BEAT_BYTES);
  localparam logic [1:0] ROOM_RESET = {
    BUF_LINES >= MAX_LEN_LIMIT / BEAT_BYTES + 1, BUF_LINES >= MAX_LEN_LIMIT / BEAT_BYTES
  };

  typedef enum logic [1:0] {
    FRAME_IDLE,
    FRAME_OPEN,
    FRAME_SKIP
  } frame_state_e;

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [LINE_W-1:0] data;
  } line_t;

  typedef struct packed {
    logic [FID_W-1:0] fid;
    logic [LEN_W-1:0] len;
    logic fail;
    logic [PTR_W-1:0] end_ptr;
    logic [1:0] end_lines;
  } ended_t;

  typedef struct packed {
    logic [LEN_W-1:0] len;
    logic fail;
  } desc_t;

  typedef struct packed {
    logic [LINE_W-1:0] data;
    logic [BEAT_BYTES-1:0] keep;
    logic last;
    logic fail;
  } out_t;

  typedef struct packed {
    logic [BEAT_BYTES-1:0] keep;
    logic last;
    logic fail;
  } meta_t;

  // align stage
  logic [BEAT_BYTES-1:0][7:0] kept_bytes;
  logic [BYTE_IDX_W-1:0] first_byte;
  logic [BYTE_COUNT_W-1:0] byte_count;
  logic align_valid;
  logic align_close;
  logic [FID_W-1:0] align_close_fid;
  logic align_sof;
  logic align_eof;
  logic [FID_W-1:0] align_fid;
  logic [BYTE_COUNT_W-1:0] align_count;
  logic [LINE_W-1:0] align_data;

  // verdicts by frame ID
  logic [NUM_FIDS-1:0] verdict_done;
  logic [NUM_FIDS-1:0] verdict_fail;

  // pack stage state
  frame_state_e state;
  logic [BYTE_IDX_W-1:0] fill;
  logic [LEN_W-1:0] frame_len;
  logic [LEN_W-1:0] frame_limit;
  logic [LEN_W-1:0] frame_left;
  logic [FID_W-1:0] frame_fid;
  logic frame_fail;
  logic frame_cut;
  logic first_frame;
  logic [BEATS_W-1:0] need_lines;
  logic [BEATS_W-1:0] need_next;
  logic [1:0] room_q;
  logic [PTR_W-1:0] wptr;
  logic [PTR_W-1:0] wptr_q;
  logic [1:0] new_count_q;
  logic [HELD_W-1:0] frames_held;

  // pack stage decisions
  logic new_frame;
  logic close_old;
  logic old_flush;
  logic eof_new;
  logic [PTR_W-1:0] free_lines;
  logic [ROOM_STEPS-1:0] room_ahead;
  logic [ROOM_STEPS-2:0] room_plain;
  logic [ROOM_STEPS-2:0] room_flush;
  logic [1:0] room_step;
  logic [1:0] room_next;
  logic admit;
  logic drop;
  logic into_frame;
  logic [LEN_W-1:0] base_len;
  logic [LEN_W-1:0] base_limit;
  logic [LEN_W-1:0] base_left;
  logic [BYTE_IDX_W-1:0] base_fill;
  logic fits;
  logic take;
  logic [FILL_W-1:0] total;
  logic [FILL_W-1:0] total_take;
  logic full_line;
  logic [FILL_W-1:0] rem_fill;
  logic eof_own;
  logic eof_flush;
  logic [LEN_W-1:0] frame_len_next;
  logic [1:0] line_valid;
  logic [1:0] new_count;

  // merge stage, one cycle after the pack decisions
  logic merge_new;
  logic merge_into;
  logic merge_take;
  logic merge_full;
  logic merge_flush;
  logic [BYTE_IDX_W-1:0] merge_fill;
  logic [LINE_W-1:0] merge_data;
  logic [LINE_W-1:0] acc;
  logic [LINE_W-1:0] base_acc;
  logic [2*LINE_W-1:0] merged;
  logic [LINE_W-1:0] rem_data;
  line_t [NEW_LINES-1:0] new_line;

  // write queue to the line buffer
  line_t [WQ_DEPTH-1:0] wq;
  logic [WQ_COUNT_W-1:0] wq_count;
  logic wq_pop;
  logic [WQ_COUNT_W-1:0] wq_kept;
  logic [WQ_COUNT_W:0] wq_count_next;
  line_t [WQ_DEPTH-1:0] wq_next;
  line_t [WQ_DEPTH:0] wq_shift;

  // ended frames waiting for their verdict
  logic end_push;
  ended_t end_in;
  logic end_pop;
  ended_t end_head;
  logic end_full;
  logic end_empty;
  logic [$clog2(END_DEPTH+1)-1:0] end_count;
  logic [PTR_W-1:0] written_ptr;
  logic [PTR_W-1:0] end_head_ptr;
  logic [PTR_W-1:0] written_ahead;
  logic end_written;

  // descriptors
  desc_t desc_in;
  desc_t desc_head;
  logic desc_full;
  logic desc_empty;
  logic [$clog2(DESC_DEPTH+1)-1:0] desc_count;
  logic desc_pop;

  // read side
  logic [PTR_W-1:0] rptr;
  logic [BEATS_W-1:0] rd_beat;
  logic [BEATS_W-1:0] frame_beats;
  logic rd_last;
  logic issue;
  logic issue_q;
  meta_t meta;
  meta_t meta_q;
  logic [LINE_W-1:0] ram_rdata;
  out_t out_in;
  out_t out_head;
  logic out_full;
  logic out_empty;
  logic [OUT_COUNT_W-1:0] out_count;
  logic out_pop;

  logic copy_event;
  logic drop_event;
  logic unused_inputs;

  assign unused_inputs = ^{pbeat.beat.err, pbeat.beat.stamp};

  // frame bytes moved down to byte 0
  always_comb begin
    byte_count = '0;
    for (int unsigned index = 0; index < BEAT_BYTES; index++) begin
      kept_bytes[index] = pbeat.beat.keep[index] ? pbeat.beat.data[index] : 8'd0;
      byte_count = byte_count + BYTE_COUNT_W'(pbeat.beat.keep[index]);
    end
    first_byte = pbeat.beat.sof ? pbeat.beat.sof_idx : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_valid     <= 1'b0;
      align_close     <= 1'b0;
      align_close_fid <= '0;
      align_sof       <= 1'b0;
      align_eof       <= 1'b0;
      align_fid       <= '0;
      align_count     <= '0;
    end else begin
      align_valid     <= pbeat.beat.valid;
      align_close     <= pbeat.beat.valid && pbeat.beat.close;
      align_close_fid <= pbeat.close_fid;
      align_sof       <= pbeat.beat.valid && pbeat.beat.sof;
      align_eof       <= pbeat.beat.valid && pbeat.beat.eof;
      align_fid       <= pbeat.fid;
      align_count     <= pbeat.beat.valid ? byte_count : '0;
    end
  end

  always_ff @(posedge clk) begin
    align_data <= LINE_W'(kept_bytes) >> (8 * first_byte);
  end

  // verdicts by frame ID, cleared when the ID opens a new frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_done <= '0;
      verdict_fail <= '0;
    end else begin
      for (int unsigned fid = 0; fid < NUM_FIDS; fid++) begin
        if (vbc.valid && (vbc.fid == FID_W'(fid))) begin
          verdict_done[fid] <= 1'b1;
          verdict_fail[fid] <= !vbc.pass;
        end else if (pbeat.beat.valid && pbeat.beat.sof && (pbeat.fid == FID_W'(fid))) begin
          verdict_done[fid] <= 1'b0;
        end
      end
    end
  end

  // Admission. A start while a frame is open closes that frame in the same beat, and its last
  // partial line is flushed ahead of the new frame's bytes.
  assign new_frame = align_sof;
  assign close_old = new_frame && (state != FRAME_IDLE);
  assign old_flush = close_old && (state == FRAME_OPEN) && (fill != '0);
  assign eof_new = align_eof && !close_old;
  assign admit = new_frame && room_q[old_flush] && (frames_held < HELD_W'(DESC_DEPTH));
  assign drop = new_frame && !admit;

  // Packing decisions. The room left in the frame is held apart from its length, so that the fit
  // is one compare. The bytes themselves are merged a cycle later from these decisions, to keep
  // the decision logic off the wide selects of the shifter and the line multiplexers.
  assign into_frame = admit || (!new_frame && align_valid && (state == FRAME_OPEN));
  assign base_len = new_frame ? '0 : frame_len;
  assign base_limit = new_frame ? LEN_W'({need_lines, BYTE_IDX_W'(0)}) : frame_limit;
  assign base_left = new_frame ? LEN_W'({need_lines, BYTE_IDX_W'(0)}) : frame_left;
  assign base_fill = new_frame ? '0 : fill;
  assign fits = LEN_W'(align_count) <= base_left;
  assign take = into_frame && fits && (new_frame || !frame_cut);
  assign total_take = FILL_W'(base_fill) + FILL_W'(align_count);
  assign total = take ? total_take : FILL_W'(base_fill);
  assign full_line = take && (total_take >= LINE_BYTES);
  assign rem_fill = full_line ? total - LINE_BYTES : total;
  assign eof_own = into_frame && eof_new;
  assign eof_flush = eof_own && (rem_fill != '0);
  assign frame_len_next = base_len + (take ? LEN_W'(align_count) : '0);

  // lines written this cycle, oldest first
  always_comb begin
    line_valid[0] = old_flush || full_line || eof_flush;
    line_valid[1] = full_line && eof_flush;
    new_count = 2'(line_valid[0]) + 2'(line_valid[1]);
  end

  // Room for next cycle's frame, exact but registered. Next cycle's free lines are this cycle's
  // less the lines written plus the line read, and a flush of the old frame takes one more, so we
  // compare the free lines against every offset now and pick one by this cycle's counts.
  assign need_next  = BEATS_W'((cfg.max_frame + LEN_W'(BEAT_BYTES - 1)) >> BYTE_IDX_W);
  assign free_lines = BUF_LINES_PTR - (wptr - rptr);

  always_comb begin
    for (int unsigned step = 0; step < ROOM_STEPS; step++) begin
      room_ahead[step] = (ROOM_W'(free_lines) + ROOM_W'(1'b1))
                      >= (ROOM_W'(need_next) + ROOM_W'(step));
    end
    room_plain = room_ahead[ROOM_STEPS-2:0];
    room_flush = room_ahead[ROOM_STEPS-1:1];
    room_step = new_count - 2'(issue) + 2'd1;
    room_next[0] = room_plain[room_step];
    room_next[1] = room_flush[room_step];
  end

  // The write pointer is held as the last pointer and the last line count, and added from
  // those registers, to keep the line count's adder off the admission path.
  assign wptr = wptr_q + PTR_W'(new_count_q);

  // Frame ends go to the verdict wait queue. A frame that ends on its own beat carries the write
  // pointer and its line count apart, and the wait side adds them, to keep that adder off the
  // admission path.
  always_comb begin
    end_push = 1'b0;
    end_in   = '0;
    if (close_old && (state == FRAME_OPEN)) begin
      end_push       = 1'b1;
      end_in.fid     = frame_fid;
      end_in.len     = frame_len;
      end_in.fail    = frame_fail;
      end_in.end_ptr = wptr + PTR_W'(old_flush);
    end else if (eof_own) begin
      end_push         = 1'b1;
      end_in.fid       = new_frame ? align_fid : frame_fid;
      end_in.len       = frame_len_next;
      end_in.fail      = (new_frame ? first_frame : frame_fail) || !fits;
      end_in.end_ptr   = wptr;
      end_in.end_lines = new_count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= FRAME_IDLE;
      fill        <= '0;
      frame_len   <= '0;
      frame_limit <= '0;
      frame_left  <= '0;
      frame_fid   <= '0;
      frame_fail  <= 1'b0;
      frame_cut   <= 1'b0;
      first_frame <= 1'b1;
      need_lines  <= NEED_RESET;
      room_q      <= ROOM_RESET;
      wptr_q      <= '0;
      new_count_q <= '0;
    end else begin
      need_lines  <= need_next;
      room_q      <= room_next;
      wptr_q      <= wptr;
      new_count_q <= new_count;
      if (new_frame) begin
        if (admit) begin
          state       <= eof_new ? FRAME_IDLE : FRAME_OPEN;
          frame_fid   <= align_fid;
          frame_fail  <= first_frame || !fits;
          frame_cut   <= !fits;
          frame_limit <= base_limit;
          first_frame <= 1'b0;
        end else begin
          state <= eof_new ? FRAME_IDLE : FRAME_SKIP;
        end
      end else if (align_valid && align_eof) begin
        state <= FRAME_IDLE;
      end else if (into_frame && !fits) begin
        frame_fail <= 1'b1;
        frame_cut  <= 1'b1;
      end
      if (into_frame) begin
        frame_len  <= frame_len_next;
        frame_left <= base_left - (take ? LEN_W'(align_count) : '0);
        fill       <= eof_own ? '0 : BYTE_IDX_W'(rem_fill);
      end else if (close_old) begin
        fill <= '0;
      end
    end
  end

  // merge stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_new   <= 1'b0;
      merge_into  <= 1'b0;
      merge_take  <= 1'b0;
      merge_full  <= 1'b0;
      merge_flush <= 1'b0;
      merge_fill  <= '0;
    end else begin
      merge_new   <= new_frame;
      merge_into  <= into_frame;
      merge_take  <= take;
      merge_full  <= full_line;
      merge_flush <= old_flush;
      merge_fill  <= base_fill;
    end
  end

  always_ff @(posedge clk) begin
    merge_data <= align_data;
  end

  assign base_acc = merge_new ? '0 : acc;
  assign merged   = {{LINE_W{1'b0}}, base_acc} | ({{LINE_W{1'b0}}, merge_data} << (8 * merge_fill));

  always_comb begin
    if (!merge_take) begin
      rem_data = base_acc;
    end else if (merge_full) begin
      rem_data = merged[LINE_W+:LINE_W];
    end else begin
      rem_data = merged[LINE_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (merge_into) begin
      acc <= rem_data;
    end
  end

  // The lines of the merge stage were counted a cycle earlier, so their count is new_count_q and
  // their first address is wptr_q.
  always_comb begin
    new_line[0].addr = wptr_q[ADDR_W-1:0];
    new_line[1].addr = wptr_q[ADDR_W-1:0] + 1'b1;
    if (merge_flush) begin
      new_line[0].data = acc;
    end else if (merge_full) begin
      new_line[0].data = merged[LINE_W-1:0];
    end else begin
      new_line[0].data = rem_data;
    end
    new_line[1].data = rem_data;
  end

  // Write queue: one line a cycle to the buffer, in order. The buffer is written from the queue
  // registers only, which keeps the packing logic off the macro's data pins.
  always_comb begin
    wq_pop = wq_count != '0;
    wq_kept = wq_count - WQ_COUNT_W'(wq_pop);
    wq_count_next = (WQ_COUNT_W + 1)'(wq_kept) + (WQ_COUNT_W + 1)'(new_count_q);
    wq_shift[WQ_DEPTH-1:0] = wq;
    wq_shift[WQ_DEPTH] = '0;
    for (int unsigned index = 0; index < WQ_DEPTH; index++) begin
      if (index < 32'(wq_kept)) begin
        wq_next[index] = wq_shift[index+1];
      end else if (index - 32'(wq_kept) < NEW_LINES) begin
        wq_next[index] = new_line[index-32'(wq_kept)];
      end else begin
        wq_next[index] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_count <= '0;
    end else begin
      wq_count <= WQ_COUNT_W'(wq_count_next);
    end
  end

  always_ff @(posedge clk) begin
    wq <= wq_next;
  end

  af_ram_1r1w #(
      .WORDS(BUF_LINES),
      .WIDTH(LINE_W)
  ) u_buffer (
      .clk  (clk),
      .we   (wq_pop),
      .waddr(wq[0].addr),
      .wdata(wq[0].data),
      .re   (issue),
      .raddr(rptr[ADDR_W-1:0]),
      .rdata(ram_rdata)
  );

  // A frame waits here until its verdict is known and its last line is written.
  af_fifo #(
      .WIDTH($bits(ended_t)),
      .DEPTH(END_DEPTH)
  ) u_ended (
      .clk  (clk),
      .rst_n(rst_n),
      .push (end_push),
      .wdata(end_in),
      .pop  (end_pop),
      .rdata(end_head),
      .full (end_full),
      .empty(end_empty),
      .count(end_count)
  );

  // lines of the last cycle (new_count_q) and of the write queue are not written yet
  assign written_ptr = wptr_q - PTR_W'(wq_count);
  assign end_head_ptr = end_head.end_ptr + PTR_W'(end_head.end_lines);
  assign written_ahead = written_ptr - end_head_ptr;
  assign end_written = !written_ahead[ADDR_W];
  assign end_pop = !end_empty && verdict_done[end_head.fid] && end_written && !desc_full;
  assign desc_in.len = end_head.len;
  assign desc_in.fail = end_head.fail || verdict_fail[end_head.fid];

  af_fifo #(
      .WIDTH($bits(desc_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc (
      .clk  (clk),
      .rst_n(rst_n),
      .push (end_pop),
      .wdata(desc_in),
      .pop  (desc_pop),
      .rdata(desc_head),
      .full (desc_full),
      .empty(desc_empty),
      .count(desc_count)
  );

  // frames admitted and not yet read out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_held <= '0;
    end else if (admit && !desc_pop) begin
      frames_held <= frames_held + 1'b1;
    end else if (desc_pop && !admit) begin
      frames_held <= frames_held - 1'b1;
    end
  end

  // read side: one line a cycle while the output queue has room
  assign frame_beats = BEATS_W'((desc_head.len + LEN_W'(BEAT_BYTES - 1)) >> BYTE_IDX_W);
  assign rd_last = (rd_beat + 1'b1) == frame_beats;
  assign issue = !desc_empty && ((32'(out_count) + 32'(issue_q)) < OUT_DEPTH);
  assign desc_pop = issue && rd_last;

  always_comb begin
    meta.last = rd_last;
    meta.fail = rd_last && desc_head.fail;
    meta.keep = '1;
    if (rd_last && (desc_head.len[BYTE_IDX_W-1:0] != '0)) begin
      meta.keep = ~({BEAT_BYTES{1'b1}} << desc_head.len[BYTE_IDX_W-1:0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rptr    <= '0;
      rd_beat <= '0;
      issue_q <= 1'b0;
      meta_q  <= '0;
    end else begin
      issue_q <= issue;
      if (issue) begin
        rptr    <= rptr + 1'b1;
        rd_beat <= rd_last ? '0 : rd_beat + 1'b1;
        meta_q  <= meta;
      end
    end
  end

  assign out_in.data = ram_rdata;
  assign out_in.keep = meta_q.keep;
  assign out_in.last = meta_q.last;
  assign out_in.fail = meta_q.fail;

  af_fifo #(
      .WIDTH($bits(out_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk  (clk),
      .rst_n(rst_n),
      .push (issue_q),
      .wdata(out_in),
      .pop  (out_pop),
      .rdata(out_head),
      .full (out_full),
      .empty(out_empty),
      .count(out_count)
  );

  assign m_tvalid = !out_empty;
  assign m_tdata  = out_head.data;
  assign m_tkeep  = out_head.keep;
  assign m_tlast  = out_head.last;
  assign m_tuser  = out_head.fail;
  assign out_pop  = m_tvalid && m_tready;

  // counter events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_event <= 1'b0;
      drop_event <= 1'b0;
    end else begin
      copy_event <= admit;
      drop_event <= drop;
    end
  end

  always_comb begin
    events                  = '0;
    events[CNT_COPY_FRAMES] = copy_event;
    events[CNT_COPY_DROP]   = drop_event;
  end

  // stream rules
  // verilog_format: off
  property held_until_ready(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(payload);
  endproperty
  // verilog_format: on

  a_valid_held :
  assert property (held_until_ready(m_tvalid, m_tready, out_head))
  else $error("af_rx_copy: beat dropped or changed before tready");

  a_keep_inner :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && !m_tlast |-> (m_tkeep == '1) && !m_tuser[0])
  else $error("af_rx_copy: partial keep or tuser before the last beat");

  a_keep_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && m_tlast |-> m_tkeep[0] && (((m_tkeep + 1'b1) & m_tkeep) == '0))
  else $error("af_rx_copy: last keep not contiguous from byte 0");

  // beat format
  a_keep_from_first :
  assert property (@(posedge clk) disable iff (!rst_n) pbeat.beat.valid && (pbeat.beat.keep != '0)
      |-> pbeat.beat.keep[first_byte]
          && ((pbeat.beat.keep & ~({BEAT_BYTES{1'b1}} << first_byte)) == '0))
  else $error("af_rx_copy: frame bytes before the start index or the beat start");

  // queues and buffer
  a_write_queue :
  assert property (@(posedge clk) disable iff (!rst_n) wq_count_next <= (WQ_COUNT_W + 1)'(WQ_DEPTH))
  else $error("af_rx_copy: more lines than the write queue holds");

  // admission by the exact room rule
  logic [PTR_W-1:0] chk_free;

  assign chk_free = BUF_LINES_PTR - (wptr + PTR_W'(old_flush) - rptr);

  a_admit_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_frame |-> admit == ((32'(chk_free) >= 32'(need_lines))
                              && (frames_held < HELD_W'(DESC_DEPTH))))
  else $error("af_rx_copy: admission disagrees with the room for a frame of MAX_FRAME bytes");

  a_ended_room :
  assert property (@(posedge clk) disable iff (!rst_n) end_push |-> !end_full)
  else $error("af_rx_copy: verdict wait queue overflow");

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) issue_q |-> !out_full)
  else $error("af_rx_copy: output queue overflow");

  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) (wptr - rptr) <= BUF_LINES_PTR)
  else $error("af_rx_copy: line buffer overrun");

  a_frames_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(frames_held) >= 32'(desc_count) + 32'(end_count))
  else $error("af_rx_copy: frame count below queued frames");

  a_frame_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == FRAME_OPEN) |-> (frame_len <= frame_limit)
                                && (frame_left == frame_limit - frame_len))
  else $error("af_rx_copy: frame past its reserved room");

  // the parser flags every start that closes a frame, with that frame's ID
  a_close_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) close_old |-> align_close)
  else $error("af_rx_copy: open frame closed by a start without close");

  a_close_fid :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_old && (state == FRAME_OPEN) |-> (align_close_fid == frame_fid))
  else $error("af_rx_copy: close names another frame than the open one");

  // the new frame of a close beat has at most eight bytes, so the flush is the only line
  a_flush_alone :
  assert property (@(posedge clk) disable iff (!rst_n) old_flush |-> !full_line)
  else $error("af_rx_copy: old frame flushed with a full line of the new frame");

  a_desc_length :
  assert property (@(posedge clk) disable iff (!rst_n) !desc_empty |-> (desc_head.len != '0))
  else $error("af_rx_copy: descriptor of an empty frame");

  a_close_no_end :
  assert property (@(posedge clk) disable iff (!rst_n) align_close |-> new_frame && !align_eof)
  else $error("af_rx_copy: close without a new frame, or with a frame end");

  // One beat starts at most one frame, so admission and drop never count twice in a cycle.
  assign events_second = '0;

endmodule
