// Host TX store-and-forward buffer
//
// Host beats pass an input register and are written one 16-byte line each into a 256-line ring,
// and a frame becomes visible to the framer only after its tlast, through a FIFO of frame lengths.
// A frame that is aborted, over the cap, disabled or cut by a reset is dropped by rewinding the
// write pointer to its first line. Every frame holds at least four lines, the 60 bytes it is padded
// to, so at most 64 frames wait.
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

  // input beat register
  typedef struct packed {
    logic [LINE_BYTES-1:0] keep;
    logic                  last;
    logic                  tuser;
    logic                  off;
  } beat_t;

  logic port_accept;
  logic port_open_q;
  logic port_off_q;
  logic port_off;
  logic beat_valid_q;
  beat_t beat_q;
  logic [LINE_W-1:0] beat_data_q;
  logic accept;

  // A frame is under way at the port from its first beat to its tlast. HOST_TX_EN low in any cycle
  // of that span, with or without a beat, marks the frame, and every later beat carries the mark.
  // Frames up to the first tlast after reset are marked the same way.
  assign port_accept = s_tvalid && s_tready;
  assign port_off = !cfg.host_tx_en || !sync || (port_open_q && port_off_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_open_q  <= 1'b0;
      port_off_q   <= 1'b0;
      sync         <= 1'b0;
      beat_valid_q <= 1'b0;
      beat_q       <= '0;
    end else begin
      port_off_q <= port_off;
      if (port_accept) begin
        port_open_q  <= !s_tlast;
        beat_valid_q <= 1'b1;
        beat_q.keep  <= s_tkeep;
        beat_q.last  <= s_tlast;
        beat_q.tuser <= s_tuser[0];
        beat_q.off   <= port_off;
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

  // beat checks
  logic first_beat;
  logic [KEEP_COUNT_W-1:0] beat_bytes;
  logic keep_bad;
  logic beat_abort;
  logic [LEN_W:0] bytes_next;
  logic beat_over;

  logic in_frame;
  logic discard_q;
  logic abort_q;
  logic over_q;
  logic [LEN_W-1:0] frame_bytes;

  always_comb begin
    beat_bytes = '0;
    for (int unsigned lane = 0; lane < LINE_BYTES; lane++) begin
      beat_bytes = beat_bytes + KEEP_COUNT_W'(beat_q.keep[lane]);
    end
  end

  assign first_beat = !in_frame;
  assign keep_bad = beat_q.last
                  ? ((beat_q.keep == '0) || ((beat_q.keep & (beat_q.keep + 1'b1)) != '0))
                  : (beat_q.keep != '1);
  assign beat_abort = beat_q.tuser || keep_bad;
  assign bytes_next = {1'b0, first_beat ? LEN_W'(0) : frame_bytes} + (LEN_W + 1)'(beat_bytes);
  assign beat_over = (bytes_next > {1'b0, cfg.host_tx_cap});

  // Beats of a frame that will be dropped are taken without room, and the mark of any beat drops
  // the whole frame.
  logic discard_now;
  logic abort_now;
  logic over_now;
  logic store;
  logic drop_state;

  assign discard_now = (!first_beat && discard_q) || beat_q.off;
  assign abort_now = (!first_beat && abort_q) || beat_abort;
  assign over_now = (!first_beat && over_q) || beat_over;
  assign store = accept && !discard_now && !abort_now && !over_now;
  assign drop_state = beat_q.off || (!first_beat && (discard_q || abort_q || over_q));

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
  assign room = first_beat ? (free_lines >= PTR_W'(MIN_FRAME_LINES)) : (free_lines != '0);

  // The beat register takes a new beat when it is empty or its beat leaves, so tready depends only
  // on registered state and is low only while a beat waits for room.
  assign accept = beat_valid_q && (drop_state || room);
  assign s_tready = rst_n && (!beat_valid_q || drop_state || room);

  assign commit = accept && beat_q.last && !discard_now && !abort_now && !over_now;
  assign frame_lines = PTR_W'((bytes_next + LEN_W'(LINE_BYTES - 1)) >> LINE_SHIFT);
  assign frame_span = (frame_lines < PTR_W'(MIN_FRAME_LINES)) ? PTR_W'(MIN_FRAME_LINES) : frame_lines;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
      discard_q <= 1'b0;
      abort_q <= 1'b0;
      over_q <= 1'b0;
      frame_bytes <= '0;
      wr_base <= '0;
      wr_ptr <= '0;
    end else if (accept) begin
      in_frame <= !beat_q.last;
      discard_q <= discard_now;
      abort_q <= abort_now;
      over_q <= over_now;
      if (!over_now) begin
        frame_bytes <= bytes_next[LEN_W-1:0];
      end

      if (commit) begin
        wr_base <= wr_base + frame_span;
        wr_ptr  <= wr_base + frame_span;
      end else if (beat_q.last) begin
        wr_ptr <= wr_base;
      end else if (store) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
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
      .wdata(bytes_next[LEN_W-1:0]),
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
      events[CNT_HOST_ABORT] <= accept && beat_q.last && !discard_now && abort_now;
      events[CNT_HOST_OVER_CAP] <= accept && beat_q.last && !discard_now && !abort_now && over_now;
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

endmodule
