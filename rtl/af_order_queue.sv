// Order queue and start rule
//
// Fired orders wait here in fire order until their last block has been sent. Each entry copies
// its trigger frame's verdict state at write and follows the broadcasts for its frame ID, and the
// commit stage reads that state in place. The oldest entry not started is the head, which starts
// under the margin rule or on pass and is cancelled once it holds fail. Cancels free entries out
// of ring order, so an age matrix keeps the fire order.
module af_order_queue
  import af_pkg::*;
#(
    parameter type cfg_t = af_pkg::af_dp_cfg_t,
    parameter type fire_t = af_pkg::af_fire_t,
    parameter type vbc_t = af_pkg::af_vbc_t,
    parameter type parse_evt_t = af_pkg::af_parse_evt_t,
    parameter type live_t = af_pkg::af_rx_live_t,
    parameter type order_t = af_pkg::af_order_t,
    parameter type events_t = af_pkg::af_events_t,
    localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  cfg_t                                      cfg,
    input  fire_t                                     fire,
    input  vbc_t                                      vbc,
    input  logic       [   NUM_FIDS-1:0][        1:0] vstate,
    input  parse_evt_t                                parse_evt,
    input  live_t                                     live,
    output logic                                      full,
    output logic       [    COUNT_W-1:0]              count,
    output logic                                      head_valid,
    output order_t                                    head_order,
    output logic       [     QIDX_W-1:0]              head_idx,
    output logic                                      head_start_ok,
    output logic       [     QIDX_W-1:0]              fire_idx,
    output logic                                      fire_pass,
    input  logic                                      order_start,
    input  logic                                      order_start_fire,
    input  logic                                      order_done,
    input  logic       [     QIDX_W-1:0]              order_done_idx,
    output logic       [QUEUE_DEPTH-1:0][        1:0] qstate,
    output logic       [   NUM_TMPL-1:0][COUNT_W-1:0] tmpl_in_use,
    output events_t                                   events
);

  localparam int unsigned SUM_W = LEN_W + 1;
  localparam logic [SUM_W-1:0] PREAMBLE_BYTES = SUM_W'(8);
  localparam logic [COUNT_W-1:0] DEPTH_COUNT = COUNT_W'(QUEUE_DEPTH);

  typedef logic [QUEUE_DEPTH-1:0] entry_mask_t;

  // entry storage
  order_t entry_q[QUEUE_DEPTH];
  af_vstate_e [QUEUE_DEPTH-1:0] state_q;
  entry_mask_t held_q;
  entry_mask_t started_q;
  entry_mask_t rule_ok_q;
  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] older_q;
  logic [LEN_W-1:0] margin_q;

  entry_mask_t fire_mask;
  entry_mask_t unstarted;
  entry_mask_t head_sel;
  entry_mask_t start_mask;
  entry_mask_t drop_mask;
  entry_mask_t done_mask;
  entry_mask_t rule_ok;
  entry_mask_t held_d;
  entry_mask_t started_d;
  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] older_d;
  af_vstate_e state_now[QUEUE_DEPTH];
  af_vstate_e state_d[QUEUE_DEPTH];
  af_vstate_e fire_state;
  logic fire_found;
  order_t fire_order;
  logic [1:0] head_state;
  logic head_fail;
  logic head_pass;
  logic head_rule_ok;
  logic head_drop;
  logic margin_stable;
  logic [SUM_W-1:0] live_sum;
  logic [QUEUE_DEPTH-1:0][SUM_W-1:0] frame_bytes;

  // verdict follow, with the same-cycle broadcast passed through
  always_comb begin
    for (int unsigned entry = 0; entry < QUEUE_DEPTH; entry++) begin
      state_now[entry] = state_q[entry];
      if ((state_q[entry] == VS_PENDING) && vbc.valid && (vbc.fid == entry_q[entry].fid)) begin
        state_now[entry] = vbc.pass ? VS_PASS : VS_FAIL;
      end

      // A broadcast in the cycle of a reallocation is the old frame's own verdict, because the new
      // frame cannot have one yet, so it is taken before the forced fail.
      state_d[entry] = state_now[entry];
      if ((state_now[entry] == VS_PENDING) && parse_evt.alloc
          && (parse_evt.alloc_id == entry_q[entry].fid)) begin
        state_d[entry] = VS_FAIL;
      end

      qstate[entry] = held_q[entry] ? state_now[entry] : VS_FREE;
    end
  end

  // state of the order being written
  always_comb begin
    fire_state = af_vstate_e'(vstate[fire.fid]);
    if ((fire_state == VS_PENDING) && vbc.valid && (vbc.fid == fire.fid)) begin
      fire_state = vbc.pass ? VS_PASS : VS_FAIL;
    end
    if ((fire_state == VS_PENDING) && parse_evt.alloc && (parse_evt.alloc_id == fire.fid)) begin
      fire_state = VS_FAIL;
    end

    // a frame ID with no frame behind it can never pass
    if (fire_state == VS_FREE) begin
      fire_state = VS_FAIL;
    end
  end

  // A trigger frame that has already passed lets its order start at the fire, whatever the margin.
  assign fire_pass = fire.valid && (fire_state == VS_PASS);

  always_comb begin
    fire_order.fid   = fire.fid;
    fire_order.tmpl  = fire.tmpl;
    fire_order.instr = fire.instr;
    fire_order.price = fire.price;
    fire_order.qty   = fire.qty;
    fire_order.stamp = fire.stamp;
    fire_order.desc  = cfg.desc[fire.tmpl];
  end

  // write slot, the lowest free entry
  always_comb begin
    fire_idx   = '0;
    fire_found = 1'b0;
    for (int unsigned entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (!held_q[entry] && !fire_found) begin
        fire_idx   = QIDX_W'(entry);
        fire_found = 1'b1;
      end
    end
  end

  always_comb begin
    fire_mask = '0;
    fire_mask[fire_idx] = fire.valid;
  end

  // head, the oldest entry not started
  assign unstarted = held_q & ~started_q;

  always_comb begin
    for (int unsigned entry = 0; entry < QUEUE_DEPTH; entry++) begin
      head_sel[entry] = unstarted[entry];
      for (int unsigned other = 0; other < QUEUE_DEPTH; other++) begin
        if ((other != entry) && unstarted[other] && older_q[other][entry]) begin
          head_sel[entry] = 1'b0;
        end
      end
    end
  end

  // The head reads its next state, so a reallocated frame ID cancels it at once rather than
  // letting it start against the new frame's byte count.
  always_comb begin
    head_idx   = '0;
    head_order = '0;
    head_state = '0;
    for (int unsigned entry = 0; entry < QUEUE_DEPTH; entry++) begin
      head_idx   = head_idx | (head_sel[entry] ? QIDX_W'(entry) : '0);
      head_order = head_order | (head_sel[entry] ? entry_q[entry] : order_t'('0));
      head_state = head_state | (head_sel[entry] ? state_d[entry] : '0);
    end
  end

  assign head_valid = |unstarted;
  assign head_fail  = (head_state == VS_FAIL);
  assign head_pass  = (head_state == VS_PASS);

  // The margin rule is registered per entry. A stale result only starts an order late, because R
  // never rises for an open frame, and a margin write holds the rule off for a cycle so that a
  // raised M is never missed.
  assign live_sum   = SUM_W'(live.remain) + SUM_W'(cfg.margin);

  always_comb begin
    for (int unsigned entry = 0; entry < QUEUE_DEPTH; entry++) begin
      frame_bytes[entry] = SUM_W'(entry_q[entry].desc.length) + PREAMBLE_BYTES;
      if (live.open && (live.fid == entry_q[entry].fid)) begin
        rule_ok[entry] = live.known && (live_sum <= frame_bytes[entry]);
      end else begin
        rule_ok[entry] = (SUM_W'(cfg.margin) <= frame_bytes[entry]);
      end
    end
  end

  assign margin_stable = (cfg.margin == margin_q);
  assign head_rule_ok = |(head_sel & rule_ok_q) && margin_stable;
  assign head_start_ok = head_valid && cfg.enable && !head_fail && (head_pass || head_rule_ok);

  // Cancels leave one at a time from the head, so each one counts. Clearing ENABLE also fails
  // every order not yet started, so they are all cancelled even if ENABLE comes back at once.
  assign head_drop = head_valid && (head_fail || !cfg.enable);

  // entry flags and age
  always_comb begin
    start_mask = order_start ? head_sel : '0;
    drop_mask = head_drop ? head_sel : '0;
    done_mask = '0;
    done_mask[order_done_idx] = order_done;

    held_d = (held_q & ~drop_mask & ~done_mask) | fire_mask;
    started_d = ((started_q | start_mask) & ~done_mask & ~fire_mask)
        | (order_start_fire ? fire_mask : '0);

    older_d = older_q;
    for (int unsigned entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (fire_mask[entry]) begin
        for (int unsigned other = 0; other < QUEUE_DEPTH; other++) begin
          older_d[entry][other] = 1'b0;
          older_d[other][entry] = (other != entry);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      started_q <= '0;
      rule_ok_q <= '0;
      older_q <= '0;
      margin_q <= '0;
      for (int unsigned entry = 0; entry < QUEUE_DEPTH; entry++) begin
        state_q[entry] <= VS_FREE;
      end
    end else begin
      held_q <= held_d;
      started_q <= started_d;
      rule_ok_q <= held_q & rule_ok;
      older_q <= older_d;
      margin_q <= cfg.margin;
      for (int unsigned entry = 0; entry < QUEUE_DEPTH; entry++) begin
        if (fire_mask[entry]) begin
          state_q[entry] <= (cfg.enable || order_start_fire) ? fire_state : VS_FAIL;
        end else if (!cfg.enable && held_q[entry] && !started_q[entry]) begin
          state_q[entry] <= VS_FAIL;
        end else begin
          state_q[entry] <= state_d[entry];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fire.valid) begin
      entry_q[fire_idx] <= fire_order;
    end
  end

  // occupancy
  always_comb begin
    count = '0;
    for (int unsigned entry = 0; entry < QUEUE_DEPTH; entry++) begin
      count = count + COUNT_W'(held_q[entry]);
    end
  end

  assign full = (count + COUNT_W'(fire.valid)) >= DEPTH_COUNT;

  // The fire register counts here already, so a template disabled in the fire cycle reads busy.
  always_comb begin
    for (int unsigned tmpl = 0; tmpl < NUM_TMPL; tmpl++) begin
      tmpl_in_use[tmpl] = COUNT_W'(fire.valid && (fire.tmpl == TMPL_W'(tmpl)));
      for (int unsigned entry = 0; entry < QUEUE_DEPTH; entry++) begin
        tmpl_in_use[tmpl] = tmpl_in_use[tmpl]
            + COUNT_W'(held_q[entry] && (entry_q[entry].tmpl == TMPL_W'(tmpl)));
      end
    end
  end

  always_comb begin
    events = '0;
    events[CNT_CANCEL] = head_drop;
  end

  // checks
  entry_mask_t chk_flight;
  logic chk_age_ok;
  logic [QIDX_W-1:0] chk_order_idx[QUEUE_DEPTH];
  logic [QIDX_W-1:0] chk_push_ptr;
  logic [QIDX_W-1:0] chk_pop_ptr;

  live_t chk_live_q;
  af_vstate_e [QUEUE_DEPTH-1:0] chk_state_q;
  entry_mask_t chk_final_q;

  assign chk_flight = held_q & started_q;

  // previous cycle, for the checks on live and on final verdicts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_live_q  <= '0;
      chk_state_q <= '0;
      chk_final_q <= '0;
    end else begin
      chk_live_q  <= live;
      chk_state_q <= state_q;
      for (int unsigned entry = 0; entry < QUEUE_DEPTH; entry++) begin
        chk_final_q[entry] <= held_q[entry] && !fire_mask[entry]
            && ((state_q[entry] == VS_PASS) || (state_q[entry] == VS_FAIL))
            && (cfg.enable || started_q[entry]);
      end
    end
  end

  always_comb begin
    chk_age_ok = 1'b1;
    for (int unsigned entry = 0; entry < QUEUE_DEPTH; entry++) begin
      for (int unsigned other = 0; other < QUEUE_DEPTH; other++) begin
        if (chk_flight[entry] && unstarted[other] && !older_q[entry][other]) begin
          chk_age_ok = 1'b0;
        end
      end
    end
  end

  // started indices in start order, to check the done order against
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_push_ptr <= '0;
      chk_pop_ptr  <= '0;
      for (int unsigned entry = 0; entry < QUEUE_DEPTH; entry++) begin
        chk_order_idx[entry] <= '0;
      end
    end else begin
      if (order_start || order_start_fire) begin
        chk_order_idx[chk_push_ptr] <= order_start ? head_idx : fire_idx;
        chk_push_ptr <= chk_push_ptr + 1'b1;
      end
      if (order_done) begin
        chk_pop_ptr <= chk_pop_ptr + 1'b1;
      end
    end
  end

  a_start_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) order_start |-> head_start_ok)
  else $error("af_order_queue: order_start without a startable head");

  a_one_head :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> $onehot(head_sel))
  else $error("af_order_queue: waiting entries without exactly one oldest");

  a_fast_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    order_start_fire |-> fire.valid && !head_valid && !order_start)
  else $error("af_order_queue: order_start_fire without a fire or behind a queued order");

  a_fire_room :
  assert property (@(posedge clk) disable iff (!rst_n) fire.valid |-> !(&held_q))
  else $error("af_order_queue: fire into a full queue");

  a_fire_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    fire.valid |-> (af_vstate_e'(vstate[fire.fid]) != VS_FREE))
  else $error("af_order_queue: fire for a frame ID with no frame");

  a_done_started :
  assert property (@(posedge clk) disable iff (!rst_n) order_done |-> chk_flight[order_done_idx])
  else $error("af_order_queue: order_done for an entry not started");

  a_done_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    order_done |-> (order_done_idx == chk_order_idx[chk_pop_ptr]))
  else $error("af_order_queue: order_done out of start order");

  a_start_order :
  assert property (@(posedge clk) disable iff (!rst_n) chk_age_ok)
  else $error("af_order_queue: a started entry is younger than a waiting one");

  a_no_drop_started :
  assert property (@(posedge clk) disable iff (!rst_n) head_drop |-> !order_start)
  else $error("af_order_queue: head started and dropped together");

  a_live_falls :
  assert property (@(posedge clk) disable iff (!rst_n)
    live.open && chk_live_q.open && chk_live_q.known && (live.fid == chk_live_q.fid)
    |-> live.known && (live.remain <= chk_live_q.remain))
  else $error("af_order_queue: remaining bytes rose for an open frame");

  for (genvar entry = 0; entry < QUEUE_DEPTH; entry++) begin : g_entry_checks
    a_verdict_final :
    assert property (@(posedge clk) disable iff (!rst_n)
      chk_final_q[entry] |-> (state_q[entry] == chk_state_q[entry]))
    else $error("af_order_queue: a final verdict changed");

    a_held_state :
    assert property (@(posedge clk) disable iff (!rst_n)
      held_q[entry] |-> (state_q[entry] != VS_FREE))
    else $error("af_order_queue: held entry without a verdict state");
  end

endmodule
