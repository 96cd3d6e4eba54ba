// Commit point between the TX framer and the output stage
//
// Blocks pass straight through. At the block holding an order's first FCS byte we read the order's
// queue state, which already has a same-cycle broadcast applied, and anything but pass kills the
// order, so its FCS bytes from there on are inverted and its terminate block is replaced by the
// error block. The decision is kept until the order's last block, which also frees its entry.
module af_tx_commit
  import af_pkg::*;
#(
    parameter type txblk_t  = af_pkg::af_txblk_t,
    parameter type events_t = af_pkg::af_events_t
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  txblk_t                         in_blk,
    output logic                           in_take,
    output txblk_t                         out_blk,
    input  logic                           out_take,
    input  logic    [QUEUE_DEPTH-1:0][1:0] qstate,
    output logic                           order_done,
    output logic    [     QIDX_W-1:0]      order_done_idx,
    output events_t                        events
);

  localparam int unsigned PAYLOAD_BYTES = PAYLOAD_W / 8;
  localparam int unsigned SYNC_W = 2;

  logic taken;
  logic commit_pass;
  logic pass;
  logic kill;
  logic pass_q;

  assign in_take = out_take;
  assign taken = in_blk.valid && out_take;

  // commit decision
  assign commit_pass = (af_vstate_e'(qstate[in_blk.qidx]) == VS_PASS);
  assign pass = in_blk.commit ? commit_pass : pass_q;
  assign kill = in_blk.order && !pass;

  // killed order blocks
  always_comb begin
    out_blk = in_blk;
    for (int unsigned lane = 0; lane < PAYLOAD_BYTES; lane++) begin
      if (kill && in_blk.fcs_mask[lane]) begin
        out_blk.block[SYNC_W+8*lane+:8] = ~in_blk.block[SYNC_W+8*lane+:8];
      end
    end
    if (kill && in_blk.term) begin
      out_blk.block = BLOCK_ERROR;
    end
  end

  // Held low outside the commit-to-last span, so FCS or terminate blocks that arrive without a
  // commit block are killed too.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q <= 1'b0;
    end else if (taken && in_blk.order) begin
      if (in_blk.last) begin
        pass_q <= 1'b0;
      end else if (in_blk.commit) begin
        pass_q <= commit_pass;
      end
    end
  end

  // order end
  assign order_done = taken && in_blk.order && in_blk.last;
  assign order_done_idx = in_blk.qidx;

  // Counter events are registered to keep the request off the counter adders.
  events_t events_next;

  always_comb begin
    events_next = '0;
    events_next[CNT_KILL] = order_done && kill;
    events_next[CNT_ORDER_GOOD] = order_done && !kill;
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
  logic [BLOCK_W-1:0] chk_fcs_flip;
  logic chk_state_pass;

  always_comb begin
    chk_fcs_flip = '0;
    for (int unsigned lane = 0; lane < PAYLOAD_BYTES; lane++) begin
      chk_fcs_flip[SYNC_W+8*lane+:8] = {8{in_blk.fcs_mask[lane]}};
    end
  end

  assign chk_state_pass = (qstate[in_blk.qidx] == 2'(VS_PASS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_committed_q <= 1'b0;
      chk_pass_q <= 1'b0;
    end else if (taken && in_blk.order) begin
      if (in_blk.last) begin
        chk_committed_q <= 1'b0;
        chk_pass_q <= 1'b0;
      end else if (in_blk.commit) begin
        chk_committed_q <= 1'b1;
        chk_pass_q <= chk_state_pass;
      end
    end
  end

  // A fast-path start block can be offered in the cycle its entry is written, so it is left out.
  a_order_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_blk.valid && in_blk.order && !in_blk.start
    |-> (af_vstate_e'(qstate[in_blk.qidx]) != VS_FREE))
  else $error("af_tx_commit: order block without a queue entry");

  a_one_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    taken && in_blk.order && in_blk.commit |-> !chk_committed_q)
  else $error("af_tx_commit: second commit block in one order");

  a_term_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
    taken && in_blk.order && in_blk.term |-> in_blk.commit || chk_committed_q)
  else $error("af_tx_commit: order terminate before its commit block");

  a_good_term :
  assert property (@(posedge clk) disable iff (!rst_n)
    taken && in_blk.order && in_blk.term && (out_blk.block != BLOCK_ERROR)
    |-> (in_blk.commit ? chk_state_pass : chk_pass_q))
  else $error("af_tx_commit: order terminated good without a pass at its commit block");

  a_fail_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
    taken && in_blk.order && in_blk.commit && !chk_state_pass
    |-> (in_blk.term ? (out_blk.block == BLOCK_ERROR)
                     : ((out_blk.block ^ in_blk.block) == chk_fcs_flip)))
  else $error("af_tx_commit: order not killed at a commit block without pass");

  a_killed_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
    taken && in_blk.order && !in_blk.commit && chk_committed_q && !chk_pass_q
    |-> (in_blk.term ? (out_blk.block == BLOCK_ERROR)
                     : ((out_blk.block ^ in_blk.block) == chk_fcs_flip)))
  else $error("af_tx_commit: killed order block left unchanged");

  a_host_untouched :
  assert property (@(posedge clk) disable iff (!rst_n) !in_blk.order |-> (out_blk == in_blk))
  else $error("af_tx_commit: host block changed");

endmodule
