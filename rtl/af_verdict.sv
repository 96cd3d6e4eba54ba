// Verdict table of the 16 frame IDs. We join the parser's early failures and end of parsing with
// the FCS results, move each ID from pending to pass or fail once, and broadcast that verdict.
// The state of every ID is updated in the cycle its verdict is known, and up to two verdicts can
// become known in one cycle. The broadcast carries one ID per cycle, so a second verdict is held
// back for a cycle, and verdicts and causes are counted when they become known.
module af_verdict
  import af_pkg::*;
#(
    parameter type parse_evt_t = af_pkg::af_parse_evt_t,
    parameter type fcs_res_t = af_pkg::af_fcs_res_t,
    parameter type vbc_t = af_pkg::af_vbc_t,
    parameter type cause_t = af_pkg::af_cause_t,
    parameter type events_t = af_pkg::af_events_t
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  parse_evt_t                     parse_evt,
    input  fcs_res_t                       fcs_res,
    output vbc_t                           vbc,
    output logic       [NUM_FIDS-1:0][1:0] vstate,
    output events_t                        events,
    output events_t                        events_second
);

  localparam int unsigned CAUSES = $bits(cause_t);
  localparam int unsigned KINDS = CAUSES + 2;
  localparam int unsigned KIND_PASS = CAUSES;
  localparam int unsigned KIND_FAIL = CAUSES + 1;
  localparam int unsigned HITS_W = $clog2(NUM_FIDS + 1);
  localparam logic [HITS_W-1:0] EMIT_MAX = HITS_W'(2);

  // per-ID state
  af_vstate_e [NUM_FIDS-1:0] state;
  logic [NUM_FIDS-1:0] done_seen;
  logic [NUM_FIDS-1:0] fcs_seen;
  logic [NUM_FIDS-1:0] owed;
  cause_t [NUM_FIDS-1:0] counted;

  // this cycle's inputs per ID
  logic [NUM_FIDS-1:0] alloc_hit;
  logic [NUM_FIDS-1:0] bad_hit;
  logic [NUM_FIDS-1:0] done_hit;
  logic [NUM_FIDS-1:0] fcs_hit;
  af_vstate_e [NUM_FIDS-1:0] state_now;
  logic [NUM_FIDS-1:0] done_now;
  logic [NUM_FIDS-1:0] fcs_now;
  cause_t [NUM_FIDS-1:0] counted_now;
  cause_t [NUM_FIDS-1:0] cause_add;
  cause_t [NUM_FIDS-1:0] cause_new;
  logic [NUM_FIDS-1:0] fail_due;
  logic [NUM_FIDS-1:0] pass_due;
  af_vstate_e [NUM_FIDS-1:0] state_next;

  // broadcast pick
  logic pick_valid;
  logic pick_pass;
  logic [FID_W-1:0] pick_id;
  logic [NUM_FIDS-1:0] pick_onehot;

  // verdict and cause counting
  logic [KINDS-1:0][HITS_W-1:0] hits;
  logic [KINDS-1:0] emit_first;
  logic [KINDS-1:0] emit_second;
  cause_t cause_first;
  cause_t cause_second;

  // join of the three sources for each ID
  always_comb begin
    for (int unsigned id = 0; id < NUM_FIDS; id++) begin
      alloc_hit[id] = parse_evt.alloc && (parse_evt.alloc_id == FID_W'(id));
      bad_hit[id] = parse_evt.bad && (parse_evt.bad_id == FID_W'(id));
      done_hit[id] = parse_evt.done && (parse_evt.done_id == FID_W'(id));
      fcs_hit[id] = fcs_res.valid && (fcs_res.fid == FID_W'(id));

      // an allocation in the same cycle comes first
      state_now[id] = alloc_hit[id] ? VS_PENDING : state[id];
      done_now[id] = (done_seen[id] && !alloc_hit[id]) || done_hit[id];
      fcs_now[id] = (fcs_seen[id] && !alloc_hit[id]) || (fcs_hit[id] && fcs_res.ok);
      counted_now[id] = alloc_hit[id] ? '0 : counted[id];

      cause_add[id] = '0;
      if (bad_hit[id]) begin
        cause_add[id] = cause_add[id] | parse_evt.bad_cause;
      end
      if (done_hit[id]) begin
        cause_add[id] = cause_add[id] | parse_evt.done_cause;
      end
      if (fcs_hit[id] && !fcs_res.ok) begin
        cause_add[id].fcs = 1'b1;
      end
      cause_new[id] = cause_add[id] & ~counted_now[id];

      fail_due[id] = (state_now[id] == VS_PENDING) && (bad_hit[id] || (cause_add[id] != '0));
      pass_due[id] = (state_now[id] == VS_PENDING) && !fail_due[id] && done_now[id] && fcs_now[id];

      state_next[id] = state_now[id];
      if (fail_due[id]) begin
        state_next[id] = VS_FAIL;
      end else if (pass_due[id]) begin
        state_next[id] = VS_PASS;
      end
    end
  end

  function automatic logic [FID_W-1:0] lowest_id(input logic [NUM_FIDS-1:0] ids);
    lowest_id = '0;
    for (int id = NUM_FIDS - 1; id >= 0; id--) begin
      if (ids[id]) begin
        lowest_id = FID_W'(unsigned'(id));
      end
    end
  endfunction

  // A pass has no slack to the verdict bound, so a pass due now goes first. A verdict held back
  // from the previous cycle goes next, ahead of a fail due now, so that none waits more than one
  // cycle.
  always_comb begin
    pick_valid = (pass_due | owed | fail_due) != '0;
    if (pass_due != '0) begin
      pick_pass = 1'b1;
      pick_id   = lowest_id(pass_due);
    end else if (owed != '0) begin
      pick_id   = lowest_id(owed);
      pick_pass = (state[pick_id] == VS_PASS);
    end else begin
      pick_pass = 1'b0;
      pick_id   = lowest_id(fail_due);
    end
  end

  always_comb begin
    pick_onehot = '0;
    pick_onehot[pick_id] = pick_valid;
  end

  // state table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= '{default: VS_FREE};
      done_seen <= '0;
      fcs_seen <= '0;
      owed <= '0;
      counted <= '0;
    end else begin
      state <= state_next;
      done_seen <= done_now;
      fcs_seen <= fcs_now;
      owed <= ((owed & ~alloc_hit) | fail_due | pass_due) & ~pick_onehot;
      counted <= counted_now | cause_add;
    end
  end

  always_comb begin
    for (int unsigned id = 0; id < NUM_FIDS; id++) begin
      vstate[id] = state[id];
    end
  end

  // broadcast
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vbc <= '0;
    end else begin
      vbc.valid <= pick_valid;
      vbc.fid   <= pick_id;
      vbc.pass  <= pick_pass;
    end
  end

  // Verdicts count when they are known and each cause once per frame. At most two frames get a
  // verdict or a cause in one cycle, so two counts of a kind go out on the two event vectors.
  always_comb begin
    for (int unsigned kind = 0; kind < KINDS; kind++) begin
      hits[kind] = '0;
    end
    for (int unsigned id = 0; id < NUM_FIDS; id++) begin
      for (int unsigned cause = 0; cause < CAUSES; cause++) begin
        hits[cause] = hits[cause] + HITS_W'(cause_new[id][cause]);
      end
      hits[KIND_PASS] = hits[KIND_PASS] + HITS_W'(pass_due[id]);
      hits[KIND_FAIL] = hits[KIND_FAIL] + HITS_W'(fail_due[id]);
    end
    for (int unsigned kind = 0; kind < KINDS; kind++) begin
      emit_first[kind]  = (hits[kind] != '0);
      emit_second[kind] = (hits[kind] >= EMIT_MAX);
    end
  end

  assign cause_first  = cause_t'(emit_first[CAUSES-1:0]);
  assign cause_second = cause_t'(emit_second[CAUSES-1:0]);

  function automatic events_t count_events(input logic pass, input logic fail, input cause_t cause);
    count_events                 = '0;
    count_events[CNT_RX_PASS]    = pass;
    count_events[CNT_RX_FAIL]    = fail;
    count_events[CNT_FRAME_PCS]  = cause.pcs;
    count_events[CNT_FCS]        = cause.fcs;
    count_events[CNT_IP_HEADER]  = cause.ip_header;
    count_events[CNT_LENGTH]     = cause.length;
    count_events[CNT_RUNT]       = cause.runt;
    count_events[CNT_GIANT]      = cause.giant;
    count_events[CNT_UDP_LENGTH] = cause.udp_length;
  endfunction

  // counter events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events        <= '0;
      events_second <= '0;
    end else begin
      events        <= count_events(emit_first[KIND_PASS], emit_first[KIND_FAIL], cause_first);
      events_second <= count_events(emit_second[KIND_PASS], emit_second[KIND_FAIL], cause_second);
    end
  end

  // checks
  logic [NUM_FIDS-1:0] sent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent <= '0;
    end else begin
      sent <= (sent & ~alloc_hit) | pick_onehot;
    end
  end

  for (genvar id = 0; id < NUM_FIDS; id++) begin : g_check
    a_realloc_pending :
    assert property (@(posedge clk) disable iff (!rst_n) alloc_hit[id]
        |-> (state[id] != VS_PENDING) && !owed[id])
    else $error("af_verdict: frame ID %0d reallocated before its verdict", id);

    a_realloc_sent :
    assert property (@(posedge clk) disable iff (!rst_n) alloc_hit[id] && (state[id] != VS_FREE)
        |-> sent[id])
    else $error("af_verdict: frame ID %0d reallocated without a broadcast", id);

    a_event_allocated :
    assert property (@(posedge clk) disable iff (!rst_n) (bad_hit[id] || done_hit[id]
        || fcs_hit[id]) |-> (state_now[id] != VS_FREE))
    else $error("af_verdict: event for unallocated frame ID %0d", id);

    a_pass_final :
    assert property (@(posedge clk) disable iff (!rst_n) (bad_hit[id] || done_hit[id]
        || fcs_hit[id]) |-> (state_now[id] != VS_PASS))
    else $error("af_verdict: event for frame ID %0d after its pass", id);

    a_one_broadcast :
    assert property (@(posedge clk) disable iff (!rst_n) pick_onehot[id]
        |-> !sent[id] || alloc_hit[id])
    else $error("af_verdict: second broadcast for frame ID %0d", id);
  end

  a_pass_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) (pass_due & ~pick_onehot) == '0)
  else $error("af_verdict: pass held back");

  a_owed_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) (owed & ~pick_onehot) == '0)
  else $error("af_verdict: verdict held back for more than one cycle");

  for (genvar kind = 0; kind < KINDS; kind++) begin : g_count_check
    a_two_counts :
    assert property (@(posedge clk) disable iff (!rst_n) hits[kind] <= EMIT_MAX)
    else $error("af_verdict: more than two counts of a kind in one cycle");
  end

endmodule
