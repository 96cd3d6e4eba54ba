// The deskew with packed ports and a narrow block, so that the proof carries only the bits it checks
module af_deskew_formal_ports
  import af_pkg::*;
#(
    parameter int unsigned DEPTH = 2,
    parameter int unsigned TAG_BITS = 7,
    parameter int unsigned DATA_BITS = 4,
    parameter int unsigned STAMP_BITS = STAMP_W
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     active,
    input  logic         [LANES-1:0] block_locked,
    input  af_lane_blk_t [LANES-1:0] lane_in,
    input  af_am_state_t [LANES-1:0] state_in,
    output af_lane_blk_t [SLOTS-1:0] out_seen,
    output logic                     aligned,
    output af_events_t               events
);

  // The top bits carry the tag and the low bits the checked payload. The deskew takes its block
  // type as a parameter and never looks inside a block, so the middle bits are left out.
  typedef struct packed {
    logic valid;
    logic [TAG_BITS+DATA_BITS-1:0] block;
    logic [STAMP_BITS-1:0] stamp;
  } narrow_blk_t;

  narrow_blk_t  lane_blk[LANES];
  af_am_state_t am_state[LANES];
  narrow_blk_t  out_blk [SLOTS];

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_blk[lane].valid = lane_in[lane].valid;
      lane_blk[lane].block = {
        lane_in[lane].block[BLOCK_W-1-:TAG_BITS], lane_in[lane].block[DATA_BITS-1:0]
      };
      lane_blk[lane].stamp = lane_in[lane].stamp[STAMP_BITS-1:0];
      am_state[lane] = state_in[lane];
    end
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      out_seen[slot] = '0;
      out_seen[slot].valid = out_blk[slot].valid;
      out_seen[slot].block[BLOCK_W-1-:TAG_BITS] = out_blk[slot].block[TAG_BITS+DATA_BITS-1-:TAG_BITS];
      out_seen[slot].block[DATA_BITS-1:0] = out_blk[slot].block[DATA_BITS-1:0];
      out_seen[slot].stamp = STAMP_W'(out_blk[slot].stamp);
    end
  end

  af_deskew #(
      .lane_blk_t(narrow_blk_t),
      .DEPTH     (DEPTH)
  ) u_deskew (
      .clk         (clk),
      .rst_n       (rst_n),
      .active      (active),
      .block_locked(block_locked),
      .lane_blk    (lane_blk),
      .am_state    (am_state),
      .out_blk     (out_blk),
      .aligned     (aligned),
      .events      (events)
  );

endmodule
