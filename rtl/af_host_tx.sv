// Host TX store-and-forward buffer
//
// Host beats pass an input register and are written one 16-byte line each into a 256-line ring,
// and a frame becomes visible to the framer only after its tlast, through a FIFO of frame lengths.
// Each beat is judged as the port takes it, so a frame that is aborted, over the cap, disabled or
// cut by a reset never waits for room and is dropped by rewinding the write pointer to its first
// line. Every frame holds at least four lines, the 60 bytes it is padded to, so at most 64 frames
// wait.
module af_host_tx
  import af_pkg::*;
#(
    parameter type dp_cfg_t = af_pkg::af_dp_cfg_t,
    parameter type events_t = af_pkg::af_events_t,
    localparam int unsigned LINE_BYTES = BEAT_BYTES,
    localparam int unsigned LINE_W = 8 * LINE_BYTES,
    localparam int unsigned KEEP_COUNT_W = $clog2(LINE_BYTES + 1)
) (
    input logic    clk,
    input logic    rst_n,
    input dp_cfg_t cfg,

    // host stream
    input  logic [    LINE_W-1:0] s_tdata,
    input  logic [LINE_BYTES-1:0] s_tkeep,
    input  logic                  s_tlast,
    input  logic [           0:0] s_tuser,
    input  logic                  s_tvalid,
    output logic                  s_tready,
    output logic                  sync,

    // framer side
    output logic                 frame_valid,
    output logic    [ LEN_W-1:0] frame_len,
    input  logic                 frame_pop,
    input  logic                 line_read,
    output logic    [LINE_W-1:0] line_data,
    output events_t              events
);

  localparam int unsigned BUF_LINES = HOST_TX_BYTES / LINE_BYTES;
  localparam int unsigned ADDR_W = $clog2(BUF_LINES);
  localparam int unsigned PTR_W = ADDR_W + 1;
  localparam int unsigned MIN_FRAME_LINES = 4;
  localparam int unsigned MAX_FRAMES = BUF_LINES / MIN_FRAME_LINES;
  localparam int unsigned LINE_SHIFT = $clog2(LINE_BYTES);

  // input beat register, with the marks of its frame so far
  typedef struct packed {
    logic [LEN_W-1:0] bytes;
    logic first;
    logic last;
    logic off;
    logic aborted;
    logic over;
  } beat_t;

  logic port_accept;
  logic port_open_q;
  logic port_off_q;
  logic port_abort_q;
  logic port_over_q;
  logic [LEN_W-1:0] port_bytes_q;
  logic port_off;
  logic [KEEP_COUNT_W-1:0] keep_bytes;
  logic keep_bad;
  logic port_abort;
  logic [LEN_W:0] port_bytes;
  logic port_over;
  logic beat_valid_q;
  beat_t beat_q;
  logic [LINE_W-1:0] beat_data_q;
  logic accept;

  // A frame is under way at the port from its first beat to its tlast. HOST_TX_EN low in any cycle
  // of that span, with or without a beat, marks the frame, and every later beat carries the mark.
  // Frames up to the first tlast after reset are marked the same way.
  assign port_accept = s_tvalid && s_tready;
  assign port_off = !cfg.host_tx_en || !sync || (port_open_q && port_off_q);

  // beat checks at the port
  always_comb begin
    keep_bytes = '0;
    for (int unsigned lane = 0; lane < LINE_BYTES; lane++) begin
      keep_bytes = keep_bytes + KEEP_COUNT_W'(s_tkeep[lane]);
    end
  end

  assign keep_bad = s_tlast ? ((s_tkeep == '0) || ((s_tkeep & (s_tkeep + 1'b1)) != '0))
                            : (s_tkeep != '1);
  assign port_abort = s_tuser[0] || keep_bad || (port_open_q && port_abort_q);
  assign port_bytes = {1'b0, port_open_q ? port_bytes_q : LEN_W'(0)} + (LEN_W + 1)'(keep_bytes);
  assign port_over = (port_bytes > {1'b0, cfg.host_tx_cap}) || (port_open_q && port_over_q);

  // The byte count wraps only past 4,095 bytes, long after the frame is marked over the cap.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_open_q  <= 1'b0;
      port_off_q   <= 1'b0;
      port_abort_q <= 1'b0;
      port_over_q  <= 1'b0;
      port_bytes_q <= '0;
      sync         <= 1'b0;
      beat_valid_q <= 1'b0;
      beat_q       <= '0;
    end else begin
      port_off_q <= port_off;
      if (port_accept) begin
        port_open_q <= !s_tlast;
        port_abort_q <= port_abort;
        port_over_q <= port_over;
        port_bytes_q <= port_bytes[LEN_W-1:0];
        beat_valid_q <= 1'b1;
        beat_q.bytes <= port_bytes[LEN_W-1:0];
        beat_q.first <= !port_open_q;
        beat_q.last <= s_tlast;
        beat_q.off <= port_off;
        beat_q.aborted <= port_abort;
        beat_q.over <= port_over;
        if (s_tlast) begin
          sync <= 1'b1;
        end
      end else if (accept) begin
        beat_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (port_accept) begin
      beat_data_q <= s_tdata;
    end
  end

  // Beats of a frame that will be dropped leave the register without room. HOST_TX_EN falling
  // while the register holds a beat of an open frame marks that beat too, since the port already
  // carries the mark for the rest of the frame.
  logic discard;
  logic drop;
  logic store;

  assign discard = beat_q.off || (port_open_q && port_off_q);
  assign drop = discard || beat_q.aborted || beat_q.over;

  // ring pointers, with a wrap bit
  logic [PTR_W-1:0] wr_base;
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [PTR_W-1:0] used_lines;
  logic [PTR_W-1:0] free_lines;
  logic room;
  logic [PTR_W-1:0] frame_lines;
  logic [PTR_W-1:0] frame_span;
  logic commit;

  assign used_lines = wr_ptr - rd_ptr;
  assign free_lines = PTR_W'(BUF_LINES) - used_lines;
  assign room = beat_q.first ? (free_lines >= PTR_W'(MIN_FRAME_LINES)) : (free_lines != '0);

  // The beat register takes a new beat when it is empty or its beat leaves, so tready depends only
  // on registered state and is low only while a beat that will be stored waits for room.
  assign accept = beat_valid_q && (drop || room);
  assign s_tready = rst_n && (!beat_valid_q || drop || room);

  assign store = accept && !drop;
  assign commit = store && beat_q.last;
  assign frame_lines = PTR_W'((beat_q.bytes + LEN_W'(LINE_BYTES - 1)) >> LINE_SHIFT);
  assign frame_span = (frame_lines < PTR_W'(MIN_FRAME_LINES)) ? PTR_W'(MIN_FRAME_LINES) : frame_lines;

  // A dropped beat rewinds the write pointer, which frees the lines its frame took at once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_base <= '0;
      wr_ptr  <= '0;
    end else if (commit) begin
      wr_base <= wr_base + frame_span;
      wr_ptr  <= wr_base + frame_span;
    end else if (accept && drop) begin
      wr_ptr <= wr_base;
    end else if (store) begin
      wr_ptr <= wr_ptr + 1'b1;
    end
  end

  // line store
  af_ram_1r1w #(
      .WORDS(BUF_LINES),
      .WIDTH(LINE_W)
  ) u_buffer (
      .clk  (clk),
      .we   (store),
      .waddr(wr_ptr[ADDR_W-1:0]),
      .wdata(beat_data_q),
      .re   (line_read),
      .raddr(rd_ptr[ADDR_W-1:0]),
      .rdata(line_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr <= '0;
    end else if (line_read) begin
      rd_ptr <= rd_ptr + 1'b1;
    end
  end

  // frame lengths
  localparam int unsigned INFO_COUNT_W = $clog2(MAX_FRAMES + 1);

  logic info_full;
  logic info_empty;
  logic [INFO_COUNT_W-1:0] info_count;

  af_fifo #(
      .WIDTH(LEN_W),
      .DEPTH(MAX_FRAMES)
  ) u_lengths (
      .clk  (clk),
      .rst_n(rst_n),
      .push (commit),
      .wdata(beat_q.bytes),
      .pop  (frame_pop),
      .rdata(frame_len),
      .full (info_full),
      .empty(info_empty),
      .count(info_count)
  );

  assign frame_valid = !info_empty;

  // counters, registered to keep the host ports off the counter inputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events <= '0;
      events[CNT_HOST_TX] <= frame_pop;
      events[CNT_HOST_ABORT] <= accept && beat_q.last && !discard && beat_q.aborted;
      events[CNT_HOST_OVER_CAP] <= accept && beat_q.last && !discard && !beat_q.aborted && beat_q.over;
    end
  end

  // checks
  logic chk_open_q;
  logic chk_low_q;
  logic chk_low;
  logic chk_tail_low_q;

  assign chk_low = chk_open_q && chk_low_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_open_q <= 1'b0;
      chk_low_q <= 1'b0;
      chk_tail_low_q <= 1'b0;
    end else begin
      if (port_accept) begin
        chk_open_q <= !s_tlast;
        chk_low_q  <= (chk_low || !cfg.host_tx_en) && !s_tlast;
        if (s_tlast) begin
          chk_tail_low_q <= chk_low || !cfg.host_tx_en;
        end
      end else if (chk_open_q && !cfg.host_tx_en) begin
        chk_low_q <= 1'b1;
      end
    end
  end

  // drop marks of the frame at the port, from a model kept apart from the port logic
  logic chk_synced_q;
  logic chk_drop_q;
  logic [LEN_W:0] chk_bytes_q;
  logic [KEEP_COUNT_W-1:0] chk_keep_count;
  logic [LEN_W+1:0] chk_bytes;
  logic [LINE_BYTES:0] chk_keep_run;
  logic chk_keep_ok;
  logic chk_drop;

  assign chk_keep_count = KEEP_COUNT_W'($unsigned($countones(s_tkeep)));
  assign chk_bytes = (LEN_W + 2)'(chk_open_q ? chk_bytes_q : '0) + (LEN_W + 2)'(chk_keep_count);
  assign chk_keep_run = ((LINE_BYTES + 1)'(1'b1) << chk_keep_count) - 1'b1;
  assign chk_keep_ok = s_tlast ? ((s_tkeep != '0) && ({1'b0, s_tkeep} == chk_keep_run))
                               : (s_tkeep == '1);
  assign chk_drop = (chk_open_q && chk_drop_q) || !chk_synced_q || !cfg.host_tx_en || s_tuser[0]
                  || !chk_keep_ok || (chk_bytes > (LEN_W + 2)'(cfg.host_tx_cap));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_synced_q <= 1'b0;
      chk_drop_q   <= 1'b0;
      chk_bytes_q  <= '0;
    end else if (port_accept) begin
      chk_synced_q <= chk_synced_q || s_tlast;
      chk_drop_q   <= chk_drop;
      chk_bytes_q  <= chk_bytes[LEN_W+1] ? '1 : chk_bytes[LEN_W:0];
    end else if (chk_open_q && !cfg.host_tx_en) begin
      chk_drop_q <= 1'b1;
    end
  end

  a_enable_low_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> !chk_tail_low_q)
  else $error("af_host_tx: frame queued although HOST_TX_EN was low during it");

  a_store_room :
  assert property (@(posedge clk) disable iff (!rst_n) store |-> (free_lines != '0))
  else $error("af_host_tx: line stored without room");

  a_used_range :
  assert property (@(posedge clk) disable iff (!rst_n) used_lines <= PTR_W'(BUF_LINES))
  else $error("af_host_tx: ring pointers apart by more than the buffer");

  a_frame_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit |-> (wr_ptr - wr_base + 1'b1 == frame_lines))
  else $error("af_host_tx: committed frame line count disagrees with its length");

  a_lengths_room :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> !info_full)
  else $error("af_host_tx: length FIFO full at a commit");

  a_frames_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
    PTR_W'(info_count) * PTR_W'(MIN_FRAME_LINES) <= wr_base - rd_ptr)
  else $error("af_host_tx: more frames waiting than the ring holds");

  a_read_committed :
  assert property (@(posedge clk) disable iff (!rst_n) line_read |-> (rd_ptr != wr_base))
  else $error("af_host_tx: line read past the last whole frame");

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) frame_pop |-> frame_valid)
  else $error("af_host_tx: frame taken with none waiting");

  a_tready_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_tvalid && !s_tready |=> s_tvalid)
  else $error("af_host_tx: host dropped tvalid before tready");

  a_drop_agrees :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> (store == !chk_drop_q))
  else $error("af_host_tx: beat stored or dropped against the marks of its frame");

  a_drop_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid_q && chk_drop_q |-> accept)
  else $error("af_host_tx: beat of a dropped frame held for room");

endmodule
