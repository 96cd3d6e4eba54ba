// Order queue and commit point with free neighbours, for the kill invariant proofs
module af_kill_formal
  import af_pkg::*;
#(
    parameter bit CHECK_COMMIT = 1'b1,
    parameter bit CHECK_ORIGIN = 1'b1,
    parameter bit CHECK_QUEUE = 1'b1,
    parameter bit CHECK_SENT = 1'b1,
    parameter bit COVER = 1'b1,
    localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // free neighbours
    input af_dp_cfg_t                        cfg,
    input af_fire_t                          fire,
    input af_vbc_t                           vbc,
    input logic          [NUM_FIDS-1:0][1:0] vstate,
    input af_parse_evt_t                     parse_evt,
    input af_rx_live_t                       live,
    input logic                              order_start,
    input logic                              order_start_fire,
    input af_txblk_t     [   SLOTS-1:0]      in_blk,
    input logic          [  TAKE_W-1:0]      out_take,

    // seen by a simulation driver
    output logic                             full,
    output logic      [    COUNT_W-1:0]      count,
    output logic                             head_valid,
    output logic      [     QIDX_W-1:0]      head_idx,
    output logic                             head_start_ok,
    output logic                             fire_passed,
    output logic      [     QIDX_W-1:0]      fire_idx,
    output logic      [QUEUE_DEPTH-1:0][1:0] qstate,
    output logic                             order_done,
    output af_txblk_t [      SLOTS-1:0]      out_blk
);

  typedef logic [QUEUE_DEPTH-1:0] entry_mask_t;

  // units under proof
  af_order_t head_order;
  logic [QIDX_W-1:0] order_done_idx;
  logic [NUM_TMPL-1:0][COUNT_W-1:0] tmpl_in_use;
  af_events_t queue_events;
  af_events_t commit_events;
  logic [TAKE_W-1:0] in_take;

  // The prover reads the units on their own and sees their unpacked slot ports flattened, slot 0
  // in the high bits.
`ifdef FORMAL
  logic [SLOTS-1:0][$bits(af_txblk_t)-1:0] commit_in;
  logic [SLOTS-1:0][$bits(af_txblk_t)-1:0] commit_out;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      commit_in[SLOTS-1-slot] = in_blk[slot];
      out_blk[slot] = commit_out[SLOTS-1-slot];
    end
  end
`else
  af_txblk_t commit_in [SLOTS];
  af_txblk_t commit_out[SLOTS];

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      commit_in[slot] = in_blk[slot];
      out_blk[slot]   = commit_out[slot];
    end
  end
`endif

  af_order_queue u_order_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .fire            (fire),
      .vbc             (vbc),
      .vstate          (vstate),
      .parse_evt       (parse_evt),
      .live            (live),
      .full            (full),
      .count           (count),
      .head_valid      (head_valid),
      .head_order      (head_order),
      .head_idx        (head_idx),
      .head_start_ok   (head_start_ok),
      .fire_idx        (fire_idx),
      .fire_pass       (fire_passed),
      .order_start     (order_start),
      .order_start_fire(order_start_fire),
      .order_done      (order_done),
      .order_done_idx  (order_done_idx),
      .qstate          (qstate),
      .tmpl_in_use     (tmpl_in_use),
      .events          (queue_events)
  );

  af_tx_commit u_tx_commit (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_blk        (commit_in),
      .in_take       (in_take),
      .out_blk       (commit_out),
      .out_take      (out_take),
      .qstate        (qstate),
      .order_done    (order_done),
      .order_done_idx(order_done_idx),
      .events        (commit_events)
  );

  logic cancel;
  logic [SLOTS-1:0] taken;
  logic [SLOTS-1:0] order_taken;

  assign cancel = queue_events[CNT_CANCEL];
  assign taken[0] = in_blk[0].valid && (out_take != '0);
  assign taken[1] = in_blk[1].valid && (out_take == TAKE_W'(2'd2));
  assign order_taken[0] = taken[0] && in_blk[0].order;
  assign order_taken[1] = taken[1] && in_blk[1].order;

  // reset in the first cycle
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  always_comb begin
    if (first) begin
      assume (!rst_n);
    end
  end

  // Verdicts received per frame ID since its last allocation. A broadcast in the cycle of an
  // allocation of the same ID still counts for the old frame, because the verdict table registers
  // its broadcast and the new frame cannot have a verdict yet.
  logic [NUM_FIDS-1:0] id_alloc;
  logic [NUM_FIDS-1:0] id_pass_now;
  logic [NUM_FIDS-1:0] id_fail_now;
  logic [NUM_FIDS-1:0] id_heard;
  logic [NUM_FIDS-1:0] id_passed_q;
  logic [NUM_FIDS-1:0] id_failed_q;

  always_comb begin
    for (int unsigned id = 0; id < NUM_FIDS; id++) begin
      id_alloc[id] = parse_evt.alloc && (parse_evt.alloc_id == FID_W'(id));
      id_pass_now[id] = id_passed_q[id] || (vbc.valid && vbc.pass && (vbc.fid == FID_W'(id)));
      id_fail_now[id] = id_failed_q[id] || (vbc.valid && !vbc.pass && (vbc.fid == FID_W'(id)));
      id_heard[id] = id_pass_now[id] || id_fail_now[id];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_passed_q <= '0;
      id_failed_q <= '0;
    end else begin
      id_passed_q <= id_pass_now & ~id_alloc;
      id_failed_q <= id_fail_now & ~id_alloc;
    end
  end

  // Each entry's frame ID and flags. An entry has passed when a pass reached it first, and has
  // failed when a fail broadcast or a reallocation of its ID did.
  logic [QUEUE_DEPTH-1:0][FID_W-1:0] entry_fid_q;
  entry_mask_t entry_live_q;
  entry_mask_t entry_started_q;
  entry_mask_t entry_passed_q;
  entry_mask_t entry_failed_q;
  entry_mask_t entry_cancelled_q;
  entry_mask_t entry_pass_now;
  entry_mask_t entry_failed_now;
  entry_mask_t entry_cut_now;
  entry_mask_t fire_mask;
  entry_mask_t start_mask;
  entry_mask_t cancel_mask;
  entry_mask_t done_mask;
  logic fire_pass;
  logic fire_failed;

  always_comb begin
    for (int unsigned entry = 0; entry < QUEUE_DEPTH; entry++) begin
      logic own_bc;
      logic own_alloc;

      own_bc = vbc.valid && (vbc.fid == entry_fid_q[entry]);
      own_alloc = parse_evt.alloc && (parse_evt.alloc_id == entry_fid_q[entry]);
      entry_pass_now[entry] = entry_passed_q[entry]
          || (!entry_failed_q[entry] && own_bc && vbc.pass);
      entry_cut_now[entry] = !entry_pass_now[entry] && own_alloc;
      entry_failed_now[entry] = entry_failed_q[entry] || entry_cut_now[entry]
          || (!entry_pass_now[entry] && own_bc && !vbc.pass);
    end

    fire_pass = id_pass_now[fire.fid];
    fire_failed = !fire_pass && (id_fail_now[fire.fid] || id_alloc[fire.fid]);

    fire_mask = '0;
    fire_mask[fire_idx] = fire.valid;
    start_mask = '0;
    start_mask[head_idx] = order_start;
    start_mask[fire_idx] = start_mask[fire_idx] || order_start_fire;
    cancel_mask = '0;
    cancel_mask[head_idx] = cancel;
    done_mask = '0;
    done_mask[order_done_idx] = order_done;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_fid_q <= '0;
      entry_live_q <= '0;
      entry_started_q <= '0;
      entry_passed_q <= '0;
      entry_failed_q <= '0;
      entry_cancelled_q <= '0;
    end else begin
      entry_live_q <= (entry_live_q & ~cancel_mask & ~done_mask) | fire_mask;
      entry_started_q <= ((entry_started_q | start_mask) & ~done_mask & ~fire_mask)
          | (start_mask & fire_mask);
      entry_cancelled_q <= (entry_cancelled_q | cancel_mask) & ~fire_mask;
      for (int unsigned entry = 0; entry < QUEUE_DEPTH; entry++) begin
        if (fire_mask[entry]) begin
          entry_fid_q[entry] <= fire.fid;
          entry_passed_q[entry] <= fire_pass;
          entry_failed_q[entry] <= fire_failed;
        end else begin
          entry_passed_q[entry] <= entry_pass_now[entry];
          entry_failed_q[entry] <= entry_failed_now[entry];
        end
      end
    end
  end

  // fire order of every pair of entries, row fired before column
  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] before_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      before_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < QUEUE_DEPTH; entry++) begin
        if (fire_mask[entry]) begin
          for (int unsigned other = 0; other < QUEUE_DEPTH; other++) begin
            before_q[other][entry] <= (other != entry);
            before_q[entry][other] <= 1'b0;
          end
        end
      end
    end
  end

  // Orders the framer has started and not finished, and the one whose blocks are passing now, as
  // seen before each slot of the cycle.
  entry_mask_t sent_open_q;
  logic current_q;
  logic [QIDX_W-1:0] current_idx_q;
  logic commit_pass_q;
  entry_mask_t sent_done_mask;
  logic [SLOTS:0] current;
  logic [SLOTS:0][QIDX_W-1:0] current_idx;
  logic [SLOTS:0] commit_pass;

  always_comb begin
    sent_done_mask = '0;
    current[0] = current_q;
    current_idx[0] = current_idx_q;
    commit_pass[0] = commit_pass_q;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      current[slot+1] = current[slot];
      current_idx[slot+1] = current_idx[slot];
      commit_pass[slot+1] = commit_pass[slot];
      if (order_taken[slot]) begin
        sent_done_mask[in_blk[slot].qidx] = sent_done_mask[in_blk[slot].qidx] || in_blk[slot].last;
        current[slot+1] = !in_blk[slot].last;
        current_idx[slot+1] = in_blk[slot].qidx;
        if (in_blk[slot].last) begin
          commit_pass[slot+1] = 1'b0;
        end else if (in_blk[slot].commit) begin
          commit_pass[slot+1] = entry_pass_now[in_blk[slot].qidx];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_open_q <= '0;
      current_q <= 1'b0;
      current_idx_q <= '0;
      commit_pass_q <= 1'b0;
    end else begin
      sent_open_q <= (sent_open_q & ~sent_done_mask) | start_mask;
      current_q <= current[SLOTS];
      current_idx_q <= current_idx[SLOTS];
      commit_pass_q <= commit_pass[SLOTS];
    end
  end

  // verdict table guarantees
  for (genvar id = 0; id < NUM_FIDS; id++) begin : g_verdict
    m_pass_state :
    assume property (@(posedge clk)
        !rst_n || (af_vstate_e'(vstate[id]) != VS_PASS) || id_pass_now[id]);

    m_pending_state :
    assume property (@(posedge clk)
        !rst_n || (af_vstate_e'(vstate[id]) != VS_PENDING) || !id_heard[id]);
  end

  // the trigger table fires only after seeing room
  logic full_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q <= 1'b0;
    end else begin
      full_q <= full;
    end
  end

  m_fire_room :
  assume property (@(posedge clk) !rst_n || !fire.valid || !full_q);

  // TX framer guarantees
  logic [SLOTS-1:0] term_type;
  logic take_ok;
  logic block_open;
  logic block_current;
  logic term_ok;
  logic one_end;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      term_type[slot] = (in_blk[slot].block[1:0] == SYNC_CTRL) && (in_blk[slot].block[9:2] inside {
          BT_T0, BT_T1, BT_T2, BT_T3, BT_T4, BT_T5, BT_T6, BT_T7});
    end
  end

  // the taker takes only valid blocks, slot 0 first, and slot 1 is valid only with slot 0
  assign take_ok = (out_take <= TAKE_W'(2'd2)) && (!in_blk[1].valid || in_blk[0].valid)
      && ((out_take == '0) || in_blk[0].valid) && ((out_take != TAKE_W'(2'd2)) || in_blk[1].valid);

  // Slot 1 cannot belong to an order whose last block is in slot 0 of the same cycle.
  assign block_open = (!order_taken[0] || sent_open_q[in_blk[0].qidx])
      && (!order_taken[1] || (sent_open_q[in_blk[1].qidx]
      && !(order_taken[0] && in_blk[0].last && (in_blk[0].qidx == in_blk[1].qidx))));
  assign block_current = (!order_taken[0] || !current[0] || (in_blk[0].qidx == current_idx[0]))
      && (!order_taken[1] || !current[1] || (in_blk[1].qidx == current_idx[1]));
  assign term_ok = (!(order_taken[0] && in_blk[0].term) || term_type[0])
      && (!(order_taken[1] && in_blk[1].term) || term_type[1]);
  assign one_end = !(order_taken[0] && in_blk[0].last && order_taken[1] && in_blk[1].last);

  m_start :
  assume property (@(posedge clk)
      !rst_n || !order_start || (head_valid && head_start_ok && !order_start_fire));

  m_fast_start :
  assume property (@(posedge clk)
      !rst_n || !order_start_fire
      || (fire.valid && (fire.start_ok || fire_passed) && cfg.enable && !head_valid));

  m_take :
  assume property (@(posedge clk) !rst_n || take_ok);

  m_block_open :
  assume property (@(posedge clk) !rst_n || block_open);

  m_block_current :
  assume property (@(posedge clk) !rst_n || block_current);

  m_term_type :
  assume property (@(posedge clk) !rst_n || term_ok);

  m_one_end :
  assume property (@(posedge clk) !rst_n || one_end);

  // commit rule, per slot
  logic [SLOTS-1:0] good_term;
  logic [SLOTS-1:0] good_fcs;
  logic [SLOTS-1:0] pass_known;
  logic [SLOTS-1:0] pass_sent;
  logic [SLOTS-1:0] good_term_ok;
  logic [SLOTS-1:0] good_fcs_ok;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      pass_known[slot] = in_blk[slot].commit ? entry_pass_now[in_blk[slot].qidx] : commit_pass[slot];
      good_term[slot] = order_taken[slot] && in_blk[slot].term
          && (out_blk[slot].block == in_blk[slot].block);
      good_fcs[slot] = order_taken[slot] && (in_blk[slot].fcs_mask != '0)
          && (out_blk[slot].block == in_blk[slot].block);
      pass_sent[slot] = !taken[slot] || (in_blk[slot].order && !pass_known[slot])
          || (out_blk[slot] == in_blk[slot]);
      good_term_ok[slot] = !good_term[slot] || pass_known[slot];
      good_fcs_ok[slot] = !good_fcs[slot] || pass_known[slot];
    end
  end

  // origin and queue order
  logic start_held;
  logic start_ok;
  logic fire_ok;
  logic count_ok;
  logic head_ok;
  logic [COUNT_W-1:0] live_count;

  always_comb begin
    live_count = '0;
    for (int unsigned entry = 0; entry < QUEUE_DEPTH; entry++) begin
      live_count = live_count + COUNT_W'(entry_live_q[entry]);
    end
  end

  logic [SLOTS-1:0] block_origin_ok;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      block_origin_ok[slot] = !order_taken[slot] || (entry_live_q[in_blk[slot].qidx]
          && entry_started_q[in_blk[slot].qidx]
          && (af_vstate_e'(qstate[in_blk[slot].qidx]) != VS_FREE));
    end
  end

  assign start_held = entry_live_q[head_idx] && !entry_started_q[head_idx];
  assign start_ok = !cancel && !entry_cancelled_q[head_idx] && !entry_failed_now[head_idx];
  assign fire_ok = !entry_live_q[fire_idx];
  assign count_ok = (count == live_count) && (count <= COUNT_W'(QUEUE_DEPTH));
  always_comb begin
    head_ok = (head_valid == ((entry_live_q & ~entry_started_q) != '0));
    for (int unsigned other = 0; other < QUEUE_DEPTH; other++) begin
      if (head_valid && entry_live_q[other] && !entry_started_q[other]
          && !before_q[head_idx][other] && (other != 32'(head_idx))) begin
        head_ok = 1'b0;
      end
    end
  end

  if (CHECK_COMMIT) begin : g_commit
    p_good_term :
    assert property (@(posedge clk) !rst_n || (good_term_ok == '1));

    p_good_fcs :
    assert property (@(posedge clk) !rst_n || (good_fcs_ok == '1));

`ifndef FORMAL
    s_good_term :
    assert property (@(posedge clk) disable iff (!rst_n) good_term != '0 |-> (good_term & ~pass_known) == '0)
    else $error("af_kill_formal: order terminated good without a pass for its frame");

    s_good_fcs :
    assert property (@(posedge clk) disable iff (!rst_n) good_fcs != '0 |-> (good_fcs & ~pass_known) == '0)
    else $error("af_kill_formal: order FCS sent uninverted without a pass for its frame");
`endif
  end

  // A pass kept to the commit block must send the order as built. This needs two more verdict
  // table guarantees, so it is proved on its own and the kill invariant does not rely on them.
  if (CHECK_SENT) begin : g_sent
    af_vstate_e [NUM_FIDS-1:0] vstate_q;
    logic [NUM_FIDS-1:0] alloc_q;
    logic [NUM_FIDS-1:0] state_kept;
    logic broadcast_state;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        vstate_q <= '{default: VS_FREE};
        alloc_q  <= '0;
      end else begin
        for (int unsigned id = 0; id < NUM_FIDS; id++) begin
          vstate_q[id] <= af_vstate_e'(vstate[id]);
        end
        alloc_q <= id_alloc;
      end
    end

    always_comb begin
      for (int unsigned id = 0; id < NUM_FIDS; id++) begin
        state_kept[id] = alloc_q[id] || (vstate_q[id] == VS_PENDING)
            || (af_vstate_e'(vstate[id]) == vstate_q[id]);
      end
    end

    assign broadcast_state = !vbc.valid
        || (af_vstate_e'(vstate[vbc.fid]) == (vbc.pass ? VS_PASS : VS_FAIL));

    m_state_kept :
    assume property (@(posedge clk) !rst_n || (state_kept == '1));

    m_broadcast_state :
    assume property (@(posedge clk) !rst_n || broadcast_state);

    p_pass_sent :
    assert property (@(posedge clk) !rst_n || (pass_sent == '1));

`ifndef FORMAL
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      s_pass_sent :
      assert property (@(posedge clk) disable iff (!rst_n)
          taken[slot] && (!in_blk[slot].order || pass_known[slot])
          |-> (out_blk[slot] == in_blk[slot]))
      else $error("af_kill_formal: block changed in slot %0d although its order had passed", slot);
    end
`endif
  end

  if (CHECK_ORIGIN) begin : g_origin
    p_block_origin :
    assert property (@(posedge clk) !rst_n || (block_origin_ok == '1));

    p_start_held :
    assert property (@(posedge clk) !rst_n || !order_start || start_held);

    p_fire_free :
    assert property (@(posedge clk) !rst_n || !fire.valid || fire_ok);

`ifndef FORMAL
    s_block_origin :
    assert property (@(posedge clk) disable iff (!rst_n) order_taken != '0 |-> block_origin_ok == '1)
    else $error("af_kill_formal: order block for an entry not held and started");

    s_start_held :
    assert property (@(posedge clk) disable iff (!rst_n) order_start |-> start_held)
    else $error("af_kill_formal: start of entry %0d, which is not waiting", head_idx);

    s_fire_free :
    assert property (@(posedge clk) disable iff (!rst_n) fire.valid |-> fire_ok)
    else $error("af_kill_formal: fire into held entry %0d", fire_idx);
`endif
  end

  if (CHECK_QUEUE) begin : g_queue
    p_count :
    assert property (@(posedge clk) !rst_n || count_ok);

    p_head_order :
    assert property (@(posedge clk) !rst_n || head_ok);

    p_start_not_failed :
    assert property (@(posedge clk) !rst_n || !order_start || start_ok);

`ifndef FORMAL
    s_count :
    assert property (@(posedge clk) disable iff (!rst_n) count_ok)
    else $error("af_kill_formal: count %0d with %0d entries held", count, live_count);

    s_head_order :
    assert property (@(posedge clk) disable iff (!rst_n) head_ok)
    else $error("af_kill_formal: head entry %0d out of fire order", head_idx);

    s_start_not_failed :
    assert property (@(posedge clk) disable iff (!rst_n) order_start |-> start_ok)
    else $error("af_kill_formal: cancelled or failed entry %0d started", head_idx);
`endif
  end

  if (COVER) begin : g_cover
    logic killed_term;
    logic realloc_hit;
    logic split_commit;

    assign killed_term = order_taken[1] && in_blk[1].term && (out_blk[1].block == BLOCK_ERROR);
    assign split_commit = order_taken[0] && in_blk[0].commit && !in_blk[0].term && order_taken[1]
        && in_blk[1].term && (out_blk[1].block == in_blk[1].block);
    assign realloc_hit = (entry_live_q & entry_cut_now & ~entry_failed_q) != '0;

    c_good_term :
    cover property (@(posedge clk) rst_n && good_term[0]);

    c_split_commit :
    cover property (@(posedge clk) rst_n && split_commit);

    c_killed_term :
    cover property (@(posedge clk) rst_n && killed_term);

    c_realloc :
    cover property (@(posedge clk) rst_n && realloc_hit);

    c_cancel :
    cover property (@(posedge clk) rst_n && cancel);

    c_full :
    cover property (@(posedge clk) rst_n && (count == COUNT_W'(QUEUE_DEPTH)));

    c_fast_start :
    cover property (@(posedge clk) rst_n && order_start_fire);

    c_pass_before_fire :
    cover property (@(posedge clk) rst_n && fire.valid && id_passed_q[fire.fid]);

    c_fast_start_failed :
    cover property (@(posedge clk) rst_n && order_start_fire && fire_failed);
  end

endmodule
