// Alford-T2T shared configuration, constants and inter-unit structs
package af_pkg;

  // sizes
  localparam int unsigned LANES = 4;
  localparam int unsigned BLOCK_W = 66;
  localparam int unsigned PAYLOAD_W = 64;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned BEAT_BYTES = 16;
  localparam int unsigned FID_W = 4;
  localparam int unsigned NUM_FIDS = 1 << FID_W;
  localparam int unsigned TABLE_SETS = 1024;
  localparam int unsigned TABLE_WAYS = 4;
  localparam int unsigned SET_W = 10;
  localparam int unsigned WAY_W = 2;
  localparam int unsigned NUM_TMPL = 16;
  localparam int unsigned TMPL_W = 4;
  localparam int unsigned TMPL_BYTES = 256;
  localparam int unsigned TMPL_LINES = TMPL_BYTES / BEAT_BYTES;
  localparam int unsigned NUM_MSG_TMPL = 8;
  localparam int unsigned NUM_GROUPS = 64;
  localparam int unsigned NUM_CHANNELS = 64;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QIDX_W = 3;
  localparam int unsigned RX_COPY_BYTES = 4096;
  localparam int unsigned HOST_TX_BYTES = 4096;
  localparam int unsigned DESKEW_DEPTH = 48;
  localparam int unsigned LEN_W = 12;
  localparam int unsigned MAX_LEN_LIMIT = 2048;
  localparam int unsigned STAMP_W = 16;
  localparam int unsigned CNT_W = 32;

  // rx_valid absence that counts as loss of signal, in cycles
  localparam int unsigned RX_TIMEOUT_CYCLES = 64;

  // valid blocks ignored after a bit slip before headers are tested again
  localparam int unsigned SLIP_WAIT_BLOCKS = 4;

  typedef struct packed {
    int unsigned lanes;
    int unsigned table_sets;
    int unsigned table_ways;
    int unsigned templates;
    int unsigned template_bytes;
    int unsigned msg_templates;
    int unsigned groups;
    int unsigned queue_depth;
    int unsigned frame_id_bits;
    int unsigned rx_copy_bytes;
    int unsigned host_tx_bytes;
    int unsigned deskew_depth;
  } af_cfg_t;

  localparam af_cfg_t AF_CFG = '{
      lanes: LANES,
      table_sets: TABLE_SETS,
      table_ways: TABLE_WAYS,
      templates: NUM_TMPL,
      template_bytes: TMPL_BYTES,
      msg_templates: NUM_MSG_TMPL,
      groups: NUM_GROUPS,
      queue_depth: QUEUE_DEPTH,
      frame_id_bits: FID_W,
      rx_copy_bytes: RX_COPY_BYTES,
      host_tx_bytes: HOST_TX_BYTES,
      deskew_depth: DESKEW_DEPTH
  };

  typedef enum logic [1:0] {
    MODE_10G = 2'd0,
    MODE_25G = 2'd1,
    MODE_40G = 2'd2
  } af_mode_e;

  // 64b/66b constants, bit 0 first on the wire
  localparam logic [1:0] SYNC_DATA = 2'b10;
  localparam logic [1:0] SYNC_CTRL = 2'b01;

  localparam logic [7:0] BT_IDLE = 8'h1E;
  localparam logic [7:0] BT_O4 = 8'h2D;
  localparam logic [7:0] BT_S4 = 8'h33;
  localparam logic [7:0] BT_O0_S4 = 8'h66;
  localparam logic [7:0] BT_O0_O4 = 8'h55;
  localparam logic [7:0] BT_S0 = 8'h78;
  localparam logic [7:0] BT_O0 = 8'h4B;
  localparam logic [7:0] BT_T0 = 8'h87;
  localparam logic [7:0] BT_T1 = 8'h99;
  localparam logic [7:0] BT_T2 = 8'hAA;
  localparam logic [7:0] BT_T3 = 8'hB4;
  localparam logic [7:0] BT_T4 = 8'hCC;
  localparam logic [7:0] BT_T5 = 8'hD2;
  localparam logic [7:0] BT_T6 = 8'hE1;
  localparam logic [7:0] BT_T7 = 8'hFF;

  localparam logic [6:0] CC_IDLE = 7'h00;
  localparam logic [6:0] CC_ERROR = 7'h1E;

  localparam logic [65:0] BLOCK_IDLE = {{8{CC_IDLE}}, BT_IDLE, SYNC_CTRL};
  localparam logic [65:0] BLOCK_ERROR = {{8{CC_ERROR}}, BT_IDLE, SYNC_CTRL};
  localparam logic [65:0] BLOCK_START = {8'hD5, {6{8'h55}}, BT_S0, SYNC_CTRL};

  localparam logic [57:0] SCRAMBLER_SEED = '1;

  // verdict table states
  typedef enum logic [1:0] {
    VS_FREE = 2'd0,
    VS_PENDING = 2'd1,
    VS_PASS = 2'd2,
    VS_FAIL = 2'd3
  } af_vstate_e;

  // lane input register
  typedef struct packed {
    logic valid;
    logic [BLOCK_W-1:0] block;
    logic [STAMP_W-1:0] stamp;
  } af_lane_blk_t;

  // Decoded beat: two block slots, byte 0 first on the wire. close ends the frame that was open
  // before the beat with an error ahead of the frame that sof opens; eof and err then belong to
  // the new frame. Each slot carries the stamp of its own block, and an empty slot the other's.
  typedef struct packed {
    logic valid;
    logic [BEAT_BYTES-1:0][7:0] data;
    logic [BEAT_BYTES-1:0] keep;
    logic close;
    logic sof;
    logic [3:0] sof_idx;
    logic eof;
    logic err;
    logic [SLOTS-1:0][STAMP_W-1:0] stamp;
  } af_beat_t;

  // beat tagged by the parser with the frame ID of its frame and of the frame that close ends
  typedef struct packed {
    af_beat_t beat;
    logic [FID_W-1:0] fid;
    logic [FID_W-1:0] close_fid;
  } af_pbeat_t;

  // frame check causes
  typedef struct packed {
    logic pcs;
    logic fcs;
    logic ip_header;
    logic length;
    logic runt;
    logic giant;
    logic udp_length;
  } af_cause_t;

  // parser to verdict: allocation, early failure, end of parsing
  typedef struct packed {
    logic alloc;
    logic [FID_W-1:0] alloc_id;
    logic bad;
    logic [FID_W-1:0] bad_id;
    af_cause_t bad_cause;
    logic done;
    logic [FID_W-1:0] done_id;
    af_cause_t done_cause;
  } af_parse_evt_t;

  // FCS result, one per frame end
  typedef struct packed {
    logic valid;
    logic [FID_W-1:0] fid;
    logic ok;
  } af_fcs_res_t;

  // verdict broadcast, exactly one per allocated frame ID
  typedef struct packed {
    logic valid;
    logic [FID_W-1:0] fid;
    logic pass;
  } af_vbc_t;

  // live position of the frame being parsed
  typedef struct packed {
    logic open;
    logic [FID_W-1:0] fid;
    logic known;
    logic [LEN_W-1:0] remain;
  } af_rx_live_t;

  // parser to feed framer, one beat ahead of extraction; offsets count from the UDP payload
  typedef struct packed {
    logic valid;
    logic sof;
    logic [FID_W-1:0] fid;
    logic feed;
    logic [LEN_W-1:0] pay_len;
    logic [BEAT_BYTES-1:0][7:0] data;
    logic [BEAT_BYTES-1:0] keep;
    logic [LEN_W-1:0] offset;
    logic [BEAT_BYTES/8-1:0] msg_valid;
    logic [BEAT_BYTES/8-1:0][LEN_W-1:0] msg_start;
    logic [BEAT_BYTES/8-1:0][LEN_W-1:0] msg_len;
    logic [BEAT_BYTES/8-1:0][NUM_MSG_TMPL-1:0] msg_pick;
    logic msg_short;
    logic msg_trunc;
    logic [SLOTS-1:0][STAMP_W-1:0] stamp;
  } af_walk_t;

  // feed framer to trigger table, combinational in the extract stage
  typedef struct packed {
    logic valid;
    logic [FID_W-1:0] fid;
    logic [SET_W-1:0] set;
    logic [31:0] instr;
    logic signed [63:0] price;
    logic [31:0] qty;
    logic [STAMP_W-1:0] stamp;
  } af_lookup_t;

  // trigger table entry, 128 bits
  typedef struct packed {
    logic valid;
    logic [1:0] reserved;
    logic sense;
    logic [TMPL_W-1:0] tmpl;
    logic [23:0] qty;
    logic [31:0] instr;
    logic signed [63:0] threshold;
  } af_entry_t;

  typedef enum logic [2:0] {
    TT_NOP = 3'd0,
    TT_WRITE_ARM = 3'd1,
    TT_WRITE_KEEP = 3'd2,
    TT_WRITE_DISARM = 3'd3,
    TT_ARM = 3'd4,
    TT_DISARM = 3'd5,
    TT_READ = 3'd6
  } af_tt_op_e;

  // host table command and its completion
  typedef struct packed {
    logic valid;
    af_tt_op_e op;
    logic [SET_W-1:0] set;
    logic [WAY_W-1:0] way;
    af_entry_t entry;
  } af_tt_cmd_t;

  typedef struct packed {
    logic done;
    af_entry_t entry;
    logic arm;
  } af_tt_rsp_t;

  // order template descriptor
  typedef struct packed {
    logic enable;
    logic [8:0] length;
    logic [7:0] ip_off;
    logic [7:0] udp_off;
    logic patch_price;
    logic patch_qty;
    logic patch_instr;
    logic patch_ipid;
    logic patch_seq;
    logic [7:0] price_off;
    logic [7:0] qty_off;
    logic [7:0] instr_off;
    logic [7:0] seq_off;
  } af_tmpl_desc_t;

  // early template read, from the compare stage
  typedef struct packed {
    logic valid;
    logic [TMPL_W-1:0] tmpl;
  } af_tmpl_pre_t;

  // fired order, from the fire register
  typedef struct packed {
    logic valid;
    logic [FID_W-1:0] fid;
    logic [TMPL_W-1:0] tmpl;
    logic [31:0] instr;
    logic signed [63:0] price;
    logic [31:0] qty;
    logic [STAMP_W-1:0] stamp;
    logic start_ok;
  } af_fire_t;

  // order held in a queue entry
  typedef struct packed {
    logic [FID_W-1:0] fid;
    logic [TMPL_W-1:0] tmpl;
    logic [31:0] instr;
    logic signed [63:0] price;
    logic [31:0] qty;
    logic [STAMP_W-1:0] stamp;
    af_tmpl_desc_t desc;
  } af_order_t;

  // Framer to commit to output stage, one unscrambled block. The stream moves in two slots,
  // slot 0 first, and slot 1 is valid only with slot 0; the taker returns the number of blocks
  // it took (0 to 2) in the same cycle.
  typedef struct packed {
    logic valid;
    logic [BLOCK_W-1:0] block;
    logic order;
    logic [QIDX_W-1:0] qidx;
    logic start;
    logic [7:0] fcs_mask;
    logic commit;
    logic term;
    logic last;
    logic [STAMP_W-1:0] stamp;
  } af_txblk_t;

  localparam int unsigned TAKE_W = 2;

  // valid frame block with its order tags, all other flags clear
  function automatic af_txblk_t tx_frame_blk(input logic [BLOCK_W-1:0] block, input logic order,
                                             input logic [QIDX_W-1:0] qidx,
                                             input logic [STAMP_W-1:0] stamp);
    af_txblk_t value;
    value = '0;
    value.valid = 1'b1;
    value.block = block;
    value.order = order;
    value.qidx = qidx;
    value.stamp = stamp;
    return value;
  endfunction

  // host template RAM access
  typedef struct packed {
    logic valid;
    logic write;
    logic [TMPL_W-1:0] tmpl;
    logic [3:0] line;
    logic [127:0] data;
  } af_tram_cmd_t;

  typedef struct packed {
    logic done;
    logic [127:0] data;
  } af_tram_rsp_t;

  // message template registers
  // 40GBASE-R marker settings
  typedef struct packed {
    logic [15:0] interval;
    logic [LANES-1:0][23:0] marker;
    logic [2:0] bip_pos;
  } af_am_cfg_t;

  // configuration seen by the datapath
  typedef struct packed {
    logic enable;
    af_mode_e mode;
    logic host_tx_en;
    logic [LEN_W-1:0] margin;
    logic [LEN_W-1:0] max_frame;
    logic [LEN_W-1:0] host_tx_cap;
    af_am_cfg_t am;
    logic [NUM_GROUPS-1:0] group_en;
    logic [NUM_GROUPS-1:0][31:0] group_addr;
    logic [NUM_GROUPS-1:0][15:0] group_port;
    logic [NUM_MSG_TMPL-1:0] msg_en;
    logic [NUM_MSG_TMPL-1:0][7:0] msg_type;
    logic [NUM_MSG_TMPL-1:0][7:0] msg_instr_off;
    logic [NUM_MSG_TMPL-1:0][7:0] msg_price_off;
    logic [NUM_MSG_TMPL-1:0][7:0] msg_qty_off;
    af_tmpl_desc_t [NUM_TMPL-1:0] desc;
  } af_dp_cfg_t;

  // Counter events, one bit per counter in register order. A unit that can see two events of one
  // kind in a cycle reports the second on a second vector of this type.
  localparam int unsigned NUM_COUNTERS = 48;
  localparam int unsigned EVENT_COUNT_W = 3;

  typedef enum int unsigned {
    CNT_RX_FRAMES = 0,
    CNT_RX_PASS = 1,
    CNT_RX_FAIL = 2,
    CNT_SYNC_HDR = 3,
    CNT_BLOCK_TYPE = 4,
    CNT_SEQUENCE = 5,
    CNT_FRAME_PCS = 6,
    CNT_FCS = 7,
    CNT_IP_HEADER = 8,
    CNT_LENGTH = 9,
    CNT_RUNT = 10,
    CNT_GIANT = 11,
    CNT_UDP_LENGTH = 12,
    CNT_LOCK_LOSS0 = 13,
    CNT_LOCK_LOSS1 = 14,
    CNT_LOCK_LOSS2 = 15,
    CNT_LOCK_LOSS3 = 16,
    CNT_RX_TIMEOUT = 17,
    CNT_AM_LOCK_LOSS = 18,
    CNT_ALIGN_LOSS = 19,
    CNT_BIP0 = 20,
    CNT_BIP1 = 21,
    CNT_BIP2 = 22,
    CNT_BIP3 = 23,
    CNT_FEED_HEADER = 24,
    CNT_FEED_SHORT = 25,
    CNT_FEED_TRUNC = 26,
    CNT_FEED_OVERRUN = 27,
    CNT_SEQ_GAP = 28,
    CNT_SEQ_DUP = 29,
    CNT_MSG_MATCH = 30,
    CNT_TRIG_BAD = 31,
    CNT_FIRE = 32,
    CNT_KILL = 33,
    CNT_CANCEL = 34,
    CNT_QUEUE_FULL = 35,
    CNT_ORDER_GOOD = 36,
    CNT_HOST_TX = 37,
    CNT_HOST_OVER_CAP = 38,
    CNT_HOST_ABORT = 39,
    CNT_COPY_FRAMES = 40,
    CNT_COPY_DROP = 41,
    CNT_FEED_FRAMES = 42,
    CNT_LOOKUPS = 43
  } af_cnt_e;

  typedef logic [NUM_COUNTERS-1:0] af_events_t;

  // events per counter in one cycle, summed over the units
  typedef logic [NUM_COUNTERS-1:0][EVENT_COUNT_W-1:0] af_event_counts_t;

  // 40GBASE-R lane state seen by the deskew
  typedef struct packed {
    logic locked;
    logic [1:0] pcs_lane;
    logic marker;
  } af_am_state_t;

  // Marker byte carried at payload byte index (0 to 3) of a 40GBASE-R marker whose BIP sits at
  // bip_pos. The three marker bytes fill the other positions in order, and the value at bip_pos
  // itself is not used.
  function automatic logic [7:0] marker_byte(input logic [23:0] marker, input logic [1:0] index,
                                             input logic [1:0] bip_pos);
    logic [1:0] position;
    position = (index > bip_pos) ? index - 2'd1 : index;
    case (position)
      2'd0: return marker[7:0];
      2'd1: return marker[15:8];
      default: return marker[23:16];
    endcase
  endfunction

  // IEEE 802.3 CRC-32, reflected, one byte
  function automatic logic [31:0] crc32_byte(input logic [31:0] crc, input logic [7:0] data);
    logic [31:0] c;
    c = crc ^ {24'd0, data};
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      c = c[0] ? ((c >> 1) ^ 32'hEDB88320) : (c >> 1);
    end
    return c;
  endfunction

endpackage
