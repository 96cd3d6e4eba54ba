// Random neighbours for the kill invariant harness, so that its properties also run in simulation
module af_kill_formal_tb;
  import af_pkg::*;

  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned STREAM_DEPTH = 8;

  logic clk;
  logic rst_n;
  int unsigned cycles;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // harness ports
  af_dp_cfg_t cfg;
  af_fire_t fire;
  af_vbc_t vbc;
  logic [NUM_FIDS-1:0][1:0] vstate;
  af_parse_evt_t parse_evt;
  af_rx_live_t live;
  logic order_start;
  logic order_start_fire;
  af_txblk_t [SLOTS-1:0] in_blk;
  logic [TAKE_W-1:0] out_take;
  logic full;
  logic [COUNT_W-1:0] count;
  logic head_valid;
  logic [QIDX_W-1:0] head_idx;
  logic head_start_ok;
  logic fire_passed;
  logic [QIDX_W-1:0] fire_idx;
  logic [QUEUE_DEPTH-1:0][1:0] qstate;
  logic order_done;
  af_txblk_t [SLOTS-1:0] out_blk;

  af_kill_formal u_harness (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .fire            (fire),
      .vbc             (vbc),
      .vstate          (vstate),
      .parse_evt       (parse_evt),
      .live            (live),
      .order_start     (order_start),
      .order_start_fire(order_start_fire),
      .in_blk          (in_blk),
      .out_take        (out_take),
      .full            (full),
      .count           (count),
      .head_valid      (head_valid),
      .head_idx        (head_idx),
      .head_start_ok   (head_start_ok),
      .fire_passed     (fire_passed),
      .fire_idx        (fire_idx),
      .qstate          (qstate),
      .order_done      (order_done),
      .out_blk         (out_blk)
  );

  // Verdict table and parser. IDs are drawn from the low four most of the time, so that
  // reallocations meet queued orders often. A pending ID is reallocated now and then, although the
  // parser never does it, to reach the queue's forced fail.
  af_vstate_e [NUM_FIDS-1:0] vstate_q;

  function automatic logic [FID_W-1:0] pick_id();
    return ($urandom_range(3) != 0) ? FID_W'($urandom_range(3)) : FID_W'($urandom);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vstate_q <= '{default: VS_FREE};
      vbc <= '0;
      parse_evt <= '0;
    end else begin
      af_vstate_e [NUM_FIDS-1:0] state_next;
      logic [FID_W-1:0] id;
      logic pass;
      logic roll;
      logic rare;

      state_next = vstate_q;
      if (parse_evt.alloc) begin
        state_next[parse_evt.alloc_id] = VS_PENDING;
      end

      // one verdict, broadcast with its state change
      vbc <= '0;
      id   = pick_id();
      roll = ($urandom_range(2) == 0);
      if (roll && (vstate_q[id] == VS_PENDING) && !(parse_evt.alloc && (parse_evt.alloc_id == id)))
      begin
        pass = ($urandom_range(3) != 0);
        state_next[id] = pass ? VS_PASS : VS_FAIL;
        vbc <= '{valid: 1'b1, fid: id, pass: pass};
      end

      parse_evt <= '0;
      id   = pick_id();
      roll = ($urandom_range(3) == 0);
      rare = ($urandom_range(200) == 0);
      if ((roll && (state_next[id] != VS_PENDING)) || rare) begin
        parse_evt.alloc <= 1'b1;
        parse_evt.alloc_id <= id;
      end

      vstate_q <= state_next;
    end
  end

  always_comb begin
    for (int unsigned id = 0; id < NUM_FIDS; id++) begin
      vstate[id] = vstate_q[id];
    end
  end

  // fire register, loaded only after seeing room and only for an allocated ID
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fire <= '0;
    end else begin
      logic [FID_W-1:0] id;

      fire <= '0;
      id = pick_id();
      if (!full && (vstate_q[id] != VS_FREE) && ($urandom_range(3) == 0)) begin
        fire.valid <= 1'b1;
        fire.fid <= id;
        fire.tmpl <= TMPL_W'($urandom);
        fire.start_ok <= ($urandom_range(1) == 0);
        fire.stamp <= STAMP_W'(cycles);
      end
    end
  end

  // configuration and live count
  bit disable_enable_dip;

  initial begin
    disable_enable_dip = $test$plusargs("no_enable_dip");
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg <= '0;
      cfg.enable <= 1'b1;
      cfg.margin <= LEN_W'(32);
      for (int unsigned tmpl = 0; tmpl < NUM_TMPL; tmpl++) begin
        cfg.desc[tmpl].length <= 9'($urandom_range(256, 60));
      end
      live <= '0;
    end else begin
      if (!disable_enable_dip && ($urandom_range(2000) == 0)) begin
        cfg.enable <= !cfg.enable;
      end else if (!cfg.enable && ($urandom_range(20) == 0)) begin
        cfg.enable <= 1'b1;
      end
      if ($urandom_range(500) == 0) begin
        cfg.margin <= LEN_W'($urandom_range(300));
      end
      // the remaining bytes of an open frame only fall, and a frame closes before the next opens
      if (!live.open) begin
        live.open <= ($urandom_range(1) == 0);
        live.fid <= pick_id();
        live.known <= 1'b0;
        live.remain <= LEN_W'($urandom_range(400));
      end else if (!live.known) begin
        live.known <= ($urandom_range(3) == 0);
      end else if (live.remain == '0) begin
        live.open <= 1'b0;
      end else begin
        live.remain <= live.remain - LEN_W'($urandom_range(live.remain < 4 ? live.remain : 4));
      end
    end
  end

  // TX framer with each order's blocks in a short stream and host blocks between orders
  typedef enum logic [2:0] {
    GEN_IDLE,
    GEN_START,
    GEN_DATA,
    GEN_COMMIT,
    GEN_TERM
  } gen_e;

  gen_e gen_q;
  logic [QIDX_W-1:0] gen_idx_q;
  int unsigned gen_left_q;
  logic gen_split_q;
  int unsigned open_orders_q;
  logic start_roll_q;
  logic fast_roll_q;
  af_txblk_t stream_q[$];
  af_txblk_t gen_blk;
  logic gen_push;
  logic framer_idle;
  logic [SLOTS-1:0] taken;
  logic [TAKE_W-1:0] take_roll_q;
  af_txblk_t [SLOTS-1:0] head_q;
  int unsigned stream_size_q;

  assign framer_idle = (gen_q == GEN_IDLE) && (open_orders_q < 2);
  assign order_start = head_valid && head_start_ok && framer_idle && start_roll_q;
  assign order_start_fire = !order_start && fire.valid && (fire.start_ok || fire_passed) && cfg.enable
      && !head_valid && framer_idle && fast_roll_q;

  assign taken[0] = in_blk[0].valid && (out_take != '0);
  assign taken[1] = in_blk[1].valid && (out_take == TAKE_W'(2'd2));

  function automatic af_txblk_t order_blk(input logic [QIDX_W-1:0] qidx);
    af_txblk_t blk;
    blk = '0;
    blk.valid = 1'b1;
    blk.order = 1'b1;
    blk.qidx = qidx;
    blk.block = {$urandom, $urandom, SYNC_DATA};
    return blk;
  endfunction

  always_comb begin
    gen_blk  = order_blk(gen_idx_q);
    gen_push = (stream_q.size() < STREAM_DEPTH);
    case (gen_q)
      GEN_START: begin
        gen_blk.start = 1'b1;
        gen_blk.block = BLOCK_START;
      end
      GEN_COMMIT: begin
        gen_blk.commit   = 1'b1;
        gen_blk.fcs_mask = 8'hF0;
        if (!gen_split_q) begin
          gen_blk.term = 1'b1;
          gen_blk.last = 1'b1;
          gen_blk.fcs_mask = 8'h1E;
          gen_blk.block = {gen_blk.block[65:10], BT_T4, SYNC_CTRL};
        end
      end
      GEN_TERM: begin
        gen_blk.term = 1'b1;
        gen_blk.last = 1'b1;
        gen_blk.fcs_mask = 8'h0F;
        gen_blk.block = {gen_blk.block[65:10], BT_T4, SYNC_CTRL};
      end
      GEN_IDLE: begin
        gen_blk = '0;
        gen_blk.valid = 1'b1;
        gen_blk.block = ($urandom_range(3) == 0) ? {$urandom, $urandom, SYNC_DATA} : BLOCK_IDLE;
        gen_push = gen_push && ($urandom_range(1) == 0);
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_q <= GEN_IDLE;
      gen_idx_q <= '0;
      gen_left_q <= 0;
      gen_split_q <= 1'b0;
      open_orders_q <= 0;
      start_roll_q <= 1'b0;
      fast_roll_q <= 1'b0;
      take_roll_q <= '0;
      stream_q.delete();
      head_q <= '0;
      stream_size_q <= 0;
    end else begin
      start_roll_q <= ($urandom_range(3) == 0);
      fast_roll_q  <= ($urandom_range(3) != 0);
      take_roll_q  <= TAKE_W'($urandom_range(2));

      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (taken[slot]) begin
          void'(stream_q.pop_front());
        end
      end
      if (gen_push && (gen_q != GEN_IDLE || !(order_start || order_start_fire))) begin
        stream_q.push_back(gen_blk);
        case (gen_q)
          GEN_START:  gen_q <= GEN_DATA;
          GEN_DATA: begin
            if (gen_left_q == 0) begin
              gen_q <= GEN_COMMIT;
            end else begin
              gen_left_q <= gen_left_q - 1;
            end
          end
          GEN_COMMIT: gen_q <= gen_split_q ? GEN_TERM : GEN_IDLE;
          GEN_TERM:   gen_q <= GEN_IDLE;
          default: begin
          end
        endcase
      end

      if (order_start || order_start_fire) begin
        gen_q <= order_start_fire ? GEN_DATA : GEN_START;
        gen_idx_q <= order_start ? head_idx : fire_idx;
        gen_left_q <= $urandom_range(8);
        gen_split_q <= ($urandom_range(1) == 0);
      end
      // the queue as it stands after this cycle's pops and pushes
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        head_q[slot] <= (stream_q.size() > slot) ? stream_q[slot] : af_txblk_t'('0);
      end
      stream_size_q <= stream_q.size();

      open_orders_q <= open_orders_q + 32'(order_start || order_start_fire)
          - 32'(taken[0] && in_blk[0].order && in_blk[0].last)
          - 32'(taken[1] && in_blk[1].order && in_blk[1].last);
    end
  end

  // two stream heads, and a take of up to two valid blocks
  always_comb begin
    in_blk = head_q;
    if ((stream_size_q < 2) && (32'(take_roll_q) > stream_size_q)) begin
      out_take = TAKE_W'(stream_size_q);
    end else begin
      out_take = take_roll_q;
    end
  end

  // outcome counts
  int unsigned good_terms = 0;
  int unsigned killed_terms = 0;
  int unsigned cancels = 0;
  int unsigned fast_starts = 0;
  int unsigned slot1_terms = 0;
  int unsigned split_commits = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (taken[slot] && in_blk[slot].order && in_blk[slot].term) begin
          if (out_blk[slot].block == BLOCK_ERROR) begin
            killed_terms <= killed_terms + 1;
          end else begin
            good_terms <= good_terms + 1;
          end
        end
      end
      if (taken[1] && in_blk[1].order && in_blk[1].term) begin
        slot1_terms <= slot1_terms + 1;
      end
      if (taken[1] && in_blk[0].commit && !in_blk[0].term && in_blk[1].term) begin
        split_commits <= split_commits + 1;
      end
      if (u_harness.cancel) begin
        cancels <= cancels + 1;
      end
      if (order_start_fire) begin
        fast_starts <= fast_starts + 1;
      end
    end
  end

  // run, with a reset in the middle of traffic
  int unsigned run_cycles;

  initial begin
    cycles = 0;
    if (!$value$plusargs("cycles=%d", run_cycles)) begin
      run_cycles = 200000;
    end
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (run_cycles / 2) begin
      @(negedge clk);
      cycles++;
    end
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (run_cycles / 2) begin
      @(negedge clk);
      cycles++;
    end
    $display("af_kill_formal_tb: good %0d, killed %0d, cancelled %0d, fast starts %0d", good_terms,
             killed_terms, cancels, fast_starts);
    $display("af_kill_formal_tb: terminates in slot 1 %0d, commit and terminate split %0d",
             slot1_terms, split_commits);
    if ((good_terms == 0) || (killed_terms == 0) || (cancels == 0) || (fast_starts == 0)
        || (slot1_terms == 0) || (split_commits == 0)) begin
      $fatal(1, "af_kill_formal_tb: FAIL, a case was never reached");
    end
    $display("af_kill_formal_tb: PASS");
    $finish;
  end

endmodule
