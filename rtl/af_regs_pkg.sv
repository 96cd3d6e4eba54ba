// Register map of the port engine: register kinds, address decode and byte strobes
package af_regs_pkg;

  localparam int unsigned ADDR_W = 16;
  localparam int unsigned DATA_W = 32;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned INDEX_W = 6;
  localparam int unsigned COUNTER_SPAN = 48;

  typedef logic [3:0][DATA_W-1:0] words_t;

  // register kinds
  typedef logic [5:0] reg_kind_t;

  localparam reg_kind_t REG_NONE = 6'd0;
  localparam reg_kind_t REG_ID = 6'd1;
  localparam reg_kind_t REG_VERSION = 6'd2;
  localparam reg_kind_t REG_CTRL = 6'd3;
  localparam reg_kind_t REG_CMD = 6'd4;
  localparam reg_kind_t REG_STATUS = 6'd5;
  localparam reg_kind_t REG_FLAGS = 6'd6;
  localparam reg_kind_t REG_MARGIN = 6'd7;
  localparam reg_kind_t REG_MAX_FRAME = 6'd8;
  localparam reg_kind_t REG_HOST_TX_CAP = 6'd9;
  localparam reg_kind_t REG_IP_ID = 6'd10;
  localparam reg_kind_t REG_AM_INTERVAL = 6'd11;
  localparam reg_kind_t REG_AM_BIP_POS = 6'd12;
  localparam reg_kind_t REG_AM_MARKER = 6'd13;
  localparam reg_kind_t REG_MT_TYPE = 6'd14;
  localparam reg_kind_t REG_MT_OFFSETS = 6'd15;
  localparam reg_kind_t REG_GROUP_ADDR = 6'd16;
  localparam reg_kind_t REG_GROUP_PORT = 6'd17;
  localparam reg_kind_t REG_TD_CTRL = 6'd18;
  localparam reg_kind_t REG_TD_HDR = 6'd19;
  localparam reg_kind_t REG_TD_PATCH = 6'd20;
  localparam reg_kind_t REG_TD_OFFSETS = 6'd21;
  localparam reg_kind_t REG_TD_SEQ = 6'd22;
  localparam reg_kind_t REG_TD_STATUS = 6'd23;
  localparam reg_kind_t REG_TR_DATA = 6'd24;
  localparam reg_kind_t REG_TR_CMD = 6'd25;
  localparam reg_kind_t REG_TT_DATA = 6'd26;
  localparam reg_kind_t REG_TT_CMD = 6'd27;
  localparam reg_kind_t REG_TT_RDATA = 6'd28;
  localparam reg_kind_t REG_TT_RARM = 6'd29;
  localparam reg_kind_t REG_COUNTER = 6'd30;
  localparam reg_kind_t REG_LAT = 6'd31;
  localparam reg_kind_t REG_SEQ_EXPECTED = 6'd32;
  localparam reg_kind_t REG_SEQ_VALID = 6'd33;

  typedef struct packed {
    reg_kind_t kind;
    logic [INDEX_W-1:0] index;
  } reg_sel_t;

  // address decode
  function automatic reg_sel_t decode(input logic [ADDR_W-1:2] addr);
    reg_sel_t sel;
    sel.kind  = REG_NONE;
    sel.index = '0;
    if (addr[15:6] == 10'h000) begin
      sel.index = INDEX_W'(addr[3:2]);
      case (addr[5:2])
        4'h0: sel.kind = REG_ID;
        4'h1: sel.kind = REG_VERSION;
        4'h2: sel.kind = REG_CTRL;
        4'h3: sel.kind = REG_CMD;
        4'h4: sel.kind = REG_STATUS;
        4'h5: sel.kind = REG_FLAGS;
        4'h6: begin
          sel.kind  = REG_MARGIN;
          sel.index = INDEX_W'(0);
        end
        4'h7: begin
          sel.kind  = REG_MARGIN;
          sel.index = INDEX_W'(1);
        end
        4'h8: begin
          sel.kind  = REG_MARGIN;
          sel.index = INDEX_W'(2);
        end
        4'h9: sel.kind = REG_MAX_FRAME;
        4'hA: sel.kind = REG_HOST_TX_CAP;
        4'hB: sel.kind = REG_IP_ID;
        4'hC: sel.kind = REG_AM_INTERVAL;
        4'hD: sel.kind = REG_AM_BIP_POS;
        default: sel.kind = REG_NONE;
      endcase
    end else if (addr[15:4] == 12'h004) begin
      sel.kind  = REG_AM_MARKER;
      sel.index = INDEX_W'(addr[3:2]);
    end else if (addr[15:6] == 10'h004) begin
      sel.kind  = addr[2] ? REG_MT_OFFSETS : REG_MT_TYPE;
      sel.index = INDEX_W'(addr[5:3]);
    end else if (addr[15:9] == 7'h02) begin
      sel.kind  = addr[2] ? REG_GROUP_PORT : REG_GROUP_ADDR;
      sel.index = INDEX_W'(addr[8:3]);
    end else if (addr[15:9] == 7'h04) begin
      sel.index = INDEX_W'(addr[8:5]);
      case (addr[4:2])
        3'd0: sel.kind = REG_TD_CTRL;
        3'd1: sel.kind = REG_TD_HDR;
        3'd2: sel.kind = REG_TD_PATCH;
        3'd3: sel.kind = REG_TD_OFFSETS;
        3'd4: sel.kind = REG_TD_SEQ;
        3'd5: sel.kind = REG_TD_STATUS;
        default: sel.kind = REG_NONE;
      endcase
    end else if (addr[15:5] == 11'h070) begin
      sel.index = INDEX_W'(addr[3:2]);
      if (!addr[4]) begin
        sel.kind = REG_TR_DATA;
      end else if (addr[3:2] == 2'd0) begin
        sel.kind = REG_TR_CMD;
      end
    end else if (addr[15:6] == 10'h040) begin
      sel.index = INDEX_W'(addr[3:2]);
      case (addr[5:4])
        2'd0: sel.kind = REG_TT_DATA;
        2'd1: sel.kind = (addr[3:2] == 2'd0) ? REG_TT_CMD : REG_NONE;
        2'd2: sel.kind = REG_TT_RDATA;
        default: sel.kind = (addr[3:2] == 2'd0) ? REG_TT_RARM : REG_NONE;
      endcase
    end else if (addr[15:8] == 8'h20) begin
      if (addr[7:2] < INDEX_W'(COUNTER_SPAN)) begin
        sel.kind  = REG_COUNTER;
        sel.index = addr[7:2];
      end
    end else if (addr[15:4] == 12'h210) begin
      sel.kind  = REG_LAT;
      sel.index = INDEX_W'(addr[3:2]);
    end else if (addr[15:8] == 8'h30) begin
      sel.kind  = REG_SEQ_EXPECTED;
      sel.index = addr[7:2];
    end else if (addr[15:3] == 13'h0620) begin
      sel.kind  = REG_SEQ_VALID;
      sel.index = INDEX_W'(addr[2]);
    end
    return sel;
  endfunction

  // byte strobe merge
  function automatic logic [DATA_W-1:0] merge(input logic [DATA_W-1:0] held,
                                              input logic [DATA_W-1:0] data,
                                              input logic [STRB_W-1:0] strobe);
    logic [DATA_W-1:0] merged;
    for (int unsigned byte_index = 0; byte_index < STRB_W; byte_index++) begin
      merged[8*byte_index+:8] = strobe[byte_index] ? data[8*byte_index+:8] : held[8*byte_index+:8];
    end
    return merged;
  endfunction

endpackage
