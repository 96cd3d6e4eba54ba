// Order template descriptors, client sequence numbers, and the staging registers behind the
// template RAM and trigger table commands. A write to a busy template, and a command or staging
// write while a command is under way, is refused here and reported to the flag register in the
// same cycle. Commands are driven straight from the registered write in the cycle in which it
// lands, so that a command still reaches its unit one cycle after the accept.
module af_regs_tmpl
  import af_pkg::*;
  import af_regs_pkg::*;
#(
    parameter type desc_t = af_pkg::af_tmpl_desc_t,
    parameter type tt_cmd_t = af_pkg::af_tt_cmd_t,
    parameter type tt_rsp_t = af_pkg::af_tt_rsp_t,
    parameter type tram_cmd_t = af_pkg::af_tram_cmd_t,
    parameter type tram_rsp_t = af_pkg::af_tram_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // register access
    input  logic                   write,
    input  reg_sel_t               write_sel,
    input  logic      [DATA_W-1:0] wdata,
    input  logic      [STRB_W-1:0] wstrb,
    input  reg_kind_t              read_kind,
    input  logic      [TMPL_W-1:0] read_tmpl,
    input  logic      [       1:0] read_slot,
    output logic      [DATA_W-1:0] read_word,
    output logic                   desc_refused,
    output logic                   ram_refused,
    output logic                   tr_refused,
    output logic                   tt_refused,
    output logic                   tr_busy,
    output logic                   tt_busy,

    // templates
    output desc_t [NUM_TMPL-1:0]       desc,
    input  logic  [NUM_TMPL-1:0][ 3:0] tmpl_in_use,
    output logic  [NUM_TMPL-1:0][31:0] tmpl_seq,
    input  logic  [NUM_TMPL-1:0]       tmpl_seq_inc,

    // commands
    output tt_cmd_t   tt_cmd,
    input  tt_rsp_t   tt_rsp,
    output tram_cmd_t tram_cmd,
    input  tram_rsp_t tram_rsp
);

  localparam int unsigned TD_LEN_W = 9;
  localparam logic [TD_LEN_W-1:0] TD_LENGTH_RESET = 9'd60;
  localparam logic [TD_LEN_W-1:0] TD_LENGTH_MIN = 9'd60;
  localparam logic [TD_LEN_W-1:0] TD_LENGTH_MAX = 9'd256;
  localparam logic [DATA_W-1:0] TT_DATA3_MASK = 32'h9FFF_FFFF;
  localparam words_t TT_WORDS_MASK = words_t'({TT_DATA3_MASK, {(3 * DATA_W) {1'b1}}});
  localparam int unsigned TT_BUSY_CYCLES = 256;
  localparam int unsigned TR_BUSY_CYCLES = 64;

  logic [TMPL_W-1:0] td_index;
  logic td_busy;
  logic [TD_LEN_W-1:0] td_length_written;
  logic td_ctrl_refused;
  logic [TMPL_W-1:0] tr_tmpl;
  logic tr_tmpl_busy;
  af_tt_op_e tt_op;
  logic tt_op_valid;

  words_t tr_data;
  logic tr_read;
  words_t tt_data;
  logic tt_read;
  words_t tt_rdata;
  logic tt_rarm;
  logic [TMPL_W-1:0] tr_target;
  logic tr_start;
  logic tt_start;
  logic td_write_pending;

  // descriptor checks
  assign td_index = write_sel.index[TMPL_W-1:0];
  assign td_busy = desc[td_index].enable || (tmpl_in_use[td_index] != '0);
  assign td_length_written = {
    wstrb[3] ? wdata[24] : desc[td_index].length[8],
    wstrb[2] ? wdata[23:16] : desc[td_index].length[7:0]
  };
  // The framer may hold a template RAM write back behind order reads, so a template cannot be
  // enabled until its pending write has landed, or an order could read a half-written image.
  assign td_write_pending = tr_busy && !tr_read && (tr_target == td_index);
  assign td_ctrl_refused = ((td_length_written != desc[td_index].length)
      && (td_busy || (td_length_written < TD_LENGTH_MIN) || (td_length_written > TD_LENGTH_MAX)))
      || (td_write_pending && wstrb[0] && wdata[0]);

  // command checks
  assign tr_tmpl = wdata[7:4];
  assign tr_tmpl_busy = desc[tr_tmpl].enable || (tmpl_in_use[tr_tmpl] != '0);
  assign tt_op = af_tt_op_e'(wdata[18:16]);
  assign tt_op_valid = (tt_op >= TT_WRITE_ARM) && (tt_op <= TT_READ);
  assign tr_start = write && (write_sel.kind == REG_TR_CMD) && !tr_busy
      && !(wdata[8] && tr_tmpl_busy);
  assign tt_start = write && (write_sel.kind == REG_TT_CMD) && !tt_busy && tt_op_valid;

  // refusals for the flag register
  always_comb begin
    desc_refused = 1'b0;
    ram_refused  = 1'b0;
    tr_refused   = 1'b0;
    tt_refused   = 1'b0;
    if (write) begin
      case (write_sel.kind)
        REG_TD_CTRL: desc_refused = td_ctrl_refused;
        REG_TD_HDR, REG_TD_PATCH, REG_TD_OFFSETS: desc_refused = td_busy;
        REG_TR_DATA: tr_refused = tr_busy;
        REG_TR_CMD: begin
          tr_refused  = tr_busy;
          ram_refused = !tr_busy && wdata[8] && tr_tmpl_busy;
        end
        REG_TT_DATA: tt_refused = tt_busy;
        REG_TT_CMD: tt_refused = tt_busy || !tt_op_valid;
        default: ;
      endcase
    end
  end

  // order template descriptors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned tmpl = 0; tmpl < NUM_TMPL; tmpl++) begin
        desc[tmpl]        <= '0;
        desc[tmpl].length <= TD_LENGTH_RESET;
      end
    end else if (write) begin
      case (write_sel.kind)
        REG_TD_CTRL: begin
          if (!td_ctrl_refused) begin
            desc[td_index].length <= td_length_written;
            if (wstrb[0]) begin
              desc[td_index].enable <= wdata[0];
            end
          end
        end
        REG_TD_HDR: begin
          if (!td_busy) begin
            if (wstrb[0]) begin
              desc[td_index].ip_off <= wdata[7:0];
            end
            if (wstrb[1]) begin
              desc[td_index].udp_off <= wdata[15:8];
            end
          end
        end
        REG_TD_PATCH: begin
          if (!td_busy && wstrb[0]) begin
            desc[td_index].patch_price <= wdata[0];
            desc[td_index].patch_qty   <= wdata[1];
            desc[td_index].patch_instr <= wdata[2];
            desc[td_index].patch_ipid  <= wdata[3];
            desc[td_index].patch_seq   <= wdata[4];
          end
        end
        REG_TD_OFFSETS: begin
          if (!td_busy) begin
            if (wstrb[0]) begin
              desc[td_index].price_off <= wdata[7:0];
            end
            if (wstrb[1]) begin
              desc[td_index].qty_off <= wdata[15:8];
            end
            if (wstrb[2]) begin
              desc[td_index].instr_off <= wdata[23:16];
            end
            if (wstrb[3]) begin
              desc[td_index].seq_off <= wdata[31:24];
            end
          end
        end
        default: ;
      endcase
    end
  end

  // client sequence numbers; a host write wins over a start in the same cycle
  for (genvar tmpl = 0; tmpl < NUM_TMPL; tmpl++) begin : g_seq
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tmpl_seq[tmpl] <= '0;
      end else if (write && (write_sel.kind == REG_TD_SEQ)
                   && (td_index == TMPL_W'(unsigned'(tmpl)))) begin
        tmpl_seq[tmpl] <= merge(tmpl_seq[tmpl], wdata, wstrb);
      end else if (tmpl_seq_inc[tmpl]) begin
        tmpl_seq[tmpl] <= tmpl_seq[tmpl] + 1'b1;
      end
    end
  end

  // template RAM staging and command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_data   <= '0;
      tr_busy   <= 1'b0;
      tr_read   <= 1'b0;
      tr_target <= '0;
    end else begin
      if (tr_busy && tram_rsp.done) begin
        tr_busy <= 1'b0;
        if (tr_read) begin
          tr_data <= words_t'(tram_rsp.data);
        end
      end
      if (write && !tr_busy && (write_sel.kind == REG_TR_DATA)) begin
        tr_data[write_sel.index[1:0]] <= merge(tr_data[write_sel.index[1:0]], wdata, wstrb);
      end
      if (tr_start) begin
        tr_busy   <= 1'b1;
        tr_read   <= !wdata[8];
        tr_target <= tr_tmpl;
      end
    end
  end

  always_comb begin
    tram_cmd       = '0;
    tram_cmd.valid = tr_start;
    tram_cmd.write = wdata[8];
    tram_cmd.tmpl  = tr_tmpl;
    tram_cmd.line  = wdata[3:0];
    tram_cmd.data  = 128'(tr_data);
  end

  // trigger table staging and command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tt_data  <= '0;
      tt_busy  <= 1'b0;
      tt_read  <= 1'b0;
      tt_rdata <= '0;
      tt_rarm  <= 1'b0;
    end else begin
      if (tt_busy && tt_rsp.done) begin
        tt_busy <= 1'b0;
        if (tt_read) begin
          tt_rdata <= words_t'(tt_rsp.entry) & TT_WORDS_MASK;
          tt_rarm  <= tt_rsp.arm;
        end
      end
      if (write && !tt_busy && (write_sel.kind == REG_TT_DATA)) begin
        tt_data[write_sel.index[1:0]] <= merge(tt_data[write_sel.index[1:0]], wdata, wstrb) &
            ((write_sel.index[1:0] == 2'd3) ? TT_DATA3_MASK : '1);
      end
      if (tt_start) begin
        tt_busy <= 1'b1;
        tt_read <= (tt_op == TT_READ);
      end
    end
  end

  always_comb begin
    tt_cmd       = '0;
    tt_cmd.valid = tt_start;
    tt_cmd.op    = tt_op;
    tt_cmd.set   = wdata[SET_W-1:0];
    tt_cmd.way   = wdata[12+:WAY_W];
    tt_cmd.entry = af_entry_t'(tt_data);
  end

  // read words of this block, zero for every other register
  always_comb begin
    read_word = '0;
    case (read_kind)
      REG_TD_CTRL: begin
        read_word = {7'd0, desc[read_tmpl].length, 15'd0, desc[read_tmpl].enable};
      end
      REG_TD_HDR: read_word = {16'd0, desc[read_tmpl].udp_off, desc[read_tmpl].ip_off};
      REG_TD_PATCH: begin
        read_word = {
          27'd0,
          desc[read_tmpl].patch_seq,
          desc[read_tmpl].patch_ipid,
          desc[read_tmpl].patch_instr,
          desc[read_tmpl].patch_qty,
          desc[read_tmpl].patch_price
        };
      end
      REG_TD_OFFSETS: begin
        read_word = {
          desc[read_tmpl].seq_off,
          desc[read_tmpl].instr_off,
          desc[read_tmpl].qty_off,
          desc[read_tmpl].price_off
        };
      end
      REG_TD_SEQ: read_word = tmpl_seq[read_tmpl];
      REG_TD_STATUS: read_word = DATA_W'(tmpl_in_use[read_tmpl]);
      REG_TR_DATA: read_word = tr_data[read_slot];
      REG_TT_DATA: read_word = tt_data[read_slot];
      REG_TT_RDATA: read_word = tt_rdata[read_slot];
      REG_TT_RARM: read_word = DATA_W'(tt_rarm);
      default: read_word = '0;
    endcase
  end

  // command pulses and busy bits
  a_tt_cmd_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tt_cmd.valid |=> !tt_cmd.valid)
  else $error("af_regs_tmpl: table command longer than one cycle");

  a_tram_cmd_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tram_cmd.valid |=> !tram_cmd.valid)
  else $error("af_regs_tmpl: template RAM command longer than one cycle");

  a_tt_cmd_busy :
  assert property (@(posedge clk) disable iff (!rst_n) tt_cmd.valid |-> !tt_busy ##1 tt_busy)
  else $error("af_regs_tmpl: table command while busy, or busy not set after it");

  a_tram_cmd_busy :
  assert property (@(posedge clk) disable iff (!rst_n) tram_cmd.valid |-> !tr_busy ##1 tr_busy)
  else $error("af_regs_tmpl: template RAM command while busy, or busy not set after it");

  a_tt_busy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tt_cmd.valid |-> ##[1:TT_BUSY_CYCLES] !tt_busy)
  else $error("af_regs_tmpl: TT_BUSY held longer than the register map allows");

  a_tr_busy_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    tram_cmd.valid |-> ##[1:TR_BUSY_CYCLES] !tr_busy)
  else $error("af_regs_tmpl: TR_BUSY held longer than the register map allows");

  // held descriptor lengths stay legal
  for (genvar tmpl = 0; tmpl < NUM_TMPL; tmpl++) begin : g_length_check
    a_length_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        (desc[tmpl].length >= TD_LENGTH_MIN) && (desc[tmpl].length <= TD_LENGTH_MAX))
    else $error("af_regs_tmpl: template length out of range");
  end

endmodule
