// Shared testbench types, helpers and scoreboard
`timescale 1ns / 1ps
package af_tb_pkg;

  // testbench helpers in af_tb_dpi.c
  import "DPI-C" function int unsigned tb_reg_addr(
    input int unsigned which,
    input int unsigned index
  );
  import "DPI-C" function int unsigned tb_reg_const(input int unsigned which);
  import "DPI-C" function int unsigned tb_tt_set(input int unsigned id);
  import "DPI-C" function int unsigned tb_crc32_byte(
    input int unsigned crc,
    input int unsigned value
  );
  import "DPI-C" function int tb_pcap_open(input string path);
  import "DPI-C" function void tb_pcap_byte(input int unsigned value);
  import "DPI-C" function void tb_pcap_end(input longint unsigned cycle);
  import "DPI-C" function void tb_pcap_close();

`ifndef AF_TB_NO_MODEL
  import "DPI-C" function void afm_reset();
  import "DPI-C" function void afm_set_verbose(input int level);
  import "DPI-C" function void afm_cycle(input longint unsigned cycle);
  import "DPI-C" function void afm_reg_write(
    input int unsigned addr,
    input int unsigned data,
    input int unsigned strb
  );
  import "DPI-C" function int afm_reg_read_check(
    input int unsigned addr,
    input int unsigned data,
    input int unsigned resp
  );
  import "DPI-C" function void afm_rx_block(
    input int unsigned lane,
    input longint unsigned payload,
    input int unsigned sync,
    input longint unsigned cycle
  );
  import "DPI-C" function void afm_rx_gap(
    input int unsigned lane,
    input int unsigned cycles
  );
  import "DPI-C" function void afm_host_tx_byte(input int unsigned value);
  import "DPI-C" function int afm_host_tx_end(input int unsigned abort_flag);
  import "DPI-C" function void afm_tx_byte(input int unsigned value);
  import "DPI-C" function int afm_tx_end(
    input int unsigned how,
    input longint unsigned start_cycle
  );
  import "DPI-C" function longint unsigned afm_last_trigger_cycle();
  import "DPI-C" function int afm_last_tx_kind();
  import "DPI-C" function void afm_copy_byte(input int unsigned value);
  import "DPI-C" function int afm_copy_end(input int unsigned failed);
  import "DPI-C" function void afm_copy_backpressure(input int unsigned applied);
  import "DPI-C" function int unsigned afm_counter(input int unsigned index);
  import "DPI-C" function int afm_counter_check(
    input int unsigned index,
    input int unsigned value
  );
  import "DPI-C" function int unsigned afm_orders_expected();
  import "DPI-C" function int unsigned afm_orders_seen();
  import "DPI-C" function int afm_final();
  import "DPI-C" function int unsigned afm_status();
  import "DPI-C" function int unsigned afm_beat_count(input int unsigned kind);
  import "DPI-C" function int afm_reg_write_check(
    input int unsigned addr,
    input int unsigned resp
  );
  import "DPI-C" function int unsigned afm_check_count(input int unsigned kind);
  import "DPI-C" function string afm_check_name(input int unsigned kind);
  import "DPI-C" function void afm_rx_slip(input int unsigned lane);
  import "DPI-C" function void afm_slip_reports(input int unsigned on);
`endif

  // register selectors, in the order of the list in af_tb_dpi.c
  localparam int unsigned R_ID = 0;
  localparam int unsigned R_VERSION = 1;
  localparam int unsigned R_CTRL = 2;
  localparam int unsigned R_CMD = 3;
  localparam int unsigned R_STATUS = 4;
  localparam int unsigned R_FLAGS = 5;
  localparam int unsigned R_MARGIN_10G = 6;
  localparam int unsigned R_MARGIN_25G = 7;
  localparam int unsigned R_MARGIN_40G = 8;
  localparam int unsigned R_MAX_FRAME = 9;
  localparam int unsigned R_HOST_TX_CAP = 10;
  localparam int unsigned R_IP_ID = 11;
  localparam int unsigned R_MT_TYPE = 12;
  localparam int unsigned R_MT_OFFSETS = 13;
  localparam int unsigned R_GROUP_ADDR = 14;
  localparam int unsigned R_GROUP_PORT = 15;
  localparam int unsigned R_TD_CTRL = 16;
  localparam int unsigned R_TD_HDR = 17;
  localparam int unsigned R_TD_PATCH = 18;
  localparam int unsigned R_TD_OFFSETS = 19;
  localparam int unsigned R_TD_SEQ = 20;
  localparam int unsigned R_TD_STATUS = 21;
  localparam int unsigned R_TR_DATA = 22;
  localparam int unsigned R_TR_CMD = 23;
  localparam int unsigned R_TT_DATA = 24;
  localparam int unsigned R_TT_CMD = 25;
  localparam int unsigned R_TT_RDATA = 26;
  localparam int unsigned R_TT_RARM = 27;
  localparam int unsigned R_COUNTER = 28;
  localparam int unsigned R_LAT_LAST = 29;
  localparam int unsigned R_LAT_MIN = 30;
  localparam int unsigned R_LAT_MAX = 31;
  localparam int unsigned R_LAT_COUNT = 32;
  localparam int unsigned R_SEQ_EXPECTED = 33;
  localparam int unsigned R_SEQ_VALID = 34;
  localparam int unsigned R_AM_MARKER = 35;
  localparam int unsigned R_AM_INTERVAL = 36;
  localparam int unsigned R_AM_BIP_POS = 37;

  function automatic int unsigned addr(int unsigned which, int unsigned index = 0);
    return tb_reg_addr(which, index);
  endfunction

  // field positions used by the tests
  localparam int unsigned CTRL_ENABLE = 32'h1;
  localparam int unsigned CTRL_HOST_TX_EN = 32'h8;
  localparam int unsigned STATUS_TT_BUSY = 32'h1_0000;
  localparam int unsigned STATUS_TR_BUSY = 32'h2_0000;
  localparam int unsigned STATUS_HOST_TX_SYNC = 32'h4_0000;
  localparam int unsigned OP_WRITE_ARM = 1;
  localparam int unsigned OP_WRITE_KEEP = 2;
  localparam int unsigned OP_WRITE_DISARM = 3;
  localparam int unsigned OP_ARM = 4;
  localparam int unsigned OP_DISARM = 5;
  localparam int unsigned OP_READ = 6;

  // XGMII-style characters of the lane models
  localparam byte unsigned CH_START = 8'hFB;
  localparam byte unsigned CH_TERM = 8'hFD;
  localparam byte unsigned CH_IDLE = 8'h07;
  localparam byte unsigned CH_ERROR = 8'hFE;

  localparam bit [1:0] SYNC_DATA = 2'b10;
  localparam bit [1:0] SYNC_CTRL = 2'b01;

  // 40GBASE-R marker settings, as the tests program them
  int unsigned am_interval = 16383;
  int unsigned am_bip_pos = 3;
  bit [23:0] am_marker[4] = '{24'h477690, 24'hE6C4F0, 24'h9B65C5, 24'h3D79A2};

  // BIP3 by the bit table of IEEE 802.3 Clause 82: block bit 2 + 8k + i feeds bit i, and the two
  // sync header bits feed bits 3 and 4
  function automatic bit [7:0] bip3_of(bit [65:0] block);
    bit [7:0] parity = '0;
    for (int b = 0; b < 66; b++) begin
      int position = (b == 0) ? 3 : (b == 1) ? 4 : (b - 2) % 8;
      parity[position] ^= block[b];
    end
    return parity;
  endfunction

  function automatic bit [65:0] marker_block(int lane, bit [7:0] bip3);
    bit [63:0] payload;
    bit [23:0] bytes = am_marker[lane];
    int position = am_bip_pos & 3;
    int k = 0;
    for (int i = 0; i < 4; i++) begin
      if (i == position) begin
        payload[8*i+:8] = bip3;
        payload[8*(i+4)+:8] = ~bip3;
      end else begin
        payload[8*i+:8] = bytes[8*k+:8];
        payload[8*(i+4)+:8] = ~bytes[8*k+:8];
        k++;
      end
    end
    return {payload, SYNC_CTRL};
  endfunction

  // a match ignores the two BIP bytes
  function automatic bit marker_matches(bit [65:0] block, int lane);
    bit [65:0] expected = marker_block(lane, 8'h00);
    int position = am_bip_pos & 3;
    expected[2+8*position+:8] = block[2+8*position+:8];
    expected[2+8*(position+4)+:8] = block[2+8*(position+4)+:8];
    return block == expected;
  endfunction

  function automatic int marker_lane(bit [65:0] block);
    for (int l = 0; l < 4; l++) if (marker_matches(block, l)) return l;
    return -1;
  endfunction

  function automatic bit [7:0] marker_bip3(bit [65:0] block);
    return block[2+8*(am_bip_pos&3)+:8];
  endfunction

  function automatic bit [7:0] marker_bip7(bit [65:0] block);
    return block[2+8*((am_bip_pos&3)+4)+:8];
  endfunction

  // order templates of the tests
  localparam int ORDER_PRICE_OFF = 43;
  localparam int ORDER_QTY_OFF = 51;
  localparam int ORDER_INSTR_OFF = 55;
  localparam int ORDER_SEQ_OFF = 59;
  localparam int ORDER_IP_OFF = 14;
  localparam int ORDER_UDP_OFF = 34;

  // feed message template 0
  localparam byte unsigned MSG_TYPE_TRADE = 8'h41;
  localparam int MSG_INSTR_OFF = 4;
  localparam int MSG_PRICE_OFF = 8;
  localparam int MSG_QTY_OFF = 16;
  localparam int MSG_TRIGGER_LEN = 20;

  localparam int unsigned FEED_GROUP = 32'hEF010203;
  localparam int unsigned FEED_PORT = 30001;

  // run state shared by the testbench modules
  int unsigned error_count;
  longint unsigned now_cycle;

  function automatic void fail(string message);
    error_count++;
    $error("cycle %0d: %s", now_cycle, message);
  endfunction

  // The testbench's own comparisons, counted where they are made, with their names in the
  // summary line
  typedef enum int {
    CMP_ORDERS_TRACED,
    CMP_ORDER_FIELDS,
    CMP_ORDER_SEQUENCE,
    CMP_IP_ID,
    CMP_VERDICT_GOOD,
    CMP_VERDICT_KILLED,
    CMP_HOST_OVERTAKE,
    CMP_FCS_ZLIB,
    CMP_TRIGGER_CYCLES,
    CMP_ORDER_COUNTERS,
    CMP_LATENCY_TARGET,
    CMP_LATENCY_PORTS,
    CMP_REG_EXPECT,
    CMP_WRITE_RESP_EXPECT,
    CMP_TX_BLOCKS,
    CMP_TX_MARKERS,
    CMP_TX_UNUSED_LANES,
    CMP_TX_HANDSHAKE,
    CMP_COPY_BEATS,
    CMP_RESET_CYCLES,
    CMP_PCAP_FRAMES,
    CMP_FIRE_OUTCOMES,
    CMP_KINDS
  } comparison_e;

  localparam string COMPARISON_NAMES[CMP_KINDS] = '{
      "orders_traced",
      "order_fields",
      "order_sequence",
      "ip_id",
      "verdict_good",
      "verdict_killed",
      "host_overtake",
      "fcs_zlib",
      "trigger_cycles",
      "order_counters",
      "latency_target",
      "latency_ports",
      "reg_expect",
      "write_resp_expect",
      "tx_blocks",
      "tx_markers",
      "tx_unused_lanes",
      "tx_handshake",
      "copy_beats",
      "reset_cycles",
      "pcap_frames",
      "fire_outcomes"
  };
  int unsigned compared[CMP_KINDS];

  function automatic void compared_one(comparison_e kind, int unsigned count = 1);
    compared[kind] += count;
  endfunction

  // control block types
  function automatic byte unsigned term_type(int k);
    byte unsigned types[8] = '{8'h87, 8'h99, 8'hAA, 8'hB4, 8'hCC, 8'hD2, 8'hE1, 8'hFF};
    return types[k];
  endfunction

  function automatic int term_bytes(byte unsigned block_type);
    for (int k = 0; k < 8; k++) begin
      if (term_type(k) == block_type) return k;
    end
    return -1;
  endfunction

  function automatic bit [6:0] ctrl_code(byte unsigned ch);
    return (ch == CH_ERROR) ? 7'h1E : 7'h00;
  endfunction

  // Eight characters to one unscrambled block. Returns 0 when they cannot be encoded.
  function automatic bit pack_block(input byte unsigned value[8], input bit is_ctrl[8],
                                    output bit [1:0] sync, output bit [63:0] payload);
    int ctrl_count = 0;
    int term_at = -1;
    payload = '0;
    sync = SYNC_CTRL;
    for (int i = 0; i < 8; i++) begin
      if (is_ctrl[i]) ctrl_count++;
      if (is_ctrl[i] && value[i] == CH_TERM && term_at < 0) term_at = i;
    end

    if (ctrl_count == 0) begin
      sync = SYNC_DATA;
      for (int i = 0; i < 8; i++) payload[8*i+:8] = value[i];
      return 1;
    end

    if (is_ctrl[0] && value[0] == CH_START && ctrl_count == 1) begin
      payload[7:0] = 8'h78;
      for (int i = 1; i < 8; i++) payload[8*i+:8] = value[i];
      return 1;
    end

    if (is_ctrl[4] && value[4] == CH_START && ctrl_count == 5) begin
      payload[7:0] = 8'h33;
      for (int i = 0; i < 4; i++) begin
        if (!is_ctrl[i] || value[i] == CH_START || value[i] == CH_TERM) return 0;
        payload[8+7*i+:7] = ctrl_code(value[i]);
      end
      for (int i = 5; i < 8; i++) payload[8*i+:8] = value[i];
      return 1;
    end

    if (term_at >= 0) begin
      for (int i = 0; i < term_at; i++) begin
        if (is_ctrl[i]) return 0;
        payload[8+8*i+:8] = value[i];
      end
      for (int i = term_at + 1; i < 8; i++) begin
        if (!is_ctrl[i] || value[i] == CH_START || value[i] == CH_TERM) return 0;
        payload[8+8*term_at+(7-term_at)+7*(i-term_at-1)+:7] = ctrl_code(value[i]);
      end
      payload[7:0] = term_type(term_at);
      return 1;
    end

    if (ctrl_count == 8) begin
      payload[7:0] = 8'h1E;
      for (int i = 0; i < 8; i++) begin
        if (value[i] == CH_START || value[i] == CH_TERM) return 0;
        payload[8+7*i+:7] = ctrl_code(value[i]);
      end
      return 1;
    end
    return 0;
  endfunction

  function automatic bit [65:0] idle_block();
    return {64'h0000_0000_0000_001E, SYNC_CTRL};
  endfunction

  function automatic bit [65:0] error_block();
    bit [63:0] payload = 64'h1E;
    for (int i = 0; i < 8; i++) payload[8+7*i+:7] = 7'h1E;
    return {payload, SYNC_CTRL};
  endfunction

  // sequence ordered set (local fault), type 0x4B
  function automatic bit [65:0] local_fault_block();
    bit [63:0] payload = '0;
    payload[7:0]  = 8'h4B;
    payload[31:8] = 24'h01_0000;
    return {payload, SYNC_CTRL};
  endfunction

  // byte helpers
  function automatic void put_be16(ref byte unsigned frame[$], input int offset,
                                   input int unsigned value);
    frame[offset]   = value[15:8];
    frame[offset+1] = value[7:0];
  endfunction

  function automatic void put_le(ref byte unsigned frame[$], input int offset,
                                 input longint unsigned value, input int count);
    for (int i = 0; i < count; i++) frame[offset+i] = byte'(value >> (8 * i));
  endfunction

  function automatic longint unsigned get_le(const ref byte unsigned frame[$], input int offset,
                                             input int count);
    longint unsigned value = 0;
    for (int i = count - 1; i >= 0; i--) value = (value << 8) | frame[offset+i];
    return value;
  endfunction

  function automatic int unsigned ones_sum(const ref byte unsigned frame[$], input int offset,
                                           input int count, input int unsigned start = 0);
    int unsigned sum = start;
    for (int i = 0; i < count; i += 2) begin
      sum += {frame[offset+i], (i + 1 < count) ? frame[offset+i+1] : 8'h00};
    end
    while (sum > 32'hFFFF) sum = (sum & 32'hFFFF) + (sum >> 16);
    return sum;
  endfunction

  function automatic int unsigned crc32(const ref byte unsigned frame[$], input int count);
    int unsigned crc = 0;
    for (int i = 0; i < count; i++) crc = tb_crc32_byte(crc, frame[i]);
    return crc;
  endfunction

  function automatic void append_fcs(ref byte unsigned frame[$]);
    int unsigned crc = crc32(frame, frame.size());
    for (int i = 0; i < 4; i++) frame.push_back(crc[8*i+:8]);
  endfunction

  function automatic bit fcs_good(const ref byte unsigned frame[$]);
    int unsigned crc;
    if (frame.size() < 5) return 0;
    crc = crc32(frame, frame.size() - 4);
    return get_le(frame, frame.size() - 4, 4) == longint'(crc);
  endfunction

  // One feed message. The trigger ID goes into the price, so every order can be traced back.
  typedef struct {
    int length;
    byte unsigned msg_type;
    int unsigned instr;
    longint price;
    int unsigned qty;
    int instr_off;
    int price_off;
    int qty_off;
    bit trigger;
  } feed_msg_t;

  class feed_frame;
    int vlan_tags;
    int ip_option_words;
    int unsigned group_addr = FEED_GROUP;
    int unsigned group_port = FEED_PORT;
    byte unsigned channel;
    int unsigned seq_number;
    feed_msg_t messages[$];
    int pad_to = 60;

    // faults and other kinds of frame
    bit more_fragments;
    byte unsigned protocol = 17;
    byte unsigned version_ihl = 0;
    bit bad_ip_checksum;
    int ip_length_delta;
    int udp_length_delta;
    int cut_last_message;
    int extra_tail;
    bit bad_fcs;
    int count_override = -1;

    // results of build()
    byte unsigned bytes[$];
    int message_start[$];
    int fields_end[$];
    int payload_start;

    function void add_trigger(int unsigned instr, longint price, int unsigned qty,
                              int length = MSG_TRIGGER_LEN);
      feed_msg_t message;
      message.length = length;
      message.msg_type = MSG_TYPE_TRADE;
      message.instr = instr;
      message.price = price;
      message.qty = qty;
      message.instr_off = MSG_INSTR_OFF;
      message.price_off = MSG_PRICE_OFF;
      message.qty_off = MSG_QTY_OFF;
      message.trigger = 1;
      messages.push_back(message);
    endfunction

    // a trigger laid out by another message template
    function void add_trigger_at(byte unsigned msg_type, int instr_off, int price_off, int qty_off,
                                 int unsigned instr, int unsigned qty, int length);
      add_trigger(instr, 0, qty, length);
      messages[messages.size()-1].msg_type  = msg_type;
      messages[messages.size()-1].instr_off = instr_off;
      messages[messages.size()-1].price_off = price_off;
      messages[messages.size()-1].qty_off   = qty_off;
    endfunction

    function void add_filler(int length, byte unsigned msg_type = 8'h5A);
      feed_msg_t message;
      message.length = length;
      message.msg_type = msg_type;
      message.instr = $urandom;
      message.price = {$urandom, $urandom};
      message.qty = $urandom;
      message.trigger = 0;
      messages.push_back(message);
    endfunction

    static function int field_end(feed_msg_t message);
      int last = message.instr_off + 4;
      if (message.price_off + 8 > last) last = message.price_off + 8;
      if (message.qty_off + 4 > last) last = message.qty_off + 4;
      return last;
    endfunction

    function int payload_length();
      int length = 8;
      foreach (messages[i]) length += messages[i].length;
      return length - cut_last_message;
    endfunction

    function void build();
      int offset;
      int ip_start;
      int udp_start;
      int header_words;
      int ip_total;
      int unsigned sum;

      bytes.delete();
      message_start.delete();
      fields_end.delete();

      bytes.push_back(8'h01);
      bytes.push_back(8'h00);
      bytes.push_back(8'h5E);
      bytes.push_back(group_addr[22:16] & 8'h7F);
      bytes.push_back(group_addr[15:8]);
      bytes.push_back(group_addr[7:0]);
      bytes.push_back(8'h02);
      for (int i = 0; i < 4; i++) bytes.push_back(8'h00);
      bytes.push_back(8'h10);
      for (int t = 0; t < vlan_tags; t++) begin
        bytes.push_back((t == 0 && vlan_tags == 2) ? 8'h88 : 8'h81);
        bytes.push_back((t == 0 && vlan_tags == 2) ? 8'hA8 : 8'h00);
        bytes.push_back(8'h00);
        bytes.push_back(8'h10 + t);
      end
      bytes.push_back(8'h08);
      bytes.push_back(8'h00);

      // IPv4 header
      ip_start = bytes.size();
      header_words = 5 + ip_option_words;
      ip_total = header_words * 4 + 8 + payload_length() + ip_length_delta;
      bytes.push_back((version_ihl != 0) ? version_ihl : (8'h40 | header_words[7:0]));
      bytes.push_back(8'h00);
      bytes.push_back(8'h00);
      bytes.push_back(8'h00);
      put_be16(bytes, ip_start + 2, ip_total);
      bytes.push_back(seq_number[15:8]);
      bytes.push_back(seq_number[7:0]);
      bytes.push_back(more_fragments ? 8'h20 : 8'h40);
      bytes.push_back(8'h00);
      bytes.push_back(8'd64);
      bytes.push_back(protocol);
      bytes.push_back(8'h00);
      bytes.push_back(8'h00);
      bytes.push_back(8'd10);
      bytes.push_back(8'd0);
      bytes.push_back(8'd0);
      bytes.push_back(8'd1);
      for (int i = 0; i < 4; i++) bytes.push_back(group_addr[31-8*i-:8]);
      for (int i = 0; i < 4 * ip_option_words; i++) bytes.push_back(8'h01);
      sum = ones_sum(bytes, ip_start, header_words * 4);
      put_be16(bytes, ip_start + 10, (~sum & 16'hFFFF) ^ (bad_ip_checksum ? 16'h0101 : 16'h0000));

      // UDP header, no checksum
      udp_start = bytes.size();
      for (int i = 0; i < 8; i++) bytes.push_back(8'h00);
      put_be16(bytes, udp_start, 40000);
      put_be16(bytes, udp_start + 2, group_port);
      put_be16(bytes, udp_start + 4, 8 + payload_length() + ip_length_delta + udp_length_delta);

      // feed packet header and messages
      payload_start = bytes.size();
      bytes.push_back(channel);
      bytes.push_back(8'h00);
      bytes.push_back(8'h00);
      bytes.push_back(8'h00);
      for (int i = 0; i < 4; i++) bytes.push_back(8'h00);
      put_le(bytes, payload_start + 2, (count_override >= 0) ? count_override : messages.size(), 2);
      put_le(bytes, payload_start + 4, seq_number, 4);
      foreach (messages[m]) begin
        offset = bytes.size();
        message_start.push_back(offset);
        for (int i = 0; i < messages[m].length; i++) bytes.push_back(byte'($urandom));
        put_le(bytes, offset, messages[m].length, 2);
        bytes[offset+2] = messages[m].msg_type;
        if (messages[m].trigger && messages[m].length >= field_end(messages[m])) begin
          put_le(bytes, offset + messages[m].instr_off, messages[m].instr, 4);
          put_le(bytes, offset + messages[m].price_off, messages[m].price, 8);
          put_le(bytes, offset + messages[m].qty_off, messages[m].qty, 4);
        end
        fields_end.push_back(offset + field_end(messages[m]));
      end
      for (int i = 0; i < cut_last_message; i++) void'(bytes.pop_back());
      while (bytes.size() < pad_to) bytes.push_back(8'h00);
      for (int i = 0; i < extra_tail; i++) bytes.push_back(byte'($urandom));
      append_fcs(bytes);
      if (bad_fcs) bytes[bytes.size()-1] ^= 8'h5A;
    endfunction
  endclass

  // Order template image: every patch field zero, checksums over that image
  function automatic void build_order_template(ref byte unsigned image[$], input int length,
                                               input bit udp_checksum, input int template_index);
    int unsigned sum;
    int ip_total = length - ORDER_IP_OFF;
    int udp_length = length - ORDER_UDP_OFF;

    image.delete();
    for (int i = 0; i < length; i++) image.push_back(8'h00);
    image[0]  = 8'h02;
    image[1]  = 8'h00;
    image[2]  = 8'h00;
    image[3]  = 8'hEE;
    image[4]  = 8'h00;
    image[5]  = 8'h01;
    image[6]  = 8'h02;
    image[11] = 8'hAA;
    image[12] = 8'h08;
    image[13] = 8'h00;
    image[14] = 8'h45;
    put_be16(image, 16, ip_total);
    image[20] = 8'h40;
    image[22] = 8'd64;
    image[23] = 8'd17;
    image[26] = 8'd10;
    image[29] = 8'd1;
    image[30] = 8'd10;
    image[31] = 8'd9;
    image[33] = 8'd7;
    sum = ones_sum(image, ORDER_IP_OFF, 20);
    put_be16(image, ORDER_IP_OFF + 10, ~sum & 16'hFFFF);
    put_be16(image, ORDER_UDP_OFF, 41000 + template_index);
    put_be16(image, ORDER_UDP_OFF + 2, 9000);
    put_be16(image, ORDER_UDP_OFF + 4, udp_length);
    image[42] = 8'h4E;
    for (int i = ORDER_SEQ_OFF + 4; i < length; i++) image[i] = byte'(i);
    if (length > ORDER_SEQ_OFF) begin
      for (int i = ORDER_SEQ_OFF; i < ORDER_SEQ_OFF + 4 && i < length; i++) image[i] = 8'h00;
    end
    if (udp_checksum) begin
      sum = ones_sum(image, 26, 8);
      sum = ones_sum(image, ORDER_UDP_OFF, udp_length, sum + 17 + udp_length);
      sum = ~sum & 16'hFFFF;
      put_be16(image, ORDER_UDP_OFF + 6, (sum == 0) ? 16'hFFFF : sum);
    end
  endfunction

  // trigger and frame records
  typedef struct {
    int frame;
    int unsigned instr;
    int unsigned arm_epoch;
    longint done_cycle;
    longint start_cycle;
    int done_lane;
    int orders;
    bit killed;
    bit may_fire;
  } trigger_rec_t;

  typedef struct {
    bit bad;
    bit noise_hit;
    longint fcs_cycle;
    longint end_cycle;
  } frame_rec_t;

  trigger_rec_t triggers[int];
  frame_rec_t frames[int];
  int unsigned arm_epoch[int unsigned];

  // 40GBASE-R far end. The source lane model deals scrambled blocks and markers to the PCS lane
  // queues, the physical lane models take them, and what reaches rx_block is recorded by the
  // aggregate index of each block for the noise check and the trigger cycles.
  bit [65:0] pcs_queue[4][$];
  longint pcs_queue_index[4][$];
  longint lane_ticks[4];
  bit lane_running[4];
  longint arrival40[longint];
  bit [65:0] received40[longint];
  bit [65:0] plain40[longint];
  int frame40[longint];
  bit [63:0] mask40[longint];
  int fault40[longint];
  bit trace_noise;
  bit [65:0] loop_queue[4][$];
  bit loop40;
  int burst40[longint];

  // what an order of each instrument and template must carry
  int unsigned entry_qty[int unsigned];
  int entry_template[int unsigned];
  int template_length[16];
  longint template_seq[16];
  int unsigned next_ip_id;
  int fired_epoch[string];
  int next_trigger = 1;
  int next_frame = 1;

  // outcome counts and latencies seen at the TX port
  int orders_good;
  int orders_killed;
  int host_frames_seen;
  longint host_starts[$];

  // A host frame chosen just before a fire may still reach tx_block a few cycles after it, so
  // we allow the fire register's five cycles and five more for the framer and the TX request.
  localparam int HOST_FIRE_SLACK = 10;
  int noise_orders;
  longint latencies[$];
  bit allow_good_kill;

  function automatic int new_frame(bit bad = 0);
    int id = next_frame++;
    frames[id].bad = bad;
    frames[id].noise_hit = 0;
    frames[id].fcs_cycle = -1;
    frames[id].end_cycle = -1;
    return id;
  endfunction

  function automatic int new_trigger(int frame, int unsigned instr);
    int id = next_trigger++;
    triggers[id].frame = frame;
    triggers[id].instr = instr;
    triggers[id].arm_epoch = arm_epoch.exists(instr) ? arm_epoch[instr] : 0;
    triggers[id].done_cycle = -1;
    triggers[id].start_cycle = -1;
    triggers[id].done_lane = -1;
    triggers[id].orders = 0;
    triggers[id].killed = 0;
    triggers[id].may_fire = 1;
    return id;
  endfunction

  function automatic void note_arm(int unsigned instr);
    arm_epoch[instr] = arm_epoch.exists(instr) ? arm_epoch[instr] + 1 : 1;
  endfunction

  function automatic bit frame_is_bad(int frame);
    if (!frames.exists(frame)) return 0;
    return frames[frame].bad || frames[frame].noise_hit;
  endfunction

  // Patched fields against the table entry and the descriptor. The template index of an entry is
  // the one it held when the test last wrote it.
  function automatic void check_order_fields(const ref byte unsigned frame[$], input int id,
                                             input int how);
    int unsigned instr = triggers[id].instr;
    int template_index;

    if (!entry_template.exists(instr)) return;
    template_index = entry_template[instr];
    compared_one(CMP_ORDER_FIELDS);
    if (how == 0 && frame.size() != template_length[template_index] + 4) begin
      fail($sformatf(
           "order of template %0d is %0d bytes, expected %0d",
           template_index,
           frame.size(),
           template_length[template_index] + 4
           ));
    end
    if (get_le(frame, ORDER_QTY_OFF, 4) != entry_qty[instr]) begin
      fail($sformatf(
           "order for trigger %0d carries quantity %0d, the entry holds %0d",
           id,
           get_le(
               frame, ORDER_QTY_OFF, 4
           ),
           entry_qty[instr]
           ));
    end
    // a negative expectation is unknown, and the next order sets it again
    if (template_length[template_index] >= ORDER_SEQ_OFF + 4) begin
      if (template_seq[template_index] >= 0) compared_one(CMP_ORDER_SEQUENCE);
      if (template_seq[template_index] >= 0 && get_le(
              frame, ORDER_SEQ_OFF, 4
          ) != template_seq[template_index]) begin
        fail($sformatf(
             "order for trigger %0d carries sequence %h, expected %h",
             id,
             get_le(
                 frame, ORDER_SEQ_OFF, 4
             ),
             template_seq[template_index]
             ));
      end
      template_seq[template_index] = (get_le(frame, ORDER_SEQ_OFF, 4) + 1) & 32'hFFFF_FFFF;
    end
  endfunction

  // One frame decoded from TX lane 0: how 0 ended with a terminate, 1 with an error block
  function automatic void order_seen(input byte unsigned frame[$], input int how,
                                     input longint start_cycle);
    longint unsigned price;
    int id;
    int unsigned instr;
    int unsigned ip_id;
    string key;

    if (frame.size() >= 18 && frame[12] == 8'h88 && frame[13] == 8'hB5) begin
      host_frames_seen++;
      host_starts.push_back(start_cycle);
      compared_one(CMP_FCS_ZLIB);
      if (how != 0) fail("host frame ended with an error block");
      else if (!fcs_good(frame)) fail("host frame with a bad FCS");
      return;
    end

    if (frame.size() < ORDER_INSTR_OFF + 8 || frame[11] != 8'hAA || frame[12] != 8'h08) begin
      fail($sformatf("TX frame of %0d bytes that is neither an order nor a host frame", frame.size()
           ));
      return;
    end

    price = get_le(frame, ORDER_PRICE_OFF, 8);
    instr = get_le(frame, ORDER_INSTR_OFF, 4);
    id = int'(price);

    // every order that starts takes the next IP identification
    ip_id = {frame[ORDER_IP_OFF+4], frame[ORDER_IP_OFF+5]};
    compared_one(CMP_IP_ID);
    if (ip_id != (next_ip_id & 16'hFFFF)) begin
      fail($sformatf(
           "order with price %0d carries IP identification %0d, expected %0d",
           price,
           ip_id,
           next_ip_id & 16'hFFFF
           ));
    end
    next_ip_id = ip_id + 1;

    // noise can change the fields of a message, so a killed order may carry values never sent
    if (!triggers.exists(id) || price > 64'h7FFF_FFFF || triggers[id].instr != instr) begin
      if (how == 0) begin
        fail($sformatf(
             "good order with price %0d and instrument %0h matches no trigger", price, instr));
      end else begin
        orders_killed++;
        noise_orders++;
        foreach (template_seq[t]) template_seq[t] = -1;
      end
      return;
    end
    compared_one(CMP_ORDERS_TRACED);
    triggers[id].orders++;
    triggers[id].start_cycle = start_cycle;
    if (!triggers[id].may_fire)
      fail($sformatf("order from trigger %0d, which is not in a feed message", id));
    if (triggers[id].orders > 1)
      fail($sformatf("trigger %0d gave %0d orders", id, triggers[id].orders));
    key = $sformatf("%0h/%0d", instr, triggers[id].arm_epoch);
    fired_epoch[key] = fired_epoch.exists(key) ? fired_epoch[key] + 1 : 1;
    if (fired_epoch[key] > 1) fail($sformatf("instrument %0h fired twice on one arm", instr));

    check_order_fields(frame, id, how);

    if (how == 0) begin
      orders_good++;
      compared_one(CMP_FCS_ZLIB);
      compared_one(CMP_VERDICT_GOOD);
      if (!fcs_good(frame))
        fail($sformatf("order for trigger %0d ended with a terminate and a bad FCS", id));
      if (frame_is_bad(triggers[id].frame)) begin
        fail($sformatf(
             "order for trigger %0d escaped unkilled from bad frame %0d", id, triggers[id].frame));
      end
    end else begin
      orders_killed++;
      triggers[id].killed = 1;
      if (!allow_good_kill) compared_one(CMP_VERDICT_KILLED);
      if (!frame_is_bad(triggers[id].frame) && !allow_good_kill) begin
        fail($sformatf(
             "order for trigger %0d killed though frame %0d was good (trigger cycle %0d, start cycle %0d, frame ended in cycle %0d, template %0d)",
             id,
             triggers[id].frame,
             triggers[id].done_cycle,
             start_cycle,
             frames.exists(
                 triggers[id].frame
             ) ? frames[triggers[id].frame].end_cycle : -1,
             entry_template.exists(
                 instr
             ) ? entry_template[instr] : -1
             ));
      end
    end

    if (triggers[id].done_cycle >= 0) begin
      latencies.push_back(start_cycle - triggers[id].done_cycle);

      // once fired, an order goes ahead of every host frame not yet started
      compared_one(CMP_HOST_OVERTAKE, host_starts.size());
      foreach (host_starts[i]) begin
        if (host_starts[i] > triggers[id].done_cycle + HOST_FIRE_SLACK && host_starts[i] < start_cycle) begin
          fail($sformatf(
               "host frame started in cycle %0d, after trigger %0d completed in cycle %0d and before its order in cycle %0d",
               host_starts[i],
               id,
               triggers[id].done_cycle,
               start_cycle
               ));
        end
      end
    end
  endfunction

endpackage
