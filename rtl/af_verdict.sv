// Verdict table of the 16 frame IDs. We join the parser's early failures and end of parsing with
// the FCS results, move each ID from pending to pass or fail once, and broadcast that verdict.
// The state of every ID is updated in the cycle its verdict is known, while the broadcast carries
// one ID per cycle and holds back a second verdict that becomes due in the same cycle.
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
  localparam int unsigned HITS_W = $clog2(NUM_FIDS + 1);
  localparam int unsigned BACKLOG_W = 2;
  localparam logic [BACKLOG_W-1:0] BACKLOG_MAX = '1;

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

  // cause counting
  logic [CAUSES-1:0][HITS_W-1:0] cause_hits;
  logic [CAUSES-1:0][BACKLOG_W-1:0] backlog;
  logic [CAUSES-1:0][HITS_W-1:0] backlog_sum;
  logic [CAUSES-1:0] cause_emit;
  cause_t cause_event;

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

  // A pass has no slack to the verdict bound, so a pass due now goes first, then a fail due now,
  // then a verdict held back from the previous cycle.
  always_comb begin
    pick_valid = 1'b0;
    pick_pass = 1'b0;
    pick_id = '0;
    for (int unsigned rank = 0; rank < NUM_FIDS; rank++) begin
      if (owed[NUM_FIDS-1-rank]) begin
        pick_valid = 1'b1;
        pick_pass = (state[NUM_FIDS-1-rank] == VS_PASS);
        pick_id = FID_W'(NUM_FIDS - 1 - rank);
      end
    end
    for (int unsigned rank = 0; rank < NUM_FIDS; rank++) begin
      if (fail_due[NUM_FIDS-1-rank]) begin
        pick_valid = 1'b1;
        pick_pass = 1'b0;
        pick_id = FID_W'(NUM_FIDS - 1 - rank);
      end
    end
    for (int unsigned rank = 0; rank < NUM_FIDS; rank++) begin
      if (pass_due[NUM_FIDS-1-rank]) begin
        pick_valid = 1'b1;
        pick_pass = 1'b1;
        pick_id = FID_W'(NUM_FIDS - 1 - rank);
      end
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

  // Each cause counts once per frame. Two frames can report one cause in the same cycle, so the
  // extra counts wait in a small backlog.
  always_comb begin
    for (int unsigned cause = 0; cause < CAUSES; cause++) begin
      cause_hits[cause] = '0;
      for (int unsigned id = 0; id < NUM_FIDS; id++) begin
        cause_hits[cause] = cause_hits[cause] + HITS_W'(cause_new[id][cause]);
      end
      backlog_sum[cause] = cause_hits[cause] + HITS_W'(backlog[cause]);
      cause_emit[cause]  = (backlog_sum[cause] != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backlog <= '0;
    end else begin
      for (int unsigned cause = 0; cause < CAUSES; cause++) begin
        if (backlog_sum[cause] > HITS_W'(BACKLOG_MAX) + 1'b1) begin
          backlog[cause] <= BACKLOG_MAX;
        end else if (cause_emit[cause]) begin
          backlog[cause] <= BACKLOG_W'(backlog_sum[cause] - 1'b1);
        end
      end
    end
  end

  assign cause_event = cause_t'(cause_emit);

  // counter events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events <= '0;
      events[CNT_RX_PASS] <= pick_valid && pick_pass;
      events[CNT_RX_FAIL] <= pick_valid && !pick_pass;
      events[CNT_FRAME_PCS] <= cause_event.pcs;
      events[CNT_FCS] <= cause_event.fcs;
      events[CNT_IP_HEADER] <= cause_event.ip_header;
      events[CNT_LENGTH] <= cause_event.length;
      events[CNT_RUNT] <= cause_event.runt;
      events[CNT_GIANT] <= cause_event.giant;
      events[CNT_UDP_LENGTH] <= cause_event.udp_length;
    end
  end

  // second events of a kind in one cycle
  assign events_second = '0;

  // checks
  for (genvar id = 0; id < NUM_FIDS; id++) begin : g_check
    a_realloc_pending :
    assert property (@(posedge clk) disable iff (!rst_n) alloc_hit[id]
        |-> (state[id] != VS_PENDING) && !owed[id])
    else $error("af_verdict: frame ID %0d reallocated before its verdict", id);

    a_event_allocated :
    assert property (@(posedge clk) disable iff (!rst_n) (bad_hit[id] || done_hit[id]
        || fcs_hit[id]) |-> (state_now[id] != VS_FREE))
    else $error("af_verdict: event for unallocated frame ID %0d", id);

    a_pass_final :
    assert property (@(posedge clk) disable iff (!rst_n) (bad_hit[id] || done_hit[id]
        || fcs_hit[id]) |-> (state_now[id] != VS_PASS))
    else $error("af_verdict: event for frame ID %0d after its pass", id);

    // one broadcast per ID: only a pending or held-back ID can be picked
    a_one_broadcast :
    assert property (@(posedge clk) disable iff (!rst_n) pick_onehot[id]
        |-> (state_now[id] == VS_PENDING) || owed[id])
    else $error("af_verdict: second broadcast for frame ID %0d", id);
  end

  a_pass_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) (pass_due & ~pick_onehot) == '0)
  else $error("af_verdict: pass held back");

  a_owed_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) (owed & ~pick_onehot) == '0)
  else $error("af_verdict: verdict held back for more than one cycle");

  for (genvar cause = 0; cause < CAUSES; cause++) begin : g_cause_check
    a_backlog_bound :
    assert property (@(posedge clk) disable iff (!rst_n) backlog_sum[cause]
        <= HITS_W'(BACKLOG_MAX) + 1'b1)
    else $error("af_verdict: cause count backlog overflow");
  end

endmodule
