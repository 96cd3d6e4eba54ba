// AXI4-Lite register slave. It holds the datapath configuration, the flags and the counters, and
// reads back the status of the other units, while the descriptors and the command staging sit in
// af_regs_tmpl. One write and one read are taken at a time. An accepted write is registered and
// acts at the end of the next cycle, the one in which bvalid rises, and reads return the registers
// as they stood in the accepting cycle.
module af_regs
  import af_pkg::*;
  import af_regs_pkg::*;
#(
    parameter af_cfg_t CFG = AF_CFG,
    parameter type cfg_t = af_pkg::af_dp_cfg_t,
    parameter type events_t = af_pkg::af_event_counts_t,
    parameter type tt_cmd_t = af_pkg::af_tt_cmd_t,
    parameter type tt_rsp_t = af_pkg::af_tt_rsp_t,
    parameter type tram_cmd_t = af_pkg::af_tram_cmd_t,
    parameter type tram_rsp_t = af_pkg::af_tram_rsp_t
) (
    input logic clk,
    // The synchronized reset also gates the AXI ready outputs, so that nothing is accepted in
    // reset and a transfer presented in the first cycle after it completes.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // register slave
    input  logic [ADDR_W-1:0] s_axil_awaddr,
    input  logic              s_axil_awvalid,
    output logic              s_axil_awready,
    input  logic [DATA_W-1:0] s_axil_wdata,
    input  logic [STRB_W-1:0] s_axil_wstrb,
    input  logic              s_axil_wvalid,
    output logic              s_axil_wready,
    output logic [       1:0] s_axil_bresp,
    output logic              s_axil_bvalid,
    input  logic              s_axil_bready,
    input  logic [ADDR_W-1:0] s_axil_araddr,
    input  logic              s_axil_arvalid,
    output logic              s_axil_arready,
    output logic [DATA_W-1:0] s_axil_rdata,
    output logic [       1:0] s_axil_rresp,
    output logic              s_axil_rvalid,
    input  logic              s_axil_rready,

    // configuration and counters
    output cfg_t                  cfg,
    output logic                  cnt_clear,
    input  events_t               events,
    input  logic                  lat_valid,
    input  logic    [STAMP_W-1:0] lat_cycles,

    // order numbering
    output logic [        15:0]       ip_id,
    input  logic                      ip_id_inc,
    output logic [NUM_TMPL-1:0][31:0] tmpl_seq,
    input  logic [NUM_TMPL-1:0]       tmpl_seq_inc,

    // status
    input logic [    NUM_TMPL-1:0][ 3:0] tmpl_in_use,
    input logic [             3:0]       queue_count,
    input logic [       LANES-1:0]       lane_locked,
    input logic [       LANES-1:0]       am_locked,
    input logic                          aligned,
    input logic                          link_up,
    input logic                          host_tx_sync,
    input logic [NUM_CHANNELS-1:0][31:0] seq_expected,
    input logic [NUM_CHANNELS-1:0]       seq_valid,

    // table and template RAM commands
    output tt_cmd_t   tt_cmd,
    input  tt_rsp_t   tt_rsp,
    output tram_cmd_t tram_cmd,
    input  tram_rsp_t tram_rsp
);

  localparam int unsigned NUM_EVENT_COUNTERS = unsigned'(CNT_LOOKUPS) + 1;
  localparam int unsigned NUM_FLAGS = 6;
  localparam int unsigned MSG_W = $clog2(NUM_MSG_TMPL);
  localparam int unsigned GROUP_W = $clog2(NUM_GROUPS);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  localparam logic [DATA_W-1:0] ID_VALUE = 32'h4146_3254;
  localparam logic [DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;

  // reset values and limits
  localparam logic [LEN_W-1:0] MARGIN_10G_RESET = 12'd32;
  localparam logic [LEN_W-1:0] MARGIN_25G_RESET = 12'd64;
  localparam logic [LEN_W-1:0] MARGIN_40G_RESET = 12'd128;
  localparam logic [LEN_W-1:0] MAX_FRAME_RESET = 12'd1522;
  localparam logic [LEN_W-1:0] HOST_TX_CAP_RESET = 12'd1514;
  localparam logic [DATA_W-1:0] LENGTH_LIMIT = MAX_LEN_LIMIT;
  localparam logic [DATA_W-1:0] MAX_FRAME_FLOOR = 32'd64;
  localparam logic [15:0] AM_INTERVAL_RESET = 16'd16383;
  localparam logic [2:0] AM_BIP_POS_RESET = 3'd3;
  localparam logic [LANES-1:0][23:0] AM_MARKER_RESET = {
    24'h3D79A2, 24'h9B65C5, 24'hE6C4F0, 24'h477690
  };
  localparam logic [7:0] MSG_OFFSET_MIN = 8'd3;

  // flag bits
  localparam int unsigned FLAG_MODE_IGNORED = 0;
  localparam int unsigned FLAG_MSG_TMPL_REFUSED = 1;
  localparam int unsigned FLAG_TMPL_DESC_REFUSED = 2;
  localparam int unsigned FLAG_TMPL_RAM_REFUSED = 3;
  localparam int unsigned FLAG_TT_CMD_REFUSED = 4;
  localparam int unsigned FLAG_TR_CMD_REFUSED = 5;

  // message template offsets: every field at 3 or more, no two overlapping
  function automatic logic msg_offsets_ok(input logic [7:0] instr_off, input logic [7:0] price_off,
                                          input logic [7:0] qty_off);
    logic [8:0] instr_end;
    logic [8:0] price_end;
    logic [8:0] qty_end;
    logic apart_instr_price;
    logic apart_instr_qty;
    logic apart_price_qty;
    instr_end = {1'b0, instr_off} + 9'd4;
    price_end = {1'b0, price_off} + 9'd8;
    qty_end = {1'b0, qty_off} + 9'd4;
    apart_instr_price = (instr_end <= {1'b0, price_off}) || (price_end <= {1'b0, instr_off});
    apart_instr_qty = (instr_end <= {1'b0, qty_off}) || (qty_end <= {1'b0, instr_off});
    apart_price_qty = (price_end <= {1'b0, qty_off}) || (qty_end <= {1'b0, price_off});
    return (instr_off >= MSG_OFFSET_MIN) && (price_off >= MSG_OFFSET_MIN)
        && (qty_off >= MSG_OFFSET_MIN) && apart_instr_price && apart_instr_qty && apart_price_qty;
  endfunction

  // general registers
  logic ctrl_enable;
  af_mode_e ctrl_mode;
  logic ctrl_host_tx_en;
  logic [NUM_FLAGS-1:0] flags;
  logic [2:0][LEN_W-1:0] margin;
  logic [LEN_W-1:0] max_frame;
  logic [LEN_W-1:0] host_tx_cap;
  logic [15:0] am_interval;
  logic [2:0] am_bip_pos;
  logic [LANES-1:0][23:0] am_marker;

  // message templates and groups
  logic [NUM_MSG_TMPL-1:0] mt_enable;
  logic [NUM_MSG_TMPL-1:0][7:0] mt_type;
  logic [NUM_MSG_TMPL-1:0][7:0] mt_instr_off;
  logic [NUM_MSG_TMPL-1:0][7:0] mt_price_off;
  logic [NUM_MSG_TMPL-1:0][7:0] mt_qty_off;
  logic [NUM_GROUPS-1:0][31:0] group_addr;
  logic [NUM_GROUPS-1:0][15:0] group_port;
  logic [NUM_GROUPS-1:0] group_enable;

  // order template descriptors and commands
  af_tmpl_desc_t [NUM_TMPL-1:0] desc;
  logic [DATA_W-1:0] tmpl_word;
  logic desc_refused;
  logic ram_refused;
  logic tr_refused;
  logic tt_refused;
  logic tr_busy;
  logic tt_busy;
  logic cnt_clear_q;

  // counters and latency
  logic [NUM_EVENT_COUNTERS-1:0][CNT_W-1:0] counter;
  logic [CNT_W-1:0] lat_last;
  logic [CNT_W-1:0] lat_min;
  logic [CNT_W-1:0] lat_max;
  logic [CNT_W-1:0] lat_count;

  // write channel
  logic write_fire;
  reg_sel_t accept_sel;
  logic write_land;
  reg_sel_t write_sel;
  logic [INDEX_W-1:0] write_index;
  logic [DATA_W-1:0] wdata;
  logic [STRB_W-1:0] wstrb;
  logic bvalid_q;
  logic [1:0] bresp_q;

  logic unused_addr_bits;

  // read channel
  logic read_fire;
  reg_sel_t read_sel;
  logic [ADDR_W-1:2] read_addr;
  logic [1:0] read_slot;
  logic [MSG_W-1:0] read_msg;
  logic [GROUP_W-1:0] read_group;
  logic [INDEX_W-1:0] read_entry;
  logic [DATA_W-1:0] read_word;
  logic rvalid_q;
  logic [1:0] rresp_q;
  logic [DATA_W-1:0] rdata_q;
  logic [DATA_W+1:0] read_payload;

  // write checks
  logic [3:0] ctrl_merged;
  af_mode_e mode_written;
  logic mode_refused;
  logic [DATA_W-1:0] max_frame_merged;
  logic [DATA_W-1:0] host_tx_cap_merged;
  logic [23:0] mt_offsets_merged;
  logic mt_offsets_refused;
  logic mt_enable_written;
  logic mt_type_refused;

  // handshakes
  assign write_fire = s_axil_awvalid && s_axil_wvalid && !bvalid_q;
  // A read waits out the cycle in which a write lands, so that it cannot return the old value
  // once bvalid is up.
  assign read_fire = s_axil_arvalid && !rvalid_q && !write_land;
  assign s_axil_awready = write_fire && rst_n;
  assign s_axil_wready = write_fire && rst_n;
  assign s_axil_arready = read_fire && rst_n;
  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp = bresp_q;
  assign s_axil_rvalid = rvalid_q;
  assign s_axil_rresp = rresp_q;
  assign s_axil_rdata = rdata_q;
  assign read_payload = {rresp_q, rdata_q};

  assign unused_addr_bits = ^{s_axil_awaddr[1:0], s_axil_araddr[1:0], read_sel.index};
  assign accept_sel = decode(s_axil_awaddr[ADDR_W-1:2]);
  assign write_index = write_sel.index;
  assign read_addr = s_axil_araddr[ADDR_W-1:2];
  assign read_sel = decode(read_addr);

  // The read muxes take their indices straight from the address, so that they run alongside the
  // decode and only the final pick waits for it.
  assign read_slot = read_addr[3:2];
  assign read_msg = read_addr[3+:MSG_W];
  assign read_group = read_addr[3+:GROUP_W];
  assign read_entry = read_addr[2+:INDEX_W];

  // accepted write, applied in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_land <= 1'b0;
      write_sel  <= '0;
      wdata      <= '0;
      wstrb      <= '0;
    end else begin
      write_land <= write_fire;
      if (write_fire) begin
        write_sel <= accept_sel;
        wdata     <= s_axil_wdata;
        wstrb     <= s_axil_wstrb;
      end
    end
  end

  // mode and length checks
  assign ctrl_merged = wstrb[0] ? wdata[3:0] : {ctrl_host_tx_en, ctrl_mode, ctrl_enable};
  assign mode_written = af_mode_e'(ctrl_merged[2:1]);
  assign mode_refused = (ctrl_merged[2:1] == 2'd3) || (ctrl_enable && (mode_written != ctrl_mode));
  assign max_frame_merged = merge({20'd0, max_frame}, wdata, wstrb);
  assign host_tx_cap_merged = merge({20'd0, host_tx_cap}, wdata, wstrb);

  // message template checks
  assign mt_offsets_merged = 24'(merge(
      {
        8'd0,
        mt_qty_off[write_index[2:0]],
        mt_price_off[write_index[2:0]],
        mt_instr_off[write_index[2:0]]
      },
      wdata,
      wstrb
  ));
  assign mt_offsets_refused = !msg_offsets_ok(
      mt_offsets_merged[7:0], mt_offsets_merged[15:8], mt_offsets_merged[23:16]
  );
  assign mt_enable_written = wstrb[3] ? wdata[31] : mt_enable[write_index[2:0]];
  assign mt_type_refused = mt_enable_written && !msg_offsets_ok(
      mt_instr_off[write_index[2:0]], mt_price_off[write_index[2:0]], mt_qty_off[write_index[2:0]]
  );

  // write response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid_q <= 1'b0;
      bresp_q  <= RESP_OKAY;
    end else if (write_fire) begin
      bvalid_q <= 1'b1;
      bresp_q  <= (accept_sel.kind == REG_NONE) ? RESP_SLVERR : RESP_OKAY;
    end else if (s_axil_bready) begin
      bvalid_q <= 1'b0;
    end
  end

  // general registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_enable     <= 1'b0;
      ctrl_mode       <= MODE_10G;
      ctrl_host_tx_en <= 1'b0;
      margin          <= {MARGIN_40G_RESET, MARGIN_25G_RESET, MARGIN_10G_RESET};
      max_frame       <= MAX_FRAME_RESET;
      host_tx_cap     <= HOST_TX_CAP_RESET;
      am_interval     <= AM_INTERVAL_RESET;
      am_bip_pos      <= AM_BIP_POS_RESET;
      am_marker       <= AM_MARKER_RESET;
    end else if (write_land) begin
      case (write_sel.kind)
        REG_CTRL: begin
          ctrl_enable     <= ctrl_merged[0];
          ctrl_host_tx_en <= ctrl_merged[3];
          if (!mode_refused) begin
            ctrl_mode <= mode_written;
          end
        end
        REG_MARGIN: begin
          if (wstrb[0]) begin
            margin[write_index[1:0]][7:0] <= wdata[7:0];
          end
          if (wstrb[1]) begin
            margin[write_index[1:0]][LEN_W-1:8] <= wdata[LEN_W-1:8];
          end
        end
        REG_MAX_FRAME: begin
          if (max_frame_merged > LENGTH_LIMIT) begin
            max_frame <= LEN_W'(LENGTH_LIMIT);
          end else if (max_frame_merged < MAX_FRAME_FLOOR) begin
            max_frame <= LEN_W'(MAX_FRAME_FLOOR);
          end else begin
            max_frame <= LEN_W'(max_frame_merged);
          end
        end
        REG_HOST_TX_CAP: begin
          if (host_tx_cap_merged > LENGTH_LIMIT) begin
            host_tx_cap <= LEN_W'(LENGTH_LIMIT);
          end else begin
            host_tx_cap <= LEN_W'(host_tx_cap_merged);
          end
        end
        REG_AM_INTERVAL: begin
          if (!ctrl_enable) begin
            am_interval <= 16'(merge({16'd0, am_interval}, wdata, wstrb));
          end
        end
        REG_AM_BIP_POS: begin
          if (!ctrl_enable) begin
            am_bip_pos <= 3'(merge({29'd0, am_bip_pos}, wdata, wstrb));
          end
        end
        REG_AM_MARKER: begin
          if (!ctrl_enable) begin
            am_marker[write_index[1:0]] <=
                24'(merge({8'd0, am_marker[write_index[1:0]]}, wdata, wstrb));
          end
        end
        default: ;
      endcase
    end
  end

  // flags, set by refused writes and cleared by writing one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags <= '0;
    end else if (write_land) begin
      case (write_sel.kind)
        REG_FLAGS: begin
          if (wstrb[0]) begin
            flags <= flags & ~wdata[NUM_FLAGS-1:0];
          end
        end
        REG_CTRL: begin
          if (mode_refused) begin
            flags[FLAG_MODE_IGNORED] <= 1'b1;
          end
        end
        REG_AM_INTERVAL, REG_AM_BIP_POS, REG_AM_MARKER: begin
          if (ctrl_enable) begin
            flags[FLAG_MODE_IGNORED] <= 1'b1;
          end
        end
        REG_MT_TYPE: begin
          if (mt_type_refused) begin
            flags[FLAG_MSG_TMPL_REFUSED] <= 1'b1;
          end
        end
        REG_MT_OFFSETS: begin
          if (mt_offsets_refused) begin
            flags[FLAG_MSG_TMPL_REFUSED] <= 1'b1;
          end
        end
        default: ;
      endcase
      if (desc_refused) begin
        flags[FLAG_TMPL_DESC_REFUSED] <= 1'b1;
      end
      if (ram_refused) begin
        flags[FLAG_TMPL_RAM_REFUSED] <= 1'b1;
      end
      if (tr_refused) begin
        flags[FLAG_TR_CMD_REFUSED] <= 1'b1;
      end
      if (tt_refused) begin
        flags[FLAG_TT_CMD_REFUSED] <= 1'b1;
      end
    end
  end

  // message templates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mt_enable    <= '0;
      mt_type      <= '0;
      mt_instr_off <= '0;
      mt_price_off <= '0;
      mt_qty_off   <= '0;
    end else if (write_land) begin
      if ((write_sel.kind == REG_MT_TYPE) && !mt_type_refused) begin
        mt_enable[write_index[2:0]] <= mt_enable_written;
        if (wstrb[0]) begin
          mt_type[write_index[2:0]] <= wdata[7:0];
        end
      end
      if ((write_sel.kind == REG_MT_OFFSETS) && !mt_offsets_refused) begin
        mt_instr_off[write_index[2:0]] <= mt_offsets_merged[7:0];
        mt_price_off[write_index[2:0]] <= mt_offsets_merged[15:8];
        mt_qty_off[write_index[2:0]]   <= mt_offsets_merged[23:16];
      end
    end
  end

  // multicast groups
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_addr   <= '0;
      group_port   <= '0;
      group_enable <= '0;
    end else if (write_land) begin
      if (write_sel.kind == REG_GROUP_ADDR) begin
        group_addr[write_index] <= merge(group_addr[write_index], wdata, wstrb);
      end
      if (write_sel.kind == REG_GROUP_PORT) begin
        group_port[write_index] <= 16'(merge({16'd0, group_port[write_index]}, wdata, wstrb));
        if (wstrb[3]) begin
          group_enable[write_index] <= wdata[31];
        end
      end
    end
  end

  // order templates and command staging
  af_regs_tmpl #(
      .tt_cmd_t  (tt_cmd_t),
      .tt_rsp_t  (tt_rsp_t),
      .tram_cmd_t(tram_cmd_t),
      .tram_rsp_t(tram_rsp_t)
  ) u_tmpl (
      .clk         (clk),
      .rst_n       (rst_n),
      .write       (write_land),
      .write_sel   (write_sel),
      .wdata       (wdata),
      .wstrb       (wstrb),
      .read_kind   (read_sel.kind),
      .read_tmpl   (read_addr[5+:TMPL_W]),
      .read_slot   (read_slot),
      .read_word   (tmpl_word),
      .desc_refused(desc_refused),
      .ram_refused (ram_refused),
      .tr_refused  (tr_refused),
      .tt_refused  (tt_refused),
      .tr_busy     (tr_busy),
      .tt_busy     (tt_busy),
      .desc        (desc),
      .tmpl_in_use (tmpl_in_use),
      .tmpl_seq    (tmpl_seq),
      .tmpl_seq_inc(tmpl_seq_inc),
      .tt_cmd      (tt_cmd),
      .tt_rsp      (tt_rsp),
      .tram_cmd    (tram_cmd),
      .tram_rsp    (tram_rsp)
  );

  // IP identification
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ip_id <= '0;
    end else if (ip_id_inc) begin
      ip_id <= ip_id + 1'b1;
    end
  end

  // Counter clear, decoded at the accept so that the pulse comes in the landing cycle, to the
  // counters and the feed framer alike.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_clear_q <= 1'b0;
    end else begin
      cnt_clear_q <= write_fire && (accept_sel.kind == REG_CMD) && s_axil_wdata[0];
    end
  end

  assign cnt_clear = cnt_clear_q;

  af_counters #(
      .NUM     (NUM_EVENT_COUNTERS),
      .events_t(events_t)
  ) u_counters (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (cnt_clear_q),
      .events    (events),
      .lat_valid (lat_valid),
      .lat_cycles(lat_cycles),
      .count     (counter),
      .lat_last  (lat_last),
      .lat_min   (lat_min),
      .lat_max   (lat_max),
      .lat_count (lat_count)
  );

  // read mux
  always_comb begin
    read_word = '0;
    case (read_sel.kind)
      REG_ID:           read_word = ID_VALUE;
      REG_VERSION:      read_word = VERSION_VALUE;
      REG_CTRL:         read_word = {28'd0, ctrl_host_tx_en, ctrl_mode, ctrl_enable};
      REG_STATUS: begin
        read_word[LANES-1:0] = lane_locked;
        read_word[7:4]       = am_locked;
        read_word[8]         = aligned;
        read_word[9]         = link_up;
        read_word[16]        = tt_busy;
        read_word[17]        = tr_busy;
        read_word[18]        = host_tx_sync;
        read_word[23:20]     = queue_count;
      end
      REG_FLAGS:        read_word = DATA_W'(flags);
      REG_MARGIN: begin
        case (read_slot)
          2'd2: read_word = DATA_W'(margin[0]);
          2'd3: read_word = DATA_W'(margin[1]);
          default: read_word = DATA_W'(margin[2]);
        endcase
      end
      REG_MAX_FRAME:    read_word = DATA_W'(max_frame);
      REG_HOST_TX_CAP:  read_word = DATA_W'(host_tx_cap);
      REG_IP_ID:        read_word = DATA_W'(ip_id);
      REG_AM_INTERVAL:  read_word = DATA_W'(am_interval);
      REG_AM_BIP_POS:   read_word = DATA_W'(am_bip_pos);
      REG_AM_MARKER:    read_word = DATA_W'(am_marker[read_slot]);
      REG_MT_TYPE:      read_word = {mt_enable[read_msg], 23'd0, mt_type[read_msg]};
      REG_MT_OFFSETS: begin
        read_word = {8'd0, mt_qty_off[read_msg], mt_price_off[read_msg], mt_instr_off[read_msg]};
      end
      REG_GROUP_ADDR:   read_word = group_addr[read_group];
      REG_GROUP_PORT: begin
        read_word = {group_enable[read_group], 15'd0, group_port[read_group]};
      end
      REG_COUNTER: begin
        if (read_entry < INDEX_W'(NUM_EVENT_COUNTERS)) begin
          read_word = counter[read_entry];
        end
      end
      REG_LAT: begin
        case (read_slot)
          2'd0: read_word = lat_last;
          2'd1: read_word = lat_min;
          2'd2: read_word = lat_max;
          default: read_word = lat_count;
        endcase
      end
      REG_SEQ_EXPECTED: read_word = seq_expected[read_entry];
      REG_SEQ_VALID:    read_word = read_addr[2] ? seq_valid[63:32] : seq_valid[31:0];
      default:          read_word = tmpl_word;
    endcase
  end

  // read response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid_q <= 1'b0;
      rresp_q  <= RESP_OKAY;
      rdata_q  <= '0;
    end else if (read_fire) begin
      rvalid_q <= 1'b1;
      rresp_q  <= (read_sel.kind == REG_NONE) ? RESP_SLVERR : RESP_OKAY;
      rdata_q  <= read_word;
    end else if (s_axil_rready) begin
      rvalid_q <= 1'b0;
    end
  end

  // configuration seen by the datapath
  always_comb begin
    cfg            = '0;
    cfg.enable     = ctrl_enable;
    cfg.mode       = ctrl_mode;
    cfg.host_tx_en = ctrl_host_tx_en;
    case (ctrl_mode)
      MODE_10G: cfg.margin = margin[0];
      MODE_25G: cfg.margin = margin[1];
      MODE_40G: cfg.margin = margin[2];
      default:  cfg.margin = margin[2];
    endcase
    cfg.max_frame     = max_frame;
    cfg.host_tx_cap   = host_tx_cap;
    cfg.am.interval   = am_interval;
    cfg.am.marker     = am_marker;
    cfg.am.bip_pos    = am_bip_pos;
    cfg.group_en      = group_enable;
    cfg.group_addr    = group_addr;
    cfg.group_port    = group_port;
    cfg.msg_en        = mt_enable;
    cfg.msg_type      = mt_type;
    cfg.msg_instr_off = mt_instr_off;
    cfg.msg_price_off = mt_price_off;
    cfg.msg_qty_off   = mt_qty_off;
    cfg.desc          = desc;
  end

  if ((CFG.templates != NUM_TMPL) || (CFG.msg_templates != NUM_MSG_TMPL)
      || (CFG.groups != NUM_GROUPS)) begin : g_bad_cfg
    $error("af_regs: register map is built for the package sizes");
  end

  // AXI4-Lite rules
  a_aw_w_together :
  assert property (@(posedge clk) s_axil_awready == s_axil_wready)
  else $error("af_regs: awready and wready apart");

  // verilog_format: off
  property held_until_ready(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(payload);
  endproperty
  // verilog_format: on

  a_aw_held :
  assert property (held_until_ready(s_axil_awvalid, s_axil_awready, s_axil_awaddr))
  else $error("af_regs: write address dropped or changed before awready");

  a_w_held :
  assert property (held_until_ready(s_axil_wvalid, s_axil_wready, {s_axil_wdata, s_axil_wstrb}))
  else $error("af_regs: write data dropped or changed before wready");

  a_ar_held :
  assert property (held_until_ready(s_axil_arvalid, s_axil_arready, s_axil_araddr))
  else $error("af_regs: read address dropped or changed before arready");

  a_bvalid_held :
  assert property (held_until_ready(s_axil_bvalid, s_axil_bready, s_axil_bresp))
  else $error("af_regs: write response dropped or changed before bready");

  a_rvalid_held :
  assert property (held_until_ready(s_axil_rvalid, s_axil_rready, read_payload))
  else $error("af_regs: read data dropped or changed before rready");

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> !s_axil_awready)
  else $error("af_regs: write accepted with a response waiting");

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !s_axil_arready)
  else $error("af_regs: read accepted with data waiting");

  a_write_response :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_awready |=> s_axil_bvalid)
  else $error("af_regs: no write response after an accept");

  a_read_response :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_arready |=> s_axil_rvalid)
  else $error("af_regs: no read data after an accept");

  a_write_lands :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_awready |=> write_land)
  else $error("af_regs: accepted write not applied in the next cycle");

  a_land_with_response :
  assert property (@(posedge clk) disable iff (!rst_n) write_land |-> s_axil_bvalid)
  else $error("af_regs: write applied without its response");

  a_no_read_at_land :
  assert property (@(posedge clk) disable iff (!rst_n) write_land |-> !s_axil_arready)
  else $error("af_regs: read accepted while a write lands");

  a_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_clear |=> !cnt_clear)
  else $error("af_regs: counter clear longer than one cycle");

  // held values stay legal
  a_mode_legal :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_mode != af_mode_e'(2'd3))
  else $error("af_regs: mode 3 stored");

  a_max_frame_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (max_frame >= LEN_W'(MAX_FRAME_FLOOR)) && (max_frame <= LEN_W'(LENGTH_LIMIT))
      && (host_tx_cap <= LEN_W'(LENGTH_LIMIT)))
  else $error("af_regs: length register out of range");

endmodule
