// TX framer with frame selection, template RAM, patching, CRC-32 and 64b/66b encoding
//
// We pick one frame at a time (queued orders first, host frames only with no order held), read it
// a 16-byte line per cycle into a short line FIFO, patch each line and write its two blocks into a
// stream of encoded blocks that the commit stage and the output stage pull up to two at a time.
// The template read starts from the table's compare stage, so a fast-path order has its first
// line patched in the fire cycle and its first data blocks wait behind the start block that the
// output stage sends on its own. The FCS and terminate blocks follow the last line's blocks in the
// next cycle, and in 40GBASE-R the next frame can be chosen in that same cycle.
module af_tx_framer
  import af_pkg::*;
#(
    parameter type dp_cfg_t = af_pkg::af_dp_cfg_t,
    parameter type fire_t = af_pkg::af_fire_t,
    parameter type tmpl_pre_t = af_pkg::af_tmpl_pre_t,
    parameter type order_t = af_pkg::af_order_t,
    parameter type tmpl_desc_t = af_pkg::af_tmpl_desc_t,
    parameter type tram_cmd_t = af_pkg::af_tram_cmd_t,
    parameter type tram_rsp_t = af_pkg::af_tram_rsp_t,
    parameter type txblk_t = af_pkg::af_txblk_t,
    parameter type events_t = af_pkg::af_events_t
) (
    input logic    clk,
    input logic    rst_n,
    input dp_cfg_t cfg,

    // orders
    input  fire_t                          fire,
    input  tmpl_pre_t                      tmpl_pre,
    input  logic                           head_valid,
    input  order_t                         head_order,
    input  logic      [  QIDX_W-1:0]       head_idx,
    input  logic                           head_start_ok,
    input  logic      [  QIDX_W-1:0]       fire_idx,
    input  logic                           fire_pass,
    output logic                           order_start,
    output logic                           order_start_fire,
    output logic                           fast_start,
    output logic                           fast_data_next,
    output logic                           fast_full_rate,
    output logic                           frame_open,
    input  logic      [        15:0]       ip_id,
    output logic                           ip_id_inc,
    input  logic      [NUM_TMPL-1:0][31:0] tmpl_seq,
    output logic      [NUM_TMPL-1:0]       tmpl_seq_inc,

    // template RAM host access
    input  tram_cmd_t tram_cmd,
    output tram_rsp_t tram_rsp,

    // block stream
    output txblk_t              blk     [SLOTS],
    input  logic   [TAKE_W-1:0] blk_take,

    // host TX
    input  logic    [127:0] host_tdata,
    input  logic    [ 15:0] host_tkeep,
    input  logic            host_tlast,
    input  logic    [  0:0] host_tuser,
    input  logic            host_tvalid,
    output logic            host_tready,
    output logic            host_tx_sync,
    output events_t         events
);

  localparam int unsigned LINE_BYTES = BEAT_BYTES;
  localparam int unsigned LINE_W = 8 * LINE_BYTES;
  localparam int unsigned BLOCK_BYTES = PAYLOAD_W / 8;
  localparam int unsigned BYTE_W = $clog2(LINE_BYTES);
  localparam int unsigned TMPL_LINE_W = $clog2(TMPL_LINES);
  localparam int unsigned LINE_IDX_W = $clog2(MAX_LEN_LIMIT / LINE_BYTES);
  localparam int unsigned POS_W = LINE_IDX_W + BYTE_W;
  localparam int unsigned COUNT_W = $clog2(LINE_BYTES + 1);
  localparam int unsigned LINE_FIFO_DEPTH = 4;
  localparam int unsigned LINE_COUNT_W = $clog2(LINE_FIFO_DEPTH + 1);
  localparam int unsigned MIN_FRAME = 60;
  localparam int unsigned SUM_W = 16;
  localparam int unsigned FAST_FIRST_READ = 2;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_BODY,
    ST_FCS
  } state_e;

  typedef enum logic [2:0] {
    PRE_NONE,
    PRE_SECOND,
    PRE_DECIDE,
    PRE_LATE,
    PRE_DROP
  } pre_phase_e;

  typedef struct packed {
    tmpl_desc_t  desc;
    logic [63:0] price;
    logic [31:0] qty;
    logic [31:0] instr;
    logic [31:0] seq;
    logic [15:0] ip_id;
  } order_ctx_t;

  typedef logic [LINE_BYTES-1:0][7:0] line_bytes_t;

  typedef struct packed {
    logic pre;
    logic [LINE_IDX_W-1:0] index;
    line_bytes_t data;
  } line_t;

  localparam int unsigned LINE_ENTRY_W = $bits(line_t);

  logic wide;
  assign wide = (cfg.mode == MODE_40G);

  // The counter only moves on a start, and no start follows a start, so a copy taken a cycle
  // earlier is exact at every start and keeps the counter off the patch path.
  logic [15:0] ip_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ip_id_q <= '0;
    end else begin
      ip_id_q <= ip_id;
    end
  end

  // state

  state_e state_q;
  pre_phase_e pre_phase_q;

  logic frame_host_q;
  logic frame_wide_q;
  logic [QIDX_W-1:0] qidx_q;
  logic [STAMP_W-1:0] stamp_q;
  logic [TMPL_W-1:0] tmpl_q;
  logic [LEN_W-1:0] len_q;
  logic [LEN_W-1:0] host_len_q;
  logic [LINE_IDX_W-1:0] last_line_q;
  logic [LINE_IDX_W:0] rd_next_q;
  logic start_pending_q;
  order_ctx_t ctx_q;
  logic [TMPL_W-1:0] pre_tmpl_q;
  tmpl_desc_t pre_desc_q;

  // line FIFO

  logic line_push;
  line_t line_wdata;
  line_bytes_t push_data;
  logic line_pop;
  line_t line_fifo_head;
  line_t line_head;
  logic line_full;
  logic line_empty;
  logic [LINE_COUNT_W-1:0] line_count;
  logic line_valid;

  logic [LINE_W-1:0] host_line_data;

  af_fifo #(
      .WIDTH(LINE_ENTRY_W),
      .DEPTH(LINE_FIFO_DEPTH)
  ) u_line_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (line_push),
      .wdata(line_wdata),
      .pop  (line_pop),
      .rdata(line_fifo_head),
      .full (line_full),
      .empty(line_empty),
      .count(line_count)
  );

  assign line_valid = !line_empty;

  // The head's flag and index come from registers, to keep the FIFO read off the patch selects.
  // In the decide phase the head is the pre-read line 0, and otherwise lines leave in order.
  // The descriptor to patch with is kept the same way, loaded with each pre-read and queued start.
  logic head_pre;
  logic [LINE_IDX_W-1:0] head_index_q;
  tmpl_desc_t patch_desc_q;

  assign head_pre = (pre_phase_q == PRE_DECIDE) || (pre_phase_q == PRE_LATE);

  always_comb begin
    line_head = line_fifo_head;
    line_head.pre = head_pre;
    line_head.index = head_index_q;
  end

  // block stream
  logic stream_idle;
  logic stream_clear;
  logic [1:0] stream_lasts;
  logic gap_pending;
  logic room_one;
  logic room_two;
  logic tail_go;

  // frame selection

  logic idle;
  logic free;
  logic pre_line_ready;
  logic fire_start_ok;
  logic fast_ok;
  logic late_keep;
  logic pre_late;
  logic late_hold;
  logic late_ok;
  logic pre_go;
  logic pre_busy;
  logic head_ready;
  logic head_go;
  logic host_go;
  logic any_start;
  logic host_frame_valid;
  logic [LEN_W-1:0] host_frame_len;
  logic [LEN_W-1:0] host_padded_len;

  // In 40GBASE-R the next frame can be chosen in the cycle the tail is written, so its start block
  // can go in with the idle the tail still owes and short frames keep up with the line rate. In the
  // other modes the framer is free only once the gap is written.
  assign idle = (state_q == ST_IDLE);
  assign free = wide ? (idle || tail_go) : (idle && !gap_pending);
  assign frame_open = !idle;
  assign pre_line_ready = (pre_phase_q == PRE_DECIDE) && line_valid && line_head.pre;
  assign stream_clear = stream_idle && !gap_pending;

  // A fast start needs an empty stream, which covers the previous frame's idle gap, and the
  // pre-read line 0 of the fired template at the head of the line FIFO. The order may start by the
  // margin rule or because its trigger frame passed before the fire.
  assign fire_start_ok = fire.start_ok || fire_pass;
  assign fast_ok = idle && stream_clear && pre_line_ready && fire.valid && fire_start_ok
                && (fire.tmpl == pre_tmpl_q) && cfg.enable && !head_valid;

  // In 40GBASE-R the margin usually defers a fired order, and the queue starts it a cycle or two
  // later once its frame has passed. We keep the pre-read lines 0 and 1 while it waits at the head
  // of the queue, so it still starts from them with its start block sent by the output stage. The
  // fire register holds the order's fields and stamp until a new fire comes, and a new fire drops
  // the kept lines.
  assign late_keep = wide && idle && stream_clear && pre_line_ready && fire.valid && !fire_start_ok
                  && (fire.tmpl == pre_tmpl_q) && cfg.enable && !head_valid;
  assign pre_late = (pre_phase_q == PRE_LATE);
  assign late_hold = pre_late && head_valid && !head_start_ok && !fire.valid;
  assign pre_busy = pre_late || (pre_phase_q == PRE_DROP) || (pre_phase_q == PRE_SECOND);
  assign head_ready = free && head_valid && head_start_ok && (pre_phase_q != PRE_SECOND);
  assign late_ok = pre_late && head_ready && idle && stream_clear && !fire.valid
                && (head_order.tmpl == pre_tmpl_q);
  assign head_go = head_ready && (!pre_late || late_ok);
  assign pre_go = fast_ok || late_ok;

  // In 10GBASE-R and 25GBASE-R a host frame is chosen only once the stream has drained, so its
  // start block reaches the port within a few cycles of the choice and an order fired meanwhile
  // does not wait behind it. In 40GBASE-R the stream drains in a few cycles anyway, and host frames
  // follow each other at line rate. A host frame also waits while a table hit or a fire can still
  // claim the framer.
  assign host_go = free && (stream_clear || wide) && !pre_busy && !head_valid
                && !fire.valid && !tmpl_pre.valid && host_frame_valid && cfg.enable;
  assign any_start = fast_ok || head_go || host_go;

  assign host_padded_len = (host_frame_len < LEN_W'(MIN_FRAME)) ? LEN_W'(MIN_FRAME)
                                                                : host_frame_len;

  assign fast_start = pre_go;
  assign order_start_fire = fast_ok;
  assign order_start = head_go;
  assign ip_id_inc = fast_ok || head_go;

  // A fast start patches line 0 in its own cycle into an empty stream, so its first two data
  // blocks are offered in the next cycle. A frame of whole lines then goes on at two blocks per
  // cycle to its terminate block. The output stage counts on both in 40GBASE-R.
  assign fast_data_next = wide;
  assign fast_full_rate = wide && (pre_desc_q.length[BYTE_W-1:0] == '0);

  always_comb begin
    tmpl_seq_inc = '0;
    if (fast_ok) begin
      tmpl_seq_inc[pre_tmpl_q] = 1'b1;
    end else if (head_go) begin
      tmpl_seq_inc[head_order.tmpl] = 1'b1;
    end
  end

  // order fields at start
  order_ctx_t fast_ctx;
  order_ctx_t head_ctx;
  order_ctx_t start_ctx;

  always_comb begin
    fast_ctx.desc = pre_desc_q;
    fast_ctx.price = $unsigned(fire.price);
    fast_ctx.qty = fire.qty;
    fast_ctx.instr = fire.instr;
    fast_ctx.seq = tmpl_seq[pre_tmpl_q];
    fast_ctx.ip_id = ip_id_q;

    head_ctx.desc = head_order.desc;
    head_ctx.price = $unsigned(head_order.price);
    head_ctx.qty = head_order.qty;
    head_ctx.instr = head_order.instr;
    head_ctx.seq = tmpl_seq[head_order.tmpl];
    head_ctx.ip_id = ip_id_q;

    start_ctx = pre_go ? fast_ctx : head_ctx;
  end

  // line reads

  logic body_read;
  logic host_read;
  logic frame_body;
  logic frame_inflight;
  logic pre_want;
  logic pre_start;
  logic pre_second;
  logic push_pre;
  logic [LINE_IDX_W-1:0] push_index;
  logic [SUM_W-1:0] ip_csum_q;
  logic [SUM_W-1:0] udp_csum_q;

  // Template pre-read of lines 0 and 1 for the fire two cycles later, dropped when the fire does
  // not come.
  assign pre_want = tmpl_pre.valid && cfg.enable && !head_valid
                 && (state_q != ST_BODY) && !any_start
                 && ((pre_phase_q == PRE_NONE)
                     || ((pre_phase_q == PRE_DECIDE) && !fast_ok && !late_keep));
  assign pre_second = (pre_phase_q == PRE_SECOND);
  assign frame_body = (state_q == ST_BODY);

  af_tx_line_read #(
      .tram_cmd_t     (tram_cmd_t),
      .tram_rsp_t     (tram_rsp_t),
      .LINE_FIFO_DEPTH(LINE_FIFO_DEPTH),
      .FAST_FIRST_READ(FAST_FIRST_READ),
      .OFF_W          ($bits(pre_desc_q.ip_off))
  ) u_line_read (
      .clk           (clk),
      .rst_n         (rst_n),
      .fast_go       (pre_go),
      .head_go       (head_go && !late_ok),
      .pre_keep      (fast_ok || late_keep),
      .host_go       (host_go),
      .fast_tmpl     (pre_tmpl_q),
      .head_tmpl     (head_order.tmpl),
      .frame_tmpl    (tmpl_q),
      .frame_body    (frame_body),
      .frame_host    (frame_host_q),
      .rd_next       (rd_next_q),
      .last_line     (last_line_q),
      .line_count    (line_count),
      .body_read     (body_read),
      .host_read     (host_read),
      .frame_inflight(frame_inflight),
      .pre_want      (pre_want),
      .pre_second    (pre_second),
      .pre_tmpl      (tmpl_pre.tmpl),
      .pre_start     (pre_start),
      .tram_cmd      (tram_cmd),
      .tram_rsp      (tram_rsp),
      .host_line_data(host_line_data),
      .line_push     (line_push),
      .push_pre      (push_pre),
      .push_index    (push_index),
      .push_data     (push_data),
      .frame_ip_off  (ctx_q.desc.ip_off),
      .frame_udp_off (ctx_q.desc.udp_off),
      .pre_ip_off    (pre_desc_q.ip_off),
      .pre_udp_off   (pre_desc_q.udp_off),
      .ip_csum       (ip_csum_q),
      .udp_csum      (udp_csum_q)
  );

  assign line_wdata.pre   = push_pre;
  assign line_wdata.index = push_index;
  assign line_wdata.data  = push_data;

  // patch stage

  logic [POS_W-1:0] line_pos;
  logic line_last;
  logic low_full;
  logic high_full;
  logic [1:0] line_blocks;
  logic last_short;
  logic line_hold;
  logic line_held;
  logic line_room;
  logic [COUNT_W-1:0] line_bytes;
  logic [LEN_W:0] bytes_left;
  order_ctx_t patch_ctx;
  logic [LINE_BYTES-1:0][7:0] patched;
  logic [LINE_BYTES-1:0][7:0] host_masked;
  logic [LINE_BYTES-1:0][7:0] line_out;
  logic udp_csum_here;
  logic [SUM_W-1:0] udp_sum;
  logic udp_sum_valid;
  logic patch_go;
  logic pre_drop;
  logic [QIDX_W-1:0] cur_qidx;
  logic [STAMP_W-1:0] cur_stamp;
  logic cur_order;

  assign line_pos = {line_head.index, BYTE_W'(0)};
  assign line_last = !line_head.pre && (line_head.index == last_line_q);
  assign bytes_left = {1'b0, len_q} - (LEN_W + 1)'(line_pos);
  assign low_full = line_head.pre || (bytes_left >= (LEN_W + 1)'(BLOCK_BYTES));
  assign high_full = line_head.pre || (bytes_left >= (LEN_W + 1)'(LINE_BYTES));
  assign last_short = frame_wide_q && !len_q[BYTE_W-1] && (len_q[BYTE_W-2:0] != '0);
  assign line_hold = !line_head.pre && last_short && (line_head.index + 1'b1 == last_line_q);
  assign line_held = line_last && last_short;
  assign line_blocks = (line_hold || line_held) ? 2'd1 : {1'b0, low_full} + {1'b0, high_full};
  assign line_bytes = line_last ? COUNT_W'(bytes_left) : COUNT_W'(LINE_BYTES);
  assign line_room = (line_blocks == 2'd2) ? room_two : (line_blocks == 2'd1) ? room_one : 1'b1;

  assign patch_go = line_valid && (line_head.pre ? pre_go
                                                 : ((state_q == ST_BODY) && !start_pending_q
                                                    && line_room));
  assign pre_drop = line_valid && ((line_head.pre && !pre_go && !late_keep && !late_hold)
                                 || (pre_phase_q == PRE_DROP));
  assign line_pop = patch_go || pre_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_index_q <= '0;
    end else if (any_start) begin
      head_index_q <= pre_go ? LINE_IDX_W'(1) : '0;
    end else if (pre_late && !late_hold) begin
      head_index_q <= LINE_IDX_W'(1);
    end else if (pre_second) begin
      head_index_q <= '0;
    end else if (patch_go) begin
      head_index_q <= head_index_q + 1'b1;
    end
  end

  assign patch_ctx = line_head.pre ? fast_ctx : ctx_q;
  assign cur_order = line_head.pre || !frame_host_q;
  assign cur_qidx  = line_head.pre ? (pre_late ? head_idx : fire_idx) : qidx_q;
  assign cur_stamp = line_head.pre ? fire.stamp : stamp_q;

  af_tx_patch #(
      .tmpl_desc_t(tmpl_desc_t)
  ) u_patch (
      .line_index   (line_head.index[TMPL_LINE_W-1:0]),
      .line_in      (line_head.data),
      .desc         (patch_desc_q),
      .price        (patch_ctx.price),
      .qty          (patch_ctx.qty),
      .instr        (patch_ctx.instr),
      .seq          (patch_ctx.seq),
      .ip_id        (patch_ctx.ip_id),
      .udp_sum      (udp_sum),
      .ip_csum_old  (ip_csum_q),
      .udp_csum_old (udp_csum_q),
      .line_out     (patched),
      .udp_csum_here(udp_csum_here)
  );

  // host padding, also over the reserved lines past a short frame
  always_comb begin
    for (int unsigned lane = 0; lane < LINE_BYTES; lane++) begin
      host_masked[lane] = ((LEN_W + 1)'(line_pos) + (LEN_W + 1)'(lane) < {1'b0, host_len_q})
                        ? line_head.data[lane] : 8'd0;
    end
  end

  assign line_out = cur_order ? patched : host_masked;

  // UDP checksum sum and the descriptor to patch with
  tmpl_desc_t pre_desc;

  assign pre_desc = cfg.desc[tmpl_pre.tmpl];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      patch_desc_q <= '0;
    end else if (pre_start) begin
      patch_desc_q <= pre_desc;
    end else if (head_go && !late_ok) begin
      patch_desc_q <= head_order.desc;
    end
  end

  af_tx_udp_sum #(
      .tmpl_desc_t(tmpl_desc_t)
  ) u_udp_sum (
      .clk          (clk),
      .rst_n        (rst_n),
      .pre_desc     (pre_desc),
      .pre_start    (pre_start),
      .pre_wait     (head_pre),
      .pre_price    (fast_ctx.price),
      .pre_qty      (fast_ctx.qty),
      .pre_instr    (fast_ctx.instr),
      .pre_seq      (fast_ctx.seq),
      .pre_go       (pre_go),
      .queued_go    (head_go && !late_ok),
      .order_go     (fast_ok || head_go),
      .frame_desc   (ctx_q.desc),
      .frame_price  (ctx_q.price),
      .frame_qty    (ctx_q.qty),
      .frame_instr  (ctx_q.instr),
      .frame_seq    (ctx_q.seq),
      .udp_sum      (udp_sum),
      .udp_sum_valid(udp_sum_valid)
  );

  // block writes
  logic line_first;
  logic frame_lines;
  logic frame_fcs;
  logic frame_order;
  logic start_go;

  assign line_first  = (line_head.index == '0);
  assign frame_lines = frame_body || idle;
  assign frame_fcs   = (state_q == ST_FCS);
  assign frame_order = !frame_host_q;

  af_tx_block_write #(
      .txblk_t(txblk_t)
  ) u_block_write (
      .clk           (clk),
      .rst_n         (rst_n),
      .frame_lines   (frame_lines),
      .frame_fcs     (frame_fcs),
      .frame_wide    (frame_wide_q),
      .frame_order   (frame_order),
      .frame_qidx    (qidx_q),
      .frame_stamp   (stamp_q),
      .frame_rest    (len_q[BYTE_W-1:0]),
      .start_pending (start_pending_q),
      .line_valid    (line_valid),
      .frame_inflight(frame_inflight),
      .patch_go      (patch_go),
      .line_first    (line_first),
      .line_last     (line_last),
      .line_hold     (line_hold),
      .line_held     (line_held),
      .line_out      (line_out),
      .line_bytes    (line_bytes),
      .line_blocks   (line_blocks),
      .line_order    (cur_order),
      .line_qidx     (cur_qidx),
      .line_stamp    (cur_stamp),
      .start_go      (start_go),
      .tail_go       (tail_go),
      .gap_pending   (gap_pending),
      .room_one      (room_one),
      .room_two      (room_two),
      .stream_idle   (stream_idle),
      .stream_lasts  (stream_lasts),
      .blk           (blk),
      .blk_take      (blk_take)
  );

  // frame state

  logic [LEN_W-1:0] start_len;

  assign start_len = pre_go ? LEN_W'(pre_desc_q.length)
                   : head_go ? LEN_W'(head_order.desc.length) : host_padded_len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      pre_phase_q <= PRE_NONE;
      pre_tmpl_q <= '0;
      pre_desc_q <= '0;
      frame_host_q <= 1'b0;
      frame_wide_q <= 1'b0;
      qidx_q <= '0;
      stamp_q <= '0;
      tmpl_q <= '0;
      len_q <= LEN_W'(MIN_FRAME);
      host_len_q <= '0;
      last_line_q <= '0;
      rd_next_q <= '0;
      start_pending_q <= 1'b0;
      ctx_q <= '0;
    end else begin
      // pre-read
      if (pre_start) begin
        pre_phase_q <= PRE_SECOND;
        pre_tmpl_q  <= tmpl_pre.tmpl;
        pre_desc_q  <= pre_desc;
      end else if (pre_phase_q == PRE_SECOND) begin
        pre_phase_q <= PRE_DECIDE;
      end else if (((pre_phase_q == PRE_DECIDE) && late_keep) || late_hold) begin
        pre_phase_q <= PRE_LATE;
      end else if (pre_late && !late_ok) begin
        pre_phase_q <= PRE_DROP;
      end else begin
        pre_phase_q <= PRE_NONE;
      end

      // frame start
      if (any_start) begin
        state_q <= ST_BODY;
        frame_host_q <= host_go;
        frame_wide_q <= wide;
        len_q <= start_len;
        host_len_q <= host_frame_len;
        last_line_q <= LINE_IDX_W'((start_len - 1'b1) >> BYTE_W);
        start_pending_q <= !pre_go;
        ctx_q <= start_ctx;
        rd_next_q <= pre_go ? (LINE_IDX_W + 1)'(FAST_FIRST_READ + 1) : (LINE_IDX_W + 1)'(1);
        tmpl_q <= pre_go ? pre_tmpl_q : head_order.tmpl;
        qidx_q <= fast_ok ? fire_idx : head_go ? head_idx : '0;
        stamp_q <= fast_ok ? fire.stamp : head_go ? head_order.stamp : '0;
      end else begin
        if (body_read) begin
          rd_next_q <= rd_next_q + 1'b1;
        end
        if (start_go) begin
          start_pending_q <= 1'b0;
        end
        case (state_q)
          ST_BODY: begin
            if (patch_go && line_last) begin
              state_q <= ST_FCS;
            end
          end
          ST_FCS: begin
            if (tail_go) begin
              state_q <= ST_IDLE;
            end
          end
          ST_IDLE: begin
          end
          default: begin
          end
        endcase
      end
    end
  end

  // host TX buffer

  af_host_tx #(
      .dp_cfg_t(dp_cfg_t),
      .events_t(events_t)
  ) u_host_tx (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .s_tdata    (host_tdata),
      .s_tkeep    (host_tkeep),
      .s_tlast    (host_tlast),
      .s_tuser    (host_tuser),
      .s_tvalid   (host_tvalid),
      .s_tready   (host_tready),
      .sync       (host_tx_sync),
      .frame_valid(host_frame_valid),
      .frame_len  (host_frame_len),
      .frame_pop  (host_go),
      .line_read  (host_read),
      .line_data  (host_line_data),
      .events     (events)
  );

  logic unused_inputs;

  assign unused_inputs = ^{fire.fid, head_order.fid};

  // checks

  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({fast_ok, head_go, host_go}))
  else $error("af_tx_framer: two frame starts in one cycle");

  a_fast_line :
  assert property (@(posedge clk) disable iff (!rst_n) fast_ok |-> line_count == 1)
  else $error("af_tx_framer: fast start with more than the pre-read line 0 in the line FIFO");

  a_late_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    pre_late |-> (line_count == 2) && stream_idle && idle)
  else $error("af_tx_framer: kept pre-read lines missing while the fired order waits");

  a_late_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    late_keep |=> !head_valid || (head_order.tmpl == pre_tmpl_q))
  else $error("af_tx_framer: queue head after a kept pre-read is not the fired order");

  a_drop_line :
  assert property (@(posedge clk) disable iff (!rst_n) pre_phase_q == PRE_DROP |-> line_valid
                                                     && !line_head.pre && (line_head.index == 1))
  else $error("af_tx_framer: kept pre-read line 1 missing when dropped");

  a_line_room :
  assert property (@(posedge clk) disable iff (!rst_n) line_push |-> !line_full)
  else $error("af_tx_framer: line FIFO overflow");

  a_head_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    line_valid |-> (line_fifo_head.pre == line_head.pre)
                && (line_fifo_head.index == line_head.index))
  else $error("af_tx_framer: line FIFO head differs from its tracked flag or index");

  a_patch_desc :
  assert property (@(posedge clk) disable iff (!rst_n)
    patch_go && cur_order |-> patch_desc_q == patch_ctx.desc)
  else $error("af_tx_framer: tracked patch descriptor differs from the frame's");

  a_decide_line :
  assert property (@(posedge clk) disable iff (!rst_n) head_pre |-> line_valid)
  else $error("af_tx_framer: decide phase without the pre-read line");

  a_udp_sum_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    patch_go && cur_order && udp_csum_here |-> udp_sum_valid && !line_head.pre)
  else $error("af_tx_framer: UDP checksum reached before its sum was ready");

  a_csum_even :
  assert property (@(posedge clk) disable iff (!rst_n)
    fast_ok || head_go |-> !(start_ctx.desc.patch_ipid && start_ctx.desc.ip_off[0])
                        && !(start_ctx.desc.udp_off[0] && (start_ctx.desc.patch_price
                             || start_ctx.desc.patch_qty || start_ctx.desc.patch_instr
                             || start_ctx.desc.patch_seq)))
  else $error("af_tx_framer: checksum at an odd offset");

  a_ip_id_copy :
  assert property (@(posedge clk) disable iff (!rst_n) fast_ok || head_go |-> ip_id_q == ip_id)
  else $error("af_tx_framer: IP identification moved before a start");

  // A frame at the stream output is open from its first data block to its last block. Inside it
  // slot 0 always holds a block, and slot 1 does too once the frame's last block is in the stream.
  logic chk_open_q;
  logic chk_open_next;

  always_comb begin
    chk_open_next = chk_open_q;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (blk_take > TAKE_W'(slot)) begin
        if (blk[slot].last) begin
          chk_open_next = 1'b0;
        end else if (blk[slot].block[1:0] == SYNC_DATA) begin
          chk_open_next = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_open_q <= 1'b0;
    end else begin
      chk_open_q <= chk_open_next;
    end
  end

  a_frame_fed :
  assert property (@(posedge clk) disable iff (!rst_n) chk_open_q |-> blk[0].valid)
  else $error("af_tx_framer: block stream ran dry inside a frame");

  a_frame_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_open_q && (stream_lasts != '0) && !blk[0].last |-> blk[1].valid)
  else $error("af_tx_framer: frame end in the stream but slot 1 empty");

  // A full-rate frame writes two blocks in every cycle from its fast start to its tail, unless the
  // stream is full.
  logic chk_full_q;
  logic chk_full;

  assign chk_full = (pre_go && fast_full_rate) || chk_full_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_full_q <= 1'b0;
    end else begin
      chk_full_q <= chk_full && !tail_go;
    end
  end

  a_full_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_full |-> (patch_go && (line_blocks == 2'd2)) || tail_go || !room_two)
  else $error("af_tx_framer: full-rate frame wrote fewer than two blocks in a cycle");

  a_data_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    fast_start && fast_data_next |-> patch_go && (line_blocks == 2'd2))
  else $error("af_tx_framer: fast start without its first two data blocks in the stream next");

  a_order_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    fast_ok || head_go |-> (start_len >= LEN_W'(MIN_FRAME))
                        && (start_len <= LEN_W'(TMPL_BYTES)))
  else $error("af_tx_framer: order template length out of range");

endmodule
