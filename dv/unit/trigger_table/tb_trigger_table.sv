// Trigger table unit testbench: directed cases and random traffic checked against tt_model
module tb_trigger_table;
  import af_pkg::*;
  import tt_model_pkg::*;

  localparam int HIST = 64;
  localparam int CMD_BOUND = 256;
  localparam int RESET_CYCLES = 5;
  localparam int SETTLE = 8;

  logic clk;
  logic rst_n;
  af_dp_cfg_t cfg;
  af_lookup_t lookup;
  logic [NUM_FIDS-1:0][1:0] vstate;
  af_vbc_t vbc;
  af_rx_live_t live;
  logic queue_full;
  af_fire_t fire;
  af_tmpl_pre_t tmpl_pre;
  af_tt_cmd_t tt_cmd;
  af_tt_rsp_t tt_rsp;
  af_events_t events;

  af_trigger_table u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .lookup    (lookup),
      .vstate    (vstate),
      .vbc       (vbc),
      .live      (live),
      .queue_full(queue_full),
      .fire      (fire),
      .tmpl_pre  (tmpl_pre),
      .tt_cmd    (tt_cmd),
      .tt_rsp    (tt_rsp),
      .events    (events)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // settings
  string test_name;
  int variant;
  longint cycle_limit;
  int errors;
  tt_model model;

  // random traffic settings
  bit random_on;
  int lookup_pct;
  int burst_pct;
  int cmd_pct;
  int full_pct;
  int bad_pct;
  bit spaced;
  int next_gap;
  bit burst;

  // instrument pool
  logic [SET_W-1:0] pool_sets[$];
  logic [31:0] pool_instr[$];

  // per-cycle history, cycle n at index n % HIST
  af_lookup_t h_lookup[HIST];
  af_rx_live_t h_live[HIST];
  af_dp_cfg_t h_cfg[HIST];
  logic [NUM_FIDS-1:0][1:0] h_vstate[HIST];
  af_vbc_t h_vbc[HIST];
  bit h_full[HIST];
  af_tmpl_pre_t h_pre[HIST];
  af_fire_t h_fire[HIST];
  af_events_t h_events[HIST];
  outcome_e h_outcome[HIST];

  // command tracking
  typedef struct {
    af_tt_cmd_t cmd;
    longint at;
    longint issued;
    longint done;
    af_tt_rsp_t rsp;
  } cmd_rec_t;

  cmd_rec_t cmd_queue[$];
  cmd_rec_t cmd_wait[$];
  cmd_rec_t cmd_cur;
  bit cmd_busy;
  af_tt_rsp_t last_read;

  // planned stimulus, by cycle
  af_lookup_t plan_lookup[longint];
  af_rx_live_t plan_live[longint];
  bit plan_full[longint];
  logic [NUM_FIDS-1:0][1:0] plan_vstate[longint];
  af_vbc_t plan_vbc[longint];

  // defaults when nothing is planned
  af_rx_live_t quiet_live;
  logic [NUM_FIDS-1:0][1:0] quiet_vstate;

  longint cur;
  bit running;

  // statistics
  int n_lookups;
  int n_fire;
  int n_bad;
  int n_full;
  int n_cmds;
  int n_hold_cases;
  int n_max_cmd_cycles;

  function automatic cmd_rec_t empty_rec();
    cmd_rec_t rec;
    rec.cmd = '0;
    rec.at = -1;
    rec.issued = 0;
    rec.done = 0;
    rec.rsp = '0;
    return rec;
  endfunction

  function automatic int idx(longint cycle);
    return int'(((cycle % HIST) + HIST) % HIST);
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) begin
      $error("tb_trigger_table: cycle %0d: %s", cur, msg);
    end
  endfunction

  function automatic af_entry_t mk_entry(bit valid, bit sense, int tmpl, int qty,
                                         logic [31:0] instr, longint threshold);
    af_entry_t e;
    e = '0;
    e.valid = valid;
    e.sense = sense;
    e.tmpl = TMPL_W'(tmpl);
    e.qty = 24'(qty);
    e.instr = instr;
    e.threshold = threshold;
    return e;
  endfunction

  function automatic af_lookup_t mk_lookup(int fid, logic [31:0] instr, longint price,
                                           logic [31:0] qty);
    af_lookup_t lk;
    lk.valid = 1'b1;
    lk.fid   = FID_W'(fid);
    lk.set   = set_of(instr);
    lk.instr = instr;
    lk.price = price;
    lk.qty   = qty;
    lk.stamp = STAMP_W'($urandom);
    return lk;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // checking, once per cycle for the cycle that has just ended

  function automatic void record(longint n);
    int i;
    i = idx(n);
    h_lookup[i] = lookup;
    h_live[i] = live;
    h_cfg[i] = cfg;
    h_vstate[i] = vstate;
    h_vbc[i] = vbc;
    h_full[i] = queue_full;
    h_pre[i] = tmpl_pre;
    h_fire[i] = fire;
    h_events[i] = events;
  endfunction

  function automatic void track_commands(longint n);
    if (tt_cmd.valid) begin
      cmd_cur.cmd = tt_cmd;
      cmd_cur.issued = n;
      cmd_busy = 1'b1;
      n_cmds++;
    end
    if (tt_rsp.done) begin
      if (!cmd_busy) begin
        fail("response without a command");
      end else begin
        cmd_cur.done = n;
        cmd_cur.rsp  = tt_rsp;
        cmd_wait.push_back(cmd_cur);
        cmd_busy = 1'b0;
        if (cmd_cur.cmd.op == TT_READ) begin
          last_read = tt_rsp;
        end
        if (int'(n - cmd_cur.issued) > n_max_cmd_cycles) begin
          n_max_cmd_cycles = int'(n - cmd_cur.issued);
        end
      end
    end
    if (cmd_busy && (n - cmd_cur.issued >= CMD_BOUND)) begin
      fail($sformatf("command issued in cycle %0d not done in %0d cycles", cmd_cur.issued, CMD_BOUND
           ));
      cmd_busy = 1'b0;
    end
  endfunction

  // A command takes effect two cycles before its response. Lookups that reached the table before
  // that cycle are ordered before it, later ones after it.
  function automatic void apply_command(longint s);
    cmd_rec_t   rec;
    af_lookup_t same;
    af_lookup_t prior;
    if (cmd_wait.size() == 0) begin
      return;
    end
    if (cmd_wait[0].done - 2 != s) begin
      return;
    end
    rec   = cmd_wait.pop_front();
    same  = (s >= 0) ? h_lookup[idx(s)] : '0;
    prior = (s >= 1) ? h_lookup[idx(s-1)] : '0;
    if (same.valid) begin
      fail("command took the table port from a lookup");
    end
    if (prior.valid && (prior.set == rec.cmd.set)) begin
      if (rec.cmd.op != TT_READ) begin
        fail("command not held behind a same-set lookup");
      end
    end
    if ((s >= 2) && h_lookup[idx(s-2)].valid && (h_lookup[idx(s-2)].set == rec.cmd.set)) begin
      n_hold_cases++;
    end
    if (rec.cmd.op == TT_READ) begin
      if ((rec.rsp.entry !== model.entry[rec.cmd.set][rec.cmd.way])
          || (rec.rsp.arm !== model.armed[rec.cmd.set][rec.cmd.way])) begin
        fail($sformatf(
             "READ set %0d way %0d: got %h arm %0b, model %h arm %0b",
             rec.cmd.set,
             rec.cmd.way,
             rec.rsp.entry,
             rec.rsp.arm,
             model.entry[rec.cmd.set][rec.cmd.way],
             model.armed[rec.cmd.set][rec.cmd.way]
             ));
      end
    end else begin
      model.command(rec.cmd.op, int'(rec.cmd.set), int'(rec.cmd.way), rec.cmd.entry);
    end
  endfunction

  function automatic void check_lookup(longint s);
    result_t res;
    af_lookup_t lk;
    af_tmpl_pre_t pre;
    af_fire_t got;
    af_events_t ev;
    af_events_t want_ev;
    lk = (s >= 0) ? h_lookup[idx(s)] : '0;
    pre = h_pre[idx(s+1)];
    got = h_fire[idx(s+3)];
    ev = h_events[idx(s+3)];
    res.pre_valid = 1'b0;
    res.pre_tmpl = '0;
    res.outcome = OUT_NONE;
    res.fire = '0;
    if (lk.valid) begin
      res = model.lookup(
          lk,
          h_live[idx(
              s+1
          )],
          h_cfg[idx(
              s+1
          )],
          h_vstate[idx(
              s+2
          )],
          h_vbc[idx(
              s+2
          )],
          h_full[idx(
              s+2)]
      );
      n_lookups++;
    end
    if (s >= 0) begin
      h_outcome[idx(s)] = res.outcome;
    end
    if ((pre.valid !== res.pre_valid) || (res.pre_valid && (pre.tmpl !== res.pre_tmpl))) begin
      fail($sformatf(
           "lookup of cycle %0d: tmpl_pre %0b/%0d, model %0b/%0d",
           s,
           pre.valid,
           pre.tmpl,
           res.pre_valid,
           res.pre_tmpl
           ));
    end
    if (got.valid !== res.fire.valid) begin
      fail($sformatf(
           "lookup of cycle %0d (instr %h price %0d qty %0d): fire %0b, model outcome %s",
           s,
           lk.instr,
           lk.price,
           lk.qty,
           got.valid,
           res.outcome.name()
           ));
    end else if (res.fire.valid && (got !== res.fire)) begin
      fail($sformatf("lookup of cycle %0d: fire %p, model %p", s, got, res.fire));
    end
    want_ev = '0;
    want_ev[CNT_LOOKUPS] = lk.valid;
    want_ev[CNT_FIRE] = (res.outcome == OUT_FIRE);
    want_ev[CNT_TRIG_BAD] = (res.outcome == OUT_TRIG_BAD);
    want_ev[CNT_QUEUE_FULL] = (res.outcome == OUT_QUEUE_FULL);
    if (ev !== want_ev) begin
      fail($sformatf("lookup of cycle %0d: events %h, model %h", s, ev, want_ev));
    end
    case (res.outcome)
      OUT_FIRE: n_fire++;
      OUT_TRIG_BAD: n_bad++;
      OUT_QUEUE_FULL: n_full++;
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // stimulus for the next cycle

  function automatic logic [31:0] pick_instr();
    return pool_instr[$urandom_range(pool_instr.size()-1)];
  endfunction

  function automatic af_entry_t random_entry(logic [SET_W-1:0] set);
    af_entry_t e;
    logic [31:0] instr;
    longint threshold;
    int way;
    // mostly an instrument of the pool in this set, sometimes one that another way holds
    instr = instr_in_set(set, $urandom);
    foreach (pool_instr[k]) begin
      if ((set_of(pool_instr[k]) == set) && ($urandom_range(1) == 0)) begin
        instr = pool_instr[k];
      end
    end
    if ($urandom_range(4) == 0) begin
      way = $urandom_range(TABLE_WAYS - 1);
      if (model.entry[set][way].valid) begin
        instr = model.entry[set][way].instr;
      end
    end
    threshold = longint'($urandom_range(200)) - 100;
    if ($urandom_range(9) == 0) begin
      threshold = {$urandom, $urandom};
    end
    e = mk_entry(
        $urandom_range(
            9
        ) != 0,
        1'($urandom),
        $urandom_range(
            NUM_TMPL - 1
        ),
        ($urandom_range(
            7
        ) == 0) ? 24'hFFFFFF : $urandom_range(
            20
        ),
        instr,
        threshold
    );
    return e;
  endfunction

  function automatic af_lookup_t random_lookup();
    af_lookup_t lk;
    logic [31:0] instr;
    longint price;
    logic [31:0] qty;
    int way;
    af_entry_t e;
    instr = ($urandom_range(9) == 0) ? $urandom : pick_instr();
    price = longint'($urandom_range(200)) - 100;
    qty = $urandom_range(25);
    way = $urandom_range(TABLE_WAYS - 1);
    e = model.entry[set_of(instr)][way];
    if ($urandom_range(3) != 0) begin
      if (e.valid) begin
        instr = e.instr;
      end
      price = longint'(e.threshold) + longint'($urandom_range(4)) - 2;
      qty   = 32'(e.qty) + $urandom_range(2);
      if ((qty > 2) && ($urandom_range(3) == 0)) begin
        qty = qty - 3;
      end
    end
    if ($urandom_range(19) == 0) begin
      qty = $urandom;
    end
    lk = mk_lookup($urandom_range(NUM_FIDS - 1), instr, price, qty);
    return lk;
  endfunction

  function automatic void random_cfg_step();
    if ($urandom_range(99) == 0) begin
      cfg.margin <= LEN_W'($urandom_range(200));
    end
    if ($urandom_range(49) == 0) begin
      int t;
      t = $urandom_range(NUM_TMPL - 1);
      cfg.desc[t].enable <= ($urandom_range(4) != 0);
      if ($urandom_range(3) == 0) begin
        cfg.desc[t].length <= 9'($urandom_range(256, 60));
      end
    end
  endfunction

  function automatic void drive(longint n);
    af_lookup_t lk;
    af_rx_live_t lv;
    logic [NUM_FIDS-1:0][1:0] vs;
    af_vbc_t bc;
    bit full;
    af_tt_cmd_t cmd;

    // lookup
    lk = '0;
    if (plan_lookup.exists(n)) begin
      lk = plan_lookup[n];
      plan_lookup.delete(n);
    end else if (random_on) begin
      if (spaced) begin
        next_gap--;
        if (next_gap <= 0) begin
          lk = random_lookup();
          next_gap = $urandom_range(3, 2);
        end
      end else begin
        if ($urandom_range(99) < burst_pct) begin
          burst = !burst;
        end
        if ($urandom_range(99) < (burst ? 90 : lookup_pct)) begin
          lk = random_lookup();
        end
      end
    end
    lookup <= lk;

    // live position of the open frame
    lv = quiet_live;
    if (plan_live.exists(n)) begin
      lv = plan_live[n];
      plan_live.delete(n);
    end else if (random_on) begin
      lv.open = ($urandom_range(9) < 6);
      lv.fid = (h_lookup[idx(n-1)].valid && $urandom_range(1)) ? h_lookup[idx(n-1)].fid :
          FID_W'($urandom);
      lv.known = ($urandom_range(4) != 0);
      lv.remain = LEN_W'($urandom_range(300));
    end
    live <= lv;

    // verdict state and broadcast
    vs   = quiet_vstate;
    bc   = '0;
    full = 1'b0;
    if (random_on) begin
      for (int id = 0; id < NUM_FIDS; id++) begin
        vs[id] = ($urandom_range(99) < bad_pct) ?
            2'(VS_FAIL) : (($urandom_range(1) == 0) ? 2'(VS_PENDING) : 2'(VS_PASS));
      end
      bc.valid = ($urandom_range(2) == 0);
      bc.fid = FID_W'($urandom);
      bc.pass = ($urandom_range(99) >= bad_pct);
      full = ($urandom_range(99) < full_pct);
      random_cfg_step();
    end
    if (plan_vstate.exists(n)) begin
      vs = plan_vstate[n];
      plan_vstate.delete(n);
    end
    if (plan_vbc.exists(n)) begin
      bc = plan_vbc[n];
      plan_vbc.delete(n);
    end
    if (plan_full.exists(n)) begin
      full = plan_full[n];
      plan_full.delete(n);
    end
    vstate <= vs;
    vbc <= bc;
    queue_full <= full;

    // host command
    cmd = '0;
    if (random_on && !cmd_busy && (cmd_queue.size() == 0) && ($urandom_range(99) < cmd_pct)) begin
      cmd_rec_t rec;
      int pick;
      rec = empty_rec();
      pick = $urandom_range(99);
      rec.cmd.valid = 1'b1;
      rec.cmd.op = (pick < 30) ? TT_WRITE_ARM : (pick < 45) ? TT_WRITE_KEEP :
          (pick < 52) ? TT_WRITE_DISARM : (pick < 72) ? TT_ARM : (pick < 77) ? TT_DISARM : TT_READ;
      rec.cmd.set = pool_sets[$urandom_range(pool_sets.size()-1)];
      rec.cmd.way = WAY_W'($urandom);
      rec.cmd.entry = random_entry(rec.cmd.set);
      rec.at = -1;
      cmd_queue.push_back(rec);
    end
    if (!cmd_busy && (cmd_queue.size() != 0)) begin
      if ((cmd_queue[0].at < 0) || (cmd_queue[0].at == n)) begin
        cmd = cmd_queue[0].cmd;
        void'(cmd_queue.pop_front());
        cmd_busy = 1'b1;
      end else if (cmd_queue[0].at < n) begin
        fail($sformatf("command planned for cycle %0d could not be issued", cmd_queue[0].at));
        void'(cmd_queue.pop_front());
      end
    end
    tt_cmd <= cmd;
  endfunction

  // one clock: check the cycle that ended, then drive the next
  always @(posedge clk) begin
    if (running) begin
      record(cur);
      track_commands(cur);
      apply_command(cur - 3);
      check_lookup(cur - 3);
      drive(cur + 1);
      cur = cur + 1;
      if (cur > cycle_limit) begin
        $error("tb_trigger_table: watchdog, %0d cycles", cur);
        $fatal(1);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // directed helpers

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic issue(af_tt_op_e op, logic [SET_W-1:0] set, int way, af_entry_t e,
                       longint at = -1);
    cmd_rec_t rec;
    rec = empty_rec();
    rec.cmd.valid = 1'b1;
    rec.cmd.op = op;
    rec.cmd.set = set;
    rec.cmd.way = WAY_W'(way);
    rec.cmd.entry = e;
    rec.at = at;
    cmd_queue.push_back(rec);
  endtask

  task automatic wait_idle();
    do begin
      @(posedge clk);
    end while (cmd_busy || (cmd_queue.size() != 0) || (cmd_wait.size() != 0) ||
               (plan_lookup.size() != 0));
    wait_cycles(SETTLE);
  endtask

  // at most one lookup per cycle
  function automatic void plan(longint at, af_lookup_t lk);
    if (at <= cur + 1) begin
      fail($sformatf("lookup planned for cycle %0d, too late", at));
    end
    if (plan_lookup.exists(at)) begin
      fail($sformatf("two lookups planned for cycle %0d", at));
    end
    plan_lookup[at] = lk;
  endfunction

  task automatic expect_outcome(string what, longint at, outcome_e want);
    while (cur <= at + 4) begin
      @(posedge clk);
    end
    if (h_outcome[idx(at)] != want) begin
      fail($sformatf("%s: outcome %s, expected %s", what, h_outcome[idx(at)].name(), want.name()));
    end
  endtask

  task automatic expect_read(string what, logic [SET_W-1:0] set, int way, af_entry_t e, bit arm);
    issue(TT_READ, set, way, '0);
    wait_idle();
    if ((last_read.entry !== e) || (last_read.arm !== arm)) begin
      fail($sformatf(
           "%s: READ %h arm %0b, expected %h arm %0b", what, last_read.entry, last_read.arm, e, arm
           ));
    end
  endtask

  // one lookup against the entry of a fresh test; returns the fire it produced
  task automatic probe(string what, logic [31:0] instr, longint price, logic [31:0] qty,
                       outcome_e want, int fid = 1);
    longint at;
    at = cur + 4;
    plan(at, mk_lookup(fid, instr, price, qty));
    expect_outcome(what, at, want);
  endtask

  // reset in the middle of traffic, with the table full of armed entries
  task automatic reset_block();
    running = 1'b0;
    rst_n <= 1'b0;
    lookup <= '0;
    tt_cmd <= '0;
    queue_full <= 1'b0;
    vbc <= '0;
    repeat (RESET_CYCLES) @(posedge clk);
    model.reset();
    cmd_queue.delete();
    cmd_wait.delete();
    cmd_busy = 1'b0;
    plan_lookup.delete();
    plan_live.delete();
    plan_full.delete();
    plan_vstate.delete();
    plan_vbc.delete();
    for (int i = 0; i < HIST; i++) begin
      h_lookup[i] = '0;
    end
    rst_n <= 1'b1;
    @(posedge clk);
    running = 1'b1;
  endtask

  // ---------------------------------------------------------------------------------------------
  // directed cases

  task automatic directed();
    logic [31:0] a;
    logic [31:0] b;
    logic [SET_W-1:0] set;
    af_entry_t e;
    af_entry_t e_new;
    longint at;
    af_rx_live_t lv;
    logic [NUM_FIDS-1:0][1:0] vs;
    af_vbc_t bc;

    // after reset every entry is invalid and every arm clear
    a = instr_in_set(10'd5, 32'h1234_5678);
    probe("lookup after reset", a, 0, 0, OUT_NONE);
    expect_read("entry after reset", 10'd5, 2, '0, 1'b0);
    expect_read("entry after reset", 10'd1023, 3, '0, 1'b0);

    // sense 0 and 1 at the threshold, negative prices
    a = instr_in_set(10'd17, 32'hA5A5_0001);
    e = mk_entry(1, 0, 3, 0, a, -100);
    issue(TT_WRITE_ARM, 10'd17, 0, e);
    wait_idle();
    probe("sense 0 above threshold", a, -99, 1, OUT_NONE);
    probe("sense 0 at threshold", a, -100, 1, OUT_FIRE);
    probe("sense 0 after fire", a, -100, 1, OUT_NONE);
    e = mk_entry(1, 1, 3, 0, a, -100);
    issue(TT_WRITE_ARM, 10'd17, 0, e);
    wait_idle();
    probe("sense 1 below threshold", a, -101, 1, OUT_NONE);
    probe("sense 1 at threshold", a, -100, 1, OUT_FIRE);
    e = mk_entry(1, 0, 3, 0, a, 64'sh7FFF_FFFF_FFFF_FFFF);
    issue(TT_WRITE_ARM, 10'd17, 0, e);
    wait_idle();
    probe("sense 0 most negative price", a, 64'sh8000_0000_0000_0000, 1, OUT_FIRE);
    e = mk_entry(1, 1, 3, 0, a, 64'sh8000_0000_0000_0000);
    issue(TT_WRITE_ARM, 10'd17, 0, e);
    wait_idle();
    probe("sense 1 most negative threshold", a, -1, 1, OUT_FIRE);

    // quantity boundary
    a = instr_in_set(10'd18, 32'h0BAD_F00D);
    e = mk_entry(1, 0, 4, 50, a, 10);
    issue(TT_WRITE_ARM, 10'd18, 1, e);
    wait_idle();
    probe("quantity one short", a, 10, 49, OUT_NONE);
    probe("quantity equal", a, 10, 50, OUT_FIRE);
    e = mk_entry(1, 0, 4, 24'hFFFFFF, a, 10);
    issue(TT_WRITE_ARM, 10'd18, 1, e);
    wait_idle();
    probe("largest entry quantity, one short", a, 10, 32'hFF_FFFE, OUT_NONE);
    probe("largest entry quantity, wide message quantity", a, 10, 32'h8000_0000, OUT_FIRE);

    // lowest matching way, invalid ways skipped
    set = 10'd40;
    a   = instr_in_set(set, 32'h7777_0000);
    b   = instr_in_set(set, 32'h8888_0000);
    issue(TT_WRITE_ARM, set, 0, mk_entry(0, 0, 1, 0, a, 100));
    issue(TT_WRITE_ARM, set, 1, mk_entry(1, 0, 2, 0, b, 100));
    issue(TT_WRITE_ARM, set, 2, mk_entry(1, 0, 5, 0, a, 100));
    issue(TT_WRITE_ARM, set, 3, mk_entry(1, 0, 7, 0, a, 100));
    wait_idle();
    at = cur + 4;
    plan(at, mk_lookup(2, a, 50, 0));
    expect_outcome("lowest matching way", at, OUT_FIRE);
    if (h_fire[idx(at+3)].tmpl != 4'd5) begin
      fail($sformatf("lowest matching way: template %0d, expected 5", h_fire[idx(at+3)].tmpl));
    end
    probe("lowest way disarmed, higher way ignored", a, 50, 0, OUT_NONE);
    probe("other instrument of the set", b, 50, 0, OUT_FIRE);

    // disabled template keeps the arm
    a = instr_in_set(10'd41, 32'h0000_9999);
    cfg.desc[9].enable <= 1'b0;
    issue(TT_WRITE_ARM, 10'd41, 2, mk_entry(1, 0, 9, 0, a, 100));
    wait_idle();
    probe("disabled template", a, 100, 0, OUT_NONE);
    cfg.desc[9].enable <= 1'b1;
    wait_cycles(2);
    probe("template enabled again", a, 100, 0, OUT_FIRE);

    // speculation check against live, template 4 of 100 bytes and margin 32
    a = instr_in_set(10'd42, 32'h4242_4242);
    cfg.desc[4].length <= 9'd100;
    cfg.margin <= 12'd32;
    issue(TT_WRITE_DISARM, 10'd42, 0, mk_entry(1, 0, 4, 0, a, 100));
    wait_idle();
    for (int kind = 0; kind < 6; kind++) begin
      bit want;
      issue(TT_ARM, 10'd42, 0, '0);
      wait_idle();
      lv = '0;
      case (kind)
        0: want = 1'b1;
        1: begin
          lv   = '{open: 1'b1, fid: 4'd3, known: 1'b1, remain: 12'd76};
          want = 1'b1;
        end
        2: begin
          lv   = '{open: 1'b1, fid: 4'd3, known: 1'b1, remain: 12'd77};
          want = 1'b0;
        end
        3: begin
          lv   = '{open: 1'b1, fid: 4'd3, known: 1'b0, remain: 12'd0};
          want = 1'b0;
        end
        4: begin
          lv   = '{open: 1'b1, fid: 4'd5, known: 1'b1, remain: 12'd500};
          want = 1'b1;
        end
        default: begin
          lv   = '{open: 1'b0, fid: 4'd3, known: 1'b1, remain: 12'd500};
          want = 1'b1;
        end
      endcase
      at = cur + 4;
      plan(at, mk_lookup(3, a, 100, 0));
      plan_live[at+1] = lv;
      expect_outcome("speculation check", at, OUT_FIRE);
      if (h_fire[idx(at+3)].start_ok !== want) begin
        fail($sformatf(
             "speculation case %0d: start_ok %0b, expected %0b",
             kind,
             h_fire[idx(
                 at+3
             )].start_ok,
             want
             ));
      end
    end

    // queue full keeps the arm
    a = instr_in_set(10'd43, 32'h4343_0000);
    issue(TT_WRITE_ARM, 10'd43, 3, mk_entry(1, 1, 6, 0, a, -5));
    wait_idle();
    at = cur + 4;
    plan(at, mk_lookup(6, a, -5, 0));
    plan_full[at+2] = 1'b1;
    expect_outcome("queue full", at, OUT_QUEUE_FULL);
    probe("after queue full", a, -5, 0, OUT_FIRE, 6);

    // known-bad frames keep the arm
    issue(TT_ARM, 10'd43, 3, '0);
    wait_idle();
    for (int kind = 0; kind < 5; kind++) begin
      outcome_e want;
      vs = quiet_vstate;
      bc = '0;
      at = cur + 4;
      case (kind)
        0: begin
          vs[7] = 2'(VS_FAIL);
          want  = OUT_TRIG_BAD;
        end
        1: begin
          bc   = '{valid: 1'b1, fid: 4'd7, pass: 1'b0};
          want = OUT_TRIG_BAD;
        end
        2: begin
          vs[7] = 2'(VS_FAIL);
          plan_full[at+2] = 1'b1;
          want = OUT_TRIG_BAD;
        end
        3: begin
          bc = '{valid: 1'b1, fid: 4'd7, pass: 1'b1};
          vs[8] = 2'(VS_FAIL);
          want = OUT_FIRE;
        end
        default: begin
          bc   = '{valid: 1'b1, fid: 4'd6, pass: 1'b0};
          want = OUT_FIRE;
        end
      endcase
      plan(at, mk_lookup(7, a, -5, 0));
      plan_vstate[at+2] = vs;
      plan_vbc[at+2] = bc;
      expect_outcome($sformatf("known bad case %0d", kind), at, want);
      if (want == OUT_FIRE) begin
        issue(TT_ARM, 10'd43, 3, '0);
        wait_idle();
      end
    end

    // one instrument in two consecutive cycles fires once
    issue(TT_ARM, 10'd43, 3, '0);
    wait_idle();
    at = cur + 4;
    plan(at, mk_lookup(1, a, -5, 0));
    plan(at + 1, mk_lookup(1, a, -4, 0));
    expect_outcome("back-to-back first", at, OUT_FIRE);
    expect_outcome("back-to-back second", at + 1, OUT_NONE);

    // WRITE_KEEP landing around a fire never re-arms
    a = instr_in_set(10'd50, 32'h5050_5050);
    for (int offset = -3; offset <= 6; offset++) begin
      e = mk_entry(1, 0, 2, 0, a, 100);
      e_new = mk_entry(1, 0, 2, 0, a, 101);
      issue(TT_WRITE_ARM, 10'd50, 1, e);
      wait_idle();
      at = cur + 6;
      plan(at, mk_lookup(4, a, 100, 5));
      issue(TT_WRITE_KEEP, 10'd50, 1, e_new, at + offset);
      expect_outcome($sformatf("WRITE_KEEP offset %0d, first lookup", offset), at, OUT_FIRE);
      wait_idle();
      probe($sformatf("WRITE_KEEP offset %0d, next lookup", offset), a, 100, 5, OUT_NONE, 4);
      expect_read($sformatf("WRITE_KEEP offset %0d", offset), 10'd50, 1, e_new, 1'b0);
    end

    // Each lookup sees one whole version: old and new entries below never fire on their own,
    // only a mix of one entry with the other arm would.
    a = instr_in_set(10'd60, 32'h6060_6060);
    for (int offset = -4; offset <= 6; offset++) begin
      for (int kind = 0; kind < 2; kind++) begin
        af_tt_op_e first_op;
        af_tt_op_e second_op;
        if (kind == 0) begin
          e = mk_entry(1, 0, 1, 0, a, 1000);
          e_new = mk_entry(1, 0, 1, 0, a, -1000);
          first_op = TT_WRITE_DISARM;
          second_op = TT_WRITE_ARM;
        end else begin
          e = mk_entry(1, 0, 1, 0, a, -1000);
          e_new = mk_entry(1, 0, 1, 0, a, 1000);
          first_op = TT_WRITE_ARM;
          second_op = TT_WRITE_DISARM;
        end
        issue(first_op, 10'd60, 2, e);
        wait_idle();
        at = cur + 6;
        plan(at, mk_lookup(9, a, 0, 0));
        issue(second_op, 10'd60, 2, e_new, at + offset);
        expect_outcome($sformatf("whole version, offset %0d kind %0d", offset, kind), at, OUT_NONE);
        wait_idle();
      end
    end

    // ARM and DISARM around an in-flight lookup, either order is allowed
    for (int offset = -4; offset <= 6; offset++) begin
      e = mk_entry(1, 0, 1, 0, a, 1000);
      issue(TT_WRITE_DISARM, 10'd60, 2, e);
      wait_idle();
      at = cur + 6;
      plan(at, mk_lookup(9, a, 0, 0));
      issue((offset % 2 == 0) ? TT_ARM : TT_WRITE_ARM, 10'd60, 2, e, at + offset);
      wait_idle();
    end

    // READ taken around a fire of the same entry
    a = instr_in_set(10'd61, 32'h6161_6161);
    for (int offset = -4; offset <= 6; offset++) begin
      issue(TT_WRITE_ARM, 10'd61, 1, mk_entry(1, 1, 3, 0, a, 0));
      wait_idle();
      at = cur + 6;
      plan(at, mk_lookup(9, a, 1, 0));
      issue(TT_READ, 10'd61, 1, '0, at + offset);
      expect_outcome($sformatf("READ around a fire, offset %0d", offset), at, OUT_FIRE);
      wait_idle();
    end

    // commands finish under dense same-set lookups, messages 19 bytes apart at 25G
    a = instr_in_set(10'd70, 32'h7070_7070);
    issue(TT_WRITE_ARM, 10'd70, 0, mk_entry(1, 0, 1, 0, a, -1000000));
    wait_idle();
    begin
      longint start;
      longint next;
      start = cur + 4;
      next  = start;
      while (next < start + 1500) begin
        plan(next, mk_lookup(2, a, 0, 0));
        next += ((next - start) % 7 == 4) ? 3 : 2;
      end
      for (int k = 0; k < 30; k++) begin
        issue((k % 3 == 0) ? TT_READ : TT_WRITE_KEEP, 10'd70, k % TABLE_WAYS, mk_entry(
              1, 0, 1, 0, a, -1000000 - k));
      end
      wait_idle();
    end

    // a reset leaves every entry invalid and every arm clear
    for (int set = 100; set < 104; set++) begin
      for (int way = 0; way < TABLE_WAYS; way++) begin
        issue(TT_WRITE_ARM, SET_W'(set), way, mk_entry(
              1, 0, way, 0, instr_in_set(SET_W'(set), 32'(way)), 100));
      end
    end
    wait_idle();
    probe("armed before reset", instr_in_set(10'd101, 32'd2), 0, 0, OUT_FIRE);
    reset_block();
    for (int way = 0; way < TABLE_WAYS; way++) begin
      probe("lookup after a second reset", instr_in_set(10'd102, 32'(way)), 0, 0, OUT_NONE);
      expect_read("entry after a second reset", 10'd103, way, '0, 1'b0);
    end
  endtask

  // ---------------------------------------------------------------------------------------------

  initial begin
    errors = 0;
    running = 1'b0;
    cur = 0;
    cmd_busy = 1'b0;
    model = new();
    random_on = 1'b0;
    burst = 1'b0;
    next_gap = 0;
    spaced = 1'b0;
    n_lookups = 0;
    n_fire = 0;
    n_bad = 0;
    n_full = 0;
    n_cmds = 0;
    n_hold_cases = 0;
    n_max_cmd_cycles = 0;
    for (int i = 0; i < HIST; i++) begin
      h_lookup[i] = '0;
      h_pre[i] = '0;
      h_fire[i] = '0;
      h_events[i] = '0;
      h_live[i] = '0;
      h_vstate[i] = '0;
      h_vbc[i] = '0;
      h_full[i] = 1'b0;
      h_outcome[i] = OUT_NONE;
    end
    quiet_live = '0;
    for (int id = 0; id < NUM_FIDS; id++) begin
      quiet_vstate[id] = 2'(VS_PENDING);
    end

    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "directed";
    end
    if (!$value$plusargs("variant=%d", variant)) begin
      variant = 1;
    end
    if (!$value$plusargs("cycles=%d", cycle_limit)) begin
      cycle_limit = 60000;
    end

    // configuration: every template enabled, 100 bytes, margin 32
    cfg = '0;
    cfg.margin = 12'd32;
    for (int t = 0; t < NUM_TMPL; t++) begin
      cfg.desc[t].enable = 1'b1;
      cfg.desc[t].length = 9'd100;
    end
    lookup = '0;
    vstate = quiet_vstate;
    vbc = '0;
    live = '0;
    queue_full = 1'b0;
    tt_cmd = '0;

    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    running = 1'b1;

    if (test_name == "directed") begin
      cycle_limit = 200000;
      directed();
    end else begin
      // random traffic over a pool of contended sets
      int sets;
      int per_set;
      case (variant)
        1: begin
          sets = 6;
          per_set = 3;
          lookup_pct = 30;
          burst_pct = 8;
          cmd_pct = 50;
          full_pct = 10;
          bad_pct = 5;
        end
        2: begin
          sets = 2;
          per_set = 4;
          lookup_pct = 40;
          burst_pct = 0;
          cmd_pct = 100;
          full_pct = 30;
          bad_pct = 20;
        end
        default: begin
          sets = 3;
          per_set = 3;
          lookup_pct = 0;
          burst_pct = 0;
          cmd_pct = 100;
          full_pct = 5;
          bad_pct = 5;
          spaced = 1'b1;
        end
      endcase
      for (int s = 0; s < sets; s++) begin
        logic [SET_W-1:0] set;
        set = SET_W'($urandom);
        pool_sets.push_back(set);
        for (int k = 0; k < per_set; k++) begin
          pool_instr.push_back(instr_in_set(set, $urandom));
        end
      end
      for (int t = 0; t < NUM_TMPL; t++) begin
        cfg.desc[t].length = 9'($urandom_range(256, 60));
      end
      random_on = 1'b1;
      while (cur < cycle_limit - 200) begin
        @(posedge clk);
      end
      random_on = 1'b0;
      wait_idle();
      if ((n_fire == 0) || (n_bad == 0) || (n_full == 0) || (n_cmds < 100)) begin
        fail($sformatf(
             "random traffic too thin: %0d fires, %0d known bad, %0d queue full, %0d commands",
             n_fire,
             n_bad,
             n_full,
             n_cmds
             ));
      end
    end

    wait_cycles(SETTLE);
    $display(
        "tb_trigger_table %s/%0d: %0d cycles, %0d lookups, %0d fires, %0d known bad, %0d queue full, %0d commands (longest %0d cycles), %0d same-set commands at a fire decision",
        test_name, variant, cur, n_lookups, n_fire, n_bad, n_full, n_cmds, n_max_cmd_cycles,
        n_hold_cases);
    if (errors != 0) begin
      $fatal(1, "tb_trigger_table: FAIL, %0d errors", errors);
    end
    $display("tb_trigger_table: PASS");
    $finish;
  end

  // stimulus rules: one lookup per cycle, each with the set of its instrument, and one command
  // pulse at a time
  a_lookup_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({lookup.valid, lookup.set}))
  else $error("tb_trigger_table: lookup with unknown valid or set");

  a_lookup_set :
  assert property (@(posedge clk) disable iff (!rst_n) lookup.valid |-> (lookup.set == set_of(
      lookup.instr
  )))
  else $error("tb_trigger_table: lookup set is not the set of its instrument");

  a_cmd_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tt_cmd.valid |=> !tt_cmd.valid)
  else $error("tb_trigger_table: command longer than one cycle");

endmodule
