// TX framer line reads from the template RAM and the host buffer
//
// We read each frame's lines from the template RAM or the host TX buffer, a few lines ahead of the
// patch stage. Between frame reads the RAM port serves the template pre-read of lines 0 and 1 and
// the host's template RAM commands, and a command that has waited too long wins over the pre-read.
// The template checksums are taken from the arriving lines.
module af_tx_line_read
  import af_pkg::*;
#(
    parameter type tram_cmd_t = af_pkg::af_tram_cmd_t,
    parameter type tram_rsp_t = af_pkg::af_tram_rsp_t,
    parameter int unsigned LINE_FIFO_DEPTH = 4,
    parameter int unsigned FAST_FIRST_READ = 2,
    parameter int unsigned OFF_W = 8,
    localparam int unsigned LINE_BYTES = BEAT_BYTES,
    localparam int unsigned LINE_W = 8 * LINE_BYTES,
    localparam int unsigned BYTE_W = $clog2(LINE_BYTES),
    localparam int unsigned LINE_IDX_W = $clog2(MAX_LEN_LIMIT / LINE_BYTES),
    localparam int unsigned LINE_COUNT_W = $clog2(LINE_FIFO_DEPTH + 1),
    localparam int unsigned SUM_W = 16
) (
    input logic clk,
    input logic rst_n,

    // frame reads
    input  logic                    fast_go,
    input  logic                    head_go,
    input  logic                    host_go,
    input  logic [      TMPL_W-1:0] fast_tmpl,
    input  logic [      TMPL_W-1:0] head_tmpl,
    input  logic [      TMPL_W-1:0] frame_tmpl,
    input  logic                    frame_body,
    input  logic                    frame_host,
    input  logic [    LINE_IDX_W:0] rd_next,
    input  logic [  LINE_IDX_W-1:0] last_line,
    input  logic [LINE_COUNT_W-1:0] line_count,
    output logic                    body_read,
    output logic                    host_read,
    output logic                    frame_inflight,

    // template pre-read
    input  logic              pre_want,
    input  logic              pre_second,
    input  logic              pre_keep,
    input  logic [TMPL_W-1:0] pre_tmpl,
    output logic              pre_start,

    // host template RAM access
    input  tram_cmd_t tram_cmd,
    output tram_rsp_t tram_rsp,

    // lines to the line FIFO
    input  logic [    LINE_W-1:0]      host_line_data,
    output logic                       line_push,
    output logic                       push_pre,
    output logic [LINE_IDX_W-1:0]      push_index,
    output logic [LINE_BYTES-1:0][7:0] push_data,

    // template checksums
    input  logic [OFF_W-1:0] frame_ip_off,
    input  logic [OFF_W-1:0] frame_udp_off,
    input  logic [OFF_W-1:0] pre_ip_off,
    input  logic [OFF_W-1:0] pre_udp_off,
    output logic [SUM_W-1:0] ip_csum,
    output logic [SUM_W-1:0] udp_csum
);

  localparam int unsigned TMPL_LINE_W = $clog2(TMPL_LINES);
  localparam int unsigned TRAM_ADDR_W = TMPL_W + TMPL_LINE_W;
  localparam int unsigned LINES_AHEAD = 2;
  localparam int unsigned TRAM_URGENT = 16;
  localparam int unsigned TRAM_LIMIT = 64;
  localparam int unsigned TRAM_WAIT_W = $clog2(TRAM_LIMIT + 1);
  localparam logic [OFF_W:0] IP_CSUM_OFFSET = 10;
  localparam logic [OFF_W:0] UDP_CSUM_OFFSET = 6;

  typedef logic [LINE_BYTES-1:0][7:0] line_bytes_t;

  // what the template or host RAM returns next cycle
  typedef enum logic [1:0] {
    IF_NONE,
    IF_FRAME,
    IF_PRE0,
    IF_PRE1
  } inflight_e;

  inflight_e inflight_q;
  logic inflight_host_q;
  logic [LINE_IDX_W-1:0] inflight_index_q;
  logic [LINE_W-1:0] tram_rdata;

  // read requests

  logic rd_credit;
  logic tram_frame_read;
  logic tram_pending_q;
  tram_cmd_t tram_q;
  logic [TRAM_WAIT_W-1:0] tram_wait_q;
  logic tram_urgent;
  logic tram_go;
  logic tram_done_q;

  assign rd_credit = (line_count + LINE_COUNT_W'(inflight_q != IF_NONE))
                  <= LINE_COUNT_W'(LINES_AHEAD);
  assign body_read = frame_body && (rd_next <= {1'b0, last_line}) && rd_credit;
  assign tram_frame_read = fast_go || head_go || (body_read && !frame_host);
  assign host_read = host_go || (body_read && frame_host);

  // The pre-read gives way to frame reads and to a host command that has waited too long.
  assign tram_urgent = tram_pending_q && (tram_wait_q >= TRAM_WAIT_W'(TRAM_URGENT));
  assign pre_start = pre_want && !tram_urgent;
  assign tram_go = tram_pending_q && !tram_frame_read && !pre_start && !pre_second;

  // template RAM port
  logic tram_en;
  logic tram_we;
  logic [TRAM_ADDR_W-1:0] tram_addr;

  assign tram_en = tram_frame_read || pre_start || pre_second || tram_go;
  assign tram_we = tram_go && tram_q.write;

  always_comb begin
    if (fast_go) begin
      tram_addr = {fast_tmpl, TMPL_LINE_W'(FAST_FIRST_READ)};
    end else if (head_go) begin
      tram_addr = {head_tmpl, TMPL_LINE_W'(0)};
    end else if (body_read && !frame_host) begin
      tram_addr = {frame_tmpl, rd_next[TMPL_LINE_W-1:0]};
    end else if (pre_start) begin
      tram_addr = {pre_tmpl, TMPL_LINE_W'(0)};
    end else if (pre_second) begin
      tram_addr = {fast_tmpl, TMPL_LINE_W'(1)};
    end else begin
      tram_addr = {tram_q.tmpl, tram_q.line};
    end
  end

  af_ram_sp #(
      .WORDS(NUM_TMPL * TMPL_LINES),
      .WIDTH(LINE_W)
  ) u_template_ram (
      .clk  (clk),
      .en   (tram_en),
      .we   (tram_we),
      .addr (tram_addr),
      .wdata(tram_q.data),
      .rdata(tram_rdata)
  );

  // host command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tram_pending_q <= 1'b0;
      tram_q <= '0;
      tram_wait_q <= '0;
      tram_done_q <= 1'b0;
    end else begin
      tram_done_q <= tram_go;
      if (tram_cmd.valid) begin
        tram_pending_q <= 1'b1;
        tram_q <= tram_cmd;
        tram_wait_q <= '0;
      end else if (tram_go) begin
        tram_pending_q <= 1'b0;
      end else if (tram_pending_q) begin
        tram_wait_q <= tram_wait_q + 1'b1;
      end
    end
  end

  always_comb begin
    tram_rsp = '0;
    tram_rsp.done = tram_done_q;
    tram_rsp.data = tram_rdata;
  end

  // in-flight read
  inflight_e inflight_d;
  logic [LINE_IDX_W-1:0] inflight_index_d;

  always_comb begin
    inflight_d = IF_NONE;
    inflight_index_d = '0;
    if (fast_go) begin
      inflight_d = IF_FRAME;
      inflight_index_d = LINE_IDX_W'(FAST_FIRST_READ);
    end else if (head_go || host_go) begin
      inflight_d = IF_FRAME;
    end else if (body_read) begin
      inflight_d = IF_FRAME;
      inflight_index_d = rd_next[LINE_IDX_W-1:0];
    end else if (pre_start) begin
      inflight_d = IF_PRE0;
    end else if (pre_second) begin
      inflight_d = IF_PRE1;
      inflight_index_d = LINE_IDX_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= IF_NONE;
      inflight_host_q <= 1'b0;
      inflight_index_q <= '0;
    end else begin
      inflight_q <= inflight_d;
      inflight_host_q <= host_read;
      inflight_index_q <= inflight_index_d;
    end
  end

  assign frame_inflight = (inflight_q == IF_FRAME);

  // The second pre-read line joins the frame only when the fast start is taken or the lines are
  // kept for a start from the queue in the next cycle.
  assign line_push = (inflight_q == IF_FRAME) || (inflight_q == IF_PRE0)
                  || ((inflight_q == IF_PRE1) && pre_keep);
  assign push_pre = (inflight_q == IF_PRE0);
  assign push_index = inflight_index_q;
  assign push_data = line_bytes_t'(inflight_host_q ? host_line_data : tram_rdata);

  // A frame has one line with each template checksum, and the next frame's lines arrive only after
  // its last line left, so one register per checksum serves and keeps the line FIFO read off the
  // checksum adders.
  logic [OFF_W-1:0] push_ip_off;
  logic [OFF_W-1:0] push_udp_off;
  logic [OFF_W:0] ip_csum_pos;
  logic [OFF_W:0] udp_csum_pos;
  logic [BYTE_W-2:0] ip_csum_word;
  logic [BYTE_W-2:0] udp_csum_word;
  logic ip_csum_push;
  logic udp_csum_push;

  assign push_ip_off = frame_inflight ? frame_ip_off : pre_ip_off;
  assign push_udp_off = frame_inflight ? frame_udp_off : pre_udp_off;
  assign ip_csum_pos = {1'b0, push_ip_off} + IP_CSUM_OFFSET;
  assign udp_csum_pos = {1'b0, push_udp_off} + UDP_CSUM_OFFSET;
  assign ip_csum_word = ip_csum_pos[BYTE_W-1:1];
  assign udp_csum_word = udp_csum_pos[BYTE_W-1:1];
  assign ip_csum_push = line_push
                     && ((LINE_IDX_W + 1)'(ip_csum_pos >> BYTE_W) == {1'b0, inflight_index_q});
  assign udp_csum_push = line_push
                      && ((LINE_IDX_W + 1)'(udp_csum_pos >> BYTE_W) == {1'b0, inflight_index_q});

  always_ff @(posedge clk) begin
    if (ip_csum_push) begin
      ip_csum <= {push_data[{ip_csum_word, 1'b0}], push_data[{ip_csum_word, 1'b1}]};
    end
    if (udp_csum_push) begin
      udp_csum <= {push_data[{udp_csum_word, 1'b0}], push_data[{udp_csum_word, 1'b1}]};
    end
  end

  logic unused_cmd;

  assign unused_cmd = tram_q.valid;

  // checks

  a_pre_alone :
  assert property (@(posedge clk) disable iff (!rst_n) pre_second |-> !tram_frame_read && !host_read)
  else $error("af_tx_line_read: pre-read collides with a frame read");

  a_tram_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    tram_pending_q |-> tram_wait_q < TRAM_WAIT_W'(TRAM_LIMIT - 2))
  else $error("af_tx_line_read: template RAM command not served in time");

  a_tram_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tram_cmd.valid |-> !tram_pending_q)
  else $error("af_tx_line_read: template RAM command while one is pending");

  // a host command always lands on its own line, even while a host frame is read
  a_tram_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tram_go |-> (tram_addr == {tram_q.tmpl, tram_q.line}))
  else $error("af_tx_line_read: template RAM command at the wrong address");

endmodule
