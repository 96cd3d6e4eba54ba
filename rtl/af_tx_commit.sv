// Commit point between the TX framer and the output stage
//
// Two block slots pass straight through, slot 0 first, and the take count is handed back to the
// framer unchanged. At the block holding an order's first FCS byte we read the order's queue state,
// which already has a same-cycle broadcast applied, and anything but pass kills the order, so its
// FCS bytes from there on are inverted and its terminate block is replaced by the error block. The
// decision runs on from slot 0 into slot 1 and is kept until the order's last block, which also
// frees its entry.
module af_tx_commit
  import af_pkg::*;
#(
    parameter type txblk_t  = af_pkg::af_txblk_t,
    parameter type events_t = af_pkg::af_events_t
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  txblk_t                         in_blk        [SLOTS],
    output logic    [     TAKE_W-1:0]      in_take,
    output txblk_t                         out_blk       [SLOTS],
    input  logic    [     TAKE_W-1:0]      out_take,
    input  logic    [QUEUE_DEPTH-1:0][1:0] qstate,
    output logic                           order_done,
    output logic    [     QIDX_W-1:0]      order_done_idx,
    output events_t                        events
);

  localparam int unsigned PAYLOAD_BYTES = PAYLOAD_W / 8;
  localparam int unsigned SYNC_W = 2;
  localparam logic [TAKE_W-1:0] TAKE_TWO = TAKE_W'(2);

  logic [SLOTS-1:0] taken;
  logic [SLOTS-1:0] commit_pass;
  logic [SLOTS-1:0] pass;
  logic [SLOTS-1:0] kill;
  logic [SLOTS-1:0] carry;
  logic [SLOTS-1:0] done;
  logic pass_q;

  assign in_take  = out_take;

  // slot 1 moves only behind slot 0
  assign taken[0] = in_blk[0].valid && (out_take != '0);
  assign taken[1] = in_blk[1].valid && (out_take == TAKE_TWO);

  // Commit decision per slot. The held pass runs from slot 0 into slot 1 and drops to zero after an
  // order's last block.
  always_comb begin
    logic held;
    held = pass_q;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      commit_pass[slot] = (af_vstate_e'(qstate[in_blk[slot].qidx]) == VS_PASS);
      pass[slot] = in_blk[slot].commit ? commit_pass[slot] : held;
      kill[slot] = in_blk[slot].order && !pass[slot];
      if (in_blk[slot].valid && in_blk[slot].order) begin
        held = !in_blk[slot].last && pass[slot];
      end
      carry[slot] = held;
    end
  end

  // killed order blocks
  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      out_blk[slot] = in_blk[slot];
      for (int unsigned lane = 0; lane < PAYLOAD_BYTES; lane++) begin
        if (kill[slot] && in_blk[slot].fcs_mask[lane]) begin
          out_blk[slot].block[SYNC_W+8*lane+:8] = ~in_blk[slot].block[SYNC_W+8*lane+:8];
        end
      end
      if (kill[slot] && in_blk[slot].term) begin
        out_blk[slot].block = BLOCK_ERROR;
      end
    end
  end

  // Held low outside the commit-to-last span, so FCS or terminate blocks that arrive without a
  // commit block are killed too.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q <= 1'b0;
    end else if (taken[1]) begin
      pass_q <= carry[1];
    end else if (taken[0]) begin
      pass_q <= carry[0];
    end
  end

  // order end, at most one per cycle
  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      done[slot] = taken[slot] && in_blk[slot].order && in_blk[slot].last;
    end
  end

  assign order_done = done != '0;
  assign order_done_idx = done[0] ? in_blk[0].qidx : in_blk[1].qidx;

  // Counter events are registered to keep the take count off the counter adders.
  events_t events_next;

  always_comb begin
    events_next = '0;
    events_next[CNT_KILL] = (done[0] && kill[0]) || (done[1] && kill[1]);
    events_next[CNT_ORDER_GOOD] = (done[0] && !kill[0]) || (done[1] && !kill[1]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events <= events_next;
    end
  end

  // checks
  logic chk_committed_q;
  logic chk_pass_q;
  logic [SLOTS-1:0] chk_committed;
  logic [SLOTS-1:0] chk_pass;
  logic [SLOTS-1:0] chk_committed_after;
  logic [SLOTS-1:0] chk_pass_after;
  logic [SLOTS-1:0][BLOCK_W-1:0] chk_fcs_flip;
  logic [SLOTS-1:0] chk_state_pass;
  logic [SLOTS-1:0] chk_killed;

  always_comb begin
    logic committed;
    logic passed;
    committed = chk_committed_q;
    passed = chk_pass_q;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      chk_fcs_flip[slot] = '0;
      for (int unsigned lane = 0; lane < PAYLOAD_BYTES; lane++) begin
        chk_fcs_flip[slot][SYNC_W+8*lane+:8] = {8{in_blk[slot].fcs_mask[lane]}};
      end
      chk_state_pass[slot] = (qstate[in_blk[slot].qidx] == 2'(VS_PASS));
      chk_killed[slot] = in_blk[slot].term ? (out_blk[slot].block == BLOCK_ERROR)
          : ((out_blk[slot].block ^ in_blk[slot].block) == chk_fcs_flip[slot]);
      chk_committed[slot] = committed;
      chk_pass[slot] = passed;
      if (taken[slot] && in_blk[slot].order) begin
        if (in_blk[slot].last) begin
          committed = 1'b0;
          passed = 1'b0;
        end else if (in_blk[slot].commit) begin
          committed = 1'b1;
          passed = chk_state_pass[slot];
        end
      end
      chk_committed_after[slot] = committed;
      chk_pass_after[slot] = passed;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_committed_q <= 1'b0;
      chk_pass_q <= 1'b0;
    end else begin
      chk_committed_q <= chk_committed_after[SLOTS-1];
      chk_pass_q <= chk_pass_after[SLOTS-1];
    end
  end

  a_take_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    (out_take <= TAKE_TWO) && ((out_take == '0) || in_blk[0].valid)
    && ((out_take != TAKE_TWO) || in_blk[1].valid))
  else $error("af_tx_commit: take count beyond the valid blocks");

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n) in_blk[1].valid |-> in_blk[0].valid)
  else $error("af_tx_commit: slot 1 valid without slot 0");

  a_one_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(done[0] && done[1]))
  else $error("af_tx_commit: two orders ended in one cycle");

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_check
    // A fast-path start block can be offered in the cycle its entry is written, so it is left out.
    a_order_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      in_blk[slot].valid && in_blk[slot].order && !in_blk[slot].start
      |-> (af_vstate_e'(qstate[in_blk[slot].qidx]) != VS_FREE))
    else $error("af_tx_commit: order block without a queue entry in slot %0d", slot);

    a_one_commit :
    assert property (@(posedge clk) disable iff (!rst_n)
      taken[slot] && in_blk[slot].order && in_blk[slot].commit |-> !chk_committed[slot])
    else $error("af_tx_commit: second commit block in one order");

    a_term_committed :
    assert property (@(posedge clk) disable iff (!rst_n)
      taken[slot] && in_blk[slot].order && in_blk[slot].term
      |-> in_blk[slot].commit || chk_committed[slot])
    else $error("af_tx_commit: order terminate before its commit block");

    a_good_term :
    assert property (@(posedge clk) disable iff (!rst_n)
      taken[slot] && in_blk[slot].order && in_blk[slot].term
      && (out_blk[slot].block != BLOCK_ERROR)
      |-> (in_blk[slot].commit ? chk_state_pass[slot] : chk_pass[slot]))
    else $error("af_tx_commit: order terminated good without a pass at its commit block");

    a_fail_killed :
    assert property (@(posedge clk) disable iff (!rst_n)
      taken[slot] && in_blk[slot].order && in_blk[slot].commit && !chk_state_pass[slot]
      |-> chk_killed[slot])
    else $error("af_tx_commit: order not killed at a commit block without pass");

    a_killed_tail :
    assert property (@(posedge clk) disable iff (!rst_n)
      taken[slot] && in_blk[slot].order && !in_blk[slot].commit && chk_committed[slot]
      && !chk_pass[slot]
      |-> chk_killed[slot])
    else $error("af_tx_commit: killed order block left unchanged");

    a_host_untouched :
    assert property (@(posedge clk) disable iff (!rst_n)
      !in_blk[slot].order |-> (out_blk[slot] == in_blk[slot]))
    else $error("af_tx_commit: host block changed");
  end

endmodule
