// Trigger table. The four ways of a set share one 512-bit word of a single-port SRAM and the arm
// bits sit in flops. A lookup puts its set on the SRAM pins in its first cycle, matches the ways
// and compares price, quantity, template and speculation window as the data arrives, and in its
// third cycle tests and clears the arm and loads the fire register. Host commands take the SRAM
// port in cycles without a lookup, and a one-way write reads the set first because the macro has
// no write mask.
module af_trigger_table
  import af_pkg::*;
#(
    parameter type cfg_t = af_pkg::af_dp_cfg_t,
    parameter type lookup_t = af_pkg::af_lookup_t,
    parameter type entry_t = af_pkg::af_entry_t,
    parameter type live_t = af_pkg::af_rx_live_t,
    parameter type vbc_t = af_pkg::af_vbc_t,
    parameter type fire_t = af_pkg::af_fire_t,
    parameter type tmpl_pre_t = af_pkg::af_tmpl_pre_t,
    parameter type tt_cmd_t = af_pkg::af_tt_cmd_t,
    parameter type tt_rsp_t = af_pkg::af_tt_rsp_t,
    parameter type events_t = af_pkg::af_events_t
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  cfg_t                          cfg,
    input  lookup_t                       lookup,
    input  logic      [NUM_FIDS-1:0][1:0] vstate,
    input  vbc_t                          vbc,
    input  live_t                         live,
    input  logic                          queue_full,
    output fire_t                         fire,
    output tmpl_pre_t                     tmpl_pre,
    input  tt_cmd_t                       tt_cmd,
    output tt_rsp_t                       tt_rsp,
    output events_t                       events
);

  localparam int unsigned ENTRY_W = $bits(entry_t);
  localparam int unsigned WORD_W = TABLE_WAYS * ENTRY_W;
  localparam int unsigned SUM_W = LEN_W + 1;
  localparam int unsigned ENTRY_QTY_W = 24;
  localparam int unsigned QTY_W = 32;
  localparam int unsigned INSTR_W = 32;
  localparam logic [SUM_W-1:0] PREAMBLE_BYTES = SUM_W'(8);
  localparam int unsigned PRICE_W = 64;
  localparam int unsigned PRICE_BYTES = PRICE_W / 8;
  localparam int unsigned PRICE_LEVELS = $clog2(PRICE_BYTES);

  // The host sees TT_BUSY clear within 256 cycles of its command, one cycle after the response.
  localparam int unsigned CMD_CYCLES_MAX = 255;

  // Signed price order as {greater, less}. Bytes compare at once and merge in a tree, so the
  // threshold from the SRAM passes three merge levels rather than a 64-bit carry chain.
  function automatic logic [1:0] price_order(input logic [PRICE_W-1:0] price,
                                             input logic [PRICE_W-1:0] threshold);
    logic [PRICE_W-1:0] left;
    logic [PRICE_W-1:0] right;
    logic [PRICE_BYTES-1:0] greater;
    logic [PRICE_BYTES-1:0] less;
    logic high_greater;
    logic high_less;
    int unsigned span;
    left  = {!price[PRICE_W-1], price[PRICE_W-2:0]};
    right = {!threshold[PRICE_W-1], threshold[PRICE_W-2:0]};
    for (int unsigned byte_index = 0; byte_index < PRICE_BYTES; byte_index++) begin
      greater[byte_index] = left[8*byte_index+:8] > right[8*byte_index+:8];
      less[byte_index] = left[8*byte_index+:8] < right[8*byte_index+:8];
    end
    for (int unsigned level = 0; level < PRICE_LEVELS; level++) begin
      span = 1 << level;
      for (int unsigned low = 0; low < PRICE_BYTES; low += 2 * span) begin
        high_greater = greater[low+span];
        high_less = less[low+span];
        greater[low] = high_greater || (!high_less && greater[low]);
        less[low] = high_less || (!high_greater && less[low]);
      end
    end
    return {greater[0], less[0]};
  endfunction

  typedef enum logic [2:0] {
    CMD_IDLE   = 3'd0,
    CMD_READ   = 3'd1,
    CMD_MERGE  = 3'd2,
    CMD_WRITE  = 3'd3,
    CMD_FINISH = 3'd4
  } cmd_state_e;

  // SRAM port
  logic ram_en;
  logic ram_we;
  logic [SET_W-1:0] ram_addr;
  logic [WORD_W-1:0] ram_wdata;
  logic [WORD_W-1:0] ram_rdata;

  // host command
  cmd_state_e cmd_state;
  af_tt_op_e cmd_op;
  logic [SET_W-1:0] cmd_set;
  logic [WAY_W-1:0] cmd_way;
  entry_t cmd_entry;
  logic [WORD_W-1:0] cmd_word;
  logic cmd_read_go;
  logic cmd_write_go;
  logic cmd_writes_entry;
  logic cmd_writes_arm;
  logic cmd_arm_value;
  logic cmd_hold;
  logic cmd_op_legal;
  logic cmd_set_init;
  entry_t [TABLE_WAYS-1:0] cmd_read_entry;
  logic [WORD_W-1:0] cmd_merged;
  logic cmd_read_arm;
  logic cmd_arm_write;
  logic cmd_set_write;

  // table state
  logic [TABLE_SETS-1:0] set_init;
  logic [TABLE_SETS-1:0][TABLE_WAYS-1:0] arm;

  // compare stage
  logic s4_valid;
  logic [FID_W-1:0] s4_fid;
  logic [SET_W-1:0] s4_set;
  logic [INSTR_W-1:0] s4_instr;
  logic signed [PRICE_W-1:0] s4_price;
  logic [QTY_W-1:0] s4_qty;
  logic [STAMP_W-1:0] s4_stamp;
  logic s4_set_init;
  entry_t [TABLE_WAYS-1:0] way_entry;
  logic [TABLE_WAYS-1:0] way_match;
  logic [TABLE_WAYS-1:0] way_price_ok;
  logic [TABLE_WAYS-1:0] way_qty_ok;
  logic [TABLE_WAYS-1:0][1:0] way_order;
  logic [TABLE_WAYS-1:0] way_first;
  logic [TABLE_WAYS-1:0] way_enable;
  logic [TABLE_WAYS-1:0] way_fits;
  logic [TABLE_WAYS-1:0] way_candidate;
  logic [WAY_W-1:0] hit_way;
  logic [TMPL_W-1:0] hit_tmpl;
  logic [ENTRY_QTY_W-1:0] hit_qty;
  logic rest_known;
  logic [LEN_W-1:0] rest_bytes;
  logic [SUM_W-1:0] rest_need;
  logic [NUM_TMPL-1:0] tmpl_fits;
  logic candidate;

  // fire stage
  logic s5_valid;
  logic s5_candidate;
  logic [FID_W-1:0] s5_fid;
  logic [SET_W-1:0] s5_set;
  logic [INSTR_W-1:0] s5_instr;
  logic signed [PRICE_W-1:0] s5_price;
  logic [STAMP_W-1:0] s5_stamp;
  logic [WAY_W-1:0] s5_way;
  logic [TMPL_W-1:0] s5_tmpl;
  logic [ENTRY_QTY_W-1:0] s5_qty;
  logic s5_start_ok;
  logic [TABLE_WAYS-1:0] s4_arm_row;
  logic [TABLE_WAYS-1:0] s5_arm_row;
  logic s5_arm;
  logic known_bad;
  logic trigger;
  logic fire_go;
  logic fire_valid;
  logic [FID_W-1:0] fire_fid;
  logic [TMPL_W-1:0] fire_tmpl;
  logic [INSTR_W-1:0] fire_instr;
  logic signed [PRICE_W-1:0] fire_price;
  logic [QTY_W-1:0] fire_qty;
  logic [STAMP_W-1:0] fire_stamp;
  logic fire_start_ok;

  // port arbitration, lookups first
  assign cmd_hold = s4_valid && (s4_set == cmd_set);
  assign cmd_read_go = (cmd_state == CMD_READ) && !lookup.valid;
  assign cmd_write_go = (cmd_state == CMD_WRITE) && !lookup.valid && !cmd_hold;

  always_comb begin
    ram_en   = 1'b0;
    ram_we   = 1'b0;
    ram_addr = cmd_set;
    if (lookup.valid) begin
      ram_en   = 1'b1;
      ram_addr = lookup.set;
    end else if (cmd_read_go) begin
      ram_en = 1'b1;
    end else if (cmd_write_go && cmd_writes_entry) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
    end
  end

  assign ram_wdata = cmd_word;

  af_ram_sp #(
      .WORDS(TABLE_SETS),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // lookup into the compare stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= lookup.valid;
    end
  end

  // The fields are read only behind s4_valid, so they load in every cycle and the late lookup valid
  // reaches the SRAM port and a few flops alone.
  always_ff @(posedge clk) begin
    s4_fid   <= lookup.fid;
    s4_set   <= lookup.set;
    s4_instr <= lookup.instr;
    s4_price <= lookup.price;
    s4_qty   <= lookup.qty;
    s4_stamp <= lookup.stamp;
  end

  // A set never written since reset holds four invalid ways, so the SRAM needs no clear. The
  // set's flag is applied at the match rather than on the data, to keep its 1,024:1 select in
  // parallel with the SRAM read.
  assign s4_set_init = set_init[s4_set];

  always_comb begin
    for (int unsigned way = 0; way < TABLE_WAYS; way++) begin
      way_entry[way] = entry_t'(ram_rdata[way*ENTRY_W+:ENTRY_W]);
    end
  end

  // way match and compares
  always_comb begin
    for (int unsigned way = 0; way < TABLE_WAYS; way++) begin
      way_match[way] = s4_set_init && way_entry[way].valid && (way_entry[way].instr == s4_instr);
      way_order[way] = price_order($unsigned(s4_price), $unsigned(way_entry[way].threshold));
      way_price_ok[way] = way_entry[way].sense ? !way_order[way][0] : !way_order[way][1];
      way_qty_ok[way] = s4_qty >= QTY_W'(way_entry[way].qty);
      way_enable[way] = cfg.desc[way_entry[way].tmpl].enable;
      way_fits[way] = tmpl_fits[way_entry[way].tmpl];
    end
  end

  // lowest matching way
  always_comb begin
    hit_way = '0;
    for (int unsigned rank = 0; rank < TABLE_WAYS; rank++) begin
      if (way_match[TABLE_WAYS-1-rank]) begin
        hit_way = WAY_W'(TABLE_WAYS - 1 - rank);
      end
    end
  end

  assign hit_tmpl = way_entry[hit_way].tmpl;
  assign hit_qty  = way_entry[hit_way].qty;

  // every way decides alone, then the lowest match picks
  always_comb begin
    for (int unsigned way = 0; way < TABLE_WAYS; way++) begin
      way_first[way] = way_match[way];
      for (int unsigned lower = 0; lower < way; lower++) begin
        way_first[way] = way_first[way] && !way_match[lower];
      end
      way_candidate[way] = way_first[way] && way_price_ok[way] && way_qty_ok[way]
          && way_enable[way];
    end
  end

  // speculation window for every template, ahead of the SRAM data
  always_comb begin
    rest_known = 1'b1;
    rest_bytes = '0;
    if (live.open && (live.fid == s4_fid)) begin
      rest_known = live.known;
      rest_bytes = live.remain;
    end
  end

  assign rest_need = SUM_W'(rest_bytes) + SUM_W'(cfg.margin);

  always_comb begin
    for (int unsigned tmpl = 0; tmpl < NUM_TMPL; tmpl++) begin
      tmpl_fits[tmpl] = rest_known && (rest_need <= PREAMBLE_BYTES + SUM_W'(cfg.desc[tmpl].length));
    end
  end

  assign candidate = s4_valid && (way_candidate != '0);

  // early template read for the framer
  always_comb begin
    tmpl_pre = '0;
    tmpl_pre.valid = candidate;
    tmpl_pre.tmpl = hit_tmpl;
  end

  // compare stage into the fire stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
      s5_candidate <= 1'b0;
    end else begin
      s5_valid <= s4_valid;
      s5_candidate <= candidate;
    end
  end

  // The fire stage is read only behind s5_candidate, so it loads on any lookup.
  always_ff @(posedge clk) begin
    if (s4_valid) begin
      s5_fid <= s4_fid;
      s5_set <= s4_set;
      s5_instr <= s4_instr;
      s5_price <= s4_price;
      s5_stamp <= s4_stamp;
      s5_way <= hit_way;
      s5_tmpl <= hit_tmpl;
      s5_qty <= hit_qty;
      s5_start_ok <= (way_first & way_fits) != '0;
      s5_arm_row <= s4_arm_row;
    end
  end

  // Arm row of the set, read a cycle ahead with this cycle's fire clear forwarded. A command
  // cannot write the set meanwhile, because it is held while a lookup of that set is in s4.
  always_comb begin
    s4_arm_row = arm[s4_set];
    if (fire_go && (s5_set == s4_set)) begin
      s4_arm_row[s5_way] = 1'b0;
    end
  end

  // arm test and fire decision
  assign s5_arm = s5_arm_row[s5_way];
  assign known_bad = (af_vstate_e'(vstate[s5_fid]) == VS_FAIL)
      || (vbc.valid && !vbc.pass && (vbc.fid == s5_fid));
  assign trigger = s5_candidate && s5_arm;
  assign fire_go = trigger && !known_bad && !queue_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fire_valid <= 1'b0;
    end else begin
      fire_valid <= fire_go;
    end
  end

  always_ff @(posedge clk) begin
    if (fire_go) begin
      fire_fid <= s5_fid;
      fire_tmpl <= s5_tmpl;
      fire_instr <= s5_instr;
      fire_price <= s5_price;
      fire_qty <= QTY_W'(s5_qty);
      fire_stamp <= s5_stamp;
      fire_start_ok <= s5_start_ok;
    end
  end

  always_comb begin
    fire = '0;
    fire.valid = fire_valid;
    fire.fid = fire_fid;
    fire.tmpl = fire_tmpl;
    fire.instr = fire_instr;
    fire.price = fire_price;
    fire.qty = fire_qty;
    fire.stamp = fire_stamp;
    fire.start_ok = fire_start_ok;
  end

  // Arm bits and set flags of a command are written in its finish cycle, a cycle after its SRAM
  // write, so the lookup valid that gates the write does not reach their 5,120 enables. No lookup
  // of that set reaches s4 or s5 in between. The command is written after the fire clear, so a
  // command that lands in the cycle of a same-set fire decision is ordered after that lookup.
  assign cmd_arm_write = (cmd_state == CMD_FINISH) && cmd_writes_arm;
  assign cmd_set_write = (cmd_state == CMD_FINISH) && cmd_writes_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm <= '0;
    end else begin
      if (fire_go) begin
        arm[s5_set][s5_way] <= 1'b0;
      end
      if (cmd_arm_write) begin
        arm[cmd_set][cmd_way] <= cmd_arm_value;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_init <= '0;
    end else if (cmd_set_write) begin
      set_init[cmd_set] <= 1'b1;
    end
  end

  // command decode
  always_comb begin
    cmd_op_legal = 1'b1;
    cmd_writes_entry = 1'b0;
    cmd_writes_arm = 1'b0;
    cmd_arm_value = 1'b0;
    case (cmd_op)
      TT_WRITE_ARM: begin
        cmd_writes_entry = 1'b1;
        cmd_writes_arm = 1'b1;
        cmd_arm_value = 1'b1;
      end
      TT_WRITE_KEEP: begin
        cmd_writes_entry = 1'b1;
      end
      TT_WRITE_DISARM: begin
        cmd_writes_entry = 1'b1;
        cmd_writes_arm   = 1'b1;
      end
      TT_ARM: begin
        cmd_writes_arm = 1'b1;
        cmd_arm_value  = 1'b1;
      end
      TT_DISARM: begin
        cmd_writes_arm = 1'b1;
      end
      TT_READ: begin
      end
      TT_NOP: begin
        cmd_op_legal = 1'b0;
      end
      default: begin
        cmd_op_legal = 1'b0;
      end
    endcase
  end

  // set read for a command, merged with its way
  assign cmd_set_init = set_init[cmd_set];

  always_comb begin
    for (int unsigned way = 0; way < TABLE_WAYS; way++) begin
      cmd_read_entry[way] = cmd_set_init ? entry_t'(ram_rdata[way*ENTRY_W+:ENTRY_W]) : '0;
    end
  end

  always_comb begin
    cmd_merged = WORD_W'(cmd_read_entry);
    for (int unsigned way = 0; way < TABLE_WAYS; way++) begin
      if (cmd_way == WAY_W'(way)) begin
        cmd_merged[way*ENTRY_W+:ENTRY_W] = cmd_entry;
      end
    end
  end

  // A lookup deciding in this cycle read the SRAM before the command did, so its clear is
  // forwarded into the snapshot.
  assign cmd_read_arm = arm[cmd_set][cmd_way]
      && !(fire_go && (s5_set == cmd_set) && (s5_way == cmd_way));

  // command sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_state <= CMD_IDLE;
    end else begin
      case (cmd_state)
        CMD_IDLE: begin
          if (tt_cmd.valid) begin
            if ((tt_cmd.op == TT_ARM) || (tt_cmd.op == TT_DISARM)) begin
              cmd_state <= CMD_WRITE;
            end else if ((tt_cmd.op == TT_NOP) || (tt_cmd.op > TT_READ)) begin
              cmd_state <= CMD_FINISH;
            end else begin
              cmd_state <= CMD_READ;
            end
          end
        end
        CMD_READ: begin
          if (cmd_read_go) begin
            cmd_state <= CMD_MERGE;
          end
        end
        CMD_MERGE: begin
          cmd_state <= (cmd_op == TT_READ) ? CMD_IDLE : CMD_WRITE;
        end
        CMD_WRITE: begin
          if (cmd_write_go) begin
            cmd_state <= CMD_FINISH;
          end
        end
        CMD_FINISH: begin
          cmd_state <= CMD_IDLE;
        end
        default: begin
          cmd_state <= CMD_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if ((cmd_state == CMD_IDLE) && tt_cmd.valid) begin
      cmd_op <= tt_cmd.op;
      cmd_set <= tt_cmd.set;
      cmd_way <= tt_cmd.way;
      cmd_entry <= tt_cmd.entry;
    end
    if (cmd_state == CMD_MERGE) begin
      cmd_word <= cmd_merged;
    end
  end

  // command response, two cycles after the command's table access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tt_rsp <= '0;
    end else begin
      tt_rsp.done <= ((cmd_state == CMD_MERGE) && (cmd_op == TT_READ)) || (cmd_state == CMD_FINISH);
      if ((cmd_state == CMD_MERGE) && (cmd_op == TT_READ)) begin
        tt_rsp.entry <= cmd_read_entry[cmd_way];
        tt_rsp.arm   <= cmd_read_arm;
      end
    end
  end

  // counter events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events <= '0;
      events[CNT_LOOKUPS] <= s5_valid;
      events[CNT_FIRE] <= fire_go;
      events[CNT_TRIG_BAD] <= trigger && known_bad;
      events[CNT_QUEUE_FULL] <= trigger && !known_bad && queue_full;
    end
  end

  // checks
  a_cmd_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) tt_cmd.valid |-> (cmd_state == CMD_IDLE))
  else $error("af_trigger_table: command while busy");

  a_cmd_op_legal :
  assert property (@(posedge clk) disable iff (!rst_n) (cmd_state != CMD_IDLE) |-> cmd_op_legal)
  else $error("af_trigger_table: command with an unknown op");

  a_lookup_known :
  assert property (@(posedge clk) disable iff (!rst_n) lookup.valid |-> !$isunknown(lookup.set))
  else $error("af_trigger_table: lookup with an unknown set");

  a_lookup_owns_port :
  assert property (@(posedge clk) disable iff (!rst_n) lookup.valid |-> !ram_we
      && (ram_addr == lookup.set))
  else $error("af_trigger_table: SRAM port taken from a lookup");

  a_write_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we |-> !(s4_valid
      && (s4_set == ram_addr)))
  else $error("af_trigger_table: command written under a same-set lookup");

  a_finish_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_arm_write || cmd_set_write |-> !s4_valid
      && (!s5_candidate || (s5_set != cmd_set)))
  else $error("af_trigger_table: lookup of the set under a command finish");

  a_arm_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n) s5_candidate |-> s5_arm == arm[s5_set][s5_way])
  else $error("af_trigger_table: arm taken at the compare differs from the arm at the fire");

  a_fire_pulse_clears :
  assert property (@(posedge clk) disable iff (!rst_n) fire_go && !(cmd_arm_write
      && (cmd_set == s5_set) && (cmd_way == s5_way))
      |=> !arm[$past(
      s5_set
  )][$past(
      s5_way
  )])
  else $error("af_trigger_table: fire left its arm set");

  a_rsp_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tt_rsp.done |=> !tt_rsp.done)
  else $error("af_trigger_table: response longer than one cycle");

  a_cmd_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) tt_cmd.valid |-> ##[1:CMD_CYCLES_MAX] tt_rsp.done)
  else $error("af_trigger_table: command not done in time");

endmodule
