// TX output stage with the late-bound start block, scrambler and lane registers
//
// Every cycle we choose the next lane 0 block from registers alone: the start block of a pending
// fast-path order, else the stream head, else an idle. We scramble it ahead of time, and a request
// only loads it into tx_block and moves the stream, the scrambler and the commit latch on, so the
// answer is at the port one cycle after the request. In 40GBASE-R every lane sends idles for now.
module af_tx_lanes
  import af_pkg::*;
#(
    parameter type dp_cfg_t = af_pkg::af_dp_cfg_t,
    parameter type fire_t   = af_pkg::af_fire_t,
    parameter type txblk_t  = af_pkg::af_txblk_t
) (
    input  logic                               clk,
    // assertions are disabled by the synchronized reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  dp_cfg_t                            cfg,
    input  logic    [STAMP_W-1:0]              stamp,
    input  fire_t                              fire,
    input  logic                               fast_start,
    input  logic                               frame_open,
    input  txblk_t                             blk,
    output logic                               blk_take,
    input  logic    [  LANES-1:0]              tx_ready,
    output logic    [  LANES-1:0][BLOCK_W-1:0] tx_block,
    output logic    [  LANES-1:0]              tx_valid,
    output logic                               lat_valid,
    output logic    [STAMP_W-1:0]              lat_cycles
);

  localparam int unsigned SYNC_W = 2;
  localparam int unsigned SCRAMBLER_W = 58;
  localparam int unsigned SCRAMBLER_TAP = 39;

  // Self-synchronous scrambler over the serial payload, block bit 2 first. The state holds the
  // last 58 scrambled bits, newest in bit 0.
  function automatic logic [SCRAMBLER_W+PAYLOAD_W-1:0] scramble(
      input logic [SCRAMBLER_W-1:0] state, input logic [PAYLOAD_W-1:0] payload);
    logic [SCRAMBLER_W-1:0] next;
    logic [  PAYLOAD_W-1:0] out;
    next = state;
    for (int unsigned index = 0; index < PAYLOAD_W; index++) begin
      out[index] = payload[index] ^ next[SCRAMBLER_TAP-1] ^ next[SCRAMBLER_W-1];
      next = {next[SCRAMBLER_W-2:0], out[index]};
    end
    return {next, out};
  endfunction

  logic unused_inputs;

  assign unused_inputs = ^{cfg, fire, blk};

  // Mode held by the output stage. MODE can be written as soon as ENABLE is low, while a frame is
  // still being built or sent, so we take a new mode only with no frame open in the framer, none
  // under way here and the stream empty. A frame that starts in the same cycle was started under
  // the new mode, which is then a single-lane one.
  af_mode_e mode_q;
  logic mode_quiet;
  logic in_frame_q;

  assign mode_quiet = !frame_open && !in_frame_q && !blk.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= MODE_10G;
    end else if (mode_quiet) begin
      mode_q <= cfg.mode;
    end
  end

  // next lane 0 block, from registers and the commit point only
  logic single_lane;
  logic request;
  logic fast_pending_q;
  logic [STAMP_W-1:0] fast_stamp_q;
  logic start_wanted;
  logic head_wanted;
  logic send_start;
  logic [STAMP_W-1:0] start_stamp;
  logic [BLOCK_W-1:0] pick;
  logic [SCRAMBLER_W-1:0] scrambler_q;
  logic [SCRAMBLER_W-1:0] scrambler_next;
  logic [PAYLOAD_W-1:0] scrambled;
  logic lat_wanted;
  logic [STAMP_W-1:0] lat_next;

  assign single_lane  = (mode_q != MODE_40G);
  assign start_wanted = fast_start || fast_pending_q;
  assign head_wanted  = !start_wanted && blk.valid;
  assign start_stamp  = fast_start ? fire.stamp : fast_stamp_q;

  always_comb begin
    if (start_wanted) begin
      pick = BLOCK_START;
    end else if (head_wanted) begin
      pick = blk.block;
    end else begin
      pick = BLOCK_IDLE;
    end
  end

  assign {scrambler_next, scrambled} = scramble(scrambler_q, pick[BLOCK_W-1:SYNC_W]);

  assign lat_wanted = start_wanted || (head_wanted && blk.start && blk.order);
  assign lat_next = stamp + 1'b1 - (start_wanted ? start_stamp : blk.stamp);

  // request, used only as a load enable
  assign request = single_lane && tx_ready[0];
  assign send_start = request && start_wanted;
  assign blk_take = request && head_wanted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fast_pending_q <= 1'b0;
      fast_stamp_q <= '0;
      scrambler_q <= SCRAMBLER_SEED;
    end else begin
      if (send_start) begin
        fast_pending_q <= 1'b0;
      end else if (fast_start) begin
        fast_pending_q <= 1'b1;
      end
      if (fast_start) begin
        fast_stamp_q <= fire.stamp;
      end
      if (request) begin
        scrambler_q <= scrambler_next;
      end
    end
  end

  // lane registers, the error block in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        tx_block[lane] <= BLOCK_ERROR;
      end
    end else begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (tx_ready[lane]) begin
          tx_block[lane] <= BLOCK_IDLE;
        end
      end
      if (request) begin
        tx_block[0] <= {scrambled, pick[SYNC_W-1:0]};
      end
    end
  end

  // tx_valid answers every request, reset or not, so this flop alone has no reset.
  always_ff @(posedge clk) begin
    tx_valid <= tx_ready;
  end

  // latency, in the cycle the start block is at tx_block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lat_valid  <= 1'b0;
      lat_cycles <= '0;
    end else begin
      lat_valid <= request && lat_wanted;
      if (request && lat_wanted) begin
        lat_cycles <= lat_next;
      end
    end
  end

  // frame under way at the output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
    end else if (send_start || (blk_take && blk.start)) begin
      in_frame_q <= 1'b1;
    end else if (blk_take && blk.last) begin
      in_frame_q <= 1'b0;
    end
  end

  // checks
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    single_lane && tx_ready[0] && in_frame_q |-> blk.valid)
  else $error("af_tx_lanes: block stream ran dry inside a frame");

  a_start_between_frames :
  assert property (@(posedge clk) disable iff (!rst_n)
    (send_start || (blk_take && blk.start)) |-> !in_frame_q)
  else $error("af_tx_lanes: start block inside a frame");

  a_idle_between_frames :
  assert property (@(posedge clk) disable iff (!rst_n)
    blk_take && !in_frame_q && !blk.start |-> (blk.block == BLOCK_IDLE))
  else $error("af_tx_lanes: frame block outside a frame");

  a_mode_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(mode_q) |-> $past(mode_quiet))
  else $error("af_tx_lanes: mode changed with a frame open or blocks waiting");

  a_frame_single_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_frame_q || fast_pending_q || blk.valid |-> single_lane)
  else $error("af_tx_lanes: frame blocks waiting while the lanes are in 40GBASE-R");

  a_fast_once :
  assert property (@(posedge clk) disable iff (!rst_n) fast_start |-> !fast_pending_q)
  else $error("af_tx_lanes: fast start while one is pending");

  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) blk_take |-> blk.valid)
  else $error("af_tx_lanes: block taken without valid");

endmodule
