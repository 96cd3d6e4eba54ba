// Reference model of the trigger table, at the level of table operations
package tt_model_pkg;
  import af_pkg::*;

  typedef enum int {
    OUT_NONE,
    OUT_FIRE,
    OUT_TRIG_BAD,
    OUT_QUEUE_FULL
  } outcome_e;

  typedef struct {
    bit pre_valid;
    bit [TMPL_W-1:0] pre_tmpl;
    outcome_e outcome;
    af_fire_t fire;
  } result_t;

  // set of an instrument ID, as software places it
  function automatic logic [SET_W-1:0] set_of(logic [31:0] instr);
    return instr[9:0] ^ instr[19:10] ^ instr[29:20] ^ {8'd0, instr[31:30]};
  endfunction

  // an ID in the given set, from any 32 random bits
  function automatic logic [31:0] instr_in_set(logic [SET_W-1:0] set, logic [31:0] bits);
    logic [31:0] instr;
    instr = bits;
    instr[9:0] = set ^ bits[19:10] ^ bits[29:20] ^ {8'd0, bits[31:30]};
    return instr;
  endfunction

  class tt_model;
    af_entry_t entry[TABLE_SETS][TABLE_WAYS];
    bit armed[TABLE_SETS][TABLE_WAYS];

    function new();
      reset();
    endfunction

    function void reset();
      for (int set = 0; set < TABLE_SETS; set++) begin
        for (int way = 0; way < TABLE_WAYS; way++) begin
          entry[set][way] = '0;
          armed[set][way] = 1'b0;
        end
      end
    endfunction

    // one host command, applied whole
    function void command(af_tt_op_e op, int set, int way, af_entry_t data);
      case (op)
        TT_WRITE_ARM: begin
          entry[set][way] = data;
          armed[set][way] = 1'b1;
        end
        TT_WRITE_KEEP: entry[set][way] = data;
        TT_WRITE_DISARM: begin
          entry[set][way] = data;
          armed[set][way] = 1'b0;
        end
        TT_ARM: armed[set][way] = 1'b1;
        TT_DISARM: armed[set][way] = 1'b0;
        default: ;
      endcase
    endfunction

    // One lookup. live and cfg are the values of the compare cycle; vstate, vbc and queue_full
    // those of the fire cycle.
    function result_t lookup(af_lookup_t lk, af_rx_live_t live, af_dp_cfg_t cfg,
                             logic [NUM_FIDS-1:0][1:0] vstate, af_vbc_t vbc, bit queue_full);
      result_t res;
      int hit_way;
      af_entry_t hit;
      bit price_ok;
      bit qty_ok;
      bit rest_known;
      int rest;
      int frame_bytes;
      bit bad;

      res.pre_valid = 1'b0;
      res.pre_tmpl = '0;
      res.outcome = OUT_NONE;
      res.fire = '0;
      hit_way = -1;
      for (int way = TABLE_WAYS - 1; way >= 0; way--) begin
        if (entry[lk.set][way].valid && (entry[lk.set][way].instr == lk.instr)) begin
          hit_way = way;
        end
      end
      if (hit_way < 0) begin
        return res;
      end
      hit = entry[lk.set][hit_way];

      if (hit.sense) begin
        price_ok = (longint'(lk.price) >= longint'(hit.threshold));
      end else begin
        price_ok = (longint'(lk.price) <= longint'(hit.threshold));
      end
      qty_ok = (longint'(lk.qty) >= longint'(hit.qty));
      if (!price_ok || !qty_ok || !cfg.desc[hit.tmpl].enable) begin
        return res;
      end
      res.pre_valid = 1'b1;
      res.pre_tmpl = hit.tmpl;

      // R is zero once the trigger frame has ended
      rest_known = 1'b1;
      rest = 0;
      if (live.open && (live.fid == lk.fid)) begin
        rest_known = live.known;
        rest = int'(live.remain);
      end
      frame_bytes = 8 + int'(cfg.desc[hit.tmpl].length);

      if (!armed[lk.set][hit_way]) begin
        return res;
      end
      bad = (vstate[lk.fid] == 2'(VS_FAIL)) || (vbc.valid && !vbc.pass && (vbc.fid == lk.fid));
      if (bad) begin
        res.outcome = OUT_TRIG_BAD;
      end else if (queue_full) begin
        res.outcome = OUT_QUEUE_FULL;
      end else begin
        res.outcome = OUT_FIRE;
        armed[lk.set][hit_way] = 1'b0;
        res.fire.valid = 1'b1;
        res.fire.fid = lk.fid;
        res.fire.tmpl = hit.tmpl;
        res.fire.instr = lk.instr;
        res.fire.price = lk.price;
        res.fire.qty = 32'(hit.qty);
        res.fire.stamp = lk.stamp;
        res.fire.start_ok = rest_known && (rest + int'(cfg.margin) <= frame_bytes);
      end
      return res;
    endfunction
  endclass

endpackage
